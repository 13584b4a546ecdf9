// =============================================================================
// hrm_ctx_store.sv : banked connection context store
// =============================================================================

`include "hrm_assert.svh"

module hrm_ctx_store
  import hrm_pkg::*;
#(
    parameter int unsigned             NUM_CONN     = 1024,
    parameter int unsigned             WIDTH        = 64,
    parameter int unsigned             NUM_CLIENTS  = 4,
    parameter int unsigned             CACHE_SIZE   = 64,
    // Context written by the init sweep
    parameter logic        [WIDTH-1:0] CLOSED_VALUE = '0,
    // Locks held or draining at once, per bank
    parameter int unsigned             LOCK_SLOTS   = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Client requests, client 0 has the highest priority
    input  logic    [NUM_CLIENTS-1:0]            req_valid_i,
    output logic    [NUM_CLIENTS-1:0]            req_ready_o,
    input  ctx_op_e [NUM_CLIENTS-1:0]            req_op_i,
    input  conn_t   [NUM_CLIENTS-1:0]            req_conn_i,
    input  logic    [NUM_CLIENTS-1:0][WIDTH-1:0] req_wdata_i,

    // Responses to READ, RMW and LOCK, in request order per client
    output logic [NUM_CLIENTS-1:0]            rsp_valid_o,
    output logic [NUM_CLIENTS-1:0][WIDTH-1:0] rsp_data_o,

    // Write-back of RMW (two cycles after the response) and LOCK (any time)
    input logic  [NUM_CLIENTS-1:0]            wr_valid_i,
    input conn_t [NUM_CLIENTS-1:0]            wr_conn_i,
    input logic  [NUM_CLIENTS-1:0][WIDTH-1:0] wr_data_i,

    output logic init_done_o
);

  localparam int unsigned CONN_IDX_W = $clog2(NUM_CONN);
  localparam int unsigned DEPTH = NUM_CONN / 2;
  localparam int unsigned BANK_AW = CONN_IDX_W - 1;
  localparam int unsigned CLI_W = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;

  // Two equal banks and a power-of-two cache that fits in them
  if (((NUM_CONN % 2) != 0) || (CACHE_SIZE < 4) || ((CACHE_SIZE & (CACHE_SIZE - 1)) != 0)
      || (CACHE_SIZE > NUM_CONN)) begin : g_bad_size
    $error("hrm_ctx_store: NUM_CONN must be even and CACHE_SIZE a power of two up to NUM_CONN");
  end

  // ===========================================================================
  // Init sweep
  // ===========================================================================

  logic               sweep_q;
  logic [BANK_AW-1:0] sweep_addr_q;
  logic               init_done_q;
  logic               init_done_d;

  assign init_done_d = init_done_q || (sweep_q && (sweep_addr_q == BANK_AW'(DEPTH - 1)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
      init_done_q  <= 1'b0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      sweep_q      <= !init_done_d;
      init_done_q  <= init_done_d;
    end
  end

  assign init_done_o = init_done_q;

  // ===========================================================================
  // Request queues
  // ===========================================================================

  // Each client's requests wait in a two-entry queue, so req_ready_o comes
  // from a register and the arbiters see registered connections
  logic [NUM_CLIENTS-1:0] head_valid, head_urgent, grant;
  ctx_op_e [NUM_CLIENTS-1:0]                 head_op;
  logic    [NUM_CLIENTS-1:0][CONN_IDX_W-1:0] head_conn;
  logic    [NUM_CLIENTS-1:0][     WIDTH-1:0] taken_wdata;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_queue
    hrm_ctx_store_queue #(
        .WIDTH  (WIDTH),
        .INDEX_W(CONN_IDX_W)
    ) u_queue (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .accept_en_i  (init_done_d),
        .req_valid_i  (req_valid_i[c]),
        .req_ready_o  (req_ready_o[c]),
        .req_op_i     (req_op_i[c]),
        .req_conn_i   (req_conn_i[c][CONN_IDX_W-1:0]),
        .req_wdata_i  (req_wdata_i[c]),
        .head_valid_o (head_valid[c]),
        .head_op_o    (head_op[c]),
        .head_conn_o  (head_conn[c]),
        .head_urgent_o(head_urgent[c]),
        .grant_i      (grant[c]),
        .taken_wdata_o(taken_wdata[c])
    );
  end

  // ===========================================================================
  // Banks by connection bit 0
  // ===========================================================================

  logic [1:0][NUM_CLIENTS-1:0] bank_req_valid, bank_grant;
  logic [1:0][NUM_CLIENTS-1:0] bank_wr_valid, bank_wr_rmw, bank_wr_release;
  logic [NUM_CLIENTS-1:0][BANK_AW-1:0] req_addr, wr_addr;
  logic [1:0]            bank_rsp_valid;
  logic [1:0][CLI_W-1:0] bank_rsp_client;
  logic [1:0][WIDTH-1:0] bank_rsp_data;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      req_addr[c] = head_conn[c][CONN_IDX_W-1:1];
      wr_addr[c]  = wr_conn_i[c][CONN_IDX_W-1:1];
      for (int unsigned b = 0; b < 2; b++) begin
        bank_req_valid[b][c] = head_valid[c] && (head_conn[c][0] == 1'(b));
        bank_wr_valid[b][c]  = wr_valid_i[c] && (wr_conn_i[c][0] == 1'(b));
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    hrm_ctx_store_bank #(
        .DEPTH        (DEPTH),
        .WIDTH        (WIDTH),
        .NUM_CLIENTS  (NUM_CLIENTS),
        .CACHE_ENTRIES(CACHE_SIZE / 2),
        .LOCK_SLOTS   (LOCK_SLOTS),
        .CLOSED_VALUE (CLOSED_VALUE)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .sweep_i      (sweep_q),
        .sweep_addr_i (sweep_addr_q),
        .enable_i     (init_done_q),
        .req_valid_i  (bank_req_valid[b]),
        .req_urgent_i (head_urgent),
        .req_op_i     (head_op),
        .req_addr_i   (req_addr),
        .grant_o      (bank_grant[b]),
        .taken_wdata_i(taken_wdata),
        .wr_valid_i   (bank_wr_valid[b]),
        .wr_addr_i    (wr_addr),
        .wr_data_i    (wr_data_i),
        .wr_rmw_o     (bank_wr_rmw[b]),
        .wr_release_o (bank_wr_release[b]),
        .rsp_valid_o  (bank_rsp_valid[b]),
        .rsp_client_o (bank_rsp_client[b]),
        .rsp_data_o   (bank_rsp_data[b])
    );
  end

  assign grant = bank_grant[0] | bank_grant[1];

  // ===========================================================================
  // Responses
  // ===========================================================================

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      logic from_bank1;
      from_bank1     = bank_rsp_valid[1] && (bank_rsp_client[1] == CLI_W'(c));
      rsp_valid_o[c] = from_bank1 || (bank_rsp_valid[0] && (bank_rsp_client[0] == CLI_W'(c)));
      rsp_data_o[c]  = from_bank1 ? bank_rsp_data[1] : bank_rsp_data[0];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_ready_after_init, (req_ready_o != '0) |-> init_done_q, clk_i, rst_ni)
  `HRM_ASSERT(a_init_stays_done, init_done_q |=> init_done_q, clk_i, rst_ni)

  // Both banks never answer one client in the same cycle
  `HRM_ASSERT(
      a_one_bank_rsp,
      !(bank_rsp_valid[0] && bank_rsp_valid[1] && (bank_rsp_client[0] == bank_rsp_client[1])),
      clk_i, rst_ni)

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic       rsp_expected;
    logic [2:0] rsp_due_q;
    assign rsp_expected = grant[c] && (head_op[c] != CTX_WRITE);

    // Responses owed, by cycles since the grant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_due_q <= '0;
      end else begin
        rsp_due_q <= {rsp_due_q[1:0], rsp_expected};
      end
    end

    `HRM_ASSERT_HANDSHAKE(a_req, req_valid_i[c], req_ready_o[c], {
                          req_op_i[c], req_conn_i[c], req_wdata_i[c]}, clk_i, rst_ni)
    `HRM_ASSERT(a_rsp_has_req, rsp_valid_o[c] |-> rsp_due_q[2], clk_i, rst_ni)
    `HRM_ASSERT(a_req_has_rsp, rsp_due_q[2] |-> rsp_valid_o[c], clk_i, rst_ni)
    `HRM_ASSERT(a_one_grant, !(bank_grant[0][c] && bank_grant[1][c]), clk_i, rst_ni)
    `HRM_ASSERT(a_req_conn_range, req_valid_i[c] |-> (32'(req_conn_i[c]) < NUM_CONN), clk_i, rst_ni)
    `HRM_ASSERT(a_wr_conn_range, wr_valid_i[c] |-> (32'(wr_conn_i[c]) < NUM_CONN), clk_i, rst_ni)
    // A write is either the RMW write-back in its slot or a lock release
    `HRM_ASSERT(a_wr_slot_or_lock,
                wr_valid_i[c] |-> ((bank_wr_rmw[0][c] || bank_wr_rmw[1][c])
                                   != (bank_wr_release[0][c] || bank_wr_release[1][c])),
                clk_i, rst_ni)
  end

endmodule
