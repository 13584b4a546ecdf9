+define+HRM_CTX_LOCK_SLOTS=8
-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_ctx_store_queue.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store_bank.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store.sv
${HRM_ROOT}/dv/unit/ctx_store/tb.sv
-f ${HRM_ROOT}/formal/props.f
