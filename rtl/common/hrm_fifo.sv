// =============================================================================
// hrm_fifo.sv : synchronous valid/ready FIFO
// =============================================================================

`include "hrm_assert.svh"

module hrm_fifo #(
    parameter  int unsigned DEPTH = 4,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,

    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o,

    output logic [CNT_W-1:0] count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] rd_ptr_q, wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push, pop;

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // Read port. With a depth that is not a power of two the pointer has
  // codes past the last entry, so each entry is selected by a constant
  // compare and the read never indexes past the array.
  if (DEPTH == 2 ** PTR_W) begin : g_read_full
    assign out_data_o = mem_q[rd_ptr_q];
  end else begin : g_read_select
    always_comb begin
      out_data_o = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (rd_ptr_q == PTR_W'(i)) out_data_o = mem_q[i];
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  `HRM_ASSERT(a_no_overflow, push |-> (count_q < CNT_W'(DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_no_underflow, pop |-> (count_q > '0), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
