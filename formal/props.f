${HRM_ROOT}/dv/props/hrm_win_props.sv
${HRM_ROOT}/dv/props/hrm_ctx_window_props.sv
${HRM_ROOT}/dv/props/hrm_free_props.sv
${HRM_ROOT}/dv/props/hrm_order_props.sv
${HRM_ROOT}/dv/props/hrm_ack_props.sv
${HRM_ROOT}/dv/props/hrm_ctx_props.sv
${HRM_ROOT}/dv/props/hrm_class_props.sv
${HRM_ROOT}/dv/props/hrm_lock_props.sv
${HRM_ROOT}/dv/props/hrm_props_bind.sv
