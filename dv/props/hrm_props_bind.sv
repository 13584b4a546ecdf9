// =============================================================================
// hrm_props_bind.sv : property checkers bound into the units
// =============================================================================

// ===========================================================================
// Window and bitmap
// ===========================================================================

bind hrm_win_advance hrm_win_props #(
    .WIN(WIN)
) u_win_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .bits_i (bits_i),
    .start_i(start_i),
    .pos_o  (pos_o),
    .carry_o(carry_o),
    .clear_o(clear_o)
);

bind hrm_rx_parse_admit hrm_ctx_window_props #(
    .DATA_WIN(DATA_WIN),
    .REQ_WIN (REQ_WIN)
) u_ctx_window_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_wr_valid_o(ctx_wr_valid_o),
    .ctx_wr_data_o (ctx_wr_data_o)
);

bind hrm_tgt_tl_ctx hrm_ctx_window_props #(
    .DATA_WIN(DATA_WIN),
    .REQ_WIN (REQ_WIN)
) u_ctx_window_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ctx_wr_valid_o(ctx_wr_valid_o),
    .ctx_wr_data_o (ctx_wr_data_o)
);

// ===========================================================================
// Descriptor free list
// ===========================================================================

bind hrm_timer_mgr_free hrm_free_props #(
    .POOL  (POOL),
    .PIDX_W(PIDX_W)
) u_free_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_desc_i (push_desc_i),
    .ret_valid_i (ret_valid_i),
    .ret_desc_i  (ret_desc_i),
    .ini_valid_o (ini_valid_o),
    .ini_ready_i (ini_ready_i),
    .ini_desc_o  (ini_desc_o),
    .tgt_valid_o (tgt_valid_o),
    .tgt_ready_i (tgt_ready_i),
    .tgt_desc_o  (tgt_desc_o),
    .free_count_o(free_count_o),
    .ini_held_o  (ini_held_o)
);

// ===========================================================================
// Ordered delivery
// ===========================================================================

bind hrm_tgt_tl hrm_order_props u_order_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .rx_valid_i  (rx_valid_i),
    .rx_ready_o  (rx_ready_o),
    .rx_last_i   (rx_last_i),
    .rx_meta_i   (rx_meta_i),
    .req_valid_o (req_valid_o),
    .req_ready_i (req_ready_i),
    .req_last_o  (req_last_o),
    .req_meta_o  (req_meta_o),
    .rsp_valid_i (rsp_valid_i),
    .rsp_ready_o (rsp_ready_o),
    .rsp_i       (rsp_i),
    .tmo_valid_i (u_pull.u_match.m_qjob && u_pull.u_match.qjob_in.timer),
    .tmo_handle_i({2'b00, TREQ_PULL, u_pull.u_match.qjob_in.tag, u_pull.u_match.qjob_in.desc})
);

// ===========================================================================
// ACK after a coalescing threshold
// ===========================================================================

// The store and formatter latencies of the design exceed those of the
// proof, so simulation allows 64 unstalled cycles from the request and 16
// from its acceptance
bind hrm_ack_gen hrm_ack_props #(
    .DATA_WIN   (DATA_WIN),
    .REQ_WIN    (REQ_WIN),
    .BOUND      (64),
    .TAKEN_BOUND(16)
) u_ack_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_valid_i    (req_valid_i),
    .req_ready_o    (req_ready_o),
    .req_i          (req_i),
    .ctx_req_valid_o(ctx_req_valid_o),
    .ctx_req_ready_i(ctx_req_ready_i),
    .ctx_req_conn_o (ctx_req_conn_o),
    .ctx_rsp_valid_i(ctx_rsp_valid_i),
    .ctx_rsp_data_i (ctx_rsp_data_i),
    .pkt_valid_o    (pkt_valid_o),
    .pkt_ready_i    (pkt_ready_i),
    .pkt_o          (pkt_o)
);

// ===========================================================================
// Context store ownership
// ===========================================================================

bind hrm_ctx_store hrm_ctx_props #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_ctx_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid_i),
    .req_ready_o(req_ready_o),
    .req_op_i   (req_op_i),
    .req_conn_i (req_conn_i),
    .rsp_valid_o(rsp_valid_o),
    .wr_valid_i (wr_valid_i),
    .wr_conn_i  (wr_conn_i)
);

// ===========================================================================
// Scheduler locks
// ===========================================================================

bind hrm_tx_sched_lock hrm_lock_props #(
    .NUM_CONN(NUM_CONN),
    .NUM_REQ (NUM_REQ)
) u_lock_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req_i          (req_i),
    .conn_i         (conn_i),
    .take_o         (take_o),
    .rsp_o          (rsp_o),
    .wr_grant_o     (wr_grant_o),
    .ctx_req_ready_i(ctx_req_ready_i),
    .ctx_rsp_valid_i(ctx_rsp_valid_i),
    .ctx_wr_valid_o (ctx_wr_valid_o),
    .ctx_wr_conn_o  (ctx_wr_conn_o)
);

// ===========================================================================
// Class buffers
// ===========================================================================

bind hrm_rx_class_buf hrm_class_props #(
    .DATA_W(DATA_W),
    .DEPTH (DEPTH)
) u_class_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .wr_valid_i  (wr_valid_i),
    .wr_data_i   (wr_data_i),
    .done_valid_i(done_valid_i),
    .done_meta_i (done_meta_i),
    .done_beats_i(done_beats_i),
    .out_valid_o (out_valid_o),
    .out_ready_i (out_ready_i),
    .out_data_o  (out_data_o),
    .out_keep_o  (out_keep_o),
    .out_last_o  (out_last_o),
    .out_meta_o  (out_meta_o)
);
