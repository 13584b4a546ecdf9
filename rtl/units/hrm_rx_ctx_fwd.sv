// =============================================================================
// hrm_rx_ctx_fwd.sv : context client forwarding of own writes
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_ctx_fwd
  import hrm_pkg::*;
#(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned HIST  = 4,
    parameter int unsigned OUTST = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Request accepted by the store
    input logic  req_fire_i,
    input conn_t req_conn_i,

    // Response from the store
    input logic             rsp_valid_i,
    input logic [WIDTH-1:0] rsp_data_i,

    // Own write-back this cycle
    input logic              wr_valid_i,
    input conn_t             wr_conn_i,
    input logic  [WIDTH-1:0] wr_data_i,

    // Response with own writes made since the request applied
    output conn_t             rsp_conn_o,
    output logic  [WIDTH-1:0] rsp_data_o
);

  localparam int unsigned CNT_W = $clog2(HIST + 1) + 1;
  localparam int unsigned OQ_W = CONN_W + CNT_W;

  // ===========================================================================
  // Write history, newest first
  // ===========================================================================

  logic  [ HIST-1:0]            hist_valid_q;
  conn_t [ HIST-1:0]            hist_conn_q;
  logic  [ HIST-1:0][WIDTH-1:0] hist_data_q;
  logic  [CNT_W-1:0]            wr_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hist_valid_q <= '0;
      hist_conn_q  <= '0;
      wr_count_q   <= '0;
    end else if (wr_valid_i) begin
      hist_valid_q <= {hist_valid_q[HIST-2:0], 1'b1};
      hist_conn_q  <= {hist_conn_q[HIST-2:0], wr_conn_i};
      wr_count_q   <= wr_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      hist_data_q <= {hist_data_q[HIST-2:0], wr_data_i};
    end
  end

  // ===========================================================================
  // Outstanding requests: connection and write count at acceptance
  // ===========================================================================

  logic                        oq_out_valid;
  logic  [           OQ_W-1:0] oq_out;
  logic                        oq_in_ready;
  conn_t                       oq_conn;
  logic  [          CNT_W-1:0] oq_count;
  logic  [$clog2(OUTST+1)-1:0] unused_oq_level;

  hrm_fifo #(
      .DEPTH(OUTST),
      .WIDTH(OQ_W)
  ) u_outstanding (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_fire_i),
      .in_ready_o (oq_in_ready),
      .in_data_i  ({req_conn_i, wr_count_q}),
      .out_valid_o(oq_out_valid),
      .out_ready_i(rsp_valid_i),
      .out_data_o (oq_out),
      .count_o    (unused_oq_level)
  );

  assign {oq_conn, oq_count} = oq_out;
  assign rsp_conn_o          = oq_conn;

  // ===========================================================================
  // Merge: newest own write to this connection since acceptance
  // ===========================================================================

  logic [CNT_W-1:0] since;
  logic             hit;

  assign since = wr_count_q - oq_count;

  always_comb begin
    rsp_data_o = rsp_data_i;
    hit        = 1'b0;
    for (int unsigned i = 0; i < HIST; i++) begin
      if (!hit && (CNT_W'(i) < since) && hist_valid_q[i] && (hist_conn_q[i] == oq_conn)) begin
        rsp_data_o = hist_data_q[i];
        hit        = 1'b1;
      end
    end
  end

  `HRM_ASSERT(a_outst_room, req_fire_i |-> oq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, rsp_valid_i |-> oq_out_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_hist_depth, rsp_valid_i |-> (since <= CNT_W'(HIST)), clk_i, rst_ni)

endmodule
