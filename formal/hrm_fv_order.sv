// =============================================================================
// hrm_fv_order.sv : proof wrapper of ordered delivery decisions
// =============================================================================

module hrm_fv_order
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 2,
    parameter  int unsigned DATA_WIN  = 8,
    parameter  int unsigned REQ_WIN   = 8,
    parameter  int unsigned OUT_DEPTH = 4,
    parameter  int unsigned LAT       = 2,                                // store response latency
    localparam int unsigned NUM_SRC   = 4,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned ROOM_W    = $clog2(OUT_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    input logic     [NUM_SRC-1:0] op_valid_i,
    input tctx_op_t [NUM_SRC-1:0] op_i,
    input logic     [ ROOM_W-1:0] ack_room_i,

    // Store model: ready, the fields it does not keep, admissions
    input logic                 ctx_ready_i,
    input logic  [RX_CTX_W-1:0] ctx_free_i,
    input logic                 admit_i,
    input conn_t                admit_conn_i
);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Unit ports used: op_*, ctx_req_*, ctx_rsp_*, ctx_wr_*, res_valid_o, res_go_o
  logic [NUM_SRC-1:0] op_ready;
  logic ctx_req_valid, ctx_rsp_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  logic [RX_CTX_W-1:0] ctx_req_wdata, ctx_rsp_data, ctx_wr_data;
  logic unused_ack_valid;
  ack_req_t unused_ack;
  logic res_valid, res_gen_ok, res_go;
  logic unused_cie_valid, unused_cie_stale;
  logic [7:0] unused_cie_slot;
  logic unused_res_stale, unused_close_valid, unused_close_open;
  conn_t unused_close_conn;
  gen_t unused_close_gen;

  hrm_tgt_tl_ctx #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .op_valid_i     (op_valid_i),
      .op_ready_o     (op_ready),
      .op_i           (op_i),
      .ctx_req_valid_o(ctx_req_valid),
      .ctx_req_ready_i(ctx_ready_i),
      .ctx_req_op_o   (ctx_req_op),
      .ctx_req_conn_o (ctx_req_conn),
      .ctx_req_wdata_o(ctx_req_wdata),
      .ctx_rsp_valid_i(ctx_rsp_valid),
      .ctx_rsp_data_i (ctx_rsp_data),
      .ctx_wr_valid_o (ctx_wr_valid),
      .ctx_wr_conn_o  (ctx_wr_conn),
      .ctx_wr_data_o  (ctx_wr_data),
      .ack_room_i     (ack_room_i),
      .ack_valid_o    (unused_ack_valid),
      .ack_o          (unused_ack),
      .res_valid_o    (res_valid),
      .res_gen_ok_o   (res_gen_ok),
      .res_stale_o    (unused_res_stale),
      .res_go_o       (res_go),
      .cie_valid_o    (unused_cie_valid),
      .cie_stale_o    (unused_cie_stale),
      .cie_slot_o     (unused_cie_slot),
      .close_valid_o  (unused_close_valid),
      .close_conn_o   (unused_close_conn),
      .close_open_o   (unused_close_open),
      .close_gen_o    (unused_close_gen)
  );

  // ===========================================================================
  // Abstract store: ordering fields per connection, fixed latency
  // ===========================================================================

  // Connection facts, free but fixed
  logic [NUM_CONN-1:0] ordered_q, open_q;
  gen_t [NUM_CONN-1:0] gen_q;

  always_ff @(posedge clk_i) begin
    ordered_q <= ordered_q;
    open_q    <= open_q;
    gen_q     <= gen_q;
  end

  seq_t [NUM_CONN-1:0] exp_q, rnr_q;
  logic [NUM_CONN-1:0] block_q;

  // Issued operations, in order
  tctx_op_t op_issued;
  logic issue;
  logic [LAT-1:0] pipe_valid_q;
  tctx_op_t [LAT-1:0] pipe_op_q;
  tctx_op_t rsp_op;
  logic rsp_conn;

  assign issue = ctx_req_valid && ctx_ready_i;
  always_comb begin
    op_issued = '0;
    for (int unsigned p = 0; p < NUM_SRC; p++) begin
      if (op_ready[p]) op_issued = op_i[p];
    end
  end
  assign ctx_rsp_valid = pipe_valid_q[LAT-1];
  assign rsp_op = pipe_op_q[LAT-1];
  assign rsp_conn = rsp_op.conn[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[LAT-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_op_q <= {pipe_op_q[LAT-2:0], op_issued};
  end

  word_t rsp_word, wr_word;

  always_comb begin
    rsp_word             = word_t'(ctx_free_i);
    rsp_word.c.state     = open_q[rsp_conn] ? CONN_OPEN : CONN_CLOSED;
    rsp_word.c.gen       = gen_q[rsp_conn];
    rsp_word.c.ordered   = ordered_q[rsp_conn];
    rsp_word.c.exp_rsn   = exp_q[rsp_conn];
    rsp_word.c.rnr_block = block_q[rsp_conn];
    rsp_word.c.rnr_rsn   = rnr_q[rsp_conn];
    // No fills here, so the expected RSN never steps over a recorded run
    rsp_word.c.fill_v    = 1'b0;
  end

  assign ctx_rsp_data = rsp_word;
  assign wr_word      = word_t'(ctx_wr_data);

  // Connections between response and write-back take no other update
  logic [1:0][NUM_CONN-1:0] busy_q;
  logic [NUM_CONN-1:0] rsp_hit, busy;

  assign rsp_hit = ctx_rsp_valid ? NUM_CONN'(1) << rsp_conn : '0;
  assign busy    = busy_q[0] | busy_q[1] | rsp_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q <= {busy_q[0], rsp_hit};
    end
  end

  // Admissions by the parser: the expected RSN, on an open ordered connection
  logic admit;
  assign admit = admit_i && ordered_q[admit_conn_i[0]] && open_q[admit_conn_i[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_q   <= '0;
      rnr_q   <= '0;
      block_q <= '0;
    end else begin
      if (admit) begin
        exp_q[admit_conn_i[0]] <= exp_q[admit_conn_i[0]] + 1'b1;
        if (block_q[admit_conn_i[0]] && (rnr_q[admit_conn_i[0]] == exp_q[admit_conn_i[0]])) begin
          block_q[admit_conn_i[0]] <= 1'b0;
        end
      end
      if (ctx_wr_valid) begin
        exp_q[ctx_wr_conn[0]]   <= wr_word.c.exp_rsn;
        rnr_q[ctx_wr_conn[0]]   <= wr_word.c.rnr_rsn;
        block_q[ctx_wr_conn[0]] <= wr_word.c.rnr_block;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  logic [NUM_SRC-1:0] op_wait_q;
  tctx_op_t [NUM_SRC-1:0] op_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_wait_q <= '0;
    end else begin
      op_wait_q <= op_valid_i & ~op_ready;
    end
  end

  always_ff @(posedge clk_i) op_last_q <= op_i;

  always_comb begin
    if (init_q) assume (!rst_ni);
    for (int unsigned p = 0; p < NUM_SRC; p++) begin
      if (op_wait_q[p]) assume (op_valid_i[p] && (op_i[p] == op_last_q[p]));
      assume ((32'(op_i[p].conn) < NUM_CONN) && (op_i[p].op <= TOP_FILL_DUP));
    end
    assume (32'(admit_conn_i) < NUM_CONN);
    if (admit_i) assume (!busy[admit_conn_i[0]] && !ctx_wr_valid);
  end

  // ===========================================================================
  // Reference: the ordering rule applied one operation at a time
  // ===========================================================================

  seq_t [NUM_CONN-1:0] ref_exp_q, ref_rnr_q;
  logic [NUM_CONN-1:0] ref_block_q;
  logic ref_ok, ref_go, ref_ord;
  seq_t exp_now, rnr_now;
  logic block_now;

  assign exp_now   = ref_exp_q[rsp_conn];
  assign rnr_now   = ref_rnr_q[rsp_conn];
  assign block_now = ref_block_q[rsp_conn];
  assign ref_ok    = open_q[rsp_conn] && (gen_q[rsp_conn] == rsp_op.gen);
  assign ref_ord   = ordered_q[rsp_conn];
  assign ref_go    = ref_ok && (!ref_ord || (rsp_op.rsn == exp_now));

  // Values after the operation answered now
  seq_t exp_next, rnr_next;
  logic block_next;

  always_comb begin
    exp_next   = exp_now;
    block_next = block_now;
    rnr_next   = rnr_now;
    if (ref_ok && ref_ord) begin
      if (rsp_op.op == TOP_REDLV) begin
        if (ref_go) begin
          exp_next = exp_now + 1'b1;
          if (block_now && (rnr_now == rsp_op.rsn)) block_next = 1'b0;
        end
      end else if ((rsp_op.op == TOP_PUSH_RNR) || (rsp_op.op == TOP_PULL_RNR)) begin
        block_next = 1'b1;
        if (seq_lt(rsp_op.rsn, exp_now)) exp_next = rsp_op.rsn;
        if (!block_now || seq_lt(rnr_now, rsp_op.rsn)) rnr_next = rsp_op.rsn;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_exp_q   <= '0;
      ref_rnr_q   <= '0;
      ref_block_q <= '0;
    end else begin
      if (admit) begin
        ref_exp_q[admit_conn_i[0]] <= ref_exp_q[admit_conn_i[0]] + 1'b1;
        if (ref_block_q[admit_conn_i[0]] &&
            (ref_rnr_q[admit_conn_i[0]] == ref_exp_q[admit_conn_i[0]])) begin
          ref_block_q[admit_conn_i[0]] <= 1'b0;
        end
      end
      if (ctx_rsp_valid) begin
        ref_exp_q[rsp_conn]   <= exp_next;
        ref_block_q[rsp_conn] <= block_next;
        ref_rnr_q[rsp_conn]   <= rnr_next;
      end
    end
  end

  // Delivered RSNs per connection: each continues the last unless refused since
  logic redlv_q, go_q, ord_q, conn_q;
  seq_t rsn_q;
  seq_t [NUM_CONN-1:0] last_q;
  logic [NUM_CONN-1:0] have_q, refused_q;
  logic delivered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      redlv_q <= 1'b0;
    end else begin
      redlv_q <= ctx_rsp_valid && (rsp_op.op == TOP_REDLV);
    end
  end

  always_ff @(posedge clk_i) begin
    go_q   <= ref_go;
    ord_q  <= ref_ord;
    conn_q <= rsp_conn;
    rsn_q  <= rsp_op.rsn;
  end

  assign delivered = redlv_q && res_go && ord_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      have_q    <= '0;
      refused_q <= '0;
      last_q    <= '0;
    end else begin
      if (admit) begin
        have_q[admit_conn_i[0]]    <= 1'b1;
        refused_q[admit_conn_i[0]] <= 1'b0;
        last_q[admit_conn_i[0]]    <= exp_q[admit_conn_i[0]];
      end
      if (delivered) begin
        have_q[conn_q]    <= 1'b1;
        refused_q[conn_q] <= 1'b0;
        last_q[conn_q]    <= rsn_q;
      end

      // A refusal answered now comes after the delivery decided a cycle ago
      if (ctx_rsp_valid && ref_ok && ref_ord &&
          ((rsp_op.op == TOP_PUSH_RNR) || (rsp_op.op == TOP_PULL_RNR))) begin
        refused_q[rsp_conn] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Induction invariants on unit internals
  // ===========================================================================

  // These name the unit's op queue and stage registers. Without them
  // k-induction cannot rule out queue entries that have no store response
  // behind them.
  logic rsp_d1_q, rsp_d2_q;
  logic conn_d1_q, conn_d2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_d1_q <= 1'b0;
      rsp_d2_q <= 1'b0;
    end else begin
      rsp_d1_q <= ctx_rsp_valid;
      rsp_d2_q <= rsp_d1_q;
    end
  end

  // Reference values after the operations in stages 1 and 2
  seq_t snap1_exp_q, snap1_rnr_q, snap2_exp_q, snap2_rnr_q;
  logic snap1_block_q, snap2_block_q;

  always_ff @(posedge clk_i) begin
    conn_d1_q     <= rsp_conn;
    conn_d2_q     <= conn_d1_q;
    snap1_exp_q   <= exp_next;
    snap1_block_q <= block_next;
    snap1_rnr_q   <= rnr_next;
    snap2_exp_q   <= snap1_exp_q;
    snap2_block_q <= snap1_block_q;
    snap2_rnr_q   <= snap1_rnr_q;
  end

  logic [3:0] queued;
  logic [2:0] body_ptr, body_next;
  word_t s1_word, s2_word;
  logic s1_hit, s2_hit;

  // The oldest operation sits in the head register, the next in the body
  assign queued    = 4'(pipe_valid_q[0]) + 4'(pipe_valid_q[1]);
  assign body_ptr  = u_dut.u_op_q.rd_ptr_q;
  assign body_next = (body_ptr == 3'd6) ? 3'd0 : body_ptr + 1'b1;
  assign s1_word   = u_dut.s1_word_q;
  assign s2_word   = u_dut.s2_word_q;

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert ((u_dut.held_q & (u_dut.held_q - 1'b1)) == '0);
      assert (u_dut.head_v_q == (queued != '0));
      assert (4'(u_dut.u_op_q.count_q) == ((queued == 4'd2) ? 4'd1 : 4'd0));
      assert (body_ptr < 3'd7);
      if (queued == 4'd2) assert (u_dut.u_op_q.wr_ptr_q == body_next);
      else assert (u_dut.u_op_q.wr_ptr_q == body_ptr);
      if (pipe_valid_q[1]) assert (u_dut.op_q == pipe_op_q[1]);
      if (pipe_valid_q[0] && !pipe_valid_q[1]) assert (u_dut.op_q == pipe_op_q[0]);
      if (pipe_valid_q[0] && pipe_valid_q[1]) assert (u_dut.u_op_q.mem_q[body_ptr] == pipe_op_q[0]);
      assert (u_dut.s1_valid_q == rsp_d1_q);
      assert (u_dut.s2_valid_q == rsp_d2_q);
      if (rsp_d1_q) assert (u_dut.s1_conn_q == conn_t'(conn_d1_q));
      if (rsp_d2_q) assert (u_dut.s2_conn_q == conn_t'(conn_d2_q));
      if (rsp_d1_q) begin
        assert ((s1_word.c.gen == gen_q[conn_d1_q]) && (s1_word.c.ordered == ordered_q[conn_d1_q]));
        assert ((s1_word.c.state == CONN_OPEN) == open_q[conn_d1_q]);
        assert (!s1_word.c.fill_v);
        assert (s1_word.c.exp_rsn == snap1_exp_q);
        assert (s1_word.c.rnr_block == snap1_block_q);
        assert (!snap1_block_q || (s1_word.c.rnr_rsn == snap1_rnr_q));
      end
      if (rsp_d2_q) begin
        assert ((s2_word.c.gen == gen_q[conn_d2_q]) && (s2_word.c.ordered == ordered_q[conn_d2_q]));
        assert ((s2_word.c.state == CONN_OPEN) == open_q[conn_d2_q]);
        assert (!s2_word.c.fill_v);
        assert (s2_word.c.exp_rsn == snap2_exp_q);
        assert (s2_word.c.rnr_block == snap2_block_q);
        assert (!snap2_block_q || (s2_word.c.rnr_rsn == snap2_rnr_q));
      end
      if (rsp_d1_q && !(rsp_d2_q && (conn_d2_q == conn_d1_q))) begin
        assert ((ref_exp_q[conn_d1_q] == snap1_exp_q) && (ref_block_q[conn_d1_q] == snap1_block_q));
      end
      if (rsp_d2_q && !u_dut.s2_wr_q) begin
        assert (exp_q[conn_d2_q] == snap2_exp_q);
        assert (block_q[conn_d2_q] == snap2_block_q);
        assert (!block_q[conn_d2_q] || (rnr_q[conn_d2_q] == snap2_rnr_q));
      end
      for (int unsigned k = 0; k < NUM_CONN; k++) begin
        if (ordered_q[k] && have_q[k] && !refused_q[k] && !(redlv_q && go_q && (conn_q == k))) begin
          assert (ref_exp_q[k] == last_q[k] + 1'b1);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Decision of a re-delivery against the reference
      if (redlv_q) assert (res_valid && (res_go == go_q));

      // Each delivery continues the RSN sequence
      if (delivered && have_q[conn_q] && !refused_q[conn_q]) begin
        assert (rsn_q == last_q[conn_q] + 1'b1);
      end

      // Reachability of a restart and of a continued sequence
      cover (delivered && refused_q[conn_q]);
      cover (delivered && have_q[conn_q] && !refused_q[conn_q]);

      // A record lookup issued among the other sources
      cover (op_ready[3] && (pipe_valid_q != '0));

      // The stored state matches the reference between updates
      for (int unsigned k = 0; k < NUM_CONN; k++) begin
        if (!busy_q[0][k] && !busy_q[1][k]) begin
          assert (exp_q[k] == ref_exp_q[k]);
          assert (block_q[k] == ref_block_q[k]);
          assert (!block_q[k] || (rnr_q[k] == ref_rnr_q[k]));
        end
      end
    end
  end

endmodule
