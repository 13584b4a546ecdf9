-f ${HRM_ROOT}/rtl/hrm_common.f
${HRM_ROOT}/rtl/units/hrm_ctx_store_queue.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store_bank.sv
${HRM_ROOT}/rtl/units/hrm_ctx_store.sv
${HRM_ROOT}/rtl/units/hrm_desc_store_array.sv
${HRM_ROOT}/rtl/units/hrm_desc_store.sv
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
${HRM_ROOT}/rtl/units/hrm_init_tl_intake.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_cpl.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_lists.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_backlog.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_order.sv
${HRM_ROOT}/rtl/units/hrm_init_tl_pdata.sv
${HRM_ROOT}/rtl/units/hrm_init_tl.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_ring.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_lock.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_job.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_out.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_rue.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_walk.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_cand.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_end.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick_ctx.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched_pick.sv
${HRM_ROOT}/rtl/units/hrm_tx_sched.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_hdr.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_jobq.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_read.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_align.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_out.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt_errq.sv
${HRM_ROOT}/rtl/units/hrm_tx_fmt.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_pkg.sv
${HRM_ROOT}/rtl/units/hrm_win_advance.sv
${HRM_ROOT}/rtl/units/hrm_rx_class_buf.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_hold.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_hdr.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_credit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_commit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_issue.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_limit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse_admit.sv
${HRM_ROOT}/rtl/units/hrm_rx_parse.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_pkg.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_ctx.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_rspq.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_redlv.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_tmo.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_plist.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_refuse.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_match.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_pull.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_push.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl_rel.sv
${HRM_ROOT}/rtl/units/hrm_tgt_tl.sv
${HRM_ROOT}/rtl/units/hrm_ack_gen.sv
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
${HRM_ROOT}/rtl/units/hrm_rue_pkg.sv
${HRM_ROOT}/rtl/units/hrm_rue_recip.sv
${HRM_ROOT}/rtl/units/hrm_rue_sample.sv
${HRM_ROOT}/rtl/units/hrm_rue_window.sv
${HRM_ROOT}/rtl/units/hrm_rue_pace.sv
${HRM_ROOT}/rtl/units/hrm_rue.sv
${HRM_ROOT}/rtl/units/hrm_regs_evt.sv
${HRM_ROOT}/rtl/units/hrm_regs_stat.sv
${HRM_ROOT}/rtl/units/hrm_regs_cmd.sv
${HRM_ROOT}/rtl/units/hrm_regs.sv
${HRM_ROOT}/rtl/top/hrm_top.sv
