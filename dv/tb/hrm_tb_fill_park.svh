// =============================================================================
// hrm_tb_fill_park.svh : timed-out pulls parked behind a filled RSN
// =============================================================================

class hrm_tb_fill_park extends hrm_tb_parked;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // First filling RESYNC that A sent for request t, 0 if none yet
  function longint unsigned fill_sent_at(hrm_tb_pair p, hrm_tb_txn t);
    foreach (net[0].kept[k]) begin
      hrm_tb_pkt pk = net[0].kept[k];
      if (pk.ptype() == 8'h04 && !pk.f_full() && pk.rsn() == t.rsn && pk.dst_index() == p.conn[1]) begin
        return pk.t_first;
      end
    end
    return 0;
  endfunction

  // ===========================================================================
  // Timed-out pull parked behind a filled RSN
  // ===========================================================================

  // A sends pull r, push r + 1, pull r + 2 and pull r + 3 on an ordered
  // pair. The push reads its payload with a host-read error, and r + 2 is
  // issued only once the fill of r + 1 has left A, so B admits the fill
  // behind r while r waits at its ULP (interface section 9.7). B's ULP
  // answers r TRSP_RNR (1 us) and r + 2 and r + 3 by the ordered-RNR rule.
  // It accepts r when r comes back, which settles every RSN up to r + 1,
  // and holds r + 2 after its second delivery until the target timer has
  // answered it. STALE_GAP cycles after the error PULL_DATA it answers
  // r + 2 TRSP_ACCEPT, which is stale. r + 3 must then be delivered again
  // within REFUSED_BOUND cycles of the error PULL_DATA, QUERY1 at B must
  // read r + 4 once r + 3 is answered, and FILL_LATER requests issued after
  // that must each be delivered once (interface sections 9.3 and 9.10).
  task t_tgt_timer_fill_parked();
    int unsigned     len         = hrm_tb_knob::get("LEN", 256);
    int unsigned     later_count = hrm_tb_knob::get("FILL_LATER", 4);
    longint unsigned gap         = hrm_tb_knob::get64("STALE_GAP", 200);
    longint unsigned bound       = hrm_tb_knob::get64("REFUSED_BOUND", 20000);
    longint unsigned tmo, deadline;
    longint unsigned t_fill, t_error, t_again;
    int unsigned     first, errors, exp_rsn, oos;
    int unsigned     status[$], times[$];
    bit              kinds[$];
    bit              stalled;
    hrm_tb_pair      p;
    hrm_tb_txn       t;
    hrm_tb_txn       txn[$];
    hrm_tb_txn       later[$];

    ordered_pair(p);
    tmo      = ns_to_cycles(model.tgt_timeout_ns);
    deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSED_WAIT", 60000);
    first    = 0;
    foreach (model.all[k]) if (model.all[k].ini_end == 0 && !model.all[k].no_cpl) first++;

    // r at B's ULP, then the fill of r + 1 ahead of r + 2 and r + 3
    kinds        = '{1'b1, 1'b0, 1'b1, 1'b1};
    order_issued = 1'b0;
    order_go     = 1'b0;
    fork
      issue_pattern(p, kinds, len, 1, 2);
    join_none
    for (int unsigned k = 0; k < 2; k++) begin
      accepted_txn(0, first + k, t);
      txn.push_back(t);
    end
    hold_delivery(txn[0], 1, deadline);
    t_fill = 0;
    while (t_fill == 0 && vif[0].cycle < deadline) begin
      @(posedge vif[0].clk);
      t_fill = fill_sent_at(p, txn[1]);
    end
    order_go = 1'b1;
    for (int unsigned k = 2; k < 4; k++) begin
      accepted_txn(0, first + k, t);
      txn.push_back(t);
    end
    hold_delivery(txn[2], 1, deadline);
    hold_delivery(txn[3], 1, deadline);
    hrm_tb_log::info($sformatf("%s presented at cycle %0d, fill of %s sent at %0d, %s presented at %0d, %s at %0d",
                               txn[0].name(), txn[0].t_deliver_valid, txn[1].name(), t_fill, txn[2].name(),
                               txn[2].t_deliver_valid, txn[3].name(), txn[3].t_deliver_valid));
    if (t_fill == 0 || txn[0].deliveries != 1 || txn[2].deliveries != 1 || txn[3].deliveries != 1 ||
        txn[1].deliveries != 0 || vif[1].cycle + 1000 > txn[0].t_deliver_valid + tmo) begin
      hrm_tb_log::error($sformatf({"fill of %s sent at cycle %0d, deliveries %0d %0d %0d %0d at cycle %0d, ",
                                   "%s presented at %0d with REG_TGT_TIMEOUT %0d cycles, the case proves nothing"},
                                  txn[1].name(), t_fill, txn[0].deliveries, txn[1].deliveries,
                                  txn[2].deliveries, txn[3].deliveries, vif[1].cycle, txn[0].name(),
                                  txn[0].t_deliver_valid, tmo));
      return;
    end

    // r refused by choice, r + 2 and r + 3 by the rule
    tgt[1].rnr_next.push_back(1);
    release_item(txn[0]);
    release_item(txn[2]);
    release_item(txn[3]);
    while (!txn[3].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    if (txn[0].rnr_count != 1 || txn[2].rnr_count != 1 || txn[3].rnr_count != 1) begin
      hrm_tb_log::error($sformatf("RNR answers %0d %0d %0d, expected one each, the case proves nothing",
                                  txn[0].rnr_count, txn[2].rnr_count, txn[3].rnr_count));
      return;
    end

    // r accepted when it comes back, r + 2 held until its timer answers it
    hold_delivery(txn[2], 2, deadline);
    if (txn[0].final_rsp != hrm_pkg::TRSP_ACCEPT || txn[2].deliveries != 2) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: %s final answer %0d after %0d deliveries, %s delivered %0d times by cycle %0d, expected TRSP_ACCEPT and a second delivery",
                                  p.conn[1], txn[0].name(), txn[0].final_rsp, txn[0].deliveries,
                                  txn[2].name(), txn[2].deliveries, vif[1].cycle));
      return;
    end
    errors = 0;
    while (errors == 0 && vif[1].cycle < deadline) begin
      @(posedge vif[1].clk);
      error_pdata(txn[2], t_error, errors);
    end
    if (errors == 0 || txn[2].answered) begin
      hrm_tb_log::error($sformatf("%s: no error PULL_DATA by cycle %0d, answered %0d, the case proves nothing",
                                  txn[2].name(), vif[1].cycle, txn[2].answered));
      return;
    end
    while (vif[1].cycle < t_error + gap) @(posedge vif[1].clk);
    tgt[1].accept_next = 1;
    release_item(txn[2]);
    while (!txn[2].answered && vif[1].cycle < deadline) @(posedge vif[1].clk);
    tgt[1].accept_next = 0;

    // r + 3 goes out again and the block ends past it
    while (txn[3].deliveries < 2 && vif[1].cycle < t_error + bound) @(posedge vif[1].clk);
    t_again = txn[3].deliveries >= 2 ? txn[3].t_deliver_valid : 0;
    if (t_again == 0) begin
      expected_rsn(p, exp_rsn);
      oos = nacks_sent(1, p, 3, t_error);
      hrm_tb_log::error($sformatf({"end 1 conn %0d: %s not delivered again within %0d cycles of the error PULL_DATA ",
                                   "of %s at cycle %0d, expected RSN %06h, %0d NACK_OOS since, expected past rsn %06h"},
                                  p.conn[1], txn[3].name(), bound, txn[2].name(), t_error, exp_rsn, oos,
                                  txn[3].rsn));
      return;
    end
    while (!txn[3].answered && vif[1].cycle < deadline + bound) @(posedge vif[1].clk);
    expected_rsn(p, exp_rsn);
    hrm_tb_log::info($sformatf("%s: error PULL_DATA at cycle %0d, stale answer at %0d; %s presented again at %0d, answered at %0d; QUERY1 %06h",
                               txn[2].name(), t_error, txn[2].t_answer, txn[3].name(), t_again,
                               txn[3].t_answer, exp_rsn));
    if (exp_rsn != seq_add(txn[3].rsn, 1)) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: expected RSN %06h once %s was answered again, expected %06h",
                                  p.conn[1], exp_rsn, txn[3].name(), seq_add(txn[3].rsn, 1)));
    end

    // later requests admitted at their first arrival
    kinds.delete();
    for (int unsigned k = 0; k < later_count; k++) kinds.push_back(k % 2);
    issue_kinds(p, kinds, len, later);
    wait_done_or_stall(stalled);
    if (stalled) return;
    quiesce();
    expected_rsn(p, exp_rsn);
    if (later.size() > 0 && exp_rsn != seq_add(later[$].rsn, 1)) begin
      hrm_tb_log::error($sformatf("end 1 conn %0d: expected RSN %06h after %0d later requests, expected %06h",
                                  p.conn[1], exp_rsn, later.size(), seq_add(later[$].rsn, 1)));
    end
    expect_outcome(txn, '{hrm_pkg::CPL_OK, hrm_pkg::CPL_HOST_ERR, hrm_pkg::CPL_REMOTE_ERR, hrm_pkg::CPL_OK},
                   '{2, 0, 2, 2});
    foreach (later[k]) begin
      status.push_back(hrm_pkg::CPL_OK);
      times.push_back(1);
    end
    expect_outcome(later, status, times);
    check_oos();
    phase_checks(1'b1);
  endtask

endclass
