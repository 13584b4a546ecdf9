// =============================================================================
// hrm_tx_fmt_errq.sv : read-error reports, one per descriptor
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_errq
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Packet done with a read error, never refused
    input  logic  add_valid_i,
    input  desc_t add_desc_i,
    input  conn_t add_conn_i,
    // The descriptor already waits here, so the caller drops its reference
    output logic  add_merged_o,

    // Report to the acknowledgment processor
    output logic     rpt_valid_o,
    input  logic     rpt_ready_i,
    output tx_done_t rpt_o,

    // Send reference held from the add until the report is taken
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o
);

  localparam int unsigned DIDX_W = (POOL > 1) ? $clog2(POOL) : 1;
  localparam int unsigned CIDX_W = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1;
  localparam int unsigned ENTRY_W = DIDX_W + CIDX_W;
  localparam int unsigned CNT_W = $clog2(POOL + 1);

  // ===========================================================================
  // Waiting descriptors
  // ===========================================================================

  // A descriptor holds at most one entry, so POOL entries never overflow
  logic [  POOL-1:0] waiting_q;
  logic [DIDX_W-1:0] add_index;
  logic              add_new;
  logic              pop;

  assign add_index    = add_desc_i[DIDX_W-1:0];
  assign add_merged_o = add_valid_i && waiting_q[add_index];
  assign add_new      = add_valid_i && !waiting_q[add_index];

  logic              head_valid;
  logic [DIDX_W-1:0] head_desc;
  logic [CIDX_W-1:0] head_conn;
  logic              in_ready;
  logic [ CNT_W-1:0] count;

  hrm_fifo_ram #(
      .DEPTH(POOL),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (add_new),
      .in_ready_o (in_ready),
      .in_data_i  ({add_index, add_conn_i[CIDX_W-1:0]}),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o ({head_desc, head_conn}),
      .count_o    (count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      if (pop) waiting_q[head_desc] <= 1'b0;
      if (add_new) waiting_q[add_index] <= 1'b1;
    end
  end

  // ===========================================================================
  // Report, then the held reference
  // ===========================================================================

  logic reported_q;

  assign rpt_valid_o = head_valid && !reported_q;
  assign rpt_o       = '{desc: desc_t'(head_desc), conn: conn_t'(head_conn), read_err: 1'b1};
  assign ref_valid_o = head_valid && reported_q;
  assign ref_o       = '{desc: desc_t'(head_desc), kind: REF_SEND, take: 1'b0};
  assign pop         = ref_valid_o && ref_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= 1'b0;
    end else if (pop) begin
      reported_q <= 1'b0;
    end else if (rpt_valid_o && rpt_ready_i) begin
      reported_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [CNT_W-1:0] unused_count;
  assign unused_count = count;

  `HRM_ASSERT(a_room, add_new |-> in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range, add_valid_i |-> (32'(add_desc_i) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, add_valid_i |-> (32'(add_conn_i) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_head_waiting, head_valid |-> waiting_q[head_desc], clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rpt, rpt_valid_o, rpt_ready_i, rpt_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)

endmodule
