// =============================================================================
// hrm_tb_env.svh : environment, bring-up and end-of-phase checks
// =============================================================================

class hrm_tb_env;
  virtual hrm_tb_if vif[2];
  hrm_tb_hostmem    mem[2];
  hrm_tb_axi_slave  axi[2];
  hrm_tb_regs       regs[2];
  hrm_tb_ini_ulp    ini[2];
  hrm_tb_tgt_ulp    tgt[2];
  hrm_tb_net        net[2];
  hrm_tb_wire_mon   mon;
  hrm_tb_model      model;
  hrm_tb_cov        cov;

  // case profile
  string            test;
  int unsigned      conns;
  int unsigned      txns;
  int unsigned      dir;
  int unsigned      ordered_pct;
  int unsigned      seq_wrap;
  int unsigned      win_mode;
  int unsigned      progress_limit;
  int unsigned      push_wait_max;
  int unsigned      rx_stall_limit;
  longint unsigned  both_waiting[2];
  int unsigned      unsync_end;
  int unsigned      query_max;
  bit               check_stats;

  // reset and init observation
  longint unsigned  rise_at[2];
  longint unsigned  ready_rise[2][4];
  longint unsigned  valid_seen[2][4];
  longint unsigned  busy_seen_at[2];

  hrm_tb_pair       pairs[$];
  longint unsigned  events_seen[2];
  longint unsigned  sec_seen[2];
  longint unsigned  stale_gen_seen[2];
  longint unsigned  maybe_seen[2];
  int unsigned      used_conn[2][int unsigned];

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    vif[0] = a;
    vif[1] = b;
    cov    = new();
    for (int unsigned e = 0; e < 2; e++) mem[e] = new(e);
    model  = new(mem[0], mem[1], cov);
    mon    = new(model, cov);
    model.mon = mon;
    for (int unsigned e = 0; e < 2; e++) begin
      axi[e]  = new(vif[e], mem[e], cov, e);
      regs[e] = new(vif[e], e);
      ini[e]  = new(vif[e], e, model, mem[e], cov);
      tgt[e]  = new(vif[e], e, model, mem[e], cov, ini[e]);
    end
    net[0] = new(vif[0], vif[1], 0, mon, cov);
    net[1] = new(vif[1], vif[0], 1, mon, cov);

    test           = hrm_tb_knob::get_str("TEST", "traffic");
    conns          = hrm_tb_knob::get("CONNS", 8);
    txns           = hrm_tb_knob::get("TXNS", 200);
    dir            = hrm_tb_knob::get("DIR", 0);
    ordered_pct    = hrm_tb_knob::get("ORDERED_PCT", 50);
    seq_wrap       = hrm_tb_knob::get("SEQ_WRAP", 0);
    win_mode       = hrm_tb_knob::get("WIN_MODE", 1);
    progress_limit = hrm_tb_knob::get("PROGRESS_LIMIT", 40000);
    push_wait_max  = hrm_tb_knob::get("PUSH_WAIT_MAX", 0);
    rx_stall_limit = hrm_tb_knob::get("RX_STALL_LIMIT", 0);
    unsync_end     = hrm_tb_knob::get("UNSYNC_END", 0);
    query_max      = hrm_tb_knob::get("QUERY_MAX", 1 << 30);
    check_stats    = hrm_tb_knob::get("CHECK_STATS", 1);
    if (conns > hrm_tb_base_pkg::NUM_CONN) conns = hrm_tb_base_pkg::NUM_CONN;
  endfunction

  // ===========================================================================
  // Background processes
  // ===========================================================================

  function void idle_signals();
    for (int unsigned e = 0; e < 2; e++) begin
      vif[e].rst_n <= 1'b0;
      regs[e].idle_signals();
      ini[e].idle_signals();
      tgt[e].idle_signals();
      net[e].idle_signals();
    end
  endfunction

  task start();
    for (int unsigned e = 0; e < 2; e++) begin
      automatic int unsigned k = e;
      fork
        axi[k].run();
        ini[k].run();
        tgt[k].run();
        net[k].run();
        watch_ready(k);
        watch_progress(k);
      join_none
    end
  endtask

  // First cycle each ready rises and each valid is seen after reset
  task watch_ready(int unsigned e);
    forever begin
      bit valid[4], ready[4];
      @(posedge vif[e].clk);
      if (!vif[e].rst_n) begin
        for (int unsigned k = 0; k < 4; k++) begin
          ready_rise[e][k] = 0;
          valid_seen[e][k] = 0;
        end
        continue;
      end
      valid = '{vif[e].ini_push_valid, vif[e].ini_pull_valid, vif[e].tgt_rsp_valid, vif[e].rx_tvalid};
      ready = '{vif[e].ini_push_ready, vif[e].ini_pull_ready, vif[e].tgt_rsp_ready, vif[e].rx_tready};
      for (int unsigned k = 0; k < 4; k++) begin
        if (valid_seen[e][k] == 0 && valid[k]) valid_seen[e][k] = vif[e].cycle;
        if (ready_rise[e][k] == 0 && ready[k] && !vif[e].in_reset) ready_rise[e][k] = vif[e].cycle;
      end
    end
  endtask

  // Pushes must keep moving while pulls wait at the port. With a bound set,
  // a push waits at most that long while the pull stream is stalled.
  task watch_progress(int unsigned e);
    longint unsigned stalled = 0;
    longint unsigned last_data = 0;
    int unsigned last_push = 0;
    int unsigned push_wait = 0;
    longint unsigned rx_held = 0;
    forever begin
      @(posedge vif[e].clk);
      if (vif[e].in_reset) begin
        stalled   = 0;
        push_wait = 0;
        rx_held   = 0;
        continue;
      end

      // the parser waits only for its header rate or a full ACK and NACK buffer
      rx_held = (vif[e].rx_tvalid && !vif[e].rx_tready) ? rx_held + 1 : 0;
      if (rx_stall_limit > 0 && rx_held == rx_stall_limit) begin
        hrm_tb_log::error($sformatf("end %0d: rx_tready low for %0d cycles with a packet waiting, from cycle %0d",
                                    e, rx_held, vif[e].cycle - rx_held));
      end
      if (vif[e].ini_push_valid && vif[e].ini_push_ready && vif[e].ini_pull_valid &&
          !vif[e].ini_pull_ready) begin
        both_waiting[e]++;
      end
      if (vif[e].ini_push_valid && !vif[e].ini_push_ready && vif[e].ini_pull_valid &&
          !vif[e].ini_pull_ready) begin
        push_wait++;
        if (push_wait_max > 0 && push_wait == push_wait_max + 1) begin
          hrm_tb_log::error($sformatf("end %0d: push waited %0d cycles at the port while pulls stalled",
                                      e, push_wait));
        end
      end else if (!vif[e].ini_push_valid || vif[e].ini_push_ready) begin
        push_wait = 0;
      end
      if (mon.new_data[e] != last_data || model.open_push[e] != last_push ||
          !(vif[e].ini_pull_valid && !vif[e].ini_pull_ready) ||
          (model.open_push[e] == 0 && ini[e].push_plan.size() == 0 && !vif[e].ini_push_valid)) begin
        stalled = 0;
      end else begin
        stalled++;
      end
      last_data = mon.new_data[e];
      last_push = model.open_push[e];
      if (stalled == progress_limit) begin
        hrm_tb_log::error($sformatf("end %0d: no push progress for %0d cycles while pulls stall",
                                    e, progress_limit));
      end
    end
  endtask

  // ===========================================================================
  // Reset and init
  // ===========================================================================

  task reset_end(int unsigned e, int unsigned cycles = 12);
    hrm_tb_log::info($sformatf("end %0d: reset", e));
    vif[e].rst_n <= 1'b0;
    @(posedge vif[e].clk);
    model.on_reset(e);
    ini[e].drop_plans();
    mon.clear_counts(e);
    hrm_tb_regs::on_reset(e);
    events_seen[e]    = 0;
    sec_seen[e]       = 0;
    stale_gen_seen[e] = 0;
    maybe_seen[e]     = 0;
    model.cpl_err[e]  = 0;
    model.tmr_stale_min[e] = 0;
    model.tmr_stale_max[e] = 0;
    repeat (cycles) @(posedge vif[e].clk);
    vif[e].rst_n <= 1'b1;
    rise_at[e] = vif[e].cycle;
    repeat (2) @(posedge vif[e].clk);
  endtask

  // Polls REG_STATUS until init ends. A read issued after the init bound
  // must not return busy, and the readies rise only once it has ended.
  task wait_init(int unsigned e);
    bit [31:0] status;
    busy_seen_at[e] = 0;
    forever begin
      longint unsigned asked = vif[e].cycle;
      regs[e].read(hrm_pkg::REG_STATUS, status);
      if (!status[0]) break;
      busy_seen_at[e] = asked;
      if (vif[e].cycle > rise_at[e] + 4 * hrm_tb_base_pkg::INIT_BOUND + 1000) begin
        hrm_tb_log::error($sformatf("end %0d: init sweep never ended", e));
        return;
      end
    end
    if (busy_seen_at[e] > rise_at[e] + hrm_tb_base_pkg::INIT_BOUND) begin
      hrm_tb_log::error($sformatf("end %0d: init sweep read as busy %0d cycles after reset, bound %0d",
                                  e, busy_seen_at[e] - rise_at[e], hrm_tb_base_pkg::INIT_BOUND));
    end
    if (status[4:1] != 4'hF) begin
      hrm_tb_log::error($sformatf("end %0d: REG_STATUS %h after init, done bits not all set", e,
                                  status));
    end

    // a ready rises only once init has ended, and by the init bound for a
    // transfer presented during init
    repeat (4) @(posedge vif[e].clk);
    for (int unsigned k = 0; k < 4; k++) begin
      while (valid_seen[e][k] != 0 && valid_seen[e][k] <= rise_at[e] + hrm_tb_base_pkg::INIT_BOUND &&
             ready_rise[e][k] == 0 && vif[e].cycle <= rise_at[e] + hrm_tb_base_pkg::INIT_BOUND + 2) begin
        @(posedge vif[e].clk);
      end
    end
    for (int unsigned k = 0; k < 4; k++) begin
      string port_name[4] = '{"ini_push_ready", "ini_pull_ready", "tgt_rsp_ready", "rx_tready"};
      if (valid_seen[e][k] == 0 || valid_seen[e][k] > rise_at[e] + hrm_tb_base_pkg::INIT_BOUND) begin
        if (ready_rise[e][k] != 0 && ready_rise[e][k] + 2 <= busy_seen_at[e]) begin
          hrm_tb_log::error($sformatf("end %0d: %s high while init was busy", e, port_name[k]));
        end
      end else if (ready_rise[e][k] == 0 ||
          ready_rise[e][k] > rise_at[e] + hrm_tb_base_pkg::INIT_BOUND + 2) begin
        hrm_tb_log::error($sformatf("end %0d: %s not high by the init bound (%0d cycles after reset, bound %0d)",
                                    e, port_name[k], ready_rise[e][k] - rise_at[e],
                                    hrm_tb_base_pkg::INIT_BOUND));
      end else if (ready_rise[e][k] + 2 <= busy_seen_at[e]) begin
        hrm_tb_log::error($sformatf("end %0d: %s high while init was busy", e, port_name[k]));
      end
    end
  endtask

  task check_reset_values(int unsigned e, bit after_command = 1'b0);
    bit [31:0] build, data;
    build = $clog2(hrm_tb_base_pkg::NUM_CONN) | ($clog2(hrm_tb_base_pkg::POOL) << 4) |
            ($clog2(hrm_tb_base_pkg::DATA_WIN) << 8) | ($clog2(hrm_tb_base_pkg::REQ_WIN) << 12) |
            ((hrm_tb_base_pkg::DATA_W == 1024 ? 2 : hrm_tb_base_pkg::DATA_W == 512 ? 1 : 0) << 16) |
            (hrm_tb_base_pkg::MTU << 18);
    regs[e].expect_read(hrm_pkg::REG_ID, hrm_pkg::HRM_ID_VALUE);
    regs[e].expect_read(hrm_pkg::REG_BUILD, build);
    regs[e].expect_read(hrm_pkg::REG_CTRL, 32'h1);
    regs[e].expect_read(hrm_pkg::REG_STATUS, (hrm_tb_base_pkg::POOL << 16) | 32'h1E);
    regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
    regs[e].expect_read(hrm_pkg::REG_IRQ_ENABLE, 0);
    regs[e].expect_read(hrm_pkg::REG_TIMER, 6);
    regs[e].expect_read(hrm_pkg::REG_ACK_THR, 8);
    regs[e].expect_read(hrm_pkg::REG_ACK_DELAY, 2000);
    regs[e].expect_read(hrm_pkg::REG_OOS_IVL, 8000);
    regs[e].expect_read(hrm_pkg::REG_NACK_IVL, 2000);
    regs[e].expect_read(hrm_pkg::REG_RNR_MIN, 1000);
    regs[e].expect_read(hrm_pkg::REG_RTO_MIN, 20000);
    regs[e].expect_read(hrm_pkg::REG_RTO_MAX, 1000000);
    regs[e].expect_read(hrm_pkg::REG_TLP, 10000);
    regs[e].expect_read(hrm_pkg::REG_REORDER, 2000);
    regs[e].expect_read(hrm_pkg::REG_TXN_TIMEOUT, 1000000);
    regs[e].expect_read(hrm_pkg::REG_TGT_TIMEOUT, 1000000);
    regs[e].expect_read(hrm_pkg::REG_RETRY_LIMIT, 8);
    regs[e].expect_read(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[e].expect_read(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
    regs[e].expect_read(hrm_pkg::REG_RUE_FABRIC, 5000);
    regs[e].expect_read(hrm_pkg::REG_RUE_HOST, 2000);
    regs[e].expect_read(hrm_pkg::REG_RUE_AI, 32'h0100);
    regs[e].expect_read(hrm_pkg::REG_RUE_BETA, 32'h0010);
    regs[e].expect_read(hrm_pkg::REG_RUE_MD_MAX, 32'h8000);
    regs[e].expect_read(hrm_pkg::REG_RUE_CWND_MIN, 32'h10);
    regs[e].expect_read(hrm_pkg::REG_RUE_CWND_MAX, 32'h100000);
    regs[e].expect_read(hrm_pkg::REG_RUE_REPATH, 4);
    for (int unsigned k = 0; k < 12; k++) regs[e].expect_read(hrm_pkg::REG_CMD_ARG0 + 16'(4 * k), 0);
    regs[e].expect_read(hrm_pkg::REG_CMD, 0);
    if (!after_command) regs[e].expect_read(hrm_pkg::REG_CMD_STATUS, 0);
    for (int unsigned k = 0; k < 5; k++) regs[e].expect_read(hrm_pkg::REG_QUERY0 + 16'(4 * k), 0);
    regs[e].expect_read(hrm_pkg::REG_EVT_COUNT, 0);
    regs[e].expect_read(hrm_pkg::REG_EVT_DATA, 0);
    if (!after_command) check_levels(e);

    // unmapped words answer SLVERR and read as zero, the old MTU time word among them
    regs[e].read(16'h0060, data, 1'b1);
    if (data != 0) hrm_tb_log::error($sformatf("end %0d: unmapped word reads %h", e, data));
    regs[e].read(16'h0054, data, 1'b1);
    if (data != 0) hrm_tb_log::error($sformatf("end %0d: word 0054 reads %h", e, data));
    regs[e].write(16'h0060, 32'hFFFF_FFFF, 1'b1);
    regs[e].read(16'h0480, data, 1'b1);

    // read-only words ignore writes, byte strobes apply, low address bits are ignored
    regs[e].write(hrm_pkg::REG_ID, 32'h0);
    regs[e].expect_read(hrm_pkg::REG_ID, hrm_pkg::HRM_ID_VALUE);
    regs[e].expect_read(hrm_pkg::REG_ID | 16'h3, hrm_pkg::HRM_ID_VALUE);
    regs[e].write(hrm_pkg::REG_ACK_DELAY, 32'h1234_5678, 1'b0, 4'b0010);
    regs[e].expect_read(hrm_pkg::REG_ACK_DELAY, (2000 & 32'hFFFF_00FF) | 32'h0000_5600);
    regs[e].write(hrm_pkg::REG_ACK_DELAY | 16'h2, 2000);
    regs[e].expect_read(hrm_pkg::REG_ACK_DELAY, 2000);
  endtask

  // A zero reserve or pull cap selects the build value, which reads back
  task check_zero_selects(int unsigned e);
    regs[e].write(hrm_pkg::REG_RESERVE, 3);
    regs[e].expect_read(hrm_pkg::REG_RESERVE, 3);
    regs[e].write(hrm_pkg::REG_RESERVE, 0);
    regs[e].expect_read(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[e].write(hrm_pkg::REG_PULL_CAP, 5);
    regs[e].expect_read(hrm_pkg::REG_PULL_CAP, 5);
    regs[e].write(hrm_pkg::REG_PULL_CAP, 0);
    regs[e].expect_read(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
  endtask

  // Registers a case sets by plusarg, written at every end after init
  task configure(int unsigned e);
    string names[$];
    bit [15:0] addrs[$];
    names = '{"REG_CTRL", "REG_IRQ_ENABLE", "REG_TIMER", "REG_ACK_THR", "REG_ACK_DELAY",
              "REG_OOS_IVL", "REG_NACK_IVL", "REG_RNR_MIN", "REG_RTO_MIN", "REG_RTO_MAX",
              "REG_TLP", "REG_REORDER", "REG_TXN_TIMEOUT", "REG_TGT_TIMEOUT",
              "REG_RETRY_LIMIT", "REG_RESERVE", "REG_PULL_CAP",
              "REG_RUE_FABRIC", "REG_RUE_HOST", "REG_RUE_AI", "REG_RUE_BETA", "REG_RUE_MD_MAX",
              "REG_RUE_CWND_MIN", "REG_RUE_CWND_MAX", "REG_RUE_REPATH"};
    addrs = '{hrm_pkg::REG_CTRL, hrm_pkg::REG_IRQ_ENABLE, hrm_pkg::REG_TIMER,
              hrm_pkg::REG_ACK_THR, hrm_pkg::REG_ACK_DELAY, hrm_pkg::REG_OOS_IVL,
              hrm_pkg::REG_NACK_IVL, hrm_pkg::REG_RNR_MIN, hrm_pkg::REG_RTO_MIN,
              hrm_pkg::REG_RTO_MAX, hrm_pkg::REG_TLP, hrm_pkg::REG_REORDER,
              hrm_pkg::REG_TXN_TIMEOUT, hrm_pkg::REG_TGT_TIMEOUT, hrm_pkg::REG_RETRY_LIMIT,
              hrm_pkg::REG_RESERVE, hrm_pkg::REG_PULL_CAP,
              hrm_pkg::REG_RUE_FABRIC, hrm_pkg::REG_RUE_HOST, hrm_pkg::REG_RUE_AI,
              hrm_pkg::REG_RUE_BETA, hrm_pkg::REG_RUE_MD_MAX, hrm_pkg::REG_RUE_CWND_MIN,
              hrm_pkg::REG_RUE_CWND_MAX, hrm_pkg::REG_RUE_REPATH};
    foreach (names[k]) begin
      longint unsigned value;
      if ($value$plusargs({names[k], "=%d"}, value)) begin
        regs[e].write(addrs[k], 32'(value));
        regs[e].expect_read(addrs[k], 32'(value));
      end
    end
    model.txn_timeout_ns = hrm_tb_knob::get("REG_TXN_TIMEOUT", 1000000);
    model.tgt_timeout_ns = hrm_tb_knob::get("REG_TGT_TIMEOUT", 1000000);
    model.tick_shift     = hrm_tb_knob::get("REG_TIMER", 6);
    model.pull_cap       = hrm_tb_knob::get("REG_PULL_CAP", 0);
    if (model.pull_cap == 0) model.pull_cap = hrm_tb_base_pkg::POOL / 2;
  endtask

  task bring_up();
    fork
      begin reset_end(0); end
      begin reset_end(1); end
    join
    fork
      begin wait_init(0); check_reset_values(0); configure(0); end
      begin wait_init(1); check_reset_values(1); configure(1); end
    join
  endtask

  // ===========================================================================
  // Connections
  // ===========================================================================

  function int unsigned pick_conn(int unsigned e);
    int unsigned c;
    bit seq = hrm_tb_knob::get("CONN_SEQ", 0);
    do begin
      c = seq ? used_conn[e].num() : rnd(0, hrm_tb_base_pkg::NUM_CONN - 1);
    end while (used_conn[e].exists(c));
    used_conn[e][c] = 1;
    return c;
  endfunction

  function int unsigned pick_seq();
    if (seq_wrap) return (24'hFF_FFFF - rnd(0, 40)) & 24'hFF_FFFF;
    return $urandom & 24'hFF_FFFF;
  endfunction

  function void fresh_numbers(hrm_tb_pair p);
    for (int unsigned e = 0; e < 2; e++) begin
      p.gen[e]         = (p.gen[e] + rnd(1, 100)) & 8'hFF;
      p.tx_rsn[e]      = pick_seq();
      p.tx_req_psn[e]  = pick_seq();
      p.tx_data_psn[e] = pick_seq();
      p.tx_pdata_psn[e] = pick_seq();
      p.flow_label[e]  = $urandom & 20'hF_FFFF;
      p.weight[e]      = rnd(0, 15);
    end
    p.restart();
    mon.start_pair(p);
  endfunction

  function void make_pairs(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      hrm_tb_pair p = new();
      p.conn[0]  = pick_conn(0);
      p.conn[1]  = pick_conn(1);
      p.gen[0]   = rnd(0, 255);
      p.gen[1]   = rnd(0, 255);
      p.ordered  = chance(ordered_pct);
      p.data_win = hrm_tb_base_pkg::DATA_WIN;
      p.req_win  = hrm_tb_base_pkg::REQ_WIN;
      if (win_mode == 1 && chance(50)) p.data_win = rnd(1, hrm_tb_base_pkg::DATA_WIN);
      if (win_mode == 1 && chance(50)) p.req_win = rnd(1, hrm_tb_base_pkg::REQ_WIN);
      p.data_win = hrm_tb_knob::get("DATA_WIN_SET", p.data_win);
      p.req_win  = hrm_tb_knob::get("REQ_WIN_SET", p.req_win);
      model.add_pair(p);
      fresh_numbers(p);
      pairs.push_back(p);
    end
  endfunction

  // UNSYNC_END is a mask of ends (1 A, 2 B, 3 both) whose receive sides
  // start unsynchronized with receive values unrelated to the peer's
  task setup_end(int unsigned e);
    bit unsync = unsync_end[e];
    if (unsync) cov.sample_event(hrm_tb_cov::EV_UNSYNC_SETUP);
    foreach (pairs[k]) begin
      pairs[k].opening[e] = 1'b1;
      regs[e].setup(pairs[k], e, unsync);
      pairs[k].open[e]    = 1'b1;
      pairs[k].opening[e] = 1'b0;
    end
  endtask

  task setup_all();
    fork
      setup_end(0);
      setup_end(1);
    join
    for (int unsigned e = 0; e < 2; e++) begin
      ini[e].active.delete();
      foreach (pairs[k]) ini[e].active.push_back(pairs[k]);
    end
  endtask

  task teardown_end(int unsigned e, int unsigned limit);
    foreach (pairs[k]) begin
      if (k >= limit) break;
      model.on_teardown(e, pairs[k]);
      pairs[k].closing[e] = 1'b1;
      regs[e].teardown(pairs[k].conn[e]);
      model.close_push_bufs(e, pairs[k]);
      pairs[k].closing[e]   = 1'b0;
      pairs[k].open[e]      = 1'b0;
      pairs[k].closed_at[e] = vif[e].cycle;
    end
  endtask

  task renew_pairs();
    foreach (pairs[k]) begin
      pairs[k].epoch++;
      fresh_numbers(pairs[k]);
    end
    setup_all();
  endtask

  // ===========================================================================
  // Traffic
  // ===========================================================================

  task traffic(int unsigned count);
    if (dir != 2) ini[0].plan(count);
    if (dir != 1) ini[1].plan(count);
    wait_done();
  endtask

  // Idle on two cycles in a row, because a request taken from a plan shows
  // as valid only one cycle later
  task wait_done();
    int unsigned idle_cycles = 0;
    while (idle_cycles < 2) begin
      if (ini[0].pending() + ini[1].pending() > 0 || !model.idle() ||
          tgt[0].pending() + tgt[1].pending() > 0) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
      if (idle_cycles < 2) @(posedge vif[0].clk);
    end
  endtask

  task quiesce();
    longint unsigned quiet = hrm_tb_knob::get("QUIET_CYCLES", 6000);
    do @(posedge vif[0].clk);
    while (vif[0].cycle - mon.last_activity < quiet || net[0].in_flight() + net[1].in_flight() > 0);
  endtask

  // ===========================================================================
  // End-of-phase checks
  // ===========================================================================

  task check_queries(int unsigned e);
    int unsigned peer = 1 - e;
    foreach (pairs[k]) begin
      bit [31:0] q[5];
      hrm_tb_pair p = pairs[k];
      string where;
      if (k >= query_max) break;
      where = $sformatf("end %0d conn %0d", e, p.conn[e]);
      regs[e].query(p.conn[e], q);
      if (q[0][1:0] != hrm_pkg::CONN_OPEN || q[0][3:2] != hrm_pkg::CONN_OPEN) begin
        hrm_tb_log::error($sformatf("%s: states %0d/%0d, both should be open", where, q[0][1:0],
                                    q[0][3:2]));
      end
      if (q[0][4] != p.ordered || q[0][23:16] != p.gen[e] || q[0][31:24] != p.gen[e] ||
          q[0][7] || q[0][15:11] != 0) begin
        hrm_tb_log::error($sformatf("%s: query0 %h, ordered %0d gen %0d", where, q[0], p.ordered,
                                    p.gen[e]));
      end
      if (!q[0][5] || !q[0][6]) begin
        hrm_tb_log::error($sformatf("%s: not idle after the traffic drained (query0 %h)", where,
                                    q[0]));
      end
      if (p.ordered && q[1][23:0] != p.next_rsn[peer]) begin
        hrm_tb_log::error($sformatf("%s: expected RSN %06h, peer issued up to %06h", where,
                                    q[1][23:0], p.next_rsn[peer]));
      end
      if (q[2][23:0] != mon.next_psn[peer][p.id][1]) begin
        hrm_tb_log::error($sformatf("%s: request base %06h, peer sent up to %06h", where,
                                    q[2][23:0], mon.next_psn[peer][p.id][1]));
      end
      if (q[3][23:0] != mon.next_psn[peer][p.id][0]) begin
        hrm_tb_log::error($sformatf("%s: data base %06h, peer sent up to %06h", where,
                                    q[3][23:0], mon.next_psn[peer][p.id][0]));
      end
      if (q[4][23:0] != mon.next_psn[peer][p.id][2]) begin
        hrm_tb_log::error($sformatf("%s: pull-data base %06h, peer sent up to %06h", where,
                                    q[4][23:0], mon.next_psn[peer][p.id][2]));
      end
      if (q[1][31:24] != 0 || q[2][31:24] != 0 || q[3][31:24] != 0 || q[4][31:24] != 0) begin
        hrm_tb_log::error($sformatf("%s: unused query bits set (%h %h %h %h)", where, q[1], q[2],
                                    q[3], q[4]));
      end
    end
  endtask

  // The counters the ports determine in every case, and with STATS_ALL set
  // the rest as well, for a run without loss, refusals, timeouts or teardown
  task check_stats_end(int unsigned e);
    int unsigned     ids[$];
    longint unsigned want[$];
    string           names[$];
    longint unsigned slack[$];
    ids   = '{0, 1, 2, 5, 6, 10, 12, 13};
    names = '{"ST_TX_PKTS", "ST_RX_PKTS", "ST_RETX", "ST_NACK_TX", "ST_NACK_RX", "ST_SEC_DROP",
              "ST_ACK_TX", "ST_CPL_ERR"};
    want  = '{mon.tx_pkts[e], mon.rx_pkts[e], mon.retx[e], mon.nack_tx[e], mon.nack_rx[e],
              mon.sec_drop[e], mon.ack_tx[e], model.cpl_err[e]};
    slack = '{0, 0, 0, 0, mon.nack_rx_maybe[e], 0, 0, 0};
    if (hrm_tb_knob::get("STATS_ALL", 0)) begin
      int unsigned     more_ids[8];
      longint unsigned more_want[8];
      string           more_names[8];
      more_ids   = '{3, 4, 7, 8, 9, 11, 14, 15};
      more_names = '{"ST_RTO", "ST_TLP", "ST_DUP_DROP", "ST_WIN_DROP", "ST_STALE_DROP",
                     "ST_ADMIT_REFUSE", "ST_RUE_EVT", "ST_TMR_STALE"};
      more_want  = '{0, 0, mon.dup_drop[e], mon.win_drop[e], mon.stale_drop[e], 0, mon.ack_in[e],
                     0};
      hrm_tb_log::info($sformatf("end %0d: %0d ACKs received, %0d of them advance a base", e,
                                 mon.ack_in[e], mon.ack_advancing[e]));
      foreach (more_ids[k]) begin
        ids.push_back(more_ids[k]);
        names.push_back(more_names[k]);
        want.push_back(more_want[k]);
        slack.push_back(0);
      end
    end
    foreach (ids[k]) begin
      longint unsigned value;
      regs[e].read_stat(ids[k], value);
      if (slack[k] == 0 && value != want[k]) begin
        hrm_tb_log::error($sformatf("end %0d: %s is %0d, the ports show %0d", e, names[k], value,
                                    want[k]));
      end else if (value < want[k] || value > want[k] + slack[k]) begin
        hrm_tb_log::error($sformatf("end %0d: %s is %0d, the ports show %0d to %0d", e, names[k],
                                    value, want[k], want[k] + slack[k]));
      end
    end
  endtask

  // Resource levels at their values after reset (interface 12.8)
  task check_levels(int unsigned e);
    int unsigned beats, bytes;
    bytes = hrm_tb_base_pkg::DATA_W / 8;
    beats = 1 << $clog2((2 * (hrm_tb_base_pkg::MTU - 64) + bytes - 1) / bytes);
    regs[e].expect_read(hrm_pkg::REG_STATUS, (hrm_tb_base_pkg::POOL << 16) | 32'h1E);
    regs[e].expect_read(hrm_pkg::REG_RES_TIMER, 0);
    regs[e].expect_read(hrm_pkg::REG_RES_RNR, 0);
    regs[e].expect_read(hrm_pkg::REG_RES_TGT, (hrm_tb_base_pkg::TGT_SLOTS << 16) |
                        hrm_tb_base_pkg::TGT_SLOTS);
    regs[e].expect_read(hrm_pkg::REG_RES_TGT_BUF, (32 << 16) | beats);
    regs[e].expect_read(hrm_pkg::REG_RES_PD_BUF, (32 << 16) | beats);
  endtask

  task check_free(int unsigned e);
    bit [31:0] status;
    regs[e].read(hrm_pkg::REG_STATUS, status);
    if (status[28:16] != hrm_tb_base_pkg::POOL) begin
      hrm_tb_log::error($sformatf("end %0d: %0d descriptors free of %0d at rest", e, status[28:16],
                                  hrm_tb_base_pkg::POOL));
    end
  endtask

  // ===========================================================================
  // Reclamation
  // ===========================================================================

  // Longest timer delay in use, the time within which stale timer entries
  // have expired, bounded by the watchdog
  function longint unsigned reclaim_wait();
    longint unsigned ns = hrm_tb_knob::get64("RECLAIM_WAIT_NS", 0);
    longint unsigned cycles;
    if (ns == 0) begin
      string names[$];
      longint unsigned dflt[$];
      names = '{"REG_TGT_TIMEOUT", "REG_TXN_TIMEOUT", "REG_RTO_MAX", "REG_TLP", "REG_ACK_DELAY",
                "REG_RNR_MIN", "REG_OOS_IVL", "REG_NACK_IVL"};
      dflt  = '{1000000, 1000000, 1000000, 10000, 2000, 1000, 8000, 2000};
      foreach (names[k]) begin
        longint unsigned v = hrm_tb_knob::get64(names[k], dflt[k]);
        if (v > ns) ns = v;
      end
      if (1000 * longint'(tgt[0].rnr_us) > ns) ns = 1000 * longint'(tgt[0].rnr_us);
    end
    cycles = ns_to_cycles(ns) + model.timer_slack() + 1000;
    return cycles;
  endfunction

  // Every shared resource back at its level after reset once the block is
  // idle with its connections torn down. Stale timer entries drain as they
  // expire, so the levels are polled until the longest timer delay in use
  // has passed. Where that is beyond RECLAIM_BUDGET cycles, armed timer
  // objects are reported and not waited for.
  task check_reclaim(int unsigned e);
    localparam int unsigned CLASS_BEATS = 1 << $clog2((2 * hrm_tb_base_pkg::MAX_PAYLOAD +
                                                       hrm_tb_base_pkg::BEAT_B - 1) / hrm_tb_base_pkg::BEAT_B);
    localparam int unsigned CLASS_PKTS  = 32;
    localparam int unsigned TIMER_LEVEL = 1;
    string     names[$];
    bit [15:0] addrs[$];
    bit [31:0] masks[$];
    bit [31:0] wants[$];
    bit [31:0] value;
    bit [31:0] armed;
    string     wrong;
    longint unsigned start    = vif[e].cycle;
    longint unsigned longest  = reclaim_wait();
    longint unsigned budget   = hrm_tb_knob::get64("RECLAIM_BUDGET", 5000);
    longint unsigned watchdog = hrm_tb_knob::get64("MAX_CYCLES", 400000);
    bit              timers   = longest <= budget;
    longint unsigned deadline = start + (timers ? longest : budget);
    if (watchdog > 2000 && deadline > watchdog - 2000) deadline = watchdog - 2000;
    names = '{"free descriptors", "timer objects", "RNR slots", "push slots, CIE records and credits",
              "target-class buffer", "pull-data-class buffer"};
    addrs = '{hrm_pkg::REG_STATUS, hrm_pkg::REG_RES_TIMER, hrm_pkg::REG_RES_RNR, hrm_pkg::REG_RES_TGT,
              hrm_pkg::REG_RES_TGT_BUF, hrm_pkg::REG_RES_PD_BUF};
    masks = '{32'h1FFF_0000, 32'h0000_FFFF, 32'h0000_FFFF, 32'h00FF_FFFF, 32'h003F_07FF, 32'h003F_07FF};
    wants = '{hrm_tb_base_pkg::POOL << 16, 0, 0,
              (hrm_tb_base_pkg::TGT_SLOTS << 16) | hrm_tb_base_pkg::TGT_SLOTS,
              (CLASS_PKTS << 16) | CLASS_BEATS, (CLASS_PKTS << 16) | CLASS_BEATS};
    forever begin
      wrong = "";
      armed = 0;
      foreach (addrs[k]) begin
        regs[e].read(addrs[k], value);
        value &= masks[k];
        if (k == TIMER_LEVEL && !timers) begin
          armed = value;
        end else if (value != wants[k]) begin
          wrong = {wrong, $sformatf(", %s %h (reset %h)", names[k], value, wants[k])};
        end
      end
      if ((wrong == "" && armed == 0) || vif[e].cycle >= deadline) break;
      repeat (1000) @(posedge vif[e].clk);
    end
    if (wrong != "") begin
      hrm_tb_log::error($sformatf("end %0d: resources not back at their reset levels %0d cycles after the connections were torn down%s",
                                  e, vif[e].cycle - start, wrong));
    end else if (armed != 0) begin
      hrm_tb_log::info($sformatf("end %0d: every level but the timer objects back at reset, %0d timer objects still armed after %0d cycles and not waited for, because timer delays up to %0d cycles are in use",
                                 e, armed, vif[e].cycle - start, longest));
    end else begin
      hrm_tb_log::info($sformatf("end %0d: every resource back at its reset level after %0d cycles", e,
                                 vif[e].cycle - start));
    end
  endtask

  // Pops every queued event, returns them. The overflow bit stays as it
  // was read, since only a write of 1 to REG_IRQ_STATUS bit 1 clears it.
  task drain_events(int unsigned e, output bit [31:0] events[$]);
    bit [31:0] count, data;
    events.delete();
    regs[e].read(hrm_pkg::REG_EVT_COUNT, count);
    for (int unsigned k = 0; k < count[6:0]; k++) begin
      regs[e].read(hrm_pkg::REG_EVT_DATA, data);
      events.push_back(data);
    end
    regs[e].expect_read(hrm_pkg::REG_EVT_COUNT, count & 32'h8000_0000);
  endtask

  // Host-read errors are the only events of a healthy run, one per aborted
  // packet, with one EVT_SEC_ERR per rejected packet and one EVT_STALE_GEN
  // per packet of another generation the testbench wrote
  task expect_no_events(int unsigned e, bit allow_stale_gen = 1'b0);
    bit [31:0] events[$];
    int unsigned host_read = 0;
    int unsigned sec_err = 0;
    int unsigned stale_gen = 0;
    longint want_lo, want_hi;
    drain_events(e, events);
    foreach (events[k]) begin
      if (events[k][31:28] == hrm_pkg::EVT_HOST_READ) begin
        host_read++;
      end else if (events[k][31:28] == hrm_pkg::EVT_SEC_ERR) begin
        sec_err++;
      end else if (events[k][31:28] == hrm_pkg::EVT_STALE_GEN) begin
        stale_gen++;
      end else begin
        hrm_tb_log::error($sformatf("end %0d: unexpected event %h (kind %0d conn %0d info %h)", e,
                                    events[k], events[k][31:28], events[k][27:14],
                                    events[k][13:0]));
      end
    end
    if (host_read != mon.aborted[e] - events_seen[e] && mon.aborted[e] - events_seen[e] < 64) begin
      hrm_tb_log::error($sformatf("end %0d: %0d host-read events for %0d aborted packets", e,
                                  host_read, mon.aborted[e] - events_seen[e]));
    end
    if (sec_err != mon.sec_drop[e] - sec_seen[e] && events.size() < 64) begin
      hrm_tb_log::error($sformatf("end %0d: %0d EVT_SEC_ERR events for %0d rejected packets", e,
                                  sec_err, mon.sec_drop[e] - sec_seen[e]));
    end
    // an old packet that arrives while SETUP runs may or may not find the
    // connection open
    // connection open
    want_lo = longint'(mon.stale_gen[e] + mon.old_gen_evt[e]) - longint'(stale_gen_seen[e]);
    want_hi = want_lo + longint'(mon.old_gen_maybe[e]) - longint'(maybe_seen[e]);
    if (!allow_stale_gen && events.size() < 64 && (stale_gen < want_lo || stale_gen > want_hi)) begin
      hrm_tb_log::error($sformatf("end %0d: %0d EVT_STALE_GEN events for %0d to %0d packets of another generation",
                                  e, stale_gen, want_lo, want_hi));
    end
    events_seen[e]    = mon.aborted[e];
    sec_seen[e]       = mon.sec_drop[e];
    stale_gen_seen[e] = mon.stale_gen[e] + mon.old_gen_evt[e];
    maybe_seen[e]     = mon.old_gen_maybe[e];
  endtask

  task phase_checks(bit teardown);
    model.final_check();
    fork
      begin
        check_queries(0);
        if (check_stats) check_stats_end(0);
        check_free(0);
        expect_no_events(0);
      end
      begin
        check_queries(1);
        if (check_stats) check_stats_end(1);
        check_free(1);
        expect_no_events(1);
      end
    join
    if (!teardown) return;
    fork
      teardown_end(0, query_max);
      teardown_end(1, query_max);
    join
    for (int unsigned e = 0; e < 2; e++) begin
      foreach (pairs[k]) begin
        bit [31:0] q[5];
        if (k >= query_max || k >= 8) break;
        regs[e].query(pairs[k].conn[e], q);
        if (q[0][3:0] != 0 || q[0][23:16] != ((pairs[k].gen[e] + 1) & 8'hFF) ||
            q[0][31:24] != ((pairs[k].gen[e] + 1) & 8'hFF)) begin
          hrm_tb_log::error($sformatf("end %0d conn %0d: after teardown query0 %h", e,
                                      pairs[k].conn[e], q[0]));
        end
      end
      check_free(e);
    end
    if (query_max >= pairs.size()) begin
      fork
        check_reclaim(0);
        check_reclaim(1);
      join
    end
  endtask

endclass
