// =============================================================================
// hrm_rx_parse_credit.sv : admission credits of the receive parser
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_credit
  import hrm_pkg::*;
#(
    parameter int unsigned TGT_SLOTS = 64,
    parameter int unsigned TGT_BEATS = 1024,
    parameter int unsigned TGT_PKTS  = 32,
    parameter int unsigned PD_BEATS  = 1024,
    parameter int unsigned PD_PKTS   = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Target descriptors and push delivery slots
    input  logic             tgt_alloc_valid_i,
    output logic             tgt_alloc_ready_o,
    input  desc_t            tgt_alloc_desc_i,
    output logic  [DESC_W:0] tgt_alloc_spare_o,
    input  logic             push_slot_ret_i,

    // Descriptors given back to the free list on request
    input  logic  tgt_ret_req_i,
    output logic  tgt_ret_valid_o,
    output desc_t tgt_ret_desc_o,

    // Class buffer space given back
    input logic tgt_beat_free_i,
    input logic tgt_pkt_free_i,
    input logic pd_beat_free_i,
    input logic pd_pkt_free_i,

    // Packet at the decision stage
    input  logic  is_push_i,
    input  logic  is_preq_i,
    input  logic  is_pdata_i,
    input  len_t  beats_i,
    output logic  ok_o,
    output desc_t desc_o,

    // Credits taken by its admission
    input logic take_push_i,
    input logic take_preq_i,
    input logic take_pdata_i,

    // Lookup of a CIE record, one target-class entry without payload
    output logic probe_ok_o,
    input  logic take_probe_i,

    // Credits left: target beats and packets, pull-data beats and packets,
    // push slots
    output logic [10:0] tgt_beats_o,
    output logic [ 5:0] tgt_pkts_o,
    output logic [10:0] pd_beats_o,
    output logic [ 5:0] pd_pkts_o,
    output logic [ 7:0] push_cred_o
);

  localparam int unsigned TB_W = $clog2(TGT_BEATS + 1);
  localparam int unsigned TP_W = $clog2(TGT_PKTS + 1);
  localparam int unsigned PB_W = $clog2(PD_BEATS + 1);
  localparam int unsigned PP_W = $clog2(PD_PKTS + 1);
  localparam int unsigned SL_W = $clog2(TGT_SLOTS + 1);
  // Covers the five-cycle refill from the free list while admissions that
  // waited for a store stall are decided on consecutive cycles
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DL_W = $clog2(DESC_DEPTH + 1);

  logic [TB_W-1:0] tgt_beats_q;
  logic [TP_W-1:0] tgt_pkts_q;
  logic [PB_W-1:0] pd_beats_q;
  logic [PP_W-1:0] pd_pkts_q;
  logic [SL_W-1:0] push_cred_q;
  logic            desc_valid;
  logic [DL_W-1:0] desc_level;

  // Descriptors are taken only once out of reset
  logic running_q, desc_room;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign tgt_alloc_ready_o = running_q && desc_room;
  assign tgt_alloc_spare_o = (DESC_W + 1)'(desc_level);

  // The head goes back on request unless admission takes it in the same cycle
  logic  give;
  logic  ret_valid_q;
  desc_t ret_desc_q;

  assign give = tgt_ret_req_i && desc_valid && !take_preq_i;

  hrm_fifo #(
      .DEPTH(DESC_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tgt_alloc_valid_i && running_q),
      .in_ready_o (desc_room),
      .in_data_i  (tgt_alloc_desc_i),
      .out_valid_o(desc_valid),
      .out_ready_i(take_preq_i || give),
      .out_data_o (desc_o),
      .count_o    (desc_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= 1'b0;
    end else begin
      ret_valid_q <= give;
    end
  end

  always_ff @(posedge clk_i) begin
    if (give) ret_desc_q <= desc_o;
  end

  assign tgt_ret_valid_o = ret_valid_q;
  assign tgt_ret_desc_o  = ret_desc_q;

  logic tgt_pkt_take;
  assign tgt_pkt_take = take_push_i || take_preq_i || take_probe_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_beats_q <= TB_W'(TGT_BEATS);
      tgt_pkts_q  <= TP_W'(TGT_PKTS);
      pd_beats_q  <= PB_W'(PD_BEATS);
      pd_pkts_q   <= PP_W'(PD_PKTS);
      push_cred_q <= SL_W'(TGT_SLOTS);
    end else begin
      tgt_beats_q <= tgt_beats_q + TB_W'(tgt_beat_free_i) - (take_push_i ? TB_W'(beats_i) : '0);
      tgt_pkts_q  <= tgt_pkts_q + TP_W'(tgt_pkt_free_i) - TP_W'(tgt_pkt_take);
      pd_beats_q  <= pd_beats_q + PB_W'(pd_beat_free_i) - (take_pdata_i ? PB_W'(beats_i) : '0);
      pd_pkts_q   <= pd_pkts_q + PP_W'(pd_pkt_free_i) - PP_W'(take_pdata_i);
      push_cred_q <= push_cred_q + SL_W'(push_slot_ret_i) - SL_W'(take_push_i);
    end
  end

  always_comb begin
    ok_o = 1'b1;
    if (is_push_i) begin
      ok_o = (tgt_beats_q >= TB_W'(beats_i)) && (tgt_pkts_q != '0) && (push_cred_q != '0);
    end else if (is_preq_i) begin
      ok_o = desc_valid && (tgt_pkts_q != '0);
    end else if (is_pdata_i) begin
      ok_o = (pd_beats_q >= PB_W'(beats_i)) && (pd_pkts_q != '0);
    end
  end

  assign probe_ok_o = (tgt_pkts_q != '0);

  assign tgt_beats_o = 11'(tgt_beats_q);
  assign tgt_pkts_o  = 6'(tgt_pkts_q);
  assign pd_beats_o  = 11'(pd_beats_q);
  assign pd_pkts_o   = 6'(pd_pkts_q);
  assign push_cred_o = 8'(push_cred_q);

  `HRM_ASSERT(a_probe_credit, take_probe_i |-> probe_ok_o, clk_i, rst_ni)
  `HRM_ASSERT(a_one_take, $onehot0({take_push_i, take_preq_i, take_pdata_i, take_probe_i}), clk_i,
              rst_ni)
  `HRM_ASSERT(a_push_credit, take_push_i |-> (push_cred_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_desc_present, take_preq_i |-> desc_valid, clk_i, rst_ni)
  `HRM_ASSERT(
      a_credit_bounds,
      (tgt_beats_q <= TB_W'(TGT_BEATS)) && (pd_beats_q <= PB_W'(PD_BEATS)) && (push_cred_q <= SL_W'(TGT_SLOTS)),
      clk_i, rst_ni)

endmodule
