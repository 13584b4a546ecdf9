// =============================================================================
// hrm_fv_window.sv : proof wrapper of the receive window and bitmap
// =============================================================================

module hrm_fv_window
  import hrm_pkg::*;
#(
    parameter  int unsigned WIN   = 8,
    localparam int unsigned IDX_W = $clog2(WIN)
) (
    input logic clk_i,
    input logic rst_ni,

    // One packet offered per cycle
    input logic pkt_valid_i,
    input seq_t psn_i,

    // Free operands of the comparison checks
    input seq_t cmp_a_i,
    input seq_t cmp_d_i
);

  // ===========================================================================
  // Start state and window length, free but fixed
  // ===========================================================================

  logic init_q = 1'b1;
  seq_t base_init_q;
  logic [DWIN_W-1:0] win_len_q;

  always_ff @(posedge clk_i) begin
    init_q      <= 1'b0;
    base_init_q <= base_init_q;
    win_len_q   <= win_len_q;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume ((win_len_q != '0) && (win_len_q <= DWIN_W'(WIN)));
  end

  // ===========================================================================
  // Window state, updated as the receive side does
  // ===========================================================================

  seq_t base_q, s1_base_q;
  logic [WIN-1:0] bits_q, s1_hyp_q, hyp, clear, bits_next;
  logic busy_q, accept, in_win, below;
  seq_t off, base_next;
  logic [IDX_W-1:0] idx, pos;
  logic carry, unused_adv;

  // In-window test as the parser and the target layer write it
  assign off    = psn_i - base_q;
  assign below  = off[SEQ_W-1];
  assign in_win = !below && (off < SEQ_W'(win_len_q));
  assign idx    = psn_i[IDX_W-1:0];
  assign accept = pkt_valid_i && !busy_q && in_win && !bits_q[idx];

  always_comb begin
    hyp = bits_q;
    if (accept) hyp[idx] = 1'b1;
  end

  // Unit ports used: bits_i, start_i, pos_o, carry_o, clear_o
  hrm_win_advance #(
      .WIN(WIN)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hyp),
      .start_i(base_q[IDX_W-1:0]),
      .pos_o  (pos),
      .carry_o(carry),
      .adv_o  (unused_adv),
      .clear_o(clear)
  );

  assign base_next = {s1_base_q[SEQ_W-1:IDX_W] + (SEQ_W - IDX_W)'(carry), pos};
  assign bits_next = s1_hyp_q & ~clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      base_q    <= base_init_q;
      bits_q    <= '0;
      s1_base_q <= '0;
      s1_hyp_q  <= '0;
    end else begin
      busy_q    <= accept;
      s1_base_q <= base_q;
      s1_hyp_q  <= hyp;
      if (busy_q) begin
        base_q <= base_next;
        bits_q <= bits_next;
      end
    end
  end

  // ===========================================================================
  // Reference values
  // ===========================================================================

  // Serial-number order from the distance alone
  logic lt_fwd, lt_back, lt_self;
  seq_t cmp_b;

  assign cmp_b   = cmp_a_i + cmp_d_i;
  assign lt_fwd  = seq_lt(cmp_a_i, cmp_b);
  assign lt_back = seq_lt(cmp_b, cmp_a_i);
  assign lt_self = seq_lt(cmp_a_i, cmp_a_i);

  logic in_win_ref;
  always_comb begin
    in_win_ref = 1'b0;
    for (int unsigned k = 0; k < WIN; k++) begin
      if ((k < 32'(win_len_q)) && (psn_i == base_q + SEQ_W'(k))) in_win_ref = 1'b1;
    end
  end

  // Checks of one advance, over each position of the old window
  seq_t step;
  logic run_set, run_cleared, rest_kept, outside_clear;

  assign step = base_next - s1_base_q;

  always_comb begin
    run_set     = 1'b1;
    run_cleared = 1'b1;
    rest_kept   = 1'b1;
    for (int unsigned k = 0; k < WIN; k++) begin
      if (SEQ_W'(k) < step) begin
        if (!s1_hyp_q[IDX_W'(s1_base_q+SEQ_W'(k))]) run_set = 1'b0;
        if (bits_next[IDX_W'(s1_base_q+SEQ_W'(k))]) run_cleared = 1'b0;
      end else begin
        if (bits_next[IDX_W'(s1_base_q+SEQ_W'(k))] != s1_hyp_q[IDX_W'(s1_base_q+SEQ_W'(k))]) begin
          rest_kept = 1'b0;
        end
      end
    end
  end

  always_comb begin
    outside_clear = 1'b1;
    for (int unsigned k = 0; k < WIN; k++) begin
      if ((k >= 32'(win_len_q)) && bits_q[IDX_W'(base_q+SEQ_W'(k))]) outside_clear = 1'b0;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Comparison and window test, for every base
      assert (!lt_self);
      assert (((cmp_d_i == '0) || cmp_d_i[SEQ_W-1]) || (lt_fwd && !lt_back));
      assert (in_win == in_win_ref);

      // An advance stops at the first unset bit and clears what it passes
      if (busy_q) begin
        assert (step <= SEQ_W'(win_len_q));
        assert (run_set);
        assert ((step == SEQ_W'(WIN)) || !s1_hyp_q[IDX_W'(base_next)]);
        assert (run_cleared);
        assert (rest_kept);
      end

      // Nothing marked outside the window, the base bit clear when idle
      assert (outside_clear);
      assert (busy_q || !bits_q[base_q[IDX_W-1:0]]);

      // Reachability of the wrap and of a run over several bits
      cover (busy_q && (base_next < s1_base_q));
      cover (busy_q && (step > SEQ_W'(2)) && (base_next < s1_base_q));
    end
  end

endmodule
