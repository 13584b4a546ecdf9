// =============================================================================
// hrm_tb_defects.svh : directed cases of single protocol rules
// =============================================================================

class hrm_tb_defects extends hrm_tb_rules;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // The n-th request that end e has issued, once it has been accepted
  task automatic accepted_txn(int unsigned e, int unsigned n, output hrm_tb_txn t);
    t = null;
    forever begin
      int unsigned seen;
      seen = 0;
      foreach (model.all[k]) begin
        if (model.all[k].ini_end != e || model.all[k].no_cpl) continue;
        if (seen == n && t == null) t = model.all[k];
        seen++;
      end
      if (t != null) break;
      @(posedge vif[0].clk);
    end
  endtask

  // PUSH_DATA or PULL_REQ from end src, stamped with its send time now
  function hrm_tb_pkt request_pkt(hrm_tb_pair p, int unsigned src, bit pull, int unsigned psn,
                                  int unsigned rsn, int unsigned handle, int unsigned len);
    hrm_tb_pkt pk = blank(src, 64 + (pull ? 0 : len));
    put_cid(pk, p, 1 - src);
    pk.b[4] = pull ? 8'h02 : 8'h01;
    pk.b[5] = {p.ordered, 3'b0, pull ? 2'd1 : 2'd0, 2'b0};
    put(pk, 9, 3, psn);
    put(pk, 13, 3, rsn);
    put(pk, 16, 8, vif[src].ts);
    put(pk, 24, 4, handle);
    put(pk, 28, 2, len);
    put(pk, 48, 4, handle);
    for (int unsigned b = 64; b < pk.b.size(); b++) pk.b[b] = 8'($urandom);
    return pk;
  endfunction

  // Item of the target ULP at end e that holds transaction t, null if none
  function hrm_tb_tgt_item held_item(int unsigned e, hrm_tb_txn t);
    foreach (tgt[e].items[k]) if (tgt[e].items[k].txn == t) return tgt[e].items[k];
    return null;
  endfunction

  // ===========================================================================
  // RNR floor on the push path
  // ===========================================================================

  // B's ULP answers one push TRSP_RNR with delay_us 0, 1 and 2 in turn,
  // then accepts it. Every NACK_RNR carries the larger of 1,000 x delay_us
  // and REG_RNR_MIN (interface section 9.1).
  task t_rnr_push_floor();
    longint unsigned floor_ns = hrm_tb_knob::get("REG_RNR_MIN", 1000);
    int unsigned     delays[$];
    int unsigned     nacks = 0;
    hrm_tb_pair      p;
    hrm_tb_txn       t;
    delays = '{0, 1, 2};
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p = pairs[0];
    net[1].keep = 1'b1;

    foreach (delays[k]) tgt[1].rnr_next.push_back(delays[k]);
    ini[0].plan_one(p, 1'b0, hrm_tb_knob::get("LEN", 256));
    accepted_txn(0, 0, t);
    wait_done();
    quiesce();

    foreach (net[1].kept[k]) begin
      hrm_tb_pkt       pk = net[1].kept[k];
      longint unsigned want;
      if (pk.ptype() != 8'h07 || pk.kind() != 1) continue;
      if (nacks >= delays.size()) begin
        hrm_tb_log::error($sformatf("end 1 sent NACK_RNR %0d at cycle %0d, the ULP refused %0d times",
                                    nacks + 1, pk.t_first, delays.size()));
        break;
      end
      want = 1000 * longint'(delays[nacks]);
      if (want < floor_ns) want = floor_ns;
      hrm_tb_log::info($sformatf("NACK_RNR %0d for delay_us %0d at cycle %0d: retry_ns %0d, expected %0d",
                                 nacks, delays[nacks], pk.t_first, pk.field(16, 4), want));
      if (pk.field(16, 4) != want) begin
        hrm_tb_log::error($sformatf("NACK_RNR for delay_us %0d carries retry_ns %0d, expected %0d with REG_RNR_MIN %0d",
                                    delays[nacks], pk.field(16, 4), want, floor_ns));
      end
      nacks++;
    end
    if (nacks != delays.size()) begin
      hrm_tb_log::error($sformatf("end 1 sent %0d NACK_RNR for %0d RNR answers", nacks, delays.size()));
    end
    if (t.deliveries != delays.size() + 1 || !t.done || t.status != hrm_pkg::CPL_OK) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries, done %0d status %0d, expected %0d deliveries and CPL_OK",
                                  t.name(), t.deliveries, t.done, t.status, delays.size() + 1));
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Target timer of a re-delivered pull
  // ===========================================================================

  // B's ULP answers a pull TRSP_RNR with RNR_US, then B's tgt_req_ready is
  // held low for HOLD_CYCLES while three pushes arrive, so the pull delivered
  // again waits behind them. Once it is presented the ULP holds it past
  // REG_TGT_TIMEOUT. The target timer runs from that presentation (interface
  // section 9.10), so the error PULL_DATA leaves no earlier than the timeout
  // after it.
  task t_tgt_timer_redelivery();
    longint unsigned tmo    = ns_to_cycles(hrm_tb_knob::get("REG_TGT_TIMEOUT", 1000000));
    longint unsigned hold   = hrm_tb_knob::get64("HOLD_CYCLES", 12000);
    int unsigned     rnr_us = hrm_tb_knob::get("RNR_US", 2);
    int unsigned     len    = hrm_tb_knob::get("LEN", 256);
    longint unsigned late   = model.timer_slack() + 1000;
    longint unsigned t_rnr, t_release, t_present, t_error;
    int unsigned     scanned = 0;
    int unsigned     errors_seen = 0;
    hrm_tb_pair      p;
    hrm_tb_txn       pull;
    hrm_tb_tgt_item  it;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p = pairs[0];
    net[1].keep = 1'b1;

    // the pull, refused once; the pushes queue while the port is held
    tgt[1].rnr_next.push_back(rnr_us);
    ini[0].plan_one(p, 1'b1, len);
    accepted_txn(0, 0, pull);
    while (pull.deliveries == 0) @(posedge vif[0].clk);
    tgt[1].hold_from  = vif[1].cycle;
    tgt[1].hold_until = 64'hFFFF_FFFF_FFFF_FFFF;
    for (int unsigned k = 0; k < 3; k++) ini[0].plan_one(p, 1'b0, len);
    while (!pull.answered) @(posedge vif[0].clk);
    t_rnr     = vif[1].cycle;
    t_release = t_rnr + hold;
    t_present = 0;
    t_error   = 0;

    // watch the port and B's PULL_DATA until the timer must have fired
    while (t_present == 0 || vif[1].cycle < t_present + tmo + late) begin
      @(posedge vif[1].clk);
      if (vif[1].cycle == t_release) tgt[1].hold_until = vif[1].cycle;
      if (t_present == 0 && pull.deliveries == 2) begin
        t_present = pull.t_deliver_valid;
        it = held_item(1, pull);
        if (it != null) it.due = t_present + tmo + late + 2000;
      end
      while (scanned < net[1].kept.size()) begin
        hrm_tb_pkt pk = net[1].kept[scanned];
        scanned++;
        if (pk.ptype() != 8'h03 || !pk.f_error() || pk.rsn() != pull.rsn) continue;
        errors_seen++;
        if (t_error == 0) t_error = pk.t_first;
        if (t_present == 0) begin
          hrm_tb_log::error($sformatf("error PULL_DATA (kind %0d code %0d) for %s left at cycle %0d, %0d cycles after its TRSP_RNR, while the pull delivered again had not been presented",
                                      pk.kind(), pk.code(), pull.name(), pk.t_first, pk.t_first - t_rnr));
        end else if (pk.t_first + 2 < t_present + tmo) begin
          hrm_tb_log::error($sformatf("error PULL_DATA for %s left at cycle %0d, %0d cycles after the pull was presented again at %0d, REG_TGT_TIMEOUT is %0d cycles",
                                      pull.name(), pk.t_first, pk.t_first - t_present, t_present, tmo));
        end
      end
      if (vif[1].cycle > t_release + 4 * tmo) break;
    end
    hrm_tb_log::info($sformatf("%s: TRSP_RNR at cycle %0d, port released at %0d, presented again at %0d, error PULL_DATA at %0d",
                               pull.name(), t_rnr, t_release, t_present, t_error));
    if (t_present == 0) begin
      hrm_tb_log::error($sformatf("%s never presented again after its TRSP_RNR", pull.name()));
    end else if (t_present < t_release) begin
      hrm_tb_log::error($sformatf("%s presented again at cycle %0d, before the pushes ahead of it were taken, the case proves nothing",
                                  pull.name(), t_present));
    end
    if (t_present != 0 && errors_seen == 0) begin
      hrm_tb_log::error($sformatf("no error PULL_DATA for %s within %0d cycles of REG_TGT_TIMEOUT after it was presented again",
                                  pull.name(), late));
    end
    if (errors_seen > 1) hrm_tb_log::error($sformatf("%0d error PULL_DATA for %s", errors_seen, pull.name()));
    wait_done();
    quiesce();
    if (!pull.done || pull.status != hrm_pkg::CPL_REMOTE_ERR) begin
      hrm_tb_log::error($sformatf("%s: done %0d status %0d, expected CPL_REMOTE_ERR from the target timer",
                                  pull.name(), pull.done, pull.status));
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Stale RNR answer on an ordered connection
  // ===========================================================================

  // Ordered pull r and push r + 1 from A. B's ULP holds the pull past
  // REG_TGT_TIMEOUT (TGT_PULL_EXTRA), so the target timer answers it, and
  // then answers r TRSP_RNR, which is stale (interface section 5.1), and
  // r + 1 TRSP_RNR by the ordered-RNR rule. The stale answer is dropped, the
  // push is sent again after its NACK_RNR and delivered once more.
  task t_order_stale_rnr();
    int unsigned     len = hrm_tb_knob::get("LEN", 256);
    longint unsigned t_error = 0;
    longint unsigned t_nack = 0;
    hrm_tb_pair      p;
    hrm_tb_txn       pull, push;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    net[1].keep = 1'b1;

    tgt[1].rnr_next.push_back(1);
    tgt[1].rnr_next.push_back(1);
    ini[0].plan_one(p, 1'b1, len);
    accepted_txn(0, 0, pull);
    ini[0].plan_one(p, 1'b0, len);
    accepted_txn(0, 1, push);
    wait_done();
    quiesce();

    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() == 8'h03 && pk.f_error() && pk.rsn() == pull.rsn && t_error == 0) t_error = pk.t_first;
      if (pk.ptype() == 8'h07 && pk.kind() == 1 && pk.rsn() == push.rsn && t_nack == 0) t_nack = pk.t_first;
    end
    hrm_tb_log::info($sformatf("%s: error PULL_DATA at cycle %0d, stale TRSP_RNR at %0d; %s: NACK_RNR at %0d, %0d deliveries",
                               pull.name(), t_error, pull.t_answer, push.name(), t_nack, push.deliveries));
    if (t_error == 0 || pull.t_answer <= t_error) begin
      hrm_tb_log::error($sformatf("%s answered at cycle %0d, not after its error PULL_DATA, the case proves nothing",
                                  pull.name(), pull.t_answer));
    end
    if (pull.deliveries != 1 || pull.status != hrm_pkg::CPL_REMOTE_ERR) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries, status %0d, expected one delivery and CPL_REMOTE_ERR",
                                  pull.name(), pull.deliveries, pull.status));
    end
    if (t_nack == 0) hrm_tb_log::error($sformatf("no NACK_RNR for %s", push.name()));
    if (push.deliveries != 2 || push.rnr_count != 1 || push.status != hrm_pkg::CPL_OK) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries after %0d RNR answers, status %0d, expected a second delivery and CPL_OK",
                                  push.name(), push.deliveries, push.rnr_count, push.status));
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Target timer beside a refusal on an ordered connection
  // ===========================================================================

  // A sends push r, pull r + 1 and push r + 2 on an ordered pair, and all
  // three are presented at B. B's ULP answers r TRSP_RNR (1 us) and holds
  // r + 1 until the target timer has answered it and A has taken the error
  // PULL_DATA.
  // The ULP then answers r + 1 late (TRSP_ACCEPT, or TRSP_RNR with
  // late_rnr) and r + 2 TRSP_RNR by the ordered-RNR rule. The link drops
  // A's copies of r until that last answer, so r arrives again only after
  // it. Because the block answered r + 1 itself, the expected RSN passes it
  // once r is accepted, and r + 2 sent again is delivered (interface
  // sections 5.4, 9.3 and 9.10). The expected RSN must pass r + 2 within
  // REFUSED_BOUND cycles of the second delivery of r.
  task t_tgt_timer_refused(bit late_rnr);
    int unsigned     len   = hrm_tb_knob::get("LEN", 256);
    longint unsigned bound = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned limit = hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    longint unsigned deadline, t_error, t_late, t_r2_rnr, t_again, t_r2_again;
    longint unsigned push_key;
    int unsigned     oos_rsn[$];
    int unsigned     nack_rnr_r, nack_rnr_r2;
    bit [31:0]       q[5];
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       push_r, pull, push_r2;
    hrm_tb_tgt_item  it;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
    push_key = mon.key(0, p, 0, p.tx_data_psn[0]);
    deadline = vif[0].cycle + limit;

    // r, r + 1 and r + 2 in RSN order
    tgt[1].rnr_next.push_back(1);
    kinds = '{1'b0, 1'b1, 1'b0};
    foreach (kinds[k]) begin
      int unsigned taken = ini[0].accepted;
      ini[0].plan_one(p, kinds[k], len);
      while (ini[0].accepted == taken) @(posedge vif[0].clk);
    end
    accepted_txn(0, 0, push_r);
    accepted_txn(0, 1, pull);
    accepted_txn(0, 2, push_r2);

    // hold r until r + 2 is presented, and r + 1 until the timer answers it
    while (push_r.deliveries == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    it = held_item(1, push_r);
    if (it != null) it.due = 64'hFFFF_FFFF_FFFF_FFFF;
    net[0].drop_psn[push_key] = 1 << 20;
    while (pull.deliveries == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    it = held_item(1, pull);
    if (it != null) it.due = 64'hFFFF_FFFF_FFFF_FFFF;
    while (push_r2.deliveries == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    it = held_item(1, push_r);
    if (it != null) it.due = vif[1].cycle;
    if (push_r.deliveries != 1 || pull.deliveries != 1 || push_r2.deliveries != 1 || push_r.answered) begin
      hrm_tb_log::error($sformatf("r, r + 1 and r + 2 were not all presented at B before r was answered (%0d %0d %0d deliveries)",
                                  push_r.deliveries, pull.deliveries, push_r2.deliveries));
      return;
    end

    // error PULL_DATA of r + 1, acknowledged, then the late answers
    t_error = 0;
    while (t_error == 0 && vif[0].cycle < deadline) begin
      @(posedge vif[0].clk);
      foreach (net[1].kept[k]) begin
        hrm_tb_pkt pk = net[1].kept[k];
        if (pk.ptype() == 8'h03 && pk.f_error() && pk.rsn() == pull.rsn) begin
          t_error = pk.t_first;
          if (pk.kind() != 0 || pk.code() != 2) begin
            hrm_tb_log::error($sformatf("error PULL_DATA of %s carries kind %0d code %0d, expected kind 0 code 2",
                                        pull.name(), pk.kind(), pk.code()));
          end
        end
      end
    end
    while (vif[0].cycle < t_error + 4 * net[0].delay + 1000) @(posedge vif[0].clk);
    if (!late_rnr) tgt[1].accept_next = 1;
    it = held_item(1, pull);
    if (it != null) it.due = vif[1].cycle;
    while (!pull.answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
    t_late = pull.t_answer;
    while (!push_r2.answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
    t_r2_rnr = push_r2.t_answer;
    net[0].drop_psn[push_key] = 0;
    if (t_error == 0 || !pull.answered || !push_r2.answered) begin
      hrm_tb_log::error($sformatf("%s: error PULL_DATA at cycle %0d, answered %0d; %s answered %0d, the case proves nothing",
                                  pull.name(), t_error, pull.answered, push_r2.name(), push_r2.answered));
      return;
    end

    // r sent again and accepted, then r + 2 delivered again within the bound
    while (push_r.deliveries < 2 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    t_again = push_r.t_deliver;
    t_r2_again = 0;
    while (push_r.deliveries >= 2 && vif[0].cycle < t_again + bound) begin
      @(posedge vif[0].clk);
      if (t_r2_again == 0 && push_r2.deliveries >= 2) t_r2_again = push_r2.t_deliver;
      if (push_r.done && pull.done && push_r2.done) break;
    end
    regs[1].query(p.conn[1], q);
    nack_rnr_r  = 0;
    nack_rnr_r2 = 0;
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h07 || pk.dst_index() != p.conn[0]) continue;
      if (pk.kind() == 1 && pk.rsn() == push_r.rsn) nack_rnr_r++;
      if (pk.kind() == 1 && pk.rsn() == push_r2.rsn) nack_rnr_r2++;
      if (pk.kind() == 3 && pk.t_first > t_again) oos_rsn.push_back(pk.rsn());
    end
    hrm_tb_log::info($sformatf({"%s: error PULL_DATA at cycle %0d, late %s at %0d; %s TRSP_RNR at %0d; ",
                                "%s delivered again at %0d, %s delivered again at %0d; ",
                                "%0d NACK_RNR for r, %0d for r + 2, %0d NACK_OOS since; QUERY1 %06h"},
                               pull.name(), t_error, late_rnr ? "TRSP_RNR" : "TRSP_ACCEPT", t_late,
                               push_r2.name(), t_r2_rnr, push_r.name(), t_again, push_r2.name(), t_r2_again,
                               nack_rnr_r, nack_rnr_r2, oos_rsn.size(), q[1][23:0]));
    if (nack_rnr_r == 0 || nack_rnr_r2 == 0 || t_late <= t_error || t_r2_rnr <= t_error) begin
      hrm_tb_log::error("the refusals of r and r + 2 or the late answer of r + 1 did not happen as planned, the case proves nothing");
    end
    if (push_r.deliveries < 2) begin
      hrm_tb_log::error($sformatf("%s not delivered again within %0d cycles of the answer to r + 2",
                                  push_r.name(), limit));
      return;
    end
    if (t_again <= t_r2_rnr) begin
      hrm_tb_log::error($sformatf("%s delivered again at cycle %0d, before the answer to r + 2 at %0d, the case proves nothing",
                                  push_r.name(), t_again, t_r2_rnr));
    end
    if (q[1][23:0] != seq_add(push_r2.rsn, 1) || t_r2_again == 0) begin
      hrm_tb_log::error($sformatf({"end 1 conn %0d: expected RSN %06h %0d cycles after %s was accepted again, ",
                                   "%s %sdelivered again, %0d NACK_OOS since (first names %06h), expected RSN %06h"},
                                  p.conn[1], q[1][23:0], bound, push_r.name(), push_r2.name(),
                                  t_r2_again == 0 ? "not " : "", oos_rsn.size(),
                                  oos_rsn.size() > 0 ? oos_rsn[0] : 0, seq_add(push_r2.rsn, 1)));
      return;
    end
    wait_done();
    quiesce();
    if (push_r.status != hrm_pkg::CPL_OK || push_r.deliveries != 2) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries, status %0d, expected two deliveries and CPL_OK",
                                  push_r.name(), push_r.deliveries, push_r.status));
    end
    if (pull.status != hrm_pkg::CPL_REMOTE_ERR || pull.deliveries != 1) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries, status %0d, expected one delivery and CPL_REMOTE_ERR",
                                  pull.name(), pull.deliveries, pull.status));
    end
    if (push_r2.status != hrm_pkg::CPL_OK || push_r2.deliveries != 2) begin
      hrm_tb_log::error($sformatf("%s: %0d deliveries, status %0d, expected two deliveries and CPL_OK",
                                  push_r2.name(), push_r2.deliveries, push_r2.status));
    end
    phase_checks(1'b1);
  endtask

  // A sends push r, pull r + 1, push r + 2, pull r + 3 and push r + 4 on an
  // ordered pair, and all five are presented at B. B's ULP answers r
  // TRSP_RNR (1 us) and holds both pulls until the target timer has answered
  // them and A has taken both error PULL_DATA. The pulls are then accepted
  // late, and r + 2 and r + 4 are answered TRSP_RNR by the ordered-RNR rule.
  // The two timed-out pulls are separated by a refused push, so their RSNs
  // cannot form one run of fills. Once r is accepted again the expected RSN
  // must pass r + 1 and r + 3, and r + 2 and r + 4 sent again are delivered
  // (interface sections 9.3 and 9.10).
  task t_tgt_timer_two_runs();
    int unsigned     len   = hrm_tb_knob::get("LEN", 256);
    longint unsigned bound = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned limit = hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    longint unsigned deadline, t_error[2], t_again, t_end_again;
    longint unsigned push_key;
    int unsigned     oos_rsn[$];
    bit [31:0]       q[5];
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[5];
    hrm_tb_tgt_item  it;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    net[0].keep = 1'b1;
    net[1].keep = 1'b1;
    push_key = mon.key(0, p, 0, p.tx_data_psn[0]);
    deadline = vif[0].cycle + limit;

    // r to r + 4 in RSN order
    tgt[1].rnr_next.push_back(1);
    kinds = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0};
    foreach (kinds[k]) begin
      int unsigned taken = ini[0].accepted;
      ini[0].plan_one(p, kinds[k], len);
      while (ini[0].accepted == taken) @(posedge vif[0].clk);
    end
    foreach (txn[k]) accepted_txn(0, k, txn[k]);

    // hold r until r + 4 is presented, and both pulls until the timer
    while (txn[0].deliveries == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    it = held_item(1, txn[0]);
    if (it != null) it.due = 64'hFFFF_FFFF_FFFF_FFFF;
    net[0].drop_psn[push_key] = 1 << 20;
    for (int unsigned k = 1; k < 5; k++) begin
      while (txn[k].deliveries == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
      if (txn[k].is_pull) begin
        it = held_item(1, txn[k]);
        if (it != null) it.due = 64'hFFFF_FFFF_FFFF_FFFF;
      end
    end
    it = held_item(1, txn[0]);
    if (it != null) it.due = vif[1].cycle;
    foreach (txn[k]) begin
      if (txn[k].deliveries != 1 || txn[k].answered) begin
        hrm_tb_log::error($sformatf("%s: %0d deliveries, answered %0d before r was answered, expected one delivery",
                                    txn[k].name(), txn[k].deliveries, txn[k].answered));
        return;
      end
    end

    // both error PULL_DATA, acknowledged
    t_error = '{0, 0};
    while ((t_error[0] == 0 || t_error[1] == 0) && vif[0].cycle < deadline) begin
      @(posedge vif[0].clk);
      foreach (net[1].kept[k]) begin
        hrm_tb_pkt pk = net[1].kept[k];
        if (pk.ptype() != 8'h03 || !pk.f_error()) continue;
        for (int unsigned j = 0; j < 2; j++) begin
          if (pk.rsn() != txn[2 * j + 1].rsn || t_error[j] != 0) continue;
          t_error[j] = pk.t_first;
          if (pk.kind() != 0 || pk.code() != 2) begin
            hrm_tb_log::error($sformatf("error PULL_DATA of %s carries kind %0d code %0d, expected kind 0 code 2",
                                        txn[2 * j + 1].name(), pk.kind(), pk.code()));
          end
        end
      end
    end
    if (t_error[0] == 0 || t_error[1] == 0) begin
      hrm_tb_log::error($sformatf("error PULL_DATA at cycles %0d and %0d, the case proves nothing",
                                  t_error[0], t_error[1]));
      return;
    end
    while (vif[0].cycle < t_error[1] + 4 * net[0].delay + 1000) @(posedge vif[0].clk);

    // late answers in delivery order
    for (int unsigned j = 1; j < 5; j += 2) begin
      tgt[1].accept_next = 1;
      it = held_item(1, txn[j]);
      if (it != null) it.due = vif[1].cycle;
      while (!txn[j + 1].answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
    end
    net[0].drop_psn[push_key] = 0;
    for (int unsigned k = 1; k < 5; k++) begin
      if (!txn[k].answered || txn[k].t_answer <= t_error[1]) begin
        hrm_tb_log::error($sformatf("%s answered %0d at cycle %0d, expected after the error PULL_DATA at %0d, the case proves nothing",
                                    txn[k].name(), txn[k].answered, txn[k].t_answer, t_error[1]));
        return;
      end
    end

    // r accepted again, then r + 2 and r + 4 delivered again within the bound
    while (txn[0].deliveries < 2 && vif[0].cycle < deadline) @(posedge vif[0].clk);
    if (txn[0].deliveries < 2) begin
      hrm_tb_log::error($sformatf("%s not delivered again within %0d cycles", txn[0].name(), limit));
      return;
    end
    t_again = txn[0].t_deliver;
    t_end_again = 0;
    while (vif[0].cycle < t_again + bound) begin
      @(posedge vif[0].clk);
      if (t_end_again == 0 && txn[4].deliveries >= 2) t_end_again = txn[4].t_deliver;
      if (txn[0].done && txn[2].done && txn[4].done) break;
    end
    regs[1].query(p.conn[1], q);
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() == 8'h07 && pk.dst_index() == p.conn[0] && pk.kind() == 3 && pk.t_first > t_again)
        oos_rsn.push_back(pk.rsn());
    end
    hrm_tb_log::info($sformatf({"error PULL_DATA at cycles %0d and %0d; %s delivered again at %0d, ",
                                "%s and %s delivered %0d and %0d times; %0d NACK_OOS since; QUERY1 %06h"},
                               t_error[0], t_error[1], txn[0].name(), t_again, txn[2].name(),
                               txn[4].name(), txn[2].deliveries, txn[4].deliveries, oos_rsn.size(),
                               q[1][23:0]));
    if (q[1][23:0] != seq_add(txn[4].rsn, 1) || t_end_again == 0) begin
      hrm_tb_log::error($sformatf({"end 1 conn %0d: expected RSN %06h %0d cycles after %s was accepted again, ",
                                   "%s %sdelivered again, %0d NACK_OOS since (first names %06h), expected RSN %06h"},
                                  p.conn[1], q[1][23:0], bound, txn[0].name(), txn[4].name(),
                                  t_end_again == 0 ? "not " : "", oos_rsn.size(),
                                  oos_rsn.size() > 0 ? oos_rsn[0] : 0, seq_add(txn[4].rsn, 1)));
      return;
    end
    wait_done();
    quiesce();
    foreach (txn[k]) begin
      int unsigned want = txn[k].is_pull ? hrm_pkg::CPL_REMOTE_ERR : hrm_pkg::CPL_OK;
      int unsigned times = txn[k].is_pull ? 1 : 2;
      if (txn[k].status != want || txn[k].deliveries != times) begin
        hrm_tb_log::error($sformatf("%s: %0d deliveries, status %0d, expected %0d and status %0d",
                                    txn[k].name(), txn[k].deliveries, txn[k].status, times, want));
      end
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Receive side at the retry limit
  // ===========================================================================

  // A's push and pull are never acknowledged, so A reaches REG_RETRY_LIMIT.
  // Both sides then read CONN_ERROR, and a PUSH_DATA from the peer is
  // dropped and counted in ST_STALE_DROP, with nothing delivered or sent
  // (interface sections 9.11 and 7.10).
  task t_retry_limit_rx();
    int unsigned     len   = hrm_tb_knob::get("LEN", 256);
    longint unsigned quiet = hrm_tb_knob::get64("RX_QUIET", 3000);
    longint unsigned stale0, stale1, rx0, rx1, sent0;
    int unsigned     delivered0;
    bit [31:0]       q[5];
    bit [127:0]      hdr = {$urandom, $urandom, $urandom, $urandom};
    hrm_tb_pair      p;
    hrm_tb_txn       push, pull;
    hrm_tb_txn       open[$];
    hrm_tb_pkt       pk;
    bit              presented = 1'b0;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p = pairs[0];
    net[0].cut = 1'b1;

    ini[0].plan_one(p, 1'b0, len);
    ini[0].plan_one(p, 1'b1, len);
    accepted_txn(0, 0, push);
    accepted_txn(0, 1, pull);
    expect_retry_limit(0, open);
    wait_done();
    check_retry_limit(0, open);

    regs[0].query(p.conn[0], q);
    hrm_tb_log::info($sformatf("end 0 conn %0d after the retry limit: tx_state %0d rx_state %0d (query0 %h)",
                               p.conn[0], q[0][1:0], q[0][3:2], q[0]));
    if (q[0][1:0] != hrm_pkg::CONN_ERROR || q[0][3:2] != hrm_pkg::CONN_ERROR) begin
      hrm_tb_log::error($sformatf("end 0 conn %0d: tx_state %0d rx_state %0d after the retry limit, expected %0d on both sides",
                                  p.conn[0], q[0][1:0], q[0][3:2], hrm_pkg::CONN_ERROR));
    end

    // a push from the peer at its expected PSN and RSN
    regs[0].read_stat(hrm_pkg::ST_STALE_DROP, stale0);
    regs[0].read_stat(hrm_pkg::ST_RX_PKTS, rx0);
    sent0      = net[0].pkts_sent;
    delivered0 = model.delivered[0];
    pk = request_pkt(p, 1, 1'b0, p.tx_data_psn[1], p.tx_rsn[1], 1, 0);
    for (int unsigned b = 0; b < 16; b++) pk.b[32 + b] = hdr >> (120 - 8 * b);
    void'(model.on_inject(1, p, 32'h8000_0000, hdr, p.tx_rsn[1]));
    net[1].inject.push_back(pk);
    for (longint unsigned n = 0; n < quiet; n++) begin
      @(posedge vif[0].clk);
      if (vif[0].tgt_req_valid && !presented) begin
        presented = 1'b1;
        hrm_tb_log::error($sformatf("end 0 presented a request on tgt_req at cycle %0d, from a PUSH_DATA on a connection in the error state",
                                    vif[0].cycle));
      end
    end
    regs[0].read_stat(hrm_pkg::ST_STALE_DROP, stale1);
    regs[0].read_stat(hrm_pkg::ST_RX_PKTS, rx1);
    hrm_tb_log::info($sformatf("PUSH_DATA to end 0 in the error state: ST_RX_PKTS +%0d, ST_STALE_DROP +%0d, %0d packets sent, %0d deliveries",
                               rx1 - rx0, stale1 - stale0, net[0].pkts_sent - sent0,
                               model.delivered[0] - delivered0));
    if (rx1 - rx0 != 1) hrm_tb_log::error($sformatf("end 0: ST_RX_PKTS +%0d for one packet", rx1 - rx0));
    if (stale1 - stale0 != 1) begin
      hrm_tb_log::error($sformatf("end 0: ST_STALE_DROP +%0d for a PUSH_DATA on a connection in the error state, expected +1",
                                  stale1 - stale0));
    end
    if (net[0].pkts_sent != sent0) begin
      hrm_tb_log::error($sformatf("end 0 sent %0d packets in the error state", net[0].pkts_sent - sent0));
    end
    if (model.delivered[0] != delivered0) begin
      hrm_tb_log::error("end 0 delivered a PUSH_DATA received in the error state");
    end

    teardown_pair(0, p);
    teardown_pair(1, p);
    wait_done();
    check_free(0);
  endtask

  // ===========================================================================
  // Early requests outside the RNR block
  // ===========================================================================

  // The testbench plays A on an ordered connection and writes EARLY pushes
  // whose RSNs lie after B's expected RSN, with no RNR block. Each counts in
  // ST_WIN_DROP and none in ST_ADMIT_REFUSE (interface section 7.10), and
  // one NACK_OOS names the expected RSN.
  task t_oos_win_drop();
    int unsigned     count = hrm_tb_knob::get("EARLY", 5);
    longint unsigned win0, win1, refuse0, refuse1, rx0, rx1;
    int unsigned     oos = 0;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];
    mon.enabled      = 1'b0;
    net[1].sink_only = 1'b1;
    net[1].keep      = 1'b1;

    regs[1].read_stat(hrm_pkg::ST_WIN_DROP, win0);
    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse0);
    regs[1].read_stat(hrm_pkg::ST_RX_PKTS, rx0);
    for (int unsigned k = 0; k < count; k++) begin
      net[0].inject.push_back(request_pkt(p, 0, 1'b0, seq_add(p.tx_data_psn[0], k),
                                          seq_add(p.tx_rsn[0], k + 1), k, 0));
    end
    while (net[0].in_flight() > 0) @(posedge vif[0].clk);
    repeat (2000) @(posedge vif[0].clk);

    regs[1].read_stat(hrm_pkg::ST_WIN_DROP, win1);
    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse1);
    regs[1].read_stat(hrm_pkg::ST_RX_PKTS, rx1);
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h07 || pk.kind() != 3) continue;
      oos++;
      if (pk.rsn() != p.tx_rsn[0]) begin
        hrm_tb_log::error($sformatf("NACK_OOS names rsn %06h, the expected RSN is %06h", pk.rsn(), p.tx_rsn[0]));
      end
    end
    hrm_tb_log::info($sformatf("%0d early pushes: ST_RX_PKTS +%0d, ST_WIN_DROP +%0d, ST_ADMIT_REFUSE +%0d, %0d NACK_OOS",
                               count, rx1 - rx0, win1 - win0, refuse1 - refuse0, oos));
    if (win1 - win0 != count || refuse1 - refuse0 != 0) begin
      hrm_tb_log::error($sformatf("end 1: ST_WIN_DROP +%0d and ST_ADMIT_REFUSE +%0d for %0d requests ahead of the expected RSN outside the RNR block, expected +%0d and +0",
                                  win1 - win0, refuse1 - refuse0, count, count));
    end
    if (rx1 - rx0 != count) hrm_tb_log::error($sformatf("end 1: ST_RX_PKTS +%0d for %0d packets", rx1 - rx0, count));
    if (oos != 1) begin
      hrm_tb_log::error($sformatf("end 1 sent %0d NACK_OOS within REG_OOS_IVL, expected one", oos));
    end
  endtask

  // ===========================================================================
  // Receive port while admission refuses
  // ===========================================================================

  // The testbench plays A and writes PKTS packets back to back onto B's
  // receive port, a PUSH_DATA followed by seven PULL_REQs in turn (a third
  // of the pushes up to MTU - 64 bytes, the rest under 64), while B's
  // tgt_req_ready and ini_pdata_ready stay low, so admission refuses. A run
  // of PULL_REQs arrives at the header rate itself, so any further wait of
  // the parser shows on rx_tready. No ACK or NACK reaches B, so rx_tready may
  // fall only to keep first beats two cycles apart (interface section 11).
  task t_admit_refuse_stall();
    int unsigned     npkt = hrm_tb_knob::get("PKTS", 300);
    longint unsigned refuse0, refuse1;
    longint unsigned last_first = 0;
    longint unsigned first_stall = 0;
    int unsigned     stalls = 0;
    int unsigned     pushes = 0;
    int unsigned     pulls = 0;
    bit              at_start = 1'b1;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    pairs[0].ordered  = 1'b0;
    pairs[0].data_win = hrm_tb_base_pkg::DATA_WIN;
    pairs[0].req_win  = hrm_tb_base_pkg::REQ_WIN;
    setup_all();
    p = pairs[0];
    mon.enabled       = 1'b0;
    net[1].sink_only  = 1'b1;
    tgt[1].hold_from  = 0;
    tgt[1].hold_until = 64'hFFFF_FFFF_FFFF_FFFF;
    repeat (100) @(posedge vif[0].clk);

    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse0);
    for (int unsigned k = 0; k < npkt; k++) begin
      bit pull = (k % 8 != 0);
      int unsigned len = 256;
      if (!pull) len = (pushes % 3 == 0) ? hrm_tb_base_pkg::MAX_PAYLOAD - (k * 97) % 1024 : (k * 7) % 64;
      net[0].inject.push_back(request_pkt(p, 0, pull,
                                          pull ? seq_add(p.tx_req_psn[0], pulls % p.req_win) :
                                                 seq_add(p.tx_data_psn[0], pushes % p.data_win),
                                          seq_add(p.tx_rsn[0], k), k % hrm_tb_base_pkg::POOL, len));
      if (pull) pulls++;
      else pushes++;
    end

    while (net[0].in_flight() > 0) begin
      @(posedge vif[1].clk);
      if (vif[1].rx_tvalid && vif[1].rx_tready) begin
        if (at_start) last_first = vif[1].cycle;
        at_start = vif[1].rx_tlast;
      end else if (vif[1].rx_tvalid && !(at_start && vif[1].cycle < last_first + 2)) begin
        if (stalls == 0) first_stall = vif[1].cycle;
        stalls++;
      end
    end
    repeat (2000) @(posedge vif[1].clk);
    regs[1].read_stat(hrm_pkg::ST_ADMIT_REFUSE, refuse1);
    hrm_tb_log::info($sformatf("%0d pushes and %0d PULL_REQs back to back: %0d admission refusals, rx_tready low beyond the header rate in %0d cycles",
                               pushes, pulls, refuse1 - refuse0, stalls));
    if (refuse1 == refuse0) hrm_tb_log::error("no admission refusal, the case proves nothing");
    if (stalls > 0) begin
      hrm_tb_log::error($sformatf("end 1: rx_tready low beyond the header rate in %0d cycles, first at cycle %0d, while admission refused with no ACK or NACK arriving",
                                  stalls, first_stall));
    end
  endtask

  // ===========================================================================
  // Request streams while REG_CTRL.enable is 0
  // ===========================================================================

  // With enable at 0 both initiator streams hold ready low for HOLD_CYCLES
  // while a push and a pull wait (interface sections 11 and 12.3). Once
  // enable is 1 again both complete.
  task t_enable_holds_requests();
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 2000);
    int unsigned     len  = hrm_tb_knob::get("LEN", 256);
    longint unsigned push_high = 0;
    longint unsigned pull_high = 0;
    longint unsigned push_valid = 0;
    longint unsigned pull_valid = 0;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    regs[0].write(hrm_pkg::REG_CTRL, 0);
    regs[0].expect_read(hrm_pkg::REG_CTRL, 0);
    ini[0].plan_one(p, 1'b0, len);
    ini[0].plan_one(p, 1'b1, len);
    for (longint unsigned n = 0; n < hold; n++) begin
      @(posedge vif[0].clk);
      if (vif[0].ini_push_valid) push_valid++;
      if (vif[0].ini_pull_valid) pull_valid++;
      if (vif[0].ini_push_ready && push_high == 0) push_high = vif[0].cycle;
      if (vif[0].ini_pull_ready && pull_high == 0) pull_high = vif[0].cycle;
    end
    hrm_tb_log::info($sformatf("REG_CTRL.enable 0 for %0d cycles: push valid %0d cycles, pull valid %0d, %0d requests accepted",
                               hold, push_valid, pull_valid, model.all.size()));
    if (push_valid == 0 || pull_valid == 0) begin
      hrm_tb_log::error("the push and the pull were not both presented, the case proves nothing");
    end
    if (push_high != 0 || pull_high != 0) begin
      hrm_tb_log::error($sformatf("end 0: ini_push_ready high at cycle %0d and ini_pull_ready at %0d (0 for never) with REG_CTRL.enable 0",
                                  push_high, pull_high));
    end

    regs[0].write(hrm_pkg::REG_CTRL, 1);
    wait_done();
    quiesce();
    foreach (model.all[k]) begin
      if (!model.all[k].done || model.all[k].status != hrm_pkg::CPL_OK) begin
        hrm_tb_log::error($sformatf("%s: done %0d status %0d after enable returned to 1",
                                    model.all[k].name(), model.all[k].done, model.all[k].status));
      end
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Request streams at REG_RESERVE
  // ===========================================================================

  // A's peer is silent. Pulls are presented until the pull stream stalls at
  // REG_PULL_CAP, then pushes until the push stream stalls. Free descriptors
  // are then at REG_RESERVE, so POOL - REG_RESERVE - REG_PULL_CAP pushes are
  // accepted (interface section 11). With RESERVE_LOW, REG_RESERVE is
  // lowered to that value once admission holds its descriptors for
  // PULL_REQs, which still count as free.
  task t_reserve_stall();
    int unsigned     reserve = hrm_tb_knob::get("REG_RESERVE", hrm_tb_base_pkg::POOL / 8);
    int unsigned     low     = hrm_tb_knob::get("RESERVE_LOW", 0);
    int unsigned     cap     = hrm_tb_knob::get("REG_PULL_CAP", hrm_tb_base_pkg::POOL / 2);
    longint unsigned quiet   = hrm_tb_knob::get64("STALL_CYCLES", 1000);
    int unsigned     want;
    int unsigned     pulls, pushes;
    bit [31:0]       status;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];
    net[0].cut = 1'b1;

    if (low != 0) begin
      repeat (200) @(posedge vif[0].clk);
      reserve = low;
      regs[0].write(hrm_pkg::REG_RESERVE, reserve);
      regs[0].expect_read(hrm_pkg::REG_RESERVE, reserve);
    end
    want = hrm_tb_base_pkg::POOL - reserve - cap;

    for (int unsigned k = 0; k < cap + 4; k++) ini[0].plan_one(p, 1'b1, 256);
    count_until_stall(1'b1, quiet, pulls);
    for (int unsigned k = 0; k < want + 8; k++) ini[0].plan_one(p, 1'b0, 0);
    count_until_stall(1'b0, quiet, pushes);
    regs[0].read(hrm_pkg::REG_STATUS, status);
    hrm_tb_log::info($sformatf("REG_RESERVE %0d, REG_PULL_CAP %0d, POOL %0d: %0d pulls and %0d pushes accepted, REG_STATUS.free %0d at the stall",
                               reserve, cap, hrm_tb_base_pkg::POOL, pulls, pushes, status[28:16]));
    if (pulls != cap) begin
      hrm_tb_log::error($sformatf("end 0: pull stream stalled after %0d pulls, REG_PULL_CAP %0d", pulls, cap));
    end
    if (pushes != want || status[28:16] != reserve) begin
      hrm_tb_log::error($sformatf("end 0: push stream stalled after %0d pushes with %0d descriptors free, expected %0d pushes and REG_RESERVE %0d free",
                                  pushes, status[28:16], want, reserve));
    end

    ini[0].drop_plans();
    fork
      teardown_pair(0, p);
      teardown_pair(1, p);
    join
    wait_done();
    check_free(0);
  endtask

  // Counts the requests end 0 accepts on one stream until that stream has
  // held a request waiting for quiet cycles in a row
  task automatic count_until_stall(bit pull, longint unsigned quiet, output int unsigned taken);
    longint unsigned held = 0;
    taken = 0;
    while (held < quiet) begin
      bit valid, ready;
      @(posedge vif[0].clk);
      valid = pull ? vif[0].ini_pull_valid : vif[0].ini_push_valid;
      ready = pull ? vif[0].ini_pull_ready : vif[0].ini_push_ready;
      if (valid && ready) taken++;
      held = (valid && !ready) ? held + 1 : 0;
    end
  endtask

  // ===========================================================================
  // Request streams while completions are held
  // ===========================================================================

  // A pushes to a live B on one connection while A's ULP holds
  // ini_cpl_ready low. Each completed push keeps its descriptor in its
  // untaken record, so the push stream stalls with REG_RESERVE descriptors
  // free after POOL - REG_RESERVE pushes, and not before (interface section
  // 11). The ULP then takes every record and every push completes.
  task t_cpl_hold_stall();
    int unsigned     reserve = hrm_tb_knob::get("REG_RESERVE", hrm_tb_base_pkg::POOL / 8);
    longint unsigned quiet   = hrm_tb_knob::get64("STALL_CYCLES", 20000);
    int unsigned     len     = hrm_tb_knob::get("LEN", 64);
    int unsigned     want    = hrm_tb_base_pkg::POOL - reserve;
    int unsigned     pushes, delivered;
    bit [31:0]       status;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    ini[0].cpl_hold = 1'b1;
    for (int unsigned k = 0; k < want + 8; k++) ini[0].plan_one(p, 1'b0, len);
    count_until_stall(1'b0, quiet, pushes);
    regs[0].read(hrm_pkg::REG_STATUS, status);
    delivered = 0;
    foreach (model.all[k]) if (model.all[k].ini_end == 0 && model.all[k].deliveries > 0) delivered++;
    hrm_tb_log::info($sformatf("end 0, %s connection with windows %0d/%0d: push stream stalled after %0d pushes with %0d descriptors free and REG_RESERVE %0d, %0d pushes delivered at B, a record %0spresented",
                               p.ordered ? "ordered" : "unordered", p.data_win, p.req_win, pushes,
                               status[28:16], reserve, delivered, vif[0].ini_cpl_valid ? "" : "not "));
    if (!vif[0].ini_cpl_valid || delivered == 0) begin
      hrm_tb_log::error("end 0: no completion record waits at the stall, the case proves nothing");
    end
    if (pushes != want || status[28:16] != reserve) begin
      hrm_tb_log::error($sformatf("end 0: push stream stalled after %0d pushes with %0d descriptors free and ini_cpl_ready low, expected %0d pushes and REG_RESERVE %0d free",
                                  pushes, status[28:16], want, reserve));
    end

    ini[0].cpl_hold = 1'b0;
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Delay sample from an ACK that echoes a packet above the base
  // ===========================================================================

  // A pushes on a window of DATA_WIN_SET packets toward a silent B. The
  // testbench answers with ACKS BACKs, ACK_GAP_NS apart, each moving the
  // push-data base by one and echoing the newest push sent with its send
  // time and HOLD_NS. The first arrives FABRIC_NS + HOLD_NS after that send
  // time. Nothing was sent again, so it yields a delay sample (interface
  // section 6.3), and its fabric delay above REG_RUE_FABRIC halves the
  // fabric window (section 6.5), leaving cwnd below the packets outstanding.
  // The new cwnd may reach the scheduler up to 100 cycles after the ACK, so
  // one push may still leave in that time (UPDATE_CYCLES, with the transmit
  // latency). Later, and after every further ACK, no new push may leave.
  task t_delay_sample_echo();
    int unsigned     acks      = hrm_tb_knob::get("ACKS", 4);
    longint unsigned gap       = ns_to_cycles(hrm_tb_knob::get("ACK_GAP_NS", 16000));
    longint unsigned fabric_ns = hrm_tb_knob::get("FABRIC_NS", 5900);
    longint unsigned hold_ns   = hrm_tb_knob::get("HOLD_NS", 100);
    longint unsigned update    = hrm_tb_knob::get64("UPDATE_CYCLES", 200);
    int unsigned     win;
    int unsigned     base;
    hrm_tb_pair      p;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p   = pairs[0];
    win = p.data_win;
    mon.enabled      = 1'b0;
    net[0].sink_only = 1'b1;
    net[0].keep      = 1'b1;

    for (int unsigned k = 0; k < win + 2 * acks; k++) ini[0].plan_one(p, 1'b0, 256);
    while (new_pushes(0, 0) < win) @(posedge vif[0].clk);
    repeat (1000) @(posedge vif[0].clk);
    if (new_pushes(0, 0) != win) begin
      hrm_tb_log::error($sformatf("A sent %0d pushes on a window of %0d before any ACK", new_pushes(0, 0), win));
    end

    // the testbench plays B's ULP, which accepts every push
    foreach (model.all[k]) begin
      if (model.all[k].ini_end != 0) continue;
      model.all[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
      model.all[k].answered  = 1'b1;
    end

    base = p.tx_data_psn[0];
    for (int unsigned a = 0; a < acks; a++) begin
      hrm_tb_pkt       newest = newest_push();
      hrm_tb_pkt       pk     = blank(1, 32);
      longint unsigned t_ack, settle;
      int unsigned     early, late;
      if (a == 0) begin
        while (vif[0].ts + 1 < newest.t1() + fabric_ns + hold_ns) @(posedge vif[0].clk);
      end
      put_cid(pk, p, 0);
      pk.b[4] = 8'h05;
      put(pk, 6, 3, p.tx_pdata_psn[0]);
      put(pk, 9, 3, seq_add(base, a + 1));
      put(pk, 13, 3, p.tx_req_psn[0]);
      put(pk, 16, 8, newest.t1());
      put(pk, 25, 3, newest.psn());
      put(pk, 28, 4, hold_ns);
      net[1].inject.push_back(pk);
      while (net[1].inject.size() > 0 || net[1].out != null) @(posedge vif[0].clk);
      t_ack  = vif[0].cycle;
      settle = (a == 0) ? t_ack + update : t_ack;
      repeat (gap) @(posedge vif[0].clk);
      early = new_pushes(0, t_ack) - new_pushes(0, settle);
      late  = new_pushes(0, settle);
      hrm_tb_log::info($sformatf("ACK %0d at cycle %0d: data_cum %06h, echoes psn %06h sent %0d ns before its arrival with hold %0d ns; %0d new pushes after it, %0d outstanding",
                                 a, t_ack, seq_add(base, a + 1), newest.psn(), pk.rx_ts_lo - newest.t1(),
                                 hold_ns, early + late, new_pushes(0, 0) - (a + 1)));
      if (late > 0 || early > 1) begin
        hrm_tb_log::error($sformatf("A sent %0d new pushes after ACK %0d at cycle %0d, %0d of them more than %0d cycles after it, with %0d outstanding; the delay sample of the first ACK, above REG_RUE_FABRIC, halves the fabric window to %0d packets",
                                    early + late, a, t_ack, late, settle - t_ack,
                                    new_pushes(0, 0) - (a + 1) - (early + late), win / 2));
      end
    end
  endtask

  // First transmissions of pushes that end e has sent after a cycle, from
  // its kept packets
  function int unsigned new_pushes(int unsigned e, longint unsigned after);
    int unsigned n = 0;
    foreach (net[e].kept[k]) begin
      hrm_tb_pkt pk = net[e].kept[k];
      if (pk.ptype() == 8'h01 && !pk.f_retx() && pk.t_first > after) n++;
    end
    return n;
  endfunction

  function hrm_tb_pkt newest_push();
    hrm_tb_pkt newest = null;
    foreach (net[0].kept[k]) if (net[0].kept[k].ptype() == 8'h01 && !net[0].kept[k].f_retx()) newest = net[0].kept[k];
    return newest;
  endfunction

  // ===========================================================================
  // TEARDOWN busy while CPL_CLOSED records wait
  // ===========================================================================

  // A's peer is silent and REQS requests are open when A tears the
  // connection down with ini_cpl_ready held low. REG_CMD_STATUS busy stays
  // set for HOLD_CYCLES, and clears only after the ULP has taken every
  // CPL_CLOSED record (interface sections 9.12 and 11).
  task t_teardown_busy_cpl();
    int unsigned     reqs = hrm_tb_knob::get("REQS", 3);
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 3000);
    longint unsigned t_cmd, t_clear;
    int unsigned     offered, open_at_clear;
    bit              early;
    bit [31:0]       status;
    hrm_tb_pair      p;
    hrm_tb_txn       t;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];
    net[0].cut = 1'b1;

    for (int unsigned k = 0; k < reqs; k++) ini[0].plan_one(p, k == reqs - 1, 256);
    accepted_txn(0, reqs - 1, t);
    repeat (500) @(posedge vif[0].clk);

    ini[0].cpl_hold = 1'b1;
    model.on_teardown(0, p);
    p.closing[0] = 1'b1;
    regs[0].write(hrm_pkg::REG_CMD_ARG0, {18'b0, 14'(p.conn[0])});
    regs[0].write(hrm_pkg::REG_CMD, {30'b0, hrm_pkg::CMD_TEARDOWN});
    t_cmd   = vif[0].cycle;
    t_clear = 0;
    while (vif[0].cycle < t_cmd + hold) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) begin
        t_clear = vif[0].cycle;
        break;
      end
    end
    offered = 0;
    open_at_clear = 0;
    foreach (model.all[k]) begin
      if (model.all[k].cpl_presented) offered++;
      if (!model.all[k].done) open_at_clear++;
    end
    if (t_clear != 0) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN busy cleared %0d cycles after the command with ini_cpl_ready low, %0d of %0d CPL_CLOSED records not taken",
                                  t_clear - t_cmd, open_at_clear, reqs));
    end else if (offered == 0) begin
      hrm_tb_log::error($sformatf("no CPL_CLOSED record offered within %0d cycles of TEARDOWN, the case proves nothing", hold));
    end

    // the ULP takes the records, then busy clears
    early = (t_clear != 0);
    ini[0].cpl_hold = 1'b0;
    while (t_clear == 0 && vif[0].cycle < t_cmd + hold + 20000) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) t_clear = vif[0].cycle;
    end
    open_at_clear = 0;
    foreach (model.all[k]) if (!model.all[k].done) open_at_clear++;
    hrm_tb_log::info($sformatf("TEARDOWN at cycle %0d with %0d requests open, %0d records offered while held, busy clear at %0d with %0d records not taken (status %h)",
                               t_cmd, reqs, offered, t_clear, open_at_clear, status));
    if (t_clear == 0) begin
      hrm_tb_log::error("end 0: TEARDOWN still busy after the ULP took the records");
    end else if (open_at_clear != 0 && !early) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN busy cleared with %0d CPL_CLOSED records not taken", open_at_clear));
    end else if (!status[1] || status[2] || status[9:8] != hrm_pkg::CMD_TEARDOWN) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN ended with status %h", status));
    end
    model.close_push_bufs(0, p);
    p.closing[0]   = 1'b0;
    p.open[0]      = 1'b0;
    p.closed_at[0] = vif[0].cycle;
    teardown_pair(1, p);
    wait_done();
    foreach (model.all[k]) begin
      if (model.all[k].status != hrm_pkg::CPL_CLOSED) begin
        hrm_tb_log::error($sformatf("%s: status %0d at the teardown, expected CPL_CLOSED",
                                    model.all[k].name(), model.all[k].status));
      end
    end
    check_free(0);
  endtask

  // ===========================================================================
  // Acknowledgment of an ordered PULL_REQ behind a held push
  // ===========================================================================

  // Ordered connection with a request window of one, so A's PULL_REQ carries
  // ack_req. B coalesces up to REG_ACK_THR 255 and REG_ACK_DELAY 1 ms. B's
  // ULP holds push p0 while PULL_REQ r1 arrives and then a copy of it, and
  // accepts p0 later. Until then r1 is received but not acknowledged, so
  // every ACK reports req_cum at r1, and the acceptance acknowledges r1 and
  // sends the ACK at once (interface section 6.3).
  task t_ordered_pullreq_ack();
    longint unsigned bound = hrm_tb_knob::get64("ACK_BOUND", 100);
    longint unsigned t_r1 = 0;
    longint unsigned t_copy, t_accept;
    longint unsigned dup_ack = 0;
    longint unsigned next_ack = 0;
    longint unsigned rk;
    int unsigned     r1_psn;
    int unsigned     rx_before;
    hrm_tb_pair      p;
    hrm_tb_txn       push, pull;
    hrm_tb_tgt_item  it;
    hrm_tb_pkt       copy;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    pairs[0].req_win = 1;
    setup_all();
    p = pairs[0];
    regs[1].write(hrm_pkg::REG_ACK_THR, 255);
    regs[1].write(hrm_pkg::REG_ACK_DELAY, 1000000);
    net[1].keep = 1'b1;
    tgt[1].lat_min = 32'hFFFF_FFFF >> 4;
    tgt[1].lat_max = tgt[1].lat_min;

    // p0 delivered and held, then r1
    ini[0].plan_one(p, 1'b0, 256);
    accepted_txn(0, 0, push);
    while (push.deliveries == 0) @(posedge vif[0].clk);
    ini[0].plan_one(p, 1'b1, 256);
    accepted_txn(0, 1, pull);
    r1_psn = p.tx_req_psn[0];
    rk = mon.key(0, p, 1, r1_psn);
    while (t_r1 == 0) begin
      @(posedge vif[0].clk);
      if (mon.sent.exists(rk) && mon.sent[rk][0].rx_seen) t_r1 = vif[0].cycle;
    end
    if (!mon.sent[rk][0].f_ack_req()) begin
      hrm_tb_log::error($sformatf("PULL_REQ psn %06h sent without ack_req, the case proves nothing", r1_psn));
    end
    repeat (500) @(posedge vif[0].clk);
    copy      = mon.sent[rk][0].copy();
    rx_before = mon.rx_pkts[1];
    net[0].inject.push_back(copy);
    while (mon.rx_pkts[1] == rx_before) @(posedge vif[0].clk);
    t_copy = vif[0].cycle;
    repeat (1000) @(posedge vif[0].clk);

    // the ULP accepts p0, and r1 a while later
    it = held_item(1, push);
    if (it == null) begin
      hrm_tb_log::error($sformatf("%s not held by the target ULP of end 1", push.name()));
      return;
    end
    it.due = vif[1].cycle;
    while (!push.answered) @(posedge vif[0].clk);
    t_accept = push.t_answer;
    repeat (bound + 500) @(posedge vif[0].clk);
    it = held_item(1, pull);
    if (it != null) it.due = vif[1].cycle;

    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (!pk.is_ack() || pk.t_first < t_r1) continue;
      if (pk.t_first < t_accept) begin
        if (dup_ack == 0 && pk.t_first >= t_copy) dup_ack = pk.t_first;
        if (pk.req_cum() != r1_psn) begin
          hrm_tb_log::error($sformatf("ACK from end 1 at cycle %0d reports req_cum %06h before %s was accepted at cycle %0d, expected %06h (PULL_REQ %s received, not acknowledged)",
                                      pk.t_first, pk.req_cum(), push.name(), t_accept, r1_psn, pull.name()));
        end
      end else if (next_ack == 0) begin
        next_ack = pk.t_first;
        if (pk.req_cum() != seq_add(r1_psn, 1) || pk.data_cum() != seq_add(push.psn, 1)) begin
          hrm_tb_log::error($sformatf("ACK from end 1 at cycle %0d after the acceptance reports req_cum %06h and data_cum %06h, expected %06h and %06h",
                                      pk.t_first, pk.req_cum(), pk.data_cum(), seq_add(r1_psn, 1),
                                      seq_add(push.psn, 1)));
        end
      end
    end
    hrm_tb_log::info($sformatf("PULL_REQ psn %06h arrived at cycle %0d, its copy at %0d, ACK after the copy at %0d, p0 accepted at %0d, next ACK at %0d",
                               r1_psn, t_r1, t_copy, dup_ack, t_accept, next_ack));
    if (dup_ack == 0 || dup_ack > t_copy + bound) begin
      hrm_tb_log::error($sformatf("no ACK from end 1 within %0d cycles of the duplicate PULL_REQ at cycle %0d", bound, t_copy));
    end
    if (next_ack == 0 || next_ack > t_accept + bound) begin
      hrm_tb_log::error($sformatf("no ACK from end 1 within %0d cycles of the acceptance of %s at cycle %0d, which acknowledges PULL_REQ psn %06h with ack_req",
                                  bound, push.name(), t_accept, r1_psn));
    end
    wait_done();
    quiesce();
    phase_checks(1'b0);
  endtask

  // ===========================================================================
  // TEARDOWN busy while records wait behind a pull payload
  // ===========================================================================

  // Ordered connection. A's ULP holds ini_pdata_ready low while the payload
  // of its pull is offered, then REQS pushes go out on a cut link and A tears
  // the connection down. Their CPL_CLOSED records follow the pull's record in
  // RSN order, so REG_CMD_STATUS busy stays set for HOLD_CYCLES while the
  // payload waits, and clears only after the ULP has taken the payload and
  // every record (interface section 9.12).
  task t_teardown_pull_cpl();
    int unsigned     reqs = hrm_tb_knob::get("REQS", 3);
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 3000);
    longint unsigned t_cmd, t_clear;
    int unsigned     open_at_clear;
    bit [31:0]       status;
    hrm_tb_pair      p;
    hrm_tb_txn       pull, last;
    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p = pairs[0];

    // the pull's payload reaches A and waits at the port
    ini[0].pdata_hold = 1'b1;
    ini[0].plan_one(p, 1'b1, 256);
    accepted_txn(0, 0, pull);
    while (!pull.pdata_seen) @(posedge vif[0].clk);
    net[0].cut = 1'b1;
    for (int unsigned k = 0; k < reqs; k++) ini[0].plan_one(p, 1'b0, 256);
    accepted_txn(0, reqs, last);
    repeat (500) @(posedge vif[0].clk);

    model.on_teardown(0, p);
    p.closing[0] = 1'b1;
    regs[0].write(hrm_pkg::REG_CMD_ARG0, {18'b0, 14'(p.conn[0])});
    regs[0].write(hrm_pkg::REG_CMD, {30'b0, hrm_pkg::CMD_TEARDOWN});
    t_cmd   = vif[0].cycle;
    t_clear = 0;
    while (t_clear == 0 && vif[0].cycle < t_cmd + hold) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) t_clear = vif[0].cycle;
    end
    if (t_clear != 0) begin
      open_at_clear = 0;
      foreach (model.all[k]) if (!model.all[k].done) open_at_clear++;
      hrm_tb_log::error($sformatf("end 0: TEARDOWN busy cleared %0d cycles after the command while the payload of %s waited, %0d of %0d records not taken",
                                  t_clear - t_cmd, pull.name(), open_at_clear, reqs + 1));
    end else if (pull.done) begin
      hrm_tb_log::error($sformatf("%s completed while its payload was held, the case proves nothing", pull.name()));
    end

    // the ULP takes the payload, then the records, then busy clears
    ini[0].pdata_hold = 1'b0;
    while (t_clear == 0 && vif[0].cycle < t_cmd + hold + 20000) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) begin
        t_clear = vif[0].cycle;
        open_at_clear = 0;
        foreach (model.all[k]) if (!model.all[k].done) open_at_clear++;
      end
    end
    hrm_tb_log::info($sformatf("TEARDOWN at cycle %0d with a pull payload held and %0d pushes open, busy clear at %0d with %0d records not taken (status %h)",
                               t_cmd, reqs, t_clear, open_at_clear, status));
    if (t_clear == 0) begin
      hrm_tb_log::error("end 0: TEARDOWN still busy after the ULP took the payload");
    end else if (open_at_clear != 0) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN busy cleared with %0d records not taken", open_at_clear));
    end else if (!status[1] || status[2] || status[9:8] != hrm_pkg::CMD_TEARDOWN) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN ended with status %h", status));
    end
    model.close_push_bufs(0, p);
    p.closing[0]   = 1'b0;
    p.open[0]      = 1'b0;
    p.closed_at[0] = vif[0].cycle;
    teardown_pair(1, p);
    wait_done();
    foreach (model.all[k]) begin
      hrm_pkg::cpl_status_e want;
      want = model.all[k].is_pull ? hrm_pkg::CPL_OK : hrm_pkg::CPL_CLOSED;
      if (model.all[k].status != want) begin
        hrm_tb_log::error($sformatf("%s: status %0d at the teardown, expected %0d",
                                    model.all[k].name(), model.all[k].status, want));
      end
    end
    check_free(0);
  endtask

  // ===========================================================================
  // TEARDOWN while acknowledgments wait for the wire
  // ===========================================================================

  // B pushes REQS messages to A, which acknowledges every one (REG_ACK_THR
  // 1) while its tx_tready is held low, so A's ACKs wait in the block. A
  // tears the connection down during the hold, which lasts HOLD_CYCLES. No
  // packet of the connection may leave A after REG_CMD_STATUS busy has
  // cleared (interface section 9.12).
  task t_teardown_ctrl_fence();
    int unsigned     reqs = hrm_tb_knob::get("REQS", 8);
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 3000);
    longint unsigned t_cmd, t_clear, t_release;
    int unsigned     held, late;
    bit [31:0]       status;
    hrm_tb_pair      p;
    hrm_tb_txn       last;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];
    regs[0].write(hrm_pkg::REG_ACK_THR, 1);
    net[0].keep    = 1'b1;
    net[0].tx_stop = 1'b1;

    // B's pushes reach A, whose acknowledgments cannot leave
    for (int unsigned k = 0; k < reqs; k++) ini[1].plan_one(p, 1'b0, 256);
    accepted_txn(1, reqs - 1, last);
    while (mon.rx_pkts[0] < reqs) @(posedge vif[0].clk);
    repeat (500) @(posedge vif[0].clk);

    model.on_teardown(0, p);
    p.closing[0] = 1'b1;
    regs[0].write(hrm_pkg::REG_CMD_ARG0, {18'b0, 14'(p.conn[0])});
    regs[0].write(hrm_pkg::REG_CMD, {30'b0, hrm_pkg::CMD_TEARDOWN});
    t_cmd   = vif[0].cycle;
    t_clear = 0;
    while (t_clear == 0 && vif[0].cycle < t_cmd + hold) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) t_clear = vif[0].cycle;
    end

    // the MAC takes packets again
    net[0].tx_stop = 1'b0;
    t_release = vif[0].cycle;
    while (t_clear == 0 && vif[0].cycle < t_release + 20000) begin
      regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
      if (!status[0]) t_clear = vif[0].cycle;
    end
    if (t_clear == 0) begin
      hrm_tb_log::error("end 0: TEARDOWN still busy after tx_tready was released");
      t_clear = vif[0].cycle;
    end else if (!status[1] || status[2] || status[9:8] != hrm_pkg::CMD_TEARDOWN) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN ended with status %h", status));
    end
    model.close_push_bufs(0, p);
    p.closing[0]   = 1'b0;
    p.open[0]      = 1'b0;
    p.closed_at[0] = vif[0].cycle;
    repeat (2000) @(posedge vif[0].clk);

    held = 0;
    late = 0;
    foreach (net[0].kept[k]) begin
      hrm_tb_pkt pk = net[0].kept[k];
      if (pk.dst_index() != p.conn[1] || pk.t_last <= t_cmd) continue;
      held++;
      if (pk.t_last >= t_clear) begin
        late++;
        hrm_tb_log::error($sformatf("end 0 sent %s at cycle %0d, after TEARDOWN busy cleared at cycle %0d",
                                    pk.describe(), pk.t_last, t_clear));
      end
    end
    hrm_tb_log::info($sformatf("TEARDOWN at cycle %0d with tx_tready low until %0d, busy clear at %0d, %0d packets of the connection left after the command, %0d after busy cleared",
                               t_cmd, t_release, t_clear, held, late));
    if (held == 0) begin
      hrm_tb_log::error("no packet of the connection waited at the TEARDOWN, the case proves nothing");
    end

    teardown_pair(1, p);
    wait_done();
    quiesce();
    check_free(0);
    check_free(1);
  endtask

endclass
