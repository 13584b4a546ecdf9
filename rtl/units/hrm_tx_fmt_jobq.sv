// =============================================================================
// hrm_tx_fmt_jobq.sv : RAM-backed queue of packet jobs
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_jobq #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned CNT_W = $clog2(DEPTH + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    // Writer keeps count_o below DEPTH
    input logic             in_valid_i,
    input logic [WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,

    output logic [CNT_W-1:0] count_o
);

  // The RAM read register holds one entry, so the RAM needs one fewer. A
  // write may land on the slot read in the same cycle, whose old contents
  // the RAM returns.
  localparam int unsigned RAM_DEPTH = DEPTH - 1;
  localparam int unsigned PTR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;

  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic [CNT_W-1:0] stored_q;  // written, not yet read from the RAM
  logic             out_valid_q;  // RAM read register holds the head
  logic             re;

  // The RAM read register is the output stage: it changes only on a read
  assign re = (stored_q != '0) && (!out_valid_q || out_ready_i);

  hrm_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re),
      .raddr_i(rd_ptr_q),
      .rdata_o(out_data_o),
      .we_i   (in_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      out_valid_q <= 1'b0;
    end else begin
      if (in_valid_i) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(RAM_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (re) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(RAM_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CNT_W'(in_valid_i) - CNT_W'(re);
      if (re) begin
        out_valid_q <= 1'b1;
      end else if (out_ready_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  assign out_valid_o = out_valid_q;
  assign count_o     = stored_q + CNT_W'(out_valid_q);

  `HRM_ASSERT(a_no_overflow, in_valid_i |-> (count_o < CNT_W'(DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_ram_room, in_valid_i |-> (stored_q < CNT_W'(RAM_DEPTH)) || re, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
