+define+HRM_GATE
+incdir+${HRM_ROOT}/rtl/common
${HRM_ROOT}/rtl/pkg/hrm_pkg.sv
${HRM_ROOT}/rtl/units/hrm_timer_mgr_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pkg.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_pkg.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_pkg.sv
${HRM_ROOT}/dv/gate/fakeram7_2048x39.v
${HRM_ROOT}/dv/gate/fakeram7_256x256.v
${HRM_ROOT}/dv/gate/fakeram7_256x32.v
${HRM_ROOT}/dv/gate/fakeram7_128x64.v
${HRM_ROOT}/dv/gate/fakeram7_64x256.v
${HRM_ROOT}/dv/gate/fakeram7_64x28.v
${HRM_ROOT}/dv/gate/fakeregfile_128x64.v
${HRM_ROOT}/dv/gate/fakeregfile_64x64.v
${HRM_ROOT}/dv/gate/fakeregfile_32x46.v
+incdir+${HRM_ROOT}/dv/tb
${HRM_ROOT}/dv/tb/hrm_tb_base_pkg.sv
${HRM_ROOT}/dv/tb/hrm_tb_if.sv
${HRM_ROOT}/dv/gate/hrm_gate_reset_check.sv
${HRM_ROOT}/dv/tb/hrm_tb_pkg.sv
${HRM_ROOT}/dv/tb/tb.sv
