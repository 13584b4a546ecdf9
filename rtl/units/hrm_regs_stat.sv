// =============================================================================
// hrm_regs_stat.sv : 64-bit statistics counters of the register block
// =============================================================================

`include "hrm_assert.svh"

module hrm_regs_stat
  import hrm_pkg::*;
#(
    parameter  int unsigned SRCS    = 8,
    localparam int unsigned INDEX_W = $clog2(ST_NUM)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SRCS-1:0][ST_NUM-1:0] inc_i,

    // A read of a low word returns it and latches the high word
    input  logic [INDEX_W-1:0] index_i,
    input  logic               latch_i,
    output logic [       31:0] low_o,
    output logic [       31:0] high_o
);

  localparam int unsigned INC_W = $clog2(SRCS + 1);

  logic [ST_NUM-1:0][INC_W-1:0] add_q;
  logic [ST_NUM-1:0][     31:0] lo_q;
  logic [ST_NUM-1:0][     31:0] hi_q;
  logic [ST_NUM-1:0]            carry_q;
  logic [      31:0]            latch_hi_q;
  logic                         latch_carry_q;
  logic [      31:0]            latch_q;

  // Count, then add to the low word, then carry into the high word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      add_q   <= '0;
      lo_q    <= '0;
      hi_q    <= '0;
      carry_q <= '0;
    end else begin
      for (int i = 0; i < ST_NUM; i++) begin
        logic [INC_W-1:0] count;
        logic [32:0] sum;
        count = '0;
        for (int s = 0; s < SRCS; s++) count = count + INC_W'(inc_i[s][i]);
        add_q[i] <= count;
        sum = {1'b0, lo_q[i]} + 33'(add_q[i]);
        lo_q[i]    <= sum[31:0];
        carry_q[i] <= sum[32];
        hi_q[i]    <= hi_q[i] + 32'(carry_q[i]);
      end
    end
  end

  // The carry pending at the latch is added in the next cycle, before any
  // further read can arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      latch_hi_q    <= '0;
      latch_carry_q <= 1'b0;
      latch_q       <= '0;
    end else begin
      if (latch_i) begin
        latch_hi_q    <= hi_q[index_i];
        latch_carry_q <= carry_q[index_i];
      end
      latch_q <= latch_hi_q + 32'(latch_carry_q);
    end
  end

  assign low_o  = lo_q[index_i];
  assign high_o = latch_q;

  // A count as wide as SRCS needs can pass SRCS only when SRCS does not
  // fill its width
  if (((1 << INC_W) - 1) > SRCS) begin : g_bound
    for (genvar i = 0; i < ST_NUM; i++) begin : g_check
      `HRM_ASSERT(a_add_bound, add_q[i] <= INC_W'(SRCS), clk_i, rst_ni)
    end
  end

endmodule
