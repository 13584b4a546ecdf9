// =============================================================================
// hrm_fifo_ram.sv : valid/ready FIFO stored in a RAM wrapper
// =============================================================================

`include "hrm_assert.svh"

module hrm_fifo_ram #(
    parameter  int unsigned DEPTH = 8,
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

  // Two entries sit in the output registers, so the RAM holds the rest
  localparam int unsigned PF_DEPTH = 2;
  localparam int unsigned RAM_DEPTH = DEPTH - PF_DEPTH;
  localparam int unsigned PTR_W = (RAM_DEPTH > 1) ? $clog2(RAM_DEPTH) : 1;
  localparam int unsigned RAM_CNT_W = $clog2(RAM_DEPTH + 1);
  localparam int unsigned PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam int unsigned SUM_W = PF_CNT_W + 1;

  // An entry that passes through the RAM is held three cycles, so a smaller
  // depth could not take one entry every cycle
  if (DEPTH < 4) begin : g_bad_depth
    $error("hrm_fifo_ram needs a depth of 4 or more");
  end

  logic [    CNT_W-1:0] count_q;
  logic [RAM_CNT_W-1:0] ram_count_q;
  logic [ PF_CNT_W-1:0] pf_count_q;
  logic [    PTR_W-1:0] rd_ptr_q;
  logic [    PTR_W-1:0] wr_ptr_q;
  logic                 rd_pend_q;
  logic [    WIDTH-1:0] slot0_q;
  logic [    WIDTH-1:0] slot1_q;

  logic push, pop, bypass, ram_we, ram_re, pf_we;
  logic [WIDTH-1:0] ram_rdata, pf_wdata;

  // ===========================================================================
  // Handshakes
  // ===========================================================================

  assign in_ready_o = (count_q != CNT_W'(DEPTH));
  assign out_valid_o = (pf_count_q != '0);
  assign out_data_o = slot0_q;
  assign count_o = count_q;

  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  // ===========================================================================
  // RAM and output registers
  // ===========================================================================

  // An entry goes straight to the output registers only while nothing older
  // is in the RAM or on its way out of it, so order is kept
  assign bypass = push && (ram_count_q == '0) && !rd_pend_q &&
                  ((pf_count_q != PF_CNT_W'(PF_DEPTH)) || pop);
  assign ram_we = push && !bypass;

  // A read is issued only when the output registers will have room for it.
  // A full RAM is read and written at one address in the same cycle, and
  // the wrapper returns the old entry.
  assign ram_re = (ram_count_q != '0) &&
                  (SUM_W'(pf_count_q) + SUM_W'(rd_pend_q) <= SUM_W'(1) + SUM_W'(pop));

  hrm_ram_1r1w #(
      .DEPTH (RAM_DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(PTR_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i)
  );

  assign pf_we    = rd_pend_q || bypass;
  assign pf_wdata = rd_pend_q ? ram_rdata : in_data_i;

  // Output registers, slot 0 at the head
  always_ff @(posedge clk_i) begin
    if (pop) begin
      if (pf_count_q == PF_CNT_W'(2)) begin
        slot0_q <= slot1_q;
      end else if (pf_we) begin
        slot0_q <= pf_wdata;
      end
    end else if (pf_we && (pf_count_q == '0)) begin
      slot0_q <= pf_wdata;
    end

    if (pf_we && (pf_count_q == PF_CNT_W'(pop) + PF_CNT_W'(1))) begin
      slot1_q <= pf_wdata;
    end
  end

  // ===========================================================================
  // Pointers and counts
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      ram_count_q <= '0;
      pf_count_q  <= '0;
      rd_ptr_q    <= '0;
      wr_ptr_q    <= '0;
      rd_pend_q   <= 1'b0;
    end else begin
      if (ram_we) begin
        wr_ptr_q <= (wr_ptr_q == PTR_W'(RAM_DEPTH - 1)) ? '0 : wr_ptr_q + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_q <= (rd_ptr_q == PTR_W'(RAM_DEPTH - 1)) ? '0 : rd_ptr_q + 1'b1;
      end
      count_q     <= count_q + CNT_W'(push) - CNT_W'(pop);
      ram_count_q <= ram_count_q + RAM_CNT_W'(ram_we) - RAM_CNT_W'(ram_re);
      pf_count_q  <= pf_count_q + PF_CNT_W'(pf_we) - PF_CNT_W'(pop);
      rd_pend_q   <= ram_re;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_no_overflow, push |-> (count_q < CNT_W'(DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_no_underflow, pop |-> (count_q > '0), clk_i, rst_ni)
  `HRM_ASSERT(a_ram_no_overflow, ram_we |-> ((ram_count_q < RAM_CNT_W'(RAM_DEPTH)) || ram_re),
              clk_i, rst_ni)
  `HRM_ASSERT(a_pf_room, (32'(pf_count_q) + 32'(rd_pend_q)) <= PF_DEPTH, clk_i, rst_ni)
  `HRM_ASSERT(a_count_sum, 32'(count_q) == (32'(ram_count_q) + 32'(pf_count_q) + 32'(rd_pend_q)),
              clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, out_data_o, clk_i, rst_ni)

endmodule
