// =============================================================================
// hrm_fv_lock.sv : proof wrapper of the scheduler's connection locks
// =============================================================================

module hrm_fv_lock
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 4,
    parameter  int unsigned NUM_REQ  = 3,
    // Ready cycles a request on a free connection waits at most
    parameter  int unsigned BOUND    = NUM_REQ - 1,
    localparam int unsigned TAGS     = NUM_REQ,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned IDW      = $clog2(NUM_REQ),
    localparam int unsigned PEND_W   = $clog2(TAGS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic    [NUM_REQ-1:0]          req_i,
    input logic    [NUM_REQ-1:0][CIW-1:0] conn_i,
    input logic    [NUM_REQ-1:0]          wr_req_i,
    input tx_ctx_t [NUM_REQ-1:0]          wr_data_i,

    // Store model: ready and response
    input logic ctx_req_ready_i,
    input logic ctx_rsp_valid_i
);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic [NUM_REQ-1:0] take, rsp, wr_grant;
  logic take_any, wr_any;
  logic [IDW-1:0] take_id;
  logic ctx_req_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  tx_ctx_t ctx_wr_data;

  hrm_tx_sched_lock #(
      .NUM_CONN(NUM_CONN),
      .NUM_REQ (NUM_REQ)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_i          (req_i),
      .conn_i         (conn_i),
      .take_o         (take),
      .rsp_o          (rsp),
      .wr_req_i       (wr_req_i),
      .wr_data_i      (wr_data_i),
      .wr_grant_o     (wr_grant),
      .take_any_o     (take_any),
      .take_id_o      (take_id),
      .wr_any_o       (wr_any),
      .ctx_req_valid_o(ctx_req_valid),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_op_o   (ctx_req_op),
      .ctx_req_conn_o (ctx_req_conn),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_wr_valid_o (ctx_wr_valid),
      .ctx_wr_conn_o  (ctx_wr_conn),
      .ctx_wr_data_o  (ctx_wr_data)
  );

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Holders and requests in flight
  // ===========================================================================

  logic [NUM_REQ-1:0] own_q;
  logic [NUM_REQ-1:0][CIW-1:0] own_conn_q;
  logic [NUM_REQ-1:0][PEND_W-1:0] pend_q;
  logic [PEND_W-1:0] pend_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q      <= '0;
      own_conn_q <= '0;
      pend_q     <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (take[r]) begin
          own_q[r]      <= 1'b1;
          own_conn_q[r] <= conn_i[r];
        end else if (wr_grant[r]) begin
          own_q[r] <= 1'b0;
        end
        pend_q[r] <= pend_q[r] + PEND_W'(take[r]) - PEND_W'(rsp[r]);
      end
    end
  end

  always_comb begin
    pend_total = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) pend_total = pend_total + pend_q[r];
  end

  // Requesters in take order, a shift register in place of the unit's FIFO
  logic [TAGS-1:0][IDW-1:0] order_q;
  logic [PEND_W-1:0] order_count_q, order_count;
  logic [IDW-1:0] take_index;

  assign order_count = order_count_q - PEND_W'(ctx_rsp_valid_i);

  always_comb begin
    take_index = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (take[r]) take_index = IDW'(r);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      if (ctx_rsp_valid_i) begin
        for (int unsigned t = 0; t + 1 < TAGS; t++) order_q[t] <= order_q[t+1];
      end
      if (take_any) order_q[order_count] <= take_index;
      order_count_q <= order_count + PEND_W'(take_any);
    end
  end

  // Cycles a request has waited with the store ready and its connection free
  logic [NUM_REQ-1:0] blocked;
  logic [NUM_REQ-1:0][3:0] wait_q;

  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      blocked[r] = 1'b0;
      for (int unsigned o = 0; o < NUM_REQ; o++) begin
        if ((o != r) && own_q[o] && (own_conn_q[o] == conn_i[r])) blocked[r] = 1'b1;
      end
    end
  end

  logic wait_full;

  always_comb begin
    wait_full = 1'b0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (32'(wait_q[r]) == BOUND) wait_full = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (req_i[r] && !take[r] && !blocked[r] && ctx_req_ready_i) wait_q[r] <= wait_q[r] + 1'b1;
        else wait_q[r] <= '0;
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================

  // Requests hold until taken, write requests until granted
  logic [NUM_REQ-1:0] req_wait_q, wr_wait_q;
  logic [NUM_REQ-1:0][CIW-1:0] conn_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= '0;
      wr_wait_q  <= '0;
    end else begin
      req_wait_q <= req_i & ~take;
      wr_wait_q  <= wr_req_i & ~wr_grant;
    end
  end

  always_ff @(posedge clk_i) begin
    conn_last_q <= conn_i;
  end

  // A holder keeps its connection and requests nothing before the cycle its
  // write-back is granted, in which it may lock the connection again. A
  // requester has at most one LOCK in flight.
  always_comb begin
    if (init_q) assume (!rst_ni);
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      assume (32'(conn_i[r]) < NUM_CONN);
      if (req_wait_q[r]) begin
        assume (req_i[r] && (conn_i[r] == conn_last_q[r]));
      end
      if (wr_wait_q[r]) assume (wr_req_i[r]);
      if (own_q[r]) assume (conn_i[r] == own_conn_q[r]);
      if (own_q[r] && !wr_grant[r]) assume (!req_i[r]);
      if (wr_req_i[r]) assume (own_q[r] && (pend_q[r] == '0));
      if (req_i[r]) assume (pend_q[r] == '0);
    end
    if (ctx_rsp_valid_i) assume (pend_total != '0);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        // Never two holders of one connection
        for (int unsigned o = 0; o < NUM_REQ; o++) begin
          if ((o != r) && own_q[r] && own_q[o]) assert (own_conn_q[r] != own_conn_q[o]);
          if ((o != r) && take[r] && own_q[o]) assert (conn_i[r] != own_conn_q[o]);
        end

        // Each response goes to the oldest request taken
        if (rsp[r]) assert ((order_count_q != '0) && (order_q[0] == IDW'(r)));

        // A write-back carries its holder's connection
        if (wr_grant[r]) assert (ctx_wr_valid && (ctx_wr_conn == conn_t'(own_conn_q[r])));
      end

      assert ((take & (take - 1'b1)) == '0);
      assert ((wr_grant & (wr_grant - 1'b1)) == '0);
      assert ((rsp & (rsp - 1'b1)) == '0);
      assert ((take & ~req_i) == '0);
      assert ((wr_grant & ~wr_req_i) == '0);
      assert (ctx_wr_valid == (wr_grant != '0));
      assert (take_any == (take != '0));
      if (take_any) assert (take == (NUM_REQ'(1) << take_id));
      if (ctx_rsp_valid_i) assert (rsp != '0);
      if (take_any) assert (32'(pend_total) < TAGS);
      if (take_any) assert (ctx_req_op == CTX_LOCK);
      if (take_any) assert (ctx_req_conn == conn_t'(conn_i[take_id]));

      // A request goes out within BOUND + 1 ready cycles, as round robin
      // gives, because the arbiter moves past the request that went out
      for (int unsigned r = 0; r < NUM_REQ; r++) assert (32'(wait_q[r]) <= BOUND);

      // Reachability: every requester holding a lock, every tag in flight, a
      // lock taken again in its write-back cycle, and a request that waits
      // the whole bound
      cover (own_q == '1);
      cover (pend_total == PEND_W'(TAGS));
      cover (wr_any && take_any);
      cover ((take & wr_grant) != '0);
      cover (wait_full);
    end
  end

endmodule
