// =============================================================================
// hrm_tb_timer.svh : target timer cases beside refusals
// =============================================================================

class hrm_tb_timer extends hrm_tb_order;

  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // One ordered pair, every packet on both links kept
  task ordered_pair(output hrm_tb_pair p);
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
  endtask

  // A issues pushes (0) and pulls (1) on pair p, each accepted before the
  // next is presented, so their RSNs follow in order
  task issue_kinds(hrm_tb_pair p, bit kinds[$], int unsigned len, output hrm_tb_txn txn[$]);
    int unsigned first = 0;
    hrm_tb_txn   t;
    foreach (model.all[k]) if (model.all[k].ini_end == 0 && !model.all[k].no_cpl) first++;
    txn.delete();
    foreach (kinds[k]) begin
      int unsigned taken = ini[0].accepted;
      ini[0].plan_one(p, kinds[k], len);
      while (ini[0].accepted == taken) @(posedge vif[0].clk);
    end
    foreach (kinds[k]) begin
      accepted_txn(0, first + k, t);
      txn.push_back(t);
    end
  endtask

  // B's ULP holds transaction t once it has been delivered count times
  task hold_delivery(hrm_tb_txn t, int unsigned count, longint unsigned deadline);
    hrm_tb_tgt_item it;
    while (t.deliveries < count && vif[1].cycle < deadline) @(posedge vif[1].clk);
    it = held_item(1, t);
    if (it != null) it.due = NEVER;
  endtask

  // B's ULP answers t from now on, when its turn comes
  function void release_item(hrm_tb_txn t);
    hrm_tb_tgt_item it = held_item(1, t);
    if (it != null) it.due = vif[1].cycle;
  endfunction

  // First transmission by B of the error PULL_DATA of pull t, and their count
  function void error_pdata(hrm_tb_txn t, output longint unsigned first, output int unsigned count);
    first = 0;
    count = 0;
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h03 || !pk.f_error() || pk.rsn() != t.rsn ||
          pk.dst_index() != t.pair.conn[0]) continue;
      if (count == 0) first = pk.t_first;
      count++;
      if (pk.kind() != 0 || pk.code() != 2) begin
        hrm_tb_log::error($sformatf("error PULL_DATA of %s at cycle %0d carries kind %0d code %0d, expected kind 0 code 2",
                                    t.name(), pk.t_first, pk.kind(), pk.code()));
      end
    end
  endfunction

  // NACKs of one kind that end s sent on pair p from cycle from on, for
  // one RSN or, with rsn negative, for any
  function int unsigned nacks_sent(int unsigned s, hrm_tb_pair p, int unsigned kind,
                                   longint unsigned from, int rsn = -1);
    int unsigned n = 0;
    foreach (net[s].kept[k]) begin
      hrm_tb_pkt pk = net[s].kept[k];
      if (pk.ptype() != 8'h07 || pk.kind() != kind || pk.dst_index() != p.conn[1 - s]) continue;
      if (pk.t_first < from || (rsn >= 0 && pk.rsn() != rsn)) continue;
      n++;
    end
    return n;
  endfunction

  // The first NACK_OOS that end s sent on pair p from cycle from on, and
  // the expected RSN it names
  function void first_oos(int unsigned s, hrm_tb_pair p, longint unsigned from,
                          output longint unsigned at, output int unsigned rsn);
    at  = 0;
    rsn = 0;
    foreach (net[s].kept[k]) begin
      hrm_tb_pkt pk = net[s].kept[k];
      if (pk.ptype() != 8'h07 || pk.kind() != 3 || pk.dst_index() != p.conn[1 - s] || pk.t_first < from) continue;
      at  = pk.t_first;
      rsn = pk.rsn();
      return;
    end
  endfunction

  // Waits until every error PULL_DATA of the pulls in txn has left B, and
  // then for A to have taken them
  task wait_errors(hrm_tb_txn txn[$], longint unsigned deadline, output bit ok);
    longint unsigned last = 0;
    ok = 1'b0;
    while (!ok && vif[1].cycle < deadline) begin
      @(posedge vif[1].clk);
      ok = 1'b1;
      last = 0;
      foreach (txn[k]) begin
        longint unsigned first;
        int unsigned     count;
        if (!txn[k].is_pull) continue;
        error_pdata(txn[k], first, count);
        if (count == 0) ok = 1'b0;
        if (first > last) last = first;
      end
    end
    if (!ok) return;
    while (vif[0].cycle < last + 4 * net[0].delay + 1000) @(posedge vif[0].clk);
  endtask

  // Expected RSN of B's receive side for pair p (QUERY1)
  task expected_rsn(hrm_tb_pair p, output int unsigned rsn);
    bit [31:0] q[5];
    regs[1].query(p.conn[1], q);
    rsn = q[1][23:0];
  endtask

  // Every transaction in txn done with its status, delivered as often as
  // given (zero for any count)
  function void expect_outcome(hrm_tb_txn txn[$], int unsigned status[$], int unsigned times[$]);
    foreach (txn[k]) begin
      if (!txn[k].done || txn[k].status != status[k] || (times[k] != 0 && txn[k].deliveries != times[k])) begin
        hrm_tb_log::error($sformatf("%s: done %0d, status %0d, %0d deliveries, expected status %0d%s",
                                    txn[k].name(), txn[k].done, txn[k].status, txn[k].deliveries, status[k],
                                    times[k] != 0 ? $sformatf(" and %0d deliveries", times[k]) : ""));
      end
    end
  endfunction

  // NACK_OOS of every pair and generation, per sending end. Sends of one
  // connection are at least REG_OOS_IVL apart (interface section 9.5), less
  // two timer ticks and the wire time of two packets of MTU bytes that the
  // earlier NACK may have waited behind. At most OOS_SAME_MAX of them name
  // one expected RSN, because the walk that follows a NACK_OOS resends the
  // request at that RSN.
  function void check_oos();
    longint unsigned ivl   = ns_to_cycles(hrm_tb_knob::get("REG_OOS_IVL", 8000));
    longint unsigned slack = ns_to_cycles(longint'(2) << model.tick_shift) + 64 +
                             2 * longint'(hrm_tb_base_pkg::MTU) * 1000 / hrm_tb_base_pkg::LINE_MB_PER_CYCLE;
    int unsigned     most  = hrm_tb_knob::get("OOS_SAME_MAX", 3);
    int unsigned     total = 0;
    int unsigned     worst = 0;
    for (int unsigned s = 0; s < 2; s++) begin
      foreach (pairs[k]) begin
        hrm_tb_pair      p = pairs[k];
        int unsigned     same[longint unsigned];
        longint unsigned last = 0;
        int              gen = -1;
        int unsigned     count = 0;
        foreach (net[s].kept[j]) begin
          hrm_tb_pkt       pk = net[s].kept[j];
          longint unsigned key;
          if (pk.ptype() != 8'h07 || pk.kind() != 3 || pk.dst_index() != p.conn[1 - s]) continue;
          if (int'(pk.dst_gen()) == gen && pk.t_first + slack < last + ivl) begin
            hrm_tb_log::error($sformatf("end %0d conn %0d: NACK_OOS naming rsn %06h at cycle %0d, %0d cycles after the one at %0d, REG_OOS_IVL is %0d cycles",
                                        s, p.conn[s], pk.rsn(), pk.t_first, pk.t_first - last, last, ivl));
          end
          gen  = pk.dst_gen();
          last = pk.t_first;
          key  = (longint'(pk.dst_gen()) << 24) | pk.rsn();
          if (!same.exists(key)) same[key] = 0;
          same[key]++;
          count++;
          if (same[key] == most + 1) begin
            hrm_tb_log::error($sformatf("end %0d conn %0d: NACK_OOS %0d naming expected rsn %06h at cycle %0d, at most %0d expected",
                                        s, p.conn[s], same[key], pk.rsn(), pk.t_first, most));
          end
        end
        total += count;
        if (count > worst) worst = count;
      end
    end
    hrm_tb_log::info($sformatf("%0d NACK_OOS sent, at most %0d by one connection", total, worst));
  endfunction

  // ===========================================================================
  // Random stress
  // ===========================================================================

  // The expected RSN of every ordered pair whose peer has issued past it,
  // and the transaction at that RSN
  task report_expected();
    foreach (pairs[k]) begin
      hrm_tb_pair p = pairs[k];
      if (!p.ordered) continue;
      for (int unsigned e = 0; e < 2; e++) begin
        bit [31:0]       q[5];
        longint unsigned key;
        string           what = "no request";
        regs[e].query(p.conn[e], q);
        if (q[1][23:0] == p.next_rsn[1 - e]) continue;
        key = model.rsn_key(1 - e, p, p.epoch, q[1][23:0]);
        if (model.by_rsn.exists(key)) begin
          hrm_tb_txn t = model.by_rsn[key];
          what = $sformatf("%s: %0d deliveries, %0d RNR answers, stale answer %0d, done %0d status %0d",
                           t.name(), t.deliveries, t.rnr_count, t.tgt_stale, t.done, t.status);
        end
        hrm_tb_log::info($sformatf("end %0d conn %0d: expected RSN %06h, peer issued up to %06h; %s",
                                   e, p.conn[e], q[1][23:0], p.next_rsn[1 - e], what));
      end
    end
  endtask

  // wait_done, but a run with transactions open and no completion for
  // STALL_CYCLES is reported as a hang, with the NACK_OOS check and the
  // open transactions, rather than left to the watchdog
  task wait_done_or_stall(output bit stalled);
    longint unsigned limit = hrm_tb_knob::get64("STALL_CYCLES", 60000);
    longint unsigned since = vif[0].cycle;
    int unsigned     idle_cycles = 0;
    int unsigned     seen = model.cpl_count[0] + model.cpl_count[1];
    stalled = 1'b0;
    while (idle_cycles < 2) begin
      if (ini[0].pending() + ini[1].pending() > 0 || !model.idle() ||
          tgt[0].pending() + tgt[1].pending() > 0) begin
        idle_cycles = 0;
      end else begin
        idle_cycles++;
      end
      if (model.cpl_count[0] + model.cpl_count[1] != seen || model.outstanding == 0) begin
        seen  = model.cpl_count[0] + model.cpl_count[1];
        since = vif[0].cycle;
      end
      if (vif[0].cycle > since + limit) begin
        hrm_tb_log::error($sformatf("no completion for %0d cycles with %0d transactions open, from cycle %0d",
                                    limit, model.outstanding, since));
        model.dump_open(6, mon);
        report_expected();
        stalled = 1'b1;
        return;
      end
      if (idle_cycles < 2) @(posedge vif[0].clk);
    end
  endtask

  // Pushes and pulls from both ends on ordered and unordered pairs. The
  // target ULPs answer late, some pulls past REG_TGT_TIMEOUT, refuse with
  // short delays and give stale answers after the timer (TGT_* knobs). The
  // model checks every completion, delivery and RSN order, and the case
  // must have seen ordered pulls answered by the timer that a refusal of
  // an earlier RSN bound by the ordered-RNR rule, before or after the
  // timer fired, and stale answers.
  task t_tgt_timer_stress();
    int unsigned want_beside = hrm_tb_knob::get("EXPECT_TIMED_BESIDE_RNR", 1);
    int unsigned timed_ordered = 0, timed_beside = 0, timed_unordered = 0;
    int unsigned stale = 0, pull_rnr = 0, push_rnr = 0, ordered_pairs = 0;
    int unsigned status_count[16];
    bit          stalled;
    bring_up();
    make_pairs(conns);
    setup_all();
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
    foreach (pairs[k]) if (pairs[k].ordered) ordered_pairs++;
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    wait_done_or_stall(stalled);
    if (stalled) begin
      check_oos();
      return;
    end
    quiesce();

    foreach (status_count[k]) status_count[k] = 0;
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.bad || t.no_cpl) continue;
      if (t.done) status_count[t.status]++;
      if (t.tgt_stale) stale++;
      if (t.is_pull) pull_rnr += t.rnr_count;
      else push_rnr += t.rnr_count;
      if (!t.is_pull || !t.done || t.status != hrm_pkg::CPL_REMOTE_ERR || t.rsp_host_err) continue;
      if (!t.ordered) timed_unordered++;
      else timed_ordered++;
      if (t.ordered && model.must_rnr(t, t.last_didx)) timed_beside++;
    end
    hrm_tb_log::info($sformatf({"%0d of %0d pairs ordered; completions OK %0d, REMOTE_ERR %0d, CIE %0d, ",
                                "TIMEOUT %0d; pulls answered by the target timer: %0d ordered (%0d bound by ",
                                "the refusal of an earlier RSN), %0d unordered; %0d stale answers; RNR answers to ",
                                "%0d pushes and %0d pulls"},
                               ordered_pairs, pairs.size(), status_count[hrm_pkg::CPL_OK],
                               status_count[hrm_pkg::CPL_REMOTE_ERR], status_count[hrm_pkg::CPL_CIE],
                               status_count[hrm_pkg::CPL_TIMEOUT], timed_ordered, timed_beside,
                               timed_unordered, stale, push_rnr, pull_rnr));
    if (timed_beside < want_beside) begin
      hrm_tb_log::error($sformatf("%0d ordered pulls answered by the target timer and bound by the refusal of an earlier RSN, %0d wanted, the case proves too little",
                                  timed_beside, want_beside));
    end
    if (stale == 0 || pull_rnr == 0 || push_rnr == 0) begin
      hrm_tb_log::error("no stale answer, or no refused pull or push, the case proves too little");
    end
    if (ordered_pairs < pairs.size() && timed_unordered == 0) begin
      hrm_tb_log::error("no pull of an unordered pair answered by the target timer, the case proves too little");
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Timed-out pulls with refused pushes between them
  // ===========================================================================

  // A sends push r and then pull and push in turn, TIMED_PULLS pulls in
  // all, on an ordered pair, and every request is presented at B. RUN_KINDS
  // gives the requests after r instead, as a string of 0 (push) and 1
  // (pull). B's ULP
  // answers r TRSP_RNR (1 us) and holds each pull until the target timer
  // has answered it and A has taken the error PULL_DATA. Unless
  // held_answers is set, the ULP then answers each pull TRSP_ACCEPT late
  // (stale) and the push after it TRSP_RNR by the ordered-RNR rule. The
  // link drops A's copies of r until then. With REFUSE_AFTER_TIMER the ULP
  // holds r as well until the timer has answered every pull, so the pulls
  // time out while no request is refused and r is refused after them.
  // With LATE_ANSWER_RNR the late answers to the pulls are TRSP_RNR.
  task refused_runs(int unsigned pulls, bit held_answers, output hrm_tb_pair p,
                    output hrm_tb_txn txn[$], output longint unsigned push_key, output bit ok);
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    bit              late_refusal = hrm_tb_knob::get("REFUSE_AFTER_TIMER", 0);
    string           pattern      = hrm_tb_knob::get_str("RUN_KINDS", "");
    bit              late_rnr     = hrm_tb_knob::get("LATE_ANSWER_RNR", 0);
    longint unsigned deadline;
    bit              kinds[$];
    ok = 1'b0;
    ordered_pair(p);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    push_key = mon.key(0, p, 0, p.tx_data_psn[0]);
    kinds.push_back(1'b0);
    if (pattern != "") begin
      for (int unsigned k = 0; k < pattern.len(); k++) kinds.push_back(pattern[k] == "1");
    end else begin
      for (int unsigned k = 0; k < pulls; k++) begin
        kinds.push_back(1'b1);
        kinds.push_back(1'b0);
      end
    end
    tgt[1].rnr_next.push_back(1);
    issue_kinds(p, kinds, len, txn);

    // r held until the last request is presented, the pulls until the timer
    hold_delivery(txn[0], 1, deadline);
    net[0].drop_psn[push_key] = 1 << 20;
    for (int unsigned k = 1; k < txn.size(); k++) begin
      if (txn[k].is_pull) hold_delivery(txn[k], 1, deadline);
      else while (txn[k].deliveries == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    end
    if (!late_refusal) release_item(txn[0]);
    foreach (txn[k]) begin
      if (txn[k].deliveries != 1 || txn[k].answered) begin
        hrm_tb_log::error($sformatf("%s: %0d deliveries, answered %0d before r was answered, expected one delivery",
                                    txn[k].name(), txn[k].deliveries, txn[k].answered));
        return;
      end
    end
    wait_errors(txn, deadline, ok);
    if (!ok) begin
      hrm_tb_log::error("not every held pull drew its error PULL_DATA, the case proves nothing");
      return;
    end
    foreach (txn[k]) begin
      longint unsigned first;
      int unsigned     count;
      if (!txn[k].is_pull) continue;
      error_pdata(txn[k], first, count);
      hrm_tb_log::info($sformatf("%s presented at cycle %0d, error PULL_DATA at %0d", txn[k].name(),
                                 txn[k].t_deliver_valid, first));
    end
    if (late_refusal) begin
      release_item(txn[0]);
      while (!txn[0].answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
    end
    if (held_answers) return;

    // late answers in delivery order, the pushes refused by the rule
    for (int unsigned k = 1; k < txn.size(); k++) begin
      if (txn[k].is_pull) begin
        if (late_rnr) tgt[1].rnr_next.push_back(1);
        else tgt[1].accept_next = 1;
        release_item(txn[k]);
      end
      while (!txn[k].answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
      if (!txn[k].answered || (!txn[k].is_pull && txn[k].final_rsp >= 0) || (txn[k].is_pull && !txn[k].tgt_stale)) begin
        hrm_tb_log::error($sformatf("%s answered %0d with final %0d, stale %0d, expected %s, the case proves nothing",
                                    txn[k].name(), txn[k].answered, txn[k].final_rsp, txn[k].tgt_stale,
                                    txn[k].is_pull ? "a stale answer" : "TRSP_RNR"));
        ok = 1'b0;
        return;
      end
    end
    net[0].drop_psn[push_key] = 0;
  endtask

  // Once r is accepted again the expected RSN must pass every timed-out
  // pull, and every push after r sent again is delivered (interface
  // sections 9.3 and 9.10). QUERY1 at B must read the RSN after the last
  // request within REFUSED_BOUND cycles of the second delivery of r. From
  // the NACK_RNR of r until the last push is delivered again the
  // connection is in its RNR block, so B sends no NACK_OOS then (section
  // 9.3, rule 3).
  task t_tgt_timer_runs();
    int unsigned     pulls = hrm_tb_knob::get("TIMED_PULLS", 3);
    longint unsigned bound = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned deadline, t_again, t_last_again;
    longint unsigned push_key;
    longint unsigned t_oos, t_block;
    int unsigned     exp_rsn, want_rsn, oos, oos_rsn, block_oos;
    int unsigned     status[$], times[$];
    bit              ok;
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       last;
    refused_runs(pulls, 1'b0, p, txn, push_key, ok);
    if (!ok) return;
    foreach (txn[k]) if (!txn[k].is_pull) last = txn[k];
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    while (txn[0].deliveries < 2 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    if (txn[0].deliveries < 2) begin
      hrm_tb_log::error($sformatf("%s not delivered again", txn[0].name()));
      return;
    end
    t_again = txn[0].t_deliver;
    t_last_again = 0;
    while (vif[0].cycle < t_again + bound) begin
      @(posedge vif[0].clk);
      if (t_last_again == 0 && last.deliveries >= 2) t_last_again = last.t_deliver;
      if (t_last_again != 0 && txn[$].done) break;
    end
    expected_rsn(p, exp_rsn);
    want_rsn = seq_add(txn[$].rsn, 1);
    t_block = 0;
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() == 8'h07 && pk.kind() == 1 && pk.rsn() == txn[0].rsn && pk.dst_index() == p.conn[0]) begin
        t_block = pk.t_first;
        break;
      end
    end
    block_oos = 0;
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h07 || pk.kind() != 3 || pk.dst_index() != p.conn[0] || t_block == 0) continue;
      if (pk.t_first < t_block || (t_last_again != 0 && pk.t_first > t_last_again)) continue;
      if (block_oos++ == 0) begin
        hrm_tb_log::error($sformatf("end 1 conn %0d: NACK_OOS naming rsn %06h at cycle %0d, inside the RNR block from the NACK_RNR of %s at %0d until %s is delivered again%s",
                                    p.conn[1], pk.rsn(), pk.t_first, txn[0].name(), t_block, last.name(),
                                    t_last_again != 0 ? $sformatf(" at %0d", t_last_again) : ""));
      end
    end
    oos = nacks_sent(1, p, 3, t_again);
    first_oos(1, p, t_again, t_oos, oos_rsn);
    hrm_tb_log::info($sformatf("requests from rsn %06h to %06h: r delivered again at cycle %0d, the last push at %0d; %0d NACK_OOS since; QUERY1 %06h",
                               txn[0].rsn, txn[$].rsn, t_again, t_last_again, oos, exp_rsn));
    if (exp_rsn != want_rsn || t_last_again == 0) begin
      hrm_tb_log::error($sformatf({"end 1 conn %0d: expected RSN %06h %0d cycles after %s was accepted again, ",
                                   "%s %sdelivered again, %0d NACK_OOS since (first at cycle %0d naming %06h), ",
                                   "expected RSN %06h"},
                                  p.conn[1], exp_rsn, bound, txn[0].name(), last.name(),
                                  t_last_again == 0 ? "not " : "", oos, t_oos, oos_rsn, want_rsn));
      return;
    end
    wait_done();
    quiesce();
    foreach (txn[k]) begin
      status.push_back(txn[k].is_pull ? hrm_pkg::CPL_REMOTE_ERR : hrm_pkg::CPL_OK);
      times.push_back(txn[k].is_pull ? 1 : 2);
    end
    expect_outcome(txn, status, times);
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Scripted answers
  // ===========================================================================

  // A sends the requests of SCRIPT_KINDS (0 push, 1 pull) on an ordered
  // pair, and B's ULP holds each one it is given until every pull marked
  // S in SCRIPT_ANSWERS has been answered by the target timer and A has
  // taken its error PULL_DATA. It then answers in delivery order, one
  // request at a time: A with TRSP_ACCEPT, R with TRSP_RNR (1 us), S with
  // a stale TRSP_ACCEPT. Every refused request is sent again and delivered
  // within REFUSED_BOUND cycles of the last answer, pushes complete with
  // CPL_OK and timed-out pulls with CPL_REMOTE_ERR, and the expected RSN
  // at B ends past the last request (interface sections 9.3 and 9.10).
  task t_tgt_timer_script();
    string           kinds_text   = hrm_tb_knob::get_str("SCRIPT_KINDS", "0101");
    string           answers_text = hrm_tb_knob::get_str("SCRIPT_ANSWERS", "RSRS");
    int unsigned     len   = hrm_tb_knob::get("LEN", 256);
    longint unsigned bound = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned deadline, t_last, t_oos;
    int unsigned     exp_rsn, oos, oos_rsn;
    int unsigned     status[$], times[$];
    bit              kinds[$];
    bit              ok, all_done;
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       timed[$];
    if (kinds_text.len() != answers_text.len()) begin
      hrm_tb_log::error("SCRIPT_KINDS and SCRIPT_ANSWERS differ in length");
      return;
    end
    ordered_pair(p);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    for (int unsigned k = 0; k < kinds_text.len(); k++) kinds.push_back(kinds_text[k] == "1");
    issue_kinds(p, kinds, len, txn);
    foreach (txn[k]) begin
      hold_delivery(txn[k], 1, deadline);
      if (answers_text[k] == "S") timed.push_back(txn[k]);
    end
    wait_errors(timed, deadline, ok);
    if (!ok) begin
      hrm_tb_log::error("not every pull marked S drew its error PULL_DATA, the case proves nothing");
      return;
    end
    foreach (timed[k]) begin
      longint unsigned first;
      int unsigned     count;
      error_pdata(timed[k], first, count);
      hrm_tb_log::info($sformatf("%s presented at cycle %0d, error PULL_DATA at %0d", timed[k].name(),
                                 timed[k].t_deliver_valid, first));
    end

    // answers one at a time, in delivery order
    foreach (txn[k]) begin
      case (answers_text[k])
        "R":     tgt[1].rnr_next.push_back(1);
        default: tgt[1].accept_next = 1;
      endcase
      release_item(txn[k]);
      while (!txn[k].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
      tgt[1].accept_next = 0;
      if (!txn[k].answered || (answers_text[k] == "S") != txn[k].tgt_stale ||
          (answers_text[k] == "R") != (txn[k].rnr_count == 1)) begin
        hrm_tb_log::error($sformatf("%s: answered %0d, stale %0d, %0d RNR answers, planned %s, the case proves nothing",
                                    txn[k].name(), txn[k].answered, txn[k].tgt_stale, txn[k].rnr_count,
                                    answers_text.substr(k, k)));
        return;
      end
    end
    t_last = vif[1].cycle;

    all_done = 1'b0;
    while (!all_done && vif[0].cycle < t_last + bound) begin
      @(posedge vif[0].clk);
      all_done = 1'b1;
      foreach (txn[k]) if (!txn[k].done) all_done = 1'b0;
    end
    expected_rsn(p, exp_rsn);
    oos = nacks_sent(1, p, 3, t_last);
    first_oos(1, p, t_last, t_oos, oos_rsn);
    hrm_tb_log::info($sformatf("requests %s answered %s from rsn %06h, last answer at cycle %0d; QUERY1 %06h; %0d NACK_OOS since",
                               kinds_text, answers_text, txn[0].rsn, t_last, exp_rsn, oos));
    if (!all_done || exp_rsn != seq_add(txn[$].rsn, 1)) begin
      hrm_tb_log::error($sformatf({"end 1 conn %0d: expected RSN %06h %0d cycles after the last answer, ",
                                   "transactions %sall done, %0d NACK_OOS since (first at cycle %0d naming %06h), ",
                                   "expected RSN %06h"},
                                  p.conn[1], exp_rsn, bound, all_done ? "" : "not ", oos, t_oos, oos_rsn,
                                  seq_add(txn[$].rsn, 1)));
      return;
    end
    wait_done();
    quiesce();
    foreach (txn[k]) begin
      status.push_back(answers_text[k] == "S" ? hrm_pkg::CPL_REMOTE_ERR : hrm_pkg::CPL_OK);
      times.push_back(answers_text[k] == "R" ? 2 : 1);
    end
    expect_outcome(txn, status, times);
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Timed-out pull behind a parked pull
  // ===========================================================================

  // A sends pull r, pull r + 1 and push r + 2 on an ordered pair, all three
  // presented at B. B's ULP answers r TRSP_RNR with PARK_US, which parks it
  // at the target, and holds r + 1 until the target timer has answered it
  // and A has taken the error PULL_DATA. It then answers r + 1 TRSP_ACCEPT
  // (stale) and r + 2 TRSP_RNR by the ordered-RNR rule. With PARK_US below
  // REG_TGT_TIMEOUT r comes back while r + 1 is still at the ULP, above it
  // r comes back after the timer. Either way the expected RSN passes r + 1
  // without it, and r + 2 sent again is delivered within REFUSED_BOUND
  // cycles of the later of the second delivery of r and the refusal of
  // r + 2 (interface sections 9.2, 9.3 and 9.10).
  task t_tgt_timer_parked();
    int unsigned     len     = hrm_tb_knob::get("LEN", 256);
    int unsigned     park_us = hrm_tb_knob::get("PARK_US", 8);
    longint unsigned bound   = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned deadline;
    longint unsigned t_error, t_from, t_again;
    int unsigned     errors, exp_rsn, oos;
    bit              ok;
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       timed[$];
    ordered_pair(p);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    kinds = '{1'b1, 1'b1, 1'b0};
    tgt[1].rnr_next.push_back(park_us);
    issue_kinds(p, kinds, len, txn);
    hold_delivery(txn[0], 1, deadline);
    hold_delivery(txn[1], 1, deadline);
    while (txn[2].deliveries == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    release_item(txn[0]);
    timed.push_back(txn[1]);
    wait_errors(timed, deadline, ok);
    if (!ok || txn[0].rnr_count != 1) begin
      hrm_tb_log::error($sformatf("%s refused %0d times, error PULL_DATA of %s %0sseen, the case proves nothing",
                                  txn[0].name(), txn[0].rnr_count, txn[1].name(), ok ? "" : "not "));
      return;
    end
    error_pdata(txn[1], t_error, errors);
    hrm_tb_log::info($sformatf("%s parked for %0d us, %s, error PULL_DATA of %s at cycle %0d",
                               txn[0].name(), park_us,
                               txn[0].deliveries > 1 ? $sformatf("delivered again at cycle %0d", txn[0].t_deliver) :
                                                       "not yet delivered again",
                               txn[1].name(), t_error));

    tgt[1].accept_next = 1;
    release_item(txn[1]);
    while (!txn[2].answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
    while (txn[0].deliveries < 2 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    t_from = txn[0].t_deliver > txn[2].t_answer ? txn[0].t_deliver : txn[2].t_answer;
    if (txn[2].final_rsp >= 0 || txn[0].deliveries < 2) begin
      hrm_tb_log::error($sformatf("%s final answer %0d, %s %0d deliveries, expected TRSP_RNR and a second delivery",
                                  txn[2].name(), txn[2].final_rsp, txn[0].name(), txn[0].deliveries));
      return;
    end
    while (txn[2].deliveries < 2 && vif[0].cycle < t_from + bound) @(posedge vif[0].clk);
    t_again = txn[2].deliveries >= 2 ? txn[2].t_deliver : 0;
    expected_rsn(p, exp_rsn);
    oos = nacks_sent(1, p, 3, t_from);
    hrm_tb_log::info($sformatf("%s delivered again at cycle %0d; %0d NACK_OOS since cycle %0d; QUERY1 %06h",
                               txn[2].name(), t_again, oos, t_from, exp_rsn));
    if (t_again == 0) begin
      hrm_tb_log::error($sformatf({"end 1 conn %0d: %s not delivered again within %0d cycles of cycle %0d, ",
                                   "expected RSN %06h, %0d NACK_OOS since, expected past rsn %06h"},
                                  p.conn[1], txn[2].name(), bound, t_from, exp_rsn, oos, txn[1].rsn));
      return;
    end
    wait_done();
    quiesce();
    expect_outcome(txn[1:2], '{hrm_pkg::CPL_REMOTE_ERR, hrm_pkg::CPL_OK}, '{1, 2});
    if (!txn[0].done || !(txn[0].status inside {hrm_pkg::CPL_OK, hrm_pkg::CPL_REMOTE_ERR})) begin
      hrm_tb_log::error($sformatf("%s: done %0d status %0d, expected CPL_OK or, if its target timer fired, CPL_REMOTE_ERR",
                                  txn[0].name(), txn[0].done, txn[0].status));
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Timer at the expected RSN during the RNR block
  // ===========================================================================

  // A sends push r, pull r + 1 and push r + 2 on an ordered pair. B's ULP
  // answers all three TRSP_RNR (r with 1 us, the others by the ordered-RNR
  // rule), so the block lasts until the expected RSN passes r + 2. r comes
  // back and the parked r + 1 is delivered again, then r is refused once
  // more and comes back again, which returns the expected RSN to r + 1
  // while r + 1 is still at the ULP. The ULP holds it there, so the target
  // timer answers it with the expected RSN equal to its RSN, and the
  // expected RSN steps past it (interface section 9.3). r + 2 sent again
  // is then delivered, and QUERY1 at B reads r + 3 within REFUSED_BOUND
  // cycles of the error PULL_DATA. The ULP's late answer to r + 1 is a
  // TRSP_RNR after the timer, which is stale.
  task t_tgt_timer_at_expected();
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    longint unsigned bound    = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned tmo, deadline;
    longint unsigned t_present, t_error, t_third, t_done;
    int unsigned     errors, rsn_held, rsn_timed, final_rsn, oos;
    bit              ok;
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       timed[$];
    ordered_pair(p);
    tmo      = ns_to_cycles(model.tgt_timeout_ns);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    kinds = '{1'b0, 1'b1, 1'b0};
    issue_kinds(p, kinds, len, txn);
    foreach (txn[k]) hold_delivery(txn[k], 1, deadline);

    // first refusals: r by choice, r + 1 and r + 2 by the rule
    tgt[1].rnr_next.push_back(1);
    foreach (txn[k]) release_item(txn[k]);
    while (!txn[2].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    if (txn[0].rnr_count != 1 || txn[1].rnr_count != 1 || txn[2].rnr_count != 1) begin
      hrm_tb_log::error($sformatf("RNR answers %0d %0d %0d, expected one each, the case proves nothing",
                                  txn[0].rnr_count, txn[1].rnr_count, txn[2].rnr_count));
      return;
    end

    // r refused again once r + 1 is back at the ULP
    hold_delivery(txn[0], 2, deadline);
    hold_delivery(txn[1], 2, deadline);
    t_present = txn[1].t_deliver_valid;
    tgt[1].rnr_next.push_back(1);
    release_item(txn[0]);
    while (txn[0].deliveries < 3 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    t_third = txn[0].t_deliver;
    expected_rsn(p, rsn_held);
    if (txn[0].rnr_count != 2 || txn[1].deliveries != 2 || t_third == 0 || t_third >= t_present + tmo) begin
      hrm_tb_log::error($sformatf("%s refused %0d times, third delivery at cycle %0d; %s delivered %0d times, last at %0d; the case proves nothing",
                                  txn[0].name(), txn[0].rnr_count, t_third, txn[1].name(), txn[1].deliveries,
                                  t_present));
      return;
    end
    if (rsn_held != txn[1].rsn) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: expected RSN %06h after the third delivery of %s, expected %06h, the case proves nothing",
                                  p.conn[1], rsn_held, txn[0].name(), txn[1].rsn));
      return;
    end

    // the timer at the expected RSN, then the stale refusal
    timed.push_back(txn[1]);
    wait_errors(timed, deadline, ok);
    error_pdata(txn[1], t_error, errors);
    if (!ok || t_error + 2 < t_present + tmo) begin
      hrm_tb_log::error($sformatf("error PULL_DATA of %s at cycle %0d, presented at %0d, REG_TGT_TIMEOUT %0d cycles",
                                  txn[1].name(), t_error, t_present, tmo));
      return;
    end
    expected_rsn(p, rsn_timed);
    release_item(txn[1]);
    while (txn[2].deliveries < 2 && vif[0].cycle < t_error + bound) @(posedge vif[0].clk);
    t_done = txn[2].deliveries >= 2 ? txn[2].t_deliver : 0;
    expected_rsn(p, final_rsn);
    oos = nacks_sent(1, p, 3, t_error);
    hrm_tb_log::info($sformatf({"%s presented again at cycle %0d, %s delivered a third time at %0d with QUERY1 %06h; ",
                                "error PULL_DATA at %0d, QUERY1 %06h after it; %s delivered again at %0d, ",
                                "QUERY1 %06h; %0d NACK_OOS since the error"},
                               txn[1].name(), t_present, txn[0].name(), t_third, rsn_held, t_error, rsn_timed,
                               txn[2].name(), t_done, final_rsn, oos));
    if (!(rsn_timed inside {txn[2].rsn, seq_add(txn[2].rsn, 1)})) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: expected RSN %06h after the target timer answered %s at the expected RSN, expected %06h or %06h",
                                  p.conn[1], rsn_timed, txn[1].name(), txn[2].rsn, seq_add(txn[2].rsn, 1)));
    end
    if (t_done == 0 || final_rsn != seq_add(txn[2].rsn, 1)) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %s %sdelivered again within %0d cycles of the error PULL_DATA, expected RSN %06h, %0d NACK_OOS, expected %06h",
                                  p.conn[1], txn[2].name(), t_done == 0 ? "not " : "", bound, final_rsn, oos,
                                  seq_add(txn[2].rsn, 1)));
      return;
    end
    wait_done();
    quiesce();
    expect_outcome(txn, '{hrm_pkg::CPL_OK, hrm_pkg::CPL_REMOTE_ERR, hrm_pkg::CPL_OK}, '{3, 2, 2});
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Teardown with timed-out pulls recorded
  // ===========================================================================

  // The stimulus of t_tgt_timer_runs with TIMED_PULLS pulls, torn down at
  // both ends while r is still refused, so the timed-out pulls are still
  // recorded at B. With TEARDOWN_HELD the pulls are still at B's ULP, and
  // their answers come after the teardown. Every transaction completes
  // once: the pulls with CPL_REMOTE_ERR from the timer, the pushes with
  // CPL_CLOSED. The resources return to their reset levels, and the pair
  // set up again carries TXNS requests from both ends (interface sections
  // 9.10 and 9.12).
  task t_tgt_timer_teardown();
    int unsigned     pulls = hrm_tb_knob::get("TIMED_PULLS", 2);
    bit              held  = hrm_tb_knob::get("TEARDOWN_HELD", 0);
    longint unsigned push_key;
    int unsigned     status[$], times[$];
    bit              ok;
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    refused_runs(pulls, held, p, txn, push_key, ok);
    if (!ok) return;
    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    net[0].drop_psn[push_key] = 0;
    hrm_tb_log::info($sformatf("pair torn down at cycle %0d with %0d timed-out pulls from rsn %06h %s",
                               vif[0].cycle, pulls, txn[1].rsn,
                               held ? "still at the ULP" : "answered late"));
    if (held) begin
      for (int unsigned k = 1; k < txn.size(); k += 2) begin
        tgt[1].accept_next = 1;
        release_item(txn[k]);
        while (!txn[k].answered) @(posedge vif[1].clk);
      end
      foreach (txn[k]) release_item(txn[k]);
    end
    wait_done();
    quiesce();
    foreach (txn[k]) begin
      status.push_back(txn[k].is_pull ? hrm_pkg::CPL_REMOTE_ERR : hrm_pkg::CPL_CLOSED);
      times.push_back(1);
    end
    expect_outcome(txn, status, times);
    model.final_check();
    for (int unsigned e = 0; e < 2; e++) check_free(e);
    fork
      check_reclaim(0);
      check_reclaim(1);
    join

    renew_pairs();
    traffic(txns);
    quiesce();
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Late refusal of a pull beside its target timer
  // ===========================================================================

  // Ordered pull r and push r + 1 from A, both presented at B. B's ULP
  // answers r TRSP_RNR LATE_RNR_MARGIN cycles before REG_TGT_TIMEOUT after
  // its presentation (LATE_RNR_AFTER 0), or that long after REG_TGT_TIMEOUT
  // plus two timer ticks and the model's slack (LATE_RNR_AFTER 1). Before,
  // the refusal binds: no error PULL_DATA, r is delivered again and
  // completes with CPL_OK, and r + 1 is refused by the ordered-RNR rule,
  // delivered again and completes with CPL_OK. After, the refusal is stale
  // and binds nothing: one error PULL_DATA, r completes with
  // CPL_REMOTE_ERR after one delivery, and r + 1 is accepted at its first
  // delivery with no NACK (interface sections 5.4 and 9.10). The span
  // between the two is left out, because section 5.4 forbids a refusal
  // there.
  task t_tgt_timer_late_rnr();
    int unsigned     len    = hrm_tb_knob::get("LEN", 256);
    bit              late   = hrm_tb_knob::get("LATE_RNR_AFTER", 0);
    longint unsigned margin = hrm_tb_knob::get64("LATE_RNR_MARGIN", 300);
    longint unsigned tmo, ticks, deadline;
    longint unsigned t_present, at, t_rnr, t_error;
    int unsigned     errors, nack_rnr, oos;
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_tgt_item  it;
    ordered_pair(p);
    tmo      = ns_to_cycles(model.tgt_timeout_ns);
    ticks    = ns_to_cycles(longint'(2) << model.tick_shift) + 512;
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    kinds = '{1'b1, 1'b0};
    issue_kinds(p, kinds, len, txn);
    hold_delivery(txn[0], 1, deadline);
    while (txn[1].deliveries == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    t_present = txn[0].t_deliver_valid;
    at = late ? t_present + tmo + ticks + margin : t_present + tmo - margin;
    if (vif[1].cycle >= at) begin
      hrm_tb_log::error($sformatf("%s presented at cycle %0d, push delivered only at %0d, past the answer time %0d, the case proves nothing",
                                  txn[0].name(), t_present, vif[1].cycle, at));
      return;
    end
    tgt[1].rnr_next.push_back(1);
    it = held_item(1, txn[0]);
    if (it != null) it.due = at;
    while (!txn[0].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    if (!txn[0].answered || txn[0].t_answer > at + 20) begin
      hrm_tb_log::error($sformatf("%s answered %0d at cycle %0d, planned at %0d, the case proves nothing",
                                  txn[0].name(), txn[0].answered, txn[0].t_answer, at));
      return;
    end
    t_rnr = txn[0].t_answer;
    wait_done();
    quiesce();
    error_pdata(txn[0], t_error, errors);
    nack_rnr = nacks_sent(1, p, 1, 0, txn[1].rsn);
    oos      = nacks_sent(1, p, 3, 0);
    hrm_tb_log::info($sformatf({"%s presented at cycle %0d, TRSP_RNR taken at %0d (%0d cycles, REG_TGT_TIMEOUT %0d); ",
                                "%0d error PULL_DATA, first at %0d; %s: %0d NACK_RNR, %0d deliveries; %0d NACK_OOS"},
                               txn[0].name(), t_present, t_rnr, t_rnr - t_present, tmo,
                               errors, t_error, txn[1].name(), nack_rnr, txn[1].deliveries, oos));
    if (!late) begin
      if (errors != 0) begin
        hrm_tb_log::error($sformatf("%s: error PULL_DATA at cycle %0d after its TRSP_RNR at %0d, before REG_TGT_TIMEOUT",
                                    txn[0].name(), t_error, txn[0].t_answer));
      end
      if (nack_rnr == 0) hrm_tb_log::error($sformatf("no NACK_RNR for %s", txn[1].name()));
      expect_outcome(txn, '{hrm_pkg::CPL_OK, hrm_pkg::CPL_OK}, '{2, 2});
    end else begin
      if (errors != 1 || t_error + 2 < t_present + tmo || t_error > t_present + tmo + ticks) begin
        hrm_tb_log::error($sformatf("%s: %0d error PULL_DATA, first at cycle %0d, expected one within %0d cycles of REG_TGT_TIMEOUT after cycle %0d",
                                    txn[0].name(), errors, t_error, ticks, t_present));
      end
      if (nack_rnr != 0 || txn[1].rnr_count != 0) begin
        hrm_tb_log::error($sformatf("%s refused (%0d NACK_RNR, %0d RNR answers) after a stale TRSP_RNR of %s",
                                    txn[1].name(), nack_rnr, txn[1].rnr_count, txn[0].name()));
      end
      expect_outcome(txn, '{hrm_pkg::CPL_REMOTE_ERR, hrm_pkg::CPL_OK}, '{1, 1});
    end
    if (oos != 0) hrm_tb_log::error($sformatf("%0d NACK_OOS on a pair with no early request", oos));
    phase_checks(1'b1);
  endtask

endclass
