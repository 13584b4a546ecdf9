// =============================================================================
// hrm_init_tl_cpl.sv : initiator completion output and reference drops
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_cpl
  import hrm_pkg::*;
#(
    parameter  int unsigned POOL      = 1024,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned DIW       = $clog2(POOL),
    localparam int unsigned CNT_W     = $clog2(OUT_DEPTH + 1),
    localparam int unsigned HELD_W    = $clog2(POOL + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Records released by the order stage, and those of its backlog
    input  logic                  emit_i,
    input  ini_cpl_t              emit_cpl_i,
    input  logic     [   DIW-1:0] emit_desc_i,
    output logic     [ CNT_W-1:0] count_o,
    input  logic     [HELD_W-1:0] held_i,

    // Refused requests, completed at once
    input  logic     bad_valid_i,
    output logic     bad_ready_o,
    input  ini_cpl_t bad_i,

    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output ini_cpl_t cpl_o,

    // REF_TXN drops as the ULP takes records
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Teardown walk ended; done once the ULP has taken its records
    input  logic td_end_i,
    output logic td_done_o
);

  // ===========================================================================
  // Released records and reference drops
  // ===========================================================================

  logic cplq_in_ready, cplq_valid, cplq_ready, cplq_avail, cpl_taken;
  logic [$bits(ini_cpl_t)+DIW-1:0] cplq_data;
  ini_cpl_t cplq_cpl;
  logic [DIW-1:0] cplq_desc;
  logic refq_in_ready, refq_valid;
  logic [  DIW-1:0] refq_desc;
  logic [CNT_W-1:0] refq_count;

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(ini_cpl_t) + DIW)
  ) u_cplq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (emit_i),
      .in_ready_o (cplq_in_ready),
      .in_data_i  ({emit_cpl_i, emit_desc_i}),
      .out_valid_o(cplq_valid),
      .out_ready_i(cplq_ready),
      .out_data_o (cplq_data),
      .count_o    (count_o)
  );

  assign {cplq_cpl, cplq_desc} = cplq_data;

  // The transaction reference goes when the ULP takes the record, not when
  // the record is queued, so a pull stays under the pull cap until then.
  // A record is offered only with room for its drop.
  assign cplq_avail = cplq_valid && refq_in_ready;
  assign cpl_taken = cplq_avail && cplq_ready;

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(DIW)
  ) u_refq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_taken),
      .in_ready_o (refq_in_ready),
      .in_data_i  (cplq_desc),
      .out_valid_o(refq_valid),
      .out_ready_i(ref_ready_i),
      .out_data_o (refq_desc),
      .count_o    (refq_count)
  );

  assign ref_valid_o = refq_valid;
  assign ref_o       = '{desc: desc_t'(refq_desc), kind: REF_TXN, take: 1'b0};

  // ===========================================================================
  // Completion output
  // ===========================================================================

  // Released records and refusals, the choice held while the ULP stalls
  logic sel_bad_q, sel_bad, hold_q;

  assign sel_bad = hold_q ? sel_bad_q : (!cplq_avail || (bad_valid_i && !sel_bad_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_bad_q <= 1'b0;
      hold_q    <= 1'b0;
    end else begin
      hold_q <= cpl_valid_o && !cpl_ready_i;
      if (cpl_valid_o) sel_bad_q <= sel_bad;
    end
  end

  assign cpl_valid_o = sel_bad ? bad_valid_i : cplq_avail;
  assign cpl_o       = sel_bad ? bad_i : cplq_cpl;
  assign cplq_ready  = !sel_bad && cpl_ready_i && refq_in_ready;
  assign bad_ready_o = sel_bad && cpl_ready_i;

  // ===========================================================================
  // Teardown end
  // ===========================================================================

  // The walk's records are the newest in the queue and the backlog when it
  // ends, so the teardown is done once every record released up to then has
  // been taken. They are counted a cycle after the end, from registers.
  logic td_end_q, td_wait_q;
  logic [HELD_W-1:0] td_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_end_q <= 1'b0;
    end else begin
      td_end_q <= td_end_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_wait_q <= 1'b0;
      td_owed_q <= '0;
    end else if (td_end_q) begin
      td_wait_q <= 1'b1;
      td_owed_q <= HELD_W'(count_o) + held_i - HELD_W'(cpl_taken);
    end else if (td_wait_q) begin
      if (td_owed_q == '0) td_wait_q <= 1'b0;
      else if (cpl_taken) td_owed_q <= td_owed_q - 1'b1;
    end
  end

  assign td_done_o = td_wait_q && (td_owed_q == '0);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_cplq_room, emit_i |-> cplq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_refq_room, cpl_taken |-> refq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_refq_bound, 32'(refq_count) <= OUT_DEPTH, clk_i, rst_ni)
  `HRM_ASSERT(a_td_owed_bound, td_wait_q |-> (td_owed_q <= HELD_W'(count_o) + held_i), clk_i,
              rst_ni)
  `HRM_ASSERT(a_td_one, td_end_i |-> !td_wait_q && !td_end_q, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)

endmodule
