// =============================================================================
// hrm_tx_sched_lock.sv : scheduler tx_ctx requests and write-backs
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_lock
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned NUM_REQ  = 9,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned IDW      = $clog2(NUM_REQ)
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters, each with at most one LOCK in flight
    input  logic    [NUM_REQ-1:0]          req_i,
    input  logic    [NUM_REQ-1:0][CIW-1:0] conn_i,
    output logic    [NUM_REQ-1:0]          take_o,
    output logic    [NUM_REQ-1:0]          rsp_o,
    input  logic    [NUM_REQ-1:0]          wr_req_i,
    input  tx_ctx_t [NUM_REQ-1:0]          wr_data_i,
    output logic    [NUM_REQ-1:0]          wr_grant_o,

    // Request taken and write granted, with the requester's index
    output logic           take_any_o,
    output logic [IDW-1:0] take_id_o,
    output logic           wr_any_o,

    // tx_ctx client
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output ctx_op_e ctx_req_op_o,
    output conn_t   ctx_req_conn_o,
    input  logic    ctx_rsp_valid_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o
);

  // Selects index arrays padded to a power of two, so no index passes the end
  localparam int unsigned PAD = 2 ** IDW;

  logic [PAD-1:0][CIW-1:0] conn_pad;

  always_comb begin
    conn_pad = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      conn_pad[r] = conn_i[r];
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================

  // A requester never locks a connection another requester of this unit
  // holds, so the store never sees two LOCKs of ours on one connection.
  logic [NUM_REQ-1:0] held_q, conflict, elig, grant;
  logic pres_valid_q;
  logic [IDW-1:0] pres_id_q, gid, id;
  logic fire;

  always_comb begin
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      conflict[r] = 1'b0;
      for (int unsigned o = 0; o < NUM_REQ; o++) begin
        if ((o != r) && held_q[o] && (conn_i[o] == conn_i[r])) conflict[r] = 1'b1;
      end
    end
  end

  assign elig = req_i & ~conflict;

  // Round robin that moves past the request taken. A presented request can
  // differ from the current choice, so the mask follows the one that went.
  logic [NUM_REQ-1:0] mask_q, above, taken;

  assign above = elig & mask_q;
  assign grant = (above != '0) ? (above & (~above + 1'b1)) : (elig & (~elig + 1'b1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (fire) begin
      mask_q <= ~((taken << 1) - 1'b1) & ~taken;
    end
  end

  always_comb begin
    gid = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (grant[r]) gid = IDW'(r);
    end
  end

  // The connection of a new grant is taken by the one-hot grant, not by
  // its encoded index, to keep the encoder off the path to the port
  logic [CIW-1:0] grant_conn;

  always_comb begin
    grant_conn = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (grant[r]) grant_conn = grant_conn | conn_i[r];
    end
  end

  // The presented request stays until the store takes it
  assign id              = pres_valid_q ? pres_id_q : gid;
  assign ctx_req_valid_o = pres_valid_q || (elig != '0);
  assign ctx_req_op_o    = CTX_LOCK;
  assign ctx_req_conn_o  = pres_valid_q ? conn_t'(conn_pad[pres_id_q]) : conn_t'(grant_conn);
  assign fire            = ctx_req_valid_o && ctx_req_ready_i;
  assign take_any_o      = fire;
  assign take_id_o       = id;

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_take
    assign taken[r]  = (id == IDW'(r));
    assign take_o[r] = fire && taken[r];
  end

  // Response routing, in request order
  logic tag_out_valid, tag_in_ready;
  logic [IDW-1:0] tag_out_id;
  logic [$clog2(NUM_REQ+1)-1:0] tag_count;

  hrm_fifo #(
      .DEPTH(NUM_REQ),
      .WIDTH(IDW)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fire),
      .in_ready_o (tag_in_ready),
      .in_data_i  (id),
      .out_valid_o(tag_out_valid),
      .out_ready_i(ctx_rsp_valid_i),
      .out_data_o (tag_out_id),
      .count_o    (tag_count)
  );

  for (genvar r = 0; r < NUM_REQ; r++) begin : g_rsp
    assign rsp_o[r] = ctx_rsp_valid_i && (tag_out_id == IDW'(r));
  end

  // ===========================================================================
  // Write-backs, one per cycle
  // ===========================================================================

  hrm_rr_arb #(
      .N(NUM_REQ)
  ) u_wr_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wr_req_i),
      .advance_i(wr_any_o),
      .grant_o  (wr_grant_o)
  );

  // One-hot select of the granted write
  logic [CIW-1:0] wr_conn;

  always_comb begin
    wr_conn       = '0;
    ctx_wr_data_o = '0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (wr_grant_o[r]) begin
        wr_conn       = wr_conn | conn_i[r];
        ctx_wr_data_o = ctx_wr_data_o | wr_data_i[r];
      end
    end
  end

  assign wr_any_o       = (wr_grant_o != '0);
  assign ctx_wr_valid_o = wr_any_o;
  assign ctx_wr_conn_o  = conn_t'(wr_conn);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pres_valid_q <= 1'b0;
      pres_id_q    <= '0;
      held_q       <= '0;
    end else begin
      if (ctx_req_valid_o && !ctx_req_ready_i) begin
        pres_valid_q <= 1'b1;
        pres_id_q    <= id;
      end else begin
        pres_valid_q <= 1'b0;
      end
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        if (fire && (id == IDW'(r))) begin
          held_q[r] <= 1'b1;
        end else if (wr_grant_o[r]) begin
          held_q[r] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_op_o, ctx_req_conn_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_tagged, ctx_rsp_valid_i |-> tag_out_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_tag_room, fire |-> tag_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_tag_bound, tag_count <= $bits(tag_count)'(NUM_REQ), clk_i, rst_ni)
  `HRM_ASSERT(a_one_lock_per_conn, fire |-> ((take_o & conflict) == '0), clk_i, rst_ni)
  `HRM_ASSERT(a_id_range, ctx_req_valid_o |-> (32'(id) < NUM_REQ), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_onehot, $onehot0(grant), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_eligible, (grant & ~elig) == '0, clk_i, rst_ni)

endmodule
