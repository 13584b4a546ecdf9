// =============================================================================
// hrm_tb_model.svh : transaction-level reference model and scoreboard
// =============================================================================

// =============================================================================
// Connection pair
// =============================================================================

// One connection as both ends see it. Index 0 is end A, 1 is end B. The
// transmit values of one end are the receive values of the other.
class hrm_tb_pair;
  typedef struct {
    int unsigned rsn;
    int          end_didx;
  } block_t;

  int unsigned     id;
  int unsigned     conn[2];
  int unsigned     gen[2];
  int unsigned     flow_label[2];
  int unsigned     weight[2];
  bit              ordered;
  int unsigned     data_win;
  int unsigned     req_win;
  int unsigned     epoch;
  bit              open[2];
  bit              closing[2];
  bit              opening[2];
  longint unsigned closed_at[2];

  // sequence numbers each end sends with, set at SETUP
  int unsigned     tx_rsn[2];
  int unsigned     tx_req_psn[2];
  int unsigned     tx_data_psn[2];
  int unsigned     tx_pdata_psn[2];

  // initiator side, per initiating end
  int unsigned     next_rsn[2];
  hrm_tb_txn       open_q[2][$];

  // push buffers, readable until teardown or reset
  longint unsigned push_bufs[2][$];

  // CPL_CLOSED records of a teardown, in RSN order
  bit              closed_valid[2];
  int unsigned     last_closed[2];

  // target side, per initiating end
  bit              tgt_has_last[2];
  bit              tgt_lost[2];
  int unsigned     tgt_last[2];
  int unsigned     tgt_didx[2];
  block_t          blocks[2][$];

  function void restart();
    for (int unsigned e = 0; e < 2; e++) begin
      next_rsn[e]     = tx_rsn[e];
      tgt_has_last[e] = 1'b0;
      tgt_last[e]     = 0;
      tgt_didx[e]     = 0;
      closed_valid[e] = 1'b0;
      open_q[e].delete();
      blocks[e].delete();
    end
  endfunction
endclass

// =============================================================================
// Transaction
// =============================================================================

class hrm_tb_txn;
  int unsigned     id;
  int unsigned     ini_end;
  int unsigned     conn;
  hrm_tb_pair      pair;
  int unsigned     epoch;
  bit              is_pull;
  bit              ordered;
  bit              bad;
  bit              no_cpl;
  int unsigned     rsn;
  bit [31:0]       tag;
  bit [127:0]      ulp_hdr;
  longint unsigned addr;
  int unsigned     len;
  bit              host_err;
  longint unsigned t_accept;

  // target side
  int unsigned     deliveries;
  int unsigned     rnr_count;
  bit              answered;
  int              final_rsp;
  int unsigned     cie_code;
  bit [31:0]       handle;
  bit              handle_valid;
  longint unsigned t_deliver;
  longint unsigned t_deliver_valid;
  bit              tgt_stale;
  bit              tgt_stale_maybe;
  int unsigned     last_didx;
  bit              rsp_host_err;
  int unsigned     rsp_len;
  longint unsigned rsp_addr;
  int              rsp_buf;
  byte unsigned    rsp_data[$];

  // initiator side
  int unsigned     pdata_bytes;
  bit              pdata_bad;
  bit              pdata_last;
  bit              pdata_seen;
  longint unsigned t_pdata_first;
  longint unsigned t_pdata_last;

  // wire view: PULL_DATA of a target answer and the ACK that covers it,
  // the first PSN of a push or PULL_REQ and the ACK that data-acknowledges it
  bit              pd_sent;
  int unsigned     pd_psn;
  longint unsigned pd_acked_at;
  bit              psn_valid;
  int unsigned     psn;
  bit              req_psn_valid;
  int unsigned     req_psn;
  longint unsigned t_acked;
  longint unsigned t_cpl_shown;

  // a pull presented with CPL_TIMEOUT, and a PULL_REQ first sent too long
  // after that
  longint unsigned t_timeout_shown;
  bit              req_after_timeout;

  // CIE record: the final answer's time, NACK_CIE sent and due, fill seen
  longint unsigned t_answer;
  longint unsigned t_final;
  int unsigned     cie_nacks;
  int unsigned     cie_nacks_due;
  bit              fill_seen;
  bit              cpl_presented;
  bit              done;
  int unsigned     status;

  bit [15:0]       extra_ok;
  bit              relaxed;
  bit              lost;
  bit              released;

  function new();
    final_rsp = -1;
    rsp_buf   = -1;
  endfunction

  function string name();
    return $sformatf("%s tag %h (end %0d conn %0d rsn %06h len %0d)",
                     is_pull ? "pull" : "push", tag, ini_end, conn, rsn, len);
  endfunction
endclass

// =============================================================================
// Model
// =============================================================================

