// =============================================================================
// hrm_rue_pkg.sv : rate-update engine internal types
// =============================================================================

package hrm_rue_pkg;

  import hrm_pkg::*;

  localparam int unsigned CWND_W = 22;

  localparam logic [CWND_W-1:0] CWND_ONE = CWND_W'(1024);
  localparam logic [CWND_W-1:0] CWND_SAT = '1;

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

endpackage
