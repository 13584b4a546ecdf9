-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_ctx_store_queue.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store_bank.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store.sv
${HRM_ROOT}/rtl/units/hrm_desc_store_array.sv
${HRM_ROOT}/rtl/units/hrm_desc_store.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_intake.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_cpl.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_lists.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_backlog.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_order.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_pdata.sv
${HRM_ROOT}/rtl/units/hrm_init_tl.sv
${HRM_ROOT}/dv/unit/init_tl/tb.sv
