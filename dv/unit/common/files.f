-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/common/tb.sv
