// =============================================================================
// hrm_tb_recovery.svh : cut links, resend walks and background release
// =============================================================================

class hrm_tb_recovery extends hrm_tb_perf;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Cycles after which no packet sent before now can still arrive
  function longint unsigned link_settle();
    longint unsigned late = (net[0].late_ppm > 0 || net[0].late_each > 0) ? net[0].late_max : 0;
    return net[0].delay + net[0].jitter + late + 2000;
  endfunction

  task cut_links(bit on);
    hrm_tb_log::info($sformatf("links %s", on ? string'("cut in both directions") : "restored"));
    net[0].cut = on;
    net[1].cut = on;
  endtask

  task teardown_pair(int unsigned e, hrm_tb_pair p, int unsigned max_polls = 4000);
    model.on_teardown(e, p);
    p.closing[e] = 1'b1;
    regs[e].teardown(p.conn[e], max_polls);
    model.close_push_bufs(e, p);
    p.closing[e]   = 1'b0;
    p.open[e]      = 1'b0;
    p.closed_at[e] = vif[e].cycle;
  endtask

  // Open transactions of an end whose connections are going to reach their
  // retry limit: that status becomes the only one left to them
  function void expect_retry_limit(int unsigned e, ref hrm_tb_txn open[$], input hrm_tb_pair only = null);
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end != e || t.done || t.lost || t.bad || t.no_cpl) continue;
      if (only != null && t.pair != only) continue;
      t.relaxed = 1'b1;
      t.extra_ok[hrm_pkg::CPL_RETRY_EXC] = 1'b1;
      open.push_back(t);
    end
  endfunction

  // Each transaction left open by the link cut ends with CPL_RETRY_EXC, and
  // each of its connections queued one EVT_RETRY_LIMIT and nothing else
  task check_retry_limit(int unsigned e, hrm_tb_txn open[$]);
    bit [31:0] events[$];
    int unsigned want[int unsigned];
    int unsigned bad = 0;
    foreach (open[k]) begin
      hrm_tb_txn t = open[k];
      want[t.conn] = 1;
      if (t.done && t.status == hrm_pkg::CPL_RETRY_EXC) continue;
      if (bad++ < 4) begin
        hrm_tb_log::error($sformatf("%s: %s with status %0d, expected CPL_RETRY_EXC once its connection reached the retry limit",
                                    t.name(), t.done ? string'("completed") : "never completed", t.status));
      end
    end
    if (bad > 4) hrm_tb_log::error($sformatf("%0d transactions did not end with CPL_RETRY_EXC", bad));
    drain_events(e, events);
    foreach (events[k]) begin
      int unsigned conn = events[k][27:14];
      if (events[k][31:28] != hrm_pkg::EVT_RETRY_LIMIT || events[k][13:0] != 0 ||
          !want.exists(conn) || want[conn] != 1) begin
        hrm_tb_log::error($sformatf("end %0d: event %h, expected one EVT_RETRY_LIMIT for each connection with open transactions",
                                    e, events[k]));
        continue;
      end
      want[conn] = 2;
    end
    foreach (want[conn]) begin
      if (want[conn] != 2) hrm_tb_log::error($sformatf("end %0d conn %0d: no EVT_RETRY_LIMIT", e, conn));
    end
    hrm_tb_log::info($sformatf("end %0d: %0d transactions ended with CPL_RETRY_EXC on %0d connections, %0d events",
                               e, open.size() - bad, want.num(), events.size()));
    events_seen[e] = mon.aborted[e];
  endtask

  // Waits for a moment at which a packet was just sent again, a TRSP_CIE
  // answer has not yet completed its push, and a pull waits at a target ULP
  task wait_in_flight(int unsigned limit);
    longint unsigned retx_seen = 0;
    longint unsigned retx_last = 0;
    longint unsigned t0 = vif[0].cycle;
    bit cie, pull;
    forever begin
      repeat (20) @(posedge vif[0].clk);
      if (mon.retx[0] + mon.retx[1] != retx_seen) begin
        retx_seen = mon.retx[0] + mon.retx[1];
        retx_last = vif[0].cycle;
      end
      cie  = 1'b0;
      pull = 1'b0;
      foreach (model.all[k]) begin
        hrm_tb_txn t = model.all[k];
        if (!t.is_pull && !t.done && t.final_rsp == hrm_pkg::TRSP_CIE) cie = 1'b1;
      end
      for (int unsigned e = 0; e < 2; e++) begin
        foreach (tgt[e].items[k]) if (tgt[e].items[k].txn.is_pull) pull = 1'b1;
      end
      if (cie && pull && retx_last + 200 >= vif[0].cycle) break;
      if (vif[0].cycle > t0 + limit) begin
        hrm_tb_log::error($sformatf("no moment with a resend, an open CIE and a held pull in %0d cycles, the case proves nothing",
                                    limit));
        return;
      end
    end
    hrm_tb_log::info($sformatf("teardown with a resend %0d cycles ago, a TRSP_CIE push open and a pull at a target ULP",
                               vif[0].cycle - retx_last));
  endtask

  // ===========================================================================
  // Cut link
  // ===========================================================================

  // A pushes CUT_WINDOWS windows of 4 KB on every pair, and with CUT_PULLS
  // also pulls that many times on each. Once a third of them are delivered,
  // both links lose every packet until A has counted CUT_RTOS expiries per
  // connection, or with CUT_PAST_LIMIT until every transaction of A has
  // completed.
  task t_cut_link();
    bit          past_limit = hrm_tb_knob::get("CUT_PAST_LIMIT", 0);
    int unsigned windows    = hrm_tb_knob::get("CUT_WINDOWS", 3);
    int unsigned rtos       = hrm_tb_knob::get("CUT_RTOS", 3);
    int unsigned len        = hrm_tb_knob::get("LEN", 4096);
    int unsigned pulls      = hrm_tb_knob::get("CUT_PULLS", 0);
    int unsigned total      = 0;
    int unsigned full       = 0;
    int unsigned fewest     = 0;
    longint unsigned rto0, rto, t_cut;
    hrm_tb_txn   open[$];
    bring_up();
    make_pairs(conns);
    setup_all();
    mon.walk_whole = !past_limit;

    foreach (pairs[k]) begin
      for (int unsigned n = 0; n < windows * pairs[k].data_win; n++) ini[0].plan_one(pairs[k], 1'b0, len);
      for (int unsigned n = 0; n < pulls; n++) ini[0].plan_one(pairs[k], 1'b1, len);
      total += windows * pairs[k].data_win + pulls;
    end
    while (ini[0].pending() > 0 || model.delivered[1] < total / 3) @(posedge vif[0].clk);
    regs[0].read_stat(hrm_pkg::ST_RTO, rto0);

    // cut, and watch the resends once the packets already on the links are in
    cut_links(1'b1);
    t_cut = vif[0].cycle;
    repeat (link_settle()) @(posedge vif[0].clk);
    mon.walk_check = 1'b1;
    if (past_limit) expect_retry_limit(0, open);

    if (past_limit) begin
      wait_done();
      regs[0].read_stat(hrm_pkg::ST_RTO, rto);
    end else begin
      do begin
        repeat (2000) @(posedge vif[0].clk);
        regs[0].read_stat(hrm_pkg::ST_RTO, rto);
      end while (rto - rto0 < rtos * pairs.size());
    end
    mon.walk_check = 1'b0;
    mon.walk_whole = 1'b0;
    fewest = 32'hFFFF_FFFF;
    foreach (pairs[k]) begin
      longint unsigned wk = mon.key(0, pairs[k], 0, 0);
      int unsigned walks = mon.walk_starts.exists(wk) ? mon.walk_starts[wk] : 0;
      if (seq_diff(mon.next_psn[0][pairs[k].id][0], mon.una[0][pairs[k].id][0]) == pairs[k].data_win) full++;
      if (seq_diff(mon.next_psn[0][pairs[k].id][0], mon.una[0][pairs[k].id][0]) >= 2 && walks < fewest) begin
        fewest = walks;
      end
    end
    hrm_tb_log::info($sformatf("cut for %0d cycles: %0d of %0d windows full, %0d RTO expiries at A, %0d resends and %0d first fills checked, %0d to %0d walks on each window with two or more packets outstanding, %0d walks checked whole, %0d ordered pairs resent both windows",
                               vif[0].cycle - t_cut, full, pairs.size(), rto - rto0, mon.walk_resends, mon.fill_firsts,
                               fewest, mon.walk_most(), mon.walk_whole_checked, mon.walk_mixed.num()));
    if (full < pairs.size() / 2) begin
      hrm_tb_log::error($sformatf("only %0d of %0d windows full during the cut, the case proves nothing",
                                  full, pairs.size()));
    end
    if (mon.walk_most() < 2) begin
      hrm_tb_log::error("no window was sent again twice during the cut, the case proves nothing");
    end
    if (pulls > 0 && mon.walk_mixed.num() == 0) begin
      hrm_tb_log::error("no ordered pair resent both its request and push-data windows during the cut, the case proves nothing");
    end
    cut_links(1'b0);

    if (past_limit) begin
      check_retry_limit(0, open);
      expect_no_events(1);
      fork
        teardown_end(0, pairs.size());
        teardown_end(1, pairs.size());
      join
      quiesce();
      for (int unsigned e = 0; e < 2; e++) begin
        check_free(e);
        check_reclaim(e);
      end
      renew_pairs();
      traffic(txns);
    end else begin
      wait_done();
    end
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // NACKs during a walk
  // ===========================================================================

  // Ordered connections. A drops the first two copies of one push of the
  // first pair, so the pushes after it draw NACK_OOS and the go-back walk
  // draws another. Then B's receive sides start unsynchronized, and the
  // pushes already on the link draw NACK_UNSYNC while A answers the first.
  //
  // The second phase pushes UNSYNC_LEN bytes each. A walk cannot pass the
  // packets already taken by the transmit path, which with 4 KB payloads
  // keep the first resend off the wire for about 5,000 cycles, while the
  // full RESYNC overtakes them and ends the NACK_UNSYNC about one round trip
  // after the first. Short pushes are all on the link before that NACK
  // arrives, so the walk starts at once.
  task t_walk_nacks();
    int unsigned len        = hrm_tb_knob::get("LEN", 4096);
    int unsigned unsync_len = hrm_tb_knob::get("UNSYNC_LEN", len);
    int unsigned oos_pairs  = hrm_tb_knob::get("OOS_PAIRS", 1);
    bring_up();
    make_pairs(conns);
    foreach (pairs[k]) pairs[k].ordered = 1'b1;
    setup_all();

    for (int unsigned phase = 0; phase < 2; phase++) begin
      // one push-data PSN of each of the first pairs lost twice
      if (phase == 0) begin
        for (int unsigned k = 0; k < oos_pairs && k < pairs.size(); k++) begin
          net[0].drop_psn[mon.key(0, pairs[k], 0, seq_add(pairs[k].tx_data_psn[0], 1))] = 2;
        end
      end
      foreach (pairs[k]) begin
        for (int unsigned n = 0; n < pairs[k].data_win; n++) begin
          ini[0].plan_one(pairs[k], 1'b0, (phase == 0) ? len : unsync_len);
        end
      end
      wait_done();
      quiesce();
      if (phase == 1) break;
      hrm_tb_log::info($sformatf("NACK_OOS: %0d sent by B, %0d reached A within %0d cycles of one of its resends",
                                 net[1].class_sent[7], mon.nack_in_walk[0][3], mon.walk_gap));
      if (mon.nack_in_walk[0][3] == 0) begin
        hrm_tb_log::error("no NACK_OOS reached A during a resend, the case proves nothing");
      end
      fork
        teardown_end(0, pairs.size());
        teardown_end(1, pairs.size());
      join
      quiesce();
      unsync_end = 2;
      renew_pairs();
      unsync_end = 0;
    end
    hrm_tb_log::info($sformatf("NACK_UNSYNC: %0d received by A, %0d of them within %0d cycles of one of its resends",
                               mon.unsync_nacks[0], mon.nack_in_walk[0][5], mon.walk_gap));
    if (mon.nack_in_walk[0][5] == 0) begin
      hrm_tb_log::error("no NACK_UNSYNC reached A during a resend, the case proves nothing");
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Late ACKs during a walk
  // ===========================================================================

  // Every ACK from B is held while A pushes windows of 4 KB on every pair,
  // until A's RTO has started sending the first pair's window again. The
  // held ACKs then arrive together and move the bases past the resends
  // while the walks go on, and the pushes that follow reuse the freed
  // descriptors.
  task t_late_acks();
    int unsigned len  = hrm_tb_knob::get("LEN", 4096);
    int unsigned more = hrm_tb_knob::get("MORE_WINDOWS", 2);
    longint unsigned walk_ran = hrm_tb_knob::get64("WALK_RAN", 1500);
    longint unsigned t_retx;
    hrm_tb_pair  p;
    bring_up();
    make_pairs(conns);
    setup_all();
    p = pairs[0];

    net[1].ack_hold_until = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (pairs[k]) begin
      for (int unsigned n = 0; n < pairs[k].data_win; n++) ini[0].plan_one(pairs[k], 1'b0, len);
    end
    while (!mon.retx_pair[0].exists(p.id)) @(posedge vif[0].clk);
    t_retx = vif[0].cycle;
    repeat (walk_ran) @(posedge vif[0].clk);
    hrm_tb_log::info($sformatf("A first sent again at cycle %0d, %0d ACKs held, released at %0d",
                               t_retx, net[1].held.size(), vif[0].cycle));
    net[1].release_acks();

    // pushes that take the freed descriptors while the walks go on
    for (int unsigned r = 0; r < more; r++) begin
      foreach (pairs[k]) begin
        for (int unsigned n = 0; n < pairs[k].data_win; n++) ini[0].plan_one(pairs[k], 1'b0, len);
      end
    end
    wait_done();
    quiesce();
    hrm_tb_log::info($sformatf("%0d ACKs reached A within %0d cycles of a resend and moved a base past it, a PSN below the base left again up to %0d cycles after its ACK (bound %0d)",
                               mon.ack_past_walk[0], mon.walk_gap, mon.below_base_most, mon.base_slack));
    if (mon.ack_past_walk[0] == 0) begin
      hrm_tb_log::error("no ACK moved a base past a resend under way, the case proves nothing");
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // RTO on a refused window
  // ===========================================================================

  // B's ULP refuses every push of the first pair for HOLD_CYCLES while A
  // fills its window with 4 KB pushes and B pulls from A on the same pair.
  // The first push is dropped twice, so it can only come back through the
  // RTO, which must resend it alone and never the exempt packets from the
  // kept one on (checked by the wire monitor). B's pulls still complete.
  task t_refused_rto();
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 60000);
    int unsigned pulls = hrm_tb_knob::get("STORAGE_PULLS", 16);
    int unsigned len   = hrm_tb_knob::get("LEN", 4096);
    longint unsigned hold_end, first_psn, sk, rto;
    int unsigned copies;
    hrm_tb_pair p;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    first_psn = p.tx_data_psn[0];
    net[0].drop_psn[mon.key(0, p, 0, first_psn)] = 2;
    tgt[1].rnr_only_conn = p.conn[1];
    tgt[1].rnr_until     = vif[0].cycle + hold;
    hold_end             = tgt[1].rnr_until;
    for (int unsigned k = 0; k < p.data_win; k++) ini[0].plan_one(p, 1'b0, len);
    while (mon.refusal_nacks[0] == 0 && vif[0].cycle < hold_end) @(posedge vif[0].clk);
    for (int unsigned k = 0; k < pulls; k++) ini[1].plan_one(p, 1'b1, len);
    while (vif[0].cycle < hold_end) @(posedge vif[0].clk);

    regs[0].read_stat(hrm_pkg::ST_RTO, rto);
    sk = mon.key(0, p, 0, first_psn);
    copies = mon.sent.exists(sk) ? mon.sent[sk].size() : 0;
    hrm_tb_log::info($sformatf("during the refusals: %0d RTO expiries at A, psn %06h sent %0d times, %0d NACKs refused the window, %0d of B's pulls open",
                               rto, first_psn, copies, mon.refusal_nacks[0], model.open_pull[1]));
    // Nothing advances a base, so expiries come at REG_RTO_MIN and then twice
    // that, and each sends the push below the kept packet again
    if (rto < 2 || copies < 3) begin
      hrm_tb_log::error($sformatf("psn %06h, outstanding below the kept packet, sent %0d times in %0d cycles of refusals with %0d RTO expiries, expected a copy at each of the first two",
                                  first_psn, copies, hold, rto));
    end
    if (model.open_pull[1] != 0) begin
      hrm_tb_log::error($sformatf("%0d of B's pulls still open when the refusals ended", model.open_pull[1]));
    end
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Background release under ACKs at header rate
  // ===========================================================================

  // B holds BUSY_PUSHES pushes on its first connection, a window of them
  // sent to a silent A and the rest queued. The injector plays A and answers
  // B's pushes on the other connections with BACKs at header rate. During
  // that stream the busy connection is torn down (DRAIN_BY teardown) or
  // reaches its retry limit (DRAIN_BY retry), and rx_tready_o of B may stay
  // low for at most RX_LOW_MAX cycles at a time.
  task t_drain();
    string       how      = hrm_tb_knob::get_str("DRAIN_BY", "teardown");
    int unsigned busy_n   = hrm_tb_knob::get("BUSY_PUSHES", 3000);
    int unsigned npkt     = hrm_tb_knob::get("PKTS", 1000);
    longint unsigned low_max = hrm_tb_knob::get64("RX_LOW_MAX", 64);
    longint unsigned rto  = ns_to_cycles(hrm_tb_knob::get("REG_RTO_MIN", 20000));
    hrm_tb_pair  busy;
    hrm_tb_pkt   todo[int unsigned][$];
    hrm_tb_txn   open[$];
    int unsigned ids[$];
    int unsigned count[int unsigned];
    int unsigned sent_before;
    int unsigned repeats  = hrm_tb_knob::get("STREAM_REPEAT", 8);
    hrm_tb_pkt   stream[$];
    longint unsigned t_start, t_end, low_run, low_most, low_total, last_retx, first_close;
    bit          retry = (how == "retry");

    bring_up();
    make_pairs(conns + 1);
    setup_end(1);
    mon.enabled        = 1'b0;
    net[0].inject_mode = 1'b1;
    net[1].sink_only   = 1'b1;
    net[1].keep        = 1'b1;
    busy = pairs[0];
    ini[1].active.delete();
    foreach (pairs[k]) ini[1].active.push_back(pairs[k]);

    // the busy connection's pushes, all taken by B
    for (int unsigned k = 0; k < busy_n; k++) ini[1].plan_one(busy, 1'b0, 0);
    while (ini[1].pending() > 0) @(posedge vif[0].clk);
    repeat (2000) @(posedge vif[0].clk);

    // with the retry limit, wait for the end of the first walk of the busy
    // connection, after which its next expiry is its last
    if (retry) begin
      last_retx = 0;
      while (last_retx == 0 || vif[0].cycle < last_retx + 500) begin
        @(posedge vif[0].clk);
        if (net[1].kept.size() > 0 && net[1].kept[$].f_retx() &&
            net[1].kept[$].dst_index() == busy.conn[0]) begin
          last_retx = net[1].kept[$].t_last;
        end
      end
    end

    // pushes on the other connections, each left for a BACK
    sent_before = net[1].kept.size();
    for (int unsigned k = 0; k < npkt; k++) begin
      hrm_tb_pair p;
      do p = pairs[rnd(1, pairs.size() - 1)];
      while (count.exists(p.id) && count[p.id] + 1 >= p.data_win);
      count[p.id] = count.exists(p.id) ? count[p.id] + 1 : 1;
      ini[1].plan_one(p, 1'b0, 0);
    end
    begin
      int unsigned still = 0;
      int unsigned got = 0;
      while (got < npkt && still < 20000) begin
        int unsigned now_got = 0;
        @(posedge vif[0].clk);
        for (int unsigned k = sent_before; k < net[1].kept.size(); k++) begin
          if (!net[1].kept[k].f_retx() && net[1].kept[k].dst_index() != busy.conn[0]) now_got++;
        end
        still = (now_got == got) ? still + 1 : 0;
        got   = now_got;
      end
      if (got != npkt) begin
        hrm_tb_log::error($sformatf("B sent %0d of %0d pushes to be answered", got, npkt));
        return;
      end
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end != 1 || t.bad || t.pair == busy) continue;
      t.final_rsp = hrm_pkg::TRSP_ACCEPT;
      t.answered  = 1'b1;
    end
    for (int unsigned k = sent_before; k < net[1].kept.size(); k++) begin
      hrm_tb_pkt  sent = net[1].kept[k];
      hrm_tb_pair p;
      hrm_tb_pkt  pk;
      if (!sent.is_data_pkt() || sent.f_retx() || sent.dst_index() == busy.conn[0]) continue;
      p  = model.pairs[model.pair_of[0][sent.dst_index()]];
      pk = blank(0, 32);
      put_cid(pk, p, 1);
      pk.b[4] = 8'h05;
      put(pk, 6, 3, p.tx_pdata_psn[1]);
      put(pk, 9, 3, seq_add(sent.psn(), 1));
      put(pk, 13, 3, p.tx_req_psn[1]);
      put(pk, 16, 8, sent.t1());
      put(pk, 25, 3, sent.psn());
      if (!todo.exists(p.id)) ids.push_back(p.id);
      todo[p.id].push_back(pk);
    end

    // the stream starts shortly before the busy connection goes
    if (retry) begin
      longint unsigned due = last_retx + 2 * rto + model.timer_slack();
      expect_retry_limit(1, open, busy);
      while (vif[0].cycle + 1000 < due) @(posedge vif[0].clk);
    end else begin
      foreach (model.all[k]) if (model.all[k].pair == busy && !model.all[k].done) open.push_back(model.all[k]);
    end
    // the BACKs that release, then copies of them, which change nothing but
    // keep the stream going while the busy connection's lists are released
    while (ids.size() > 0) begin
      int unsigned j = rnd(0, ids.size() - 1);
      stream.push_back(todo[ids[j]].pop_front());
      if (todo[ids[j]].size() == 0) ids.delete(j);
    end
    for (int unsigned r = 0; r < repeats; r++) begin
      for (int unsigned k = 0; k < npkt; k++) net[0].inject.push_back(r == 0 ? stream[k] : stream[k].copy());
    end
    t_start   = vif[0].cycle;
    low_run   = 0;
    low_most  = 0;
    low_total = 0;
    fork
      begin
        if (!retry) begin
          repeat (400) @(posedge vif[0].clk);
          teardown_pair(1, busy, 100000);
        end
      end
      begin
        while (net[0].rx_first_beats.size() < repeats * npkt && vif[0].cycle < t_start + 40 * repeats * npkt) begin
          @(posedge vif[1].clk);
          if (vif[1].rx_tvalid && !vif[1].rx_tready) begin
            low_run++;
            low_total++;
            if (low_run > low_most) low_most = low_run;
          end else begin
            low_run = 0;
          end
        end
        t_end = vif[0].cycle;
      end
    join

    first_close = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (open[k]) begin
      if (open[k].cpl_presented && open[k].t_cpl_shown < first_close) first_close = open[k].t_cpl_shown;
    end
    $display("MEASURED %0d BACKs at B in %0d cycles during the %s of a connection with %0d pushes (first record %0d cycles into the stream), rx_tready low with a BACK waiting for %0d cycles at most (bound %0d) and %0d in all",
             net[0].rx_first_beats.size(), t_end - t_start, retry ? string'("retry limit") : "teardown",
             busy_n, longint'(first_close) - longint'(t_start), low_most, low_max, low_total);
    if (net[0].rx_first_beats.size() < repeats * npkt) begin
      hrm_tb_log::error($sformatf("%0d of %0d BACKs taken by B", net[0].rx_first_beats.size(), repeats * npkt));
    end
    if (first_close < t_start || first_close >= t_end) begin
      hrm_tb_log::error($sformatf("the busy connection's first record was presented at cycle %0d, outside the stream from %0d to %0d, the case proves nothing",
                                  first_close, t_start, t_end));
    end
    if (low_most > low_max) begin
      hrm_tb_log::error($sformatf("rx_tready low for %0d cycles with a BACK waiting, bound %0d", low_most,
                                  low_max));
    end

    // everything of the busy connection ends, the others with CPL_OK
    wait_done();
    if (retry) begin
      check_retry_limit(1, open);
    end else begin
      foreach (open[k]) begin
        if (open[k].status != hrm_pkg::CPL_CLOSED && !(open[k].status == hrm_pkg::CPL_OK && open[k].final_rsp >= 0)) begin
          hrm_tb_log::error($sformatf("%s ended with status %0d at the teardown", open[k].name(),
                                      open[k].status));
          break;
        end
      end
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end == 1 && t.pair != busy && t.done && t.status != hrm_pkg::CPL_OK) begin
        hrm_tb_log::error($sformatf("%s completed with status %0d", t.name(), t.status));
        break;
      end
    end
    model.final_check();
    repeat (4000) @(posedge vif[0].clk);
    check_free(1);
    check_reclaim(1);
  endtask

  // ===========================================================================
  // Repeated NACK_UNSYNC
  // ===========================================================================

  // B's receive sides start unsynchronized and the link loses every full
  // RESYNC from A, so B answers the first pushes and then the resends of the
  // first walk with NACK_UNSYNC. The second round of NACKs reaches A within
  // REG_OOS_IVL of the first and must start no walk. After the interval one
  // more push per pair draws a NACK that starts a new walk, and its full
  // RESYNC is let through.
  task t_unsync_repeat();
    int unsigned     len   = hrm_tb_knob::get("LEN", 512);
    int unsigned     count = hrm_tb_knob::get("FIRST_PUSHES", 12);
    longint unsigned ivl   = ns_to_cycles(hrm_tb_knob::get("REG_OOS_IVL", 8000));
    longint unsigned t_first_nack = 0;
    longint unsigned t_more, rto;
    int unsigned     base[int unsigned];
    int unsigned     in_ivl = 0;
    bring_up();
    make_pairs(conns);
    foreach (pairs[k]) pairs[k].ordered = k[0];
    net[0].drop_full_resync = 1'b1;
    setup_all();

    foreach (pairs[k]) begin
      base[pairs[k].id] = pairs[k].tx_data_psn[0];
      for (int unsigned n = 0; n < count; n++) ini[0].plan_one(pairs[k], 1'b0, len);
    end
    foreach (pairs[k]) begin
      int unsigned id = pairs[k].id;
      while (!mon.nack_arrival[0].exists(id) || mon.nack_arrival[0][id].size() == 0) @(posedge vif[0].clk);
      if (mon.nack_arrival[0][id][0] > t_first_nack) t_first_nack = mon.nack_arrival[0][id][0];
    end
    while (vif[0].cycle < t_first_nack + ivl + 500) @(posedge vif[0].clk);

    // one more push per pair, whose NACK comes after the interval
    net[0].drop_full_resync = 1'b0;
    t_more = vif[0].cycle;
    foreach (pairs[k]) ini[0].plan_one(pairs[k], 1'b0, len);
    wait_done();
    quiesce();

    regs[0].read_stat(hrm_pkg::ST_RTO, rto);
    if (rto != 0) begin
      hrm_tb_log::error($sformatf("end 0: %0d RTO expiries, so walks cannot be told from those of the NACKs", rto));
    end
    if (net[0].class_dropped[11] == 0) hrm_tb_log::error("no full RESYNC was lost, the case proves nothing");
    foreach (pairs[k]) in_ivl += check_unsync_walks(pairs[k], base[pairs[k].id], count, t_more, ivl);
    hrm_tb_log::info($sformatf("%0d NACK_UNSYNC reached A within REG_OOS_IVL (%0d cycles) of a walk and after its last resend, %0d full RESYNC lost",
                               in_ivl, ivl, net[0].class_dropped[11]));
    if (in_ivl == 0) begin
      hrm_tb_log::error("no NACK_UNSYNC reached A after a walk had ended and within the interval, the case proves nothing");
    end
    phase_checks(1'b1);
  endtask

  // The NACK_UNSYNC that reach A before the extra push start one walk, which
  // sends each of the first pushes again exactly once and in PSN order. The
  // first NACK after the extra push starts a second walk, which sends each
  // push again, the extra one included. Returns the NACKs that arrived
  // within the interval after the first walk had ended.
  function int unsigned check_unsync_walks(hrm_tb_pair p, int unsigned base, int unsigned count,
                                           longint unsigned t_more, longint unsigned ivl);
    longint unsigned t0 = 0;
    longint unsigned t2 = 0;
    longint unsigned walk_end = 0;
    longint unsigned prev_t = 0;
    int unsigned     in_ivl = 0;
    string           name = $sformatf("pair %0d (conn %0d, %s)", p.id, p.conn[0], p.ordered ? string'("ordered") : "unordered");
    foreach (mon.nack_arrival[0][p.id][j]) begin
      longint unsigned at = mon.nack_arrival[0][p.id][j];
      if (mon.nack_arrival_kind[0][p.id][j] != 5) continue;
      if (t0 == 0) t0 = at;
      if (t2 == 0 && at > t_more) t2 = at;
    end
    if (t0 == 0 || t2 == 0) begin
      hrm_tb_log::error($sformatf("%s: NACK_UNSYNC at A first at cycle %0d and after the extra push at %0d, expected both",
                                  name, t0, t2));
      return 0;
    end
    for (int unsigned n = 0; n <= count; n++) begin
      int unsigned psn = seq_add(base, n);
      longint unsigned sk = mon.key(0, p, 0, psn);
      int unsigned first_walk = 0;
      int unsigned second_walk = 0;
      longint unsigned first_t = 0;
      if (!mon.sent.exists(sk)) begin
        hrm_tb_log::error($sformatf("%s: psn %06h never sent", name, psn));
        continue;
      end
      foreach (mon.sent[sk][j]) begin
        hrm_tb_pkt pk = mon.sent[sk][j];
        if (!pk.f_retx()) continue;
        if (pk.t_first < t2) begin
          first_walk++;
          first_t = pk.t_first;
          if (pk.t_first > walk_end) walk_end = pk.t_first;
        end else if (pk.t_first < t2 + ivl) begin
          second_walk++;
        end
      end
      if (n < count && first_walk != 1) begin
        hrm_tb_log::error($sformatf("%s: psn %06h resent %0d times between the first NACK_UNSYNC at cycle %0d and the one after the interval at %0d, expected one walk (REG_OOS_IVL %0d cycles)",
                                    name, psn, first_walk, t0, t2, ivl));
      end
      if (n < count && first_walk == 1) begin
        if (first_t < prev_t) begin
          hrm_tb_log::error($sformatf("%s: psn %06h resent at cycle %0d, before the psn below it at %0d, not in PSN order",
                                      name, psn, first_t, prev_t));
        end
        prev_t = first_t;
      end
      if (second_walk == 0) begin
        hrm_tb_log::error($sformatf("%s: psn %06h not resent within REG_OOS_IVL after the NACK_UNSYNC at cycle %0d, %0d cycles after the first, expected a new walk",
                                    name, psn, t2, t2 - t0));
      end
    end
    foreach (mon.nack_arrival[0][p.id][j]) begin
      longint unsigned at = mon.nack_arrival[0][p.id][j];
      if (mon.nack_arrival_kind[0][p.id][j] == 5 && at > walk_end && at < t0 + ivl) in_ivl++;
    end
    hrm_tb_log::info($sformatf("%s: first NACK_UNSYNC at cycle %0d, first walk ended at %0d, %0d NACKs after it within the interval, next NACK at %0d",
                               name, t0, walk_end, in_ivl, t2));
    return in_ivl;
  endfunction

  // ===========================================================================
  // Wait of a resend behind new data
  // ===========================================================================

  // Bound of interface section 10 on the start of the last packet queued
  // ahead of a resend, counted from the last beat of the packet that caused
  // it, for pushes of len bytes and host reads of lat cycles. N is 13 plus
  // the packets committed to the formatter, at most its job queue depth J
  // plus one. The resend follows the last of the N packets, so one more
  // packet time is added.
  function longint unsigned resend_wait_bound(int unsigned len, longint unsigned lat);
    return hrm_tb_base_pkg::backlog_cycles(len + 64, lat, 1);
  endfunction

  // A pushes LEN bytes on every pair without pause, so the transmit path
  // holds all the data it may commit. Once WARM_PUSHES have left, one push of
  // each of the first PROBES pairs, which are ordered, is dropped, and the
  // next push draws NACK_OOS, whose walk resends from the base. The wait
  // from the last beat of that NACK at A to the first beat of the first
  // resend is compared with the bound. A pair whose next push leaves only
  // after a probe has sent the dropped one again draws no NACK_OOS, so half
  // of the pairs are enough. With KEPT set, B's ULP instead refuses the
  // pushes of the unordered pair with the most pushes still to send for
  // KEPT_REFUSE cycles, and
  // the wait of the kept packet is taken from the end of its delay, with
  // two timer ticks more in the bound.
  task t_resend_wait();
    int unsigned     len    = hrm_tb_knob::get("LEN", 4096);
    int unsigned     each   = hrm_tb_knob::get("PUSHES", 40);
    int unsigned     probes = hrm_tb_knob::get("PROBES", 4);
    int unsigned     warm   = hrm_tb_knob::get("WARM_PUSHES", 150);
    bit              kept   = hrm_tb_knob::get("KEPT", 0);
    longint unsigned refuse = hrm_tb_knob::get64("KEPT_REFUSE", 300);
    hrm_tb_pair      kept_pair;
    longint unsigned lat    = hrm_tb_knob::get("MEM_LAT_MAX", 60);
    longint unsigned bound  = resend_wait_bound(len, lat);
    longint unsigned span   = 2000;
    longint unsigned most   = 0;
    longint unsigned t_drop;
    int unsigned     measured = 0;
    int unsigned     dropped[int unsigned];
    longint unsigned link_bytes[$];
    longint unsigned t_sample;
    bring_up();
    make_pairs(conns);
    foreach (pairs[k]) pairs[k].ordered = (k < probes);
    setup_all();

    for (int unsigned n = 0; n < each; n++) begin
      foreach (pairs[k]) ini[0].plan_one(pairs[k], 1'b0, len);
    end
    // bytes on A's link every 100 cycles, to show the link was busy
    t_sample = vif[0].cycle;
    fork
      forever begin
        link_bytes.push_back(net[0].bytes_sent);
        repeat (100) @(posedge vif[0].clk);
      end
    join_none
    while (mon.new_data[0] < warm) @(posedge vif[0].clk);
    t_drop = vif[0].cycle;
    if (kept) begin
      int unsigned most_left = 0;
      foreach (pairs[k]) begin
        int unsigned left = each - seq_diff(mon.next_psn[0][pairs[k].id][0], pairs[k].tx_data_psn[0]);
        if (k >= probes && left > most_left) begin
          most_left = left;
          kept_pair = pairs[k];
        end
      end
      tgt[1].rnr_only_conn = kept_pair.conn[1];
      tgt[1].rnr_until     = vif[0].cycle + refuse;
    end
    for (int unsigned k = 0; k < probes && k < pairs.size(); k++) begin
      dropped[pairs[k].id] = mon.next_psn[0][pairs[k].id][0];
      net[0].drop_psn[mon.key(0, pairs[k], 0, dropped[pairs[k].id])] = 1;
    end
    wait_done();
    quiesce();

    for (int unsigned k = 0; k < probes && k < pairs.size(); k++) begin
      hrm_tb_pair      p = pairs[k];
      longint unsigned t_nack = 0;
      longint unsigned t_retx = 0;
      longint unsigned bytes = 0;
      longint unsigned wait_cycles;
      if (mon.nack_arrival[0].exists(p.id)) begin
        foreach (mon.nack_arrival[0][p.id][j]) begin
          if (t_nack == 0 && mon.nack_arrival_kind[0][p.id][j] == 3 && mon.nack_arrival[0][p.id][j] > t_drop) begin
            t_nack = mon.nack_arrival[0][p.id][j];
          end
        end
      end
      if (t_nack == 0) begin
        hrm_tb_log::info($sformatf("pair %0d: no NACK_OOS reached A after psn %06h was dropped", p.id,
                                   dropped[p.id]));
        continue;
      end
      foreach (mon.sent[sk]) begin
        if ((sk & ~64'h7FF_FFFF) != (mon.key(0, p, 0, 0) & ~64'h7FF_FFFF)) continue;
        foreach (mon.sent[sk][j]) begin
          longint unsigned at = mon.sent[sk][j].t_first;
          if (mon.sent[sk][j].f_retx() && at > t_nack && (t_retx == 0 || at < t_retx)) t_retx = at;
        end
      end
      bytes = link_bytes[(t_nack - t_sample) / 100] - link_bytes[(t_nack - span - t_sample) / 100];
      if (t_retx == 0) begin
        hrm_tb_log::error($sformatf("pair %0d: nothing resent after the NACK_OOS at cycle %0d", p.id, t_nack));
        continue;
      end
      wait_cycles = t_retx - t_nack;
      measured++;
      if (wait_cycles > most) most = wait_cycles;
      hrm_tb_log::info($sformatf("pair %0d: NACK_OOS at A at cycle %0d, first resend at %0d, %0d cycles, A's link at %0d bytes per 1000 cycles in the %0d cycles before",
                                 p.id, t_nack, t_retx, wait_cycles, bytes * 1000 / span, span));
      if (bytes * 1000 * 10 < span * hrm_tb_base_pkg::LINE_MB_PER_CYCLE * 9) begin
        hrm_tb_log::error($sformatf("pair %0d: A's link was below 90%% of the line rate before the NACK, the transmit path was not full and the case proves nothing",
                                    p.id));
      end
      if (wait_cycles > bound) begin
        hrm_tb_log::error($sformatf("pair %0d: resend started %0d cycles after the NACK_OOS, bound %0d for %0d-byte pushes and host reads of %0d cycles",
                                    p.id, wait_cycles, bound, len, lat));
      end
    end
    if (kept) begin
      hrm_tb_pair      p = kept_pair;
      hrm_tb_wire_mon::refusal_t r = mon.refusal[0][p.id][0];
      longint unsigned ticks = 2 * ns_to_cycles(64'd1 << hrm_tb_knob::get("REG_TIMER", 6));
      longint unsigned t_retx = 0;
      longint unsigned sk = mon.key(0, p, 0, r.kept);
      longint unsigned bytes;
      if (!r.valid || !mon.sent.exists(sk)) begin
        hrm_tb_log::error($sformatf("pair %0d: no push refused, the case proves nothing", p.id));
      end else begin
        foreach (mon.sent[sk][j]) begin
          if (t_retx == 0 && mon.sent[sk][j].f_retx() && mon.sent[sk][j].t_first > r.nack_at) t_retx = mon.sent[sk][j].t_first;
        end
        bytes = link_bytes[(r.expiry - t_sample) / 100] - link_bytes[(r.expiry - span - t_sample) / 100];
        hrm_tb_log::info($sformatf("pair %0d: psn %06h kept, last NACK at cycle %0d, delay ends at %0d, sent again at %0d, A's link at %0d bytes per 1000 cycles in the %0d cycles before",
                                   p.id, r.kept, r.nack_at, r.expiry, t_retx, bytes * 1000 / span, span));
        if (bytes * 1000 * 10 < span * hrm_tb_base_pkg::LINE_MB_PER_CYCLE * 9) begin
          hrm_tb_log::error($sformatf("pair %0d: A's link was below 90%% of the line rate before the delay ended, the case proves nothing",
                                      p.id));
        end
        if (t_retx == 0) begin
          hrm_tb_log::error($sformatf("pair %0d: kept psn %06h never sent again", p.id, r.kept));
        end else begin
          most  = (t_retx > r.expiry) ? t_retx - r.expiry : 0;
          bound = bound + ticks;
          measured++;
          if (most > bound) begin
            hrm_tb_log::error($sformatf("pair %0d: kept packet sent again %0d cycles after its delay ended, bound %0d for %0d-byte pushes and host reads of %0d cycles",
                                        p.id, most, bound, len, lat));
          end
        end
      end
      $display("MEASURED kept packet wait behind new data %0d cycles after its delay, %0d-byte pushes, host reads of %0d cycles, bound %0d",
               most, len, lat, bound);
      phase_checks(1'b1);
      return;
    end
    if (measured * 2 < probes) begin
      hrm_tb_log::error($sformatf("%0d of %0d dropped pushes drew a NACK_OOS and a resend, the case proves too little",
                                  measured, probes));
    end
    $display("MEASURED resend wait behind new data %0d cycles at most over %0d NACK_OOS, %0d-byte pushes, host reads of %0d cycles, bound %0d",
             most, measured, len, lat, bound);
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Duplicate of a push before and after its acceptance
  // ===========================================================================

  // A sends two pushes on one connection, which B's target ULP answers
  // TGT_LAT_MIN cycles after taking them, and B sends an ACK only where
  // interface section 6.3 sends one at once. A copy of the first push is
  // written onto B's receive port while its answer is pending, and a copy of
  // the second after its acceptance, which must draw an ACK within ACK_BOUND
  // cycles. Both copies are dropped as duplicates, and neither is delivered
  // again. Sections 7.10 and 10 disagree on whether the first copy draws an
  // ACK, so its reply is printed and not judged.
  task t_dup_push();
    int unsigned     len   = hrm_tb_knob::get("LEN", 256);
    longint unsigned bound = hrm_tb_knob::get64("ACK_BOUND", 100);
    longint unsigned quiet = hrm_tb_knob::get64("DUP_QUIET", 2000);
    longint unsigned at, until_cycle, answered_at, dups;
    longint unsigned reply = 0;
    longint unsigned first_ack = 0;
    int unsigned     acks_before;
    hrm_tb_pair      p;
    hrm_tb_txn       t[$];
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p = pairs[0];

    for (int unsigned k = 0; k < 2; k++) ini[0].plan_one(p, 1'b0, len);
    while (t.size() < 2) begin
      @(posedge vif[0].clk);
      t.delete();
      foreach (model.all[k]) begin
        if (model.all[k].ini_end == 0 && model.all[k].deliveries > 0 && model.all[k].psn_valid) begin
          t.push_back(model.all[k]);
        end
      end
    end

    // a copy while the first push waits for its answer
    acks_before = mon.ack_tx_first[1].size();
    write_copy(p, t[0].psn, at);
    until_cycle = at + quiet;
    while (vif[0].cycle < until_cycle && !t[0].answered) @(posedge vif[0].clk);
    if (t[0].answered) begin
      hrm_tb_log::error($sformatf("%s: answered within %0d cycles of its copy, the case proves nothing",
                                  t[0].name(), vif[0].cycle - at));
    end
    for (int unsigned k = acks_before; k < mon.ack_tx_first[1].size(); k++) begin
      if (reply == 0 && mon.ack_tx_first[1][k] >= at) reply = mon.ack_tx_first[1][k];
    end
    hrm_tb_log::info($sformatf("copy of %s while its answer was pending arrived at cycle %0d, %s",
                               t[0].name(), at, reply == 0 ? "no ACK from end 1 before the answer" :
                               $sformatf("ACK from end 1 at cycle %0d", reply)));
    if (reply == 0 || reply > at + bound) begin
      hrm_tb_log::error($sformatf("no ACK from end 1 within %0d cycles of a copy of %s that arrived before its acceptance",
                                  bound, t[0].name()));
    end

    // a copy once the second push has been accepted
    while (!t[1].answered) @(posedge vif[0].clk);
    answered_at = vif[0].cycle;
    repeat (500) @(posedge vif[0].clk);
    acks_before = mon.ack_tx_first[1].size();
    write_copy(p, t[1].psn, at);
    repeat (bound + 200) @(posedge vif[0].clk);
    for (int unsigned k = acks_before; k < mon.ack_tx_first[1].size(); k++) begin
      if (first_ack == 0 && mon.ack_tx_first[1][k] >= at) first_ack = mon.ack_tx_first[1][k];
    end
    hrm_tb_log::info($sformatf("copy of %s, accepted by cycle %0d, arrived at %0d, next ACK from end 1 at %0d",
                               t[1].name(), answered_at, at, first_ack));
    if (first_ack == 0 || first_ack > at + bound) begin
      hrm_tb_log::error($sformatf("no ACK from end 1 within %0d cycles of a copy of %s that arrived after its acceptance",
                                  bound, t[1].name()));
    end
    wait_done();
    quiesce();
    regs[1].read_stat(hrm_pkg::ST_DUP_DROP, dups);
    if (dups != 2) begin
      hrm_tb_log::error($sformatf("end 1 counted %0d duplicates in ST_DUP_DROP, expected the two copies", dups));
    end
    phase_checks(1'b1);
  endtask

  // Writes a copy of the first transmission of a push-data PSN of A onto
  // B's receive port and gives the cycle of its last beat
  task automatic write_copy(hrm_tb_pair p, int unsigned psn, output longint unsigned at);
    hrm_tb_pkt copy = mon.sent[mon.key(0, p, 0, psn)][0].copy();
    longint unsigned rx_before = mon.rx_pkts[1];
    net[0].inject.push_back(copy);
    while (mon.rx_pkts[1] == rx_before) @(posedge vif[0].clk);
    at = vif[0].cycle;
  endtask

  // ===========================================================================
  // Release of a pull response during a resend of its PULL_DATA
  // ===========================================================================

  // B pulls 4 KB from A on one pair at a time while the link holds every ACK
  // from B, so A's probe sends the PULL_DATA again and rereads its payload.
  // The held ACKs are let through REG_TLP plus an offset after the first
  // copy left, the offset stepping by OFFSET_STEP from OFFSET_FIRST, so that
  // some arrive while the resend reads. The release must then wait for that
  // read (interface section 10), which the host memory checks, since a read
  // of a response buffer after its release was taken is an error.
  task t_release_retx();
    int unsigned     len   = hrm_tb_knob::get("LEN", 4096);
    longint unsigned tlp   = ns_to_cycles(hrm_tb_knob::get("REG_TLP", 10000));
    int              first = int'(hrm_tb_knob::get("OFFSET_FIRST", 0)) - int'(hrm_tb_knob::get("OFFSET_BACK", 0));
    int unsigned     step  = hrm_tb_knob::get("OFFSET_STEP", 50);
    int unsigned     met   = 0;
    bring_up();
    make_pairs(conns);
    setup_all();

    foreach (pairs[k]) begin
      hrm_tb_pair      p = pairs[k];
      longint unsigned pdata_before = mon.new_pdata[0];
      longint unsigned t0, at;
      net[1].ack_hold_until = 64'hFFFF_FFFF_FFFF_FFFF;
      ini[1].plan_one(p, 1'b1, len);
      while (mon.new_pdata[0] == pdata_before) @(posedge vif[0].clk);
      t0 = vif[0].cycle;
      at = longint'(t0 + tlp) + longint'(first) + longint'(k) * longint'(step);
      while (vif[0].cycle < at) @(posedge vif[0].clk);
      net[1].release_acks();
      wait_done();
    end
    quiesce();

    // a resend that left after the ACK covering its PSN reached A was read
    // while the release waited
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      longint unsigned sk;
      if (t.ini_end != 1 || !t.is_pull || !t.pd_sent) continue;
      sk = mon.key(0, t.pair, 2, t.pd_psn);
      foreach (mon.sent[sk][j]) begin
        if (mon.sent[sk][j].f_retx() && t.pd_acked_at != 0 && mon.sent[sk][j].t_first > t.pd_acked_at) begin
          met++;
          hrm_tb_log::info($sformatf("%s: PULL_DATA psn %06h acknowledged at A at cycle %0d, its resend left at %0d",
                                     t.name(), t.pd_psn, t.pd_acked_at, mon.sent[sk][j].t_first));
          break;
        end
      end
    end
    hrm_tb_log::info($sformatf("%0d of %0d PULL_DATA were sent again after their ACK reached A", met, pairs.size()));
    if (met == 0) begin
      hrm_tb_log::error("no PULL_DATA resend left after its ACK reached A, the case proves nothing");
    end
    phase_checks(1'b1);
  endtask

endclass
