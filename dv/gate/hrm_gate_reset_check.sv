// =============================================================================
// hrm_gate_reset_check.sv : control outputs known on leaving reset
// =============================================================================

`include "hrm_assert.svh"

module hrm_gate_reset_check
  import hrm_tb_base_pkg::*;
#(
    parameter int unsigned ENDS   = 2,
    parameter int unsigned CTRL_W = 17
) (
    input logic                                   clk_i,
    input logic            [ENDS-1:0]             rst_ni,
    input logic            [ENDS-1:0]             in_reset_i,
    input logic            [ENDS-1:0][CTRL_W-1:0] ctrl_i,
    input longint unsigned                        cycle_i
);

  for (genvar e = 0; e < ENDS; e++) begin : g_end
    bit released_q;
    bit reset_seen_q;

    // Reset seen
    always @(posedge clk_i) begin
      if (in_reset_i[e] && !rst_ni[e]) begin
        reset_seen_q <= 1'b1;
      end
    end

    // First cycle out of reset
    always @(posedge clk_i) begin
      if (!in_reset_i[e] && !released_q) begin
        released_q <= 1'b1;
        if (!reset_seen_q) begin
          hrm_tb_log::error($sformatf("reset check: end %0d left reset without rst_ni low", e));
        end else if ($isunknown(ctrl_i[e])) begin
          hrm_tb_log::error(
              $sformatf("reset check: end %0d control outputs unknown after reset: %b", e, ctrl_i[e]
              ));
        end else begin
          $display("reset check: end %0d, %0d control outputs known at cycle %0d", e, CTRL_W,
                   cycle_i);
        end
      end
    end

    `HRM_ASSERT_KNOWN(a_ctrl_known, ctrl_i[e], clk_i, !in_reset_i[e])
  end

endmodule

bind tb hrm_gate_reset_check u_reset_check (
    .clk_i     (clk),
    .rst_ni    ({ends[1].rst_n, ends[0].rst_n}),
    .in_reset_i({ends[1].in_reset, ends[0].in_reset}),
    .ctrl_i    ({ends[1].reset_outputs, ends[0].reset_outputs}),
    .cycle_i   (cycle)
);
