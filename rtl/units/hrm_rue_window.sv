// =============================================================================
// hrm_rue_window.sv : window update stages of the rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue_window
  import hrm_pkg::*;
  import hrm_rue_pkg::*;
#(
    parameter type work_t = logic
) (
    input cfg_t cfg_i,

    // L3 to L9
    input  work_t loop3_i,
    output work_t loop3_o,
    input  work_t loop4_i,
    output work_t loop4_o,
    input  work_t loop5_i,
    output work_t loop5_o,
    input  work_t loop6_i,
    output work_t loop6_o,
    input  work_t loop7_i,
    output work_t loop7_o,
    input  work_t loop8_i,
    output work_t loop8_o,
    input  work_t loop9_i,
    output work_t loop9_o
);

  logic [15:0] cwnd_recip[2];

  for (genvar w = 0; w < 2; w++) begin : g_recip
    hrm_rue_recip u_cwnd_recip (
        .index_i(loop4_i.win[w].cwnd_idx),
        .value_o(cwnd_recip[w])
    );
  end

  // L3: decrease factor product, round and decrease gates
  always_comb begin
    work_t w;
    w = loop3_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].factor_prod = 32'(cfg_i.md_beta) * 32'(w.win[i].ratio);
      w.win[i].cwnd_idx    = norm8(32'(w.win[i].cwnd_norm), w.win[i].cwnd_msb);
    end
    w.can_dec = !w.st.dec_valid || (w.since_dec >= w.rtt_use);
    w.round_end = (w.since_round >= w.rtt_use);
    loop3_o = w;
  end

  // L4: modes, factors and round accounting
  always_comb begin
    work_t w;
    logic  ack_sample;
    logic loss_fab, loss_host, timeout;
    logic decrease;
    logic congested;
    logic [7:0] rounds;
    w = loop4_i;
    ack_sample = (w.kind == RUE_ACK) && w.sample;
    loss_fab   = (w.kind == RUE_RETX);
    loss_host  = (w.kind == RUE_NACK);
    timeout    = (w.kind == RUE_TIMEOUT);

    for (int i = 0; i < 2; i++) begin
      w.win[i].cwnd_recip = cwnd_recip[i];
      if (ack_sample) begin
        w.win[i].factor = (w.win[i].factor_prod[31:16] > cfg_i.md_max) ?
            cfg_i.md_max : w.win[i].factor_prod[31:16];
      end else begin
        w.win[i].factor = cfg_i.md_max;
      end
      if (w.setup) begin
        w.win[i].mode = MODE_SET;
      end else if (ack_sample) begin
        if (w.win[i].below) w.win[i].mode = MODE_AI;
        else w.win[i].mode = w.can_dec ? MODE_MD : MODE_KEEP;
      end else if (timeout) begin
        w.win[i].mode = MODE_MD;
      end else if ((i == W_FAB) ? loss_fab : loss_host) begin
        w.win[i].mode = w.can_dec ? MODE_MD : MODE_KEEP;
      end else begin
        w.win[i].mode = MODE_KEEP;
      end
    end

    // Decrease time
    decrease = (w.win[W_FAB].mode == MODE_MD) || (w.win[W_HOST].mode == MODE_MD);
    w.nst = w.st;
    if (decrease) begin
      w.nst.last_dec  = w.now;
      w.nst.dec_valid = 1'b1;
    end
    if (ack_sample) w.nst.rtt = w.rtt_evt;

    // Congested rounds and repathing
    congested = (ack_sample && !w.win[W_FAB].below) || loss_fab || timeout;
    rounds    = w.st.round_cong ?
        ((w.st.cong_rounds == 8'hFF) ? 8'hFF : w.st.cong_rounds + 8'd1) : 8'd0;
    w.repath = 1'b0;
    if (!w.st.round_valid) begin
      w.nst.round_valid = 1'b1;
      w.nst.round_start = w.now;
      w.nst.round_cong  = congested;
    end else if (w.round_end) begin
      w.nst.round_start = w.now;
      w.nst.round_cong  = congested;
      if ((cfg_i.repath_rounds != '0) && (rounds >= cfg_i.repath_rounds)) begin
        w.nst.flow_label  = next_label(w.st.flow_label);
        w.nst.cong_rounds = '0;
        w.repath          = 1'b1;
      end else begin
        w.nst.cong_rounds = rounds;
      end
    end else begin
      w.nst.round_cong = w.st.round_cong || congested;
    end

    // Setup
    if (w.setup) begin
      w.nst.rtt         = w.rtt_evt;
      w.nst.last_dec    = '0;
      w.nst.dec_valid   = 1'b0;
      w.nst.round_start = '0;
      w.nst.round_valid = 1'b0;
      w.nst.round_cong  = 1'b0;
      w.nst.cong_rounds = '0;
      w.nst.flow_label  = w.init_label;
      w.repath          = 1'b0;
    end
    loop4_o = w;
  end

  // L5: decrease and increase partial products
  always_comb begin
    work_t w;
    w = loop5_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_hi = 22'(w.win[i].cwnd[21:16]) * 22'(w.win[i].factor);
      w.win[i].md_lo = 32'(w.win[i].cwnd[15:0]) * 32'(w.win[i].factor);
      w.win[i].ai_hi = 28'(w.ai_acked[27:16]) * 28'(w.win[i].cwnd_recip);
      w.win[i].ai_lo = 32'(w.ai_acked[15:0]) * 32'(w.win[i].cwnd_recip);
    end
    loop5_o = w;
  end

  // L6: sum the partial products
  always_comb begin
    work_t w;
    logic [28:0] ai_upper;
    w = loop6_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_dec = 23'(w.win[i].md_hi) + 23'(w.win[i].md_lo[31:16]);
      ai_upper = 29'(w.win[i].ai_hi) + 29'(w.win[i].ai_lo[31:16]);
      w.win[i].ai_prod = {ai_upper, w.win[i].ai_lo[15:0]};
    end
    loop6_o = w;
  end

  // L7: decreased window and increment
  always_comb begin
    work_t w;
    logic [44:0] inc;
    w = loop7_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_cwnd = w.win[i].cwnd - w.win[i].md_dec[CWND_W-1:0];
      inc = w.win[i].ai_prod >> (5'd4 + w.win[i].cwnd_msb);
      w.win[i].ai_inc = (inc[44:CWND_W] != '0) ? CWND_SAT : inc[CWND_W-1:0];
    end
    loop7_o = w;
  end

  // L8: clamp the decrease, add the increase
  always_comb begin
    work_t w;
    w = loop8_i;
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_clamped = clamp({1'b0, w.win[i].md_cwnd}, cfg_i.cwnd_min, cfg_i.cwnd_max);
      w.win[i].ai_sum     = {1'b0, w.win[i].cwnd} + {1'b0, w.win[i].ai_inc};
    end
    loop8_o = w;
  end

  // L9: select the new windows
  always_comb begin
    work_t w;
    logic [CWND_W-1:0] next;
    w = loop9_i;
    for (int i = 0; i < 2; i++) begin
      case (w.win[i].mode)
        MODE_AI:  next = clamp(w.win[i].ai_sum, cfg_i.cwnd_min, cfg_i.cwnd_max);
        MODE_MD:  next = w.win[i].md_clamped;
        MODE_SET: next = w.init_cwnd;
        default:  next = w.win[i].cwnd;
      endcase
      if (i == W_FAB) w.nst.fabric = next;
      else w.nst.host = next;
    end
    loop9_o = w;
  end

endmodule
