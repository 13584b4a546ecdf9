// =============================================================================
// hrm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

`include "hrm_assert.svh"

module hrm_ram_1r1w #(
  parameter int unsigned DEPTH   = 64,
  parameter int unsigned WIDTH   = 32,
  parameter int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              re_i,
  input  logic [ADDR_W-1:0] raddr_i,
  output logic [WIDTH-1:0]  rdata_o,

  input  logic              we_i,
  input  logic [ADDR_W-1:0] waddr_i,
  input  logic [WIDTH-1:0]  wdata_i
);

  // Read data one cycle after re_i. A read and a write of one address in
  // the same cycle return the old data, as the register-file macros do.
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `HRM_ASSERT(a_raddr_range, re_i |-> (32'(raddr_i) < DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_waddr_range, we_i |-> (32'(waddr_i) < DEPTH), clk_i, rst_ni)

endmodule
