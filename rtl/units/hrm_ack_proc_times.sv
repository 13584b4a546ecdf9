// =============================================================================
// hrm_ack_proc_times.sv : send-time reads of the loss search
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_times
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned WALKS = 24
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Candidates of the walks and their RACK times
    input logic [WALKS-1:0] req_i,
    input desc_t [WALKS-1:0] desc_i,
    input time_t [WALKS-1:0] rack_sent_i,
    output logic [WALKS-1:0] take_o,
    output logic [WALKS-1:0] done_o,
    output time_t [WALKS-1:0] sent_o,
    output logic [WALKS-1:0] late_o,  // sent REG_REORDER before the RACK time

    // Time port of the descriptor store
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output desc_t      rd_desc_o,
    input  logic       rsp_valid_i,
    input  desc_time_t rsp_data_i
);

  localparam int unsigned WALK_W = (WALKS > 1) ? $clog2(WALKS) : 1;

  logic [ WALKS-1:0] grant;
  logic              load;
  logic              fire;
  logic [WALK_W-1:0] idx;
  desc_t             desc;
  logic              rd_valid_q;
  desc_t             rd_desc_q;
  logic [WALK_W-1:0] rd_idx_q;
  logic              v1_q;
  logic              v2_q;
  logic [WALK_W-1:0] idx1_q;
  logic [WALK_W-1:0] idx2_q;

  // ===========================================================================
  // Reads, one a cycle
  // ===========================================================================

  // The read leaves from a register, so the port does not wait for the
  // choice among the walks. A walk's read is taken as the register loads it.
  hrm_rr_arb #(
      .N(WALKS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(load),
      .grant_o  (grant)
  );

  always_comb begin
    idx  = '0;
    desc = '0;
    for (int unsigned k = 0; k < WALKS; k++) begin
      if (grant[k]) begin
        idx  = WALK_W'(k);
        desc = desc_i[k];
      end
    end
  end

  assign fire = rd_valid_q && rd_ready_i;
  assign load = (req_i != '0) && (!rd_valid_q || rd_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      v1_q       <= 1'b0;
      v2_q       <= 1'b0;
    end else begin
      if (!rd_valid_q || rd_ready_i) rd_valid_q <= (req_i != '0);
      v1_q <= fire;
      v2_q <= v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      rd_desc_q <= desc;
      rd_idx_q  <= idx;
    end
    if (fire) idx1_q <= rd_idx_q;
    idx2_q <= idx1_q;
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_desc_o  = rd_desc_q;

  // ===========================================================================
  // Answers
  // ===========================================================================

  // The RACK time holds while the send time is kept, because applying an ACK
  // clears it, so the loss test is made once, a cycle after the send time
  // arrives
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < WALKS; k++) begin
      if (v1_q && (idx1_q == WALK_W'(k))) sent_o[k] <= rsp_data_i.sent;
      if (v2_q && (idx2_q == WALK_W'(k))) begin
        late_o[k] <= time_le(time_add(sent_o[k], cfg_i.reorder_ns), rack_sent_i[k]);
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < WALKS; k++) begin
      take_o[k] = load && grant[k];
      done_o[k] = v2_q && (idx2_q == WALK_W'(k));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_answer, rsp_valid_i == v1_q, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_read, rd_valid_o, rd_ready_i, rd_desc_o, clk_i, rst_ni)

endmodule
