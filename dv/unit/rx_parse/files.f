-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_rx_parse_pkg.sv
${HRM_ROOT}/rtl/units/hrm_win_advance.sv
${HRM_ROOT}/rtl/units/hrm_rx_class_buf.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_hold.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_hdr.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_credit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_commit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_issue.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_limit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_admit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/rx_parse/tb.sv
-f ${HRM_ROOT}/formal/props.f
