// =============================================================================
// hrm_tb_order_rest.svh : rest of a refused window beside a walk
// =============================================================================

  // NACK from B's end of a pair naming a packet that A sent. The wire
  // monitor takes it as it reaches A.
  task inject_nack(hrm_tb_pair p, hrm_tb_pkt named, int unsigned kind, int unsigned rsn,
                   int unsigned retry_ns);
    hrm_tb_pkt pk = blank(1, 32);
    pk.injected = 1'b0;
    put_cid(pk, p, 0);
    pk.b[4] = 8'h07;
    pk.b[5] = {4'b0, 2'(named.win()), 2'b0};
    pk.b[6] = 8'(kind);
    put(pk, 9, 3, named.psn());
    put(pk, 13, 3, rsn);
    put(pk, 16, 4, retry_ns);
    put(pk, 24, 4, named.src_handle());
    net[1].inject.push_back(pk);
    while (net[1].inject.size() > 0 || net[1].out != null) @(posedge vif[0].clk);
  endtask

  // First departure after a cycle of a packet that A sent in a window
  function longint unsigned left_after(hrm_tb_pair p, int unsigned w, int unsigned psn,
                                       longint unsigned after);
    longint unsigned k = mon.key(0, p, w, psn);
    if (!mon.sent.exists(k)) return 0;
    foreach (mon.sent[k][j]) if (mon.sent[k][j].t_first > after) return mon.sent[k][j].t_first;
    return 0;
  endfunction

  // One ordered pair. A pushes and pulls ORDER_REQS times in turn, push
  // first, and the link loses the first copy of each, so B acknowledges
  // nothing. Once all have left, B's end refuses the second push with
  // NACK_RNR (ORDER_RNR_NS) and then sends NACK_OOS with the first RSN
  // expected, both injected. B's ACKs are held until the second push sent
  // again reaches B. Every request is then sent again once, and no exception
  // of interface section 6.4 applies: nothing is queued at the NACK_OOS and
  // the kept push falls due after it. The first copies after the NACK_OOS
  // must therefore leave in RSN order, the rest of the push-data window
  // among the pulls. The wire monitor judges the same with RSN_WALK set.
  task t_rsn_order_rest();
    int unsigned     reqs     = hrm_tb_knob::get("ORDER_REQS", 7);
    int unsigned     len      = hrm_tb_knob::get("LEN", 4096);
    int unsigned     retry_ns = hrm_tb_knob::get("ORDER_RNR_NS", 3000);
    longint unsigned limit    = hrm_tb_knob::get64("ORDER_WAIT", 400000);
    hrm_tb_pair      p;
    hrm_tb_pkt       first[$];
    hrm_tb_pkt       kept, named;
    bit              kinds[$];
    int unsigned     psn[2];
    longint unsigned deadline, rnr_at, oos_at, kept_at, acked_at;
    longint unsigned order_at[$];
    int unsigned     order_rsn[$];
    string           seen;
    int              out_of_order;

    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p        = pairs[0];
    deadline = vif[0].cycle + limit;
    if (!mon.rsn_walk) hrm_tb_log::error("RSN_WALK is not set, so the monitor judges no order");
    if (reqs < 5) hrm_tb_log::error($sformatf("ORDER_REQS %0d leaves no rest after the kept push", reqs));

    // first copies lost, B's ACKs held
    psn = '{p.tx_data_psn[0], p.tx_req_psn[0]};
    for (int unsigned k = 0; k < reqs; k++) begin
      kinds.push_back(k % 2);
      net[0].drop_psn[mon.key(0, p, k % 2, psn[k % 2])] = 1;
      psn[k % 2] = seq_add(psn[k % 2], 1);
    end
    net[1].ack_hold_until = deadline;
    order_issued = 1'b0;
    order_go     = 1'b0;
    fork
      issue_pattern(p, kinds, len, -1, -1);
    join_none

    // every first copy on the wire and A quiet
    psn = '{p.tx_data_psn[0], p.tx_req_psn[0]};
    for (int unsigned k = 0; k < reqs; k++) begin
      longint unsigned sent_key = mon.key(0, p, k % 2, psn[k % 2]);
      while ((!mon.sent.exists(sent_key) || mon.sent[sent_key].size() == 0) && vif[0].cycle < deadline) begin
        @(posedge vif[0].clk);
      end
      if (vif[0].cycle >= deadline) begin
        hrm_tb_log::error($sformatf("A sent only %0d of %0d requests", k, reqs));
        return;
      end
      first.push_back(mon.sent[sent_key][0]);
      psn[k % 2] = seq_add(psn[k % 2], 1);
    end
    while (vif[0].cycle < mon.last_activity + 2000) @(posedge vif[0].clk);

    // refusal of the second push, then NACK_OOS at the first RSN
    kept = first[2];
    inject_nack(p, kept, 1, kept.rsn(), retry_ns);
    rnr_at = vif[0].cycle;
    if (!mon.refusal[0][p.id][0].valid || mon.refusal[0][p.id][0].kept != kept.psn()) begin
      hrm_tb_log::error($sformatf("A's monitor took no refusal of psn %06h at cycle %0d", kept.psn(), rnr_at));
    end
    repeat (50) @(posedge vif[0].clk);
    named = first[1];
    inject_nack(p, named, 3, first[0].rsn(), 0);
    oos_at = vif[0].cycle;
    hrm_tb_log::info($sformatf("NACK_RNR for rsn %06h (%0d ns) reached A at cycle %0d, NACK_OOS at rsn %06h at cycle %0d",
                               kept.rsn(), retry_ns, rnr_at, first[0].rsn(), oos_at));

    // B acknowledges once the kept push sent again has reached it
    while (!mon.rcvd.exists(mon.key(0, p, 0, kept.psn())) && vif[0].cycle < deadline) @(posedge vif[0].clk);
    acked_at = vif[0].cycle;
    net[1].release_acks();
    while (!order_issued && vif[0].cycle < deadline) @(posedge vif[0].clk);
    wait_done();
    quiesce();

    // first copies after the NACK_OOS, in the order they left
    foreach (first[k]) begin
      longint unsigned at = left_after(p, first[k].win(), first[k].psn(), oos_at);
      int unsigned     j  = 0;
      if (at == 0) begin
        hrm_tb_log::error($sformatf("rsn %06h was not sent again after the NACK_OOS, the case proves nothing",
                                    first[k].rsn()));
        continue;
      end
      while (j < order_at.size() && order_at[j] <= at) j++;
      order_at.insert(j, at);
      order_rsn.insert(j, first[k].rsn());
    end
    kept_at = left_after(p, 0, kept.psn(), oos_at);
    seen    = "";
    out_of_order = -1;
    foreach (order_rsn[j]) begin
      seen = {seen, $sformatf(" %06h@%0d", order_rsn[j], order_at[j] - oos_at)};
      if (j > 0 && out_of_order < 0 && seq_before(order_rsn[j], order_rsn[j - 1])) out_of_order = j;
    end
    hrm_tb_log::info($sformatf("first copies after the NACK_OOS (rsn@cycles after it):%s; kept push sent again %0d cycles after the NACK_RNR, reached B at cycle %0d",
                               seen, kept_at - rnr_at, acked_at));
    hrm_tb_log::info(mon.rest_order_summary());
    if (out_of_order >= 0) begin
      hrm_tb_log::error($sformatf("rsn %06h was sent again at cycle %0d, after rsn %06h at cycle %0d, so the resends after the NACK_OOS left out of RSN order (interface section 6.4)",
                                  order_rsn[out_of_order], order_at[out_of_order],
                                  order_rsn[out_of_order - 1], order_at[out_of_order - 1]));
    end
    if (kept_at == 0 || kept_at + 2 < rnr_at + ns_to_cycles(retry_ns)) begin
      hrm_tb_log::error("the kept push did not wait out its refusal delay, the case proves nothing");
    end
    if (nacks_at_a(p, 3) == 0 || mon.refusal_nacks[0] == 0) begin
      hrm_tb_log::error("no NACK_OOS or no refusal reached A, the case proves nothing");
    end
    phase_checks(1'b1);
  endtask
