// =============================================================================
// hrm_win_advance.sv : circular bitmap run length, two stages
// =============================================================================

`include "hrm_assert.svh"

module hrm_win_advance #(
    parameter  int unsigned WIN   = 128,
    localparam int unsigned IDX_W = $clog2(WIN)
) (
    input logic clk_i,
    input logic rst_ni,

    // Cycle 0: bitmap and the base position
    input logic [  WIN-1:0] bits_i,
    input logic [IDX_W-1:0] start_i,

    // Cycle 1: first clear bit at or after the start, circularly
    output logic [IDX_W-1:0] pos_o,
    output logic             carry_o,  // the run passed the top of the bitmap
    output logic             adv_o,    // the run is not empty
    output logic [  WIN-1:0] clear_o   // positions the run covers
);

  localparam int unsigned GRP = (WIN < 32) ? WIN : 32;
  localparam int unsigned NGRP = WIN / GRP;
  localparam int unsigned GIX_W = (GRP > 1) ? $clog2(GRP) : 1;
  localparam int unsigned NGX_W = (NGRP > 1) ? $clog2(NGRP) : 1;

  // ===========================================================================
  // Stage 0: group summaries
  // ===========================================================================

  logic [WIN-1:0] from_start;
  logic [WIN-1:0] zero_hi, zero_all;
  logic [NGRP-1:0] any_hi_d, any_all_d;
  logic [NGRP-1:0][GIX_W-1:0] idx_hi_d, idx_all_d;

  always_comb begin
    for (int unsigned i = 0; i < WIN; i++) begin
      from_start[i] = (IDX_W'(i) >= start_i);
    end
  end

  assign zero_all = ~bits_i;
  assign zero_hi  = ~bits_i & from_start;

  // Lowest clear bit per group
  always_comb begin
    for (int unsigned g = 0; g < NGRP; g++) begin
      any_hi_d[g]  = 1'b0;
      any_all_d[g] = 1'b0;
      idx_hi_d[g]  = '0;
      idx_all_d[g] = '0;
      for (int i = int'(GRP) - 1; i >= 0; i--) begin
        if (zero_hi[g*GRP+i]) begin
          any_hi_d[g] = 1'b1;
          idx_hi_d[g] = GIX_W'(i);
        end
        if (zero_all[g*GRP+i]) begin
          any_all_d[g] = 1'b1;
          idx_all_d[g] = GIX_W'(i);
        end
      end
    end
  end

  logic [NGRP-1:0] any_hi_q, any_all_q;
  logic [NGRP-1:0][GIX_W-1:0] idx_hi_q, idx_all_q;
  logic [IDX_W-1:0] start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      any_hi_q  <= '0;
      any_all_q <= '0;
      idx_hi_q  <= '0;
      idx_all_q <= '0;
      start_q   <= '0;
    end else begin
      any_hi_q  <= any_hi_d;
      any_all_q <= any_all_d;
      idx_hi_q  <= idx_hi_d;
      idx_all_q <= idx_all_d;
      start_q   <= start_i;
    end
  end

  // ===========================================================================
  // Stage 1: first group, position and covered range
  // ===========================================================================

  logic found_hi, found_all;
  logic [NGX_W-1:0] grp_hi, grp_all;
  logic [IDX_W-1:0] pos_hi, pos_all;
  logic all_set;

  always_comb begin
    found_hi  = 1'b0;
    found_all = 1'b0;
    grp_hi    = '0;
    grp_all   = '0;
    for (int g = int'(NGRP) - 1; g >= 0; g--) begin
      if (any_hi_q[g]) begin
        found_hi = 1'b1;
        grp_hi   = NGX_W'(g);
      end
      if (any_all_q[g]) begin
        found_all = 1'b1;
        grp_all   = NGX_W'(g);
      end
    end
  end

  if (NGRP > 1) begin : g_multi
    assign pos_hi  = {grp_hi, idx_hi_q[grp_hi]};
    assign pos_all = {grp_all, idx_all_q[grp_all]};
  end else begin : g_single
    logic unused_grp;
    assign unused_grp = ^{grp_hi, grp_all};
    assign pos_hi = idx_hi_q[0];
    assign pos_all = idx_all_q[0];
  end

  assign all_set = !found_all;

  always_comb begin
    if (found_hi) begin
      pos_o   = pos_hi;
      carry_o = 1'b0;
    end else if (found_all) begin
      pos_o   = pos_all;
      carry_o = 1'b1;
    end else begin
      pos_o   = start_q;
      carry_o = 1'b1;
    end
  end

  assign adv_o = all_set || (pos_o != start_q);

  // Covered range [start, pos), wrapping
  always_comb begin
    for (int unsigned i = 0; i < WIN; i++) begin
      if (all_set) begin
        clear_o[i] = 1'b1;
      end else if (!carry_o) begin
        clear_o[i] = (IDX_W'(i) >= start_q) && (IDX_W'(i) < pos_o);
      end else begin
        clear_o[i] = (IDX_W'(i) >= start_q) || (IDX_W'(i) < pos_o);
      end
    end
  end

  `HRM_ASSERT(a_run_order, !carry_o |-> (pos_o >= start_q), clk_i, rst_ni)
  `HRM_ASSERT(a_wrap_order, (carry_o && !all_set) |-> (pos_o < start_q), clk_i, rst_ni)

endmodule
