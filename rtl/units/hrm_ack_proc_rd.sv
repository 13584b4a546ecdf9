// =============================================================================
// hrm_ack_proc_rd.sv : descriptor reads of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_rd
  import hrm_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // Requests of the sequencer for one descriptor
    input  logic         fields_i,
    input  logic         static_i,
    input  logic         link_i,
    input  logic         time_i,
    input  desc_t        desc_i,
    input  logic         st_take_i,
    input  logic         psn_take_i,
    output desc_static_t st_o,
    output desc_psn_t    psn_o,
    output logic         st_wait_o,
    output logic         psn_wait_o,
    output logic         lk_wait_o,
    output logic         tm_rsp_valid_o,
    output time_t        tm_sent_o,

    // Release walk, which reads when the sequencer has no read waiting
    input  logic  td_st_valid_i,
    output logic  td_st_ready_o,
    input  desc_t td_st_desc_i,
    output logic  td_st_rsp_o,
    input  logic  td_lk_valid_i,
    output logic  td_lk_ready_o,
    input  desc_t td_lk_desc_i,
    output logic  td_lk_rsp_o,

    // Answers that belong to the sequencer
    output logic st_rsp_valid_o,
    output logic lk_rsp_valid_o,

    // Descriptor store
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         psn_rd_valid_o,
    input  logic         psn_rd_ready_i,
    output desc_t        psn_rd_desc_o,
    input  logic         psn_rsp_valid_i,
    input  desc_psn_t    psn_rsp_data_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    output logic         time_rd_valid_o,
    input  logic         time_rd_ready_i,
    output desc_t        time_rd_desc_o,
    input  logic         time_rsp_valid_i,
    input  desc_time_t   time_rsp_data_i
);

  // ===========================================================================
  // Requests and answers
  // ===========================================================================

  logic         st_pend_q;
  logic         psn_pend_q;
  logic         lk_pend_q;
  logic         tm_pend_q;
  logic         st_wait_q;
  logic         psn_wait_q;
  logic         lk_wait_q;
  desc_static_t st_q;
  desc_psn_t    psn_q;

  // Owners of the reads in flight on the static and link ports, the walk
  // when set. Each side has at most one read out on a port.
  logic st_walk, lk_walk, st_walk_q, lk_walk_q;
  logic st_own_valid, lk_own_valid, st_own, lk_own, st_own_room, lk_own_room;
  logic s_st_rsp, s_lk_rsp;
  logic [1:0] unused_st_own_level, unused_lk_own_level;

  assign st_walk  = st_walk_q || (!st_pend_q && td_st_valid_i);
  assign lk_walk  = lk_walk_q || (!lk_pend_q && td_lk_valid_i);
  assign s_st_rsp = st_rsp_valid_i && !st_own;
  assign s_lk_rsp = lk_rsp_valid_i && !lk_own;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(1)
  ) u_st_own (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_rd_valid_o && st_rd_ready_i),
      .in_ready_o (st_own_room),
      .in_data_i  (st_walk),
      .out_valid_o(st_own_valid),
      .out_ready_i(st_rsp_valid_i),
      .out_data_o (st_own),
      .count_o    (unused_st_own_level)
  );

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(1)
  ) u_lk_own (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_rd_valid_o && lk_rd_ready_i),
      .in_ready_o (lk_own_room),
      .in_data_i  (lk_walk),
      .out_valid_o(lk_own_valid),
      .out_ready_i(lk_rsp_valid_i),
      .out_data_o (lk_own),
      .count_o    (unused_lk_own_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_walk_q <= 1'b0;
      lk_walk_q <= 1'b0;
    end else begin
      st_walk_q <= st_walk && td_st_valid_i && !st_rd_ready_i;
      lk_walk_q <= lk_walk && td_lk_valid_i && !lk_rd_ready_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_pend_q  <= 1'b0;
      psn_pend_q <= 1'b0;
      lk_pend_q  <= 1'b0;
      tm_pend_q  <= 1'b0;
      st_wait_q  <= 1'b0;
      psn_wait_q <= 1'b0;
      lk_wait_q  <= 1'b0;
    end else begin
      if (st_pend_q && st_rd_ready_i && !st_walk) st_pend_q <= 1'b0;
      if (psn_rd_valid_o && psn_rd_ready_i) psn_pend_q <= 1'b0;
      if (s_st_rsp) st_wait_q <= 1'b0;
      if (psn_rsp_valid_i) psn_wait_q <= 1'b0;
      if (lk_pend_q && lk_rd_ready_i && !lk_walk) lk_pend_q <= 1'b0;
      if (s_lk_rsp) lk_wait_q <= 1'b0;
      if (tm_pend_q && time_rd_ready_i) tm_pend_q <= 1'b0;

      if (fields_i || static_i) begin
        st_pend_q <= 1'b1;
        st_wait_q <= 1'b1;
      end
      if (fields_i) begin
        psn_pend_q <= 1'b1;
        psn_wait_q <= 1'b1;
      end
      if (link_i) begin
        lk_pend_q <= 1'b1;
        lk_wait_q <= 1'b1;
      end
      if (time_i) tm_pend_q <= 1'b1;
    end
  end

  // Payload registers without reset
  always_ff @(posedge clk_i) begin
    if (st_take_i && s_st_rsp) st_q <= st_rsp_data_i;
    if (psn_take_i && psn_rsp_valid_i) psn_q <= psn_rsp_data_i;
  end

  assign st_o            = st_q;
  assign psn_o           = psn_q;
  assign st_wait_o       = st_wait_q;
  assign psn_wait_o      = psn_wait_q;
  assign lk_wait_o       = lk_wait_q;
  assign tm_rsp_valid_o  = time_rsp_valid_i;
  assign tm_sent_o       = time_rsp_data_i.sent;

  // ===========================================================================
  // Ports, shared with the release walk
  // ===========================================================================

  assign st_rd_valid_o   = st_walk ? td_st_valid_i : st_pend_q;
  assign st_rd_desc_o    = st_walk ? td_st_desc_i : desc_i;
  assign td_st_ready_o   = st_walk && st_rd_ready_i;
  assign td_st_rsp_o     = st_rsp_valid_i && st_own;
  assign st_rsp_valid_o  = s_st_rsp;
  assign psn_rd_valid_o  = psn_pend_q;
  assign psn_rd_desc_o   = desc_i;
  assign lk_rd_valid_o   = lk_walk ? td_lk_valid_i : lk_pend_q;
  assign lk_rd_desc_o    = lk_walk ? td_lk_desc_i : desc_i;
  assign td_lk_ready_o   = lk_walk && lk_rd_ready_i;
  assign td_lk_rsp_o     = lk_rsp_valid_i && lk_own;
  assign lk_rsp_valid_o  = s_lk_rsp;
  assign time_rd_valid_o = tm_pend_q;
  assign time_rd_desc_o  = desc_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_psn_rd, psn_rd_valid_o, psn_rd_ready_i, psn_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_time_rd, time_rd_valid_o, time_rd_ready_i, time_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_rd, lk_rd_valid_o, lk_rd_ready_i, lk_rd_desc_o, clk_i, rst_ni)

  `HRM_ASSERT(a_st_rsp_expected, s_st_rsp |-> st_wait_q && !st_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_psn_rsp_expected, psn_rsp_valid_i |-> psn_wait_q && !psn_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_rsp_expected, s_lk_rsp |-> lk_wait_q && !lk_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_st_owner_known, st_rsp_valid_i |-> st_own_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_owner_known, lk_rsp_valid_i |-> lk_own_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_st_owner_room, st_rd_valid_o && st_rd_ready_i |-> st_own_room, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_owner_room, lk_rd_valid_o && lk_rd_ready_i |-> lk_own_room, clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range,
              st_pend_q || psn_pend_q || lk_pend_q || tm_pend_q |-> (32'(desc_i) < POOL), clk_i,
              rst_ni)
  `HRM_ASSERT(a_one_request, !(fields_i && static_i), clk_i, rst_ni)

endmodule
