// =============================================================================
// hrm_tb_wrap.svh : NACK intervals across the wrap of ts_i
// =============================================================================

class hrm_tb_wrap extends hrm_tb_fill_park;

  localparam longint unsigned WRAP_NS = 64'h1_0000_0000;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // First multiple of 2^32 ns ahead of B's time
  function longint unsigned next_wrap();
    return ((vif[1].ts / WRAP_NS) + 1) * WRAP_NS;
  endfunction

  // Lets A's transmit port go, held by net[0].tx_stop, so that the first
  // packet A has ready reaches B when B's time reads at_ns. The cycle of
  // the release is returned.
  task release_at(longint unsigned at_ns, output longint unsigned released);
    longint unsigned lead = (longint'(net[0].delay) + 2) * hrm_tb_base_pkg::CLK_PS / 1000;
    while (vif[1].ts + lead < at_ns) @(posedge vif[1].clk);
    net[0].tx_stop = 1'b0;
    released = vif[1].cycle;
  endtask

  // Copy of request t that A sent from cycle from on, null if none
  function hrm_tb_pkt sent_copy(hrm_tb_txn t, longint unsigned from);
    foreach (net[0].kept[k]) begin
      hrm_tb_pkt pk = net[0].kept[k];
      if (pk.t_first < from || pk.dst_index() != t.pair.conn[1] || pk.rsn() != t.rsn) continue;
      if (pk.ptype() == (t.is_pull ? 8'h02 : 8'h01)) return pk;
    end
    return null;
  endfunction

  // NACKs of one kind that B sent on pair p between two cycles, and the
  // first of them
  function int unsigned nacks_between(hrm_tb_pair p, int unsigned kind, longint unsigned from,
                                      longint unsigned till, output hrm_tb_pkt first);
    int unsigned n = 0;
    first = null;
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h07 || pk.kind() != kind || pk.dst_index() != p.conn[0]) continue;
      if (pk.t_first < from || pk.t_first >= till) continue;
      if (first == null) first = pk;
      n++;
    end
    return n;
  endfunction

  // Time of B at the arrival of pk, relative to at_ns, for the log
  function string arrival(hrm_tb_pkt pk, longint unsigned at_ns, string what);
    if (pk == null || !pk.rx_seen) return $sformatf("not arrived (%s)", what);
    if (pk.rx_ts_lo >= at_ns) return $sformatf("%0d ns after %s", pk.rx_ts_lo - at_ns, what);
    return $sformatf("%0d ns before %s", at_ns - pk.rx_ts_lo, what);
  endfunction

  // B's time at the arrival of pk lies in [at_ns, at_ns + span_ns)
  function bit arrived_in(hrm_tb_pkt pk, longint unsigned at_ns, longint unsigned span_ns);
    return pk != null && pk.rx_seen && pk.rx_ts_lo >= at_ns && pk.rx_ts_lo < at_ns + span_ns;
  endfunction

  // Exactly one NACK of one kind from B on pair p between two cycles,
  // naming rsn and, unless retry_ns is negative, carrying retry_ns
  function void expect_one_nack(hrm_tb_pair p, int unsigned kind, string name, longint unsigned from,
                                longint unsigned till, int unsigned rsn, int retry_ns, string when);
    hrm_tb_pkt first;
    int unsigned n = nacks_between(p, kind, from, till, first);
    hrm_tb_log::info($sformatf("end 1 conn %0d, %s: %0d %s between cycles %0d and %0d%s", p.conn[1], when, n,
                               name, from, till,
                               first != null ? $sformatf(", the first at %0d naming rsn %06h with retry_ns %0d",
                                                         first.t_first, first.rsn(), first.field(16, 4)) : ""));
    if (n != 1) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %0d %s between cycles %0d and %0d %s, expected one",
                                  p.conn[1], n, name, from, till, when));
      return;
    end
    if (first.rsn() != rsn || (retry_ns >= 0 && first.field(16, 4) != retry_ns)) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %s at cycle %0d names rsn %06h with retry_ns %0d, expected rsn %06h%s",
                                  p.conn[1], name, first.t_first, first.rsn(), first.field(16, 4), rsn,
                                  retry_ns >= 0 ? $sformatf(" and retry_ns %0d", retry_ns) : ""));
    end
  endfunction

  // ===========================================================================
  // NACK_OOS and the RNR block's NACK across the wrap
  // ===========================================================================

  // Push r on pair b, delivered at B and answered TRSP_RNR, so pair b is
  // in its RNR block. B's packets of the pair are lost until that NACK_RNR
  // has left, so A's push-data window is not refused, A sends push r + 1
  // when asked and its RTO is far off.
  task start_block(hrm_tb_pair b, longint unsigned deadline, output hrm_tb_txn push_r, output bit ok);
    bit        kinds[$];
    hrm_tb_txn txn[$];
    hrm_tb_pkt nack;
    kinds = '{1'b0};
    net[1].cut_conn[b.conn[0]] = 1'b1;
    tgt[1].rnr_next.push_back(hrm_tb_knob::get("WRAP_RNR_US", 400));
    issue_kinds(b, kinds, hrm_tb_knob::get("LEN", 256), txn);
    push_r = txn[0];
    while (nacks_between(b, 1, 0, vif[1].cycle + 1, nack) == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    net[1].cut_conn.delete(b.conn[0]);
    ok = push_r.rnr_count == 1 && nack != null;
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s: %0d RNR answers by cycle %0d, NACK_RNR %0ssent, expected one of each, the case proves nothing",
                                  push_r.name(), push_r.rnr_count, vif[1].cycle, nack != null ? "" : "not "));
    end
  endtask

  task wait_ts(longint unsigned at_ns);
    while (vif[1].ts < at_ns) @(posedge vif[1].clk);
  endtask

  // One round at B's time at_ns: on pair o, A's push r is lost and push
  // r + 1 arrives one RSN ahead of the expected RSN; on pair b, in its RNR
  // block since push r, push r + 1 arrives. B must send one NACK_OOS naming
  // r on pair o and one NACK_RNR for r + 1 with REG_RNR_MIN on pair b
  // (interface sections 7.9, 9.3, 9.5 and 9.6).
  task wrap_round(hrm_tb_pair o, hrm_tb_pair b, hrm_tb_txn block_r, longint unsigned at_ns,
                  longint unsigned ref_ns, longint unsigned span_ns, string when, output bit ok);
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    longint unsigned oos_ivl  = ns_to_cycles(hrm_tb_knob::get64("REG_OOS_IVL", 8000));
    longint unsigned nack_ivl = ns_to_cycles(hrm_tb_knob::get64("REG_NACK_IVL", 2000));
    int unsigned     rnr_min  = hrm_tb_knob::get("REG_RNR_MIN", 1000);
    longint unsigned released, ivl;
    bit              kinds[$];
    hrm_tb_txn       ahead[$], behind[$];
    hrm_tb_pkt       early, blocked;

    // held at A until the round's time
    net[0].tx_stop = 1'b1;
    net[0].drop_psn[mon.key(0, o, 0, o.tx_data_psn[0])] = 1;
    kinds = '{1'b0, 1'b0};
    issue_kinds(o, kinds, len, ahead);
    kinds = '{1'b0};
    issue_kinds(b, kinds, len, behind);
    repeat (200) @(posedge vif[0].clk);
    release_at(at_ns, released);
    ivl = oos_ivl > nack_ivl ? oos_ivl : nack_ivl;
    while (vif[1].cycle < released + ivl) @(posedge vif[1].clk);

    early   = sent_copy(ahead[1], released);
    blocked = sent_copy(behind[0], released);
    hrm_tb_log::info($sformatf("%s: %s arrived at B %s, %s %s", when, ahead[1].name(),
                               arrival(early, ref_ns, "the reference time"), behind[0].name(),
                               arrival(blocked, ref_ns, "the reference time")));
    ok = arrived_in(early, ref_ns, span_ns) && arrived_in(blocked, ref_ns, span_ns);
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s: the pushes arrived outside %0d ns from the reference time, the case proves nothing",
                                  when, span_ns));
      return;
    end
    ok = block_r.deliveries == 1 && sent_copy(block_r, block_r.t_deliver + 1) == null;
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s: %s sent again or delivered again before the round, so the block may have ended, the case proves nothing",
                                  when, block_r.name()));
      return;
    end
    expect_one_nack(o, 3, "NACK_OOS", released, released + oos_ivl, ahead[0].rsn, -1, when);
    expect_one_nack(b, 1, "NACK_RNR", released, released + nack_ivl, behind[0].rsn, rnr_min, when);
  endtask

  // Four fresh ordered pairs, two for a round WRAP_LEAD_NS before the
  // next wrap of B's time and two for a round WRAP_AFTER_NS after it. The
  // block of the first round starts BLOCK_LEAD_NS before its round, that
  // of the second after the first round. Both pushes of a round must
  // arrive within WRAP_SPAN_NS of its time. REG_OOS_IVL and REG_NACK_IVL
  // are a few microseconds, so a stamp of zero on a fresh connection, read
  // as a time, lies within both intervals in the second round only.
  task t_nack_time_wrap();
    longint unsigned lead_ns  = hrm_tb_knob::get64("WRAP_LEAD_NS", 40000);
    longint unsigned after_ns = hrm_tb_knob::get64("WRAP_AFTER_NS", 300);
    longint unsigned span_ns  = hrm_tb_knob::get64("WRAP_SPAN_NS", 2000);
    longint unsigned block_ns = hrm_tb_knob::get64("BLOCK_LEAD_NS", 20000);
    longint unsigned wrap, deadline;
    bit              ok;
    hrm_tb_txn       block_r[2];

    bring_up();
    make_pairs(4);
    foreach (pairs[k]) pairs[k].ordered = 1'b1;
    setup_all();
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
    wrap = next_wrap();
    hrm_tb_log::info($sformatf("B's time %0d ns at cycle %0d, wrap of its low 32 bits at %0d ns",
                               vif[1].ts, vif[1].cycle, wrap));
    if (vif[1].ts + lead_ns + block_ns > wrap) begin
      hrm_tb_log::error($sformatf("B's time %0d ns is within %0d ns of the wrap at %0d ns, the case proves nothing",
                                  vif[1].ts, lead_ns + block_ns, wrap));
      return;
    end

    wait_ts(wrap - lead_ns - block_ns);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    start_block(pairs[1], deadline, block_r[0], ok);
    if (!ok) return;
    wrap_round(pairs[0], pairs[1], block_r[0], wrap - lead_ns, wrap - lead_ns, span_ns,
               $sformatf("%0d ns before the wrap", lead_ns), ok);
    if (!ok) return;

    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    start_block(pairs[3], deadline, block_r[1], ok);
    if (!ok) return;
    wrap_round(pairs[2], pairs[3], block_r[1], wrap + after_ns, wrap, span_ns,
               $sformatf("%0d ns after the wrap", after_ns), ok);
    if (!ok) return;

    wait_done();
    quiesce();
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // NACK_RESOURCE across the wrap
  // ===========================================================================

  // Requests end e's initiator takes on one stream until that stream has
  // held a request waiting for quiet cycles in a row
  task automatic taken_until_stall(int unsigned e, bit pull, longint unsigned quiet, output int unsigned taken);
    longint unsigned held = 0;
    taken = 0;
    while (held < quiet) begin
      bit valid, ready;
      @(posedge vif[e].clk);
      valid = pull ? vif[e].ini_pull_valid : vif[e].ini_push_valid;
      ready = pull ? vif[e].ini_pull_ready : vif[e].ini_push_ready;
      if (valid && ready) taken++;
      held = (valid && !ready) ? held + 1 : 0;
    end
  endtask

  // One pull from A on pair p that reaches B when B's time reads at_ns,
  // while B has no descriptor free. It must not be delivered, and B must
  // send one NACK_RESOURCE naming it with REG_RNR_MIN (interface sections
  // 7.9 and 9.6).
  task refused_pull(hrm_tb_pair p, longint unsigned at_ns, longint unsigned ref_ns, longint unsigned span_ns,
                    string when, output bit ok);
    longint unsigned nack_ivl = ns_to_cycles(hrm_tb_knob::get64("REG_NACK_IVL", 2000));
    int unsigned     rnr_min  = hrm_tb_knob::get("REG_RNR_MIN", 1000);
    longint unsigned released, refuse0, refuse1;
    bit              kinds[$];
    hrm_tb_txn       txn[$];
    hrm_tb_pkt       req;

    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse0);
    net[0].tx_stop = 1'b1;
    kinds = '{1'b1};
    issue_kinds(p, kinds, hrm_tb_knob::get("LEN", 256), txn);
    repeat (200) @(posedge vif[0].clk);
    release_at(at_ns, released);
    while (vif[1].cycle < released + nack_ivl) @(posedge vif[1].clk);
    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse1);

    req = sent_copy(txn[0], released);
    hrm_tb_log::info($sformatf("%s: %s arrived at B %s, %0d deliveries; ST_ADMIT_REFUSE +%0d", when, txn[0].name(),
                               arrival(req, ref_ns, "the reference time"), txn[0].deliveries, refuse1 - refuse0));
    ok = arrived_in(req, ref_ns, span_ns) && txn[0].deliveries == 0 && refuse1 > refuse0;
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s: the PULL_REQ arrived outside %0d ns from the reference time or was admitted, the case proves nothing",
                                  when, span_ns));
      return;
    end
    expect_one_nack(p, 4, "NACK_RESOURCE", released, released + nack_ivl, req.rsn(), rnr_min, when);
  endtask

  // Three fresh unordered pairs. B pushes on pair 0 and its ULP leaves
  // the completions untaken, so B's push stream stalls, at the latest with
  // REG_RESERVE descriptors free (interface section 11). A's pulls on pair
  // 0 then take every free descriptor at B, whose ULP holds them, until B
  // refuses one. REG_PULL_CAP must leave A room for that many. A pull on
  // pair 1 arrives WRAP_LEAD_NS before the next wrap of B's time and one on
  // pair 2 WRAP_AFTER_NS after it, each checked by refused_pull. B's ULPs
  // then answer every pull and take every completion, and every
  // transaction completes.
  task t_nack_resource_wrap();
    longint unsigned lead_ns  = hrm_tb_knob::get64("WRAP_LEAD_NS", 40000);
    longint unsigned after_ns = hrm_tb_knob::get64("WRAP_AFTER_NS", 90);
    longint unsigned span_ns  = hrm_tb_knob::get64("WRAP_SPAN_NS", 2000);
    longint unsigned margin   = hrm_tb_knob::get64("WRAP_MARGIN_NS", 20000);
    int unsigned     reserve  = hrm_tb_knob::get("REG_RESERVE", hrm_tb_base_pkg::POOL / 8);
    longint unsigned wrap, deadline, t_full;
    int unsigned     pushes;
    bit [31:0]       status;
    hrm_tb_pkt       first;
    bit              ok;

    bring_up();
    make_pairs(3);
    foreach (pairs[k]) pairs[k].ordered = 1'b0;
    setup_all();
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
    wrap = next_wrap();
    hrm_tb_log::info($sformatf("B's time %0d ns at cycle %0d, wrap of its low 32 bits at %0d ns",
                               vif[1].ts, vif[1].cycle, wrap));

    // B's descriptors held by untaken completions, then by pulls
    ini[1].cpl_hold = 1'b1;
    for (int unsigned k = 0; k < hrm_tb_base_pkg::POOL - reserve + 4; k++) ini[1].plan_one(pairs[0], 1'b0, 64);
    taken_until_stall(1, 1'b0, hrm_tb_knob::get64("STALL_QUIET", 1000), pushes);
    ini[1].drop_plans();
    regs[1].read(hrm_pkg::REG_STATUS, status);
    tgt[1].pull_extra = 32'h4000_0000;
    for (int unsigned k = 0; k < status[28:16] + 8; k++) ini[0].plan_one(pairs[0], 1'b1, 64);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    while (nacks_between(pairs[0], 4, 0, vif[1].cycle + 1, first) == 0 && vif[1].cycle < deadline) begin
      @(posedge vif[1].clk);
    end
    t_full = first != null ? first.t_first : 0;
    hrm_tb_log::info($sformatf("end 1: push stream stalled after %0d pushes with %0d descriptors free and REG_RESERVE %0d, first NACK_RESOURCE on pair 0 at cycle %0d",
                               pushes, status[28:16], reserve, t_full));
    if (t_full == 0) begin
      hrm_tb_log::error("end 1: no PULL_REQ refused with every descriptor held, the case proves nothing");
      return;
    end
    repeat (2000) @(posedge vif[1].clk);
    if (vif[1].ts + lead_ns + margin > wrap) begin
      hrm_tb_log::error($sformatf("B's time %0d ns is within %0d ns of the wrap at %0d ns, the case proves nothing",
                                  vif[1].ts, lead_ns + margin, wrap));
      return;
    end

    refused_pull(pairs[1], wrap - lead_ns, wrap - lead_ns, span_ns, $sformatf("%0d ns before the wrap", lead_ns), ok);
    if (!ok) return;
    refused_pull(pairs[2], wrap + after_ns, wrap, span_ns, $sformatf("%0d ns after the wrap", after_ns), ok);
    if (!ok) return;

    // everything answered and taken
    tgt[1].pull_extra = 0;
    foreach (tgt[1].items[k]) tgt[1].items[k].due = vif[1].cycle;
    ini[1].cpl_hold = 1'b0;
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // NACK_OOS 2^32 ns after the last one
  // ===========================================================================

  // The link loses A's push at psn on pair o, and push r + 1 after it
  // reaches B when B's time reads at_ns, one RSN ahead. B must send one
  // NACK_OOS naming r within REG_OOS_IVL (interface section 9.5), which is
  // returned.
  task oos_round(hrm_tb_pair o, int unsigned psn, longint unsigned at_ns, longint unsigned ref_ns,
                 longint unsigned span_ns, string when, output hrm_tb_pkt nack, output bit ok);
    longint unsigned oos_ivl = ns_to_cycles(hrm_tb_knob::get64("REG_OOS_IVL", 8000));
    longint unsigned released;
    bit              kinds[$];
    hrm_tb_txn       ahead[$];
    hrm_tb_pkt       early;
    int unsigned     n;

    net[0].tx_stop = 1'b1;
    net[0].drop_psn[mon.key(0, o, 0, psn)] = 1;
    kinds = '{1'b0, 1'b0};
    issue_kinds(o, kinds, hrm_tb_knob::get("LEN", 256), ahead);
    repeat (200) @(posedge vif[0].clk);
    release_at(at_ns, released);
    while (vif[1].cycle < released + oos_ivl) @(posedge vif[1].clk);

    early = sent_copy(ahead[1], released);
    hrm_tb_log::info($sformatf("%s: %s arrived at B %s", when, ahead[1].name(),
                               arrival(early, ref_ns, "the reference time")));
    ok = arrived_in(early, ref_ns, span_ns);
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s: the push arrived outside %0d ns from the reference time, the case proves nothing",
                                  when, span_ns));
      return;
    end
    n = nacks_between(o, 3, released, released + oos_ivl, nack);
    expect_one_nack(o, 3, "NACK_OOS", released, released + oos_ivl, ahead[0].rsn, -1, when);
    ok = n == 1;
  endtask

  // One ordered pair. B sends NACK_OOS for a push one RSN ahead. Once both
  // pushes have completed, B's ts_i runs TS_STEP_NS faster per cycle until
  // WARP_STOP_NS before 2^32 ns plus WRAP_AFTER_NS have passed since that
  // NACK left, and then at the clock's rate again. A second push one RSN
  // ahead arrives at that time and must draw a new NACK_OOS. Interface
  // section 4.1 asks ts_i to follow real time, and section 9.5 allows a
  // testbench to move it faster by less than 2^31 ns over a pass of the
  // stamp sweep, at most 4 x 2,048 x NUM_CONN cycles. TS_STEP_NS must keep
  // to that bound, and REG_TIMER must give a tick of at least the step,
  // because the timer wheel passes at most one tick per cycle.
  task t_nack_stamp_alias();
    longint unsigned after_ns = hrm_tb_knob::get64("WRAP_AFTER_NS", 300);
    longint unsigned span_ns  = hrm_tb_knob::get64("WRAP_SPAN_NS", 2000);
    longint unsigned step_ns  = hrm_tb_knob::get64("TS_STEP_NS", 3900);
    longint unsigned stop_ns  = hrm_tb_knob::get64("WARP_STOP_NS", 20000);
    longint unsigned pass     = 4 * 2048 * longint'(hrm_tb_base_pkg::NUM_CONN);
    longint unsigned tick_ns  = longint'(1) << hrm_tb_knob::get("REG_TIMER", 6);
    longint unsigned at, target, t_warp, ts_warp;
    bit              ok;
    hrm_tb_pkt       nack[2];
    hrm_tb_pair      p;

    if ((step_ns + 2) * pass >= WRAP_NS / 2 || tick_ns < step_ns + 2) begin
      hrm_tb_log::error($sformatf("TS_STEP_NS %0d moves ts_i by 2^31 ns or more over %0d cycles, or exceeds the tick of %0d ns",
                                  step_ns, pass, tick_ns));
      return;
    end
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;

    at = vif[1].ts + 2000;
    oos_round(p, p.tx_data_psn[0], at, at, span_ns, "first NACK_OOS", nack[0], ok);
    if (!ok) return;
    wait_done();
    quiesce();

    // faster time at B
    target  = nack[0].ts_first + WRAP_NS + after_ns;
    t_warp  = vif[1].cycle;
    ts_warp = vif[1].ts;
    hrm_tb_ts::step[1] = step_ns;
    wait_ts(target - stop_ns);
    hrm_tb_ts::step[1] = 0;
    hrm_tb_log::info($sformatf("B's time moved from %0d to %0d ns in %0d cycles, the first NACK_OOS left at %0d ns",
                               ts_warp, vif[1].ts, vif[1].cycle - t_warp, nack[0].ts_first));

    oos_round(p, seq_add(p.tx_data_psn[0], 2), target, target, span_ns,
              $sformatf("2^32 ns and %0d ns after the first NACK_OOS", after_ns), nack[1], ok);
    if (!ok) return;
    wait_done();
    quiesce();
    check_oos();
    phase_checks(1'b1);
  endtask

endclass
