-f ${HRM_ROOT}/rtl/hrm_core.f
+incdir+${HRM_ROOT}/dv/tb
${HRM_ROOT}/dv/tb/hrm_tb_base_pkg.sv
${HRM_ROOT}/dv/tb/hrm_tb_if.sv
${HRM_ROOT}/dv/tb/hrm_tb_pkg.sv
${HRM_ROOT}/dv/tb/hrm_tb_tx_probe.sv
${HRM_ROOT}/dv/tb/tb.sv
-f ${HRM_ROOT}/formal/props.f
