// =============================================================================
// fakeram7_64x28.v : simulation model of the PDK's one-port macro
// =============================================================================

module fakeram7_64x28 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [5:0]  addr_in,
    input  wire [27:0] wd_in,
    output reg  [27:0] rd_out
);

  reg [27:0] mem[0:63];

  // Read data holds until the next read, as the RAM wrapper expects
  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= mem[addr_in];
  end

endmodule
