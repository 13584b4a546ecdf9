// =============================================================================
// hrm_rue.sv : rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Events from the acknowledgment processor
    input  logic     evt_valid_i,
    output logic     evt_ready_o,
    input  rue_evt_t evt_i,

    // Connection setup resets the engine's state
    input  logic        setup_valid_i,
    output logic        setup_ready_o,
    input  rue_result_t setup_i,

    // Results for the scheduler's parameter RAM
    output logic        res_valid_o,
    input  logic        res_ready_i,
    output rue_result_t res_o,

    output logic              init_done_o,
    output logic [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned IDX_W = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1;
  localparam int unsigned CWND_W = 22;
  localparam int unsigned OUT_DEPTH = 16;
  localparam int unsigned PEND_W = $clog2(OUT_DEPTH + 1);

  localparam logic [CWND_W-1:0] CWND_ONE = CWND_W'(1024);
  localparam logic [CWND_W-1:0] CWND_SAT = '1;

  // Stage numbers: three sample stages, the issue stage, then the loop
  localparam int S_ISSUE = 3;
  localparam int S_READ = 4;  // RAM data valid
  localparam int S_WRITE = 12;  // new state written
  localparam int S_FWD = 13;  // forwarded to S_READ
  localparam int S_LAST = 17;  // result into the output queue
  localparam int NSTAGE = S_LAST + 1;

  localparam int W_FAB = 0;
  localparam int W_HOST = 1;

  typedef enum logic [1:0] {
    MODE_KEEP = 2'd0,
    MODE_AI   = 2'd1,
    MODE_MD   = 2'd2,
    MODE_SET  = 2'd3
  } mode_e;

  // Per-connection state
  typedef struct packed {
    logic [CWND_W-1:0] fabric;
    logic [CWND_W-1:0] host;
    time_t             rtt;
    time_t             last_dec;
    logic              dec_valid;
    time_t             round_start;
    logic              round_valid;
    logic              round_cong;
    logic [7:0]        cong_rounds;
    flow_label_t       flow_label;
  } state_t;

  // Working values of one window
  typedef struct packed {
    time_t             delay;
    logic              below;
    time_t             excess;
    logic [16:0]       excess_low;
    logic [15:0]       target_high;
    logic [4:0]        delay_msb;
    logic [7:0]        delay_idx;
    logic [15:0]       excess16;
    logic [3:0]        ratio_shift;
    logic [15:0]       delay_recip;
    logic [31:0]       ratio_prod;
    logic [15:0]       ratio;
    logic [CWND_W-1:0] cwnd;
    logic [CWND_W-1:0] cwnd_norm;
    logic [4:0]        cwnd_msb;
    logic [31:0]       factor_prod;
    logic [7:0]        cwnd_idx;
    logic [15:0]       factor;
    logic [15:0]       cwnd_recip;
    mode_e             mode;
    logic [21:0]       md_hi;
    logic [31:0]       md_lo;
    logic [27:0]       ai_hi;
    logic [31:0]       ai_lo;
    logic [22:0]       md_dec;
    logic [44:0]       ai_prod;
    logic [CWND_W-1:0] md_cwnd;
    logic [CWND_W-1:0] ai_inc;
    logic [CWND_W-1:0] md_clamped;
    logic [CWND_W:0]   ai_sum;
    logic [3:0]        small_msb;
  } win_work_t;

  // Everything one event carries down the pipeline
  typedef struct packed {
    logic              setup;
    rue_evt_kind_e     kind;
    logic sample;
    logic [IDX_W-1:0]  conn;
    time_t             now;
    logic [11:0]       acked;
    logic [CWND_W-1:0] init_cwnd;
    flow_label_t       init_label;
    time_t             rtt_evt;
    logic [16:0]       rtt_low;
    logic [15:0]       rtt_high_a;
    logic [15:0]       rtt_high_b;
    logic [27:0]       ai_acked;
    logic [19:0]       ai_part_lo;
    logic [19:0]       ai_part_mid;
    logic [19:0]       ai_part_hi;
    logic [23:0]       ai_upper;
    win_work_t [1:0]   win;
    state_t            st;
    state_t            nst;
    time_t             rtt_use;
    time_t             since_dec;
    time_t             since_round;
    logic              can_dec;
    logic              round_end;
    logic              repath;
    logic              eff_fabric;
    logic [CWND_W-1:0] eff;
    logic [3:0]        eff_msb;
    logic              below_one;
    logic [7:0]        eff_idx;
    logic [15:0]       eff_recip;
    logic [31:0]       gap_hi;
    logic [31:0]       gap_lo;
    logic [47:0]       gap_prod;
  } work_t;

  // ===========================================================================
  // Arithmetic helpers
  // ===========================================================================

  function automatic logic [4:0] msb32(logic [31:0] value);
    logic [4:0] pos;
    pos = '0;
    for (int i = 0; i < 32; i++) begin
      if (value[i]) pos = 5'(i);
    end
    return pos;
  endfunction

  // Eight bits below the leading one
  function automatic logic [7:0] norm8(logic [31:0] value, logic [4:0] pos);
    if (pos >= 5'd8) return 8'(value >> (pos - 5'd8));
    return 8'(value << (5'd8 - pos));
  endfunction

  function automatic logic [CWND_W-1:0] clamp(logic [CWND_W:0] value, logic [CWND_W-1:0] lo,
                                              logic [CWND_W-1:0] hi);
    if (value > {1'b0, hi}) return hi;
    if (value < {1'b0, lo}) return lo;
    return value[CWND_W-1:0];
  endfunction

  // Fibonacci LFSR, taps 20 and 17; zero restarts at one
  function automatic flow_label_t next_label(flow_label_t label);
    flow_label_t stepped;
    stepped = {label[18:0], label[19] ^ label[16]};
    return (stepped == '0) ? flow_label_t'(1) : stepped;
  endfunction

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================

  cfg_t                     cfg_q;
  logic        [NSTAGE-1:0] valid_q;
  work_t                    work_q      [NSTAGE];
  work_t                    calc        [NSTAGE];
  logic        [ S_ISSUE:0] load;
  logic        [ S_ISSUE:0] move;
  logic                     issue;
  logic                     hazard;
  logic                     credit_ok;
  logic        [PEND_W-1:0] pending_q;

  logic                     init_done_q;
  logic        [ IDX_W-1:0] sweep_q;

  logic                     in_valid;
  logic                     in_setup;
  logic        [ IDX_W-1:0] in_conn;
  logic                     in_busy;
  logic                     accept;

  state_t                   ram_rdata;
  logic                     ram_we;
  logic        [ IDX_W-1:0] ram_waddr;
  state_t                   ram_wdata;

  logic                     out_push;
  logic                     out_ready;
  rue_result_t              out_data;
  logic                     out_pop;
  logic        [PEND_W-1:0] out_count;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // Registered here so that no stage starts its arithmetic late by the port
  // budget. A change reaches the engine one cycle later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  // An event is refused while its connection waits ahead of the issue
  // stage. That bounds the wait of an accepted event to one loop time.
  assign in_setup = setup_valid_i;
  assign in_valid = setup_valid_i || evt_valid_i;
  assign in_conn  = setup_valid_i ? IDX_W'(setup_i.conn) : IDX_W'(evt_i.conn);

  always_comb begin
    in_busy = 1'b0;
    for (int k = 0; k <= S_ISSUE; k++) begin
      if (valid_q[k] && (work_q[k].conn == in_conn)) in_busy = 1'b1;
    end
  end

  assign accept        = init_done_q && in_valid && load[0] && !in_busy;
  assign setup_ready_o = init_done_q && load[0] && !in_busy;
  assign evt_ready_o   = init_done_q && load[0] && !in_busy && !setup_valid_i;

  // Same connection between the read and the write stages
  always_comb begin
    hazard = 1'b0;
    for (int k = S_READ; k < S_WRITE; k++) begin
      if (valid_q[k] && (work_q[k].conn == work_q[S_ISSUE].conn)) hazard = 1'b1;
    end
  end

  assign credit_ok = (pending_q < PEND_W'(OUT_DEPTH));
  assign issue     = valid_q[S_ISSUE] && !hazard && credit_ok;

  always_comb begin
    move[S_ISSUE] = issue;
    load[S_ISSUE] = !valid_q[S_ISSUE] || issue;
    for (int k = S_ISSUE - 1; k >= 0; k--) begin
      move[k] = valid_q[k] && load[k+1];
      load[k] = !valid_q[k] || move[k];
    end
  end

  // ===========================================================================
  // Stage arithmetic
  // ===========================================================================

  logic [15:0] delay_recip[2];
  logic [15:0] cwnd_recip [2];
  logic [15:0] eff_recip;

  for (genvar w = 0; w < 2; w++) begin : g_recip
    hrm_rue_recip u_delay_recip (
        .index_i(work_q[2].win[w].delay_idx),
        .value_o(delay_recip[w])
    );
    hrm_rue_recip u_cwnd_recip (
        .index_i(work_q[6].win[w].cwnd_idx),
        .value_o(cwnd_recip[w])
    );
  end

  hrm_rue_recip u_eff_recip (
      .index_i(work_q[14].eff_idx),
      .value_o(eff_recip)
  );

  // Sample stage 1: lower halves of the target comparisons and of the delay
  // sum, AI gain partial products. The comparisons and the delay sum end in
  // stage 2 and the 16 by 12 AI gain product in stage 3, because none of
  // them fits one cycle whole. The sum is read first in stage 5 and the gain
  // in stage 8.
  always_comb begin
    work_t w;
    time_t delay, target;
    time_t rtt_a, rtt_b;
    w = work_q[0];
    for (int i = 0; i < 2; i++) begin
      delay                = w.win[i].delay;
      target               = (i == W_FAB) ? cfg_q.fabric_target_ns : cfg_q.host_target_ns;
      w.win[i].excess_low  = {1'b0, delay[15:0]} - {1'b0, target[15:0]};
      w.win[i].target_high = target[31:16];
      w.win[i].delay_msb   = msb32(delay);
    end
    if (w.setup) begin
      rtt_a = cfg_q.fabric_target_ns;
      rtt_b = cfg_q.host_target_ns;
    end else begin
      rtt_a = w.win[W_FAB].delay;
      rtt_b = w.win[W_HOST].delay;
    end
    w.rtt_low    = {1'b0, rtt_a[15:0]} + {1'b0, rtt_b[15:0]};
    w.rtt_high_a = rtt_a[31:16];
    w.rtt_high_b = rtt_b[31:16];
    w.ai_part_lo = 20'(cfg_q.ai_step) * 20'(w.acked[3:0]);
    w.ai_part_mid = 20'(cfg_q.ai_step) * 20'(w.acked[7:4]);
    w.ai_part_hi = 20'(cfg_q.ai_step) * 20'(w.acked[11:8]);
    calc[1] = w;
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
    w = work_q[1];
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
    rtt_high = {1'b0, w.rtt_high_a} + {1'b0, w.rtt_high_b} + 17'(w.rtt_low[16]);
    w.rtt_evt = rtt_high[16] ? '1 : {rtt_high[15:0], w.rtt_low[15:0]};
    w.ai_upper = 24'(w.ai_part_mid) + {w.ai_part_hi, 4'd0};
    calc[2] = w;
  end

  // Sample stage 3: delay reciprocals, AI gain
  always_comb begin
    work_t w;
    w = work_q[2];
    for (int i = 0; i < 2; i++) w.win[i].delay_recip = delay_recip[i];
    w.ai_acked = 28'(w.ai_part_lo) + {w.ai_upper, 4'd0};
    calc[3] = w;
  end

  // L1: excess over delay
  always_comb begin
    work_t w;
    w = work_q[3];
    for (int i = 0; i < 2; i++) begin
      w.win[i].ratio_prod = 32'(w.win[i].excess16) * 32'(w.win[i].delay_recip);
    end
    calc[4] = w;
  end

  // L2: state arrives, forwarded from the write stage when it is younger
  always_comb begin
    work_t w;
    logic [31:0] ratio;
    w = work_q[4];
    if (valid_q[S_FWD] && (work_q[S_FWD].conn == w.conn)) w.st = work_q[S_FWD].nst;
    else w.st = ram_rdata;
    w.win[W_FAB].cwnd  = w.st.fabric;
    w.win[W_HOST].cwnd = w.st.host;
    for (int i = 0; i < 2; i++) begin
      ratio              = w.win[i].ratio_prod >> w.win[i].ratio_shift;
      w.win[i].ratio     = (ratio[31:16] != '0) ? 16'hFFFF : ratio[15:0];
      w.win[i].cwnd_norm = (w.win[i].cwnd < CWND_ONE) ? CWND_ONE : w.win[i].cwnd;
      w.win[i].cwnd_msb  = msb32(32'(w.win[i].cwnd_norm));
    end
    w.since_dec   = w.now - w.st.last_dec;
    w.since_round = w.now - w.st.round_start;
    w.rtt_use     = ((w.kind == RUE_ACK) && w.sample) ? w.rtt_evt : w.st.rtt;
    calc[5]       = w;
  end

  // L3: decrease factor product, round and decrease gates
  always_comb begin
    work_t w;
    w = work_q[5];
    for (int i = 0; i < 2; i++) begin
      w.win[i].factor_prod = 32'(cfg_q.md_beta) * 32'(w.win[i].ratio);
      w.win[i].cwnd_idx    = norm8(32'(w.win[i].cwnd_norm), w.win[i].cwnd_msb);
    end
    w.can_dec = !w.st.dec_valid || (w.since_dec >= w.rtt_use);
    w.round_end = (w.since_round >= w.rtt_use);
    calc[6] = w;
  end

  // L4: modes, factors and round accounting
  always_comb begin
    work_t w;
    logic  ack_sample;
    logic loss_fab, loss_host, timeout;
    logic decrease;
    logic congested;
    logic [7:0] rounds;
    w = work_q[6];
    ack_sample = (w.kind == RUE_ACK) && w.sample;
    loss_fab   = (w.kind == RUE_RETX);
    loss_host  = (w.kind == RUE_NACK);
    timeout    = (w.kind == RUE_TIMEOUT);

    for (int i = 0; i < 2; i++) begin
      w.win[i].cwnd_recip = cwnd_recip[i];
      if (ack_sample) begin
        w.win[i].factor = (w.win[i].factor_prod[31:16] > cfg_q.md_max) ?
            cfg_q.md_max : w.win[i].factor_prod[31:16];
      end else begin
        w.win[i].factor = cfg_q.md_max;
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
      if ((cfg_q.repath_rounds != '0) && (rounds >= cfg_q.repath_rounds)) begin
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
    calc[7] = w;
  end

  // L5: decrease and increase partial products
  always_comb begin
    work_t w;
    w = work_q[7];
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_hi = 22'(w.win[i].cwnd[21:16]) * 22'(w.win[i].factor);
      w.win[i].md_lo = 32'(w.win[i].cwnd[15:0]) * 32'(w.win[i].factor);
      w.win[i].ai_hi = 28'(w.ai_acked[27:16]) * 28'(w.win[i].cwnd_recip);
      w.win[i].ai_lo = 32'(w.ai_acked[15:0]) * 32'(w.win[i].cwnd_recip);
    end
    calc[8] = w;
  end

  // L6: sum the partial products
  always_comb begin
    work_t w;
    logic [28:0] ai_upper;
    w = work_q[8];
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_dec = 23'(w.win[i].md_hi) + 23'(w.win[i].md_lo[31:16]);
      ai_upper = 29'(w.win[i].ai_hi) + 29'(w.win[i].ai_lo[31:16]);
      w.win[i].ai_prod = {ai_upper, w.win[i].ai_lo[15:0]};
    end
    calc[9] = w;
  end

  // L7: decreased window and increment
  always_comb begin
    work_t w;
    logic [44:0] inc;
    w = work_q[9];
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_cwnd = w.win[i].cwnd - w.win[i].md_dec[CWND_W-1:0];
      inc = w.win[i].ai_prod >> (5'd4 + w.win[i].cwnd_msb);
      w.win[i].ai_inc = (inc[44:CWND_W] != '0) ? CWND_SAT : inc[CWND_W-1:0];
    end
    calc[10] = w;
  end

  // L8: clamp the decrease, add the increase
  always_comb begin
    work_t w;
    w = work_q[10];
    for (int i = 0; i < 2; i++) begin
      w.win[i].md_clamped = clamp({1'b0, w.win[i].md_cwnd}, cfg_q.cwnd_min, cfg_q.cwnd_max);
      w.win[i].ai_sum     = {1'b0, w.win[i].cwnd} + {1'b0, w.win[i].ai_inc};
    end
    calc[11] = w;
  end

  // L9: select the new windows
  always_comb begin
    work_t w;
    logic [CWND_W-1:0] next;
    w = work_q[11];
    for (int i = 0; i < 2; i++) begin
      case (w.win[i].mode)
        MODE_AI:  next = clamp(w.win[i].ai_sum, cfg_q.cwnd_min, cfg_q.cwnd_max);
        MODE_MD:  next = w.win[i].md_clamped;
        MODE_SET: next = w.init_cwnd;
        default:  next = w.win[i].cwnd;
      endcase
      if (i == W_FAB) w.nst.fabric = next;
      else w.nst.host = next;
    end
    calc[12] = w;
  end

  // L10: compare windows, find leading ones below one packet
  always_comb begin
    work_t w;
    logic [4:0] pos_fab, pos_host;
    w = work_q[12];
    pos_fab = msb32(32'(w.nst.fabric[9:0]));
    pos_host = msb32(32'(w.nst.host[9:0]));
    w.eff_fabric = (w.nst.fabric <= w.nst.host);
    w.win[W_FAB].small_msb = pos_fab[3:0];
    w.win[W_HOST].small_msb = pos_host[3:0];
    calc[13] = w;
  end

  // L11: effective window and its normalized mantissa
  always_comb begin
    work_t w;
    logic [CWND_W-1:0] floor_one;
    w           = work_q[13];
    w.eff       = w.eff_fabric ? w.nst.fabric : w.nst.host;
    w.eff_msb   = w.eff_fabric ? w.win[W_FAB].small_msb : w.win[W_HOST].small_msb;
    w.below_one = (w.eff < CWND_ONE);
    floor_one   = (w.eff == '0) ? CWND_W'(1) : w.eff;
    w.eff_idx   = norm8(32'(floor_one), {1'b0, w.eff_msb});
    calc[14]    = w;
  end

  // L12: reciprocal of the effective window
  always_comb begin
    work_t w;
    w = work_q[14];
    w.eff_recip = eff_recip;
    calc[15] = w;
  end

  // L13: pacing partial products
  always_comb begin
    work_t w;
    w = work_q[15];
    w.gap_hi = 32'(w.nst.rtt[31:16]) * 32'(w.eff_recip);
    w.gap_lo = 32'(w.nst.rtt[15:0]) * 32'(w.eff_recip);
    calc[16] = w;
  end

  // L14: pacing product
  always_comb begin
    work_t w;
    logic [32:0] upper;
    w = work_q[16];
    upper = 33'(w.gap_hi) + 33'(w.gap_lo[31:16]);
    w.gap_prod = {upper[31:0], w.gap_lo[15:0]};
    calc[17] = w;
  end

  // Result
  always_comb begin
    logic [47:0] gap;
    gap                 = work_q[S_LAST].gap_prod >> (6 + work_q[S_LAST].eff_msb);
    out_data            = '0;
    out_data.conn       = conn_t'(work_q[S_LAST].conn);
    out_data.flow_label = work_q[S_LAST].nst.flow_label;
    out_data.repath     = work_q[S_LAST].repath;
    if (work_q[S_LAST].below_one) begin
      out_data.cwnd        = CWND_ONE;
      out_data.pace_gap_ns = (gap[47:32] != '0) ? '1 : gap[31:0];
    end else begin
      out_data.cwnd        = work_q[S_LAST].eff;
      out_data.pace_gap_ns = '0;
    end
  end

  // Input image of an accepted event
  always_comb begin
    calc[0]       = '0;
    calc[0].setup = in_setup;
    calc[0].conn  = in_conn;
    if (in_setup) begin
      calc[0].kind       = RUE_SETUP;
      calc[0].init_cwnd  = setup_i.cwnd;
      calc[0].init_label = setup_i.flow_label;
    end else begin
      calc[0].kind              = evt_i.kind;
      calc[0].sample            = evt_i.sample_valid;
      calc[0].now               = evt_i.now;
      calc[0].acked             = evt_i.acked;
      calc[0].win[W_FAB].delay  = evt_i.fabric_ns;
      calc[0].win[W_HOST].delay = evt_i.host_ns;
    end
  end

  // ===========================================================================
  // Pipeline state
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (load[0]) valid_q[0] <= accept;
      for (int k = 1; k <= S_ISSUE; k++) begin
        if (load[k]) valid_q[k] <= move[k-1];
      end
      valid_q[S_ISSUE+1] <= issue;
      for (int k = S_ISSUE + 2; k < NSTAGE; k++) valid_q[k] <= valid_q[k-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load[0] && accept) work_q[0] <= calc[0];
    for (int k = 1; k <= S_ISSUE; k++) begin
      if (load[k] && move[k-1]) work_q[k] <= calc[k];
    end
    for (int k = S_ISSUE + 1; k < NSTAGE; k++) work_q[k] <= calc[k];
  end

  // Results owed to the output queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PEND_W'(issue && !work_q[S_ISSUE].setup) - PEND_W'(out_pop);
    end
  end

  // ===========================================================================
  // State RAM and init sweep
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == IDX_W'(NUM_CONN - 1)) init_done_q <= 1'b1;
    end
  end

  assign ram_we    = !init_done_q || valid_q[S_WRITE];
  assign ram_waddr = init_done_q ? work_q[S_WRITE].conn : sweep_q;
  assign ram_wdata = init_done_q ? work_q[S_WRITE].nst : '0;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH($bits(state_t))
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (issue),
      .raddr_i(work_q[S_ISSUE].conn),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // ===========================================================================
  // Output queue
  // ===========================================================================

  assign out_push = valid_q[S_LAST] && !work_q[S_LAST].setup;

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(rue_result_t))
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(res_valid_o),
      .out_ready_i(res_ready_i),
      .out_data_o (res_o),
      .count_o    (out_count)
  );

  assign out_pop     = res_valid_o && res_ready_i;
  assign init_done_o = init_done_q;

  always_comb begin
    stat_inc_o             = '0;
    stat_inc_o[ST_RUE_EVT] = accept && !in_setup;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_out_room, out_push |-> out_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_pending_covers_queue, pending_q >= out_count, clk_i, rst_ni)
  `HRM_ASSERT(a_pending_bound, pending_q <= PEND_W'(OUT_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_no_accept_in_init, !init_done_q |-> !evt_ready_o && !setup_ready_o, clk_i, rst_ni)
  `HRM_ASSERT(a_evt_conn_range, evt_valid_i |-> (32'(evt_i.conn) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_setup_conn_range, setup_valid_i |-> (32'(setup_i.conn) < NUM_CONN), clk_i, rst_ni)
  `HRM_ASSERT(a_issue_no_hazard, issue |-> !hazard, clk_i, rst_ni)
  `HRM_ASSERT(a_write_known, valid_q[S_WRITE] |-> !$isunknown(work_q[S_WRITE].nst), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_res, res_valid_o, res_ready_i, res_o, clk_i, rst_ni)

endmodule
