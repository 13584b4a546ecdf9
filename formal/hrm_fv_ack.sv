// =============================================================================
// hrm_fv_ack.sv : proof wrapper of the ACK coalescing bound
// =============================================================================

module hrm_fv_ack
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN    = 2,
    parameter  int unsigned DATA_WIN    = 8,
    parameter  int unsigned REQ_WIN     = 8,
    parameter  int unsigned LAT         = 2,        // store response latency
    parameter  int unsigned RDY_GAP     = 0,        // longest run of ready low
    parameter  int unsigned BOUND       = 5,        // cycles from request to ACK
    parameter  int unsigned TAKEN_BOUND = LAT + 1,  // cycles from acceptance to ACK
    parameter  int unsigned SWEEP_GAP   = 2,        // short, so that visits meet requests
    localparam int unsigned RX_CTX_W    = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    input logic     [1:0] req_valid_i,
    input ack_req_t [1:0] req_i,
    input logic           exp_valid_i,
    input tmr_exp_t       exp_i,
    input logic           tmr_ready_i,
    input logic           pkt_ready_i,

    // Store model: ready, the fields it does not keep, writes by others
    input logic                 ctx_ready_i,
    input logic  [RX_CTX_W-1:0] ctx_free_i,
    input logic                 other_wr_i,
    input conn_t                other_conn_i,
    input logic  [         7:0] other_count_i,

    // Request chosen for the bound
    input logic pick_i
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

  // Unit ports used: req_*, ctx_req_*, ctx_rsp_*, ctx_wr_*, exp_*, tmr_*, pkt_*
  logic [1:0] req_ready;
  logic ctx_req_valid, ctx_rsp_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  logic [RX_CTX_W-1:0] ctx_req_wdata, ctx_rsp_data, ctx_wr_data;
  logic tmr_valid, exp_ready, pkt_valid;
  tmr_cmd_t tmr_cmd;
  ctrl_pkt_t pkt;
  logic [ST_NUM-1:0] unused_stat;

  hrm_ack_gen #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .SWEEP_GAP(SWEEP_GAP)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .ts_i           (ts_i),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_i          (req_i),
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
      .tmr_valid_o    (tmr_valid),
      .tmr_ready_i    (tmr_ready_i),
      .tmr_cmd_o      (tmr_cmd),
      .exp_valid_i    (exp_valid_i),
      .exp_ready_o    (exp_ready),
      .exp_i          (exp_i),
      .pkt_valid_o    (pkt_valid),
      .pkt_ready_i    (pkt_ready_i),
      .pkt_o          (pkt),
      .stat_inc_o     (unused_stat)
  );

  // ===========================================================================
  // Abstract store: count and due flag per connection, fixed latency
  // ===========================================================================

  logic [NUM_CONN-1:0][7:0] count_q;
  logic [NUM_CONN-1:0] due_q;
  logic [LAT-1:0] pipe_valid_q;
  conn_t [LAT-1:0] pipe_conn_q;
  logic [LAT-1:0][1:0] pipe_kind_q;
  conn_t rsp_conn, issue_conn;
  logic [1:0] issue_kind, rsp_kind;
  word_t rsp_word, wr_word;
  logic issue;

  // Operation classes: sends always, sends on a count, a NACK, a sweep visit
  localparam logic [1:0] K_ALWAYS = 2'd0;
  localparam logic [1:0] K_COUNT = 2'd1;
  localparam logic [1:0] K_NACK = 2'd2;
  localparam logic [1:0] K_SWEEP = 2'd3;

  assign issue = ctx_req_valid && ctx_ready_i;
  assign ctx_rsp_valid = pipe_valid_q[LAT-1];
  assign rsp_conn = pipe_conn_q[LAT-1];
  assign rsp_kind = pipe_kind_q[LAT-1];

  // The operation taken, from the port that saw ready. With no port
  // taken it is a sweep visit.
  always_comb begin
    issue_conn = exp_ready ? conn_t'(exp_i.index) : ctx_req_conn;
    issue_kind = exp_ready ? K_COUNT : K_SWEEP;
    for (int p = 1; p >= 0; p--) begin
      if (req_ready[p] && (req_i[p].reason != AR_ARM)) begin
        issue_conn = req_i[p].conn;
        issue_kind = (req_i[p].reason == AR_NACK) ? K_NACK :
                     ((req_i[p].reason == AR_THRESHOLD) ? K_COUNT : K_ALWAYS);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[LAT-2:0], issue};
    end
  end

  always_ff @(posedge clk_i) begin
    pipe_conn_q <= {pipe_conn_q[LAT-2:0], issue_conn};
    pipe_kind_q <= {pipe_kind_q[LAT-2:0], issue_kind};
  end

  always_comb begin
    rsp_word             = word_t'(ctx_free_i);
    rsp_word.c.state     = CONN_OPEN;
    rsp_word.c.ack_count = count_q[rsp_conn[0]];
    rsp_word.c.ack_due   = due_q[rsp_conn[0]];
  end

  assign ctx_rsp_data = rsp_word;
  assign wr_word      = word_t'(ctx_wr_data);

  // Connections between response and write-back take no other update
  logic [1:0][NUM_CONN-1:0] busy_q;
  logic [NUM_CONN-1:0] busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      busy_q[0] <= ctx_rsp_valid ? NUM_CONN'(1) << rsp_conn[0] : '0;
      busy_q[1] <= busy_q[0];
    end
  end

  assign busy = busy_q[0] | busy_q[1] | (ctx_rsp_valid ? NUM_CONN'(1) << rsp_conn[0] : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      due_q   <= '0;
    end else begin
      if (other_wr_i) begin
        count_q[other_conn_i[0]] <= other_count_i;
      end
      if (ctx_wr_valid) begin
        count_q[ctx_wr_conn[0]] <= wr_word.c.ack_count;
        due_q[ctx_wr_conn[0]]   <= wr_word.c.ack_due;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  logic [$clog2(RDY_GAP+1):0] ctx_wait_q, out_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wait_q <= '0;
      out_wait_q <= '0;
    end else begin
      ctx_wait_q <= (ctx_req_valid && !ctx_ready_i) ? ctx_wait_q + 1'b1 : '0;
      out_wait_q <= (pkt_valid && !pkt_ready_i) ? out_wait_q + 1'b1 : '0;
    end
  end

  // Held inputs, registered to state the hold rule
  logic [1:0] req_wait_q;
  ack_req_t [1:0] req_last_q;
  logic exp_wait_q;
  tmr_exp_t exp_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= '0;
      exp_wait_q <= 1'b0;
    end else begin
      req_wait_q <= req_valid_i & ~req_ready;
      exp_wait_q <= exp_valid_i && !exp_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    req_last_q <= req_i;
    exp_last_q <= exp_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);

    // Fair readies, held high when the gap is zero
    if (32'(ctx_wait_q) >= RDY_GAP) assume (!ctx_req_valid || ctx_ready_i);
    if (32'(out_wait_q) >= RDY_GAP) assume (!pkt_valid || pkt_ready_i);

    // Valid held with stable payload, connections in range
    for (int unsigned p = 0; p < 2; p++) begin
      if (req_wait_q[p]) assume (req_valid_i[p] && (req_i[p] == req_last_q[p]));
      assume ((32'(req_i[p].conn) < NUM_CONN) && (32'(req_i[p].reason) <= 4));
    end
    if (exp_wait_q) assume (exp_valid_i && (exp_i == exp_last_q));
    assume ((exp_i.kind == TMR_ACK) && (32'(exp_i.index) < NUM_CONN));

    // Parser writes set a nonzero count, never inside an update
    assume ((32'(other_conn_i) < NUM_CONN) && (other_count_i != '0));
    if (other_wr_i) assume (!busy[other_conn_i[0]] && !ctx_wr_valid);
  end

  // ===========================================================================
  // Reference count, one operation at a time
  // ===========================================================================

  logic [NUM_CONN-1:0][7:0] ref_count_q;
  logic [7:0] count_now, count_next;

  assign count_now = ref_count_q[rsp_conn[0]];
  assign count_next = ((rsp_kind == K_ALWAYS) || ((rsp_kind == K_COUNT) && (count_now != '0))) ?
                      8'd0 : count_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_count_q <= '0;
    end else begin
      if (other_wr_i) ref_count_q[other_conn_i[0]] <= other_count_i;
      if (ctx_rsp_valid) ref_count_q[rsp_conn[0]] <= count_next;
    end
  end

  // ===========================================================================
  // Induction invariants on unit internals
  // ===========================================================================

  // These name the unit's op queue, stage registers and counts. Without them
  // k-induction cannot rule out queue entries that have no store response
  // behind them.
  typedef struct packed {
    logic [1:0] op;
    logic       limited;
    ack_req_t   req;
  } op_image_t;

  logic rsp_d1_q, rsp_d2_q;
  logic conn_d1_q, conn_d2_q;
  logic [7:0] snap1_q, snap2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_d1_q <= 1'b0;
      rsp_d2_q <= 1'b0;
    end else begin
      rsp_d1_q <= ctx_rsp_valid;
      rsp_d2_q <= rsp_d1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    conn_d1_q <= rsp_conn[0];
    conn_d2_q <= conn_d1_q;
    snap1_q   <= count_next;
    snap2_q   <= snap1_q;
  end

  function automatic logic [1:0] kind_of(op_image_t op);
    if (op.op == 2'd3) return K_SWEEP;
    if (op.op == 2'd2) return K_NACK;
    if ((op.op == 2'd1) || (op.req.reason == AR_THRESHOLD)) return K_COUNT;
    return K_ALWAYS;
  endfunction

  logic [3:0] queued;
  logic [2:0] head_ptr, next_ptr;
  op_image_t head_op, next_op;
  word_t s1_word, s2_word;

  assign queued   = 4'(pipe_valid_q[0]) + 4'(pipe_valid_q[1]);
  assign head_ptr = u_dut.u_op_q.rd_ptr_q;
  assign next_ptr = head_ptr + 1'b1;
  assign head_op  = u_dut.u_op_q.mem_q[head_ptr];
  assign next_op  = u_dut.u_op_q.mem_q[next_ptr];
  assign s1_word  = u_dut.s1_word_q;
  assign s2_word  = u_dut.s2_word_q;

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert ((u_dut.held_q & (u_dut.held_q - 1'b1)) == '0);
      assert (u_dut.u_op_q.count_q == queued);
      assert (u_dut.u_op_q.wr_ptr_q == head_ptr + 3'(queued));
      assert (32'(u_dut.infl_q) == 32'(queued));
      assert (32'(u_dut.oq_count) + 32'(u_dut.infl_q) <= 4);
      assert (u_dut.u_out_q.wr_ptr_q == u_dut.u_out_q.rd_ptr_q + 2'(u_dut.u_out_q.count_q));
      if (pipe_valid_q[1]) begin
        assert ((head_op.req.conn == pipe_conn_q[1]) && (kind_of(head_op) == pipe_kind_q[1]));
      end
      if (pipe_valid_q[0] && !pipe_valid_q[1]) begin
        assert ((head_op.req.conn == pipe_conn_q[0]) && (kind_of(head_op) == pipe_kind_q[0]));
      end
      if (pipe_valid_q[0] && pipe_valid_q[1]) begin
        assert ((next_op.req.conn == pipe_conn_q[0]) && (kind_of(next_op) == pipe_kind_q[0]));
      end
      assert ((32'(u_dut.sweep_conn_q) < NUM_CONN) && (!u_dut.sweep_late_q || u_dut.sweep_due_q));
      assert (u_dut.s1_valid_q == rsp_d1_q);
      assert (u_dut.s2_valid_q == rsp_d2_q);
      if (!rsp_d1_q) assert (!u_dut.s1_wr_q);
      if (!rsp_d2_q) assert (!u_dut.s2_wr_q);
      if (rsp_d1_q) begin
        assert (u_dut.s1_conn_q == conn_t'(conn_d1_q));
        assert ((s1_word.c.state == CONN_OPEN) && (s1_word.c.ack_count == snap1_q));
        assert (ref_count_q[conn_d1_q] == snap1_q);
      end
      if (rsp_d2_q) begin
        assert (u_dut.s2_conn_q == conn_t'(conn_d2_q));
        assert ((s2_word.c.state == CONN_OPEN) && (s2_word.c.ack_count == snap2_q));
      end
      if (rsp_d1_q && !u_dut.s1_wr_q && !(rsp_d2_q && (conn_d2_q == conn_d1_q))) begin
        assert (count_q[conn_d1_q] == snap1_q);
      end
      if (rsp_d2_q && !u_dut.s2_wr_q) assert (count_q[conn_d2_q] == snap2_q);
      for (int unsigned k = 0; k < NUM_CONN; k++) begin
        if (!busy_q[0][k] && !busy_q[1][k]) assert (count_q[k] == ref_count_q[k]);
      end
    end
  end

  // ===========================================================================
  // Bound from a threshold request to an ACK of its connection
  // ===========================================================================

  logic track_q, taken_q, start, take, ack_out;
  conn_t track_conn_q;
  logic [7:0] age_q, since_q;

  // The parser writes the raised count with its threshold request
  assign start = !track_q && pick_i && req_valid_i[0] && !req_wait_q[0] &&
                 (req_i[0].reason == AR_THRESHOLD);
  assign take = (start || (track_q && !taken_q)) && req_ready[0];
  assign ack_out = pkt_valid && pkt_ready_i && (pkt.conn == track_conn_q) &&
                   (pkt.pkt_type != PKT_NACK);

  always_comb begin
    if (start) assume (other_wr_i && (other_conn_i == req_i[0].conn));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q      <= 1'b0;
      taken_q      <= 1'b0;
      track_conn_q <= '0;
      age_q        <= '0;
      since_q      <= '0;
    end else if (start) begin
      track_q      <= 1'b1;
      taken_q      <= take;
      track_conn_q <= req_i[0].conn;
      age_q        <= '0;
      since_q      <= '0;
    end else if (track_q) begin
      track_q <= !ack_out;
      taken_q <= !ack_out && (taken_q || take);
      age_q   <= age_q + 1'b1;
      since_q <= taken_q ? since_q + 1'b1 : '0;
    end
  end

  // Bounds from the first cycle the request is presented and from the cycle
  // it is taken
  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!track_q || (32'(age_q) < BOUND));
      assert (!taken_q || (32'(since_q) < TAKEN_BOUND));
      cover (track_q && ack_out);
      cover (track_q && ack_out && (32'(age_q) == BOUND - 1));
      cover (taken_q && ack_out && (32'(since_q) == TAKEN_BOUND - 1));
      cover (track_q && u_dut.sweep_issue && u_dut.sweep_late_q && (u_dut.cand != '0));
    end
  end

endmodule
