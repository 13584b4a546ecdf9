// =============================================================================
// hrm_tb_cases.svh : case flows and measurements
// =============================================================================

class hrm_tb_cases extends hrm_tb_env;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Traffic cases
  // ===========================================================================

  task t_traffic();
    bring_up();
    make_pairs(conns);
    setup_all();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task first_access(int unsigned e);
    bit [31:0] data, status;
    bit [31:0] events[$];
    hrm_tb_pkt pk;
    int unsigned delivered_before = model.delivered[e];

    // a push, a pull and a packet wait from the first cycle out of reset
    ini[e].active.delete();
    ini[e].push_plan.delete();
    ini[e].pull_plan.delete();
    begin
      hrm_tb_ini_ulp::plan_t pl;
      pl.req      = '0;
      pl.req.conn = 1;
      pl.req.tag  = {e[0], 31'h7FFF_0000 + 31'(vif[e].cycle & 16'hFFFF)};
      pl.req.len  = 8;
      pl.req.addr = ini[e].alloc_push(8);
      pl.is_pull  = 1'b0;
      ini[e].push_plan.push_back(pl);
      pl.req.tag  = pl.req.tag + 1;
      pl.is_pull  = 1'b1;
      ini[e].pull_plan.push_back(pl);
    end
    pk = new();
    pk.src = 1 - e;
    for (int unsigned k = 0; k < 64; k++) pk.b.push_back(0);
    pk.b[4] = 8'h01;
    net[1 - e].inject.push_back(pk);

    vif[e].rst_n <= 1'b0;
    @(posedge vif[e].clk);
    model.on_reset(e);
    mon.clear_counts(e);
    events_seen[e] = 0;
    model.cpl_err[e] = 0;
    repeat (8) @(posedge vif[e].clk);
    vif[e].rst_n <= 1'b1;
    repeat (2) @(posedge vif[e].clk);
    released_at[e] = vif[e].cycle;

    // register accesses in the first cycle after the internal reset
    vif[e].s_axil_arvalid <= 1'b1;
    vif[e].s_axil_araddr  <= hrm_pkg::REG_ID;
    vif[e].s_axil_awvalid <= 1'b1;
    vif[e].s_axil_awaddr  <= hrm_pkg::REG_IRQ_ENABLE;
    vif[e].s_axil_wvalid  <= 1'b1;
    vif[e].s_axil_wdata   <= 32'h3;
    vif[e].s_axil_wstrb   <= 4'hF;
    vif[e].s_axil_rready  <= 1'b1;
    vif[e].s_axil_bready  <= 1'b1;
    @(posedge vif[e].clk);
    if (!vif[e].s_axil_arready || !vif[e].s_axil_awready || !vif[e].s_axil_wready) begin
      hrm_tb_log::error($sformatf("end %0d: register port refused its first cycle (ar %0d aw %0d w %0d)",
                                  e, vif[e].s_axil_arready, vif[e].s_axil_awready,
                                  vif[e].s_axil_wready));
    end
    cov.sample_event(hrm_tb_cov::EV_FIRST_ACCESS);
    fork
      begin
        while (!(vif[e].s_axil_arvalid && vif[e].s_axil_arready)) @(posedge vif[e].clk);
        vif[e].s_axil_arvalid <= 1'b0;
        while (!(vif[e].s_axil_rvalid && vif[e].s_axil_rready)) @(posedge vif[e].clk);
        if (vif[e].s_axil_rdata != hrm_pkg::HRM_ID_VALUE) begin
          hrm_tb_log::error($sformatf("end %0d: first read returned %h", e, vif[e].s_axil_rdata));
        end
        vif[e].s_axil_rready <= 1'b0;
      end
      begin
        while (!(vif[e].s_axil_awvalid && vif[e].s_axil_awready)) @(posedge vif[e].clk);
        vif[e].s_axil_awvalid <= 1'b0;
      end
      begin
        while (!(vif[e].s_axil_wvalid && vif[e].s_axil_wready)) @(posedge vif[e].clk);
        vif[e].s_axil_wvalid <= 1'b0;
      end
    join
    while (!(vif[e].s_axil_bvalid && vif[e].s_axil_bready)) @(posedge vif[e].clk);
    vif[e].s_axil_bready <= 1'b0;
    @(posedge vif[e].clk);

    // a command during init is refused with reason 1 and an event
    regs[e].write(hrm_pkg::REG_CMD_ARG0, 0);
    regs[e].write(hrm_pkg::REG_CMD, hrm_pkg::CMD_QUERY);
    regs[e].read(hrm_pkg::REG_STATUS, status);
    regs[e].read(hrm_pkg::REG_CMD_STATUS, data);
    if (!status[0]) begin
      hrm_tb_log::info($sformatf("end %0d: init ended before the command test", e));
    end else if (!data[1] || data[7:4] != 1) begin
      hrm_tb_log::error($sformatf("end %0d: command during init gave status %h", e, data));
    end
    wait_init(e);
    regs[e].expect_read(hrm_pkg::REG_IRQ_ENABLE, 32'h3);
    if (status[0]) begin
      repeat (8) @(posedge vif[e].clk);
      if (!vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq low with an event queued", e));
      drain_events(e, events);
      if (events.size() != 1 || events[0][31:28] != hrm_pkg::EVT_CMD_ERR ||
          events[0][1:0] != hrm_pkg::CMD_QUERY || events[0][5:2] != 1) begin
        hrm_tb_log::error($sformatf("end %0d: %0d events after the refused command, first %h", e,
                                    events.size(), events.size() > 0 ? events[0] : 0));
      end
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
      repeat (8) @(posedge vif[e].clk);
      if (vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq high with no event", e));
    end
    regs[e].write(hrm_pkg::REG_IRQ_ENABLE, 0);

    // the early push and pull complete as bad requests, the packet is dropped
    while (ini[e].pending() > 0 || model.outstanding > 0) @(posedge vif[e].clk);
    repeat (50) @(posedge vif[e].clk);
    if (check_stats) begin
      longint unsigned value;
      regs[e].read_stat(hrm_pkg::ST_RX_PKTS, value);
      if (value != 1) hrm_tb_log::error($sformatf("end %0d: ST_RX_PKTS %0d after one packet", e, value));
      regs[e].read_stat(hrm_pkg::ST_STALE_DROP, value);
      if (value != 1) hrm_tb_log::error($sformatf("end %0d: ST_STALE_DROP %0d after one packet", e, value));
    end
    if (tgt[e].pending() != 0 || model.delivered[e] != delivered_before) begin
      hrm_tb_log::error($sformatf("end %0d: a packet for a closed connection was delivered", e));
    end
  endtask

  task t_reset_first();
    for (int unsigned e = 0; e < 2; e++) vif[e].rst_n <= 1'b0;
    repeat (4) @(posedge vif[0].clk);
    fork
      first_access(0);
      first_access(1);
    join
    check_reset_values(0, 1'b1);
    check_reset_values(1, 1'b1);
    configure(0);
    configure(1);
    make_pairs(conns);
    setup_all();
    traffic(txns);
    quiesce();
    phase_checks(1'b0);

    // once more for one end alone, with the peer left open
    first_access(0);
    configure(0);
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_reset_alone();
    bring_up();
    make_pairs(conns);
    setup_all();
    traffic(txns);
    quiesce();
    phase_checks(1'b0);

    // reset one end while its peer holds open connections
    cov.sample_event(hrm_tb_cov::EV_RESET_IDLE);
    reset_end(0);
    wait_init(0);
    check_reset_values(0);
    configure(0);
    repeat (2000) @(posedge vif[0].clk);
    expect_no_events(1);
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_reset_mid();
    int unsigned target;
    bit [31:0] events[$];
    bit hit[int unsigned];
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    target = txns / 3;
    while (model.cpl_count[0] + model.cpl_count[1] < target) @(posedge vif[0].clk);

    // reset one end with traffic in flight both ways
    cov.sample_event(hrm_tb_cov::EV_RESET_TRAFFIC);
    ini[1].drop_plans();
    reset_end(0);
    wait_init(0);
    configure(0);

    // the peer's transactions end by timeout or retry limit
    wait_done();
    drain_events(1, events);
    foreach (events[k]) begin
      int unsigned conn = events[k][27:14];
      if (events[k][31:28] != hrm_pkg::EVT_RETRY_LIMIT || !model.pair_of[1].exists(conn) ||
          hit.exists(conn)) begin
        hrm_tb_log::error($sformatf("end 1: unexpected event %h after the peer's reset", events[k]));
      end
      hit[conn] = 1;
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end == 1 && t.done && t.status == hrm_pkg::CPL_RETRY_EXC &&
          !hit.exists(t.conn)) begin
        hrm_tb_log::error($sformatf("end 1: %s ended by retry limit without EVT_RETRY_LIMIT",
                                    t.name()));
        hit[t.conn] = 1;
      end
    end

    // restore by teardown at the peer and a fresh SETUP at both ends
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_teardown_busy();
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    while (model.cpl_count[0] + model.cpl_count[1] < txns / 2) @(posedge vif[0].clk);

    // tear every connection down at both ends with traffic in flight
    cov.sample_event(hrm_tb_cov::EV_TEARDOWN_OPEN);
    ini[0].drop_plans();
    ini[1].drop_plans();
    fork
      teardown_end(0, pairs.size());
      teardown_end(1, pairs.size());
    join
    wait_done();
    quiesce();
    check_free(0);
    check_free(1);
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);

    // reuse, while timer entries of the old generation still expire
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Measurement cases
  // ===========================================================================

  // Returns at the count, or when deliveries stop for 50,000 cycles
  task wait_delivered(int unsigned count);
    int unsigned last = model.delivered[1];
    int unsigned still = 0;
    while (model.delivered[1] < count && still < 50000) begin
      @(posedge vif[0].clk);
      still = (model.delivered[1] == last) ? still + 1 : 0;
      last  = model.delivered[1];
    end
  endtask

  task t_perf_tput();
    int unsigned per_conn = hrm_tb_knob::get("TXNS_PER_CONN", 4);
    int unsigned total;
    longint unsigned t0, t1, b0, b1;
    real gbps, target;
    bring_up();
    make_pairs(conns);
    setup_all();
    for (int unsigned r = 0; r < per_conn; r++) begin
      foreach (pairs[k]) ini[0].plan_one(pairs[k], 1'b0, hrm_tb_knob::get("LEN", 4096));
    end
    total = per_conn * pairs.size();
    wait_delivered(total / 10);
    t0 = vif[0].cycle;
    b0 = model.goodput_bytes[1];
    wait_delivered(total * 9 / 10);
    t1 = vif[0].cycle;
    b1 = model.goodput_bytes[1];
    if (model.delivered[1] < total * 9 / 10) begin
      hrm_tb_log::error($sformatf("deliveries stalled at %0d of %0d pushes", model.delivered[1],
                                  total));
    end
    gbps   = (t1 > t0) ? real'(b1 - b0) * 8.0 * 1000.0 / (real'(t1 - t0) * hrm_tb_base_pkg::CLK_PS) : 0.0;
    target = 0.95 * hrm_tb_base_pkg::LINE_GBPS;
    $display("MEASURED goodput %0.1f Gb/s over %0d cycles, target %0.1f Gb/s (%0d connections, %0d pushes)",
             gbps, t1 - t0, target, pairs.size(), total);
    if (gbps < target) begin
      hrm_tb_log::error($sformatf("goodput %0.1f Gb/s below the target %0.1f Gb/s", gbps, target));
    end
    if (model.delivered[1] < total * 9 / 10) return;
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_perf_hdr();
    int unsigned npkt = hrm_tb_knob::get("PKTS", 4 * conns);
    int unsigned warm = npkt / 16;
    int unsigned count[int unsigned];
    real rate;
    longint unsigned span;
    bring_up();
    make_pairs(conns);
    setup_end(1);
    mon.enabled = 1'b0;
    net[0].inject_mode = 1'b1;
    net[1].sink_only   = 1'b1;

    // zero-length pushes to uniformly random connections, as the peer would send them
    for (int unsigned k = 0; k < npkt; k++) begin
      hrm_tb_pair p;
      hrm_tb_pkt  pk = new();
      int unsigned n, psn, rsn;
      bit [127:0] hdr = {$urandom, $urandom, $urandom, $urandom};
      do p = pairs[rnd(0, pairs.size() - 1)];
      while (count.exists(p.id) && count[p.id] + 1 >= p.data_win);
      n   = count.exists(p.id) ? count[p.id] : 0;
      count[p.id] = n + 1;
      psn = seq_add(p.tx_data_psn[0], n);
      rsn = seq_add(p.tx_rsn[0], n);
      pk.src = 0;
      for (int unsigned b = 0; b < 64; b++) pk.b.push_back(0);
      pk.b[0]  = p.gen[1];
      pk.b[1]  = p.conn[1] >> 16;
      pk.b[2]  = p.conn[1] >> 8;
      pk.b[3]  = p.conn[1];
      pk.b[4]  = 8'h01;
      pk.b[5]  = p.ordered << 7;
      pk.b[9]  = psn >> 16;
      pk.b[10] = psn >> 8;
      pk.b[11] = psn;
      pk.b[13] = rsn >> 16;
      pk.b[14] = rsn >> 8;
      pk.b[15] = rsn;
      for (int unsigned b = 0; b < 8; b++) pk.b[16 + b] = vif[0].ts >> (56 - 8 * b);
      pk.b[26] = (k % hrm_tb_base_pkg::POOL) >> 8;
      pk.b[27] = k % hrm_tb_base_pkg::POOL;
      for (int unsigned b = 0; b < 16; b++) pk.b[32 + b] = hdr >> (120 - 8 * b);
      void'(model.on_inject(0, p, 32'h8000_0000 | k, hdr, rsn));
      net[0].inject.push_back(pk);
    end
    // the injector never resends, so a refused packet is never delivered
    while (net[0].rx_first_beats.size() < npkt) @(posedge vif[0].clk);
    begin
      int unsigned last = 0;
      int unsigned still = 0;
      while (tgt[1].answered < npkt && still < 20000) begin
        @(posedge vif[0].clk);
        still = (tgt[1].answered == last) ? still + 1 : 0;
        last  = tgt[1].answered;
      end
    end
    if (tgt[1].answered < npkt) begin
      hrm_tb_log::error($sformatf("%0d of %0d packets at header rate never delivered (%0d NACKs sent)",
                                  npkt - tgt[1].answered, npkt, mon.nack_tx[1]));
    end

    span = net[0].rx_first_beats[npkt - warm - 1] - net[0].rx_first_beats[warm];
    rate = real'(npkt - 2 * warm - 1) / real'(span);
    $display("MEASURED header rate %0.3f packets per cycle over %0d packets, target 0.500",
             rate, npkt - 2 * warm);
    if (rate < 0.5) begin
      hrm_tb_log::error($sformatf("header rate %0.3f packets per cycle below 0.5", rate));
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.no_cpl && t.deliveries > 1) begin
        hrm_tb_log::error($sformatf("injected rsn %06h delivered %0d times", t.rsn, t.deliveries));
      end
    end
    check_free(1);
  endtask

  task t_perf_rue();
    hrm_tb_pair p;
    longint unsigned t_accept, t_ack_tx, t_ack_rx, t_intake, stall;
    longint unsigned ack_lat, rue_lat;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];
    repeat (2000) @(posedge vif[0].clk);
    mon.watch_on[0]    = 1'b1;
    mon.watch_label[0] = p.flow_label[0];

    // one push, then a steady stream of empty pushes that picks up the new label
    ini[0].plan_one(p, 1'b0, 0);
    while (ini[0].accepted == 0) @(posedge vif[0].clk);
    t_intake = vif[0].cycle;
    while (mon.tx_pkts[0] == 0) @(posedge vif[0].clk);
    $display("MEASURED push intake to first TX beat %0d cycles on an idle connection (for reference)",
             vif[0].cycle - t_intake);
    while (tgt[1].answered == 0) @(posedge vif[1].clk);
    t_accept = vif[1].cycle;
    ini[0].plan(hrm_tb_knob::get("TXNS", 400));
    stall = 0;
    while (mon.ack_tx_first[1].size() == 0) begin
      @(posedge vif[1].clk);
      if (!vif[1].tx_tready) stall++;
    end
    t_ack_tx = mon.ack_tx_first[1][0];
    while (mon.ack_rx_last[0].size() == 0) @(posedge vif[0].clk);
    t_ack_rx = mon.ack_rx_last[0][0];
    while (mon.label_change_at[0] == 0 && vif[0].cycle < t_ack_rx + 20000) @(posedge vif[0].clk);

    ack_lat = t_ack_tx - t_accept - stall;
    $display("MEASURED ACK first beat %0d cycles after the acceptance, target 64", ack_lat);
    if (ack_lat > 64) hrm_tb_log::error($sformatf("ACK after %0d cycles, bound 64", ack_lat));
    if (mon.label_change_at[0] == 0) begin
      hrm_tb_log::error("no repath seen after a congested ACK");
    end else begin
      rue_lat = mon.label_change_at[0] - t_ack_rx;
      $display("MEASURED rate update seen on TX %0d cycles after the ACK's last beat, target 100",
               rue_lat);
      if (rue_lat > 100) hrm_tb_log::error($sformatf("rate update after %0d cycles, bound 100", rue_lat));
      if (mon.label_new[0] != ((p.flow_label[0] + 1) & 20'hF_FFFF)) begin
        hrm_tb_log::error($sformatf("flow label %h after repath, expected %h", mon.label_new[0],
                                    (p.flow_label[0] + 1) & 20'hF_FFFF));
      end
    end
    wait_done();
    quiesce();
    model.final_check();
  endtask

  // ===========================================================================
  // Top
  // ===========================================================================

  task run();
    idle_signals();
    start();
    hrm_tb_log::info($sformatf("case %s, build %s: %0d connections, pool %0d, windows %0d/%0d, %0d bits, MTU %0d",
                               test, hrm_tb_base_pkg::BUILD_NAME, hrm_tb_base_pkg::NUM_CONN,
                               hrm_tb_base_pkg::POOL, hrm_tb_base_pkg::DATA_WIN,
                               hrm_tb_base_pkg::REQ_WIN, hrm_tb_base_pkg::DATA_W,
                               hrm_tb_base_pkg::MTU));
    case (test)
      "traffic":       t_traffic();
      "reset_first":   t_reset_first();
      "reset_alone":   t_reset_alone();
      "reset_mid":     t_reset_mid();
      "teardown_busy": t_teardown_busy();
      "perf_tput":     t_perf_tput();
      "perf_hdr":      t_perf_hdr();
      "perf_rue":      t_perf_rue();
      default:         hrm_tb_log::error($sformatf("unknown case flow %s", test));
    endcase
    for (int unsigned e = 0; e < 2; e++) begin
      hrm_tb_log::info($sformatf({"end %0d: %0d packets sent, %0d received, %0d completions, ",
                                  "%0d deliveries, read bursts up to %0d and %0d bytes, ",
                                  "%0d dropped %0d duplicated %0d reordered by the link"},
                                 e, mon.tx_pkts[e], mon.rx_pkts[e], model.cpl_count[e],
                                 model.delivered[e], axi[e].max_bursts, axi[e].max_bytes,
                                 net[e].dropped, net[e].duplicated, net[e].reordered));
    end
  endtask

endclass
