-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_rx_parse_pkg.sv
${HRM_ROOT}/rtl/units/hrm_ack_gen.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/ack_gen/tb.sv
-f ${HRM_ROOT}/formal/props.f
