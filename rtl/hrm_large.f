-f ${HRM_ROOT}/rtl/hrm_core.f
${HRM_ROOT}/rtl/top/hrm_top_large.sv
