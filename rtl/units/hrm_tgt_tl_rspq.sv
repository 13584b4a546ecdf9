// =============================================================================
// hrm_tgt_tl_rspq.sv : target pull responses onto pdata_q
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_rspq
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic  job_valid_i,
    output logic  job_ready_o,
    input  rjob_t job_i,

    // Static of the pull, for the response image
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,

    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output conn_t   tctx_req_conn_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    // Target timer cancel of an answered pull
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,

    output logic  rel_set_valid_o,
    input  logic  rel_set_ready_i,
    output desc_t rel_set_desc_o,
    output conn_t rel_set_conn_o,
    output htag_t rel_set_tag_o,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Target timer of an old generation that released its pull
    output logic stale_o
);

  localparam int unsigned WAIT_DEPTH = 4;
  localparam int unsigned CNT_W = $clog2(WAIT_DEPTH + 1);
  localparam int unsigned PTR_W = $clog2(WAIT_DEPTH);

  // ===========================================================================
  // Issue: static read, and a LOCK unless the youngest waiting response is
  // for the same connection
  // ===========================================================================

  rjob_t                  w_job_q    [WAIT_DEPTH];
  logic  [WAIT_DEPTH-1:0] w_attach_q;
  logic [PTR_W-1:0] w_wr_q, w_rd_q, w_young, w_next;
  logic [CNT_W-1:0] w_count_q;

  logic conflict, young_same, attach, w_room, i_fire, c_fire, c_wb;
  logic i_st_done_q, i_lk_done_q;
  logic [CNT_W-1:0] young_run_q, wb_pend_q;

  assign w_young = w_wr_q - 1'b1;
  assign w_next  = w_rd_q + 1'b1;
  assign w_room  = (w_count_q < CNT_W'(WAIT_DEPTH));

  always_comb begin
    logic [PTR_W-1:0] idx;
    conflict = 1'b0;
    idx      = w_rd_q;
    for (int unsigned i = 0; i < WAIT_DEPTH; i++) begin
      if ((int'(w_count_q) > i) && (w_job_q[idx].conn == job_i.conn)) conflict = 1'b1;
      idx = idx + 1'b1;
    end
  end

  // A response joins the lock of the youngest one unless that one writes
  // the context back in this cycle
  assign young_same = (w_count_q != '0) && (w_job_q[w_young].conn == job_i.conn);
  assign attach     = young_same && (young_run_q < CNT_W'(WAIT_DEPTH)) &&
                      !((w_count_q == CNT_W'(1)) && c_fire && c_wb);

  assign st_rd_valid_o = job_valid_i && w_room && (young_same || !conflict) && !i_st_done_q;
  assign st_rd_desc_o = job_i.desc;
  assign tctx_req_valid_o = job_valid_i && w_room && !conflict && !i_lk_done_q;
  assign tctx_req_conn_o = job_i.conn;

  assign i_fire = job_valid_i && w_room && (attach || !conflict) &&
                  (i_st_done_q || st_rd_ready_i) && (attach || i_lk_done_q || tctx_req_ready_i);
  assign job_ready_o = i_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      i_st_done_q <= 1'b0;
      i_lk_done_q <= 1'b0;
    end else if (i_fire) begin
      i_st_done_q <= 1'b0;
      i_lk_done_q <= 1'b0;
    end else begin
      if (st_rd_valid_o && st_rd_ready_i) i_st_done_q <= 1'b1;
      if (tctx_req_valid_o && tctx_req_ready_i) i_lk_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (i_fire) begin
      w_job_q[w_wr_q]    <= job_i;
      w_attach_q[w_wr_q] <= attach && !i_lk_done_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_wr_q      <= '0;
      w_rd_q      <= '0;
      w_count_q   <= '0;
      young_run_q <= '0;
      wb_pend_q   <= '0;
    end else begin
      if (i_fire) young_run_q <= (attach && !i_lk_done_q) ? young_run_q + 1'b1 : CNT_W'(1);
      if (c_fire) wb_pend_q <= c_wb ? '0 : wb_pend_q + 1'b1;
      if (i_fire) w_wr_q <= w_wr_q + 1'b1;
      if (c_fire) w_rd_q <= w_rd_q + 1'b1;
      w_count_q <= w_count_q + CNT_W'(i_fire) - CNT_W'(c_fire);
    end
  end

  // Static and LOCK responses, in issue order
  logic stq_valid, stq_in_ready, rspq_valid, rspq_in_ready;
  logic [$bits(desc_static_t)-1:0] stq_raw;
  logic [$bits(tx_ctx_t)-1:0] rspq_raw;
  logic [CNT_W-1:0] unused_stq_level, unused_rspq_level;
  desc_static_t st;
  tx_ctx_t lock_ctx;
  logic c_lock_pop;

  hrm_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(desc_static_t))
  ) u_stq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_rsp_valid_i),
      .in_ready_o (stq_in_ready),
      .in_data_i  (st_rsp_data_i),
      .out_valid_o(stq_valid),
      .out_ready_i(c_fire),
      .out_data_o (stq_raw),
      .count_o    (unused_stq_level)
  );

  // Four contexts pass the register-array limit, so the queue keeps two of
  // them behind the RAM wrapper
  hrm_fifo_ram #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(tx_ctx_t))
  ) u_rspq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tctx_rsp_valid_i),
      .in_ready_o (rspq_in_ready),
      .in_data_i  (tctx_rsp_data_i),
      .out_valid_o(rspq_valid),
      .out_ready_i(c_lock_pop),
      .out_data_o (rspq_raw),
      .count_o    (unused_rspq_level)
  );

  assign st       = desc_static_t'(stq_raw);
  assign lock_ctx = tx_ctx_t'(rspq_raw);

  // ===========================================================================
  // Commit: response image, list append, write-back at the end of a run
  // ===========================================================================

  rjob_t c_job;
  logic c_attach, c_ready, c_torn, c_link, c_wake, c_st_done_q, c_lk_done_q;
  logic wake_room, post_room, wake_run_q;
  tx_ctx_t work_q, c_ctx, c_new;
  desc_static_t resp_st;

  assign c_job = w_job_q[w_rd_q];
  assign c_attach = w_attach_q[w_rd_q];
  assign c_ctx = c_attach ? work_q : lock_ctx;
  assign c_ready  = (w_count_q != '0) && stq_valid && (c_attach || rspq_valid) && wake_room &&
                    post_room;

  // A connection torn down since delivery takes no response
  assign c_torn = (c_ctx.state != CONN_OPEN) || (c_ctx.gen != st.gen);
  assign c_link = !c_torn && c_ctx.pdata_q.valid;
  assign c_wake = !c_torn && ((c_ctx.sched == SCH_IDLE) || (c_ctx.sched == SCH_BLOCKED));
  assign c_wb = !((w_count_q > CNT_W'(1)) && w_attach_q[w_next]);

  always_comb begin
    c_new = c_ctx;
    if (!c_torn) begin
      if (c_ctx.pdata_q.valid) begin
        c_new.pdata_q.tail = c_job.desc;
      end else begin
        c_new.pdata_q = '{valid: 1'b1, head: c_job.desc, tail: c_job.desc};
      end
      if (c_wake) c_new.sched = SCH_RING;
    end
  end

  always_comb begin
    resp_st      = st;
    resp_st.kind = DK_PULL_DATA;
    resp_st.tag  = '0;
    if (c_job.accept) begin
      resp_st.addr  = c_job.addr;
      resp_st.len   = c_job.len;
      resp_st.error = 1'b0;
      resp_st.cie   = 1'b0;
      resp_st.code  = '0;
    end else begin
      // CIE from the ULP, or no answer within the target timeout
      resp_st.addr  = '0;
      resp_st.len   = '0;
      resp_st.error = 1'b1;
      resp_st.cie   = c_job.cie;
      resp_st.code  = c_job.cie ? c_job.code : PD_CODE_TGT_TMO;
    end
  end

  assign st_wr_valid_o = c_ready && !c_torn && !c_st_done_q;
  assign st_wr_desc_o = c_job.desc;
  assign st_wr_data_o = resp_st;
  assign lk_wr_valid_o = c_ready && c_link && !c_lk_done_q;
  assign lk_wr_desc_o = c_ctx.pdata_q.tail;
  assign lk_wr_next_o = c_job.desc;

  assign c_fire = c_ready && (c_torn || c_st_done_q || st_wr_ready_i) &&
                  (!c_link || c_lk_done_q || lk_wr_ready_i);
  assign c_lock_pop = c_fire && !c_attach;
  assign stale_o = c_fire && c_torn && c_job.timer && (c_ctx.gen != st.gen);

  assign tctx_wr_valid_o = c_fire && c_wb;
  assign tctx_wr_conn_o = c_job.conn;
  assign tctx_wr_data_o = c_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_st_done_q <= 1'b0;
      c_lk_done_q <= 1'b0;
      wake_run_q  <= 1'b0;
    end else if (c_fire) begin
      c_st_done_q <= 1'b0;
      c_lk_done_q <= 1'b0;
      wake_run_q  <= !c_wb && (wake_run_q || c_wake);
    end else begin
      if (st_wr_valid_o && st_wr_ready_i) c_st_done_q <= 1'b1;
      if (lk_wr_valid_o && lk_wr_ready_i) c_lk_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_fire) work_q <= c_new;
  end

  // Wake once the run's write-back is done
  logic wakeq_in_ready;
  logic [1:0] wakeq_level;

  assign wake_room = (wakeq_level < 2'd2);

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(conn_t))
  ) u_wakeq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (c_fire && c_wb && (wake_run_q || c_wake)),
      .in_ready_o (wakeq_in_ready),
      .in_data_i  (c_job.conn),
      .out_valid_o(wake_valid_o),
      .out_ready_i(wake_ready_i),
      .out_data_o (wake_conn_o),
      .count_o    (wakeq_level)
  );

  // ===========================================================================
  // After the commit: timer cancel, release mark, references
  // ===========================================================================

  typedef struct packed {
    desc_t desc;
    conn_t conn;
    gen_t  gen;
    htag_t tag;
    logic  accept;
    logic  cancel;
    logic  keep;
    logic  torn;
  } post_t;

  post_t post_in, post;
  logic post_valid, post_pop, post_in_ready;
  logic [$bits(post_t)-1:0] post_raw;
  logic [CNT_W-1:0] post_level;

  assign post_room = (post_level < CNT_W'(WAIT_DEPTH));

  always_comb begin
    post_in        = '0;
    post_in.desc   = c_job.desc;
    post_in.conn   = c_job.conn;
    post_in.gen    = st.gen;
    post_in.tag    = c_job.tag;
    post_in.accept = c_job.accept;
    post_in.cancel = c_job.cancel;
    post_in.keep   = c_job.keep;
    post_in.torn   = c_torn;
  end

  hrm_fifo #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(post_t))
  ) u_post (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (c_fire),
      .in_ready_o (post_in_ready),
      .in_data_i  (post_in),
      .out_valid_o(post_valid),
      .out_ready_i(post_pop),
      .out_data_o (post_raw),
      .count_o    (post_level)
  );

  assign post = post_t'(post_raw);

  // A response waits here until its run's context is written back
  logic post_run;

  assign post_run = post_valid && (post_level > wb_pend_q);

  // The release mark is set and the timer cancelled before the transaction
  // reference goes, so a free that follows always finds the mark and no
  // live timer
  logic p_tmr_done_q, p_rel_done_q, p_ref_done_q;
  logic p_tmr_ok, p_rel_ok, p_ref_ok, p_list_ref;
  logic txnq_in_ready, txnq_valid;
  desc_t txnq_desc;
  logic [1:0] unused_txnq_level;

  assign tmr_valid_o = post_run && post.cancel && !p_tmr_done_q;
  assign tmr_cmd_o.op = TMR_CANCEL;
  assign tmr_cmd_o.kind = TMR_TGT;
  assign tmr_cmd_o.index = CONN_W'(post.desc);
  assign tmr_cmd_o.gen = post.gen;
  assign tmr_cmd_o.expiry = '0;

  // An accepted response whose connection has gone is marked as well, so
  // its release follows the free of its descriptor
  assign rel_set_valid_o = post_run && post.accept && !p_rel_done_q;
  assign rel_set_desc_o = post.desc;
  assign rel_set_conn_o = post.conn;
  assign rel_set_tag_o = post.tag;

  assign p_list_ref = post_run && post.torn && !p_ref_done_q && !txnq_valid;
  assign p_tmr_ok = !post.cancel || p_tmr_done_q || tmr_ready_i;
  assign p_rel_ok = !post.accept || p_rel_done_q || rel_set_ready_i;
  assign p_ref_ok = !post.torn || p_ref_done_q || (p_list_ref && ref_ready_i);
  assign post_pop = post_run && p_tmr_ok && p_rel_ok && p_ref_ok && txnq_in_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p_tmr_done_q <= 1'b0;
      p_rel_done_q <= 1'b0;
      p_ref_done_q <= 1'b0;
    end else if (post_pop) begin
      p_tmr_done_q <= 1'b0;
      p_rel_done_q <= 1'b0;
      p_ref_done_q <= 1'b0;
    end else begin
      if (tmr_valid_o && tmr_ready_i) p_tmr_done_q <= 1'b1;
      if (rel_set_valid_o && rel_set_ready_i) p_rel_done_q <= 1'b1;
      if (p_list_ref && ref_ready_i) p_ref_done_q <= 1'b1;
    end
  end

  // A timed-out pull of an ordered connection leaves its transaction
  // reference to its entry on the list of parked pulls
  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(desc_t))
  ) u_txnq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (post_pop && !post.keep),
      .in_ready_o (txnq_in_ready),
      .in_data_i  (post.desc),
      .out_valid_o(txnq_valid),
      .out_ready_i(txnq_valid && ref_ready_i),
      .out_data_o (txnq_desc),
      .count_o    (unused_txnq_level)
  );

  // Transaction references first; a list reference of a torn-down
  // connection takes a free cycle of the port
  assign ref_valid_o = txnq_valid || p_list_ref;
  assign ref_o = '{
          desc: txnq_valid ? txnq_desc : post.desc,
          kind: txnq_valid ? REF_TXN : REF_LIST,
          take: 1'b0
      };

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_wait_pow2, (WAIT_DEPTH & (WAIT_DEPTH - 1)) == 0, clk_i, rst_ni)
  `HRM_ASSERT(a_stq_room, st_rsp_valid_i |-> stq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rspq_room, tctx_rsp_valid_i |-> rspq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_wakeq_room, (c_fire && c_wb && (wake_run_q || c_wake)) |-> wakeq_in_ready, clk_i,
              rst_ni)
  `HRM_ASSERT(a_post_room, c_fire |-> post_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_attach_lock, (c_ready && c_attach) |-> (w_count_q != '0), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lock, tctx_req_valid_o, tctx_req_ready_i, tctx_req_conn_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_o, st_wr_ready_i, {st_wr_desc_o, st_wr_data_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_wr, lk_wr_valid_o, lk_wr_ready_i, {lk_wr_desc_o, lk_wr_next_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_conn_o, clk_i, rst_ni)

endmodule
