// =============================================================================
// hrm_ram_1p.sv : single-port RAM wrapper
// =============================================================================

`include "hrm_assert.svh"

module hrm_ram_1p #(
  parameter int unsigned DEPTH   = 64,
  parameter int unsigned WIDTH   = 32,
  parameter int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,

  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
);

  // Read data one cycle after a read; a write returns nothing
  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_q <= mem_q[addr_i];
      end
    end
  end

  assign rdata_o = rdata_q;

  `HRM_ASSERT(a_addr_range, en_i |-> (32'(addr_i) < DEPTH), clk_i, rst_ni)

endmodule
