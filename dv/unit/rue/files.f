-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_rue_pkg.sv
${HRM_ROOT}/rtl/units/hrm_rue_recip.sv
${HRM_ROOT}/rtl/units/hrm_rue_sample.sv
${HRM_ROOT}/rtl/units/hrm_rue_window.sv
${HRM_ROOT}/rtl/units/hrm_rue_pace.sv
${HRM_ROOT}/rtl/units/hrm_rue.sv
${HRM_ROOT}/dv/unit/rue/tb.sv
