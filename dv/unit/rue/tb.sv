// =============================================================================
// tb.sv : rate-update engine unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 64;
  localparam int unsigned MAX_CYCLES = 600000;
  localparam int unsigned LAT_BOUND = 32;
  localparam longint MASK32 = 64'hFFFF_FFFF;
  localparam longint CWND_LIM = 64'h3F_FFFF;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic                     clk;
  logic                     rst_n;
  cfg_t                     cfg;
  logic                     evt_valid;
  logic                     evt_ready;
  rue_evt_t                 evt;
  logic                     setup_valid;
  logic                     setup_ready;
  rue_result_t              setup;
  logic                     res_valid;
  logic                     res_ready;
  rue_result_t              res;
  logic                     init_done;
  logic        [ST_NUM-1:0] stat_inc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hrm_rue #(
      .NUM_CONN(NUM_CONN)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_i        (cfg),
      .evt_valid_i  (evt_valid),
      .evt_ready_o  (evt_ready),
      .evt_i        (evt),
      .setup_valid_i(setup_valid),
      .setup_ready_o(setup_ready),
      .setup_i      (setup),
      .res_valid_o  (res_valid),
      .res_ready_i  (res_ready),
      .res_o        (res),
      .init_done_o  (init_done),
      .stat_inc_o   (stat_inc)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Windows are held as integers in 1/1024 packet, every product and
  // quotient is formed in real arithmetic and floored where the
  // specification floors it.
  typedef struct {
    longint fabric;
    longint host;
    longint rtt;
    longint last_dec;
    bit     dec_valid;
    longint round_start;
    bit     round_valid;
    bit     round_cong;
    int     cong_rounds;
    longint label;
  } mstate_t;

  typedef struct {
    int     conn;
    longint cwnd;
    longint gap;
    longint label;
    bit     repath;
    longint accepted;
    bit     waited;
  } expect_t;

  mstate_t model[NUM_CONN];
  expect_t expq[$];

  function automatic longint floor_div_pow2(real value, int shift);
    return longint'($floor(value / (2.0 ** shift)));
  endfunction

  function automatic longint recip(longint index);
    real value;
    value = $floor(16777216.0 / (256.0 + real'(index)) + 0.5);
    if (value > 65535.0) value = 65535.0;
    return longint'(value);
  endfunction

  function automatic int log2_floor(longint value);
    int pos;
    pos = 0;
    while ((value >> (pos + 1)) != 0) pos++;
    return pos;
  endfunction

  // Reciprocal of max(value, 1) as table entry and exponent
  function automatic longint recip_of(longint value, output int exponent);
    real mantissa;
    longint index;
    if (value < 1) value = 1;
    exponent = log2_floor(value);
    mantissa = real'(value) / (2.0 ** exponent);
    index    = longint'($floor((mantissa - 1.0) * 256.0));
    return recip(index);
  endfunction

  function automatic longint clamp_cwnd(longint value);
    if (value > longint'(cfg.cwnd_max)) return longint'(cfg.cwnd_max);
    if (value < longint'(cfg.cwnd_min)) return longint'(cfg.cwnd_min);
    return value;
  endfunction

  function automatic longint lfsr_step(longint label);
    longint next;
    next = ((label << 1) | (((label >> 19) ^ (label >> 16)) & 1)) & 64'hF_FFFF;
    return (next == 0) ? 1 : next;
  endfunction

  function automatic longint increase(longint cwnd, longint acked);
    longint base, r, inc;
    int exponent;
    base = (cwnd < 1024) ? 1024 : cwnd;
    r    = recip_of(base, exponent);
    inc  = floor_div_pow2(real'(cfg.ai_step) * real'(acked) * real'(r), 4 + exponent);
    if (inc > CWND_LIM) inc = CWND_LIM;
    return clamp_cwnd(cwnd + inc);
  endfunction

  function automatic longint factor_of(longint delay, longint target);
    longint excess, r, ratio, excess16, f;
    int q;
    excess = delay - target;
    r      = recip_of(delay, q);
    if (q >= 15) begin
      excess16 = floor_div_pow2(real'(excess), q - 15);
      ratio    = floor_div_pow2(real'(excess16) * real'(r), 15);
    end else begin
      ratio = floor_div_pow2(real'(excess) * real'(r), q);
    end
    if (ratio > 65535) ratio = 65535;
    f = floor_div_pow2(real'(cfg.md_beta) * real'(ratio), 16);
    if (f > longint'(cfg.md_max)) f = longint'(cfg.md_max);
    return f;
  endfunction

  function automatic longint decrease(longint cwnd, longint f);
    return clamp_cwnd(cwnd - floor_div_pow2(real'(cwnd) * real'(f), 16));
  endfunction

  task automatic model_setup(int conn, longint cwnd, longint label);
    model[conn].fabric = cwnd;
    model[conn].host   = cwnd;
    model[conn].rtt    = (longint'(cfg.fabric_target_ns) + longint'(cfg.host_target_ns));
    if (model[conn].rtt > MASK32) model[conn].rtt = MASK32;
    model[conn].last_dec    = 0;
    model[conn].dec_valid   = 0;
    model[conn].round_start = 0;
    model[conn].round_valid = 0;
    model[conn].round_cong  = 0;
    model[conn].cong_rounds = 0;
    model[conn].label       = label;
  endtask

  task automatic model_clear();
    for (int c = 0; c < NUM_CONN; c++) begin
      model[c] = '{default: 0};
    end
  endtask

  function automatic expect_t model_event(rue_evt_t e);
    mstate_t s;
    expect_t x;
    bit ack_sample, can_dec, congested, dec_any, round_end;
    longint rtt_use, now, nf, nh, eff, r;
    int rounds, exponent;
    s          = model[int'(e.conn)];
    now        = longint'(e.now);
    ack_sample = (e.kind == RUE_ACK) && e.sample_valid;
    rtt_use    = s.rtt;
    if (ack_sample) begin
      rtt_use = longint'(e.fabric_ns) + longint'(e.host_ns);
      if (rtt_use > MASK32) rtt_use = MASK32;
    end
    can_dec = !s.dec_valid || (((now - s.last_dec) & MASK32) >= rtt_use);
    nf      = s.fabric;
    nh      = s.host;
    dec_any = 0;

    // Fabric window
    if (ack_sample) begin
      if (longint'(e.fabric_ns) < longint'(cfg.fabric_target_ns)) begin
        nf = increase(s.fabric, longint'(e.acked));
      end else if (can_dec) begin
        nf = decrease(s.fabric, factor_of(longint'(e.fabric_ns), longint'(cfg.fabric_target_ns)));
        dec_any = 1;
      end
    end else if ((e.kind == RUE_TIMEOUT) || ((e.kind == RUE_RETX) && can_dec)) begin
      nf      = decrease(s.fabric, longint'(cfg.md_max));
      dec_any = 1;
    end

    // End-host window
    if (ack_sample) begin
      if (longint'(e.host_ns) < longint'(cfg.host_target_ns)) begin
        nh = increase(s.host, longint'(e.acked));
      end else if (can_dec) begin
        nh      = decrease(s.host, factor_of(longint'(e.host_ns), longint'(cfg.host_target_ns)));
        dec_any = 1;
      end
    end else if ((e.kind == RUE_TIMEOUT) || ((e.kind == RUE_NACK) && can_dec)) begin
      nh      = decrease(s.host, longint'(cfg.md_max));
      dec_any = 1;
    end

    if (dec_any) begin
      s.last_dec  = now;
      s.dec_valid = 1;
    end
    if (ack_sample) s.rtt = rtt_use;
    s.fabric = nf;
    s.host = nh;

    // Rounds and repathing
    congested = (ack_sample && (longint'(e.fabric_ns) >= longint'(cfg.fabric_target_ns))) ||
        (e.kind == RUE_RETX) || (e.kind == RUE_TIMEOUT);
    round_end = (((now - s.round_start) & MASK32) >= rtt_use);
    x.repath = 0;
    if (!s.round_valid) begin
      s.round_valid = 1;
      s.round_start = now;
      s.round_cong  = congested;
    end else if (round_end) begin
      rounds = s.round_cong ? ((s.cong_rounds == 255) ? 255 : s.cong_rounds + 1) : 0;
      s.round_start = now;
      s.round_cong = congested;
      if ((cfg.repath_rounds != 0) && (rounds >= int'(cfg.repath_rounds))) begin
        s.label       = lfsr_step(s.label);
        s.cong_rounds = 0;
        x.repath      = 1;
      end else begin
        s.cong_rounds = rounds;
      end
    end else begin
      s.round_cong = s.round_cong || congested;
    end
    model[int'(e.conn)] = s;

    // Result
    eff                 = (nf <= nh) ? nf : nh;
    x.conn              = int'(e.conn);
    x.label             = s.label;
    if (eff < 1024) begin
      r      = recip_of(eff, exponent);
      x.cwnd = 1024;
      x.gap  = floor_div_pow2(real'(s.rtt) * real'(r), 6 + exponent);
      if (x.gap > MASK32) x.gap = MASK32;
    end else begin
      x.cwnd = eff;
      x.gap  = 0;
    end
    return x;
  endfunction

  // ===========================================================================
  // Stimulus controls
  // ===========================================================================

  longint cycle;
  longint now_ns;
  bit     evt_on;
  bit     setup_on;
  int     evt_gap_pct;
  int     setup_pct;
  int     res_bp_pct;
  int     hot_pct;
  int     only_conn;
  int     timeout_pct;
  longint accepted_evts;
  longint checked;
  longint waited;
  longint paced;
  longint repathed;
  int     max_lat;
  int     max_lat_wait;
  int     max_lat_checked;
  bit     lat_check;
  bit     head_seen;
  bit     failed;
  longint last_acc        [NUM_CONN];
  int     setups_left;

  task automatic fail(string why);
    if (!failed) begin
      failed = 1;
      $display("TEST FAILED: %s", why);
      $error("%s", why);
      $finish;
    end
  endtask

  function automatic cfg_t random_cfg(bit small_windows);
    cfg_t c;
    c                  = CFG_DEFAULT;
    c.fabric_target_ns = 32'(1000 + $urandom_range(0, 19000));
    c.host_target_ns   = 32'(500 + $urandom_range(0, 4500));
    c.ai_step          = 16'($urandom_range(16, 1024));
    c.md_beta          = 16'($urandom_range(1, 256));
    c.md_max           = 16'($urandom_range(4096, 65535));
    if (small_windows) begin
      c.cwnd_min = 22'($urandom_range(1, 64));
      c.cwnd_max = 22'($urandom_range(4096, 65536));
    end else begin
      c.cwnd_min = 22'($urandom_range(16, 2048));
      c.cwnd_max = 22'($urandom_range(65536, 4194303));
    end
    c.repath_rounds = 8'($urandom_range(0, 5));
    return c;
  endfunction

  function automatic time_t random_delay(time_t target);
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 5) return '0;
    if (pick < 7) return 32'hFFFF_FFF0 + 32'($urandom_range(0, 15));
    if (pick < 12) return 32'($urandom_range(0, 32'h00FF_FFFF));
    if (pick < 55) return 32'($urandom_range(0, int'(target)));
    return target + 32'($urandom_range(0, 3 * int'(target)));
  endfunction

  function automatic int pick_conn();
    if (only_conn >= 0) return only_conn;
    if ($urandom_range(0, 99) < hot_pct) return $urandom_range(0, 3);
    return $urandom_range(0, NUM_CONN - 1);
  endfunction

  function automatic rue_evt_t random_evt();
    rue_evt_t e;
    int kind;
    e      = '0;
    e.conn = conn_t'(pick_conn());
    kind   = $urandom_range(0, 99);
    if (kind < timeout_pct) e.kind = RUE_TIMEOUT;
    else if (kind < timeout_pct + 9) e.kind = RUE_NACK;
    else if (kind < timeout_pct + 18) e.kind = RUE_RETX;
    else if (kind < timeout_pct + 20) e.kind = RUE_SETUP;
    else e.kind = RUE_ACK;
    e.sample_valid = ($urandom_range(0, 99) < 85);
    e.fabric_ns    = random_delay(cfg.fabric_target_ns);
    e.host_ns      = random_delay(cfg.host_target_ns);
    case ($urandom_range(
        0, 19
    ))
      0:       e.acked = 12'($urandom_range(0, 4095));
      1, 2:    e.acked = 12'($urandom_range(0, 255));
      default: e.acked = 12'($urandom_range(0, 16));
    endcase
    if ($urandom_range(0, 49) == 0) now_ns += longint'($urandom_range(0, 200000));
    else now_ns += longint'($urandom_range(0, 4000));
    e.now = time_t'(now_ns);
    return e;
  endfunction

  function automatic rue_result_t random_setup(int conn);
    rue_result_t s;
    s      = '0;
    s.conn = conn_t'(conn);
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: s.cwnd = 22'($urandom_range(1, 2047));
      3:       s.cwnd = 22'($urandom_range(1, 4194303));
      default: s.cwnd = 22'($urandom_range(64, 1024) * 1024);
    endcase
    s.flow_label = ($urandom_range(0, 9) == 0) ? '0 : 20'($urandom_range(0, 20'hFFFFF));
    return s;
  endfunction

  // ===========================================================================
  // Drivers
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) fail("watchdog");
  end

  always @(posedge clk) begin
    if (!evt_valid || evt_ready) begin
      if (evt_on && ($urandom_range(0, 99) >= evt_gap_pct)) begin
        evt_valid <= 1'b1;
        evt       <= random_evt();
      end else begin
        evt_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!setup_valid || setup_ready) begin
      if (setups_left > 0) begin
        setup_valid <= 1'b1;
        setup       <= random_setup(NUM_CONN - setups_left);
        setups_left <= setups_left - 1;
      end else if (setup_on && ($urandom_range(0, 99) < setup_pct)) begin
        setup_valid <= 1'b1;
        setup       <= random_setup(pick_conn());
      end else begin
        setup_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    res_ready <= ($urandom_range(0, 99) >= res_bp_pct);
  end

  // ===========================================================================
  // Monitors
  // ===========================================================================

  always @(posedge clk) begin
    expect_t x;
    int lat;
    if (rst_n) begin
      if ((evt_ready || setup_ready) && !init_done) fail("ready before init done");
      if (setup_valid && setup_ready) begin
        model_setup(int'(setup.conn), longint'(setup.cwnd), longint'(setup.flow_label));
        last_acc[int'(setup.conn)] = cycle;
      end
      if (evt_valid && evt_ready) begin
        x                        = model_event(evt);
        x.accepted               = cycle;
        x.waited                 = (cycle - last_acc[int'(evt.conn)]) <= 12;
        last_acc[int'(evt.conn)] = cycle;
        expq.push_back(x);
        accepted_evts++;
        if (!stat_inc[ST_RUE_EVT]) fail("event statistic missing");
      end else if (stat_inc[ST_RUE_EVT]) begin
        fail("event statistic without event");
      end

      if (res_valid && !head_seen) begin
        if (expq.size() == 0) fail("result without event");
        lat = int'(cycle - expq[0].accepted);
        if (lat > max_lat) max_lat = lat;
        if (expq[0].waited && (lat > max_lat_wait)) max_lat_wait = lat;
        if (lat_check && (lat > max_lat_checked)) max_lat_checked = lat;
        if (lat_check && (lat > int'(LAT_BOUND))) begin
          fail($sformatf("latency %0d cycles for conn %0d", lat, expq[0].conn));
        end
        head_seen = 1;
      end
      if (res_valid && res_ready) begin
        x = expq.pop_front();
        head_seen = 0;
        if ((int'(res.conn) != x.conn) || (longint'(res.cwnd) != x.cwnd) ||
            (longint'(res.pace_gap_ns) != x.gap) || (longint'(res.flow_label) != x.label) ||
            (res.repath != x.repath)) begin
          fail($sformatf(
               "result %0d conn %0d/%0d cwnd %0d/%0d gap %0d/%0d label %0h/%0h repath %0d/%0d",
               checked,
               res.conn,
               x.conn,
               res.cwnd,
               x.cwnd,
               res.pace_gap_ns,
               x.gap,
               res.flow_label,
               x.label,
               res.repath,
               x.repath
               ));
        end
        checked++;
        if (x.waited) waited++;
        if (x.gap != 0) paced++;
        if (x.repath) repathed++;
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic drain();
    int quiet;
    evt_on   = 0;
    setup_on = 0;
    quiet    = 0;
    while (quiet < 40) begin
      @(posedge clk);
      if ((expq.size() == 0) && !evt_valid && !setup_valid && (setups_left == 0)) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic run_events(longint count);
    longint target;
    target = accepted_evts + count;
    evt_on = 1;
    while (accepted_evts < target) @(posedge clk);
    drain();
  endtask

  task automatic setup_all();
    setups_left = NUM_CONN;
    while (setups_left > 0) @(posedge clk);
    drain();
  endtask

  initial begin
    failed          = 0;
    cycle           = 0;
    now_ns          = 64'hFFFF_FFFF - 64'd300000;
    evt_on          = 0;
    setup_on        = 0;
    evt_gap_pct     = 0;
    setup_pct       = 0;
    res_bp_pct      = 0;
    hot_pct         = 50;
    only_conn       = -1;
    timeout_pct     = 4;
    lat_check       = 1;
    head_seen       = 0;
    setups_left     = 0;
    evt_valid       = 0;
    setup_valid     = 0;
    res_ready       = 1;
    evt             = '0;
    setup           = '0;
    max_lat         = 0;
    max_lat_wait    = 0;
    max_lat_checked = 0;
    accepted_evts   = 0;
    checked         = 0;
    waited          = 0;
    paced           = 0;
    repathed        = 0;
    for (int c = 0; c < NUM_CONN; c++) last_acc[c] = -100;
    cfg = random_cfg(0);
    model_clear();


    // Reset, with an event waiting in the first cycle after it
    rst_n = 0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1;
    evt_on = 1;
    wait (init_done);
    run_events(200);

    // Random traffic on set-up connections
    setup_all();
    setup_on  = 1;
    setup_pct = 2;
    run_events(4000);

    // Small windows and pacing, with backpressure
    cfg         = random_cfg(1);
    timeout_pct = 20;
    setup_all();
    setup_on    = 1;
    evt_gap_pct = 30;
    res_bp_pct  = 40;
    lat_check   = 0;
    run_events(4000);

    // One connection back to back
    res_bp_pct  = 0;
    evt_gap_pct = 0;
    lat_check   = 1;
    timeout_pct = 4;
    only_conn   = 5;
    run_events(300);
    only_conn  = -1;

    // Reset in mid-traffic
    cfg        = random_cfg(0);
    evt_on     = 1;
    setup_on   = 1;
    res_bp_pct = 20;
    lat_check  = 0;
    repeat (300) @(posedge clk);
    #1 rst_n = 0;
    repeat (3) @(posedge clk);
    expq.delete();
    head_seen = 0;
    model_clear();
    #1 rst_n = 1;
    wait (init_done);
    run_events(500);

    // More traffic after the reset
    setup_all();
    setup_on   = 1;
    res_bp_pct = 0;
    lat_check  = 1;
    hot_pct    = 80;
    run_events(4000);

    $display("checked %0d results, %0d after a same-connection wait, %0d paced, %0d repaths",
             checked, waited, paced, repathed);
    $display("latency max %0d cycles without result backpressure, %0d overall, %0d after a wait",
             max_lat_checked, max_lat, max_lat_wait);
    if (waited == 0) fail("no same-connection wait exercised");
    if (paced == 0) fail("no pacing result");
    if (repathed == 0) fail("no repath");
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
