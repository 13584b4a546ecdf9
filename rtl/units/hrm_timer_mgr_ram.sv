// =============================================================================
// hrm_timer_mgr_ram.sv : 1R1W RAM with write-to-read forwarding
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_ram #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,

    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [ WIDTH-1:0] wdata_i
);

  logic [WIDTH-1:0] ram_rdata;
  logic [WIDTH-1:0] forward_q;
  logic             hit;
  logic             hit_q;

  hrm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(ram_rdata),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  // A read that meets a write of its own address returns the new data,
  // so the clients see every write accepted up to the cycle of the read.
  assign hit = re_i && we_i && (raddr_i == waddr_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= 1'b0;
    end else if (re_i) begin
      hit_q <= hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hit) begin
      forward_q <= wdata_i;
    end
  end

  assign rdata_o = hit_q ? forward_q : ram_rdata;

  `HRM_ASSERT(a_read_range, re_i |-> (32'(raddr_i) < DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_write_range, we_i |-> (32'(waddr_i) < DEPTH), clk_i, rst_ni)

endmodule
