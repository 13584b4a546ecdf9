-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_timer_mgr_pkg.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_ram.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_cmd.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_heads.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_links.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_owner.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_update.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_wheel.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_free.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_ref.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr.sv
${HRM_ROOT}/dv/unit/timer_mgr/tb.sv
-f ${HRM_ROOT}/formal/props.f
