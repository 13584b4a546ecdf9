// =============================================================================
// hrm_ack_proc_merge.sv : two-source valid/ready merge with held grant
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_merge #(
    parameter int unsigned WIDTH = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources alternate while both are valid
    input  logic             a_valid_i,
    output logic             a_ready_o,
    input  logic [WIDTH-1:0] a_data_i,
    input  logic             b_valid_i,
    output logic             b_ready_o,
    input  logic [WIDTH-1:0] b_data_i,

    output logic             valid_o,
    input  logic             ready_i,
    output logic             sel_o,
    output logic [WIDTH-1:0] data_o
);

  // A presented source stays granted until taken, so the output is stable
  logic held_q;
  logic held_sel_q;
  logic last_q;
  logic sel;

  assign sel       = held_q ? held_sel_q : ((a_valid_i && b_valid_i) ? !last_q : !a_valid_i);
  assign valid_o   = sel ? b_valid_i : a_valid_i;
  assign data_o    = sel ? b_data_i : a_data_i;
  assign sel_o     = sel;

  assign a_ready_o = !sel && ready_i;
  assign b_ready_o = sel && ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q     <= 1'b0;
      held_sel_q <= 1'b0;
      last_q     <= 1'b1;
    end else begin
      held_q     <= valid_o && !ready_i;
      held_sel_q <= sel;
      if (valid_o && ready_i) last_q <= sel;
    end
  end

  `HRM_ASSERT_HANDSHAKE(a_out, valid_o, ready_i, {sel_o, data_o}, clk_i, rst_ni)

endmodule
