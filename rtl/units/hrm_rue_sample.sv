// =============================================================================
// hrm_rue_sample.sv : delay sample stages of the rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue_sample
  import hrm_pkg::*;
  import hrm_rue_pkg::*;
#(
    parameter type work_t = logic
) (
    input cfg_t cfg_i,

    // Sample stages 1 to 3, then L1
    input  work_t sample1_i,
    output work_t sample1_o,
    input  work_t sample2_i,
    output work_t sample2_o,
    input  work_t sample3_i,
    output work_t sample3_o,
    input  work_t loop1_i,
    output work_t loop1_o
);

  logic [15:0] delay_recip[2];

  for (genvar w = 0; w < 2; w++) begin : g_recip
    hrm_rue_recip u_delay_recip (
        .index_i(sample3_i.win[w].delay_idx),
        .value_o(delay_recip[w])
    );
  end

  // Sample stage 1: lower halves of the target comparisons and of the delay
  // sum, AI gain partial products. The comparisons and the delay sum end in
  // stage 2 and the 16 by 12 AI gain product in stage 3, because none of
  // them fits one cycle whole. The sum is read first in stage 5 and the gain
  // in stage 8.
  always_comb begin
    work_t w;
    time_t delay, target;
    time_t rtt_a, rtt_b;
    w = sample1_i;
    for (int i = 0; i < 2; i++) begin
      delay                = w.win[i].delay;
      target               = (i == W_FAB) ? cfg_i.fabric_target_ns : cfg_i.host_target_ns;
      w.win[i].excess_low  = {1'b0, delay[15:0]} - {1'b0, target[15:0]};
      w.win[i].target_high = target[31:16];
      w.win[i].delay_msb   = msb32(delay);
    end
    if (w.setup) begin
      rtt_a = cfg_i.fabric_target_ns;
      rtt_b = cfg_i.host_target_ns;
    end else begin
      rtt_a = w.win[W_FAB].delay;
      rtt_b = w.win[W_HOST].delay;
    end
    w.rtt_low    = {1'b0, rtt_a[15:0]} + {1'b0, rtt_b[15:0]};
    w.rtt_high_a = rtt_a[31:16];
    w.rtt_high_b = rtt_b[31:16];
    w.ai_part_lo = 20'(cfg_i.ai_step) * 20'(w.acked[3:0]);
    w.ai_part_mid = 20'(cfg_i.ai_step) * 20'(w.acked[7:4]);
    w.ai_part_hi = 20'(cfg_i.ai_step) * 20'(w.acked[11:8]);
    sample1_o = w;
  end

  // Sample stage 2: finish the target comparisons and the delay sum,
  // normalize the delays, sum the upper AI partials
  always_comb begin
    work_t w;
    time_t delay;
    logic [4:0] pos;
    time_t shifted;
    logic [16:0] excess_high;
    logic [16:0] rtt_high;
    w = sample2_i;
    shifted = '0;
    for (int i = 0; i < 2; i++) begin
      delay = w.win[i].delay;
      excess_high = {1'b0, delay[31:16]} - {1'b0, w.win[i].target_high} -
          17'(w.win[i].excess_low[16]);
      w.win[i].below = excess_high[16];
      w.win[i].excess = {excess_high[15:0], w.win[i].excess_low[15:0]};
      pos = w.win[i].delay_msb;
      w.win[i].delay_idx = norm8(delay, pos);
      if (pos >= 5'd15) begin
        shifted = w.win[i].excess >> (pos - 5'd15);
        w.win[i].excess16    = shifted[15:0];
        w.win[i].ratio_shift = 4'd15;
      end else begin
        w.win[i].excess16    = w.win[i].excess[15:0];
        w.win[i].ratio_shift = pos[3:0];
      end
    end
    rtt_high   = {1'b0, w.rtt_high_a} + {1'b0, w.rtt_high_b} + 17'(w.rtt_low[16]);
    w.rtt_evt  = rtt_high[16] ? '1 : {rtt_high[15:0], w.rtt_low[15:0]};
    w.ai_upper = 24'(w.ai_part_mid) + {w.ai_part_hi, 4'd0};
    sample2_o  = w;
  end

  // Sample stage 3: delay reciprocals, AI gain
  always_comb begin
    work_t w;
    w = sample3_i;
    for (int i = 0; i < 2; i++) w.win[i].delay_recip = delay_recip[i];
    w.ai_acked = 28'(w.ai_part_lo) + {w.ai_upper, 4'd0};
    sample3_o  = w;
  end

  // L1: excess over delay
  always_comb begin
    work_t w;
    w = loop1_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].ratio_prod = 32'(w.win[i].excess16) * 32'(w.win[i].delay_recip);
    end
    loop1_o = w;
  end

endmodule
