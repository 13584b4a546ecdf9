-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_ack_proc.sv
${HRM_ROOT}/dv/unit/regs/tb_ctx_model.sv
${HRM_ROOT}/dv/unit/ack_proc/tb_desc_model.sv
${HRM_ROOT}/dv/unit/ack_proc/tb.sv
