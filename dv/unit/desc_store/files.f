-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_desc_store_array.sv
${HRM_ROOT}/rtl/units/hrm_desc_store.sv
${HRM_ROOT}/dv/unit/desc_store/tb.sv
