${HRM_ROOT}/rtl/pkg/hrm_pkg.sv
${HRM_ROOT}/dv/props/hrm_order_props.sv
${HRM_ROOT}/dv/unit/order_props/tb.sv
