// =============================================================================
// hrm_rr_arb.sv : round-robin arbiter
// =============================================================================

`include "hrm_assert.svh"

module hrm_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] req_i,
  input  logic         advance_i,   // the grant was taken
  output logic [N-1:0] grant_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] grant_masked, grant_plain;

  assign masked = req_i & mask_q;

  // Lowest set bit, first among requests above the last grant
  assign grant_masked = masked & (~masked + 1'b1);
  assign grant_plain  = req_i & (~req_i + 1'b1);
  assign grant_o      = (masked != '0) ? grant_masked : grant_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (grant_o != '0)) begin
      // Requests strictly above the granted one
      mask_q <= ~((grant_o << 1) - 1'b1) & ~grant_o;
    end
  end

  `HRM_ASSERT(a_onehot, $onehot0(grant_o), clk_i, rst_ni)
  `HRM_ASSERT(a_grant_req, (grant_o & ~req_i) == '0, clk_i, rst_ni)

endmodule
