-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_ack_proc_pkg.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_merge.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_apply.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_hold.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_times.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_link.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_walk.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_lock.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_rel.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_lists.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_drain.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_loss.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_slots.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_check.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_unsync.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_upd.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_probe.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_arm.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_emit.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_rd.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_job_wins.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_resend.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_seq.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_intake.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_out.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_tests.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_serial.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_rx_error.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc_client.sv
${HRM_ROOT}/rtl/units/hrm_ack_proc.sv
${HRM_ROOT}/dv/unit/common/tb_ctx_store_model.sv
${HRM_ROOT}/dv/unit/ack_proc/tb_desc_model.sv
${HRM_ROOT}/dv/unit/ack_proc/tb.sv
