-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_regs_evt.sv
${HRM_ROOT}/rtl/units/hrm_regs_stat.sv
${HRM_ROOT}/rtl/units/hrm_regs_cmd.sv
${HRM_ROOT}/rtl/units/hrm_regs.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/regs/tb.sv
