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
    longint unsigned req_key, push_key, refused_at;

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
    if (!mon.rsn_walk) hrm_tb_log::error("RSN_WALK is not set, so the case judges no order");

    // request pattern
    for (int unsigned k = 0; k < reqs; k++) begin
      if (kind == "rto_kept" || kind == "both_refused") kinds.push_back(k != 0);
      else kinds.push_back(k % 2);
    end
    if (kind != "fill_host") err_at = -1;

    // losses and answers set before the first request
    case (kind)
      "refused_walk", "fill_host": net[0].drop_psn[req_key] = 1;
      "fill_walk":                 net[0].drop_psn[req_key] = 1 << 20;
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
      issue_pattern(p, kinds, len, err_at, (kind == "both_refused") ? 1 : -1);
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
      "fill_walk": begin
        accepted_txn(0, 1, pull);
        while (!pull.done && vif[0].cycle < deadline) @(posedge vif[0].clk);
        net[0].drop_psn[req_key] = 0;
      end
      "kept_lost": begin
        while (mon.refusal_nacks[0] == 0 && vif[0].cycle < deadline) @(posedge vif[0].clk);
        net[0].drop_psn[push_key] = 1;
      end
      "both_refused": begin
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
                                "its kept RSN, %0d kept packets sent while the other window was refused"},
                               kind, nacks_at_a(p, 3), mon.refusal_nacks[0], rto, fills_sent(p, 1),
                               fills_sent(p, 0), mon.rsn_seg_count, mon.rsn_seg_base_opened,
                               mon.rsn_seg_rests, mon.rsn_seg_resends, mon.rsn_seg_mixed,
                               mon.rsn_ref_judged, mon.rsn_ref_below, mon.rsn_ref_kept_pairs));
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
      "kept_lost": begin
        if (lost_copies(p, 0, p.tx_data_psn[0], 1'b1) == 0 || !mon.refusal[0][p.id][1].valid) begin
          hrm_tb_log::error("the kept push was not lost while the request window was refused, the case proves nothing");
        end
      end
      default: ;
    endcase
    phase_checks(1'b1);
  endtask

endclass
