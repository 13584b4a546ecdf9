// =============================================================================
// hrm_fv_ctx.sv : proof wrapper of context store ownership
// =============================================================================

module hrm_fv_ctx
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN    = 8,
    parameter  int unsigned WIDTH       = 2,
    parameter  int unsigned NUM_CLIENTS = 2,
    parameter  int unsigned CACHE_SIZE  = 4,
    parameter  int unsigned LOCK_SLOTS  = 2,
    localparam int unsigned CIDX_W      = $clog2(NUM_CONN),
    localparam int unsigned PEND        = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Client requests
    input logic    [NUM_CLIENTS-1:0]            req_valid_i,
    input ctx_op_e [NUM_CLIENTS-1:0]            req_op_i,
    input conn_t   [NUM_CLIENTS-1:0]            req_conn_i,
    input logic    [NUM_CLIENTS-1:0][WIDTH-1:0] req_wdata_i,

    // Client choices: write back an RMW, release a lock, write data
    input logic [NUM_CLIENTS-1:0]            rmw_write_i,
    input logic [NUM_CLIENTS-1:0]            release_i,
    input logic [NUM_CLIENTS-1:0][WIDTH-1:0] wr_data_i
);

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Unit ports used: every port of hrm_ctx_store
  logic [NUM_CLIENTS-1:0] req_ready, rsp_valid, wr_valid;
  logic  [NUM_CLIENTS-1:0][WIDTH-1:0] rsp_data;
  conn_t [NUM_CLIENTS-1:0]            wr_conn;
  logic                               init_done;

  hrm_ctx_store #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (WIDTH),
      .NUM_CLIENTS(NUM_CLIENTS),
      .CACHE_SIZE (CACHE_SIZE),
      .LOCK_SLOTS (LOCK_SLOTS)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(req_valid_i),
      .req_ready_o(req_ready),
      .req_op_i   (req_op_i),
      .req_conn_i (req_conn_i),
      .req_wdata_i(req_wdata_i),
      .rsp_valid_o(rsp_valid),
      .rsp_data_o (rsp_data),
      .wr_valid_i (wr_valid),
      .wr_conn_i  (wr_conn),
      .wr_data_i  (wr_data_i),
      .init_done_o(init_done)
  );

  // ===========================================================================
  // Clients: requests owed a response, RMW write-backs, held locks
  // ===========================================================================

  logic [NUM_CLIENTS-1:0][PEND-1:0] pend_valid_q;
  ctx_op_e [NUM_CLIENTS-1:0][PEND-1:0] pend_op_q;
  logic [NUM_CLIENTS-1:0][PEND-1:0][CIDX_W-1:0] pend_conn_q;
  ctx_op_e [NUM_CLIENTS-1:0] head_op;
  logic [NUM_CLIENTS-1:0][CIDX_W-1:0] head_conn;
  logic [NUM_CLIENTS-1:0] accept;

  // Write-back slots one and two cycles after an RMW response
  logic [NUM_CLIENTS-1:0] wb1_q, wb2_q;
  logic [NUM_CLIENTS-1:0][CIDX_W-1:0] wb1_conn_q, wb2_conn_q;

  // Lock held, or asked for and not yet answered
  logic [NUM_CLIENTS-1:0] held_q, lock_asked;
  logic [NUM_CLIENTS-1:0][CIDX_W-1:0] held_conn_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      accept[c]     = req_valid_i[c] && req_ready[c];
      head_op[c]    = pend_op_q[c][0];
      head_conn[c]  = pend_conn_q[c][0];
      lock_asked[c] = 1'b0;
      for (int unsigned i = 0; i < PEND; i++) begin
        if (pend_valid_q[c][i] && (pend_op_q[c][i] == CTX_LOCK)) lock_asked[c] = 1'b1;
      end
      // A release waits while the RMW write-back has the slot
      wr_valid[c] = (wb2_q[c] && rmw_write_i[c]) || (held_q[c] && release_i[c] && !wb2_q[c]);
      wr_conn[c]  = conn_t'(wb2_q[c] ? wb2_conn_q[c] : held_conn_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      wb1_q        <= '0;
      wb2_q        <= '0;
      held_q       <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        // Shift out the answered head, then append the accepted request
        logic [PEND-1:0] v;
        ctx_op_e [PEND-1:0] o;
        logic [PEND-1:0][CIDX_W-1:0] n;
        v = pend_valid_q[c];
        o = pend_op_q[c];
        n = pend_conn_q[c];
        if (rsp_valid[c]) begin
          v = v >> 1;
          o = o >> $bits(ctx_op_e);
          n = n >> CIDX_W;
        end
        if (accept[c]) begin
          for (int i = PEND - 1; i >= 0; i--) begin
            if (!v[i] && ((i == 0) || v[i-1])) begin
              v[i] = 1'b1;
              o[i] = req_op_i[c];
              n[i] = req_conn_i[c][CIDX_W-1:0];
            end
          end
        end
        pend_valid_q[c] <= v;
        pend_op_q[c]    <= o;
        pend_conn_q[c]  <= n;

        wb1_q[c]        <= rsp_valid[c] && (head_op[c] == CTX_RMW);
        wb1_conn_q[c]   <= head_conn[c];
        wb2_q[c]        <= wb1_q[c];
        wb2_conn_q[c]   <= wb1_conn_q[c];

        if (rsp_valid[c] && (head_op[c] == CTX_LOCK)) begin
          held_q[c]      <= 1'b1;
          held_conn_q[c] <= head_conn[c];
        end else if (held_q[c] && release_i[c] && !wb2_q[c]) begin
          held_q[c] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Client rules
  // ===========================================================================

  logic [NUM_CLIENTS-1:0] req_wait_q;
  ctx_op_e [NUM_CLIENTS-1:0] op_last_q;
  conn_t [NUM_CLIENTS-1:0] conn_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_wait_q <= '0;
    end else begin
      req_wait_q <= req_valid_i & ~req_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    op_last_q   <= req_op_i;
    conn_last_q <= req_conn_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (req_wait_q[c]) begin
        assume (req_valid_i[c] && (req_op_i[c] == op_last_q[c]) && (req_conn_i[c] == conn_last_q[c]));
      end
      // Reads, RMWs and locks only. A client holds one lock at most and sends
      // nothing but reads for the connection it holds.
      assume ((32'(req_conn_i[c]) < NUM_CONN) && (req_op_i[c] != CTX_WRITE));
      if (req_valid_i[c] && (req_op_i[c] == CTX_LOCK)) assume (!held_q[c] && !lock_asked[c]);
      if (req_valid_i[c] && (req_op_i[c] != CTX_READ) && held_q[c]) begin
        assume (req_conn_i[c][CIDX_W-1:0] != held_conn_q[c]);
      end
      if (!req_wait_q[c] && req_valid_i[c]) assume (pend_valid_q[c][PEND-2] == 1'b0);
    end
  end

  // ===========================================================================
  // Reference contents and open updates
  // ===========================================================================

  logic [NUM_CONN-1:0][WIDTH-1:0] ref_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (wr_valid[c]) ref_q[wr_conn[c][CIDX_W-1:0]] <= wr_data_i[c];
      end
    end
  end

  // A connection is open from an RMW or lock response to its write. A
  // client forwards its own write-backs, so only other clients count.
  logic [NUM_CLIENTS-1:0][NUM_CONN-1:0] open, own_wb;

  always_comb begin
    open   = '0;
    own_wb = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (wb1_q[c]) own_wb[c][wb1_conn_q[c]] = 1'b1;
      if (wb2_q[c]) own_wb[c][wb2_conn_q[c]] = 1'b1;
      for (int unsigned d = 0; d < NUM_CLIENTS; d++) begin
        if (d != c) begin
          if (wb1_q[d]) open[c][wb1_conn_q[d]] = 1'b1;
          if (wb2_q[d]) open[c][wb2_conn_q[d]] = 1'b1;
          if (held_q[d]) open[c][held_conn_q[d]] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (rsp_valid[c]) begin
          assert (pend_valid_q[c][0]);
          if (!own_wb[c][head_conn[c]]) assert (rsp_data[c] == ref_q[head_conn[c]]);
          if (head_op[c] != CTX_READ) assert (!open[c][head_conn[c]]);
        end
        for (int unsigned d = c + 1; d < NUM_CLIENTS; d++) begin
          assert (!(wr_valid[c] && wr_valid[d] && (wr_conn[c] == wr_conn[d])));
        end
      end
      cover (rsp_valid[0] && (head_op[0] == CTX_LOCK) && rsp_valid[1] && (head_op[1] == CTX_RMW));
    end
  end

endmodule
