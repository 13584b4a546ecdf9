// =============================================================================
// hrm_rx_parse_hold.sv : payload hold FIFO over admission latency
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_hold #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 257
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [AW-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] ram_count_q;
  logic push, re, pending_q;
  logic [WIDTH-1:0] rdata;
  logic [      1:0] oq_count;
  logic             oq_ready;

  assign in_ready_o = (ram_count_q != CNT_W'(DEPTH));
  assign push       = in_valid_i && in_ready_o;

  // Read ahead while the output stage has room for it
  assign re         = (ram_count_q != '0) && ((3'(oq_count) + 3'(pending_q)) < 3'd3);

  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(rd_ptr_q),
      .rdata_o(rdata),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      ram_count_q <= '0;
      pending_q   <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (re) rd_ptr_q <= rd_ptr_q + 1'b1;
      ram_count_q <= ram_count_q + CNT_W'(push) - CNT_W'(re);
      pending_q   <= re;
    end
  end

  hrm_fifo #(
      .DEPTH(3),
      .WIDTH(WIDTH)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (pending_q),
      .in_ready_o (oq_ready),
      .in_data_i  (rdata),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (oq_count)
  );

  `HRM_ASSERT(a_out_room, pending_q |-> oq_ready, clk_i, rst_ni)

endmodule