class hrm_tb_model;
  hrm_tb_hostmem   mem[2];
  hrm_tb_cov       cov;
  hrm_tb_wire_mon  mon;
  hrm_tb_pair      pairs[$];
  int              pair_of[2][int unsigned];
  hrm_tb_txn       by_tag[2][bit [31:0]];
  hrm_tb_txn       by_rsn[longint unsigned];
  hrm_tb_txn       by_handle[longint unsigned];
  hrm_tb_txn       all[$];
  hrm_tb_txn       pdata_cur[2];

  int unsigned     next_id;
  int unsigned     outstanding;
  int unsigned     restored;
  int unsigned     open_push[2];
  int unsigned     open_pull[2];
  int unsigned     held_pull[2];
  int unsigned     awaiting_release;

  // configuration the predictions depend on
  longint unsigned txn_timeout_ns;
  longint unsigned tgt_timeout_ns;
  int unsigned     tick_shift;
  int unsigned     pull_cap;
  longint unsigned ack_cpl_bound;

  // counters for the statistics checks
  int unsigned     cpl_err[2];
  int unsigned     cpl_count[2];
  int unsigned     delivered[2];
  longint unsigned goodput_bytes[2];
  longint unsigned pull_bytes[2];

  // target timer entries that a teardown leaves to expire with the old
  // generation: certain ones and the most there can be
  int unsigned     tmr_stale_min[2];
  int unsigned     tmr_stale_max[2];

  function new(hrm_tb_hostmem mem_a, hrm_tb_hostmem mem_b, hrm_tb_cov cov);
    mem[0]         = mem_a;
    mem[1]         = mem_b;
    this.cov       = cov;
    txn_timeout_ns = 1000000;
    tgt_timeout_ns = 1000000;
    tick_shift     = 6;
    pull_cap       = hrm_tb_base_pkg::POOL / 2;
    ack_cpl_bound  = hrm_tb_knob::get("ACK_CPL_BOUND", 0);
  endfunction

  // Cycles a timer may fire after its expiry: two ticks, and pipeline slack
  function longint unsigned timer_slack();
    return ns_to_cycles(longint'(2) << tick_shift) + 64;
  endfunction

  // ===========================================================================
  // Keys
  // ===========================================================================

  function longint unsigned rsn_key(int unsigned ini_end, hrm_tb_pair p, int unsigned epoch,
                                    int unsigned rsn);
    return (longint'(ini_end) << 62) | (longint'(epoch & 16'hFFFF) << 44) |
           (longint'(p.id) << 24) | rsn;
  endfunction

  function longint unsigned handle_key(int unsigned tgt_end, int unsigned conn,
                                       bit [31:0] handle);
    return (longint'(tgt_end) << 62) | (longint'(conn) << 32) | handle;
  endfunction

  function hrm_tb_pair find_pair(int unsigned end_id, int unsigned conn);
    if (!pair_of[end_id].exists(conn)) return null;
    return pairs[pair_of[end_id][conn]];
  endfunction

  function void add_pair(hrm_tb_pair p);
    p.id = pairs.size();
    pairs.push_back(p);
    pair_of[0][p.conn[0]] = p.id;
    pair_of[1][p.conn[1]] = p.id;
  endfunction

  // ===========================================================================
  // Initiator acceptance
  // ===========================================================================

  function hrm_tb_txn on_request(int unsigned end_id, bit is_pull, hrm_pkg::ini_req_t req,
                                 longint unsigned now);
    hrm_tb_txn  t = new();
    hrm_tb_pair p;
    t.id       = next_id++;
    t.ini_end  = end_id;
    t.conn     = req.conn;
    t.is_pull  = is_pull;
    t.tag      = req.tag;
    t.ulp_hdr  = req.ulp_hdr;
    t.addr     = req.addr;
    t.len      = req.len;
    t.t_accept = now;

    p = find_pair(end_id, req.conn);
    t.bad = (p == null) || !p.open[end_id] || (req.gen != p.gen[end_id]) ||
            (req.len > hrm_tb_base_pkg::MAX_PAYLOAD) || (req.conn >= hrm_tb_base_pkg::NUM_CONN);
    if (is_pull && held_pull[end_id] >= pull_cap) begin
      hrm_tb_log::error($sformatf("end %0d: pull accepted with %0d pulls open, REG_PULL_CAP %0d",
                                  end_id, held_pull[end_id], pull_cap));
    end
    if (!t.bad) begin
      if (is_pull) held_pull[end_id]++;
      else p.push_bufs[end_id].push_back(req.addr);
      t.pair    = p;
      t.epoch   = p.epoch;
      t.ordered = p.ordered;
      t.rsn     = p.next_rsn[end_id];
      if (t.rsn == 0) cov.sample_event(hrm_tb_cov::EV_RSN_WRAP);
      p.next_rsn[end_id] = seq_add(p.next_rsn[end_id], 1);
      p.open_q[end_id].push_back(t);
      by_rsn[rsn_key(end_id, p, p.epoch, t.rsn)] = t;
      t.host_err = !is_pull && mem[end_id].in_error(req.addr, req.len);

      // with the peer down the connection may reach its retry limit first
      if (!p.open[1 - end_id] || p.closing[0] || p.closing[1]) begin
        t.relaxed = 1'b1;
        t.extra_ok[hrm_pkg::CPL_RETRY_EXC] = 1'b1;
        t.extra_ok[hrm_pkg::CPL_BAD_REQ]   = 1'b1;
        t.extra_ok[hrm_pkg::CPL_CLOSED]    = 1'b1;
        if (is_pull) t.extra_ok[hrm_pkg::CPL_TIMEOUT] = 1'b1;
      end
    end

    if (by_tag[end_id].exists(req.tag) && !by_tag[end_id][req.tag].done &&
        !by_tag[end_id][req.tag].lost) begin
      hrm_tb_log::error($sformatf("end %0d: testbench reused open tag %h", end_id, req.tag));
    end
    by_tag[end_id][req.tag] = t;
    all.push_back(t);
    outstanding++;
    if (is_pull) open_pull[end_id]++;
    else open_push[end_id]++;
    cov.sample_request(t);
    return t;
  endfunction

  // Requests a test writes straight onto the wire, with no initiator model
  function hrm_tb_txn on_inject(int unsigned ini_end, hrm_tb_pair p, bit [31:0] tag,
                                bit [127:0] ulp_hdr, int unsigned rsn);
    hrm_tb_txn t = new();
    t.id      = next_id++;
    t.ini_end = ini_end;
    t.conn    = p.conn[ini_end];
    t.pair    = p;
    t.epoch   = p.epoch;
    t.ordered = p.ordered;
    t.rsn     = rsn;
    t.tag     = tag;
    t.ulp_hdr = ulp_hdr;
    t.no_cpl  = 1'b1;
    by_rsn[rsn_key(ini_end, p, p.epoch, rsn)] = t;
    all.push_back(t);
    return t;
  endfunction

  // ===========================================================================
  // Target delivery
  // ===========================================================================

  // A pull whose transaction timer fired before its first delivery and its
  // payload has its PSN filled when its PULL_REQ was not yet acknowledged,
  // so it may never arrive. Its completion record can still wait behind
  // earlier records of an ordered connection.
  function bit timed_out_pull(hrm_tb_txn t, longint unsigned now);
    if (!t.is_pull || t.deliveries != 0) return 1'b0;
    if (t.done) return t.status == hrm_pkg::CPL_TIMEOUT;
    return !t.pdata_seen && now - t.t_accept >= ns_to_cycles(txn_timeout_ns);
  endfunction

  // A run of RSNs that will be filled rather than delivered may be
  // skipped, and so may a pull that the target timer has answered, which
  // the expected RSN passes without a delivery (interface section 9.3)
  function bit skippable(int unsigned ini_end, hrm_tb_pair p, int unsigned from,
                         int unsigned upto, longint unsigned now);
    int unsigned rsn = from;
    for (int unsigned k = 0; k < 256 && rsn != upto; k++) begin
      longint unsigned key = rsn_key(ini_end, p, p.epoch, rsn);
      if (!by_rsn.exists(key)) return 1'b0;
      if (!by_rsn[key].host_err && !by_rsn[key].lost && !timed_out_pull(by_rsn[key], now) &&
          !tgt_timed_out(by_rsn[key], now)) return 1'b0;
      rsn = seq_add(rsn, 1);
    end
    return rsn == upto;
  endfunction

  function void check_order(int unsigned ini_end, hrm_tb_pair p, hrm_tb_txn t,
                            int unsigned didx);
    int unsigned from;
    int          low;
    bit          ok;
    from = p.tgt_has_last[ini_end] ? seq_add(p.tgt_last[ini_end], 1) : p.tx_rsn[ini_end];
    ok   = skippable(ini_end, p, from, t.rsn, t.t_deliver);

    // the first delivery after the target lost its state continues from the
    // expected RSN of the full RESYNC, which the model does not follow
    if (p.tgt_lost[ini_end]) begin
      ok = 1'b1;
      p.tgt_lost[ini_end] = 1'b0;
    end

    // restart at the lowest RSN refused with RNR and not yet delivered again
    low = -1;
    for (int unsigned k = 0; k < p.blocks[ini_end].size(); k++) begin
      if (p.blocks[ini_end][k].end_didx < 0 &&
          (low < 0 || seq_before(p.blocks[ini_end][k].rsn, low))) begin
        low = p.blocks[ini_end][k].rsn;
      end
    end
    if (!ok && low >= 0 && t.rsn == low) begin
      ok = 1'b1;
      cov.sample_event(hrm_tb_cov::EV_ORDERED_RESTART);
    end
    if (!ok) begin
      hrm_tb_log::error($sformatf("end %0d conn %0d: ordered delivery of rsn %06h, expected %06h%s",
                                  1 - ini_end, p.conn[1 - ini_end], t.rsn, from,
                                  low >= 0 ? $sformatf(" or %06h", low) : ""));
    end

    for (int unsigned k = 0; k < p.blocks[ini_end].size(); k++) begin
      if (p.blocks[ini_end][k].end_didx < 0 && p.blocks[ini_end][k].rsn == t.rsn) begin
        p.blocks[ini_end][k].end_didx = didx;
      end
    end
    p.tgt_has_last[ini_end] = 1'b1;
    p.tgt_last[ini_end]     = t.rsn;
  endfunction

  function hrm_tb_txn on_delivery(int unsigned tgt_end, hrm_pkg::tgt_req_meta_t meta,
                                  ref byte unsigned payload[$], input longint unsigned now,
                                  input longint unsigned first_valid, output int unsigned didx);
    hrm_tb_pair p;
    hrm_tb_txn  t;
    int unsigned ini_end = 1 - tgt_end;
    longint unsigned key;
    string where;

    didx  = 0;
    where = $sformatf("end %0d conn %0d rsn %06h", tgt_end, meta.conn, meta.rsn);
    p = find_pair(tgt_end, meta.conn);
    if (p == null) begin
      hrm_tb_log::error($sformatf("%s: delivery on a connection never set up", where));
      return null;
    end
    key = rsn_key(ini_end, p, p.epoch, meta.rsn);
    if (!by_rsn.exists(key) && p.epoch > 0) key = rsn_key(ini_end, p, p.epoch - 1, meta.rsn);
    if (!by_rsn.exists(key)) begin
      hrm_tb_log::error($sformatf("%s: delivery of a request never issued", where));
      return null;
    end
    t = by_rsn[key];
    didx = p.tgt_didx[ini_end]++;

    // fields
    if (meta.kind != (t.is_pull ? hrm_pkg::TREQ_PULL : hrm_pkg::TREQ_PUSH)) begin
      hrm_tb_log::error($sformatf("%s: kind %0d for %s", where, meta.kind, t.name()));
    end
    if (meta.ordered != p.ordered) begin
      hrm_tb_log::error($sformatf("%s: ordered flag %0d", where, meta.ordered));
    end
    if (meta.ulp_hdr != t.ulp_hdr) begin
      hrm_tb_log::error($sformatf("%s: ULP header %h, expected %h", where, meta.ulp_hdr,
                                  t.ulp_hdr));
    end
    if (!t.no_cpl && meta.len != t.len) begin
      hrm_tb_log::error($sformatf("%s: length %0d, expected %0d", where, meta.len, t.len));
    end
    if (meta.handle.kind != meta.kind) begin
      hrm_tb_log::error($sformatf("%s: handle kind %0d differs from request kind", where,
                                  meta.handle.kind));
    end

    // payload
    if (t.is_pull) begin
      if (payload.size() != 0) begin
        hrm_tb_log::error($sformatf("%s: pull request carries %0d bytes", where,
                                    payload.size()));
      end
    end else if (!t.no_cpl) begin
      if (payload.size() != t.len) begin
        hrm_tb_log::error($sformatf("%s: push payload %0d bytes, expected %0d", where,
                                    payload.size(), t.len));
      end else begin
        for (int unsigned k = 0; k < payload.size(); k++) begin
          if (payload[k] != mem[ini_end].rd(t.addr + k)) begin
            hrm_tb_log::error($sformatf("%s: push payload byte %0d is %02h, expected %02h",
                                        where, k, payload[k], mem[ini_end].rd(t.addr + k)));
            break;
          end
        end
      end
    end

    // delivery count
    if (t.final_rsp >= 0) begin
      hrm_tb_log::error($sformatf("%s: %s delivered again after its final answer", where,
                                  t.name()));
    end else if (t.deliveries != t.rnr_count) begin
      hrm_tb_log::error($sformatf("%s: %s delivered %0d times after %0d RNR answers", where,
                                  t.name(), t.deliveries + 1, t.rnr_count));
    end
    if (t.is_pull && t.handle_valid && meta.handle != t.handle) begin
      hrm_tb_log::error($sformatf("%s: pull delivered again with handle %h, first %h", where,
                                  meta.handle, t.handle));
    end
    if (t.req_after_timeout) begin
      hrm_tb_log::error($sformatf("%s: %s delivered, whose PULL_REQ was first sent after its CPL_TIMEOUT and the backlog bound",
                                  where, t.name()));
    end
    if (t.deliveries > 0) cov.sample_event(t.is_pull ? hrm_tb_cov::EV_PULL_REDELIVER :
                                                       hrm_tb_cov::EV_PUSH_REDELIVER);
    t.deliveries++;
    t.answered        = 1'b0;
    t.handle          = meta.handle;
    t.handle_valid    = 1'b1;
    t.t_deliver       = now;
    t.t_deliver_valid = first_valid;

    if (p.ordered && t.epoch == p.epoch) check_order(ini_end, p, t, didx);
    t.last_didx = didx;
    if (traced(t)) begin
      hrm_tb_log::info($sformatf("trace: end %0d delivers %s, delivery %0d, presented at cycle %0d",
                                 tgt_end, t.name(), t.deliveries, first_valid));
    end

    delivered[tgt_end]++;
    if (!t.is_pull) goodput_bytes[tgt_end] += payload.size();
    return t;
  endfunction

  // Transactions of the pair that TRACE_CONN names
  function bit traced(hrm_tb_txn t);
    return mon != null && t.pair != null &&
           (int'(t.pair.conn[0]) == mon.trace_conn || mon.trace_conn == 65535);
  endfunction

  // Ordered-RNR rule: refuse what was delivered after a refused RSN and
  // before that RSN came again
  function bit must_rnr(hrm_tb_txn t, int unsigned didx);
    hrm_tb_pair p = t.pair;
    int unsigned ini_end = t.ini_end;
    if (p == null || !p.ordered || t.epoch != p.epoch) return 1'b0;
    for (int unsigned k = 0; k < p.blocks[ini_end].size(); k++) begin
      if (seq_before(p.blocks[ini_end][k].rsn, t.rsn) &&
          (p.blocks[ini_end][k].end_didx < 0 || didx < p.blocks[ini_end][k].end_didx)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Target answers
  // ===========================================================================

  function void on_answer(int unsigned tgt_end, hrm_tb_txn t, hrm_pkg::tgt_rsp_t rsp,
                          longint unsigned now);
    longint unsigned tmo   = ns_to_cycles(tgt_timeout_ns);
    longint unsigned slack = ns_to_cycles(longint'(2) << tick_shift) + 512;
    bit stale, stale_maybe;

    t.answered = 1'b1;
    t.t_answer = now;
    cov.sample_answer(t, rsp.status);

    stale       = 1'b0;
    stale_maybe = 1'b0;
    if (t.is_pull) begin
      if (now - t.t_deliver_valid > tmo + slack) stale = 1'b1;
      else if (now - t.t_deliver_valid >= tmo) stale_maybe = 1'b1;
    end

    if (traced(t)) begin
      hrm_tb_log::info($sformatf("trace: end %0d ULP answers %s with status %0d delay_us %0d, %0d cycles after its presentation%s",
                                 tgt_end, t.name(), rsp.status, rsp.delay_us, now - t.t_deliver_valid,
                                 stale ? ", stale" : stale_maybe ? ", maybe stale" : ""));
    end
    if (stale) begin
      t.tgt_stale = 1'b1;
      if (t.final_rsp < 0) t.final_rsp = 3;
    end else begin
      t.tgt_stale_maybe |= stale_maybe;
      case (rsp.status)
        hrm_pkg::TRSP_RNR: begin
          t.rnr_count++;
          if (!t.is_pull && t.psn_valid && t.pair != null && mon != null) begin
            mon.forget(t.ini_end, t.pair, t.psn);
          end
          if (t.pair != null && t.pair.ordered && t.epoch == t.pair.epoch) begin
            hrm_tb_pair::block_t b;
            b.rsn      = t.rsn;
            b.end_didx = -1;
            t.pair.blocks[t.ini_end].push_back(b);
          end
        end
        hrm_pkg::TRSP_CIE: begin
          t.final_rsp = hrm_pkg::TRSP_CIE;
          t.cie_code  = rsp.code;
          t.t_final   = now;
        end
        default: begin
          t.final_rsp = hrm_pkg::TRSP_ACCEPT;
        end
      endcase
    end

    if (t.is_pull && rsp.status == hrm_pkg::TRSP_ACCEPT) begin
      longint unsigned key = handle_key(tgt_end, rsp.conn, rsp.handle);
      // a stale answer's buffer is still the ULP's until its release
      t.rsp_addr = rsp.addr;
      if (!stale) begin
        t.rsp_len      = rsp.len;
        t.rsp_host_err = mem[tgt_end].in_error(rsp.addr, rsp.len);
        mem[tgt_end].snapshot(rsp.addr, rsp.len, t.rsp_data);
      end
      if (by_handle.exists(key)) begin
        hrm_tb_log::error($sformatf("end %0d: second ACCEPT for handle %h before its release",
                                    tgt_end, rsp.handle));
      end
      by_handle[key] = t;
      awaiting_release++;
    end
  endfunction

  // ===========================================================================
  // Completions
  // ===========================================================================

  // The target timer of a delivered pull may have fired: its answer came
  // late, or has not come by REG_TGT_TIMEOUT after the request was presented
  function bit tgt_timed_out(hrm_tb_txn t, longint unsigned now);
    if (!t.is_pull || t.deliveries == 0) return 1'b0;
    if (t.tgt_stale || t.tgt_stale_maybe) return 1'b1;
    return !t.answered && now - t.t_deliver_valid >= ns_to_cycles(tgt_timeout_ns);
  endfunction

  function bit [15:0] allowed(hrm_tb_txn t, longint unsigned now);
    bit [15:0] mask;
    if (t.bad) return 16'(1) << hrm_pkg::CPL_BAD_REQ;
    mask = t.extra_ok;
    if (!t.is_pull) begin
      if (t.host_err) mask[hrm_pkg::CPL_HOST_ERR] = 1'b1;
      else if (t.final_rsp == hrm_pkg::TRSP_ACCEPT) mask[hrm_pkg::CPL_OK] = 1'b1;
      else if (t.final_rsp == hrm_pkg::TRSP_CIE) mask[hrm_pkg::CPL_CIE] = 1'b1;
    end else if (t.pdata_seen) begin
      return 16'(1) << hrm_pkg::CPL_OK;
    end else begin
      if (tgt_timed_out(t, now)) mask[hrm_pkg::CPL_REMOTE_ERR] = 1'b1;
      if (t.final_rsp == hrm_pkg::TRSP_ACCEPT) begin
        if (t.rsp_host_err) mask[hrm_pkg::CPL_REMOTE_ERR] = 1'b1;
        else mask[hrm_pkg::CPL_OK] = 1'b1;
      end
      if (t.final_rsp == hrm_pkg::TRSP_CIE) mask[hrm_pkg::CPL_CIE] = 1'b1;
      if (now - t.t_accept >= ns_to_cycles(txn_timeout_ns)) mask[hrm_pkg::CPL_TIMEOUT] = 1'b1;
    end
    return mask;
  endfunction

  function void on_cpl_presented(int unsigned end_id, hrm_pkg::ini_cpl_t cpl,
                                longint unsigned now);
    hrm_tb_txn t;
    if (!by_tag[end_id].exists(cpl.tag)) return;
    t = by_tag[end_id][cpl.tag];
    if (t.cpl_presented || t.done) return;
    t.cpl_presented = 1'b1;
    t.t_cpl_shown   = now;
    if (t.is_pull && cpl.status == hrm_pkg::CPL_TIMEOUT) t.t_timeout_shown = now;
    if (ack_cpl_bound > 0 && !t.is_pull && t.t_acked != 0 && now - t.t_acked > ack_cpl_bound) begin
      hrm_tb_log::error($sformatf("end %0d: %s completed %0d cycles after an ACK acknowledged its PSN, bound %0d",
                                  end_id, t.name(), now - t.t_acked, ack_cpl_bound));
    end
  endfunction

  function void on_cpl(int unsigned end_id, hrm_pkg::ini_cpl_t cpl, longint unsigned now);
    hrm_tb_txn t;
    bit [15:0] mask;
    string where;
    int unsigned want_len;

    where = $sformatf("end %0d completion tag %h", end_id, cpl.tag);
    cpl_count[end_id]++;
    if (cpl.status != hrm_pkg::CPL_OK) cpl_err[end_id]++;
    if (!by_tag[end_id].exists(cpl.tag)) begin
      hrm_tb_log::error($sformatf("%s: no such transaction", where));
      return;
    end
    t = by_tag[end_id][cpl.tag];
    where = {where, " ", t.name()};
    if (traced(t)) begin
      hrm_tb_log::info($sformatf("trace: %s completes with status %0d, accepted at cycle %0d",
                                 where, cpl.status, t.t_accept));
    end
    if (t.lost) begin
      hrm_tb_log::error($sformatf("%s: completed after a reset lost it", where));
      return;
    end
    if (t.done) begin
      hrm_tb_log::error($sformatf("%s: completed twice", where));
      return;
    end
    cov.sample_cpl(t, cpl.status);

    if (cpl.conn != t.conn || cpl.is_pull != t.is_pull) begin
      hrm_tb_log::error($sformatf("%s: record names conn %0d pull %0d", where, cpl.conn,
                                  cpl.is_pull));
    end

    mask = allowed(t, now);
    if (!mask[cpl.status]) begin
      hrm_tb_log::error($sformatf("%s: status %0d, allowed mask %b", where, cpl.status, mask));
    end
    if (!t.is_pull && cpl.status == hrm_pkg::CPL_OK && t.psn_valid && t.t_acked == 0) begin
      hrm_tb_log::error($sformatf("%s: CPL_OK before any ACK acknowledged psn %06h", where, t.psn));
    end

    // code
    if (cpl.status == hrm_pkg::CPL_CIE && cpl.code != t.cie_code) begin
      hrm_tb_log::error($sformatf("%s: CIE code %02h, expected %02h", where, cpl.code,
                                  t.cie_code));
    end
    if (cpl.status == hrm_pkg::CPL_REMOTE_ERR) begin
      bit code_ok;
      code_ok = (tgt_timed_out(t, now) && cpl.code == 8'h02) ||
                (t.rsp_host_err && !t.tgt_stale && cpl.code == 8'h01);
      if (!code_ok) begin
        hrm_tb_log::error($sformatf("%s: remote error code %02h", where, cpl.code));
      end
    end
    if (!(cpl.status inside {hrm_pkg::CPL_CIE, hrm_pkg::CPL_REMOTE_ERR}) && cpl.code != 0) begin
      hrm_tb_log::error($sformatf("%s: code %02h with status %0d", where, cpl.code, cpl.status));
    end

    // length and pull payload
    want_len = t.len;
    if (t.is_pull) want_len = (cpl.status == hrm_pkg::CPL_OK) ? t.rsp_len : 0;
    if (cpl.len != want_len) begin
      hrm_tb_log::error($sformatf("%s: length %0d, expected %0d", where, cpl.len, want_len));
    end
    if (t.is_pull && cpl.status == hrm_pkg::CPL_OK) begin
      if (t.rsp_len > 0 && !t.pdata_last) begin
        hrm_tb_log::error($sformatf("%s: completion ahead of the last payload beat", where));
      end
      if (t.pdata_bytes != t.rsp_len || t.pdata_bad) begin
        hrm_tb_log::error($sformatf("%s: payload %0d bytes%s, expected %0d", where,
                                    t.pdata_bytes, t.pdata_bad ? string'(" with wrong data") : "",
                                    t.rsp_len));
      end
    end else if (t.is_pull && t.pdata_bytes != 0) begin
      hrm_tb_log::error($sformatf("%s: payload delivered for a pull that failed", where));
    end

    // order
    if (!t.bad) begin
      hrm_tb_pair p = t.pair;
      int found = -1;
      for (int k = 0; k < p.open_q[end_id].size(); k++) if (p.open_q[end_id][k] == t) found = k;
      if (found < 0) begin
        hrm_tb_log::error($sformatf("%s: not open on its connection", where));
      end else begin
        if (p.ordered && found != 0 && cpl.status != hrm_pkg::CPL_BAD_REQ) begin
          hrm_tb_log::error($sformatf("%s: completed ahead of rsn %06h on an ordered connection",
                                      where, p.open_q[end_id][0].rsn));
        end
        p.open_q[end_id].delete(found);
      end
      if (cpl.status == hrm_pkg::CPL_CLOSED && t.epoch == p.epoch) begin
        if (p.closed_valid[end_id] && !seq_before(p.last_closed[end_id], t.rsn)) begin
          hrm_tb_log::error($sformatf("%s: CPL_CLOSED after rsn %06h, not in RSN order", where,
                                      p.last_closed[end_id]));
        end
        p.closed_valid[end_id] = 1'b1;
        p.last_closed[end_id]  = t.rsn;
      end
      if (t.is_pull) held_pull[end_id]--;
    end

    t.done   = 1'b1;
    t.status = cpl.status;
    if (!t.is_pull && t.bad) mem[end_id].close(t.addr);
    outstanding--;
    if (t.is_pull) open_pull[end_id]--;
    else open_push[end_id]--;
  endfunction

  // ===========================================================================
  // Pull payload
  // ===========================================================================

  // The first beat presented fixes CPL_OK, so it must come before the
  // transaction timer has fired
  function void on_pdata_presented(int unsigned end_id, hrm_pkg::ini_pdata_meta_t meta,
                                   longint unsigned now);
    hrm_tb_txn t;
    if (!by_tag[end_id].exists(meta.tag)) return;
    t = by_tag[end_id][meta.tag];
    if (t.pdata_seen || t.done || !t.is_pull) return;
    t.pdata_seen    = 1'b1;
    t.t_pdata_first = now;
    if (now - t.t_accept > ns_to_cycles(txn_timeout_ns) + timer_slack()) begin
      hrm_tb_log::error($sformatf("end %0d: payload of %s begun %0d cycles after acceptance, after its transaction timer",
                                  end_id, t.name(), now - t.t_accept));
    end
  endfunction

  function void on_pdata(int unsigned end_id, logic [hrm_tb_base_pkg::DATA_W-1:0] data,
                         logic [hrm_tb_base_pkg::BEAT_B-1:0] keep, logic last,
                         hrm_pkg::ini_pdata_meta_t meta, longint unsigned now);
    hrm_tb_txn t;
    string where = $sformatf("end %0d pull payload tag %h", end_id, meta.tag);
    if (pdata_cur[end_id] != null && pdata_cur[end_id].tag != meta.tag) begin
      hrm_tb_log::error($sformatf("%s: interleaved with tag %h", where,
                                  pdata_cur[end_id].tag));
    end
    if (!by_tag[end_id].exists(meta.tag)) begin
      hrm_tb_log::error($sformatf("%s: no such transaction", where));
      return;
    end
    t = by_tag[end_id][meta.tag];
    if (!t.is_pull || t.done || t.lost || t.final_rsp != hrm_pkg::TRSP_ACCEPT || t.tgt_stale) begin
      hrm_tb_log::error($sformatf("%s: payload for %s, which expects none", where, t.name()));
      return;
    end
    if (meta.conn != t.conn) begin
      hrm_tb_log::error($sformatf("%s: conn %0d, expected %0d", where, meta.conn, t.conn));
    end
    pdata_cur[end_id] = last ? null : t;
    for (int unsigned k = 0; k < hrm_tb_base_pkg::BEAT_B; k++) begin
      if (!keep[k]) continue;
      if (t.pdata_bytes >= t.rsp_data.size() || data[8*k +: 8] != t.rsp_data[t.pdata_bytes]) begin
        if (!t.pdata_bad) begin
          hrm_tb_log::error($sformatf("%s: byte %0d wrong or beyond %0d", where, t.pdata_bytes,
                                      t.rsp_len));
        end
        t.pdata_bad = 1'b1;
      end
      t.pdata_bytes++;
      pull_bytes[end_id]++;
    end
    if (last) begin
      t.pdata_last   = 1'b1;
      t.t_pdata_last = now;
      if (t.pdata_bytes != t.rsp_len) begin
        hrm_tb_log::error($sformatf("%s: %0d bytes, expected %0d", where, t.pdata_bytes,
                                    t.rsp_len));
      end
    end
  endfunction

  // ===========================================================================
  // Releases
  // ===========================================================================

  function hrm_tb_txn on_release(int unsigned tgt_end, hrm_pkg::tgt_rel_t rel);
    longint unsigned key = handle_key(tgt_end, rel.conn, rel.handle);
    hrm_tb_txn t;
    if (!by_handle.exists(key)) begin
      hrm_tb_log::error($sformatf("end %0d: release of handle %h conn %0d, which no ACCEPT awaits",
                                  tgt_end, rel.handle, rel.conn));
      return null;
    end
    t = by_handle[key];
    by_handle.delete(key);
    awaiting_release--;
    t.released = 1'b1;
    if (!t.relaxed && !t.tgt_stale && !t.tgt_stale_maybe && !t.lost && !t.no_cpl) begin
      if (!t.pd_sent || t.pd_acked_at == 0) begin
        hrm_tb_log::error($sformatf("end %0d: release of %s before an ACK covered its PULL_DATA%s",
                                    tgt_end, t.name(),
                                    t.pd_sent ? $sformatf(" (psn %06h)", t.pd_psn) : " (never sent)"));
      end
    end
    return t;
  endfunction

  // ===========================================================================
  // Reset and teardown
  // ===========================================================================

  function void on_reset(int unsigned end_id);
    longint unsigned drop[$];
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (t.done || t.lost) continue;
      if (t.ini_end == end_id) begin
        t.lost = 1'b1;
        if (!t.no_cpl) begin
          outstanding--;
          if (t.is_pull) open_pull[end_id]--;
          else open_push[end_id]--;
        end
      end else if (!t.bad) begin
        t.relaxed  = 1'b1;
        t.extra_ok[hrm_pkg::CPL_RETRY_EXC] = 1'b1;
        t.extra_ok[hrm_pkg::CPL_CLOSED]    = 1'b1;
        if (t.is_pull) t.extra_ok[hrm_pkg::CPL_TIMEOUT] = 1'b1;
      end
    end
    // pull responses of the peer may now be abandoned at its retry limit
    foreach (by_handle[key]) by_handle[key].relaxed = 1'b1;
    foreach (by_handle[key]) if (key >> 62 == end_id) drop.push_back(key);
    foreach (drop[k]) begin
      by_handle.delete(drop[k]);
      awaiting_release--;
    end
    pdata_cur[end_id] = null;
    held_pull[end_id] = 0;
    foreach (pairs[k]) begin
      pairs[k].open[end_id] = 1'b0;
      close_push_bufs(end_id, pairs[k]);
    end
  endfunction

  // The reset end comes back by an unsynchronized SETUP (interface section
  // 13.4). The peer's requests that it had taken but not acknowledged are
  // delivered again, so an answer given before the reset no longer fixes the
  // outcome: it only adds its status. The peer's transactions then complete
  // normally, except its pulls, which may time out.
  function void on_restore(int unsigned end_id, hrm_tb_pair p);
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (t.lost || t.bad || t.ini_end == end_id || t.pair != p) continue;

      // A pull completes by its PULL_DATA, so its PULL_REQ may still be
      // unacknowledged at the peer. The restored end then receives it again
      // and delivers it once more (interface 9.8).
      if (t.done && (!t.is_pull || t.status == hrm_pkg::CPL_TIMEOUT || !t.req_psn_valid ||
                     t.pair == null || mon == null ||
                     seq_before(t.req_psn, mon.una[t.ini_end][t.pair.id][1]))) begin
        continue;
      end
      if (!t.done) begin
        t.extra_ok[hrm_pkg::CPL_RETRY_EXC] = 1'b0;
        t.extra_ok[hrm_pkg::CPL_CLOSED]    = 1'b0;
        if (t.final_rsp == hrm_pkg::TRSP_ACCEPT) t.extra_ok[hrm_pkg::CPL_OK] = 1'b1;
        if (t.final_rsp == hrm_pkg::TRSP_CIE) t.extra_ok[hrm_pkg::CPL_CIE] = 1'b1;
        if (t.final_rsp >= 0) restored++;
      end
      t.final_rsp    = -1;
      t.deliveries   = 0;
      t.rnr_count    = 0;
      t.handle_valid = 1'b0;
      t.tgt_stale    = 1'b0;
      t.answered     = 1'b0;
      if (t.pair != null) begin
        t.pair.tgt_lost[t.ini_end]     = 1'b1;
        t.pair.tgt_has_last[t.ini_end] = 1'b0;
        t.pair.tgt_didx[t.ini_end]     = 0;
        t.pair.blocks[t.ini_end].delete();
      end
    end
  endfunction

  function void close_push_bufs(int unsigned end_id, hrm_tb_pair p);
    for (int k = 0; k < p.push_bufs[end_id].size(); k++) mem[end_id].close(p.push_bufs[end_id][k]);
    p.push_bufs[end_id].delete();
  endfunction

  function void on_teardown(int unsigned end_id, hrm_tb_pair p);
    p.closed_valid[end_id] = 1'b0;

    // The connection's coalescing timer may still be armed, and its expiry
    // then finds the connection closed (interface 12.7, ST_TMR_STALE)
    tmr_stale_max[end_id]++;

    // Pulls held at this end's target. A parked pull's re-delivery timer
    // expires stale for sure. A pull at the ULP or not yet delivered does
    // only if its target timer fires before an answer or an RNR parks it.
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (!t.is_pull || t.ini_end == end_id || t.pair != p || t.epoch != p.epoch) continue;
      if (t.bad || t.lost || t.tgt_stale || t.final_rsp >= 0) continue;
      if (t.deliveries > 0 && t.answered && !t.tgt_stale_maybe) tmr_stale_min[end_id]++;
      tmr_stale_max[end_id]++;
    end
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (t.done || t.lost || t.bad || t.pair != p) continue;
      t.relaxed = 1'b1;
      if (t.ini_end == end_id) begin
        t.extra_ok[hrm_pkg::CPL_CLOSED] = 1'b1;
      end else begin
        t.extra_ok[hrm_pkg::CPL_RETRY_EXC] = 1'b1;
        t.extra_ok[hrm_pkg::CPL_CLOSED]    = 1'b1;
        if (t.is_pull) t.extra_ok[hrm_pkg::CPL_TIMEOUT] = 1'b1;
      end
    end
    foreach (by_handle[key]) begin
      if (by_handle[key].pair == p) by_handle[key].relaxed = 1'b1;
    end
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  function bit idle();
    return outstanding == 0 && awaiting_release == 0;
  endfunction

  function bit tag_done(int unsigned end_id, bit [31:0] tag);
    return by_tag[end_id].exists(tag) && by_tag[end_id][tag].done;
  endfunction

  function void dump_open(int unsigned limit, hrm_tb_wire_mon mon = null);
    int unsigned shown = 0;
    bit dumped[int unsigned];
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (t.done || t.lost || t.no_cpl || shown >= limit) continue;
      shown++;
      if (mon != null && t.pair != null && !dumped.exists(t.pair.id)) begin
        dumped[t.pair.id] = 1;
        mon.dump_pair(t.pair);
      end
      $display("open: %s accepted %0d, %0d deliveries, %0d RNR, final %0d, answered %0d, payload %0d/%0d%s",
               t.name(), t.t_accept, t.deliveries, t.rnr_count, t.final_rsp, t.answered,
               t.pdata_bytes, t.rsp_len, t.cpl_presented ? string'(", record waiting") : "");
    end
    foreach (by_handle[key]) begin
      if (shown++ >= 2 * limit) break;
      $display("awaiting release: end %0d handle %h for %s", key >> 62, key[31:0],
               by_handle[key].name());
    end
  endfunction

  function void final_check();
    int unsigned shown = 0;
    foreach (all[k]) begin
      hrm_tb_txn t = all[k];
      if (t.done || t.lost || t.no_cpl) continue;
      if (shown++ < 5) begin
        hrm_tb_log::error($sformatf("%s never completed (deliveries %0d, answers %s)", t.name(),
                                    t.deliveries, t.answered ? string'("given") : "pending"));
      end
    end
    if (shown > 5) hrm_tb_log::error($sformatf("%0d transactions never completed", shown));
    if (awaiting_release != 0) begin
      hrm_tb_log::error($sformatf("%0d pull responses never released", awaiting_release));
    end
    if (hrm_tb_knob::get("CIE_RECORD", 0)) begin
      int unsigned short = 0;
      foreach (all[k]) begin
        hrm_tb_txn t = all[k];
        if (t.is_pull || t.final_rsp != hrm_pkg::TRSP_CIE || t.epoch != t.pair.epoch) continue;
        if (t.cie_nacks < 1 + t.cie_nacks_due && short++ < 3) begin
          hrm_tb_log::error($sformatf("%s: %0d NACK_CIE sent for its answer and %0d arrivals at its CIE record",
                                      t.name(), t.cie_nacks, t.cie_nacks_due));
        end
      end
    end
  endfunction
endclass
