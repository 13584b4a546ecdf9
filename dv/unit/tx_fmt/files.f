-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_tx_fmt_hdr.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_jobq.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_read.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_align.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_out.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_errq.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt.sv
${HRM_ROOT}/dv/unit/tx_fmt/tb_fmt_env.sv
${HRM_ROOT}/dv/unit/tx_fmt/tb.sv
