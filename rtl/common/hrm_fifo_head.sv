// =============================================================================
// hrm_fifo_head.sv : valid/ready FIFO with a registered head
// =============================================================================

`include "hrm_assert.svh"

module hrm_fifo_head #(
    parameter  int unsigned DEPTH = 2,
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

  // The oldest entry sits in the head register and the others in a ring
  // behind it, so the output is a flop and no entry is stored twice
  localparam int unsigned RING = DEPTH - 1;
  localparam int unsigned PTR_W = (RING > 1) ? $clog2(RING) : 1;

  if (DEPTH < 2) begin : g_bad_depth
    $error("hrm_fifo_head needs a depth of 2 or more");
  end

  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] ring_q   [RING];
  logic [WIDTH-1:0] ring_data;
  logic [PTR_W-1:0] rd_ptr_q, wr_ptr_q;
  logic [CNT_W-1:0] count_q;
  logic push, pop, head_write, ring_write, ring_read;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assign in_ready_o  = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (count_q != '0);
  assign out_data_o  = head_q;
  assign count_o     = count_q;

  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;

  // A push into a queue that is empty after this cycle's pop goes to the head
  assign head_write  = push && (count_q == CNT_W'(pop));
  assign ring_write  = push && !head_write;
  assign ring_read   = pop && (count_q > CNT_W'(1));

  // ===========================================================================
  // Storage
  // ===========================================================================

  if (RING == 2 ** PTR_W) begin : g_read_full
    assign ring_data = ring_q[rd_ptr_q];
  end else begin : g_read_select
    always_comb begin
      ring_data = '0;
      for (int unsigned i = 0; i < RING; i++) begin
        if (rd_ptr_q == PTR_W'(i)) ring_data = ring_q[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_write) begin
      ring_q[wr_ptr_q] <= in_data_i;
    end
  end

  // Every pop reloads the head from the ring, which keeps the enable short.
  // A pop that empties the queue loads a stale entry, and out_valid_o is low.
  always_ff @(posedge clk_i) begin
    if (head_write) begin
      head_q <= in_data_i;
    end else if (pop) begin
      head_q <= ring_data;
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (ring_write) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(RING - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ring_read) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(RING - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(push) - CNT_W'(pop);
    end
  end

  `HRM_ASSERT(a_no_overflow, push |-> (count_q < CNT_W'(DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_no_underflow, pop |-> (count_q > '0), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
