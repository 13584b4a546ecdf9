// =============================================================================
// hrm_tb_parked.svh : parked pulls across teardown and SETUP
// =============================================================================

class hrm_tb_parked extends hrm_tb_timer;

  // first TRSP_RNR and second presentation of each watched request, by id
  longint unsigned refused_at[int unsigned];
  longint unsigned again_at[int unsigned];
  bit              watching;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Re-delivery delay of a pull refused with delay_us (interface section 9.2)
  function longint unsigned park_cycles(int unsigned delay_us);
    longint unsigned ns  = longint'(delay_us) * 1000;
    longint unsigned min = hrm_tb_knob::get64("REG_RNR_MIN", 1000);
    return ns_to_cycles(ns > min ? ns : min);
  endfunction

  task watch_refusals(hrm_tb_txn txn[$]);
    watching = 1'b1;
    while (watching) begin
      @(posedge vif[1].clk);
      foreach (txn[k]) begin
        int unsigned id = txn[k].id;
        if (!refused_at.exists(id) && txn[k].rnr_count > 0) refused_at[id] = txn[k].t_answer;
        if (!again_at.exists(id) && txn[k].deliveries > 1) again_at[id] = txn[k].t_deliver_valid;
      end
    end
  endtask

  // B's ULP answers a held request TRSP_RNR (1 us)
  task answer_rnr(hrm_tb_txn t, longint unsigned deadline);
    tgt[1].rnr_next.push_back(1);
    release_item(t);
    while (!t.answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    if (!t.answered) begin
      hrm_tb_log::error($sformatf("%s: TRSP_RNR not taken by cycle %0d", t.name(), deadline));
    end
  endtask

  // No request of the old generation is delivered again after the teardown
  // (interface section 9.12)
  function void expect_no_redelivery(hrm_tb_txn txn[$], int unsigned seen[$], longint unsigned t_down);
    foreach (txn[k]) begin
      if (txn[k].deliveries == seen[k]) continue;
      hrm_tb_log::error($sformatf("end 1: %s delivered %0d times after the teardown that ended at cycle %0d, last presented at %0d; a pull of the old generation is released with no delivery",
                                  txn[k].name(), txn[k].deliveries - seen[k], t_down,
                                  txn[k].t_deliver_valid));
    end
  endfunction

  // QUERY at end e of pair p just set up: both sides open with the pair's
  // generation, no bitmap bit, no RNR block and no list entry, and the
  // receive values of the SETUP (interface sections 12.5 and 13.4)
  task expect_fresh_query(int unsigned e, hrm_tb_pair p, string when);
    bit [31:0] q[5];
    int unsigned peer = 1 - e;
    string where = $sformatf("end %0d conn %0d %s", e, p.conn[e], when);
    regs[e].query(p.conn[e], q);
    hrm_tb_log::info($sformatf("%s: QUERY0 %h QUERY1 %06h QUERY2 %06h QUERY3 %06h QUERY4 %06h", where,
                               q[0], q[1], q[2], q[3], q[4]));
    if (q[0][1:0] != hrm_pkg::CONN_OPEN || q[0][3:2] != hrm_pkg::CONN_OPEN || q[0][4] != p.ordered ||
        q[0][23:16] != p.gen[e] || q[0][31:24] != p.gen[e]) begin
      hrm_tb_log::error($sformatf("%s: QUERY0 %h, expected both sides open, ordered %0d, generation %02h",
                                  where, q[0], p.ordered, p.gen[e]));
    end
    if (!q[0][5]) begin
      hrm_tb_log::error($sformatf("%s: rx_idle 0 (QUERY0 %h), expected 1 with the bitmaps clear and no RNR block",
                                  where, q[0]));
    end
    if (!q[0][6]) begin
      hrm_tb_log::error($sformatf("%s: tx_idle 0 (QUERY0 %h), expected 1 with every list empty", where, q[0]));
    end
    if ((p.ordered && q[1][23:0] != p.tx_rsn[peer]) || q[2][23:0] != p.tx_req_psn[peer] ||
        q[3][23:0] != p.tx_data_psn[peer] || q[4][23:0] != p.tx_pdata_psn[peer]) begin
      hrm_tb_log::error($sformatf("%s: receive values %06h %06h %06h %06h, SETUP gave %06h %06h %06h %06h",
                                  where, q[1][23:0], q[2][23:0], q[3][23:0], q[4][23:0], p.tx_rsn[peer],
                                  p.tx_req_psn[peer], p.tx_data_psn[peer], p.tx_pdata_psn[peer]));
    end
  endtask

  // ===========================================================================
  // Old parked pulls beside the new generation's
  // ===========================================================================

  // Old pull r of pair p refused for OLD_PARK_US and the pulls behind it
  // held at B's ULP, all presented at B before the refusal. Returns the
  // cycle at which the delay of r ends.
  task old_gen_parked(hrm_tb_pair p, int unsigned pulls, output hrm_tb_txn old[$],
                      output longint unsigned t_old_end, output bit ok);
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    int unsigned     old_us   = hrm_tb_knob::get("OLD_PARK_US", 20);
    longint unsigned deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    bit              kinds[$];
    for (int unsigned k = 0; k < pulls; k++) kinds.push_back(1'b1);
    issue_kinds(p, kinds, len, old);
    foreach (old[k]) hold_delivery(old[k], 1, deadline);
    tgt[1].rnr_next.push_back(old_us);
    release_item(old[0]);
    while (!old[0].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    ok = old[0].rnr_count == 1;
    foreach (old[k]) if (old[k].deliveries != 1) ok = 1'b0;
    if (!ok) begin
      hrm_tb_log::error($sformatf("%s refused %0d times, the pull behind it delivered %0d times, the case proves nothing",
                                  old[0].name(), old[0].rnr_count, old[1].deliveries));
    end
    t_old_end = old[0].t_answer + park_cycles(old_us);
  endtask

  // The new generation of pair p, set up at t_open, sends pull n, pull
  // n + 1, push n + 2 and pull n + 3, all presented at B before its ULP
  // refuses n, for long enough that the delay of the old r ends OLD_COVER
  // cycles before n comes back. The others are refused by the ordered-RNR
  // rule. Once the new pulls are parked, the ULP answers old_rnr TRSP_RNR
  // at t_rnr_plan, and old_timer TRSP_RNR once its target timer has
  // expired at t_fire, each unless null. Each new request must be
  // delivered again in RSN order, each pull no earlier than its delay and
  // within REG_RNR_MIN plus two ticks of the later of its delay and the
  // answer to the request before it, with no NACK_OOS, and complete with
  // CPL_OK.
  task new_gen_parked(hrm_tb_pair p, longint unsigned t_old_end, longint unsigned t_open,
                      hrm_tb_txn old_rnr, longint unsigned t_rnr_plan, hrm_tb_txn old_timer,
                      longint unsigned t_fire, output longint unsigned t_first_refusal,
                      output longint unsigned t_last_refusal, output longint unsigned t_back,
                      output bit stalled);
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    int unsigned     new_min  = hrm_tb_knob::get("NEW_PARK_US", 2);
    longint unsigned lead_out = hrm_tb_knob::get64("OLD_COVER", 2000);
    longint unsigned late     = ns_to_cycles(longint'(2) << model.tick_shift) + 512;
    longint unsigned bound    = ns_to_cycles(hrm_tb_knob::get64("REG_RNR_MIN", 1000)) + model.timer_slack() + 500;
    longint unsigned deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    int unsigned     new_us, oos;
    int unsigned     delays[$];
    bit              kinds[$];
    hrm_tb_txn       fresh[$];
    t_first_refusal = 0;
    t_last_refusal  = 0;
    t_back          = 0;
    kinds = '{1'b1, 1'b1, 1'b0, 1'b1};
    issue_kinds(p, kinds, len, fresh);
    fork
      watch_refusals(fresh);
    join_none
    hold_delivery(fresh[0], 1, deadline);
    foreach (fresh[k]) while (fresh[k].deliveries == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    new_us = new_min;
    if (t_old_end + lead_out > vif[1].cycle) begin
      longint unsigned ns = (t_old_end + lead_out - vif[1].cycle) * hrm_tb_base_pkg::CLK_PS / 1000;
      if ((ns + 999) / 1000 > new_us) new_us = (ns + 999) / 1000;
    end
    tgt[1].rnr_next.push_back(new_us);
    release_item(fresh[0]);
    if (old_rnr != null || old_timer != null) begin
      foreach (fresh[k]) while (fresh[k].rnr_count == 0 && vif[1].cycle < deadline) @(posedge vif[1].clk);
    end
    if (old_rnr != null) begin
      while (vif[1].cycle < t_rnr_plan) @(posedge vif[1].clk);
      answer_rnr(old_rnr, deadline);
    end
    if (old_timer != null) begin
      while (vif[1].cycle < t_fire + late) @(posedge vif[1].clk);
      answer_rnr(old_timer, deadline);
    end
    wait_done_or_stall(stalled);
    watching = 1'b0;
    if (stalled) return;
    quiesce();

    delays = '{new_us, tgt[1].rnr_us, 0, tgt[1].rnr_us};
    foreach (fresh[k]) begin
      int unsigned     id = fresh[k].id;
      longint unsigned low, ready;
      if (!refused_at.exists(id) || !again_at.exists(id)) begin
        hrm_tb_log::error($sformatf("%s: %0d RNR answers, %0d deliveries, expected a refusal and a second delivery",
                                    fresh[k].name(), fresh[k].rnr_count, fresh[k].deliveries));
        continue;
      end
      if (refused_at[id] > t_last_refusal) t_last_refusal = refused_at[id];
      if (k == 0) t_first_refusal = refused_at[id];
      if (k == 0) t_back = again_at[id];
      hrm_tb_log::info($sformatf("%s refused at cycle %0d, presented again at %0d, final answer at %0d",
                                 fresh[k].name(), refused_at[id], again_at[id], fresh[k].t_answer));
      if (!fresh[k].is_pull) continue;
      low   = refused_at[id] + park_cycles(delays[k]);
      ready = low;
      if (k > 0 && fresh[k - 1].t_answer > ready) ready = fresh[k - 1].t_answer;
      if (again_at[id] + 2 < low) begin
        hrm_tb_log::error($sformatf("end 1: %s presented again at cycle %0d, %0d cycles after its TRSP_RNR of %0d us, expected at least %0d",
                                    fresh[k].name(), again_at[id], again_at[id] - refused_at[id], delays[k],
                                    low - refused_at[id]));
      end
      if (again_at[id] > ready + bound) begin
        hrm_tb_log::error($sformatf("end 1: %s presented again at cycle %0d, %0d cycles after its delay and the answer before it (cycle %0d), expected within %0d",
                                    fresh[k].name(), again_at[id], again_at[id] - ready, ready, bound));
      end
    end
    oos = nacks_sent(1, p, 3, t_open);
    if (oos != 0) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %0d NACK_OOS since the SETUP at cycle %0d on a lossless link, the requests arrived in RSN order or inside the RNR block",
                                  p.conn[1], oos, t_open));
    end
    expect_outcome(fresh, '{hrm_pkg::CPL_OK, hrm_pkg::CPL_OK, hrm_pkg::CPL_OK, hrm_pkg::CPL_OK}, '{2, 2, 2, 2});
  endtask

  // Ordered pulls r, r + 1 and r + 2 of the old generation from A, all
  // presented at B. B's ULP refuses r for OLD_PARK_US and holds the other
  // two, then both ends tear the pair down and set it up again, and the
  // new generation's pulls are parked as new_gen_parked describes. The old
  // events are a TRSP_RNR of the ULP for r + 1 before its target timer, and
  // the expiry of the target timer of r + 2 before the ULP answers it
  // TRSP_RNR. OLD_AT places them:
  //   before    OLD_GAP cycles before the SETUP
  //   after     just after the SETUP, before the new requests arrive
  //   answered  both answered just after the SETUP, both timers expiring
  //             while the new pulls are parked
  //   parked    after the new pulls are parked, as the ULP answers the
  //             new generation ahead of the old
  // No old pull may be delivered again, and every transaction must
  // complete (interface sections 9.2, 9.3 and 9.12).
  task t_parked_old_gen();
    string           old_at    = hrm_tb_knob::get_str("OLD_AT", "before");
    longint unsigned gap       = hrm_tb_knob::get64("OLD_GAP", 200);
    longint unsigned lead      = hrm_tb_knob::get64("OLD_RNR_LEAD", 300);
    longint unsigned setup_est = hrm_tb_knob::get64("SETUP_CYCLES", 400);
    longint unsigned tmo, slack, late, deadline;
    longint unsigned t_down, t_setup, t_open, t_rnr_plan, t_fire, t_old_end;
    longint unsigned t_first_refusal, t_last_refusal, t_back;
    int unsigned     seen[$];
    bit              stalled, ok;
    hrm_tb_pair      p;
    hrm_tb_txn       old[$];
    if (!(old_at inside {"before", "after", "answered", "parked"})) begin
      hrm_tb_log::error($sformatf("OLD_AT %s is none of before, after, answered and parked", old_at));
      return;
    end
    ordered_pair(p);
    tgt[1].old_last = (old_at == "parked");
    tmo      = ns_to_cycles(model.tgt_timeout_ns);
    slack    = model.timer_slack();
    late     = ns_to_cycles(longint'(2) << model.tick_shift) + 512;
    old_gen_parked(p, 3, old, t_old_end, ok);
    if (!ok) return;
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);

    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    t_down = vif[1].cycle;
    foreach (old[k]) seen.push_back(old[k].deliveries);
    t_rnr_plan = old[1].t_deliver_valid + tmo - lead;
    t_fire     = old[2].t_deliver_valid + tmo;
    if (t_down + gap + setup_est >= t_rnr_plan) begin
      hrm_tb_log::error($sformatf("teardown ended at cycle %0d, too late for the answer planned at %0d, the case proves nothing",
                                  t_down, t_rnr_plan));
      return;
    end

    // old events before the new requests
    case (old_at)
      "before": begin
        while (vif[1].cycle < t_rnr_plan) @(posedge vif[1].clk);
        answer_rnr(old[1], deadline);
        while (vif[1].cycle < t_fire + late) @(posedge vif[1].clk);
        answer_rnr(old[2], deadline);
        repeat (gap) @(posedge vif[1].clk);
        t_setup = vif[1].cycle;
        renew_pairs();
        t_open = vif[1].cycle;
      end
      "after": begin
        while (vif[1].cycle + gap + setup_est < t_rnr_plan) @(posedge vif[1].clk);
        t_setup = vif[1].cycle;
        renew_pairs();
        t_open = vif[1].cycle;
        while (vif[1].cycle < t_rnr_plan) @(posedge vif[1].clk);
        answer_rnr(old[1], deadline);
        while (vif[1].cycle < t_fire + late) @(posedge vif[1].clk);
        answer_rnr(old[2], deadline);
      end
      default: begin
        t_setup = vif[1].cycle;
        renew_pairs();
        t_open = vif[1].cycle;
        if (old_at == "answered") begin
          repeat (gap) @(posedge vif[1].clk);
          answer_rnr(old[1], deadline);
          answer_rnr(old[2], deadline);
        end
      end
    endcase

    if (old_at == "parked") begin
      new_gen_parked(p, t_old_end, t_open, old[1], t_rnr_plan, old[2], t_fire, t_first_refusal,
                     t_last_refusal, t_back, stalled);
    end else begin
      new_gen_parked(p, t_old_end, t_open, null, 0, null, 0, t_first_refusal, t_last_refusal, t_back,
                     stalled);
    end
    hrm_tb_log::info($sformatf({"old %s refused at cycle %0d until %0d; teardown ended at %0d; SETUP from %0d to %0d; ",
                                "%s answered TRSP_RNR at %0d, its timer due at %0d; %s timer due at %0d, ",
                                "answered TRSP_RNR at %0d"},
                               old[0].name(), old[0].t_answer, t_old_end, t_down, t_setup, t_open,
                               old[1].name(), old[1].t_answer, old[1].t_deliver_valid + tmo, old[2].name(),
                               t_fire, old[2].t_answer));
    if (stalled) return;
    expect_no_redelivery(old, seen, t_down);
    expect_outcome(old, '{hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED}, '{1, 1, 1});

    // the old events fell as planned
    ok = old[1].answered && old[2].answered && old[1].t_answer < old[1].t_deliver_valid + tmo &&
         t_old_end + 2 * slack < t_back;
    case (old_at)
      "before":   ok &= old[2].t_answer > t_fire + late && old[2].t_answer < t_setup;
      "after":    ok &= old[1].t_answer > t_open && t_fire > t_open && old[2].t_answer > t_fire + late &&
                        old[2].t_answer < t_first_refusal;
      "answered": ok &= old[1].t_answer > t_open && old[2].t_answer < t_fire && t_last_refusal < t_fire &&
                        t_fire + slack < t_back;
      default:    ok &= old[1].t_answer > t_last_refusal && t_fire > t_last_refusal &&
                        old[2].t_answer > t_fire + late && old[2].t_answer < t_back;
    endcase
    if (!ok) begin
      hrm_tb_log::error($sformatf("the old events did not fall as OLD_AT %s plans, the case proves less than planned",
                                  old_at));
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // Ordered pulls r and r + 1 of the old generation from A, both presented
  // at B. B's ULP refuses r for OLD_PARK_US and r + 1 by the ordered-RNR
  // rule, and holds r when it is delivered again, so r is the head of the
  // old list and at the ULP when both ends tear the pair down and set it
  // up again. The new generation's pulls are then parked as new_gen_parked
  // describes, the ULP answering the new generation ahead of r. With
  // OLD_EVENT rnr the ULP then answers r TRSP_RNR before its target timer,
  // with timer the timer of r expires first and the ULP answers it late.
  // Neither old pull may be delivered again (interface sections 9.2, 9.3,
  // 9.10 and 9.12).
  task t_parked_old_head();
    string           old_event = hrm_tb_knob::get_str("OLD_EVENT", "rnr");
    longint unsigned lead      = hrm_tb_knob::get64("OLD_RNR_LEAD", 300);
    longint unsigned tmo, slack, late, deadline;
    longint unsigned t_down, t_open, t_rnr_plan, t_fire, t_old_end;
    longint unsigned t_first_refusal, t_last_refusal, t_back;
    int unsigned     seen[$];
    bit              stalled, ok;
    hrm_tb_pair      p;
    hrm_tb_txn       old[$];
    if (!(old_event inside {"rnr", "timer"})) begin
      hrm_tb_log::error($sformatf("OLD_EVENT %s is neither rnr nor timer", old_event));
      return;
    end
    ordered_pair(p);
    tgt[1].old_last = 1'b1;
    tmo   = ns_to_cycles(model.tgt_timeout_ns);
    slack = model.timer_slack();
    late  = ns_to_cycles(longint'(2) << model.tick_shift) + 512;
    old_gen_parked(p, 2, old, t_old_end, ok);
    if (!ok) return;
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    release_item(old[1]);
    hold_delivery(old[0], 2, deadline);
    if (old[0].deliveries != 2 || old[1].rnr_count != 1 || old[1].deliveries != 1) begin
      hrm_tb_log::error($sformatf("%s delivered %0d times, %s refused %0d times and delivered %0d times, the case proves nothing",
                                  old[0].name(), old[0].deliveries, old[1].name(), old[1].rnr_count,
                                  old[1].deliveries));
      return;
    end

    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    t_down = vif[1].cycle;
    foreach (old[k]) seen.push_back(old[k].deliveries);
    renew_pairs();
    t_open     = vif[1].cycle;
    t_fire     = old[0].t_deliver_valid + tmo;
    t_rnr_plan = t_fire - lead;
    if (old_event == "rnr") begin
      new_gen_parked(p, t_rnr_plan, t_open, old[0], t_rnr_plan, null, 0, t_first_refusal, t_last_refusal,
                     t_back, stalled);
    end else begin
      new_gen_parked(p, t_fire + late, t_open, null, 0, old[0], t_fire, t_first_refusal, t_last_refusal,
                     t_back, stalled);
    end
    hrm_tb_log::info($sformatf({"old %s presented again at cycle %0d, timer due at %0d, TRSP_RNR taken at %0d; ",
                                "%s parked behind it; teardown ended at %0d, SETUP at %0d; new pulls refused ",
                                "from %0d to %0d, back from %0d"},
                               old[0].name(), old[0].t_deliver_valid, t_fire, old[0].t_answer, old[1].name(),
                               t_down, t_open, t_first_refusal, t_last_refusal, t_back));
    if (stalled) return;
    expect_no_redelivery(old, seen, t_down);
    expect_outcome(old, '{hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED}, '{2, 1});
    ok = old[0].answered && old[0].t_answer < t_back && t_last_refusal < t_fire;
    if (old_event == "rnr") ok &= old[0].t_answer > t_last_refusal && old[0].t_answer < t_fire;
    else ok &= old[0].t_answer > t_fire + late;
    if (!ok) begin
      hrm_tb_log::error($sformatf("the old %s did not fall as OLD_EVENT %s plans, the case proves less than planned",
                                  old_event, old_event));
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // Ordered pulls r and r + 1 of the old generation from A reach B while
  // B's target request ready is held low, so they wait in the target
  // buffer when both ends tear the pair down and set it up again. Once the
  // ready rises B may still deliver them (interface section 9.12), and its
  // ULP holds them and answers the new generation ahead of them. The new
  // pulls are parked as new_gen_parked describes, and then the ULP answers
  // r TRSP_RNR before its target timer, and r + 1 once its timer has
  // expired. Each old pull is delivered at most once and never after its
  // answer, and both complete with CPL_CLOSED.
  task t_parked_old_buffered();
    int unsigned     len      = hrm_tb_knob::get("LEN", 256);
    longint unsigned lead     = hrm_tb_knob::get64("OLD_RNR_LEAD", 300);
    longint unsigned buffered = hrm_tb_knob::get64("BUFFER_WAIT", 2000);
    longint unsigned tmo, late, deadline;
    longint unsigned t_down, t_open, t_rnr_plan, t_fire;
    longint unsigned t_first_refusal, t_last_refusal, t_back;
    int unsigned     seen[$];
    bit              kinds[$];
    bit              stalled, ok;
    hrm_tb_pair      p;
    hrm_tb_txn       old[$];
    ordered_pair(p);
    tgt[1].old_last = 1'b1;
    tmo  = ns_to_cycles(model.tgt_timeout_ns);
    late = ns_to_cycles(longint'(2) << model.tick_shift) + 512;

    // the old pulls wait in B's target buffer
    tgt[1].hold_from  = vif[1].cycle;
    tgt[1].hold_until = NEVER;
    kinds = '{1'b1, 1'b1};
    issue_kinds(p, kinds, len, old);
    repeat (buffered) @(posedge vif[1].clk);
    if (old[0].deliveries != 0 || old[1].deliveries != 0 || !mon.req_on_wire.exists(model.rsn_key(0, p, p.epoch, old[1].rsn))) begin
      hrm_tb_log::error("the old pulls were delivered, or not sent, before the teardown, the case proves nothing");
      return;
    end
    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    t_down = vif[1].cycle;
    renew_pairs();
    t_open = vif[1].cycle;

    // the ready rises, and the ULP holds whatever old pull comes
    deadline = vif[1].cycle + buffered;
    foreach (old[k]) begin
      hrm_tb_tgt_item it;
      while (old[k].deliveries == 0 && vif[1].cycle < deadline) begin
        tgt[1].hold_until = vif[1].cycle;
        @(posedge vif[1].clk);
      end
      it = held_item(1, old[k]);
      if (it != null) it.due = NEVER;
    end
    tgt[1].hold_until = vif[1].cycle;
    foreach (old[k]) seen.push_back(old[k].deliveries);
    hrm_tb_log::info($sformatf("old %s and %s delivered %0d and %0d times after the teardown that ended at cycle %0d, SETUP at %0d",
                               old[0].name(), old[1].name(), old[0].deliveries, old[1].deliveries, t_down, t_open));
    if (old[0].deliveries == 0 || old[1].deliveries == 0) begin
      hrm_tb_log::error("an old pull that waited in the target buffer was not delivered after the SETUP, the case proves less than planned");
    end
    t_rnr_plan = old[0].t_deliver_valid + tmo - lead;
    t_fire     = old[1].t_deliver_valid + tmo;
    new_gen_parked(p, t_fire + late, t_open, old[0].deliveries != 0 ? old[0] : null, t_rnr_plan,
                   old[1].deliveries != 0 ? old[1] : null, t_fire, t_first_refusal, t_last_refusal, t_back,
                   stalled);
    hrm_tb_log::info($sformatf("old %s presented at cycle %0d, TRSP_RNR taken at %0d; %s presented at %0d, timer due at %0d, answered at %0d; new pulls refused from %0d to %0d, back from %0d",
                               old[0].name(), old[0].t_deliver_valid, old[0].t_answer, old[1].name(),
                               old[1].t_deliver_valid, t_fire, old[1].t_answer, t_first_refusal, t_last_refusal,
                               t_back));
    if (stalled) return;
    expect_no_redelivery(old, seen, t_open);
    expect_outcome(old, '{hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED}, '{0, 0});
    ok = old[0].t_answer > t_last_refusal && old[0].t_answer < old[0].t_deliver_valid + tmo &&
         old[1].t_answer > t_fire + late && t_fire > t_last_refusal && old[1].t_answer < t_back;
    if (!ok) begin
      hrm_tb_log::error("the old answers did not fall while the new pulls were parked, the case proves less than planned");
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // Rounds on one ordered pair, each the stimulus of t_parked_old_gen with
  // two old pulls, r refused and r + 1 held at B's ULP. For each offset d
  // of OLD_SWEEP (cycles, a leading minus for before) and each kind of
  // OLD_SWEEP_KIND (rnr, timer or both), the old event comes d cycles
  // after TEARDOWN is written at B: the ULP answers r + 1 TRSP_RNR (rnr),
  // or the target timer of r + 1 expires (timer). SETUP of the next
  // generation follows each teardown at once, so an event of the old
  // generation that is still under way reaches the target layer after it.
  // Each round must meet the checks of t_parked_old_gen.
  task t_parked_old_gen_sweep();
    string           sweep   = hrm_tb_knob::get_str("OLD_SWEEP", "-64,-16,-4,0,4,16,64,200");
    string           kinds_s = hrm_tb_knob::get_str("OLD_SWEEP_KIND", "both");
    longint unsigned tmo, late, deadline, t_td, t_at, t_down, t_open, t_old_end;
    longint unsigned t_first_refusal, t_last_refusal, t_back;
    int              offsets[$];
    string           round_kinds[$];
    int              value, sign;
    int unsigned     seen[$];
    bit              stalled, ok, digits;
    hrm_tb_pair      p;
    hrm_tb_txn       old[$];

    // offsets, then the kinds of each
    value  = 0;
    sign   = 1;
    digits = 1'b0;
    for (int k = 0; k <= sweep.len(); k++) begin
      if (k == sweep.len() || sweep[k] == ",") begin
        if (digits) offsets.push_back(sign * value);
        value  = 0;
        sign   = 1;
        digits = 1'b0;
      end else if (sweep[k] == "-") begin
        sign = -1;
      end else if (sweep[k] >= "0" && sweep[k] <= "9") begin
        value  = value * 10 + (sweep[k] - "0");
        digits = 1'b1;
      end
    end
    if (kinds_s == "both") round_kinds = '{"rnr", "timer"};
    else round_kinds = '{kinds_s};
    if (offsets.size() == 0 || !(kinds_s inside {"both", "rnr", "timer"})) begin
      hrm_tb_log::error($sformatf("OLD_SWEEP %s or OLD_SWEEP_KIND %s unreadable", sweep, kinds_s));
      return;
    end

    ordered_pair(p);
    tmo  = ns_to_cycles(model.tgt_timeout_ns);
    late = ns_to_cycles(longint'(2) << model.tick_shift) + 512;
    foreach (offsets[j]) begin
      foreach (round_kinds[i]) begin
        int              d    = offsets[j];
        longint unsigned size = d < 0 ? longint'(-d) : longint'(d);
        old_gen_parked(p, 2, old, t_old_end, ok);
        if (!ok) return;
        deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);

        // TEARDOWN written at t_td, the old event at t_at
        if (round_kinds[i] == "timer") begin
          t_at = old[1].t_deliver_valid + tmo;
          t_td = d < 0 ? t_at + size : t_at - size;
        end else begin
          t_td = vif[1].cycle + 400 + (d < 0 ? size : 0);
          t_at = d < 0 ? t_td - size : t_td + size;
        end
        if (vif[1].cycle + 20 >= t_td || (round_kinds[i] == "rnr" && t_at + late >= old[1].t_deliver_valid + tmo)) begin
          hrm_tb_log::error($sformatf("round %s %0d: teardown planned at cycle %0d, now %0d, the case proves nothing",
                                      round_kinds[i], d, t_td, vif[1].cycle));
          return;
        end
        fork
          begin
            while (vif[1].cycle < t_td) @(posedge vif[1].clk);
            seen = '{old[0].deliveries, old[1].deliveries};
            fork
              teardown_end(0, 1);
              teardown_end(1, 1);
            join
            t_down = vif[1].cycle;
            renew_pairs();
            t_open = vif[1].cycle;
          end
          begin
            if (round_kinds[i] == "rnr") begin
              while (vif[1].cycle < t_at) @(posedge vif[1].clk);
              answer_rnr(old[1], deadline);
            end
          end
        join
        if (round_kinds[i] == "timer") begin
          while (vif[1].cycle < old[1].t_deliver_valid + tmo + late) @(posedge vif[1].clk);
          answer_rnr(old[1], deadline);
        end
        hrm_tb_log::info($sformatf({"round %s %0d: old %s refused at cycle %0d until %0d; TEARDOWN at B written ",
                                    "from %0d, ended at %0d, SETUP ended at %0d; %s presented at %0d, timer due at %0d, ",
                                    "TRSP_RNR taken at %0d"},
                                   round_kinds[i], d, old[0].name(), old[0].t_answer, t_old_end, t_td, t_down,
                                   t_open, old[1].name(), old[1].t_deliver_valid, old[1].t_deliver_valid + tmo,
                                   old[1].t_answer));
        if (seen[0] != 1 || t_old_end <= t_open) begin
          hrm_tb_log::error($sformatf("round %s %0d: the delay of the old %s ended at cycle %0d, before the SETUP ended at %0d, the case proves nothing",
                                      round_kinds[i], d, old[0].name(), t_old_end, t_open));
          return;
        end
        new_gen_parked(p, t_old_end, t_open, null, 0, null, 0, t_first_refusal, t_last_refusal, t_back,
                       stalled);
        if (stalled) return;
        expect_no_redelivery(old, seen, t_down);
        expect_outcome(old[0:0], '{hrm_pkg::CPL_CLOSED}, '{1});
        if (!old[1].done || !(old[1].status inside {hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_REMOTE_ERR})) begin
          hrm_tb_log::error($sformatf("%s: done %0d status %0d, expected CPL_CLOSED or, if its target timer fired before the teardown, CPL_REMOTE_ERR",
                                      old[1].name(), old[1].done, old[1].status));
        end
        if (t_old_end + 2 * model.timer_slack() >= t_back) begin
          hrm_tb_log::error($sformatf("round %s %0d: the delay of the old %s ended at cycle %0d, not before the new pulls came back at %0d, the case proves less than planned",
                                      round_kinds[i], d, old[0].name(), t_old_end, t_back));
        end
      end
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Target timer as the first answer after SETUP
  // ===========================================================================

  // Ordered pull r from A is the first request after SETUP, and B's ULP
  // holds it until the target timer has answered it, so no request has
  // been answered on the connection. A then sends request r + 1 (a push,
  // or a pull with FRESH_NEXT_PULL) as soon as the error PULL_DATA leaves
  // B, or with FRESH_NEXT_LATE once the descriptor check below has ended.
  // REG_STATUS.free at B must read POOL within REG_RNR_MIN plus two ticks
  // of the later of the error PULL_DATA and the arrival at B of the ACK
  // that covers it, while the ULP still holds r. r + 1 must be delivered
  // once, with no NACK_OOS from B, and QUERY1 at B must end at r + 2
  // (interface sections 9.3 and 9.10). With FRESH_REUSE the pair first
  // carries FRESH_REUSE pushes and pulls from A, all answered, and is torn
  // down and set up again with new sequence numbers before r.
  task t_tgt_timer_fresh();
    int unsigned     len       = hrm_tb_knob::get("LEN", 256);
    bit              late      = hrm_tb_knob::get("FRESH_NEXT_LATE", 0);
    bit              next_pull = hrm_tb_knob::get("FRESH_NEXT_PULL", 0);
    longint unsigned wait_max  = hrm_tb_knob::get64("FREE_WAIT", 40000);
    int unsigned     reuse     = hrm_tb_knob::get("FRESH_REUSE", 0);
    longint unsigned deadline, bound, t_err, t_ref, t_free;
    int unsigned     errors, free, oos, exp_rsn;
    bit [31:0]       status;
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       next[$];
    if (next_pull && !late) begin
      hrm_tb_log::error("FRESH_NEXT_PULL needs FRESH_NEXT_LATE, because a pull at B holds a descriptor during the check");
      return;
    end
    ordered_pair(p);
    if (reuse > 0) begin
      ini[0].plan(reuse);
      wait_done();
      quiesce();
      fork
        teardown_end(0, 1);
        teardown_end(1, 1);
      join
      renew_pairs();
      hrm_tb_log::info($sformatf("pair set up again at cycle %0d after %0d requests, receive RSN %06h at B",
                                 vif[1].cycle, reuse, p.tx_rsn[0]));
    end
    bound    = ns_to_cycles(hrm_tb_knob::get64("REG_RNR_MIN", 1000)) + model.timer_slack() + 32;
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    kinds = '{1'b1};
    issue_kinds(p, kinds, len, txn);
    hold_delivery(txn[0], 1, deadline);
    errors = 0;
    while (errors == 0 && vif[1].cycle < deadline) begin
      @(posedge vif[1].clk);
      error_pdata(txn[0], t_err, errors);
    end
    if (errors == 0 || txn[0].answered) begin
      hrm_tb_log::error($sformatf("%s: no error PULL_DATA by cycle %0d, answered %0d, the case proves nothing",
                                  txn[0].name(), deadline, txn[0].answered));
      return;
    end

    // r + 1 at once beside the descriptor check, or after it. The check
    // polls past its bound, so that the log shows when the level returned.
    kinds = '{next_pull};
    fork
      if (!late) issue_kinds(p, kinds, len, next);
      begin
        t_free = 0;
        forever begin
          regs[1].read(hrm_pkg::REG_STATUS, status);
          free = status[28:16];
          if (free == hrm_tb_base_pkg::POOL) begin
            t_free = vif[1].cycle;
            break;
          end
          if (vif[1].cycle > t_err + wait_max) break;
        end
      end
    join
    t_ref = txn[0].pd_acked_at > t_err ? txn[0].pd_acked_at : t_err;
    hrm_tb_log::info($sformatf("%s presented at cycle %0d, error PULL_DATA at %0d, covered at B by an ACK at %0d; REG_STATUS.free at POOL from %0d",
                               txn[0].name(), txn[0].t_deliver_valid, t_err, txn[0].pd_acked_at, t_free));
    if (txn[0].pd_acked_at == 0) begin
      hrm_tb_log::error($sformatf("end 1: no ACK covering the error PULL_DATA of %s reached B within %0d cycles",
                                  txn[0].name(), wait_max));
    end else if (t_free == 0 || t_free > t_ref + bound) begin
      hrm_tb_log::error($sformatf("end 1: REG_STATUS.free %0s, expected %0d within REG_RNR_MIN plus two ticks (%0d cycles) of the later of the error PULL_DATA and its ACK at cycle %0d",
                                  t_free == 0 ? $sformatf("still %0d at cycle %0d with the ULP holding the pull", free, vif[1].cycle) :
                                                $sformatf("back at %0d only at cycle %0d, %0d cycles after", hrm_tb_base_pkg::POOL, t_free, t_free - t_ref),
                                  hrm_tb_base_pkg::POOL, bound, t_ref));
    end

    // the stale answer to r, then r + 1
    tgt[1].accept_next = 1;
    release_item(txn[0]);
    while (!txn[0].answered && vif[1].cycle < deadline + wait_max) @(posedge vif[1].clk);
    tgt[1].accept_next = 0;
    if (late) issue_kinds(p, kinds, len, next);
    wait_done();
    quiesce();
    expected_rsn(p, exp_rsn);
    oos = nacks_sent(1, p, 3, 0);
    hrm_tb_log::info($sformatf("%s: %0d deliveries, done %0d status %0d; %0d NACK_OOS from B; QUERY1 %06h",
                               next[0].name(), next[0].deliveries, next[0].done, next[0].status, oos, exp_rsn));
    if (oos != 0) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %0d NACK_OOS, expected none once the target timer had answered %s at the expected RSN",
                                  p.conn[1], oos, txn[0].name()));
    end
    if (exp_rsn != seq_add(next[0].rsn, 1)) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: expected RSN %06h after %s, expected %06h", p.conn[1], exp_rsn,
                                  next[0].name(), seq_add(next[0].rsn, 1)));
    end
    expect_outcome(txn, '{hrm_pkg::CPL_REMOTE_ERR}, '{1});
    expect_outcome(next, '{hrm_pkg::CPL_OK}, '{1});
    error_pdata(txn[0], t_err, errors);
    if (errors != 1) begin
      hrm_tb_log::error($sformatf("%s: %0d error PULL_DATA sent, expected one on a lossless link", txn[0].name(),
                                  errors));
    end
    check_oos();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // QUERY after a teardown in the RNR block
  // ===========================================================================

  // Ordered pull r, push r + 1 and pull r + 2 from A, all presented at B.
  // B's ULP then refuses r for PARK_US and the others by the ordered-RNR
  // rule, so B's receive side is in its RNR block with r and r + 2 parked,
  // and QUERY reads rx_idle 0. Both ends tear the pair down and set it up
  // again with a new generation. QUERY at both ends must then read both
  // sides open, idle, with the receive values of the SETUP, at once and
  // again once the delay of r has passed. No pull of the old generation is
  // delivered again, and the pair then carries TXNS requests from each end
  // (interface sections 9.3, 9.12, 12.5 and 13.4).
  task t_teardown_blocked_query();
    int unsigned     len     = hrm_tb_knob::get("LEN", 256);
    int unsigned     park_us = hrm_tb_knob::get("PARK_US", 20);
    longint unsigned deadline, t_down, t_end;
    bit [31:0]       q[5];
    int unsigned     seen[$];
    bit              kinds[$];
    hrm_tb_pair      p;
    hrm_tb_txn       txn[$];
    ordered_pair(p);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    kinds = '{1'b1, 1'b0, 1'b1};
    issue_kinds(p, kinds, len, txn);
    hold_delivery(txn[0], 1, deadline);
    while ((txn[1].deliveries == 0 || txn[2].deliveries == 0) && vif[1].cycle < deadline) @(posedge vif[1].clk);
    tgt[1].rnr_next.push_back(park_us);
    release_item(txn[0]);
    while ((txn[1].rnr_count == 0 || txn[2].rnr_count == 0) && vif[1].cycle < deadline) @(posedge vif[1].clk);
    if (txn[0].rnr_count != 1 || txn[1].rnr_count != 1 || txn[2].rnr_count != 1) begin
      hrm_tb_log::error($sformatf("RNR answers %0d %0d %0d, expected one each, the case proves nothing",
                                  txn[0].rnr_count, txn[1].rnr_count, txn[2].rnr_count));
      return;
    end
    t_end = txn[0].t_answer + park_cycles(park_us);
    regs[1].query(p.conn[1], q);
    hrm_tb_log::info($sformatf("end 1 conn %0d in the RNR block: QUERY0 %h QUERY1 %06h", p.conn[1], q[0], q[1]));
    if (q[0][5]) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: rx_idle 1 (QUERY0 %h) with %s parked in the RNR block",
                                  p.conn[1], q[0], txn[0].name()));
    end

    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    t_down = vif[1].cycle;
    foreach (txn[k]) seen.push_back(txn[k].deliveries);
    if (t_down + 2000 > t_end) begin
      hrm_tb_log::error($sformatf("teardown ended at cycle %0d, close to the end of the delay of %s at %0d, the case proves nothing",
                                  t_down, txn[0].name(), t_end));
      return;
    end
    for (int unsigned e = 0; e < 2; e++) begin
      regs[e].query(p.conn[e], q);
      hrm_tb_log::info($sformatf("end %0d conn %0d closed: QUERY0 %h", e, p.conn[e], q[0]));
      if (q[0][3:0] != 0 || q[0][23:16] != ((p.gen[e] + 1) & 8'hFF) || q[0][31:24] != ((p.gen[e] + 1) & 8'hFF)) begin
        hrm_tb_log::error($sformatf("end %0d conn %0d: QUERY0 %h after teardown, expected both sides closed and generation %02h",
                                    e, p.conn[e], q[0], (p.gen[e] + 1) & 8'hFF));
      end
    end

    renew_pairs();
    for (int unsigned e = 0; e < 2; e++) expect_fresh_query(e, p, "after SETUP");
    while (vif[1].cycle < t_end + model.timer_slack() + 500) @(posedge vif[1].clk);
    for (int unsigned e = 0; e < 2; e++) expect_fresh_query(e, p, "after the old delay");
    expect_no_redelivery(txn, seen, t_down);
    expect_outcome(txn, '{hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED, hrm_pkg::CPL_CLOSED}, '{1, 1, 1});

    traffic(txns);
    quiesce();
    check_oos();
    phase_checks(1'b1);
  endtask

endclass
