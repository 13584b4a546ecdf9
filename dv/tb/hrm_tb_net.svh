// =============================================================================
// hrm_tb_net.svh : network link, security engine and wire monitor
// =============================================================================

// =============================================================================
// Wire monitor
// =============================================================================

// Follows the windows of every sender from the packets it sends and the
// acknowledgments it receives, and checks each header against the format.
class hrm_tb_wire_mon;
  hrm_tb_model     model;
  hrm_tb_cov       cov;
  bit              enabled;
  bit              ctrl_label;
  bit              ts_exact;
  bit              cie_record;
  bit              probe_only;
  bit              echo_strict;
  bit              label_fixed;
  bit              refusal_order;
  bit              retx_refusal_only;
  longint unsigned read_latency;
  int unsigned     cwnd_cap;
  int              trace_conn;

  // per sender end, pair and window (win_e)
  int unsigned     next_psn[2][int unsigned][3];
  int unsigned     una[2][int unsigned][3];
  int unsigned     max_out[2][int unsigned][3];
  int unsigned     max_data_out[2];
  int unsigned     label[2][int unsigned];
  int unsigned     acks_in[2][int unsigned];
  longint unsigned cwnd_from[2][int unsigned];
  longint unsigned cwnd_full[2];

  // refusal slot of each window at its sender: the kept PSN and its RSN,
  // the end of its delay, the PSNs that were outstanding at the last NACK,
  // and whether the kept packet and the rest of the window have left again
  typedef struct {
    bit              valid;
    bit              kept_acked;
    bit              kept_sent;
    bit              rsn_known;
    bit              rest_started;
    int unsigned     kept;
    int unsigned     kept_rsn;
    int unsigned     hi;
    longint unsigned nack_at;
    longint unsigned expiry;
    longint unsigned first_nack_at;
    longint unsigned acked_at;
    longint unsigned left_at;
    longint unsigned held_nack;
    longint unsigned held_ack;
  } refusal_t;
  refusal_t        refusal[2][int unsigned][3];
  longint unsigned refusal_nacks[2];
  longint unsigned refusal_resends[2];

  // Transmit backlog: cycles in which the link held each end's TX ready low,
  // their count at the first beat of the packet on TX and at the first copy
  // of each PSN, and the largest packet each end has sent
  longint unsigned tx_held[2];
  longint unsigned tx_held_first[2];
  longint unsigned held_first[longint unsigned];
  int unsigned     wire_most[2];

  // the same count at the first beat of every packet, by cycle
  longint unsigned held_hist_at[2][$];
  longint unsigned held_hist[2][$];

  // every transmission of a PSN, and the handle of each PULL_REQ by RSN
  hrm_tb_pkt       sent[longint unsigned][$];
  longint unsigned refusal_rx_at[longint unsigned][$];
  int unsigned     preq_handle[longint unsigned];

  // pushes waiting for the ACK of their PSN, PULL_DATA waiting for theirs,
  // per end that sent them and pair
  hrm_tb_txn       push_wait[2][int unsigned][$];
  hrm_tb_txn       pd_wait[2][int unsigned][$];

  // counts per end, for the statistics checks
  longint unsigned tx_pkts[2];
  longint unsigned rx_pkts[2];
  longint unsigned retx[2];
  longint unsigned nack_tx[2];
  longint unsigned nack_rx[2];
  longint unsigned nack_rx_maybe[2];  // for a connection of unknown generation
  longint unsigned ack_tx[2];
  longint unsigned sec_drop[2];
  longint unsigned aborted[2];
  longint unsigned new_data[2];
  longint unsigned new_pdata[2];
  longint unsigned fresh_fills[2];
  longint unsigned retx_pair[2][int unsigned];
  longint unsigned new_push_at[2][$];

  // receiver view for the statistics: PSNs received, duplicates, accepted ACKs
  bit              rcvd[longint unsigned];
  longint unsigned dup_drop[2];
  longint unsigned win_drop[2];
  longint unsigned stale_drop[2];
  longint unsigned stale_gen[2];
  longint unsigned ack_in[2];
  longint unsigned ack_advancing[2];
  longint unsigned echo_win[2][3];
  longint unsigned eack_wrap_bits;
  longint unsigned eack_wrap_acks;
  longint unsigned unsync_nacks[2];
  longint unsigned full_resyncs[2];

  // packets of an earlier generation that reach a connection open again,
  // and those of them that must queue EVT_STALE_GEN
  longint unsigned old_gen_rx[2];
  longint unsigned old_gen_evt[2];
  longint unsigned old_gen_maybe[2];

  // a packet rejected on its last beat: its PSN stays unacknowledged until a
  // copy without the rejection has arrived
  bit              sec_last_open;
  int unsigned     sec_last_pair;
  int unsigned     sec_last_psn;
  int unsigned     sec_last_rsn;
  longint unsigned sec_last_at;
  longint unsigned sec_last_again;
  longint unsigned last_activity;

  // Resends while the link is cut, when no ACK can reach the sender: each
  // window leaves in PSN order and an ordered connection's requests in RSN
  // order, and a walk starts again only where the first walk started. The
  // first send of a fill is no walk step, and on an ordered connection the
  // fills first sent between two walk starts leave in RSN order.
  bit              walk_check;
  int unsigned     walk_first[longint unsigned];
  int unsigned     walk_last[longint unsigned];
  int unsigned     walk_starts[longint unsigned];
  longint unsigned walk_resends;
  int unsigned     fill_rsn[longint unsigned];
  int unsigned     fill_walks[longint unsigned];
  longint unsigned fill_firsts;

  // With walk_whole set, every push-data or pull-data walk that starts again
  // must have sent each outstanding packet of its window that no ACK marked
  // acknowledged
  bit              walk_whole;
  int unsigned     walk_sent[longint unsigned];
  int unsigned     walk_next[longint unsigned];
  bit              walk_acked[longint unsigned];
  longint unsigned walk_whole_checked;
  bit              walk_mixed[int unsigned];

  // With RSN_WALK set, the resends of an ordered connection's push-data and
  // request windows leave in RSN order across the two windows, in walks
  // after a NACK_OOS, a NACK_UNSYNC or a resend of a base, until WALK_GAP
  // cycles pass without one or, for a walk that waits at the other window's
  // kept packet, until WALK_GAP cycles after that packet has left, and
  // beside a refusal of the other window
  localparam longint unsigned RSN_SEG_WAIT   = 20000;
  localparam longint unsigned RSN_NACK_TAKEN = 200;
  bit              rsn_walk;
  longint unsigned rsn_seg_base_opened;
  longint unsigned rsn_seg_rests;
  longint unsigned rsn_ref_judged;
  longint unsigned rsn_ref_below;
  longint unsigned rsn_ref_kept_pairs;
  bit              rsn_seg_open[longint unsigned];
  bit              rsn_seg_started[longint unsigned];
  longint unsigned rsn_seg_at[longint unsigned];
  longint unsigned rsn_seg_last_at[longint unsigned];
  int              rsn_seg_high[longint unsigned][2];
  longint unsigned rsn_seg_nack_at[longint unsigned];
  longint unsigned rsn_seg_win_at[longint unsigned][2];
  typedef struct {
    longint unsigned at;
    longint unsigned pkey;
    int              w;
    int unsigned     rsn;
    bit              side;
    bit              first;
    longint unsigned due;
    longint unsigned due_latest;
    longint unsigned held;
    longint unsigned trig;
    bit              base;
    int              shelter;
  } rsn_sent_t;
  rsn_sent_t       rsn_seg_log[longint unsigned][$];
  bit              rsn_seg_seen[longint unsigned];
  longint unsigned rsn_seg_count;
  longint unsigned rsn_seg_mixed;
  longint unsigned rsn_seg_resends;

  // With QUEUED_FIRST set, a kept packet or a first fill that fell due
  // before the event that started a walk is not judged against that walk's
  // resends, in either order, because it was queued before the walk began.
  // Its due time is the end of its refusal delay, the pull's transaction
  // timeout, its first host-read error beat or its NACK_CIE. The event is
  // the arrival of the NACK, or for a walk opened by a base the departure
  // of that first resend, since the RTO expiry behind it is not seen and
  // lies at most the backlog bound before it.
  bit              queued_first;
  longint unsigned rsn_seg_trig[longint unsigned];
  bit              rsn_seg_trig_base[longint unsigned];
  int              rsn_seg_carry[longint unsigned][2];
  longint unsigned rsn_pause_trig[longint unsigned];
  bit              rsn_pause_trig_base[longint unsigned];
  longint unsigned cie_nack_at[longint unsigned];
  longint unsigned rsn_first_seen;
  longint unsigned rsn_first_apart;
  longint unsigned rsn_first_base_apart;
  longint unsigned rsn_first_pairs_apart;
  longint unsigned rsn_fill_either;

  // When the kept packet that check_rsn_refusal last saw fell due, at the
  // earliest and at the latest, and the kept copies that more than one end
  // of a delay may have queued
  longint unsigned kept_due;
  longint unsigned kept_latest;
  longint unsigned rsn_kept_either;

  // Kept copies per refusal slot: every end of a delay of the slot's kept
  // packet that passed (each queued one copy), and the departure of each
  // copy matched to them with the earliest cycle it may have been taken at.
  // A copy is matched to no end in particular.
  longint unsigned kept_src[longint unsigned][$];
  longint unsigned kept_copy_at[longint unsigned][$];
  longint unsigned kept_copy_from[longint unsigned][$];

  // last departure of a resend of each ordered pair that is not a copy of a
  // kept packet, the sign of a walk that may have taken a kept PSN as well
  longint unsigned pair_walk_at[longint unsigned];

  // Packets taken for sending before a NACK leave after it within the
  // backlog bound, so those that leave before the walk it starts has sent
  // a base are not judged against that walk. TX ready held low at each
  // NACK, and the count of such packets.
  longint unsigned rsn_nack_held[longint unsigned];
  longint unsigned rsn_seg_leftovers;

  // A walk that stops before the kept packet of the other window and goes
  // on once that packet has left is one walk, so its marks and resent PSNs
  // are kept across the wait
  bit              rsn_pause_valid[longint unsigned];
  int              rsn_pause_win[longint unsigned];
  int              rsn_pause_high[longint unsigned][2];
  longint unsigned rsn_pause_keys[longint unsigned][$];
  longint unsigned rsn_seg_paused;
  longint unsigned rsn_seg_resumed;

  // With REST_ONCE set, a PSN after the kept packet that a walk resent
  // after the kept packet left again is not sent again by the resend that
  // follows the kept packet's acknowledgment. RSN_STEPS makes the check
  // stricter (check_rest_once).
  bit              rest_once;
  bit              rsn_steps;
  longint unsigned rest_once_ns;
  longint unsigned rest_walked[longint unsigned];
  longint unsigned rest_nack_at[longint unsigned];
  longint unsigned rest_walked_count;
  longint unsigned rest_judged;

  // every NACK_UNSYNC and NACK_OOS that reached an end, per pair
  longint unsigned nack_arrival[2][int unsigned][$];
  int unsigned     nack_arrival_kind[2][int unsigned][$];

  // last resend of each window, NACKs that reach a sender within WALK_GAP
  // cycles of its last resend, and ACKs that pass the last resent PSN then
  int unsigned     walk_gap;
  int unsigned     last_retx_psn[longint unsigned];
  longint unsigned last_retx_at[longint unsigned];

  // requests seen on the wire, by model.rsn_key
  bit              req_on_wire[longint unsigned];
  longint unsigned nack_in_walk[2][8];
  longint unsigned nack_wait_at[longint unsigned][$];
  int unsigned     nack_wait_kind[longint unsigned][$];
  longint unsigned ack_past_walk[2];

  // with BASE_RESEND_SLACK set, no PSN below a base leaves again later than
  // that many cycles after the ACK that moved the base past it
  int unsigned     base_slack;
  longint unsigned una_at[2][int unsigned][3];
  longint unsigned below_base_most;

  // rate-update and ACK timing
  bit              watch_on[2];
  int unsigned     watch_label[2];
  longint unsigned label_change_at[2];
  int unsigned     label_new[2];
  longint unsigned ack_tx_first[2][$];
  longint unsigned ack_rx_last[2][$];
  int unsigned     ack_rx_adv[2][$];

  function new(hrm_tb_model model, hrm_tb_cov cov);
    this.model      = model;
    this.cov        = cov;
    this.enabled    = 1'b1;
    this.ctrl_label = hrm_tb_knob::get("CTRL_LABEL", 0);
    this.ts_exact   = hrm_tb_knob::get("TS_EXACT", 0);
    this.cie_record = hrm_tb_knob::get("CIE_RECORD", 0);
    this.probe_only = hrm_tb_knob::get("PROBE_ONLY", 0);
    this.echo_strict = hrm_tb_knob::get("ECHO_STRICT", 0);
    this.label_fixed = hrm_tb_knob::get("LABEL_FIXED", 0);
    this.refusal_order = hrm_tb_knob::get("REFUSAL_ORDER", 0);
    this.retx_refusal_only = hrm_tb_knob::get("RETX_REFUSAL_ONLY", 0);
    this.read_latency  = hrm_tb_knob::get("MEM_LAT_MAX", 60);
    if (hrm_tb_knob::get("MEM_LAT_MIN", 20) > this.read_latency) begin
      this.read_latency = hrm_tb_knob::get("MEM_LAT_MIN", 20);
    end
    this.cwnd_cap   = hrm_tb_knob::get("CWND_CAP", 0);
    this.trace_conn = int'(hrm_tb_knob::get("TRACE_CONN", 32'hFFFF_FFFF));
    this.walk_gap   = hrm_tb_knob::get("WALK_GAP", 500);
    this.base_slack = hrm_tb_knob::get("BASE_RESEND_SLACK", 0);
    this.rsn_walk   = hrm_tb_knob::get("RSN_WALK", 0);
    this.rest_once  = hrm_tb_knob::get("REST_ONCE", 0);
    this.rsn_steps  = hrm_tb_knob::get("RSN_STEPS", 0);
    this.queued_first = hrm_tb_knob::get("QUEUED_FIRST", 1);
    this.rest_order_probe = hrm_tb_knob::get("REG_TLP", 10000) != 0;
    this.rest_once_ns = hrm_tb_knob::get("REG_RTO_MIN", 20000);
    if (hrm_tb_knob::get("REG_TLP", 10000) != 0 &&
        hrm_tb_knob::get("REG_TLP", 10000) < this.rest_once_ns) begin
      this.rest_once_ns = hrm_tb_knob::get("REG_TLP", 10000);
    end
  endfunction

  function void start_pair(hrm_tb_pair p);
    for (int unsigned e = 0; e < 2; e++) begin
      next_psn[e][p.id][0] = p.tx_data_psn[e];
      next_psn[e][p.id][1] = p.tx_req_psn[e];
      next_psn[e][p.id][2] = p.tx_pdata_psn[e];
      for (int unsigned w = 0; w < 3; w++) begin
        una[e][p.id][w]     = next_psn[e][p.id][w];
        max_out[e][p.id][w] = 0;
        refusal[e][p.id][w] = '{default: 0};
      end
      label[e][p.id]       = p.flow_label[e];
      acks_in[e][p.id]     = 0;
      cwnd_from[e][p.id]   = 0;
      push_wait[e][p.id].delete();
      pd_wait[e][p.id].delete();
    end
  endfunction

  // One end of a pair sends afresh after its reset: its windows and flow
  // label start at the values of its new SETUP, and PSNs it sent before may
  // be used again
  function void restart_end(int unsigned e, hrm_tb_pair p);
    longint unsigned stale[$];
    next_psn[e][p.id][0] = p.tx_data_psn[e];
    next_psn[e][p.id][1] = p.tx_req_psn[e];
    next_psn[e][p.id][2] = p.tx_pdata_psn[e];
    for (int unsigned w = 0; w < 3; w++) begin
      una[e][p.id][w]     = next_psn[e][p.id][w];
      refusal[e][p.id][w] = '{default: 0};
    end
    for (int unsigned w = 0; w < 2; w++) rest_order_drop(e, p, w);
    label[e][p.id]     = p.flow_label[e];
    cwnd_from[e][p.id] = 0;
    push_wait[e][p.id].delete();
    pd_wait[e][p.id].delete();
    foreach (sent[k]) begin
      if ((k >> 63) == e && ((k >> 27) & 23'h7F_FFFF) == p.id && ((k >> 50) & 8'hFF) == (p.epoch & 8'hFF)) begin
        stale.push_back(k);
      end
    end
    foreach (stale[k]) sent.delete(stale[k]);
  endfunction

  function longint unsigned key(int unsigned s, hrm_tb_pair p, int unsigned w, int unsigned psn);
    return (longint'(s) << 63) | (longint'(p.epoch & 8'hFF) << 50) | (longint'(p.id) << 27) |
           (longint'(w) << 24) | psn;
  endfunction

  // ===========================================================================
  // Header format
  // ===========================================================================

  function void reserved(hrm_tb_pkt pk, string where, int unsigned offsets[$]);
    foreach (offsets[k]) begin
      if (offsets[k] < pk.b.size() && pk.b[offsets[k]] != 0) begin
        hrm_tb_log::error($sformatf("%s: reserved byte %0d is %02h", where, offsets[k],
                                    pk.b[offsets[k]]));
        return;
      end
    end
  endfunction

  function void check_format(hrm_tb_pkt pk, string where);
    int unsigned t = pk.ptype();
    if (pk.expected_size() == 0) begin
      hrm_tb_log::error($sformatf("%s: unknown packet type", where));
      return;
    end
    if (pk.b.size() != pk.expected_size()) begin
      hrm_tb_log::error($sformatf("%s: %0d bytes, type and length give %0d", where, pk.b.size(),
                                  pk.expected_size()));
    end
    if ((pk.flags() & 8'h01) && !pk.is_ack()) begin
      hrm_tb_log::error($sformatf("%s: reserved flags set", where));
    end
    case (t)
      8'h01, 8'h02, 8'h03: begin
        reserved(pk, where, '{8, 12, 30, 31, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63});
        if (t != 8'h03 && pk.handle() >> hrm_pkg::DESC_W != 0) begin
          hrm_tb_log::error($sformatf("%s: handle %h wider than a descriptor", where, pk.handle()));
        end
        if (pk.src_handle() >> hrm_pkg::DESC_W != 0) begin
          hrm_tb_log::error($sformatf("%s: src_handle %h wider than a descriptor", where,
                                      pk.src_handle()));
        end
        if (!(t == 8'h03 && pk.f_error()) && (pk.kind() != 0 || pk.code() != 0)) begin
          hrm_tb_log::error($sformatf("%s: kind or code set outside an error PULL_DATA", where));
        end
        if (pk.f_error() && (t != 8'h03 || pk.plen() != 0)) begin
          hrm_tb_log::error($sformatf("%s: error flag on a packet with payload", where));
        end
        if (pk.f_full()) hrm_tb_log::error($sformatf("%s: full_resync flag on data", where));
        if (pk.f_window() != hrm_tb_pkt::type_win(t)) begin
          hrm_tb_log::error($sformatf("%s: window flag %0d, the type's window is %0d", where,
                                      pk.f_window(), hrm_tb_pkt::type_win(t)));
        end
        if (pk.f_retx() && !pk.f_error() && !pk.f_ack_req()) begin
          hrm_tb_log::error($sformatf("%s: sent again without ack_req", where));
        end
      end
      8'h04: begin
        reserved(pk, where, '{12, 24, 28, 29, 30, 31});
        if (!pk.f_full()) reserved(pk, where, '{6, 7, 8, 25, 26, 27});
        if (pk.f_full() && pk.flags() != 8'h10) begin
          hrm_tb_log::error($sformatf("%s: full RESYNC with flags other than full_resync", where));
        end
        if (pk.f_window() == 3 || (pk.f_full() && pk.f_window() != 0)) begin
          hrm_tb_log::error($sformatf("%s: window flag %0d", where, pk.f_window()));
        end
        if (pk.f_error()) hrm_tb_log::error($sformatf("%s: error flag on a RESYNC", where));
        if (!pk.f_full() && !pk.f_retx()) begin
          hrm_tb_log::error($sformatf("%s: filling RESYNC without retx", where));
        end
      end
      8'h05, 8'h06: begin
        reserved(pk, where, '{12, 24});
        if (t == 8'h06 && !pk.zero(88, 8)) begin
          hrm_tb_log::error($sformatf("%s: reserved byte %0d not zero", where, pk.nonzero(88, 8)));
        end
        if (pk.flags() & 8'hF2) begin
          hrm_tb_log::error($sformatf("%s: ACK flags other than window and base_rx", where));
        end
        if (pk.f_window() == 3) hrm_tb_log::error($sformatf("%s: echo window 3", where));
      end
      8'h07: begin
        reserved(pk, where, '{8, 12, 20, 21, 22, 23, 28, 29, 30, 31});
        if (pk.flags() & 8'hF3) hrm_tb_log::error($sformatf("%s: NACK flags other than window", where));
        if (pk.f_window() == 3) hrm_tb_log::error($sformatf("%s: NACK window 3", where));
        if (!(pk.kind() inside {[1 : 5]})) begin
          hrm_tb_log::error($sformatf("%s: NACK kind %0d", where, pk.kind()));
        end
        if (pk.kind() != 2 && pk.code() != 0) hrm_tb_log::error($sformatf("%s: NACK code set", where));
        if (!(pk.kind() inside {1, 4}) && pk.field(16, 4) != 0) begin
          hrm_tb_log::error($sformatf("%s: retry_ns set on NACK kind %0d", where, pk.kind()));
        end
      end
      default: ;
    endcase

    // send time: ts_i of the cycle before the first beat was first presented,
    // or within two cycles of it unless the exact check is on
    if (t inside {8'h01, 8'h02, 8'h03, 8'h04} &&
        (pk.t1() > pk.ts_valid || pk.t1() + (ts_exact ? 0 : 4) < pk.ts_valid)) begin
      hrm_tb_log::error($sformatf("%s: send time %0d, the first beat was presented at time %0d",
                                  where, pk.t1(), pk.ts_valid));
    end

    // a host-read error zero-fills the payload (every error buffer fails throughout)
    if (pk.abort && t inside {8'h01, 8'h03} && !pk.zero(64, pk.b.size() > 64 ? pk.b.size() - 64 : 0)) begin
      hrm_tb_log::error($sformatf("%s: aborted packet carries nonzero payload at byte %0d", where,
                                  pk.nonzero(64, pk.b.size() - 64)));
    end
  endfunction

  // Flow label: the connection's, or a repath step of it
  function void check_label(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    int unsigned cur = label[s][p.id];
    if (pk.flow_label == cur) return;
    if (label_fixed) begin
      hrm_tb_log::error($sformatf("%s: flow label %h, the connection was set up with %h and may not repath",
                                  where, pk.flow_label, cur));
      return;
    end
    for (int unsigned k = 0; k < 8; k++) begin
      cur = label_step(cur);
      if (pk.flow_label == cur) begin
        label[s][p.id] = cur;
        return;
      end
    end
    foreach (model.pairs[k]) begin
      if (model.pairs[k].flow_label[s] == pk.flow_label) begin
        hrm_tb_log::error($sformatf("%s: flow label %h of conn %0d, the connection's is %h", where,
                                    pk.flow_label, model.pairs[k].conn[s], label[s][p.id]));
        return;
      end
    end
    hrm_tb_log::error($sformatf("%s: flow label %h, the connection's is %h", where, pk.flow_label,
                                label[s][p.id]));
  endfunction

  // ===========================================================================
  // Sent packets
  // ===========================================================================

  function void on_tx(hrm_tb_pkt pk);
    int unsigned s = pk.src;
    int unsigned d = 1 - s;
    hrm_tb_pair  p;
    string where;
    int w;

    tx_pkts[s]++;
    last_activity = pk.t_last;
    if (pk.f_retx()) retx[s]++;
    if (pk.ptype() == 8'h07) nack_tx[s]++;
    if (pk.is_ack()) begin
      ack_tx[s]++;
      ack_tx_first[s].push_back(pk.t_first);
    end
    if (watch_on[s] && label_change_at[s] == 0 && pk.is_data_pkt() &&
        pk.flow_label != watch_label[s]) begin
      label_change_at[s] = pk.t_first;
      label_new[s]       = pk.flow_label;
    end
    if (pk.abort) aborted[s]++;
    if (!enabled) return;
    cov.sample_packet(pk);

    where = $sformatf("end %0d sent %s", s, pk.describe());
    check_format(pk, where);

    // cleartext connection ID, as the security engine sees it
    if (pk.dst_index() >= hrm_tb_base_pkg::NUM_CONN || !model.pair_of[d].exists(pk.dst_index())) begin
      hrm_tb_log::error($sformatf("%s: destination names no connection of the peer", where));
      return;
    end
    p = model.pairs[model.pair_of[d][pk.dst_index()]];
    if (int'(p.conn[0]) == trace_conn || trace_conn == 65535) begin
      hrm_tb_log::info($sformatf("trace: end %0d sent %s kind %0d%s", s, pk.describe(), pk.kind(),
                                 pk.abort ? string'(" aborted") : ""));
    end
    if (!p.open[s]) begin
      hrm_tb_log::error($sformatf("%s: sent on a connection that is not open", where));
      return;
    end
    if (pk.dst_gen() != p.gen[d]) begin
      hrm_tb_log::error($sformatf("%s: generation %0d, peer's is %0d", where, pk.dst_gen(),
                                  p.gen[d]));
    end
    if (pk.is_data_pkt() && pk.f_ordered() != p.ordered) begin
      hrm_tb_log::error($sformatf("%s: ordered flag %0d", where, pk.f_ordered()));
    end
    if (pk.ptype() != 8'h04 && (ctrl_label || pk.is_data_pkt())) check_label(s, p, pk, where);

    w = pk.win();
    if (w >= 0) begin
      check_window(s, p, pk, w, where);
      check_resend(s, p, pk, w, where);
      if (pk.f_retx()) begin
        check_refusal(s, p, pk, w, where);
        check_below_base(s, p, pk, w, where);
        if (walk_check) check_walk(s, p, pk, w, where);
        if (rsn_walk && p.ordered && w != 2) begin
          bit kept = check_rsn_refusal(s, p, pk, w, where);
          check_rsn_walk(s, p, pk, w, kept, where);
          check_rest_order(s, p, pk, w, kept, where);
        end
        retx_pair[s][p.id] = retx_pair[s].exists(p.id) ? retx_pair[s][p.id] + 1 : 1;
        last_retx_psn[key(s, p, w, 0)] = pk.psn();
        last_retx_at[key(s, p, w, 0)]  = pk.t_first;
        last_retx_at[key(s, p, 3, 0)]  = pk.t_first;
        nack_before_retx(key(s, p, 3, 0), s, pk.t_first);
      end
      if (!sent.exists(key(s, p, w, pk.psn())) || sent[key(s, p, w, pk.psn())].size() == 0) begin
        held_first[key(s, p, w, pk.psn())] = tx_held_first[s];
      end
      sent[key(s, p, w, pk.psn())].push_back(pk);
      if (pk.b.size() > wire_most[s]) wire_most[s] = pk.b.size();
    end
    if (pk.ptype() == 8'h01 || pk.ptype() == 8'h02 || (pk.ptype() == 8'h04 && !pk.f_full())) begin
      req_on_wire[model.rsn_key(s, p, p.epoch, pk.rsn())] = 1'b1;
    end
    if (pk.ptype() == 8'h04 && pk.f_full()) begin
      full_resyncs[s]++;
      check_full_resync(s, p, pk, where);
      check_resync_rsn(s, p, pk, where);
    end
    case (pk.ptype())
      8'h01: note_push(s, p, pk, where);
      8'h02: begin
        preq_handle[key(s, p, 1, pk.rsn())] = pk.handle();
        note_pull_req(s, p, pk, where);
      end
      8'h03: note_pull_data(s, p, pk, where);
      8'h07: check_nack(s, p, pk, where);
      default: ;
    endcase
    if (pk.ptype() == 8'h07 && pk.kind() == 2) begin
      longint unsigned rk = model.rsn_key(d, p, p.epoch, pk.rsn());
      if (model.by_rsn.exists(rk)) model.by_rsn[rk].cie_nacks++;
    end
    if (pk.is_ack()) check_ack(s, p, pk, where);
  endfunction

  function void check_window(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    int unsigned psn  = pk.psn();
    int unsigned next = next_psn[s][p.id][w];
    int unsigned base = una[s][p.id][w];
    int unsigned size = (w == 1) ? p.req_win : p.data_win;
    int unsigned limit = size;
    bit reuse, fresh_fill;

    // with cwnd held at CWND_CAP packets, each data window is bounded on its own
    if (cwnd_cap > 0 && w != 1 && cwnd_from[s][p.id] != 0 && pk.t_first >= cwnd_from[s][p.id] &&
        cwnd_cap < limit) begin
      limit = cwnd_cap;
    end

    // Fills, resends, and an error PULL_DATA in place of an aborted one keep
    // their PSN. A pull that times out before its PULL_REQ has left can have
    // its fill as the first send of the PSN.
    fresh_fill = pk.ptype() == 8'h04 && !pk.f_full() && psn == next;
    reuse = (pk.f_retx() || pk.ptype() == 8'h04 ||
             (pk.ptype() == 8'h03 && pk.f_error() && seq_before(psn, next))) && !fresh_fill;
    if (fresh_fill) begin
      fresh_fills[s]++;
      hrm_tb_log::info($sformatf("%s: first send of psn %06h, as its fill", where, psn));
    end
    if (!reuse) begin
      if (psn != next) begin
        hrm_tb_log::error($sformatf("%s: new packet with psn %06h, next is %06h", where, psn, next));
      end
      if (seq_diff(psn, base) >= size) begin
        hrm_tb_log::error($sformatf("%s: psn %06h beyond window %0d at base %06h", where, psn,
                                    size, base));
      end else if (seq_diff(psn, base) >= limit) begin
        hrm_tb_log::error($sformatf("%s: psn %06h beyond cwnd %0d of window %0d at base %06h",
                                    where, psn, limit, w, base));
      end else if (limit < size && seq_diff(psn, base) + 1 == limit) begin
        cwnd_full[s]++;
      end else if (seq_diff(psn, base) == size - 1 && !pk.f_ack_req() && !fresh_fill) begin
        hrm_tb_log::error($sformatf("%s: takes the last place of window %0d at base %06h without ack_req",
                                    where, size, base));
      end
      if (psn == 0 || psn < base) cov.sample_event(w == 2 ? hrm_tb_cov::EV_PDATA_WRAP :
                                                   hrm_tb_cov::EV_PSN_WRAP);
      next_psn[s][p.id][w] = seq_add(psn, 1);
      if (seq_diff(psn, base) + 1 > max_out[s][p.id][w]) max_out[s][p.id][w] = seq_diff(psn, base) + 1;
      if (w != 1) begin
        int unsigned push_out  = seq_diff(next_psn[s][p.id][0], una[s][p.id][0]);
        int unsigned pdata_out = seq_diff(next_psn[s][p.id][2], una[s][p.id][2]);
        int unsigned both = (push_out > p.data_win ? 0 : push_out) + (pdata_out > p.data_win ? 0 : pdata_out);
        if (both > max_data_out[s]) max_data_out[s] = both;
      end
      if (w == 0 && !fresh_fill) new_data[s]++;
      if (w == 0 && !fresh_fill) new_push_at[s].push_back(pk.t_first);
      if (w == 2 && !fresh_fill) new_pdata[s]++;
    end else if (!seq_before(psn, next)) begin
      hrm_tb_log::error($sformatf("%s: resent psn %06h never sent (next %06h)", where, psn, next));
    end else if (probe_only && pk.ptype() != 8'h04 && psn != seq_add(next, 24'hFF_FFFF)) begin
      hrm_tb_log::error($sformatf("%s: probe of psn %06h, the newest packet is %06h", where, psn,
                                  seq_add(next, 24'hFF_FFFF)));
    end
  endfunction

  // A packet sent again keeps its RSN and handle, and the error PULL_DATA
  // that replaces an aborted one carries retx
  function void check_resend(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    longint unsigned k = key(s, p, w, pk.psn());
    hrm_tb_pkt first;
    if (!sent.exists(k) || sent[k].size() == 0) return;
    first = sent[k][0];
    if (pk.ptype() == 8'h03 && pk.f_error() && !pk.f_retx()) begin
      hrm_tb_log::error($sformatf("%s: error PULL_DATA in place of a sent one without retx", where));
    end
    if (pk.ptype() == 8'h04 || first.ptype() == 8'h04) begin
      if (pk.rsn() != first.rsn()) begin
        hrm_tb_log::error($sformatf("%s: fill of psn %06h with rsn %06h, the packet had %06h",
                                    where, pk.psn(), pk.rsn(), first.rsn()));
      end
      return;
    end
    if (pk.ptype() != first.ptype() || pk.rsn() != first.rsn() || pk.handle() != first.handle()) begin
      hrm_tb_log::error($sformatf("%s: sent again as type %02h rsn %06h handle %h, first %02h %06h %h",
                                  where, pk.ptype(), pk.rsn(), pk.handle(), first.ptype(),
                                  first.rsn(), first.handle()));
    end
  endfunction

  // Bound of interface section 10 on the start of a packet that the
  // scheduler took before an ACK or NACK arrived, from that arrival, with S
  // the largest packet the end has sent. That covers the backlog, which has
  // all left ahead of the packet judged. The bound assumes TX at the line
  // rate, so the cycles in which the link has held TX ready low since the
  // arrival are added.
  function longint unsigned backlog_bound(int unsigned s, longint unsigned held_since,
                                          longint unsigned held_now);
    return hrm_tb_base_pkg::backlog_cycles(wire_most[s], read_latency, 0) +
           (held_now > held_since ? held_now - held_since : 0);
  endfunction

  // A refused window is sent again only after its delay, the kept packet
  // first. A send queued before the NACK was processed may still leave, so
  // nothing is judged that starts within the backlog bound of the NACK. The
  // end of the delay may round two cycles early because ts_i counts whole
  // nanoseconds. The resend after the kept packet runs to the list tail as
  // the ACK is applied, so a packet first sent within the backlog bound of
  // that ACK may have been picked before it and is explained as well.
  function void check_refusal(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    refusal_t r = refusal[s][p.id][w];
    int unsigned psn = pk.psn();
    longint unsigned k = key(s, p, w, psn);
    longint unsigned nack_backlog = r.nack_at + backlog_bound(s, r.held_nack, tx_held_first[s]);
    bit backlog = r.kept_acked && sent.exists(k) && sent[k].size() > 0 && held_first.exists(k) &&
                  sent[k][0].t_first <= r.acked_at + backlog_bound(s, r.held_ack, held_first[k]);
    bit covered = r.valid && !seq_before(psn, r.kept) && (seq_before(psn, r.hi) || backlog);
    if (covered) refusal_resends[s]++;
    if (r.valid && !r.kept_acked && !seq_before(psn, r.kept)) begin
      if (pk.t_first > nack_backlog && pk.t_first + 2 < r.expiry) begin
        hrm_tb_log::error($sformatf("%s: sent again %0d cycles before the refusal delay of psn %06h ends (last NACK at cycle %0d, delay %0d cycles)",
                                    where, r.expiry - pk.t_first, r.kept, r.nack_at,
                                    r.expiry - r.nack_at));
      end else if (refusal_order && pk.t_first >= r.expiry && pk.t_first > nack_backlog && psn != r.kept) begin
        hrm_tb_log::error($sformatf("%s: sent again before the kept packet %06h was acknowledged",
                                    where, r.kept));
      end
    end
    if (retx_refusal_only && !covered && !(pk.ptype() == 8'h03 && pk.f_error())) begin
      hrm_tb_log::error($sformatf("%s: retransmission that no refusal explains", where));
    end
    if (r.valid && psn == r.kept && pk.t_first + 2 >= r.expiry && pk.t_first > r.nack_at) begin
      refusal[s][p.id][w].left_at = pk.t_first;
    end
    if (rest_once) check_rest_once(s, p, pk, w, where);
  endfunction

  // The packets after the kept packet are sent again once after the kept
  // packet has left again, by a walk or by the resend that follows the
  // acknowledgment (interface section 9.1). The resend follows only when no
  // walk of the window is under way at the acknowledgment, which is known
  // when a walk copy of the list tail left before it. With RSN_STEPS set, a
  // walk set while the window waits for the acknowledgment ends that wait,
  // so no resend follows it at all. A new refusal of the window that
  // arrives after a copy has started allows another copy, and so does a
  // NACK_OOS or NACK_UNSYNC that arrives after a copy has started or after
  // the acknowledgment, because the walk it starts may follow a resend of
  // the rest. The probe and the RTO may also send another copy, but neither
  // can fire within rest_once_ns of the acknowledgment, which re-arms the
  // timer, nor of a walk's resend. A copy is recorded when its last beat
  // has left, so the arrival times are compared as well. The newest packet
  // of the window may be a probe, so it is recorded and not judged.
  function void check_rest_once(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    refusal_t        r = refusal[s][p.id][w];
    longint unsigned k = key(s, p, w, pk.psn());
    longint unsigned tail;
    longint unsigned span = ns_to_cycles(rest_once_ns);
    bit              walk_ended;
    if (!r.valid || r.left_at <= r.nack_at || pk.t_first <= r.left_at) return;
    if (!seq_before(r.kept, pk.psn())) return;
    if (r.kept_acked && pk.t_first >= r.acked_at + span) return;
    if (rest_walked.exists(k)) begin
      longint unsigned from = rest_walked[k];
      if (r.kept_acked && r.acked_at < from) from = r.acked_at;
      if (pk.t_first >= rest_walked[k] + span || rest_walked[k] <= r.nack_at ||
          (rest_nack_at.exists(key(s, p, 3, 0)) && from <= rest_nack_at[key(s, p, 3, 0)])) begin
        rest_walked.delete(k);
      end
    end
    tail       = key(s, p, w, seq_add(r.hi, 24'hFF_FFFF));
    walk_ended = r.kept_acked && rest_walked.exists(tail) && rest_walked[tail] < r.acked_at;
    if (rest_walked.exists(k) && pk.psn() != seq_add(next_psn[s][p.id][w], 24'hFF_FFFF) &&
        (!walk_ended || rsn_steps || !r.kept_acked)) begin
      rest_judged++;
      hrm_tb_log::error($sformatf("%s: sent again at cycle %0d, after it was resent at cycle %0d since the kept packet %06h left again at cycle %0d%s, so the rest of the refused window was sent twice",
                                  where, pk.t_first, rest_walked[k], r.kept, r.left_at,
                                  !r.kept_acked ? string'("") :
                                  walk_ended ? $sformatf(" by a walk that reached the list tail before the acknowledgment at cycle %0d", r.acked_at) :
                                  $sformatf(" by a walk under way at the acknowledgment at cycle %0d", r.acked_at)));
    end else if (rest_walked.exists(k)) begin
      rest_judged++;
    end else begin
      rest_walked_count++;
    end
    rest_walked[k] = pk.t_first;
  endfunction

  // Walk copies recorded for one window, or for every window of a pair
  function void rest_forget(int unsigned s, hrm_tb_pair p, int w);
    longint unsigned gone[$];
    longint unsigned mask = (w < 0) ? ~64'h7FF_FFFF : ~64'hFF_FFFF;
    longint unsigned k    = key(s, p, (w < 0) ? 0 : w, 0);
    foreach (rest_walked[q]) if ((q & mask) == (k & mask)) gone.push_back(q);
    foreach (gone[j]) rest_walked.delete(gone[j]);
  endfunction

  // One step of a walk: the value rises, or the walk starts again at the
  // value where the first one started
  function void walk_step(longint unsigned k, int unsigned value, string what, string where);
    if (!walk_first.exists(k)) begin
      walk_first[k]  = value;
      walk_last[k]   = value;
      walk_starts[k] = 1;
    end else if (seq_before(walk_last[k], value)) begin
      walk_last[k] = value;
    end else if (value == walk_first[k]) begin
      walk_last[k] = value;
      walk_starts[k]++;
    end else begin
      hrm_tb_log::error($sformatf("%s: resent %s %06h after %06h, neither later nor the %06h where every walk starts",
                                  where, what, value, walk_last[k], walk_first[k]));
      walk_last[k] = value;
    end
  endfunction

  // The newest packet of a window may leave as a probe at any time, so it
  // moves no walk
  function void check_walk(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    longint unsigned k = key(s, p, w, 0);
    if (pk.psn() == seq_add(next_psn[s][p.id][w], 24'hFF_FFFF)) return;

    // A first fill at the PSN where every walk of its window starts is sent
    // by a walk that has not yet passed it (interface section 9.1)
    if (pk.ptype() == 8'h04 && !filled_before(s, p, w, pk.psn())) begin
      check_fill_order(s, p, pk, w, where);
      if (!walk_first.exists(k) || pk.psn() != walk_first[k]) return;
    end
    walk_resends++;
    if (walk_whole && w != 1 && walk_first.exists(k) && pk.psn() == walk_first[k]) begin
      check_walk_whole(s, p, w, where);
    end
    if (!walk_first.exists(k) || pk.psn() == walk_first[k]) begin
      walk_sent[k] = 1;
      walk_next[k] = next_psn[s][p.id][w];
    end else begin
      walk_sent[k]++;
    end
    walk_step(k, pk.psn(), "psn", where);
    if (p.ordered && w != 2) begin
      walk_step(key(s, p, 3, 0), pk.rsn(), "rsn", where);
      if (w == 1 && walk_first.exists(key(s, p, 0, 0))) walk_mixed[p.id] = 1'b1;
      if (w == 0 && walk_first.exists(key(s, p, 1, 0))) walk_mixed[p.id] = 1'b1;
    end
  endfunction

  function bit filled_before(int unsigned s, hrm_tb_pair p, int w, int unsigned psn);
    longint unsigned k = key(s, p, w, psn);
    if (!sent.exists(k)) return 1'b0;
    foreach (sent[k][j]) if (sent[k][j].ptype() == 8'h04) return 1'b1;
    return 1'b0;
  endfunction

  // A fill is first sent through the retransmission queue when it is made
  // (interface section 9.7), apart from any walk. Nothing orders that queue
  // on an unordered connection. On an ordered connection the fills of the
  // push-data and request windows are request packets sent again, which
  // leave in RSN order (section 6.4).
  function void check_fill_order(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    longint unsigned k = key(s, p, 3, 0);
    int unsigned walks = walk_starts.exists(k) ? walk_starts[k] : 0;
    fill_firsts++;
    if (!p.ordered || w == 2) return;
    if (fill_rsn.exists(k) && fill_walks[k] == walks && !seq_before(fill_rsn[k], pk.rsn())) begin
      hrm_tb_log::error($sformatf("%s: first fill of rsn %06h after the first fill of rsn %06h since the last walk started, not in RSN order",
                                  where, pk.rsn(), fill_rsn[k]));
    end
    fill_rsn[k]   = pk.rsn();
    fill_walks[k] = walks;
  endfunction

  // A walk that starts again has sent every packet from the base to the one
  // below the newest at its start, except those acknowledged, since no ACK
  // can arrive while the link is cut
  function void check_walk_whole(int unsigned s, hrm_tb_pair p, int w, string where);
    longint unsigned k = key(s, p, w, 0);
    int unsigned base = una[s][p.id][w];
    int unsigned last = seq_add(walk_next[k], 24'hFF_FFFF);
    int unsigned want = 0;
    for (int unsigned q = base; q != last; q = seq_add(q, 1)) begin
      if (!walk_acked.exists(key(s, p, w, q))) want++;
    end
    walk_whole_checked++;
    if (walk_sent[k] != want) begin
      hrm_tb_log::error($sformatf("%s: a walk of window %0d starts again after sending %0d packets, %0d outstanding from %06h below %06h are not acknowledged",
                                  where, w, walk_sent[k], want, base, last));
    end
  endfunction

  // PSNs that an ACK marks acknowledged above the base, for walk_whole
  function void note_walk_acked(int unsigned d, hrm_tb_pair p, hrm_tb_pkt pk);
    for (int unsigned w = 0; w < 3; w++) begin
      for (int unsigned q = una[d][p.id][w]; q != next_psn[d][p.id][w]; q = seq_add(q, 1)) begin
        if (acked(pk, q, w)) walk_acked[key(d, p, w, q)] = 1'b1;
      end
    end
  endfunction

  // Resends of the push-data and request windows of an ordered connection
  // in one walk, within each window and across the two. A walk is opened by
  // a NACK that starts walks, or by a resend of a window's base when none is
  // open, as at an RTO expiry. Only a segment whose first walk resend is a
  // window's base is judged, so one that begins in the middle of a walk is
  // dropped. A second resend of a base starts a new walk, judged afresh. The
  // first resend of the rest of a refused window after its kept packet was
  // acknowledged also starts afresh, because the other window's walk may go
  // on past that rest once the kept packet has left. A second copy of a PSN
  // within one walk, a resend below the base (handed to the transmit path
  // before an ACK) and the newest packet of a window (a probe) are not
  // judged. A segment with no resend RSN_SEG_WAIT cycles after its NACK is
  // dropped, which is longer than the transmit backlog of section 10 delays
  // a walk. A walk that stops before the other window's kept packet for
  // longer than WALK_GAP is paused rather than dropped, and the resend that
  // goes on within WALK_GAP of the kept packet's departure is judged against
  // everything the walk sent before the wait.
  function void check_rsn_walk(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, bit kept,
                               string where);
    longint unsigned k = key(s, p, 3, 0);
    longint unsigned pk_key = key(s, p, w, pk.psn());
    int              other = 1 - w;
    refusal_t        r = refusal[s][p.id][w];
    bit              aside, newest, below, base_fill, refill;
    rsn_sent_t       entry;
    int              high[2];
    int              step_high[2];
    bit              either;
    int              spared[2];
    int              spared_pair[2];
    longint unsigned pair_due;
    longint unsigned spared_due, spared_trig;
    bit              spared_base;
    bit              spared_take;
    string           trigger;
    bit              unjudged;

    // The kept packet of a refused window leaves after its delay and a
    // filling RESYNC from the retransmission queue. Both are judged and
    // raise their window's mark, but neither starts nor restarts a walk, and
    // before the walk starts neither shortens its wait. So do sends of the
    // packets from the kept one on until the kept packet has left again,
    // which were queued before the NACK. Once it has left, the window is no
    // longer refused, and a walk (as at an RTO) may send those packets.
    // A fill sent again at the base is a resend of the base like any other,
    // because a walk sends a filled PSN as its fill.
    base_fill = pk.ptype() == 8'h04 && pk.psn() == una[s][p.id][w] &&
                filled_before(s, p, w, pk.psn());
    refill    = pk.ptype() == 8'h04 && filled_before(s, p, w, pk.psn());
    aside     = (pk.ptype() == 8'h04 && !base_fill) || kept ||
                (r.valid && !r.kept_acked && !r.kept_sent && !seq_before(pk.psn(), r.kept));
    newest    = pk.psn() == seq_add(next_psn[s][p.id][w], 24'hFF_FFFF);
    below     = seq_before(pk.psn(), una[s][p.id][w]);

    // rest of a refused window
    if (r.valid && r.kept_acked && !r.rest_started && seq_before(r.kept, pk.psn()) &&
        pk.t_first > r.acked_at && !below) begin
      refusal[s][p.id][w].rest_started = 1'b1;
      if (!newest) begin
        if (rsn_seg_open.exists(k) && rsn_seg_open[k]) rsn_seg_close(k);
        rsn_seg_start(k, pk.t_first);
        rsn_seg_started[k] = 1'b1;
        rsn_seg_rests++;

        // A NACK that arrived after the acknowledgment and before this first
        // send of the rest, within the backlog bound of it, met a rest that
        // the scheduler may have taken before it
        if (rest_nack_at.exists(k) && rest_nack_at[k] > r.acked_at &&
            pk.t_first <= rest_nack_at[k] + nack_bound(s, k)) begin
          rsn_seg_nack_at[k]   = rest_nack_at[k];
          rsn_seg_win_at[k][w] = pk.t_first;
        end
      end
    end

    // end of a walk
    if (rsn_seg_open.exists(k) && rsn_seg_open[k] &&
        ((rsn_seg_last_at[k] != 0 && pk.t_first > rsn_seg_last_at[k] + walk_gap) ||
         (rsn_seg_last_at[k] == 0 && pk.t_first > rsn_seg_at[k] + RSN_SEG_WAIT))) begin
      rsn_seg_pause(s, p, k);
      rsn_seg_close(k);
    end

    // A walk with no NACK before it starts at a base. A kept packet or a
    // fill that leaves when no walk is open is judged against a walk that
    // starts within WALK_GAP cycles of it. Other packets of a refused window
    // leave then only when queued before its NACK, so they open nothing.
    if (!rsn_seg_open.exists(k) || !rsn_seg_open[k]) begin
      if (newest || below) return;
      if (!aside && pk.psn() != una[s][p.id][w]) begin
        if (!rsn_seg_resume(s, p, k, w, pk.t_first)) return;
      end else begin
        if (aside && !kept && pk.ptype() != 8'h04) return;
        rsn_seg_start(k, pk.t_first);
        if (aside) begin
          rsn_seg_last_at[k] = pk.t_first;
        end else begin
          rsn_seg_base_opened++;
          rsn_pause_valid[k] = 1'b0;
        end
      end
    end

    if (newest) return;
    if (below) begin
      rsn_seg_last_at[k] = pk.t_first;
      return;
    end
    if (!aside && pk.psn() == una[s][p.id][w] && rsn_seg_nack_at[k] != 0 &&
        rsn_seg_win_at[k][w] < rsn_seg_nack_at[k]) begin
      rsn_seg_keep_after(k, rsn_seg_nack_at[k], nack_bound(s, k));
      rsn_seg_started[k] = 1'b1;
    end
    if (!aside && !rsn_seg_started[k]) begin
      if (pk.psn() != una[s][p.id][w]) begin
        if (rsn_seg_trig[k] != 0 && !rsn_seg_trig_base[k] &&
            pk.t_first <= rsn_seg_trig[k] + nack_bound(s, k)) begin
          rsn_seg_leftovers++;
          return;
        end
        if (!rsn_seg_resume(s, p, k, w, pk.t_first)) begin
          rsn_seg_close(k);
          return;
        end
      end else begin
        rsn_seg_started[k] = 1'b1;
        rsn_pause_valid[k] = 1'b0;
        if (rsn_seg_trig[k] == 0) rsn_seg_from_base(k, pk.t_first);
        else if (!rsn_seg_trig_base[k]) rsn_seg_keep_after(k, rsn_seg_trig[k], nack_bound(s, k));
      end
    end else if (!aside && pk.psn() == una[s][p.id][w] &&
                 (rsn_seg_seen.exists(pk_key) || rsn_seg_was_dropped(k, pk_key))) begin
      rsn_seg_clear(k);
      rsn_seg_high[k]    = '{-1, -1};
      rsn_seg_carry[k]   = '{-1, -1};
      rsn_seg_trig[k]    = rsn_seg_nack_at[k];
      rsn_seg_trig_base[k] = 1'b0;
      rsn_seg_nack_at[k] = 0;
      rsn_pause_valid[k] = 1'b0;
      if (rsn_seg_trig[k] == 0) rsn_seg_from_base(k, pk.t_first);
    end
    rsn_seg_win_at[k][w] = pk.t_first;
    if (rsn_seg_seen.exists(pk_key)) return;
    rsn_seg_seen[pk_key] = 1'b1;
    entry.at    = pk.t_first;
    entry.pkey  = pk_key;
    entry.w     = w;
    entry.rsn   = pk.rsn();
    entry.side  = aside;
    entry.due   = queued_first ? queued_due(s, p, pk, w, kept, entry.due_latest) : 0;
    entry.first = entry.due != 0;
    entry.trig  = rsn_seg_trig[k];
    entry.base  = rsn_seg_trig_base[k];
    entry.held  = tx_held_first[s];

    // A fill made while its own window is refused leaves through the
    // retransmission queue and is exempt from RSN order against that
    // window's kept packet, in either order
    entry.shelter = -1;
    if (entry.first && !kept && pk.ptype() == 8'h04 && r.valid && r.rsn_known && !r.kept_acked &&
        entry.due_latest + 2 >= r.first_nack_at && (!r.kept_sent || entry.due <= r.left_at)) begin
      entry.shelter = int'(r.kept_rsn);
    end
    high      = rsn_seg_high[k];
    step_high = rsn_seg_high[k];
    either    = entry.first && refill;
    if (entry.first) begin
      rsn_first_seen++;
      if (int'(p.conn[0]) == trace_conn || trace_conn == 65535) begin
        hrm_tb_log::info($sformatf("trace: %s: %s fell due at cycle %0d, walk trigger at cycle %0d%s",
                                   where, kept ? string'("kept packet") : string'("first fill"),
                                   entry.due, entry.trig,
                                   entry.base ? string'(" (first resend of a base)") : string'("")));
      end
      high = (entry.trig != 0 && entry.due < entry.trig) ? '{-1, -1} : rsn_seg_carry[k];
    end
    spared      = '{-1, -1};
    spared_pair = '{-1, -1};
    if (rsn_seg_log.exists(k)) foreach (rsn_seg_log[k][j]) begin
      rsn_sent_t prior = rsn_seg_log[k][j];
      bit        apart;
      if (either && prior.first && !(entry.trig != 0 && prior.due < entry.trig)) begin
        rsn_mark(step_high[prior.w], prior.rsn);
      end
      if (!entry.first && !prior.first) continue;

      // Of two kept packets or fills, the second is judged only when it
      // fell due before the first did, since the first leaves at once
      // through the retransmission queue unless a refusal holds it
      if (entry.w == prior.w &&
          ((prior.shelter >= 0 && prior.shelter == int'(entry.rsn)) ||
           (entry.shelter >= 0 && entry.shelter == int'(prior.rsn)))) begin
        continue;
      end
      if (entry.first && prior.first) begin
        apart = entry.due_latest >= prior.due;
        if (apart) begin
          rsn_mark(spared_pair[prior.w], prior.rsn);
          if (seq_before(pk.rsn(), prior.rsn)) pair_due = prior.due;
        end else begin
          rsn_mark(high[prior.w], prior.rsn);
        end
        continue;
      end
      // A kept packet or fill is judged against an earlier send only when
      // that send was taken for sending after the packet fell due, and a
      // send may have been taken up to the backlog bound before it left. A
      // later copy of a fill may be a walk's step, since a walk sends a
      // filled PSN as its fill.
      apart = entry.first ? ((!prior.side && prior.trig != 0 && entry.due < prior.trig) ||
                             entry.due_latest >= taken_from(s, prior.at, prior.held)) :
                            ((!aside || refill) && entry.trig != 0 && prior.due < entry.trig);
      if (!apart) begin
        rsn_mark(high[prior.w], prior.rsn);
      end else begin
        rsn_mark(spared[prior.w], prior.rsn);
        if (seq_before(pk.rsn(), prior.rsn)) begin
          spared_due  = entry.first ? entry.due : prior.due;
          spared_trig = entry.first ? prior.trig : entry.trig;
          spared_base = entry.first ? prior.base : entry.base;
          spared_take = entry.first && !(!prior.side && prior.trig != 0 && entry.due < prior.trig);
          if (spared_take) spared_trig = taken_from(s, prior.at, prior.held);
        end
      end
    end
    // A later fill copy that may be the fill queued when it fell due may as
    // well be a walk's step, so it is judged only where both would be
    if (either) begin
      rsn_fill_either++;
      for (int x = 0; x < 2; x++) begin
        if (high[x] >= 0 && (step_high[x] < 0 || seq_before(step_high[x], high[x]))) high[x] = step_high[x];
      end
    end
    rsn_seg_log[k].push_back(entry);
    trigger = $sformatf(" (%s%s%s)",
                        entry.trig != 0 ? string'("") :
                        rsn_seg_started[k] ? string'("walk of the rest of a refused window") :
                        string'("kept packets and fills with no walk started"),
                        entry.trig == 0 ? string'("") :
                        entry.base ? $sformatf("walk opened by the resend of a base at cycle %0d", entry.trig) :
                        $sformatf("walk opened by the NACK at cycle %0d", entry.trig),
                        entry.first ? $sformatf(", %s due %s",
                                                kept ? string'("kept packet") : string'("first fill"),
                                                due_text(entry.due)) : string'(""));
    if (!aside || rsn_seg_started[k]) rsn_seg_last_at[k] = pk.t_first;
    rsn_seg_resends++;
    if (high[other] >= 0 && seq_before(pk.rsn(), high[other])) begin
      hrm_tb_log::error($sformatf("%s: resent rsn %06h in the %s window after rsn %06h of the %s window in one walk, not in RSN order%s",
                                  where, pk.rsn(), w == 0 ? string'("push-data") : string'("request"),
                                  high[other], w == 0 ? string'("request") : string'("push-data"),
                                  trigger));
    end
    if (high[w] >= 0 && seq_before(pk.rsn(), high[w])) begin
      hrm_tb_log::error($sformatf("%s: resent rsn %06h in the %s window after rsn %06h of the same window in one walk, not in RSN order%s",
                                  where, pk.rsn(), w == 0 ? string'("push-data") : string'("request"),
                                  high[w], trigger));
    end
    unjudged = 1'b0;
    for (int x = 0; x < 2; x++) begin
      if (spared[x] >= 0 && seq_before(pk.rsn(), spared[x]) &&
          (high[x] < 0 || !seq_before(pk.rsn(), high[x]))) begin
        unjudged = 1'b1;
        hrm_tb_log::info($sformatf("%s: after rsn %06h in one walk, not judged because the kept packet or fill fell due %s, %s at cycle %0d",
                                   where, spared[x], due_text(spared_due),
                                   spared_take ? string'("and that send may have been taken for sending from") :
                                   spared_base ? string'("before the walk's first resend of a base left") :
                                                 string'("before the walk's NACK reached the sender"),
                                   spared_trig));
      end
    end
    if (unjudged) rsn_first_apart++;
    if (unjudged && spared_base && !spared_take) rsn_first_base_apart++;
    unjudged = 1'b0;
    for (int x = 0; x < 2; x++) begin
      if (spared_pair[x] >= 0 && seq_before(pk.rsn(), spared_pair[x]) &&
          (high[x] < 0 || !seq_before(pk.rsn(), high[x]))) begin
        unjudged = 1'b1;
        hrm_tb_log::info($sformatf("%s: after rsn %06h, not judged because that kept packet or fill fell due %s, and this %s may have fallen due after it (cycle %0d at the latest)",
                                   where, spared_pair[x], due_text(pair_due),
                                   kept ? string'("kept packet") : string'("fill"), entry.due_latest));
      end
    end
    if (unjudged) rsn_first_pairs_apart++;
    if (high[other] >= 0 || spared[other] >= 0) rsn_seg_mixed++;
    if (!entry.first && !rsn_seg_leftover(s, k, pk.t_first)) rsn_mark(rsn_seg_high[k][w], pk.rsn());
  endfunction

  // A send other than a kept packet or fill that leaves after the NACK of a
  // walk, within the backlog bound of it and before the walk has sent a
  // base, may have been taken before the NACK. It raises no mark, and the
  // walk drops it when it sends a base.
  function bit rsn_seg_leftover(int unsigned s, longint unsigned k, longint unsigned at);
    longint unsigned nack = rsn_seg_nack_at[k];
    if (nack == 0 && !rsn_seg_started[k] && !rsn_seg_trig_base[k]) nack = rsn_seg_trig[k];
    return nack != 0 && at > nack && at <= nack + nack_bound(s, k);
  endfunction

  function void note_held(int unsigned s, longint unsigned now);
    held_hist_at[s].push_back(now);
    held_hist[s].push_back(tx_held[s]);
  endfunction

  // The count of cycles TX ready was held low, as of the last packet that
  // started at or before a cycle, which is no more than the count then
  function longint unsigned held_before(int unsigned s, longint unsigned at);
    int lo = 0;
    int hi = held_hist_at[s].size() - 1;
    if (hi < 0 || held_hist_at[s][0] > at) return 0;
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (held_hist_at[s][mid] <= at) lo = mid;
      else hi = mid - 1;
    end
    return held_hist[s][lo];
  endfunction

  // The earliest cycle at which a packet that started at cycle at, with
  // the held count held then, may have been taken for sending
  function longint unsigned taken_from(int unsigned s, longint unsigned at, longint unsigned held);
    longint unsigned bare  = hrm_tb_base_pkg::backlog_cycles(wire_most[s], read_latency, 0);
    longint unsigned bound = bare;
    repeat (4) begin
      longint unsigned from = at > bound ? at - bound : 0;
      bound = bare + held - held_before(s, from);
    end
    return at > bound ? at - bound : 0;
  endfunction

  function longint unsigned nack_bound(int unsigned s, longint unsigned k);
    return backlog_bound(s, rsn_nack_held.exists(k) ? rsn_nack_held[k] : tx_held[s], tx_held_first[s]);
  endfunction

  function string due_text(longint unsigned due);
    return due > 1 ? $sformatf("at cycle %0d", due) :
                     string'("at a cycle not known, as a copy queued before its window's last NACK");
  endfunction

  // A walk with no NACK before it is timed from the departure of its first
  // resend of a base. The RTO expiry that set it came no later.
  function void rsn_seg_from_base(longint unsigned k, longint unsigned at);
    rsn_seg_trig[k]      = at;
    rsn_seg_trig_base[k] = 1'b1;
  endfunction

  function void rsn_mark(inout int mark, input int unsigned rsn);
    if (mark < 0 || seq_before(mark, rsn)) mark = rsn;
  endfunction

  // The earliest cycle at which a kept packet or a fill can have fallen
  // due, or 0 where no cause is seen. A timer fires no earlier than its
  // expiry and possibly two ticks later, which the ports do not show, so the
  // expiry itself is taken. A kept packet falls due at the first end of its
  // delay, which may round two cycles early. A fill of a pull is made by its
  // transaction timeout only once that has passed, and a fill of a push
  // follows a host-read error or NACK_CIE.
  function longint unsigned queued_due(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, bit kept,
                                       output longint unsigned latest);
    longint unsigned rk   = model.rsn_key(s, p, p.epoch, pk.rsn());
    longint unsigned late = ns_to_cycles(longint'(2) << model.tick_shift);
    longint unsigned due;
    hrm_tb_txn       t;
    latest = 0;
    if (kept) begin
      latest = kept_latest;
      return kept_due;
    end
    if (pk.ptype() != 8'h04 || !model.by_rsn.exists(rk)) return 0;
    t = model.by_rsn[rk];
    due = 0;
    if (t.is_pull) begin
      due    = t.t_accept + ns_to_cycles(model.txn_timeout_ns);
      latest = due + late;
      if (pk.t_first < due) due = 0;
    end else if (t.host_err) begin
      due    = model.mem[s].first_error(t.addr, t.len, t.t_accept);
      latest = due;
    end
    if (due == 0 && !t.is_pull && cie_nack_at.exists(key(s, p, w, pk.psn()))) begin
      due    = cie_nack_at[key(s, p, w, pk.psn())];
      latest = due;
    end
    if (due == 0 || fill_queued_before(s, p, w, pk.psn(), latest)) begin
      latest = 0;
      return 0;
    end
    return due;
  endfunction

  // A copy taken for sending before the fill was made whose descriptor the
  // formatter reads after that leaves as the fill (interface section 9.7),
  // so the fill queued when it fell due is the first fill copy of its PSN
  // that cannot have been taken before the latest cycle it was made at.
  // Every fill copy after that one is a later send of the fill.
  function bit fill_queued_before(int unsigned s, hrm_tb_pair p, int w, int unsigned psn,
                                  longint unsigned latest);
    longint unsigned k = key(s, p, w, psn);
    if (!sent.exists(k)) return 1'b0;
    foreach (sent[k][j]) begin
      hrm_tb_pkt c = sent[k][j];
      if (c.ptype() != 8'h04) continue;
      if (taken_from(s, c.t_first, held_before(s, c.t_first)) > latest) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A window is refused from an accepted NACK_RNR or NACK_RESOURCE until its
  // kept packet has left again, or until the delay ends when the kept packet
  // was acknowledged during it
  function bit refused(refusal_t r, longint unsigned now);
    return r.valid && r.rsn_known && !r.kept_sent && (!r.kept_acked || now + 2 < r.expiry);
  endfunction

  // Resends beside a refusal of the other window of an ordered connection.
  // While that window is refused nothing with an RSN after its kept packet
  // leaves again, and of two kept packets the one with the later RSN leaves
  // second. A copy that the scheduler took before the NACK arrived, by a
  // walk or through the retransmission queue, is not recalled and may start
  // within the backlog bound of the NACK. A kept packet is judged even so
  // when every end of its own delay that may have queued the copy came more
  // than RSN_NACK_TAKEN cycles after that NACK arrived, because it is queued
  // only when its delay ends. A probe that is not a kept packet and a
  // resend below the base are not judged.
  function bit check_rsn_refusal(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    refusal_t        own   = refusal[s][p.id][w];
    refusal_t        other = refusal[s][p.id][1 - w];
    bit              kept, walked, older, early, plain;
    longint unsigned ends[$];
    longint unsigned due, bound_own;
    longint unsigned bound;
    longint unsigned late = ns_to_cycles(longint'(2) << model.tick_shift);
    longint unsigned latest;
    string           names[2] = '{"push-data", "request"};

    // A copy of the kept packet after the window stopped being refused may
    // as well be a plain resend of its PSN, so it is judged only where both
    // readings fail, and in walks as a plain resend
    kept  = 1'b0;
    plain = !(own.valid && !own.kept_acked && pk.psn() == own.kept) || own.kept_sent;
    if (own.valid && !own.kept_acked && pk.psn() == own.kept) begin
      kept_ends(s, key(s, p, w, 0), pk.t_first, late, ends);
      kept = ends.size() > 0;
    end

    // A copy within the backlog bound of its own window's last NACK may
    // also be one that a walk of the pair took before that NACK
    bound_own = backlog_bound(s, own.held_nack, tx_held_first[s]);
    walked    = pair_walk_at.exists(key(s, p, 3, 0)) &&
                pair_walk_at[key(s, p, 3, 0)] + bound_own >= own.nack_at;
    older     = kept && walked && pk.t_first <= own.nack_at + bound_own;
    if (kept) begin
      kept_due    = older ? 1 : ends[0] > 2 ? ends[0] - 2 : 1;
      kept_latest = ends[ends.size() - 1] + late;
      if (pk.t_first + 2 >= own.expiry) refusal[s][p.id][w].kept_sent = 1'b1;
      if (older || ends.size() > 1) rsn_kept_either++;
    end
    if (!(own.valid && !own.kept_acked && pk.psn() == own.kept)) pair_walk_at[key(s, p, 3, 0)] = pk.t_first;
    if (!kept) plain = 1'b1;
    if (plain) kept = 1'b0;
    if (!kept && pk.psn() == seq_add(next_psn[s][p.id][w], 24'hFF_FFFF)) return kept;
    if (seq_before(pk.psn(), una[s][p.id][w])) return kept;
    if (!refused(other, pk.t_first)) return kept;
    bound = backlog_bound(s, other.held_nack, tx_held_first[s]);
    early = older || (ends.size() > 0 && ends[0] <= other.nack_at + RSN_NACK_TAKEN);
    if (pk.t_first <= other.nack_at + bound && (plain || early)) return kept;
    rsn_ref_judged++;
    if (kept) rsn_ref_kept_pairs++;
    if (!seq_before(other.kept_rsn, pk.rsn())) begin
      rsn_ref_below++;
      return kept;
    end
    due = queued_due(s, p, pk, w, kept, latest);
    if (kept) begin
      hrm_tb_log::error($sformatf("%s: kept packet with rsn %06h sent again before the kept packet %06h with the earlier rsn %06h of the refused %s window (NACK at cycle %0d, backlog bound %0d cycles, the earliest end of its own delay that may have queued it at cycle %0d)",
                                  where, pk.rsn(), other.kept, other.kept_rsn, names[1 - w],
                                  other.nack_at, bound, ends[0]));
    end else begin
      hrm_tb_log::error($sformatf("%s: resent rsn %06h while the %s window is refused and its kept packet %06h with the earlier rsn %06h has not left again (NACK at cycle %0d, backlog bound %0d cycles%s)",
                                  where, pk.rsn(), names[1 - w], other.kept, other.kept_rsn,
                                  other.nack_at, bound,
                                  due == 0 ? string'("") : $sformatf(", a first fill due at cycle %0d", due)));
    end
    return kept;
  endfunction

  // ===========================================================================
  // Kept copies
  // ===========================================================================

  // Every end of a delay queues one copy of the kept packet, which leaves
  // within the backlog bound, and a refusal that cuts a delay before its end
  // queues none. The ends that a new copy may be matched to, in time order,
  // are those for which the copies seen so far and this one can still each
  // be given an end of their own. The copy is recorded when there is one.
  // The latest end is held until a copy takes it, because a kept packet
  // whose delay ends while the other window is refused waits for that
  // window's kept packet.
  function void kept_ends(int unsigned s, longint unsigned ks, longint unsigned at,
                          longint unsigned late, output longint unsigned ends[$]);
    longint unsigned from = taken_from(s, at, tx_held_first[s]);
    ends = {};
    if (!kept_src.exists(ks)) return;
    kept_copy_at[ks].push_back(at);
    kept_copy_from[ks].push_back(from);
    for (int j = 0; j < kept_src[ks].size(); j++) begin
      if (!kept_fits(ks, j, at, from, late, 1'b1)) continue;
      if (kept_match(ks, j, late)) ends.push_back(kept_src[ks][j]);
    end
    if (ends.size() == 0) begin
      void'(kept_copy_at[ks].pop_back());
      void'(kept_copy_from[ks].pop_back());
    end
  endfunction

  // A copy seen before keeps every end it fitted when it left, because an
  // end that was the latest then may have waited past the backlog bound
  function bit kept_fits(longint unsigned ks, int j, longint unsigned at, longint unsigned from,
                         longint unsigned late, bit newest);
    longint unsigned q = kept_src[ks][j];
    return q <= at + 2 && (!newest || j == kept_src[ks].size() - 1 || q + late + RSN_NACK_TAKEN >= from);
  endfunction

  // Whether every copy but the newest has an end of its own once the
  // newest takes end TAKEN. Copies are in departure order and the ends a
  // copy fits form a run, so the earliest copy that fits each end in turn
  // takes it.
  function bit kept_match(longint unsigned ks, int taken, longint unsigned late);
    int n = kept_copy_at[ks].size() - 1;
    int left = n;
    bit used[$];
    for (int c = 0; c < n; c++) used.push_back(1'b0);
    for (int j = 0; j < kept_src[ks].size(); j++) begin
      if (j == taken) continue;
      for (int c = 0; c < n; c++) begin
        if (used[c] || !kept_fits(ks, j, kept_copy_at[ks][c], kept_copy_from[ks][c], late, 1'b0)) continue;
        used[c] = 1'b1;
        left--;
        break;
      end
    end
    return left == 0;
  endfunction

  // A refusal that starts a slot or names an earlier kept packet forgets
  // the ends, one that cuts a delay before its end drops that end, and
  // each adds the end of its own delay
  function void kept_end_add(longint unsigned ks, bit fresh, longint unsigned now,
                             longint unsigned expiry);
    if (fresh || !kept_src.exists(ks)) begin
      kept_src[ks]       = {};
      kept_copy_at[ks]   = {};
      kept_copy_from[ks] = {};
    end
    while (kept_src[ks].size() > 0 && kept_src[ks][kept_src[ks].size() - 1] > now + 2) begin
      void'(kept_src[ks].pop_back());
    end
    kept_src[ks].push_back(expiry);
    if (kept_src[ks].size() > 16) begin
      void'(kept_src[ks].pop_front());
      if (kept_copy_at[ks].size() > 0) begin
        void'(kept_copy_at[ks].pop_front());
        void'(kept_copy_from[ks].pop_front());
      end
    end
  endfunction

  // A NACK during a segment that is still live joins it. A walk that it
  // starts in a window with no resend since the NACK begins at the base and
  // is judged against the resends after the NACK alone, because those
  // before it could not wait for it. For the same reason a NACK replaces a
  // segment that holds only kept packets and fills.
  function void rsn_seg_start(longint unsigned k, longint unsigned now);
    if (rsn_seg_open.exists(k) && rsn_seg_open[k]) begin
      if ((rsn_seg_started[k] || rsn_seg_last_at[k] == 0) &&
          (rsn_seg_last_at[k] == 0 ? now <= rsn_seg_at[k] + RSN_SEG_WAIT :
           now <= rsn_seg_last_at[k] + walk_gap)) begin
        rsn_seg_nack_at[k] = now;
        return;
      end
      rsn_seg_close(k);
    end
    rsn_seg_open[k]    = 1'b1;
    rsn_seg_started[k] = 1'b0;
    rsn_seg_at[k]      = now;
    rsn_seg_last_at[k] = 0;
    rsn_seg_high[k]    = '{-1, -1};
    rsn_seg_nack_at[k] = 0;
    rsn_seg_win_at[k]  = '{0, 0};
    rsn_seg_trig[k]    = 0;
    rsn_seg_trig_base[k] = 1'b0;
    rsn_seg_carry[k]   = '{-1, -1};
    rsn_seg_count++;
  endfunction

  function void rsn_seg_close(longint unsigned k);
    rsn_seg_open[k] = 1'b0;
    rsn_seg_clear(k);
    rsn_seg_dropped.delete(k);
  endfunction

  function void rsn_seg_clear(longint unsigned k);
    longint unsigned gone[$];
    foreach (rsn_seg_seen[q]) if ((q & ~64'h7FF_FFFF) == (k & ~64'h7FF_FFFF)) gone.push_back(q);
    foreach (gone[j]) rsn_seg_seen.delete(gone[j]);
    rsn_seg_log.delete(k);
  endfunction

  // The walk keeps only the resends that left after the NACK at cycle
  // after, less those other than kept packets and fills that left within
  // the backlog bound of it, which may have been taken before it
  function void rsn_seg_keep_after(longint unsigned k, longint unsigned after, longint unsigned bound);
    rsn_sent_t kept[$];
    if (rsn_seg_log.exists(k)) begin
      foreach (rsn_seg_log[k][j]) begin
        if (rsn_seg_log[k][j].at <= after) continue;
        if (!rsn_seg_log[k][j].first && rsn_seg_log[k][j].at <= after + bound) begin
          rsn_seg_leftovers++;
          rsn_seg_dropped[k][rsn_seg_log[k][j].pkey] = 1'b1;
          continue;
        end
        kept.push_back(rsn_seg_log[k][j]);
      end
    end
    rsn_seg_clear(k);
    rsn_seg_high[k]    = '{-1, -1};
    rsn_seg_carry[k]   = '{-1, -1};
    rsn_seg_nack_at[k] = 0;
    rsn_seg_trig[k]    = after;
    rsn_seg_trig_base[k] = 1'b0;
    foreach (kept[j]) begin
      int w = kept[j].w;
      rsn_seg_seen[kept[j].pkey] = 1'b1;
      rsn_seg_log[k].push_back(kept[j]);
      if (kept[j].first) continue;
      if (rsn_seg_high[k][w] < 0 || seq_before(rsn_seg_high[k][w], kept[j].rsn)) begin
        rsn_seg_high[k][w] = kept[j].rsn;
      end
    end
  endfunction

  // A walk that ends by WALK_GAP while the other window is refused, below
  // the kept RSN and with packets above it still to resend, has stopped
  // before the kept packet. Its marks and resent PSNs are kept.
  function void rsn_seg_pause(int unsigned s, hrm_tb_pair p, longint unsigned k);
    rsn_pause_valid[k] = 1'b0;
    if (!rsn_seg_started[k] || rsn_seg_last_at[k] == 0) return;
    for (int x = 0; x < 2; x++) begin
      refusal_t r = refusal[s][p.id][x];
      int       y = 1 - x;
      if (!r.valid || !r.rsn_known || r.kept_acked) continue;
      if (r.left_at > r.nack_at && r.left_at <= rsn_seg_last_at[k] + walk_gap) continue;
      if (rsn_seg_high[k][y] >= 0 && !seq_before(rsn_seg_high[k][y], r.kept_rsn)) continue;
      if (!rsn_seg_left_above(s, p, y, r.kept_rsn)) continue;
      rsn_pause_valid[k] = 1'b1;
      rsn_pause_win[k]   = x;
      rsn_pause_high[k]  = rsn_seg_high[k];
      rsn_pause_trig[k]  = rsn_seg_trig[k];
      rsn_pause_trig_base[k] = rsn_seg_trig_base[k];
      rsn_pause_keys[k].delete();
      foreach (rsn_seg_seen[q]) begin
        if ((q & ~64'h7FF_FFFF) == (k & ~64'h7FF_FFFF)) rsn_pause_keys[k].push_back(q);
      end
      rsn_seg_paused++;
      return;
    end
  endfunction

  // An outstanding packet of window y with an RSN after rsn that the walk
  // has not resent
  function bit rsn_seg_left_above(int unsigned s, hrm_tb_pair p, int y, int unsigned rsn);
    for (int unsigned q = una[s][p.id][y]; q != next_psn[s][p.id][y]; q = seq_add(q, 1)) begin
      longint unsigned pk_key = key(s, p, y, q);
      if (!sent.exists(pk_key) || sent[pk_key].size() == 0 || rsn_seg_seen.exists(pk_key)) continue;
      if (seq_before(rsn, sent[pk_key][0].rsn())) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The first resend of the waiting window within WALK_GAP cycles of the
  // departure of the other window's kept packet continues the paused walk
  function bit rsn_seg_resume(int unsigned s, hrm_tb_pair p, longint unsigned k, int w,
                              longint unsigned now);
    refusal_t r;
    int       x;
    if (!rsn_pause_valid.exists(k) || !rsn_pause_valid[k]) return 1'b0;
    x = rsn_pause_win[k];
    r = refusal[s][p.id][x];
    if (w != 1 - x || r.left_at <= r.nack_at || now > r.left_at + walk_gap) return 1'b0;
    if (!rsn_seg_open.exists(k) || !rsn_seg_open[k]) rsn_seg_start(k, now);
    for (int j = 0; j < 2; j++) begin
      if (rsn_pause_high[k][j] >= 0 &&
          (rsn_seg_high[k][j] < 0 || seq_before(rsn_seg_high[k][j], rsn_pause_high[k][j]))) begin
        rsn_seg_high[k][j] = rsn_pause_high[k][j];
      end
    end
    foreach (rsn_pause_keys[k][j]) rsn_seg_seen[rsn_pause_keys[k][j]] = 1'b1;
    rsn_seg_carry[k]   = rsn_pause_high[k];
    rsn_seg_trig[k]    = rsn_pause_trig[k];
    rsn_seg_trig_base[k] = rsn_pause_trig_base[k];
    rsn_seg_started[k] = 1'b1;
    rsn_pause_valid[k] = 1'b0;
    rsn_seg_resumed++;
    return 1'b1;
  endfunction

  // A NACK that arrived up to WALK_GAP cycles before a resend of its
  // connection also counts as one that met a walk
  function void nack_before_retx(longint unsigned wk, int unsigned s, longint unsigned now);
    if (!nack_wait_at.exists(wk)) return;
    foreach (nack_wait_at[wk][j]) begin
      if (nack_wait_at[wk][j] + walk_gap >= now) nack_in_walk[s][nack_wait_kind[wk][j]]++;
    end
    nack_wait_at[wk].delete();
    nack_wait_kind[wk].delete();
  endfunction

  function int unsigned walk_most();
    int unsigned most = 0;
    foreach (walk_starts[k]) if (walk_starts[k] > most) most = walk_starts[k];
    return most;
  endfunction

  function void walk_clear();
    walk_first.delete();
    walk_last.delete();
    walk_starts.delete();
    walk_sent.delete();
    walk_next.delete();
    walk_resends = 0;
    fill_rsn.delete();
    fill_walks.delete();
    fill_firsts = 0;
  endfunction

  function void check_below_base(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, int w, string where);
    if (base_slack == 0 || !seq_before(pk.psn(), una[s][p.id][w])) return;
    if (pk.t_first > una_at[s][p.id][w] && pk.t_first - una_at[s][p.id][w] > below_base_most) begin
      below_base_most = pk.t_first - una_at[s][p.id][w];
    end
    if (pk.t_first > una_at[s][p.id][w] + base_slack) begin
      hrm_tb_log::error($sformatf("%s: resent %0d cycles after an ACK moved the base to %06h at cycle %0d",
                                  where, pk.t_first - una_at[s][p.id][w], una[s][p.id][w],
                                  una_at[s][p.id][w]));
    end
  endfunction

  // A full RESYNC gives bases the sender has reached, at most a window back
  function void check_full_resync(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    int unsigned value[3];
    value = '{pk.psn(), int'(pk.field(25, 3)), int'(pk.field(6, 3))};
    for (int unsigned w = 0; w < 3; w++) begin
      int unsigned next = next_psn[s][p.id][w];
      int unsigned size = (w == 1) ? p.req_win : p.data_win;
      if (seq_before(next, value[w]) || seq_diff(next, value[w]) > size) begin
        hrm_tb_log::error($sformatf("%s: full RESYNC names %06h for window %0d, next is %06h",
                                    where, value[w], w, next));
      end
    end
  endfunction

  // A request that has not been sent yet cannot be acknowledged, so the full
  // RESYNC of an ordered connection names no RSN past it. The receiver would
  // drop it as a duplicate.
  function void check_resync_rsn(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    if (!p.ordered) return;
    foreach (model.by_rsn[k]) begin
      hrm_tb_txn t = model.by_rsn[k];
      if (t.ini_end != s || t.pair != p || t.epoch != p.epoch || t.bad || t.done) continue;
      if (req_on_wire.exists(k)) continue;
      if (seq_before(t.rsn, pk.rsn())) begin
        hrm_tb_log::error($sformatf("%s: full RESYNC names rsn %06h past rsn %06h, which is queued and not sent yet",
                                    where, pk.rsn(), t.rsn));
        return;
      end
    end
  endfunction

  // NACK_RNR or NACK_RESOURCE at the sender: keep the earliest PSN, restart the delay
  function void note_refusal(int unsigned d, hrm_tb_pair p, hrm_tb_pkt pk, longint unsigned now);
    int unsigned w = pk.f_window();
    int unsigned q = pk.psn();
    bit          fresh;
    if (w > 2 || seq_before(q, una[d][p.id][w])) return;
    refusal_nacks[d]++;
    if (w == 2) cov.sample_event(hrm_tb_cov::EV_PDATA_REFUSED);

    // A kept packet whose delay has ended may already be queued, so the
    // ends of the slot stay until its kept packet is acknowledged or an
    // earlier one is kept
    fresh = !refusal[d][p.id][w].valid || refusal[d][p.id][w].kept_acked ||
            seq_before(q, refusal[d][p.id][w].kept);
    if (fresh) begin
      refusal[d][p.id][w].kept          = q;
      refusal[d][p.id][w].kept_acked    = 1'b0;
      refusal[d][p.id][w].first_nack_at = now;
    end
    kept_end_add(key(d, p, w, 0), fresh, now, now + ns_to_cycles(pk.field(16, 4)));
    rest_forget(d, p, int'(w));
    refusal[d][p.id][w].valid        = 1'b1;
    refusal[d][p.id][w].kept_sent    = 1'b0;
    refusal[d][p.id][w].rest_started = 1'b0;
    refusal[d][p.id][w].nack_at      = now;
    refusal[d][p.id][w].held_nack    = tx_held[d];
    refusal[d][p.id][w].expiry       = now + ns_to_cycles(pk.field(16, 4));
    refusal[d][p.id][w].hi           = next_psn[d][p.id][w];
    begin
      longint unsigned k = key(d, p, w, refusal[d][p.id][w].kept);
      refusal[d][p.id][w].rsn_known = sent.exists(k) && sent[k].size() > 0;
      if (refusal[d][p.id][w].rsn_known) refusal[d][p.id][w].kept_rsn = sent[k][0].rsn();
    end
    rest_order_start(d, p, w, now);
  endfunction

  function void note_push(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    longint unsigned rk = model.rsn_key(s, p, p.epoch, pk.rsn());
    hrm_tb_txn t;
    if (!model.by_rsn.exists(rk)) return;
    t = model.by_rsn[rk];
    if (pk.abort && !t.host_err) begin
      hrm_tb_log::error($sformatf("%s: aborted, but its payload reads without error", where));
    end
    if (t.psn_valid) return;
    t.psn_valid = 1'b1;
    t.psn       = pk.psn();
    push_wait[s][p.id].push_back(t);
  endfunction

  function void note_pull_req(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    longint unsigned rk = model.rsn_key(s, p, p.epoch, pk.rsn());
    hrm_tb_txn t;
    if (!model.by_rsn.exists(rk)) return;
    t = model.by_rsn[rk];
    if (t.req_psn_valid) return;
    t.req_psn_valid = 1'b1;
    t.req_psn       = pk.psn();

    // A pull that timed out before its PULL_REQ was acknowledged has its PSN
    // filled (interface section 9.10), so its PULL_REQ may first leave only
    // when the scheduler took it before the completion was made
    if (t.t_timeout_shown != 0 && t.epoch == p.epoch) begin
      longint unsigned bound = backlog_bound(s, held_before(s, t.t_timeout_shown), tx_held_first[s]);
      if (pk.t_first > t.t_timeout_shown + bound) begin
        t.req_after_timeout = 1'b1;
        hrm_tb_log::error($sformatf("%s: first PULL_REQ of rsn %06h starts %0d cycles after its CPL_TIMEOUT at cycle %0d, past the backlog bound of %0d cycles, where the PSN is to be filled",
                                    where, pk.rsn(), pk.t_first - t.t_timeout_shown, t.t_timeout_shown, bound));
      end
    end
  endfunction

  // PULL_DATA: handle of the PULL_REQ it answers, then wait for its ACK
  function void note_pull_data(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    longint unsigned hk = key(1 - s, p, 1, pk.rsn());
    longint unsigned rk = model.rsn_key(1 - s, p, p.epoch, pk.rsn());
    hrm_tb_txn t;
    if (!preq_handle.exists(hk)) begin
      hrm_tb_log::error($sformatf("%s: answers rsn %06h, for which no PULL_REQ was sent", where,
                                  pk.rsn()));
    end else if (pk.handle() != preq_handle[hk]) begin
      hrm_tb_log::error($sformatf("%s: handle %h, the PULL_REQ carried %h", where, pk.handle(),
                                  preq_handle[hk]));
    end
    if (!model.by_rsn.exists(rk)) return;
    t = model.by_rsn[rk];
    if (pk.abort && !t.rsp_host_err) begin
      hrm_tb_log::error($sformatf("%s: aborted, but its payload reads without error", where));
    end
    if (t.pd_sent) return;
    t.pd_sent = 1'b1;
    t.pd_psn  = pk.psn();
    pd_wait[s][p.id].push_back(t);
  endfunction

  // A NACK names a packet the peer sent, with its src_handle and RSN
  function void check_nack(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    longint unsigned k = key(1 - s, p, pk.f_window(), pk.psn());
    bit found = 1'b0;
    if (!sent.exists(k)) begin
      hrm_tb_log::error($sformatf("%s: NACK of a PSN the peer never sent", where));
      return;
    end
    for (int j = 0; j < sent[k].size(); j++) begin
      hrm_tb_pkt r = sent[k][j];
      int unsigned want = (r.ptype() == 8'h04) ? 0 : r.src_handle();
      if (pk.handle() == want && (pk.kind() == 3 || pk.rsn() == r.rsn())) found = 1'b1;
    end
    if (!found) begin
      hrm_tb_log::error($sformatf({"%s: handle %h or rsn %06h echo no transmission of the PSN ",
                                   "(src_handle %h, rsn %06h)"},
                                  where, pk.handle(), pk.rsn(), sent[k][$].src_handle(),
                                  sent[k][$].rsn()));
    end
  endfunction

  // The receiver can report only what was sent to it, and echoes a packet it received
  function void check_ack(int unsigned s, hrm_tb_pair p, hrm_tb_pkt pk, string where);
    int unsigned d = 1 - s;
    int unsigned cum[3];
    string       name[3];
    longint unsigned ek   = key(d, p, pk.f_window(), pk.echo_psn());
    longint unsigned echo_t1 = pk.field(16, 8);
    longint unsigned hold    = pk.field(28, 4);
    cum  = '{pk.data_cum(), pk.req_cum(), pk.pdata_cum()};
    name = '{"data_cum", "req_cum", "pdata_cum"};
    for (int unsigned w = 0; w < 3; w++) begin
      if (seq_before(next_psn[d][p.id][w], cum[w])) begin
        hrm_tb_log::error($sformatf("%s: %s %06h beyond next %06h", where, name[w], cum[w],
                                    next_psn[d][p.id][w]));
      end
    end
    if (sent.exists(ek)) begin
      hrm_tb_pkt echoed = null;
      for (int j = 0; j < sent[ek].size(); j++) if (sent[ek][j].t1() == echo_t1) echoed = sent[ek][j];
      if (echoed == null) begin
        hrm_tb_log::error($sformatf("%s: echo_t1 %0d matches no transmission of echo_psn", where,
                                    echo_t1));
      end else if (!echoed.rx_seen) begin
        hrm_tb_log::error($sformatf("%s: echoes a packet that has not arrived", where));
      end else if (hold > pk.ts_valid - echoed.rx_ts_lo) begin
        hrm_tb_log::error($sformatf("%s: hold %0d ns, more than the %0d ns since the echoed packet arrived",
                                    where, hold, pk.ts_valid - echoed.rx_ts_lo));
      end
    end else if (echo_t1 != 0 || echo_strict) begin
      hrm_tb_log::error($sformatf("%s: echo_psn %06h in window %0d names no packet of the peer (echo_t1 %0d)",
                                  where, pk.echo_psn(), pk.f_window(), echo_t1));
    end
    // base_rx: the push at data_cum has arrived
    if (pk.flags() & 8'h01) begin
      longint unsigned bk = key(d, p, 0, cum[0]);
      bit arrived = 1'b0;
      if (sent.exists(bk)) foreach (sent[bk][j]) if (sent[bk][j].rx_seen) arrived = 1'b1;
      if (!arrived) begin
        hrm_tb_log::error($sformatf("%s: base_rx set for push psn %06h, which has not arrived",
                                    where, cum[0]));
      end
    end
    if (sec_last_open && sec_last_again == 0 && p.id == sec_last_pair && s == 1 &&
        acked(pk, sec_last_psn, 0)) begin
      hrm_tb_log::error($sformatf("%s: acknowledges psn %06h, whose only copy was rejected on its last beat",
                                  where, sec_last_psn));
    end
    if (pk.ptype() != 8'h06) return;
    if (cum[0] + 128 > 24'hFF_FFFF) cov.sample_event(hrm_tb_cov::EV_EACK_WRAP);

    // bits for PSNs past the wrap, each bitmap counted from its own base
    begin
      longint unsigned bits_before = eack_wrap_bits;
      for (int unsigned i = 0; i < hrm_pkg::EACK_DATA_BM; i++) begin
        if (pk.bm(47, i) && i + 1 > 24'hFF_FFFF - cum[0]) eack_wrap_bits++;
        if (pk.bm(87, i) && i + 1 > 24'hFF_FFFF - cum[2]) eack_wrap_bits++;
      end
      for (int unsigned i = 0; i < hrm_pkg::EACK_REQ_BM; i++) begin
        if (pk.bm(71, i) && i + 1 > 24'hFF_FFFF - cum[1]) eack_wrap_bits++;
      end
      if (eack_wrap_bits != bits_before) eack_wrap_acks++;
    end
    for (int unsigned i = 0; i < hrm_pkg::EACK_DATA_BM; i++) begin
      bit ack_bit   = pk.bm(47, i);
      bit rx_bit    = pk.bm(63, i);
      bit pdata_bit = pk.bm(87, i);
      if (ack_bit && !rx_bit) begin
        hrm_tb_log::error($sformatf("%s: data_ack bit %0d without data_rx", where, i));
      end
      if ((ack_bit || rx_bit) && (i + 1 >= p.data_win || !seq_before(seq_add(cum[0], 1 + i),
                                                                     next_psn[d][p.id][0]))) begin
        hrm_tb_log::error($sformatf("%s: data bitmap bit %0d beyond the window or never sent",
                                    where, i));
      end
      if (pdata_bit && (i + 1 >= p.data_win || !seq_before(seq_add(cum[2], 1 + i),
                                                            next_psn[d][p.id][2]))) begin
        hrm_tb_log::error($sformatf("%s: pdata_ack bit %0d beyond the window or never sent",
                                    where, i));
      end
    end
    for (int unsigned i = 0; i < hrm_pkg::EACK_REQ_BM; i++) begin
      if (pk.bm(71, i) && (i + 1 >= p.req_win || !seq_before(seq_add(cum[1], 1 + i),
                                                              next_psn[d][p.id][1]))) begin
        hrm_tb_log::error($sformatf("%s: req_rx bit %0d beyond the window or never sent", where,
                                    i));
      end
    end
  endfunction

  // ===========================================================================
  // Delivered packets
  // ===========================================================================

  // The receiver forgets a push answered TRSP_RNR, so its next copy is no duplicate
  function void forget(int unsigned ini_end, hrm_tb_pair p, int unsigned psn);
    rcvd.delete(key(ini_end, p, 0, psn));
  endfunction

  function void clear_counts(int unsigned e);
    dup_drop[e]   = 0;
    win_drop[e]   = 0;
    stale_drop[e] = 0;
    stale_gen[e]  = 0;
    old_gen_rx[e]    = 0;
    old_gen_evt[e]   = 0;
    old_gen_maybe[e] = 0;
    ack_in[e]     = 0;
    ack_advancing[e] = 0;
    tx_pkts[e]  = 0;
    rx_pkts[e]  = 0;
    retx[e]     = 0;
    nack_tx[e]  = 0;
    nack_rx[e]  = 0;
    nack_rx_maybe[e] = 0;
    ack_tx[e]   = 0;
    sec_drop[e] = 0;
    aborted[e]  = 0;
  endfunction

  function void on_rx(hrm_tb_pkt pk, int unsigned d, longint unsigned now);
    hrm_tb_pair p;
    rx_pkts[d]++;
    last_activity = now;
    if (pk.is_ack()) begin
      int unsigned adv = 0;
      ack_rx_last[d].push_back(now);
      if (model.pair_of[d].exists(pk.dst_index())) begin
        hrm_tb_pair q = model.pairs[model.pair_of[d][pk.dst_index()]];
        int unsigned base = una[d][q.id][0];
        if (seq_before(base, pk.data_cum()) && !seq_before(next_psn[d][q.id][0], pk.data_cum())) begin
          adv = seq_diff(pk.data_cum(), base);
        end
      end
      ack_rx_adv[d].push_back(adv);
    end
    if (pk.sec_err || pk.sec_last) sec_drop[d]++;
    // A NACK of another generation than the connection's is a stale drop.
    // The specification gives no generation to a connection that a reset
    // has closed, so a NACK for one may count or not.
    if (pk.ptype() == 8'h07 && !pk.sec_err && !pk.sec_last && pk.b.size() == 32 &&
        pk.dst_index() < hrm_tb_base_pkg::NUM_CONN) begin
      if (hrm_tb_regs::gen_unknown[d].exists(pk.dst_index())) begin
        nack_rx_maybe[d]++;
      end else if (!hrm_tb_regs::ctx_gen[d].exists(pk.dst_index()) ||
                   hrm_tb_regs::ctx_gen[d][pk.dst_index()] == pk.dst_gen()) begin
        nack_rx[d]++;
      end
    end
    if (pk.sec_last) begin
      sec_last_open = 1'b1;
      sec_last_at   = now;
    end
    if (!enabled || pk.sec_err || pk.sec_last || pk.injected) return;
    if (!model.pair_of[d].exists(pk.dst_index())) return;
    p = model.pairs[model.pair_of[d][pk.dst_index()]];
    if (sec_last_open && sec_last_again == 0 && p.id == sec_last_pair && pk.ptype() == 8'h01 &&
        pk.psn() == sec_last_psn) begin
      sec_last_again = now;
    end
    if (int'(p.conn[0]) == trace_conn || trace_conn == 65535) begin
      hrm_tb_log::info($sformatf("trace: end %0d received %s", d, pk.describe()));
    end
    if (pk.dst_gen() != p.gen[d]) begin
      if ((p.open[d] || p.opening[d]) && p.epoch > 0) begin
        old_gen_rx[d]++;
        if (p.opening[d]) old_gen_maybe[d]++;
        else old_gen_evt[d]++;
      end
      return;
    end
    if (pk.ptype() == 8'h07 && pk.kind() == 5) unsync_nacks[d]++;
    if (pk.ptype() == 8'h07 && pk.kind() inside {3, 5} && p.open[d]) walk_nack(d, p, now, pk.kind());
    if (pk.ptype() == 8'h07 && pk.kind() == 2 && pk.f_window() < 2 &&
        !cie_nack_at.exists(key(d, p, pk.f_window(), pk.psn()))) begin
      cie_nack_at[key(d, p, pk.f_window(), pk.psn())] = now;
    end
    if (pk.ptype() inside {8'h01, 8'h04} && !pk.f_full()) cie_arrival(pk, p, d, now);
    if (pk.win() >= 0 && p.open[d]) begin
      longint unsigned k = key(1 - d, p, pk.win(), pk.psn());
      if (rcvd.exists(k)) dup_drop[d]++;
      else rcvd[k] = 1'b1;
    end
    if (pk.is_ack() && p.open[d]) begin
      ack_in[d]++;
      if (seq_before(una[d][p.id][0], pk.data_cum()) || seq_before(una[d][p.id][1], pk.req_cum()) ||
          seq_before(una[d][p.id][2], pk.pdata_cum())) begin
        ack_advancing[d]++;
      end
      echo_win[d][pk.f_window() & 2'b11]++;
    end
    if (pk.ptype() == 8'h07 && p.open[d]) begin
      longint unsigned wk = key(d, p, 3, 0);
      int unsigned     kind = pk.kind() & 7;
      if (last_retx_at.exists(wk) && last_retx_at[wk] + walk_gap >= now) begin
        nack_in_walk[d][kind]++;
      end else begin
        nack_wait_at[wk].push_back(now);
        nack_wait_kind[wk].push_back(kind);
      end
    end
    if (pk.is_ack() && p.open[d]) begin
      int unsigned cum[3];
      cum = '{pk.data_cum(), pk.req_cum(), pk.pdata_cum()};
      for (int unsigned w = 0; w < 3; w++) begin
        longint unsigned wk = key(d, p, w, 0);
        if (last_retx_at.exists(wk) && last_retx_at[wk] + walk_gap >= now &&
            seq_before(seq_add(last_retx_psn[wk], 1), cum[w]) &&
            !seq_before(next_psn[d][p.id][w], cum[w])) begin
          ack_past_walk[d]++;
        end
      end
    end
    if (pk.ptype() == 8'h07 && pk.kind() inside {1, 4}) begin
      refusal_rx_at[key(d, p, pk.f_window(), pk.psn())].push_back(now);
      note_refusal(d, p, pk, now);
    end
    if (!pk.is_ack()) return;

    // cwnd is the configured one once a rate-update result has followed an
    // ACK that advances a base
    if (cwnd_from[d][p.id] == 0 &&
        (seq_before(una[d][p.id][0], pk.data_cum()) || seq_before(una[d][p.id][1], pk.req_cum()) ||
         seq_before(una[d][p.id][2], pk.pdata_cum()))) begin
      cwnd_from[d][p.id] = now + 200;
    end
    if (walk_whole) note_walk_acked(d, p, pk);
    advance(d, p, 0, pk.data_cum());
    advance(d, p, 1, pk.req_cum());
    advance(d, p, 2, pk.pdata_cum());
    mark_acked(pk, p, d, now, 1'b1);
    mark_acked(pk, p, d, now, 1'b0);
    for (int unsigned w = 0; w < 3; w++) begin
      if (refusal[d][p.id][w].valid && !refusal[d][p.id][w].kept_acked &&
          acked(pk, refusal[d][p.id][w].kept, w)) begin
        refusal[d][p.id][w].kept_acked = 1'b1;
        refusal[d][p.id][w].hi         = next_psn[d][p.id][w];
        refusal[d][p.id][w].acked_at   = now;
        refusal[d][p.id][w].held_ack   = tx_held[d];
        rest_order_acked(d, p, w);
      end
    end

    acks_in[d][p.id]++;
  endfunction

  // A NACK_OOS or NACK_UNSYNC that reached end d starts walks, and a case
  // that injects one reports it here
  function void walk_nack(int unsigned d, hrm_tb_pair p, longint unsigned now, int unsigned kind);
    nack_arrival[d][p.id].push_back(now);
    nack_arrival_kind[d][p.id].push_back(kind);
    if (rsn_walk && p.ordered) begin
      rsn_nack_held[key(d, p, 3, 0)]   = tx_held[d];
      rsn_pause_valid[key(d, p, 3, 0)] = 1'b0;
      rsn_seg_start(key(d, p, 3, 0), now);
      if (rsn_seg_nack_at[key(d, p, 3, 0)] != now) begin
        rsn_seg_trig[key(d, p, 3, 0)]      = now;
        rsn_seg_trig_base[key(d, p, 3, 0)] = 1'b0;
      end
    end
    rest_forget(d, p, -1);
    rest_nack_at[key(d, p, 3, 0)] = now;
  endfunction

  // First arrival after cycle t of a NACK_RNR or NACK_RESOURCE for a PSN that
  // end e sent, or the largest cycle if none came
  function longint unsigned rnr_after(int unsigned e, hrm_tb_pair p, int unsigned psn,
                                      longint unsigned t, int unsigned w = 0);
    longint unsigned k = key(e, p, w, psn);
    if (refusal_rx_at.exists(k)) begin
      foreach (refusal_rx_at[k][j]) if (refusal_rx_at[k][j] > t) return refusal_rx_at[k][j];
    end
    return 64'hFFFF_FFFF_FFFF_FFFF;
  endfunction

  // A push that arrives for a PSN holding a CIE record draws NACK_CIE from
  // the record, until the fill of the PSN arrives
  function void cie_arrival(hrm_tb_pkt pk, hrm_tb_pair p, int unsigned r, longint unsigned now);
    longint unsigned rk = model.rsn_key(1 - r, p, p.epoch, pk.rsn());
    hrm_tb_txn t;
    if (!cie_record || !model.by_rsn.exists(rk)) return;
    t = model.by_rsn[rk];
    if (t.is_pull || t.final_rsp != hrm_pkg::TRSP_CIE) return;
    if (pk.ptype() == 8'h04) begin
      t.fill_seen = 1'b1;
    end else if (!t.fill_seen && now > t.t_final + 64) begin
      t.cie_nacks_due++;
      cov.sample_event(hrm_tb_cov::EV_CIE_AGAIN);
    end
  endfunction

  // PSNs of a window the ACK acknowledges: below its cumulative base, or
  // bits of its bitmap (data_ack, req_rx, pdata_ack)
  function bit acked(hrm_tb_pkt pk, int unsigned psn, int unsigned w);
    int unsigned cum = (w == 0) ? pk.data_cum() : (w == 1) ? pk.req_cum() : pk.pdata_cum();
    int unsigned last = (w == 0) ? 47 : (w == 1) ? 71 : 87;
    int unsigned width = (w == 1) ? hrm_pkg::EACK_REQ_BM : hrm_pkg::EACK_DATA_BM;
    int unsigned i;
    if (seq_before(psn, cum)) return 1'b1;
    if (pk.ptype() != 8'h06 || psn == cum) return 1'b0;
    i = seq_diff(psn, cum) - 1;
    if (i >= width) return 1'b0;
    return pk.bm(last, i);
  endfunction

  // Pushes or PULL_DATA sent by end e on the pair that the ACK covers
  function void mark_acked(hrm_tb_pkt pk, hrm_tb_pair p, int unsigned e, longint unsigned now,
                           bit is_push);
    hrm_tb_txn q[$] = is_push ? push_wait[e][p.id] : pd_wait[e][p.id];
    hrm_tb_txn keep[$];
    foreach (q[k]) begin
      hrm_tb_txn t = q[k];
      if (t.epoch != p.epoch) continue;
      if (acked(pk, is_push ? t.psn : t.pd_psn, is_push ? 0 : 2)) begin
        if (is_push) t.t_acked = now;
        else t.pd_acked_at = now;
      end else begin
        keep.push_back(t);
      end
    end
    if (is_push) push_wait[e][p.id] = keep;
    else pd_wait[e][p.id] = keep;
  endfunction

  // Window state of a pair at both senders, for a hang report
  function void dump_pair(hrm_tb_pair p);
    for (int unsigned e = 0; e < 2; e++) begin
      $display("wire: end %0d conn %0d sends data %06h..%06h req %06h..%06h pdata %06h..%06h (base..next)",
               e, p.conn[e], una[e][p.id][0], next_psn[e][p.id][0], una[e][p.id][1],
               next_psn[e][p.id][1], una[e][p.id][2], next_psn[e][p.id][2]);
    end
  endfunction

  // A base moves only forward and never past what was sent
  function void advance(int unsigned e, hrm_tb_pair p, int unsigned w, int unsigned cum);
    int unsigned base = una[e][p.id][w];
    int unsigned next = next_psn[e][p.id][w];
    if (seq_before(base, cum) && !seq_before(next, cum)) begin
      una[e][p.id][w]    = cum;
      una_at[e][p.id][w] = last_activity;
    end
  endfunction

  `include "hrm_tb_rest_order.svh"

endclass

// =============================================================================
// Network link
// =============================================================================

class hrm_tb_net;
  localparam int unsigned NUM_CLASSES = 12;

  virtual hrm_tb_if src;
  virtual hrm_tb_if dst;
  int unsigned      s;
  int unsigned      d;
  hrm_tb_wire_mon   mon;
  hrm_tb_cov        cov;

  hrm_tb_pkt        flight[$];
  hrm_tb_pkt        inject[$];
  hrm_tb_pkt        cap;
  hrm_tb_pkt        out;
  int unsigned      out_beat;
  longint           credit;
  longint unsigned  last_due;

  // ts_i of the previous cycle at each end, the time the block registers
  longint unsigned  src_ts_prev;
  longint unsigned  dst_ts_prev;

  // knobs
  int unsigned      delay;
  int unsigned      jitter;
  int unsigned      drop_ppm;
  int unsigned      dup_ppm;
  int unsigned      reorder_ppm;
  int unsigned      sec_ppm;
  int unsigned      sec_dup_ppm;
  int unsigned      sec_last_nth;
  int unsigned      sec_last_seen;
  int unsigned      drop_type;
  int unsigned      drop_kind;
  int unsigned      drop_first;
  int unsigned      drop_each;
  int unsigned      late_ppm;
  int unsigned      late_max;
  longint unsigned  hold_ack;
  longint unsigned  held_at;
  longint unsigned  held_out_at;
  hrm_tb_pkt        held[$];
  hrm_tb_pkt        held_ack;
  hrm_tb_pkt        lost[$];
  bit               keep_losses;
  int unsigned      rate;
  bit               inject_mode;
  bit               sink_only;
  bit               keep;
  hrm_tb_pkt        kept[$];
  hrm_tb_ready_gen  tx_gen;
  hrm_tb_ready_gen  rx_gen;

  // the n-th packet of every class duplicated, reordered or delayed
  int unsigned      dup_each;
  int unsigned      reorder_each;
  int unsigned      late_each;

  // cut link, per-PSN drops and a hold of every ACK, set by a case
  bit               cut;
  bit               cut_conn[int unsigned];
  int unsigned      drop_psn[longint unsigned];
  longint unsigned  ack_hold_until;
  bit               drop_full_resync;
  bit               tx_stop;

  // counts
  longint unsigned  dropped;
  longint unsigned  duplicated;
  longint unsigned  reordered;
  longint unsigned  sec_marked;
  longint unsigned  type_dropped;
  longint unsigned  delayed;
  longint unsigned  class_sent[NUM_CLASSES];
  longint unsigned  class_dropped[NUM_CLASSES];
  longint unsigned  class_dup[NUM_CLASSES];
  longint unsigned  class_reordered[NUM_CLASSES];
  longint unsigned  class_delayed[NUM_CLASSES];
  longint unsigned  cut_lost;
  longint unsigned  acks_held;
  longint unsigned  bytes_sent;
  longint unsigned  pkts_sent;
  longint unsigned  rx_first_beats[$];

  function new(virtual hrm_tb_if src, virtual hrm_tb_if dst, int unsigned s, hrm_tb_wire_mon mon,
               hrm_tb_cov cov);
    this.src    = src;
    this.dst    = dst;
    this.s      = s;
    this.d      = 1 - s;
    this.mon    = mon;
    this.cov    = cov;
    delay       = hrm_tb_knob::get("NET_DELAY", 400);
    jitter      = hrm_tb_knob::get("NET_JITTER", 100);
    drop_ppm    = hrm_tb_knob::get("NET_DROP_PPM", 0);
    dup_ppm     = hrm_tb_knob::get("NET_DUP_PPM", 0);
    reorder_ppm = hrm_tb_knob::get("NET_REORDER_PPM", 0);
    sec_ppm     = hrm_tb_knob::get("NET_SEC_ERR_PPM", 0);
    sec_dup_ppm = hrm_tb_knob::get("NET_SEC_DUP_PPM", 0);
    sec_last_nth = (s == 0) ? hrm_tb_knob::get("NET_SEC_LAST", 0) : 0;
    drop_type   = (s == hrm_tb_knob::get("NET_DROP_FROM", 1)) ? hrm_tb_knob::get("NET_DROP_TYPE", 0) : 0;
    drop_kind   = hrm_tb_knob::get("NET_DROP_KIND", 0);
    drop_first  = hrm_tb_knob::get("NET_DROP_FIRST", 1);
    drop_each   = hrm_tb_knob::get("NET_DROP_EACH", 0);
    late_ppm    = hrm_tb_knob::get("NET_LATE_PPM", 0);
    late_max    = hrm_tb_knob::get("NET_LATE_MAX", 4000);
    dup_each     = hrm_tb_knob::get("NET_DUP_EACH", 0);
    reorder_each = hrm_tb_knob::get("NET_REORDER_EACH", 0);
    late_each    = hrm_tb_knob::get("NET_LATE_EACH", 0);
    rate        = hrm_tb_knob::get("NET_RATE_MB", hrm_tb_base_pkg::LINE_MB_PER_CYCLE);
    tx_gen      = new(hrm_tb_knob::get("NET_TX_READY_PCT", 95), hrm_tb_knob::get("NET_STALL_BURST", 6));
    rx_gen      = new(hrm_tb_knob::get("NET_RX_VALID_PCT", 95), hrm_tb_knob::get("NET_STALL_BURST", 6));
  endfunction

  // ===========================================================================
  // Packet classes for the loss accounting
  // ===========================================================================

  static function int unsigned pkt_class(hrm_tb_pkt pk);
    case (pk.ptype())
      8'h01:   return 0;
      8'h02:   return 1;
      8'h03:   return 2;
      8'h04:   return pk.f_full() ? 11 : 10;
      8'h05:   return 3;
      8'h06:   return 4;
      8'h07:   return (pk.kind() inside {[1 : 5]}) ? 4 + pk.kind() : 5;
      default: return 0;
    endcase
  endfunction

  static function string class_name(int unsigned c);
    string names[NUM_CLASSES] = '{"PUSH_DATA", "PULL_REQ", "PULL_DATA", "BACK", "EACK", "NACK_RNR",
                                  "NACK_CIE", "NACK_OOS", "NACK_RESOURCE", "NACK_UNSYNC",
                                  "filling RESYNC", "full RESYNC"};
    return names[c];
  endfunction

  function int unsigned in_flight();
    return flight.size() + inject.size() + held.size() + (out != null ? 1 : 0) +
           (cap != null ? 1 : 0);
  endfunction

  // ===========================================================================
  // Transmit side
  // ===========================================================================

  function void capture();
    int unsigned bytes = 0;
    if (cap == null && src.tx_tvalid) begin
      cap = new();
      cap.src      = s;
      cap.ts_valid = src_ts_prev;
    end
    if (!(src.tx_tvalid && src.tx_tready)) begin
      if (src.tx_tvalid) cov.sample_bp(hrm_tb_cov::BP_TX);
      return;
    end
    if (cap.b.size() == 0) begin
      mon.tx_held_first[s] = mon.tx_held[s];
      mon.note_held(s, src.cycle);
      cap.t_first    = src.cycle;
      cap.ts_first   = src.ts;
      cap.flow_label = src.tx_tuser.flow_label;
    end else if (cap.flow_label != src.tx_tuser.flow_label) begin
      hrm_tb_log::error($sformatf("end %0d: flow label changed inside a packet", s));
    end
    for (int unsigned k = 0; k < hrm_tb_base_pkg::BEAT_B; k++) begin
      if (src.tx_tkeep[k]) begin
        cap.b.push_back(src.tx_tdata[8*k +: 8]);
        bytes++;
      end
    end
    credit -= longint'(bytes) * 1000;
    bytes_sent += bytes;
    if (src.tx_tlast) begin
      cap.t_last = src.cycle;
      cap.abort  = src.tx_tuser.pkt_abort;
      pkts_sent++;
      mon.on_tx(cap);
      if (keep) kept.push_back(cap);
      if (!cap.abort && !sink_only) enqueue(cap);
      cap = null;
    end
  endfunction

  // Held packets wait in order of their due cycle while later ones pass them
  function void hold(hrm_tb_pkt pk);
    int unsigned k = held.size();
    while (k > 0 && held[k - 1].due > pk.due) k--;
    held.insert(k, pk);
  endfunction

  function void enqueue(hrm_tb_pkt pk);
    longint unsigned due;
    int unsigned c = pkt_class(pk);
    class_sent[c]++;

    // a cut link loses everything, or the packets of the cut connections
    if (cut || cut_conn.exists(pk.dst_index())) begin
      cut_lost++;
      return;
    end

    // every full RESYNC while a case asks for it
    if (drop_full_resync && pk.ptype() == 8'h04 && pk.f_full()) begin
      dropped++;
      class_dropped[c]++;
      return;
    end

    // the next transmissions of one PSN
    if (drop_psn.size() > 0 && pk.win() >= 0 && mon.model.pair_of[d].exists(pk.dst_index())) begin
      hrm_tb_pair      p = mon.model.pairs[mon.model.pair_of[d][pk.dst_index()]];
      longint unsigned k = mon.key(s, p, pk.win(), pk.psn());
      if (drop_psn.exists(k) && drop_psn[k] > 0) begin
        drop_psn[k]--;
        dropped++;
        class_dropped[c]++;
        hrm_tb_log::info($sformatf("link %0d drops %s", s, pk.describe()));
        lost.push_back(pk);
        return;
      end
    end

    if (chance_ppm(drop_ppm)) begin
      dropped++;
      class_dropped[c]++;
      if (keep_losses && c inside {0, 1, 2, 10}) lost.push_back(pk);
      return;
    end

    // the n-th packet of every class
    if (drop_each > 0 && class_sent[c] == drop_each) begin
      dropped++;
      class_dropped[c]++;
      hrm_tb_log::info($sformatf("link %0d drops %s: %s", s, class_name(c), pk.describe()));
      lost.push_back(pk);
      return;
    end

    // targeted loss: the first packets of one type (and NACK kind)
    if (drop_type != 0 && type_dropped < drop_first && pk.ptype() == drop_type &&
        (drop_kind == 0 || pk.kind() == drop_kind)) begin
      type_dropped++;
      class_dropped[c]++;
      hrm_tb_log::info($sformatf("link %0d drops %s", s, pk.describe()));
      lost.push_back(pk);
      return;
    end

    // every ACK held until a set cycle, in order, while other packets pass
    if (ack_hold_until > src.cycle && pk.is_ack()) begin
      pk.due = ack_hold_until;
      acks_held++;
      hold(pk);
      return;
    end

    // one ACK held back while later packets pass it
    if (hold_ack > 0 && pk.is_ack()) begin
      pk.due   = src.cycle + hold_ack;
      held_at  = src.cycle;
      hold_ack = 0;
      held_ack = pk;
      hold(pk);
      return;
    end

    // a late packet, passed by the packets sent after it
    if (chance_ppm(late_ppm) || (late_each > 0 && class_sent[c] >= late_each && class_delayed[c] == 0)) begin
      pk.due = src.cycle + delay + rnd(0, jitter) + rnd(1, late_max);
      delayed++;
      class_delayed[c]++;
      hold(pk);
      return;
    end
    due = src.cycle + delay + rnd(0, jitter);
    if (due < last_due) due = last_due;
    last_due = due;
    pk.due = due;
    pk.sec_err = chance_ppm(sec_ppm);
    if (pk.sec_err) sec_marked++;

    // rejection on the last beat of a first transmission of the largest push
    if (sec_last_nth > 0 && pk.ptype() == 8'h01 && !pk.f_retx() &&
        pk.plen() == hrm_tb_base_pkg::MAX_PAYLOAD && ++sec_last_seen == sec_last_nth &&
        mon.model.pair_of[d].exists(pk.dst_index())) begin
      pk.sec_last        = 1'b1;
      mon.sec_last_pair  = mon.model.pair_of[d][pk.dst_index()];
      mon.sec_last_psn   = pk.psn();
      mon.sec_last_rsn   = pk.rsn();
      sec_marked++;
      hrm_tb_log::info($sformatf("link %0d rejects on the last beat %s", s, pk.describe()));
    end
    if (flight.size() > 0 && (chance_ppm(reorder_ppm) ||
        (reorder_each > 0 && class_sent[c] >= reorder_each && class_reordered[c] == 0))) begin
      flight.insert(flight.size() - 1, pk);
      reordered++;
      class_reordered[c]++;
    end else begin
      flight.push_back(pk);
    end
    if (chance_ppm(dup_ppm) || (dup_each > 0 && class_sent[c] >= dup_each && class_dup[c] == 0)) begin
      hrm_tb_pkt copy = new();
      class_dup[c]++;
      copy.b       = pk.b;
      copy.src     = pk.src;
      copy.due     = due;
      copy.sec_err = chance_ppm(sec_dup_ppm);
      if (copy.sec_err) sec_marked++;
      flight.push_back(copy);
      duplicated++;
    end
  endfunction

  // Held ACKs become due now, in the order they were sent
  function void release_acks();
    ack_hold_until = 0;
    foreach (held[k]) if (held[k].is_ack() && held[k].due > dst.cycle) held[k].due = dst.cycle;
  endfunction

  // ===========================================================================
  // Receive side
  // ===========================================================================

  function void present();
    logic [hrm_tb_base_pkg::DATA_W-1:0] data;
    logic [hrm_tb_base_pkg::BEAT_B-1:0] keep;
    int unsigned base = out_beat * hrm_tb_base_pkg::BEAT_B;
    bit last;
    data = '0;
    keep = '0;
    for (int unsigned k = 0; k < hrm_tb_base_pkg::BEAT_B; k++) begin
      if (base + k < out.b.size()) begin
        data[8*k +: 8] = out.b[base + k];
        keep[k] = 1'b1;
      end
    end
    last = base + hrm_tb_base_pkg::BEAT_B >= out.b.size();
    dst.rx_tvalid         <= 1'b1;
    dst.rx_tdata          <= data;
    dst.rx_tkeep          <= keep;
    dst.rx_tlast          <= last;
    dst.rx_tuser.sec_err  <= out.sec_err || (out.sec_last && last);
  endfunction

  function void deliver();
    bit gap;
    if (dst.rx_tvalid && dst.rx_tready) begin
      if (out_beat == 0) begin
        rx_first_beats.push_back(dst.cycle);
        out.rx_ts_lo = dst_ts_prev;
        out.rx_seen  = 1'b1;
      end
      out_beat++;
      if (dst.rx_tlast) begin
        mon.on_rx(out, d, dst.cycle);
        out = null;
      end
    end else if (dst.rx_tvalid) begin
      cov.sample_bp(hrm_tb_cov::BP_RX);
      return;
    end

    // gaps are allowed between beats, never inside a held beat
    gap = !inject_mode && !rx_gen.next();
    if (inject.size() > 0) gap = 1'b0;
    if (out == null && !gap) begin
      if (held.size() > 0 && held[0].due <= dst.cycle) begin
        out = held.pop_front();
        out_beat = 0;
        held_out_at = dst.cycle;
      end else if (inject.size() > 0) begin
        out = inject.pop_front();
        out_beat = 0;
      end else if (!inject_mode && flight.size() > 0 && flight[0].due <= dst.cycle) begin
        out = flight.pop_front();
        out_beat = 0;
      end
    end
    if (out != null && !gap) present();
    else dst.rx_tvalid <= 1'b0;
  endfunction

  function void idle_signals();
    src.tx_tready <= 1'b0;
    dst.rx_tvalid <= 1'b0;
    dst.rx_tdata  <= '0;
    dst.rx_tkeep  <= '0;
    dst.rx_tlast  <= 1'b0;
    dst.rx_tuser  <= '0;
  endfunction

  task run();
    forever begin
      @(posedge src.clk);

      // the partners of a block in reset drop what they hold of a packet
      if (!src.drv_ok) begin
        cap = null;
        src.tx_tready <= 1'b0;
      end else begin
        bit ready;
        capture();
        if (credit < longint'(hrm_tb_base_pkg::BEAT_B) * 1000) credit += rate;
        ready = !tx_stop && tx_gen.next();
        if (!ready) mon.tx_held[s]++;
        src.tx_tready <= ready && credit > 0;
      end

      if (!dst.drv_ok) begin
        out = null;
        dst.rx_tvalid <= 1'b0;
      end else begin
        deliver();
      end
      src_ts_prev = src.ts;
      dst_ts_prev = dst.ts;
    end
  endtask
endclass
