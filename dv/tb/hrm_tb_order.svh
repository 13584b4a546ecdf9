// =============================================================================
// hrm_tb_order.svh : RSN order of resends on ordered connections
// =============================================================================

class hrm_tb_order extends hrm_tb_defects;

  // set once every request of the pattern has been accepted, and the
  // release of the requests held back by the pattern
  bit order_issued;
  bit order_go;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // A issues pushes (0) and pulls (1) on one pair, each accepted before the
  // next is presented, so their RSNs follow the pattern. The push at index
  // err_at reads its payload with a host-read error, and the requests from
  // index hold_at on wait for order_go.
  task issue_pattern(hrm_tb_pair p, bit kinds[$], int unsigned len, int err_at, int hold_at);
    foreach (kinds[k]) begin
      int unsigned taken = ini[0].accepted;
      if (int'(k) == hold_at) while (!order_go) @(posedge vif[0].clk);
      if (int'(k) == err_at) ini[0].err_pct = 100;
      ini[0].plan_one(p, kinds[k], len);
      ini[0].err_pct = 0;
      while (ini[0].accepted == taken) @(posedge vif[0].clk);
    end
    order_issued = 1'b1;
  endtask

  // Every transmission by A of one PSN that the link dropped
  function int unsigned lost_copies(hrm_tb_pair p, int unsigned w, int unsigned psn, bit retx);
    int unsigned n = 0;
    foreach (net[0].lost[k]) begin
      hrm_tb_pkt pk = net[0].lost[k];
      if (pk.dst_index() == p.conn[1] && pk.win() == int'(w) && pk.psn() == psn && pk.f_retx() == retx) n++;
    end
    return n;
  endfunction

  // Filling RESYNCs A sent in a window of the pair
  function int unsigned fills_sent(hrm_tb_pair p, int unsigned w);
    int unsigned n = 0;
    foreach (mon.sent[k]) begin
      foreach (mon.sent[k][j]) begin
        hrm_tb_pkt pk = mon.sent[k][j];
        if (pk.src == 0 && pk.ptype() == 8'h04 && !pk.f_full() && pk.win() == int'(w) &&
            pk.dst_index() == p.conn[1]) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  // Resends by A in a window of the pair after a cycle
  function int unsigned resends_after(hrm_tb_pair p, int unsigned w, longint unsigned after);
    int unsigned n = 0;
    foreach (mon.sent[k]) begin
      foreach (mon.sent[k][j]) begin
        hrm_tb_pkt pk = mon.sent[k][j];
        if (pk.src == 0 && pk.f_retx() && pk.win() == int'(w) && pk.dst_index() == p.conn[1] &&
            pk.t_first > after) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  // NACK_RNR and NACK_RESOURCE that reached A in a window of the pair
  function int unsigned refusals_at_a(hrm_tb_pair p, int unsigned w);
    int unsigned     n = 0;
    longint unsigned k = mon.key(0, p, w, 0);
    foreach (mon.refusal_rx_at[q]) begin
      if ((q & ~64'hFF_FFFF) == k) n += mon.refusal_rx_at[q].size();
    end
    return n;
  endfunction

  // PSNs of the push-data and request windows that A sent again more than
  // once between two cycles
  function int unsigned resent_twice(hrm_tb_pair p, longint unsigned from, longint unsigned till);
    int unsigned n = 0;
    foreach (mon.sent[k]) begin
      int unsigned copies = 0;
      foreach (mon.sent[k][j]) begin
        hrm_tb_pkt pk = mon.sent[k][j];
        if (pk.src == 0 && pk.f_retx() && pk.win() inside {0, 1} && pk.dst_index() == p.conn[1] &&
            pk.t_first > from && pk.t_first < till) begin
          copies++;
        end
      end
      if (copies > 1) begin
        hrm_tb_log::info($sformatf("sent again %0d times between cycles %0d and %0d: %s", copies,
                                   from, till, mon.sent[k][0].describe()));
        n++;
      end
    end
    return n;
  endfunction

  // NACK_UNSYNC from B's connection naming a packet A sent, which the wire
  // monitor takes as one that reached A
  task inject_unsync(hrm_tb_pair p, hrm_tb_pkt named);
    hrm_tb_pkt pk = blank(1, 32);
    put_cid(pk, p, 0);
    pk.b[4] = 8'h07;
    pk.b[5] = {4'b0, 2'(named.win()), 2'b0};
    pk.b[6] = 8'd5;
    put(pk, 9, 3, named.psn());
    put(pk, 13, 3, named.rsn());
    put(pk, 24, 4, named.src_handle());
    net[1].inject.push_back(pk);
    while (net[1].inject.size() > 0 || net[1].out != null) @(posedge vif[0].clk);
    mon.walk_nack(0, p, vif[0].cycle, 5);
  endtask

  function int unsigned nacks_at_a(hrm_tb_pair p, int unsigned kind);
    int unsigned n = 0;
    if (!mon.nack_arrival_kind[0].exists(p.id)) return 0;
    foreach (mon.nack_arrival_kind[0][p.id][k]) if (mon.nack_arrival_kind[0][p.id][k] == kind) n++;
    return n;
  endfunction

  // ===========================================================================
  // Resends beside refusals, walks and fills
  // ===========================================================================

  // One ordered pair, A pushes and pulls ORDER_REQS times in turn, push
  // first (pulls only after the first push where the kind says so). With
  // RSN_WALK set the wire monitor judges the RSN order of every resend of
  // the push-data and request windows (section 3.1), and the scoreboard
  // checks that every transaction completes once. ORDER_KIND selects the
  // situation:
  //
  //   refused_walk  The first PULL_REQ is lost once, so the push after it
  //                 draws NACK_OOS and both windows are walked. B's ULP
  //                 answers the pushes delivered in the next ORDER_RNR_WINDOW
  //                 cycles TRSP_RNR, which refuses the push-data window while
  //                 the request walk runs.
  //   rto_kept      Push, then pulls whose first copies are all lost. B's ULP
  //                 answers the push TRSP_RNR, and the RTO expires while the
  //                 kept push waits out its delay, so the request walk must
  //                 wait for it.
  //   both_refused  Push, then pulls once the push is answered TRSP_RNR
  //                 with a long delay. The pulls arrive in the RNR block and
  //                 are refused with the shorter REG_RNR_MIN, so the kept
  //                 PULL_REQ must wait for the kept push.
  //   fill_walk     The first PULL_REQ is lost until its pull times out, so
  //                 its filling RESYNC leaves while NACK_OOS walks of the
  //                 other requests repeat every REG_OOS_IVL.
  //   fill_host     The first PULL_REQ is lost once and the push at
  //                 ORDER_ERR_AT reads with a host-read error, so its fill
  //                 meets the walks after NACK_OOS.
  //   kept_lost     The first push is answered TRSP_RNR and the link loses
  //                 its kept copy, while the pulls after it are refused in
  //                 the RNR block.
  //   kept_again    A pull, then pushes and pulls in turn, issued once B's
  //                 ULP has answered the pull TRSP_RNR. They arrive in the
  //                 RNR block and draw refusals of REG_RNR_MIN in both
  //                 windows for the whole delay, so every kept packet is
  //                 refused again. The kept push has the earlier RSN.
  //   kept_again_pull  The same with two pulls first, so the kept PULL_REQ
  //                 has the earlier RSN.
  //   rto_wait      Push, two pulls, push r, then pulls and pushes in turn.
  //                 B's ULP answers push r TRSP_RNR, the first copies of the
  //                 requests after it are lost, and B's ACKs are held until
  //                 the kept push has left again. The RTO walk resends the
  //                 requests before r, waits at r through further expiries,
  //                 which must neither retry nor restart the walk
  //                 (REG_RETRY_LIMIT 2), and goes on after the kept push.
  //   unsync_refused  The same requests and losses, with a NACK_UNSYNC in
  //                 place of the RTO, injected once the push-data window is
  //                 refused.
  //   fill_both     fill_walk, and the push at ORDER_ERR_AT reads with a
  //                 host-read error, so fills of both windows meet the walks.
  task t_rsn_order();
    string           kind   = hrm_tb_knob::get_str("ORDER_KIND", "refused_walk");
    int unsigned     reqs   = hrm_tb_knob::get("ORDER_REQS", 16);
    int unsigned     len    = hrm_tb_knob::get("LEN", 4096);
    int unsigned     rnr_us = hrm_tb_knob::get("ORDER_RNR_US", 20);
    int              err_at = hrm_tb_knob::get("ORDER_ERR_AT", 6);
    longint unsigned window = hrm_tb_knob::get64("ORDER_RNR_WINDOW", 4000);
    longint unsigned limit  = hrm_tb_knob::get64("ORDER_WAIT", 400000);
    hrm_tb_pair      p;
    hrm_tb_txn       first, pull;
    bit              kinds[$];
    longint unsigned rto0, rto_at_kept, rto, deadline;
    longint unsigned req_key, push_key, refused_at, kept_left, unsync_at;
    int unsigned     full0;

    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b1;
    setup_all();
    p        = pairs[0];
    deadline = vif[0].cycle + limit;
    req_key  = mon.key(0, p, 1, p.tx_req_psn[0]);
    push_key = mon.key(0, p, 0, p.tx_data_psn[0]);
    regs[0].read_stat(hrm_pkg::ST_RTO, rto0);
    rto_at_kept = 0;
    refused_at  = 0;
    kept_left   = 0;
    unsync_at   = 0;
    full0       = mon.full_resyncs[0];
    if (!mon.rsn_walk) hrm_tb_log::error("RSN_WALK is not set, so the case judges no order");

    // request pattern
    for (int unsigned k = 0; k < reqs; k++) begin
      case (kind)
        "rto_kept", "both_refused":   kinds.push_back(k != 0);
        "kept_again":                 kinds.push_back(k % 2 == 0);
        "kept_again_pull":            kinds.push_back(k == 0 || k % 2 == 1);
        "rto_wait", "unsync_refused": kinds.push_back(k == 1 || k == 2 || (k >= 4 && k % 2 == 0));
        default:                      kinds.push_back(k % 2);
      endcase
    end
    if (kind != "fill_host" && kind != "fill_both") err_at = -1;

    // losses and answers set before the first request
    case (kind)
      "refused_walk", "fill_host": net[0].drop_psn[req_key] = 1;
      "fill_walk", "fill_both":    net[0].drop_psn[req_key] = 1 << 20;
      "kept_again", "kept_again_pull": tgt[1].rnr_next.push_back(rnr_us);
      "rto_wait", "unsync_refused": begin
        tgt[1].rnr_rsn[seq_add(p.tx_rsn[0], 3)] = rnr_us;
        for (int unsigned k = 2; k < reqs; k++) begin
          net[0].drop_psn[mon.key(0, p, 0, seq_add(p.tx_data_psn[0], k))] = 1;
          net[0].drop_psn[mon.key(0, p, 1, seq_add(p.tx_req_psn[0], k))] = 1;
        end
        net[1].ack_hold_until = deadline;
      end
      "rto_kept": begin
        for (int unsigned k = 0; k + 1 < reqs; k++) begin
          net[0].drop_psn[mon.key(0, p, 1, seq_add(p.tx_req_psn[0], k))] = 1;
        end
        tgt[1].rnr_next.push_back(rnr_us);
      end
      "both_refused", "kept_lost": tgt[1].rnr_next.push_back(rnr_us);
      default: hrm_tb_log::error($sformatf("unknown ORDER_KIND %s", kind));
    endcase
    order_issued = 1'b0;
    order_go     = 1'b0;
    fork
      issue_pattern(p, kinds, len, err_at,
                    (kind inside {"both_refused", "kept_again", "kept_again_pull"}) ? 1 : -1);
    join_none
    accepted_txn(0, 0, first);

    // inputs that follow the first answers
    case (kind)
      "refused_walk": begin
        while (!first.answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
        tgt[1].rnr_only_conn = p.conn[1];
        tgt[1].rnr_until     = vif[0].cycle + window;
        while (!mon.refusal[0][p.id][0].valid && vif[0].cycle < deadline) @(posedge vif[0].clk);
        refused_at = vif[0].cycle;
      end
      "fill_walk", "fill_both": begin
        accepted_txn(0, 1, pull);
        while (!pull.done && vif[0].cycle < deadline) @(posedge vif[0].clk);
        net[0].drop_psn[req_key] = 0;
      end
      "rto_wait", "unsync_refused": begin
        while (!mon.refusal[0][p.id][0].valid && vif[0].cycle < deadline) @(posedge vif[0].clk);
        refused_at = vif[0].cycle;
        if (kind == "unsync_refused") begin
          repeat (100) @(posedge vif[0].clk);
          inject_unsync(p, mon.sent[push_key][0]);
          unsync_at = vif[0].cycle;
        end
        while (mon.refusal[0][p.id][0].left_at <= mon.refusal[0][p.id][0].nack_at &&
               vif[0].cycle < deadline) begin
          @(posedge vif[0].clk);
        end
        kept_left = mon.refusal[0][p.id][0].left_at;
        regs[0].read_stat(hrm_pkg::ST_RTO, rto_at_kept);
        rto_at_kept -= rto0;
        net[1].release_acks();
      end
      "kept_lost": begin
        while (mon.refusal_nacks[0] == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
        net[0].drop_psn[push_key] = 1;
      end
      "both_refused", "kept_again", "kept_again_pull": begin
        while (!first.answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
        order_go = 1'b1;
      end
      "rto_kept": begin
        while (!mon.refusal[0][p.id][0].kept_sent && vif[0].cycle < deadline) @(posedge vif[0].clk);
        regs[0].read_stat(hrm_pkg::ST_RTO, rto_at_kept);
        rto_at_kept -= rto0;
      end
      default: ;
    endcase
    while (!order_issued && vif[0].cycle < deadline) @(posedge vif[0].clk);
    if (!order_issued) hrm_tb_log::error($sformatf("A took only %0d of %0d requests", ini[0].accepted, reqs));
    wait_done();
    quiesce();

    // what the case must have provoked
    regs[0].read_stat(hrm_pkg::ST_RTO, rto);
    rto -= rto0;
    hrm_tb_log::info($sformatf({"%s: %0d NACK_OOS and %0d refusals reached A, %0d RTO expiries, ",
                                "%0d filling RESYNCs of the request and %0d of the push-data window; ",
                                "%0d walks judged (%0d opened by a base, %0d rests of refused windows), ",
                                "%0d resends judged in walks, %0d after one of the other window; ",
                                "%0d resends while the other window was refused, %0d of them below ",
                                "its kept RSN, %0d kept packets sent while the other window was refused; ",
                                "%0d walks paused at a kept packet, %0d of them judged on after it; ",
                                "%0d walk copies of the rest of a refused window, %0d sent again after the kept packet's acknowledgment; ",
                                "%0d kept packets and first fills judged in walks, %0d resends not judged against one that fell due before the walk's NACK ",
                                "or first resend of a base, %0d of them in walks opened by a base, %0d kept packets and fills ",
                                "not judged against one that fell due first, %0d kept copies that more than one end of a ",
                                "delay may have queued, %0d sends after a NACK that may have been taken before it, ",
                                "%0d later fill copies judged both as the queued fill and as a walk step"},
                               kind, nacks_at_a(p, 3), mon.refusal_nacks[0], rto, fills_sent(p, 1),
                               fills_sent(p, 0), mon.rsn_seg_count, mon.rsn_seg_base_opened,
                               mon.rsn_seg_rests, mon.rsn_seg_resends, mon.rsn_seg_mixed,
                               mon.rsn_ref_judged, mon.rsn_ref_below, mon.rsn_ref_kept_pairs,
                               mon.rsn_seg_paused, mon.rsn_seg_resumed, mon.rest_walked_count,
                               mon.rest_judged, mon.rsn_first_seen, mon.rsn_first_apart,
                               mon.rsn_first_base_apart, mon.rsn_first_pairs_apart, mon.rsn_kept_either,
                               mon.rsn_seg_leftovers, mon.rsn_fill_either));
    hrm_tb_log::info(mon.rest_order_summary());
    case (kind)
      "refused_walk": begin
        int unsigned later = resends_after(p, 1, refused_at);
        hrm_tb_log::info($sformatf("%0d resends of the request window after the first push-data refusal reached A at cycle %0d",
                                   later, refused_at));
        if (nacks_at_a(p, 3) == 0 || refused_at == 0 || later == 0) begin
          hrm_tb_log::error("no push-data refusal met a resend of the request window after NACK_OOS, the case proves nothing");
        end
      end
      "rto_kept": begin
        hrm_tb_log::info($sformatf("%0d RTO expiries at A before the kept push left again", rto_at_kept));
        if (rto_at_kept == 0) begin
          hrm_tb_log::error("no RTO expiry while the kept push waited out its delay, the case proves nothing");
        end
      end
      "both_refused": begin
        if (!mon.refusal[0][p.id][1].valid || mon.rsn_ref_kept_pairs == 0) begin
          hrm_tb_log::error("no kept packet left while the other window was refused, the case proves nothing");
        end
      end
      "fill_walk", "fill_host": begin
        int unsigned w = (kind == "fill_walk") ? 1 : 0;
        if (fills_sent(p, w) == 0 || nacks_at_a(p, 3) == 0 || mon.rsn_seg_mixed == 0) begin
          hrm_tb_log::error("no filling RESYNC beside walks of both windows after NACK_OOS, the case proves nothing");
        end
      end
      "fill_both": begin
        if (fills_sent(p, 0) == 0 || fills_sent(p, 1) == 0 || nacks_at_a(p, 3) == 0 ||
            mon.rsn_seg_mixed == 0) begin
          hrm_tb_log::error("no filling RESYNCs of both windows beside walks after NACK_OOS, the case proves nothing");
        end
      end
      "kept_again", "kept_again_pull": begin
        int unsigned pushes = refusals_at_a(p, 0);
        int unsigned pulls  = refusals_at_a(p, 1);
        hrm_tb_log::info($sformatf("%0d refusals of the push-data window and %0d of the request window reached A",
                                   pushes, pulls));
        if (pushes < 2 || pulls < 2 || mon.rsn_ref_kept_pairs < 2) begin
          hrm_tb_log::error("the kept packets of both windows were not refused again while the other window was refused, the case proves nothing");
        end
      end
      "rto_wait", "unsync_refused": begin
        longint unsigned from   = (kind == "rto_wait") ? refused_at : unsync_at;
        int unsigned     waited = resends_after(p, 1, from) - resends_after(p, 1, kept_left);
        int unsigned     went_on = resends_after(p, 1, kept_left);
        int unsigned     twice  = resent_twice(p, from, kept_left);
        hrm_tb_log::info($sformatf("%s: push-data refused at cycle %0d, kept push sent again at cycle %0d; %0d request resends before it and %0d after it, %0d RTO expiries counted before it, %0d full RESYNCs",
                                   kind, refused_at, kept_left, waited, went_on, rto_at_kept,
                                   mon.full_resyncs[0] - full0));
        if (twice > 0) begin
          hrm_tb_log::error($sformatf("%0d PSNs sent again more than once while the walk waited for the kept push, so the walk was started again (interface 6.4)",
                                      twice));
        end
        if (kept_left == 0 || waited == 0 || went_on == 0 || mon.rsn_seg_resumed == 0) begin
          hrm_tb_log::error("no request walk waited at the kept push and went on after it, the case proves nothing");
        end
        if (kind == "rto_wait" && rto_at_kept == 0) begin
          hrm_tb_log::error("no RTO expiry before the kept push left again, the case proves nothing");
        end
        if (kind == "unsync_refused" && mon.full_resyncs[0] == full0) begin
          hrm_tb_log::error("A sent no full RESYNC for the NACK_UNSYNC, the case proves nothing");
        end
      end
      "kept_lost": begin
        if (lost_copies(p, 0, p.tx_data_psn[0], 1'b1) == 0 || !mon.refusal[0][p.id][1].valid) begin
          hrm_tb_log::error("the kept push was not lost while the request window was refused, the case proves nothing");
        end
      end
      default: ;
    endcase
    phase_checks(1'b1);
  endtask

  `include "hrm_tb_order_rest.svh"

endclass
