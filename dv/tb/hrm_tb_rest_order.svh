// =============================================================================
// hrm_tb_rest_order.svh : RSN order of the rest of a refused window
// =============================================================================

  // A refusal of the push-data or request window of an ordered connection
  // leaves the packets after its kept packet to be sent again, by the resend
  // that follows the kept packet's acknowledgment or by a walk. From the
  // NACK until that rest has been sent again up to its list tail, no resend
  // of the other window may leave with an RSN after one of the rest that is
  // still to be sent (interface section 6.4). While the window is refused
  // check_rsn_refusal judges the other window's resends against the kept
  // packet, so this check takes them once the window is no longer refused.
  // The first copy of each packet of the rest that leaves after then is
  // judged against every resend of the other window logged before it. That
  // copy may also be one taken before the NACK, but every resend logged
  // before it left before the rest copy as well. A resend counts only when
  // the packet lay after the kept packet of the slot when the resend left
  // and had not been sent since, because a later refusal that names an
  // earlier packet puts packets already sent again back into the rest.
  //
  // Exempt, by section 6.4:
  // * a resend that leaves within the backlog bound of section 10 after the
  //   NACK that opened the wait, counted as in rest_order_bound, which the
  //   scheduler may have taken before it,
  // * a kept packet or fill of the other window that fell due before a
  //   NACK_OOS or NACK_UNSYNC, or before the first resend of a base of a walk
  //   with no NACK (an RTO expiry), that reached the sender before the rest
  //   copy left, against that walk's resends,
  // * the newest packet of the other window while a probe can be sent
  //   (REG_TLP not 0), since a probe may leave at any time.
  // A fill made while its own window is refused is exempt only against that
  // window's kept packet, which is no packet of the rest.
  typedef struct {
    longint unsigned at;
    longint unsigned due;
    int unsigned     rsn;
    int unsigned     psn;
    int unsigned     kept;
    bit              queued;
    string           what;
  } rest_other_t;

  bit              rest_order_probe;
  bit              rest_order_open[longint unsigned];
  longint unsigned rest_order_from[longint unsigned];
  longint unsigned rest_order_held[longint unsigned];
  int              rest_order_tail[longint unsigned];
  rest_other_t     rest_order_other[longint unsigned][$];
  bit              rest_order_sent[longint unsigned];
  longint unsigned rest_order_waits;
  longint unsigned rest_order_judged;
  longint unsigned rest_order_others;
  longint unsigned rest_order_exempt;

  // A refusal of window w opens a wait unless one is open
  function void rest_order_start(int unsigned s, hrm_tb_pair p, int unsigned w, longint unsigned now);
    longint unsigned k = key(s, p, w, 0);
    if (!rsn_walk || !p.ordered || w > 1) return;
    rest_order_close(s, p, w);
    if (rest_order_open.exists(k) && rest_order_open[k]) return;
    rest_order_drop(s, p, w);
    rest_order_open[k] = 1'b1;
    rest_order_from[k] = now;
    rest_order_held[k] = tx_held[s];
    rest_order_tail[k] = -1;
    rest_order_waits++;
  endfunction

  function void rest_order_drop(int unsigned s, hrm_tb_pair p, int unsigned w);
    longint unsigned k = key(s, p, w, 0);
    longint unsigned gone[$];
    rest_order_open[k] = 1'b0;
    rest_order_other.delete(k);
    foreach (rest_order_sent[q]) if ((q & ~64'hFF_FFFF) == k) gone.push_back(q);
    foreach (gone[j]) rest_order_sent.delete(gone[j]);
  endfunction

  // The wait ends once the kept packet is acknowledged and the rest has
  // been sent again up to the list tail of that moment, or acknowledged.
  // A later refusal of the window keeps the wait open while that rest is
  // still outstanding.
  function void rest_order_close(int unsigned s, hrm_tb_pair p, int unsigned w);
    longint unsigned k = key(s, p, w, 0);
    refusal_t        r = refusal[s][p.id][w];
    if (!rest_order_open.exists(k) || !rest_order_open[k]) return;
    if (!r.valid || una[s][p.id][w] == next_psn[s][p.id][w] ||
        (rest_order_tail[k] >= 0 && seq_before(rest_order_tail[k], una[s][p.id][w]))) begin
      rest_order_drop(s, p, w);
      return;
    end
    if (!r.kept_acked) return;
    if (rest_order_tail[k] < 0) rest_order_tail[k] = int'(seq_add(r.hi, 24'hFF_FFFF));
    if (seq_before(rest_order_tail[k], una[s][p.id][w]) ||
        rest_order_sent.exists(key(s, p, w, rest_order_tail[k]))) begin
      rest_order_drop(s, p, w);
    end
  endfunction

  // Cycles after the NACK at cycle from within which a resend that starts
  // at cycle at may have been taken for sending before the NACK. The bound
  // of interface section 10 is counted with the packets of the end that
  // started in between, each of the largest size sent, because a packet
  // queued at the NACK leaves behind those alone.
  function longint unsigned rest_order_bound(int unsigned s, longint unsigned from,
                                             longint unsigned held_from, longint unsigned at);
    longint unsigned full  = backlog_bound(s, held_from, tx_held_first[s]);
    longint unsigned ahead = 0;
    longint unsigned count;
    ahead = rest_order_started(s, at) - rest_order_started(s, from + 1);
    count = 100 + 2 * read_latency +
            ((ahead + 1) * wire_most[s] * 1000 + hrm_tb_base_pkg::LINE_MB_PER_CYCLE - 1) /
            hrm_tb_base_pkg::LINE_MB_PER_CYCLE +
            (tx_held_first[s] > held_from ? tx_held_first[s] - held_from : 0);
    return count < full ? count : full;
  endfunction

  // Packets of end s that started before cycle at
  function longint unsigned rest_order_started(int unsigned s, longint unsigned at);
    int lo = 0;
    int hi = held_hist_at[s].size();
    while (lo < hi) begin
      int mid = (lo + hi) / 2;
      if (held_hist_at[s][mid] < at) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // The list tail at the kept packet's acknowledgment, taken at once
  // because a later refusal of the window overwrites the slot
  function void rest_order_acked(int unsigned s, hrm_tb_pair p, int unsigned w);
    longint unsigned k = key(s, p, w, 0);
    if (w > 1 || !rest_order_open.exists(k) || !rest_order_open[k]) return;
    rest_order_tail[k] = int'(seq_add(refusal[s][p.id][w].hi, 24'hFF_FFFF));
  endfunction

  // A walk of the connection that started after cycle due and no later
  // than cycle now: a NACK_OOS or NACK_UNSYNC that reached the sender, or
  // the first resend of a base of the walk open now
  function bit rest_order_walk_since(int unsigned s, hrm_tb_pair p, longint unsigned due,
                                     longint unsigned now);
    longint unsigned k = key(s, p, 3, 0);
    if (nack_arrival[s].exists(p.id)) begin
      foreach (nack_arrival[s][p.id][j]) begin
        if (nack_arrival[s][p.id][j] > due && nack_arrival[s][p.id][j] <= now) return 1'b1;
      end
    end
    return rsn_seg_open.exists(k) && rsn_seg_open[k] && rsn_seg_trig_base[k] && rsn_seg_trig[k] > due;
  endfunction

  // Every resend of the push-data or request window of an ordered pair,
  // after the RSN order checks of check_rsn_refusal and check_rsn_walk
  function void check_rest_order(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, bit kept,
                                 string where);
    for (int unsigned x = 0; x < 2; x++) rest_order_close(s, p, x);
    rest_order_judge(s, p, pk, w, where);
    rest_order_note(s, p, pk, w, kept);
  endfunction

  // A copy of the rest of window w
  function void rest_order_judge(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    longint unsigned k    = key(s, p, w, 0);
    longint unsigned pkey = key(s, p, w, pk.psn());
    longint unsigned now  = pk.t_first;
    refusal_t        r    = refusal[s][p.id][w];
    string           names[2] = '{"push-data", "request"};
    int              worst;
    longint unsigned last = 0;
    if (!rest_order_open.exists(k) || !rest_order_open[k] || !r.valid || !r.rsn_known) return;
    if (refused(r, now) || !seq_before(r.kept, pk.psn())) return;
    if (seq_before(pk.psn(), una[s][p.id][w])) return;
    if (rest_order_sent.exists(pkey)) return;
    rest_order_sent[pkey] = 1'b1;
    rest_order_judged++;
    if (sent.exists(pkey) && sent[pkey].size() > 0) last = sent[pkey][sent[pkey].size() - 1].t_first;
    worst = -1;
    if (rest_order_other.exists(k)) foreach (rest_order_other[k][j]) begin
      rest_other_t y = rest_order_other[k][j];
      if (!seq_before(pk.rsn(), y.rsn) || !seq_before(y.kept, pk.psn()) || y.at <= last) continue;
      if (y.queued && rest_order_walk_since(s, p, y.due, now)) begin
        rest_order_exempt++;
        hrm_tb_log::info($sformatf("%s: after rsn %06h of the %s window, not judged because that kept packet or fill fell due at cycle %0d, before the walk that sends this copy",
                                   where, y.rsn, names[1 - w], y.due));
        continue;
      end
      if (worst < 0 || seq_before(rest_order_other[k][worst].rsn, y.rsn)) worst = j;
    end
    if (worst >= 0) begin
      rest_other_t y = rest_order_other[k][worst];
      hrm_tb_log::error($sformatf("%s: rest of the refused %s window (kept psn %06h, NACK at cycle %0d) sent again with rsn %06h after %s psn %06h rsn %06h of the %s window at cycle %0d, not in RSN order",
                                  where, names[w], r.kept, rest_order_from[k], pk.rsn(), y.what,
                                  y.psn, y.rsn, names[1 - w], y.at));
    end
  endfunction

  // A resend of window w beside the rest of the other window
  function void rest_order_note(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, bit kept);
    int unsigned     x   = 1 - w;
    longint unsigned k   = key(s, p, x, 0);
    longint unsigned now = pk.t_first;
    refusal_t        r   = refusal[s][p.id][x];
    rest_other_t     y;
    longint unsigned latest;
    if (!rest_order_open.exists(k) || !rest_order_open[k] || !r.valid || !r.rsn_known) return;
    if (refused(r, now) || !seq_before(r.kept_rsn, pk.rsn())) return;
    if (seq_before(pk.psn(), una[s][p.id][w])) return;
    if (rest_order_probe && pk.psn() == seq_add(next_psn[s][p.id][w], 24'hFF_FFFF)) return;
    if (now <= rest_order_from[k] + rest_order_bound(s, rest_order_from[k], rest_order_held[k], now)) return;
    y.at     = now;
    y.rsn    = pk.rsn();
    y.psn    = pk.psn();
    y.kept   = r.kept;
    y.due    = queued_first ? queued_due(s, p, pk, w, kept, latest) : 0;
    y.queued = y.due != 0;
    y.what   = kept ? "the kept packet" : pk.ptype() == 8'h04 ? "a fill" :
               (rsn_seg_open.exists(key(s, p, 3, 0)) && rsn_seg_open[key(s, p, 3, 0)]) ?
               "a walk resend" : "a resend";
    rest_order_other[k].push_back(y);
    rest_order_others++;
  endfunction

  function string rest_order_summary();
    return $sformatf("%0d refusals opened a wait for the rest of their window, %0d copies of a rest judged against %0d resends of the other window, %0d pairs exempt as due before the walk of the rest copy",
                     rest_order_waits, rest_order_judged, rest_order_others, rest_order_exempt);
  endfunction

  // A walk copy dropped as one the scheduler may have taken before the
  // NACK may as well have been the walk's own, so a later resend of that
  // PSN at its window's base is read as a walk that starts again there
  bit rsn_seg_dropped[longint unsigned][longint unsigned];

  function bit rsn_seg_was_dropped(longint unsigned k, longint unsigned pk_key);
    if (!rsn_seg_dropped.exists(k) || !rsn_seg_dropped[k].exists(pk_key)) return 1'b0;
    rsn_seg_dropped.delete(k);
    return 1'b1;
  endfunction
