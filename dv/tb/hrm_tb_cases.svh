// =============================================================================
// hrm_tb_cases.svh : case flows and measurements
// =============================================================================

class hrm_tb_cases extends hrm_tb_perf;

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
    if (push_wait_max > 0) begin
      hrm_tb_log::info($sformatf("%0d pushes taken while the pull stream stalled",
                                 both_waiting[0] + both_waiting[1]));
      if (both_waiting[0] + both_waiting[1] == 0) begin
        hrm_tb_log::error("no push was taken while the pull stream stalled, the case proves nothing");
      end
    end
    if (hrm_tb_knob::get("EXPECT_TLP", 0)) begin
      longint unsigned probes;
      regs[0].read_stat(hrm_pkg::ST_TLP, probes);
      if (probes == 0) hrm_tb_log::error("end 0: no probe while answers were held past REG_TLP");
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Register rules
  // ===========================================================================

  // Writes REG_CMD and checks the refusal at the write: status fields, the
  // event and its connection
  task refused(int unsigned e, bit [31:0] arg0, bit [1:0] cmd, int unsigned reason,
               bit [31:0] prior);
    bit [31:0] status, events[$];
    regs[e].write(hrm_pkg::REG_CMD_ARG0, arg0);
    regs[e].write(hrm_pkg::REG_CMD, {30'b0, cmd});
    regs[e].read(hrm_pkg::REG_CMD_STATUS, status);
    if (status[2] != 1'b1 || status[7:4] != reason || status[1:0] != prior[1:0] ||
        status[9:8] != prior[9:8]) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d with ARG0 %h gave status %h, expected reason %0d over %h",
                                  e, cmd, arg0, status, reason, prior));
    end
    drain_events(e, events);
    if (events.size() != 1 || events[0][31:28] != hrm_pkg::EVT_CMD_ERR ||
        events[0][27:14] != arg0[13:0] || events[0][13:0] != {8'b0, 4'(reason), cmd}) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d refused for reason %0d: %0d events, first %h",
                                  e, cmd, reason, events.size(), events.size() > 0 ? events[0] : 0));
    end
  endtask

  task t_regs();
    bit [31:0] status, prior, events[$];
    hrm_tb_pair p;
    bring_up();
    check_zero_selects(0);
    check_zero_selects(1);
    regs[0].write(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[0].write(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
    regs[1].write(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[1].write(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
    make_pairs(conns);
    setup_all();
    p = pairs[0];

    // a write to REG_CMD without byte 0 starts nothing
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h7);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, prior);
    regs[0].write(hrm_pkg::REG_CMD, 32'h3, 1'b0, 4'b1110);
    regs[0].expect_read(hrm_pkg::REG_CMD_STATUS, prior);
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 0);

    // refusals at the write leave busy, done and op alone
    refused(0, 32'd7, 2'd3, 4, prior);
    refused(0, hrm_tb_base_pkg::NUM_CONN + 3, hrm_pkg::CMD_QUERY, 4, prior);
    regs[0].write(hrm_pkg::REG_CMD_ARG3, 32'h0001_0000);
    refused(0, 32'd9, hrm_pkg::CMD_SETUP, 4, prior);

    // SETUP of an open connection starts and finishes refused with reason 3
    regs[0].setup(p, 0, 1'b0, 1'b1);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
    if (status[9:0] != 10'h036) begin
      hrm_tb_log::error($sformatf("end 0: SETUP of an open connection ended with status %h, expected 036",
                                  status));
    end
    drain_events(0, events);
    if (events.size() != 1 || events[0] != {hrm_pkg::EVT_CMD_ERR, 14'(p.conn[0]), 8'b0, 4'd3, 2'd0}) begin
      hrm_tb_log::error($sformatf("end 0: %0d events after the SETUP refused for its state, first %h",
                                  events.size(), events.size() > 0 ? events[0] : 0));
    end
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);

    // a full event queue drops the next event and flags the overflow
    for (int unsigned k = 0; k < 65; k++) begin
      regs[0].write(hrm_pkg::REG_CMD_ARG0, 32'(k));
      regs[0].write(hrm_pkg::REG_CMD, 32'd3);
    end
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 32'h8000_0040);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h7);
    drain_events(0, events);
    foreach (events[k]) begin
      if (events[k][27:14] != k) begin
        hrm_tb_log::error($sformatf("end 0: event %0d of the full queue names conn %0d", k,
                                    events[k][27:14]));
        break;
      end
    end
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h6);
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h2);
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 0);
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
    repeat (20) @(posedge vif[0].clk);
    regs[0].read(hrm_pkg::REG_EVT_COUNT, status);
    if (status != 0) begin
      hrm_tb_log::error($sformatf("end 0: %0d events queued after the full queue was drained, the dropped one came later",
                                  status[6:0]));
      drain_events(0, events);
    end

    // a command written while a teardown waits for its records is refused with reason 2
    ini[0].cpl_hold = 1'b1;
    ini[0].plan_one(p, 1'b0, 64);
    while (model.open_push[0] == 0) @(posedge vif[0].clk);
    model.on_teardown(0, p);
    p.closing[0] = 1'b1;
    regs[0].write(hrm_pkg::REG_CMD_ARG0, 32'(p.conn[0]));
    regs[0].write(hrm_pkg::REG_CMD, hrm_pkg::CMD_TEARDOWN);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, prior);
    if (!prior[0]) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN not busy with a record untaken (status %h)",
                                  prior));
    end else begin
      refused(0, 32'(pairs[1].conn[0]), hrm_pkg::CMD_QUERY, 2, prior);
    end
    ini[0].cpl_hold = 1'b0;
    do regs[0].read(hrm_pkg::REG_CMD_STATUS, status); while (status[0]);
    if (!status[1] || status[9:8] != hrm_pkg::CMD_TEARDOWN) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN ended with status %h", status));
    end

    // the teardown kept the arguments captured at its start
    begin
      bit [31:0] q[5];
      regs[0].query(p.conn[0], q);
      if (q[0][3:0] != 0) begin
        hrm_tb_log::error($sformatf("end 0 conn %0d: query0 %h after its teardown", p.conn[0], q[0]));
      end
      regs[0].query(pairs[1].conn[0], q);
      if (q[0][1:0] != hrm_pkg::CONN_OPEN) begin
        hrm_tb_log::error($sformatf("end 0 conn %0d: query0 %h, torn down by a later ARG0 write",
                                    pairs[1].conn[0], q[0]));
      end
    end
    model.close_push_bufs(0, p);
    p.closing[0] = 1'b0;
    p.open[0]    = 1'b0;
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
    fork
      teardown_end(0, pairs.size());
      teardown_end(1, pairs.size());
    join
    wait_done();
    quiesce();
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);

    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Teardown with a target pull waiting out its RNR delay
  // ===========================================================================

  task t_teardown_rnr_pull();
    hrm_tb_pair p;
    hrm_tb_txn t;
    bit [31:0] status;
    longint unsigned t_rnr, deadline, stale;
    int unsigned deliveries;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    // one pull from A, which B's ULP refuses with a long retry delay
    tgt[1].rnr_pct = 100;
    tgt[1].rnr_max = 1;
    ini[0].plan_one(p, 1'b1, 256);
    t = null;
    while (t == null) begin
      @(posedge vif[0].clk);
      foreach (model.all[k]) if (model.all[k].is_pull && model.all[k].rnr_count > 0) t = model.all[k];
    end
    t_rnr      = vif[1].cycle;
    deliveries = t.deliveries;
    tgt[1].rnr_pct = 0;
    cov.sample_event(hrm_tb_cov::EV_RNR_TEARDOWN);

    // teardown at both ends while the pull waits at B for its re-delivery
    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    deadline = t_rnr + ns_to_cycles(longint'(tgt[1].rnr_us) * 1000) + model.timer_slack() + 200;
    if (vif[1].cycle >= deadline) begin
      hrm_tb_log::error("teardown outlasted the RNR delay, the case proves nothing");
    end
    do begin
      regs[1].read(hrm_pkg::REG_STATUS, status);
    end while (status[28:16] != hrm_tb_base_pkg::POOL && vif[1].cycle < deadline);
    if (status[28:16] != hrm_tb_base_pkg::POOL) begin
      hrm_tb_log::error($sformatf("end 1: %0d descriptors free of %0d after the re-delivery timer expired",
                                  status[28:16], hrm_tb_base_pkg::POOL));
    end
    while (vif[1].cycle < deadline + 2000) @(posedge vif[1].clk);
    if (t.deliveries != deliveries) begin
      hrm_tb_log::error($sformatf("end 1: %s delivered again after its connection was torn down",
                                  t.name()));
    end
    check_free(1);
    regs[1].read_stat(hrm_pkg::ST_TMR_STALE, stale);
    hrm_tb_log::info($sformatf("end 1: ST_TMR_STALE %0d after the teardown", stale));
    wait_done();
    quiesce();
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);

    // reuse the connection index
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task first_access(int unsigned e);
    bit [31:0] data, status;
    bit [31:0] events[$];
    hrm_tb_pkt pk;
    int unsigned delivered_before = model.delivered[e];
    int unsigned took[3];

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

    // register accesses presented from the cycle rst_n rises, held until taken
    vif[e].rst_n          <= 1'b1;
    rise_at[e]            = vif[e].cycle;
    vif[e].s_axil_arvalid <= 1'b1;
    vif[e].s_axil_araddr  <= hrm_pkg::REG_ID;
    vif[e].s_axil_awvalid <= 1'b1;
    vif[e].s_axil_awaddr  <= hrm_pkg::REG_IRQ_ENABLE;
    vif[e].s_axil_wvalid  <= 1'b1;
    vif[e].s_axil_wdata   <= 32'h3;
    vif[e].s_axil_wstrb   <= 4'hF;
    vif[e].s_axil_rready  <= 1'b1;
    vif[e].s_axil_bready  <= 1'b1;
    cov.sample_event(hrm_tb_cov::EV_FIRST_ACCESS);
    took = '{0, 0, 0};
    fork
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_arvalid && vif[e].s_axil_arready));
        took[0] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_arvalid <= 1'b0;
        while (!(vif[e].s_axil_rvalid && vif[e].s_axil_rready)) @(posedge vif[e].clk);
        if (vif[e].s_axil_rdata != hrm_pkg::HRM_ID_VALUE) begin
          hrm_tb_log::error($sformatf("end %0d: first read returned %h", e, vif[e].s_axil_rdata));
        end
        vif[e].s_axil_rready <= 1'b0;
      end
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_awvalid && vif[e].s_axil_awready));
        took[1] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_wvalid && vif[e].s_axil_wready));
        took[2] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_wvalid <= 1'b0;
      end
    join
    if (took[0] > 4 || took[1] > 4 || took[2] > 4) begin
      hrm_tb_log::error($sformatf({"end %0d: register port took its first access %0d, %0d and %0d ",
                                   "cycles after reset (ar, aw, w), bound 4"},
                                  e, took[0], took[1], took[2]));
    end
    while (!(vif[e].s_axil_bvalid && vif[e].s_axil_bready)) @(posedge vif[e].clk);
    if (vif[e].s_axil_bresp != 2'b00) begin
      hrm_tb_log::error($sformatf("end %0d: first write answered %0d", e, vif[e].s_axil_bresp));
    end
    vif[e].s_axil_bready <= 1'b0;
    @(posedge vif[e].clk);

    // a command during init is refused with reason 1 and an event naming ARG0's connection
    regs[e].write(hrm_pkg::REG_CMD_ARG0, 32'd5);
    regs[e].write(hrm_pkg::REG_CMD, hrm_pkg::CMD_QUERY);
    regs[e].read(hrm_pkg::REG_STATUS, status);
    regs[e].read(hrm_pkg::REG_CMD_STATUS, data);
    if (!status[0]) begin
      hrm_tb_log::info($sformatf("end %0d: init ended before the command test", e));
    end else if (data != 32'h14) begin
      hrm_tb_log::error($sformatf("end %0d: command during init gave status %h, expected 00000014",
                                  e, data));
    end
    wait_init(e);
    regs[e].expect_read(hrm_pkg::REG_IRQ_ENABLE, 32'h3);
    if (status[0]) begin
      repeat (2) @(posedge vif[e].clk);
      if (!vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq low with an event queued", e));
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h5);
      drain_events(e, events);
      if (events.size() != 1 || events[0][31:28] != hrm_pkg::EVT_CMD_ERR ||
          events[0][27:14] != 5 || events[0][13:0] != {8'b0, 4'd1, hrm_pkg::CMD_QUERY}) begin
        hrm_tb_log::error($sformatf("end %0d: %0d events after the refused command, first %h", e,
                                    events.size(), events.size() > 0 ? events[0] : 0));
      end

      // bit 0 follows the queue, bit 2 stays until written with one
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq high with no enabled cause", e));
      regs[e].write(hrm_pkg::REG_IRQ_STATUS, 32'h1);
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      regs[e].write(hrm_pkg::REG_IRQ_ENABLE, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (!vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq low 2 cycles after its cause was enabled", e));
      regs[e].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq high 2 cycles after its cause was cleared", e));
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
    end
    regs[e].write(hrm_pkg::REG_IRQ_ENABLE, 0);
    regs[e].write(hrm_pkg::REG_CMD_ARG0, 0);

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
      "teardown_rnr_pull": t_teardown_rnr_pull();
      "regs":          t_regs();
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
