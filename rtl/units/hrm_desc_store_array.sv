// =============================================================================
// hrm_desc_store_array.sv : descriptor field RAM with arbitrated readers
// =============================================================================

`include "hrm_assert.svh"

module hrm_desc_store_array
  import hrm_pkg::*;
#(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned NUM_RD = 1,
    localparam int unsigned AW    = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,

    // Accepted write
    input logic             we_i,
    input logic [   AW-1:0] waddr_i,
    input logic [WIDTH-1:0] wdata_i,

    // Readers, data one cycle after acceptance
    input  logic  [NUM_RD-1:0] rd_valid_i,
    output logic  [NUM_RD-1:0] rd_ready_o,
    input  desc_t [NUM_RD-1:0] rd_desc_i,
    output logic  [NUM_RD-1:0] rsp_valid_o,
    output logic  [ WIDTH-1:0] rsp_data_o
);

  logic [NUM_RD-1:0] rd_grant;
  logic [NUM_RD-1:0] rd_fire;
  logic [    AW-1:0] raddr;

  if (NUM_RD > 1) begin : g_rd_arb
    hrm_rr_arb #(
        .N(NUM_RD)
    ) u_arb (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .req_i    (rd_valid_i),
        .advance_i(active_i),
        .grant_o  (rd_grant)
    );
  end else begin : g_rd_single
    assign rd_grant = rd_valid_i;
  end

  assign rd_ready_o = active_i ? rd_grant : '0;
  assign rd_fire    = rd_valid_i & rd_ready_o;

  always_comb begin
    raddr = '0;
    for (int unsigned i = 0; i < NUM_RD; i++) begin
      if (rd_grant[i]) begin
        raddr = rd_desc_i[i][AW-1:0];
      end
    end
  end

  // Reads reach the RAM in their acceptance cycle like writes, so a read
  // accepted after a write always finds the new value
  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rd_fire != '0),
      .raddr_i(raddr),
      .rdata_o(rsp_data_o),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= '0;
    end else begin
      rsp_valid_o <= rd_fire;
    end
  end

  `HRM_ASSERT(a_one_read, $onehot0(rd_fire), clk_i, rst_ni)
  `HRM_ASSERT(a_one_rsp, $onehot0(rsp_valid_o), clk_i, rst_ni)

  for (genvar i = 0; i < NUM_RD; i++) begin : g_rd_checks
    `HRM_ASSERT_HANDSHAKE(a_rd, rd_valid_i[i], rd_ready_o[i], rd_desc_i[i], clk_i, rst_ni)
    `HRM_ASSERT(a_rd_range, rd_valid_i[i] |-> (32'(rd_desc_i[i]) < DEPTH), clk_i, rst_ni)
  end

endmodule
