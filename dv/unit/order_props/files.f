-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/dv/props/hrm_order_props.sv
${HRM_ROOT}/dv/unit/order_props/tb.sv
