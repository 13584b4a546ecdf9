// =============================================================================
// hrm_tb_cases.svh : case flows and measurements
// =============================================================================

class hrm_tb_cases extends hrm_tb_wrap;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Traffic cases
  // ===========================================================================

  task t_traffic();
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    if (hrm_tb_knob::get("INJECT_STRAYS", 0)) begin
      while (model.cpl_count[0] + model.cpl_count[1] < txns / 4) @(posedge vif[0].clk);
      inject_strays();
    end
    wait_done();
    quiesce();
    if (hrm_tb_knob::get("NET_SEC_LAST", 0)) check_sec_last();
    if (hrm_tb_knob::get("EXPECT_ECHO_REQ", 0) && mon.echo_win[0][1] == 0) begin
      hrm_tb_log::error("no ACK that reached A echoed a PULL_REQ, the case proves nothing");
    end
    if (mon.cwnd_cap > 0) begin
      int unsigned req_out = 0;
      foreach (pairs[k]) begin
        for (int unsigned e = 0; e < 2; e++) begin
          if (mon.max_out[e][pairs[k].id][1] > req_out) req_out = mon.max_out[e][pairs[k].id][1];
        end
      end
      hrm_tb_log::info($sformatf("cwnd %0d: up to %0d PULL_REQs and %0d and %0d data packets of both data windows outstanding, %0d and %0d new packets took the last place of cwnd",
                                 mon.cwnd_cap, req_out, mon.max_data_out[0], mon.max_data_out[1],
                                 mon.cwnd_full[0], mon.cwnd_full[1]));
      if (mon.cwnd_full[0] + mon.cwnd_full[1] == 0) begin
        hrm_tb_log::error($sformatf("no data window filled cwnd %0d, the case proves nothing", mon.cwnd_cap));
      end
      if (req_out <= mon.cwnd_cap) begin
        hrm_tb_log::error($sformatf("at most %0d PULL_REQs outstanding with cwnd %0d: pull requests are limited by cwnd",
                                    req_out, mon.cwnd_cap));
      end
      if (mon.max_data_out[0] <= mon.cwnd_cap && mon.max_data_out[1] <= mon.cwnd_cap) begin
        hrm_tb_log::error($sformatf("push and pull data together never exceeded cwnd %0d: the data windows share it",
                                    mon.cwnd_cap));
      end
    end
    if (hrm_tb_knob::get("EXPECT_EACK_WRAP", 0)) begin
      hrm_tb_log::info($sformatf("%0d EACK bits set for PSNs past the wrap, in %0d EACKs", mon.eack_wrap_bits,
                                 mon.eack_wrap_acks));
      if (mon.eack_wrap_bits == 0) begin
        hrm_tb_log::error("no EACK marked a PSN past the sequence wrap, the case proves nothing");
      end
    end
    if (push_wait_max > 0) begin
      hrm_tb_log::info($sformatf("%0d pushes taken while the pull stream stalled",
                                 both_waiting[0] + both_waiting[1]));
      if (both_waiting[0] + both_waiting[1] == 0) begin
        hrm_tb_log::error("no push was taken while the pull stream stalled, the case proves nothing");
      end
    end
    if (hrm_tb_knob::get("EXPECT_FILL_STEP", 0)) begin
      hrm_tb_log::info($sformatf("expected RSN stepped over recorded fills %0d and %0d times",
                                 hrm_tb_probe::fill_steps[0], hrm_tb_probe::fill_steps[1]));
      if (hrm_tb_probe::fill_steps[0] + hrm_tb_probe::fill_steps[1] == 0) begin
        hrm_tb_log::error("no refusal moved the expected RSN back below a recorded fill, the case proves nothing");
      end
    end
    if (hrm_tb_knob::get("EXPECT_DROP_ALL", 0)) check_drop_classes();
    if (hrm_tb_knob::get("EXPECT_LOST_RNR", 0)) check_lost_rnr();
    if (hrm_tb_knob::get("EXPECT_UNSYNC", 0)) check_unsync();
    if (mon.rsn_walk) begin
      hrm_tb_log::info($sformatf("%0d walks on ordered connections (%0d opened by a resend of a base, %0d rests of refused windows), %0d resends judged, %0d of them after a resend of the other window, %0d resends while the other window was refused, %0d resends not judged against a kept packet or fill that fell due before the walk's NACK or first resend of a base (%0d of them in walks opened by a base), %0d not judged against a kept packet or fill that fell due first, %0d kept copies that more than one end of a delay may have queued, %0d sends after a NACK that may have been taken before it, %0d later fill copies judged both as the queued fill and as a walk step",
                                 mon.rsn_seg_count, mon.rsn_seg_base_opened, mon.rsn_seg_rests,
                                 mon.rsn_seg_resends, mon.rsn_seg_mixed, mon.rsn_ref_judged,
                                 mon.rsn_first_apart, mon.rsn_first_base_apart, mon.rsn_first_pairs_apart,
                                 mon.rsn_kept_either, mon.rsn_seg_leftovers, mon.rsn_fill_either));
      hrm_tb_log::info(mon.rest_order_summary());
      if (mon.rsn_seg_mixed == 0) begin
        hrm_tb_log::error("no walk resent both the request and push-data windows of an ordered connection, the RSN order check proves nothing");
      end
    end
    if (hrm_tb_knob::get("EXPECT_TLP", 0)) begin
      longint unsigned probes;
      regs[0].read_stat(hrm_pkg::ST_TLP, probes);
      if (probes == 0) hrm_tb_log::error("end 0: no probe while answers were held past REG_TLP");
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Loss of every packet class
  // ===========================================================================

  // Each class must have lost a packet on both links, or the case has not
  // shown its recovery in both directions
  task check_drop_classes();
    string missing = "";
    for (int unsigned c = 0; c < hrm_tb_net::NUM_CLASSES; c++) begin
      hrm_tb_log::info($sformatf("%-14s sent %0d and %0d, dropped %0d and %0d (A to B, B to A)",
                                 hrm_tb_net::class_name(c), net[0].class_sent[c],
                                 net[1].class_sent[c], net[0].class_dropped[c],
                                 net[1].class_dropped[c]));
      for (int unsigned e = 0; e < 2; e++) begin
        if (net[e].class_dropped[c] == 0) begin
          missing = {missing, $sformatf(" %s from %s", hrm_tb_net::class_name(c), e ? "B" : "A")};
        end
      end
    end
    hrm_tb_log::info($sformatf("link 0 delayed %0d packets, link 1 %0d", net[0].delayed,
                               net[1].delayed));
    if (missing != "") hrm_tb_log::error({"no packet dropped of class", missing});
    if (hrm_tb_knob::get("EXPECT_DISTURB_ALL", 0)) check_disturb_classes();
  endtask

  // Each class must also have been duplicated, reordered and delayed on one
  // of the two links
  task check_disturb_classes();
    string missing = "";
    for (int unsigned c = 0; c < hrm_tb_net::NUM_CLASSES; c++) begin
      longint unsigned dup  = net[0].class_dup[c] + net[1].class_dup[c];
      longint unsigned re   = net[0].class_reordered[c] + net[1].class_reordered[c];
      longint unsigned late = net[0].class_delayed[c] + net[1].class_delayed[c];
      hrm_tb_log::info($sformatf("%-14s duplicated %0d, reordered %0d, delayed %0d", hrm_tb_net::class_name(c),
                                 dup, re, late));
      if (dup == 0) missing = {missing, $sformatf(" %s not duplicated", hrm_tb_net::class_name(c))};
      if (re == 0) missing = {missing, $sformatf(" %s not reordered", hrm_tb_net::class_name(c))};
      if (late == 0) missing = {missing, $sformatf(" %s not delayed", hrm_tb_net::class_name(c))};
    end
    if (missing != "") hrm_tb_log::error({"the case proves nothing for a class:", missing});
  endtask

  // Each NACK_RNR that the link dropped names a push that A sent again
  // before any NACK_RNR for it arrived, while A's retransmission timer fired,
  // and the target ULP took that push once
  task check_lost_rnr();
    longint unsigned rto;
    regs[0].read_stat(hrm_pkg::ST_RTO, rto);
    hrm_tb_log::info($sformatf("%0d NACK_RNR dropped, %0d RTO expiries at A", net[1].lost.size(), rto));
    if (net[1].lost.size() < net[1].drop_first) begin
      hrm_tb_log::error($sformatf("%0d NACK_RNR dropped of %0d, the case proves nothing",
                                  net[1].lost.size(), net[1].drop_first));
    end
    if (rto == 0) hrm_tb_log::error("end 0: no RTO expiry, the timer never met the lost NACK_RNR");
    foreach (net[1].lost[k]) begin
      hrm_tb_pkt nack = net[1].lost[k];
      hrm_tb_pair p = model.pairs[model.pair_of[0][nack.dst_index()]];
      longint unsigned sk = mon.key(0, p, 0, nack.psn());
      longint unsigned rk = model.rsn_key(0, p, p.epoch, nack.rsn());
      longint unsigned again = 0;
      hrm_tb_txn t;
      foreach (mon.sent[sk][j]) begin
        if (again == 0 && mon.sent[sk][j].t_first > nack.t_last) again = mon.sent[sk][j].t_first;
      end
      if (!model.by_rsn.exists(rk)) begin
        hrm_tb_log::error($sformatf("dropped NACK_RNR names rsn %06h, which A never issued", nack.rsn()));
        continue;
      end
      t = model.by_rsn[rk];
      begin
        longint unsigned next_nack = mon.rnr_after(0, p, nack.psn(), nack.t_last);
        hrm_tb_log::info($sformatf("%s: NACK_RNR dropped at cycle %0d, psn %06h sent again at cycle %0d, %s, %0d deliveries, %0d RNR answers",
                                   t.name(), nack.t_last, nack.psn(), again,
                                   (next_nack == 64'hFFFF_FFFF_FFFF_FFFF) ? "no later NACK_RNR for it" :
                                   $sformatf("next NACK_RNR for it at cycle %0d", next_nack),
                                   t.deliveries, t.rnr_count));
      end
      if (again == 0) begin
        hrm_tb_log::error($sformatf("%s: psn %06h never sent again after its NACK_RNR was dropped",
                                    t.name(), nack.psn()));
      end else if (mon.rnr_after(0, p, nack.psn(), nack.t_last) < again) begin
        hrm_tb_log::error($sformatf("%s: sent again only after a later NACK_RNR, the loss was not recovered by A",
                                    t.name()));
      end
      if (t.deliveries < 2 || !t.done || t.status != hrm_pkg::CPL_OK) begin
        hrm_tb_log::error($sformatf("%s: %0d deliveries, done %0d status %0d after its NACK_RNR was lost",
                                    t.name(), t.deliveries, t.done, t.status));
      end
    end
  endtask

  // Resynchronization took place: NACK_UNSYNC answered by a full RESYNC
  // from every end whose peer started unsynchronized
  task check_unsync();
    for (int unsigned e = 0; e < 2; e++) begin
      if (!unsync_end[1 - e]) continue;
      hrm_tb_log::info($sformatf("end %0d: %0d NACK_UNSYNC received, %0d full RESYNC sent", e,
                                 mon.unsync_nacks[e], mon.full_resyncs[e]));
      if (mon.unsync_nacks[e] == 0 || mon.full_resyncs[e] == 0) begin
        hrm_tb_log::error($sformatf("end %0d: %0d NACK_UNSYNC and %0d full RESYNC, the case proves nothing",
                                    e, mon.unsync_nacks[e], mon.full_resyncs[e]));
      end
    end
  endtask

  // ===========================================================================
  // Stray packets for the receive checks
  // ===========================================================================

  // Written onto B's receive port between the link's packets: each fails one
  // receive check, and the statistics count them
  task inject_strays();
    hrm_tb_pair p = pairs[0];
    hrm_tb_pkt  pk[$];
    int unsigned closed = 0;
    for (int unsigned k = 0; k < 8; k++) begin
      hrm_tb_pkt x = blank(0, 64);
      put_cid(x, p, 1);
      x.b[4] = 8'h01;
      put(x, 9, 3, mon.next_psn[0][p.id][0]);
      put(x, 16, 8, vif[0].ts);
      pk.push_back(x);
    end

    // another generation, an unknown type, a wrong length, an index out of range, a closed index
    pk[0].b[0] = p.gen[1] ^ 8'h5A;
    pk[1].b[4] = 8'h09;
    put(pk[2], 28, 2, 100);
    put(pk[3], 1, 3, hrm_tb_base_pkg::NUM_CONN + 5);
    while (model.pair_of[1].exists(closed)) closed++;
    put(pk[4], 1, 3, closed);

    // beyond the push-data and the request window
    put(pk[5], 9, 3, seq_add(mon.next_psn[0][p.id][0], p.data_win + 16));
    pk[6].b[4] = 8'h02;
    pk[6].b[5] = {p.ordered, 3'b0, 2'd1, 2'b0};
    put(pk[6], 9, 3, seq_add(mon.next_psn[0][p.id][1], p.req_win + 16));
    pk[0].b[5] = {p.ordered, 7'b0};
    pk[5].b[5] = {p.ordered, 7'b0};

    // a window field that disagrees with the type, on a PSN below the push-data
    // base, so that a receiver that missed the field drops it as a duplicate
    pk[7].b[5] = {p.ordered, 3'b0, 2'd2, 2'b0};
    put(pk[7], 9, 3, seq_add(mon.una[0][p.id][0], 24'hFF_FFFF));

    mon.stale_drop[1] += 6;
    mon.stale_gen[1]  += 1;
    mon.win_drop[1]   += 2;
    foreach (pk[k]) net[0].inject.push_back(pk[k]);
  endtask

  // ===========================================================================
  // Rejection on the last beat
  // ===========================================================================

  task check_sec_last();
    longint unsigned rk;
    hrm_tb_txn t;
    if (!mon.sec_last_open) begin
      hrm_tb_log::error("no packet was rejected on its last beat, the case proves nothing");
      return;
    end
    if (mon.sec_last_again == 0) begin
      hrm_tb_log::error($sformatf("psn %06h was never sent again after its rejection",
                                  mon.sec_last_psn));
      return;
    end
    rk = model.rsn_key(0, pairs[mon.sec_last_pair], pairs[mon.sec_last_pair].epoch,
                       mon.sec_last_rsn);
    if (!model.by_rsn.exists(rk)) return;
    t = model.by_rsn[rk];
    hrm_tb_log::info($sformatf("%s rejected at cycle %0d, sent again by cycle %0d, delivered at %0d",
                               t.name(), mon.sec_last_at, mon.sec_last_again, t.t_deliver));
    if (t.deliveries != 1 || t.t_deliver < mon.sec_last_again) begin
      hrm_tb_log::error($sformatf("%s delivered %0d times, last at cycle %0d, its copy without rejection arrived at %0d",
                                  t.name(), t.deliveries, t.t_deliver, mon.sec_last_again));
    end
  endtask

  // ===========================================================================
  // Register map
  // ===========================================================================

  typedef struct {
    bit [15:0] addr;
    string     access;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_row_t;

  // Every register of the map with its access type, reset value and the bits
  // a write sets. REG_RESERVE and REG_PULL_CAP read the value in effect.
  task t_reg_reset();
    reg_row_t rows[$];
    bit [31:0] build, data;
    bit [15:0] unmapped[$];
    build = $clog2(hrm_tb_base_pkg::NUM_CONN) | ($clog2(hrm_tb_base_pkg::POOL) << 4) |
            ($clog2(hrm_tb_base_pkg::DATA_WIN) << 8) | ($clog2(hrm_tb_base_pkg::REQ_WIN) << 12) |
            ((hrm_tb_base_pkg::DATA_W == 1024 ? 2 : hrm_tb_base_pkg::DATA_W == 512 ? 1 : 0) << 16) |
            (hrm_tb_base_pkg::MTU << 18);
    rows = '{
      '{hrm_pkg::REG_ID,           "RO",  hrm_pkg::HRM_ID_VALUE, 32'h0},
      '{hrm_pkg::REG_BUILD,        "RO",  build,                 32'h0},
      '{hrm_pkg::REG_CTRL,         "RW",  32'h1,                 32'h0000_0001},
      '{hrm_pkg::REG_STATUS,       "RO",  (hrm_tb_base_pkg::POOL << 16) | 32'h1E, 32'h0},
      '{hrm_pkg::REG_IRQ_STATUS,   "W1C", 32'h0,                 32'h0},
      '{hrm_pkg::REG_IRQ_ENABLE,   "RW",  32'h0,                 32'h0000_0007},
      '{hrm_pkg::REG_TIMER,        "RW",  32'd6,                 32'h0000_001F},
      '{hrm_pkg::REG_ACK_THR,      "RW",  32'd8,                 32'h0000_00FF},
      '{hrm_pkg::REG_ACK_DELAY,    "RW",  32'd2000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_OOS_IVL,      "RW",  32'd8000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_NACK_IVL,     "RW",  32'd2000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_RNR_MIN,      "RW",  32'd1000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_RTO_MIN,      "RW",  32'd20000,             32'hFFFF_FFFF},
      '{hrm_pkg::REG_RTO_MAX,      "RW",  32'd1000000,           32'hFFFF_FFFF},
      '{hrm_pkg::REG_TLP,          "RW",  32'd10000,             32'hFFFF_FFFF},
      '{hrm_pkg::REG_REORDER,      "RW",  32'd2000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_TXN_TIMEOUT,  "RW",  32'd1000000,           32'hFFFF_FFFF},
      '{hrm_pkg::REG_TGT_TIMEOUT,  "RW",  32'd1000000,           32'hFFFF_FFFF},
      '{hrm_pkg::REG_RETRY_LIMIT,  "RW",  32'd8,                 32'h0000_00FF},
      '{hrm_pkg::REG_RESERVE,      "SEL", hrm_tb_base_pkg::POOL / 8, 32'h0000_1FFF},
      '{hrm_pkg::REG_PULL_CAP,     "SEL", hrm_tb_base_pkg::POOL / 2, 32'h0000_1FFF},
      '{hrm_pkg::REG_RUE_FABRIC,   "RW",  32'd5000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_RUE_HOST,     "RW",  32'd2000,              32'hFFFF_FFFF},
      '{hrm_pkg::REG_RUE_AI,       "RW",  32'h0100,              32'h0000_FFFF},
      '{hrm_pkg::REG_RUE_BETA,     "RW",  32'h0010,              32'h0000_FFFF},
      '{hrm_pkg::REG_RUE_MD_MAX,   "RW",  32'h8000,              32'h0000_FFFF},
      '{hrm_pkg::REG_RUE_CWND_MIN, "RW",  32'h10,                32'h003F_FFFF},
      '{hrm_pkg::REG_RUE_CWND_MAX, "RW",  32'h100000,            32'h003F_FFFF},
      '{hrm_pkg::REG_RUE_REPATH,   "RW",  32'd4,                 32'h0000_00FF},
      '{hrm_pkg::REG_CMD_ARG0,     "RW",  32'h0,                 32'h03FF_3FFF},
      '{hrm_pkg::REG_CMD_ARG1,     "RW",  32'h0,                 32'hFFFF_FFFF},
      '{hrm_pkg::REG_CMD_ARG2,     "RW",  32'h0,                 32'h0F0F_FFFF},
      '{hrm_pkg::REG_CMD_ARG3,     "RW",  32'h0,                 32'h01FF_07FF},
      '{hrm_pkg::REG_CMD_ARG4,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG5,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG6,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG7,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG8,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG9,     "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG10,    "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD_ARG11,    "RW",  32'h0,                 32'h00FF_FFFF},
      '{hrm_pkg::REG_CMD,          "WO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_CMD_STATUS,   "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_QUERY0,       "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_QUERY1,       "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_QUERY2,       "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_QUERY3,       "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_QUERY4,       "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_EVT_COUNT,    "RO",  32'h0,                 32'h0},
      '{hrm_pkg::REG_EVT_DATA,     "POP", 32'h0,                 32'h0}
    };
    unmapped = '{16'h0054, 16'h0058, 16'h005C, 16'h0060, 16'h007C, 16'h00A0, 16'h00FC, 16'h0130,
                 16'h013C, 16'h0148, 16'h014C, 16'h0164, 16'h01FC, 16'h0208, 16'h03FC, 16'h0480,
                 16'h0800, 16'hFFFC};
    bring_up();

    for (int unsigned e = 0; e < 2; e++) begin
      // reset values, then the access type of each word
      foreach (rows[k]) regs[e].expect_read(rows[k].addr, rows[k].reset);
      foreach (rows[k]) begin
        reg_row_t r = rows[k];
        case (r.access)
          "RW": begin
            regs[e].write(r.addr, 32'hFFFF_FFFF);
            regs[e].expect_read(r.addr, r.mask);
            regs[e].write(r.addr, 32'h0);
            regs[e].expect_read(r.addr, 32'h0);
            regs[e].write(r.addr, r.reset);
            regs[e].expect_read(r.addr, r.reset);
          end
          "SEL": begin
            regs[e].write(r.addr, 32'hFFFF_E005);
            regs[e].expect_read(r.addr, 32'h5);
            regs[e].write(r.addr, 32'h0);
            regs[e].expect_read(r.addr, r.reset);
          end
          "W1C": begin
            regs[e].write(r.addr, 32'hFFFF_FFFF);
            regs[e].expect_read(r.addr, 32'h0);
          end
          "WO": begin
            regs[e].write(r.addr, 32'hFFFF_FFFF, 1'b0, 4'b1110);
            regs[e].expect_read(r.addr, 32'h0);
            regs[e].expect_read(hrm_pkg::REG_CMD_STATUS, 32'h0);
          end
          default: begin
            regs[e].write(r.addr, 32'hFFFF_FFFF);
            regs[e].expect_read(r.addr, r.reset);
          end
        endcase
      end
      regs[e].expect_read(hrm_pkg::REG_EVT_COUNT, 32'h0);

      // the statistics are read-only and start at zero
      for (int unsigned n = 0; n < 32; n++) begin
        regs[e].write(hrm_pkg::REG_STAT_BASE + 16'(4 * n), 32'hFFFF_FFFF);
        regs[e].expect_read(hrm_pkg::REG_STAT_BASE + 16'(4 * n), 32'h0);
      end

      // unlisted words answer SLVERR on both channels and read as zero
      foreach (unmapped[k]) begin
        regs[e].read(unmapped[k], data, 1'b1);
        if (data != 0) hrm_tb_log::error($sformatf("end %0d: unlisted word %h reads %h", e, unmapped[k], data));
        regs[e].write(unmapped[k], 32'hFFFF_FFFF, 1'b1);
      end
      foreach (rows[k]) regs[e].expect_read(rows[k].addr, rows[k].reset);
    end

    // reset values apply after every reset
    for (int unsigned e = 0; e < 2; e++) begin
      foreach (rows[k]) if (rows[k].access == "RW") regs[e].write(rows[k].addr, rows[k].mask);
    end
    reset_end(0);
    wait_init(0);
    foreach (rows[k]) regs[0].expect_read(rows[k].addr, rows[k].reset);
    foreach (rows[k]) begin
      if (rows[k].access == "RW" && rows[k].mask != rows[k].reset) regs[1].expect_read(rows[k].addr, rows[k].mask);
    end
  endtask

  // ===========================================================================
  // Refusals
  // ===========================================================================

  // Goodput at B of 4 KB pushes from A on the given pairs, from the start of
  // the plan to the last delivery
  task push_goodput(int unsigned first, int unsigned count, int unsigned per_pair, output real rate);
    int unsigned base = model.delivered[1];
    longint unsigned t0 = vif[0].cycle;
    longint unsigned b0 = model.goodput_bytes[1];
    for (int unsigned r = 0; r < per_pair; r++) begin
      for (int unsigned k = first; k < first + count; k++) ini[0].plan_one(pairs[k], 1'b0, 4096);
    end
    wait_delivered(base + count * per_pair);
    rate = gbps(model.goodput_bytes[1] - b0, vif[0].cycle - t0);
  endtask

  // B's ULP refuses the pushes of one connection for HOLD_CYCLES while the
  // pulls of B on that connection and the pushes of other connections go on
  task t_rnr_storage();
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 60000);
    int unsigned per_pair = hrm_tb_knob::get("OTHER_PUSHES", 48);
    int unsigned pulls = hrm_tb_knob::get("STORAGE_PULLS", 32);
    hrm_tb_pair p;
    real alone, refused;
    longint unsigned hold_end, retx0, pdata0, pdata_hold, retx_hold, bound;
    bring_up();
    make_pairs(4);
    setup_all();
    p = pairs[0];

    // other connections alone
    push_goodput(1, 3, per_pair, alone);
    wait_done();

    // a full window of 4 KB pushes refused, with B's own pulls on the same connection
    tgt[1].rnr_only_conn = p.conn[1];
    tgt[1].rnr_until     = vif[0].cycle + hold;
    hold_end                = tgt[1].rnr_until;
    retx0  = mon.retx_pair[0].exists(p.id) ? mon.retx_pair[0][p.id] : 0;
    pdata0 = mon.new_pdata[0];
    for (int unsigned k = 0; k < p.data_win; k++) ini[0].plan_one(p, 1'b0, 4096);
    while (mon.refusal_nacks[0] == 0 && vif[0].cycle < hold_end) @(posedge vif[0].clk);
    for (int unsigned k = 0; k < pulls; k++) ini[1].plan_one(p, 1'b1, 4096);

    // the other connections start once the whole window has been sent
    while (seq_diff(mon.next_psn[0][p.id][0], p.tx_data_psn[0]) < p.data_win &&
           vif[0].cycle + 20000 < hold_end) begin
      @(posedge vif[0].clk);
    end
    repeat (1000) @(posedge vif[0].clk);
    push_goodput(1, 3, per_pair, refused);
    if (vif[0].cycle >= hold_end) begin
      hrm_tb_log::error("the other connections finished after the refusals ended, the case proves nothing");
    end
    while (vif[0].cycle < hold_end) @(posedge vif[0].clk);
    pdata_hold = mon.new_pdata[0] - pdata0;
    retx_hold  = (mon.retx_pair[0].exists(p.id) ? mon.retx_pair[0][p.id] : 0) - retx0;
    bound      = p.data_win + hold * hrm_tb_base_pkg::CLK_PS / 1000 / (1000 * tgt[1].rnr_us);

    $display("MEASURED other connections %0.1f Gb/s while one window is refused, %0.1f Gb/s alone, target 90%%",
             refused, alone);
    $display("MEASURED %0d packets of the refused window sent again during %0d cycles of refusals, bound %0d; %0d PULL_DATA sent",
             retx_hold, hold, bound, pdata_hold);
    if (refused < 0.9 * alone) begin
      hrm_tb_log::error($sformatf("other connections fell to %0.1f%% of their goodput", 100.0 * refused / alone));
    end
    if (retx_hold > bound) begin
      hrm_tb_log::error($sformatf("%0d resends of the refused window, bound %0d", retx_hold, bound));
    end
    if (pdata_hold == 0 || model.open_pull[1] != 0) begin
      hrm_tb_log::error($sformatf("%0d PULL_DATA sent and %0d of B's pulls open when the refusals ended",
                                  pdata_hold, model.open_pull[1]));
    end
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // B's target ULP is held for many round trips while B pulls from A on the
  // same connection. Refusals are no congestion signal, so A sends nothing
  // again but what the refusal rules allow, keeps its flow label and its
  // congestion window.
  task t_refusal();
    longint unsigned hold = hrm_tb_knob::get64("HOLD_CYCLES", 40000);
    hrm_tb_pair p;
    longint unsigned hold_end, pdata0, value;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    tgt[1].hold_from  = vif[0].cycle;
    tgt[1].hold_until = vif[0].cycle + hold;
    hold_end             = tgt[1].hold_until;
    pdata0 = mon.new_pdata[0];
    for (int unsigned k = 0; k < 48; k++) ini[0].plan_one(p, 1'b0, 1024);
    for (int unsigned k = 0; k < hrm_tb_knob::get("STORAGE_PULLS", 64); k++) ini[1].plan_one(p, 1'b1, 1024);
    while (vif[0].cycle < hold_end) @(posedge vif[0].clk);
    hrm_tb_log::info($sformatf("%0d NACKs refused A's packets, %0d PULL_DATA sent, %0d of B's pulls open when the hold ended",
                               mon.refusal_nacks[0], mon.new_pdata[0] - pdata0, model.open_pull[1]));
    if (mon.refusal_nacks[0] == 0) hrm_tb_log::error("no refusal reached A, the case proves nothing");
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end == 1 && t.is_pull && t.t_accept + 5000 < hold_end && !t.done) begin
        hrm_tb_log::error($sformatf("%s accepted at cycle %0d still open when the hold ended at %0d",
                                    t.name(), t.t_accept, hold_end));
        break;
      end
    end
    wait_done();
    quiesce();

    // the window is still whole: a full window of pushes outstanding at once.
    // The hold stays below REG_TLP, because pushes held without an ACK for
    // longer are probed (interface section 6.4).
    for (int unsigned w = 0; w < 3; w++) mon.max_out[0][p.id][w] = 0;
    ini[0].issue_gap = 0;
    ini[0].gap_min   = 0;
    tgt[1].hold_from  = vif[0].cycle;
    tgt[1].hold_until = vif[0].cycle + ns_to_cycles(hrm_tb_knob::get("REG_TLP", 10000)) / 2;
    for (int unsigned k = 0; k < 2 * p.data_win; k++) ini[0].plan_one(p, 1'b0, 64);
    wait_done();
    quiesce();
    $display("MEASURED %0d pushes outstanding at most after the refusals, window %0d", mon.max_out[0][p.id][0],
             p.data_win);
    if (mon.max_out[0][p.id][0] < p.data_win) begin
      hrm_tb_log::error($sformatf("at most %0d pushes outstanding after the refusals, window %0d: cwnd was decreased",
                                  mon.max_out[0][p.id][0], p.data_win));
    end
    for (int unsigned e = 0; e < 2; e++) begin
      regs[e].read_stat(hrm_pkg::ST_RTO, value);
      if (value != 0) hrm_tb_log::error($sformatf("end %0d: %0d RTO expiries", e, value));
      regs[e].read_stat(hrm_pkg::ST_TLP, value);
      if (value != 0) hrm_tb_log::error($sformatf("end %0d: %0d probes", e, value));
    end
    phase_checks(1'b1);
  endtask

  // A spurious retransmission whose ACK comes late must not yield a delay
  // sample. With cwnd below one packet the pacing gap follows the round-trip
  // estimate, so a sample of the late ACK would stretch the next gap.
  task t_karn();
    longint unsigned held_for = hrm_tb_knob::get64("ACK_HOLD_CYCLES", 20000);
    hrm_tb_pair p;
    longint unsigned retx0, gap_before, gap_after, t_late;
    int unsigned first, psn;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    // pacing gap with a true estimate, once cwnd has come down to its clamp
    for (int unsigned k = 0; k < 24; k++) ini[0].plan_one(p, 1'b0, 64);
    wait_done();
    quiesce();
    gap_before = 0;
    for (int unsigned k = 16; k < mon.new_push_at[0].size(); k++) begin
      longint unsigned gap = mon.new_push_at[0][k] - mon.new_push_at[0][k - 1];
      if (gap > gap_before) gap_before = gap;
    end

    // the ACK of one push is held until an RTO has sent the push again
    retx0 = mon.retx[0];
    psn   = mon.next_psn[0][p.id][0];
    net[1].hold_ack = held_for;
    ini[0].plan_one(p, 1'b0, 64);
    wait_done();
    while (net[1].held.size() > 0) @(posedge vif[0].clk);
    t_late = net[1].held_out_at;
    if (mon.retx[0] == retx0) begin
      hrm_tb_log::error("the push was not sent again while its ACK was held, the case proves nothing");
    end

    // the held ACK echoes the first copy and arrives after the second one was sent
    begin
      longint unsigned sk = mon.key(0, p, 0, psn);
      hrm_tb_pkt ack = net[1].held_ack;
      hrm_tb_pkt again = null;
      if (mon.sent.exists(sk)) foreach (mon.sent[sk][j]) if (again == null && mon.sent[sk][j].f_retx()) again = mon.sent[sk][j];
      if (ack == null || !mon.sent.exists(sk)) begin
        hrm_tb_log::error($sformatf("no ACK held or psn %06h never sent, the case proves nothing", psn));
      end else if (ack.echo_psn() != psn || ack.f_window() != 0 || ack.field(16, 8) != mon.sent[sk][0].t1() ||
                   !mon.acked(ack, psn, 0)) begin
        hrm_tb_log::error($sformatf("the held ACK echoes psn %06h t1 %0d, the push went as psn %06h t1 %0d, the case proves nothing",
                                    ack.echo_psn(), ack.field(16, 8), psn, mon.sent[sk][0].t1()));
      end else if (again == null || again.t_first >= t_late) begin
        hrm_tb_log::error($sformatf("the held ACK arrived at cycle %0d, before the push was sent again, the case proves nothing",
                                    t_late));
      end else begin
        hrm_tb_log::info($sformatf("psn %06h sent at cycle %0d and again at %0d, its first ACK held from %0d and delivered at %0d",
                                   psn, mon.sent[sk][0].t_first, again.t_first, net[1].held_at, t_late));
      end
    end
    repeat (200) @(posedge vif[0].clk);

    // the gap after the late ACK
    first = mon.new_push_at[0].size();
    for (int unsigned k = 0; k < 4; k++) ini[0].plan_one(p, 1'b0, 64);
    wait_done();
    quiesce();
    gap_after = (mon.new_push_at[0].size() >= first + 2) ?
                mon.new_push_at[0][first + 1] - mon.new_push_at[0][first] : 0;
    $display("MEASURED pacing gap %0d cycles after the late ACK (held %0d cycles), %0d cycles at most before",
             gap_after, held_for, gap_before);
    if (gap_after == 0 || gap_after > 4 * gap_before + 2000) begin
      hrm_tb_log::error($sformatf("pacing gap %0d cycles after the late ACK, %0d before: the late ACK gave a delay sample",
                                  gap_after, gap_before));
    end
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Register rules
  // ===========================================================================

  // Writes REG_CMD and checks the refusal at the write: status fields, the
  // event and its connection
  task refused(int unsigned e, bit [31:0] arg0, bit [1:0] cmd, int unsigned reason,
               bit [31:0] prior);
    bit [31:0] status, events[$];
    regs[e].write(hrm_pkg::REG_CMD_ARG0, arg0);
    regs[e].write(hrm_pkg::REG_CMD, {30'b0, cmd});
    regs[e].read(hrm_pkg::REG_CMD_STATUS, status);
    if (status[2] != 1'b1 || status[7:4] != reason || status[1:0] != prior[1:0] ||
        status[9:8] != prior[9:8]) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d with ARG0 %h gave status %h, expected reason %0d over %h",
                                  e, cmd, arg0, status, reason, prior));
    end
    drain_events(e, events);
    if (events.size() != 1 || events[0][31:28] != hrm_pkg::EVT_CMD_ERR ||
        events[0][27:14] != arg0[13:0] || events[0][13:0] != {8'b0, 4'(reason), cmd}) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d refused for reason %0d: %0d events, first %h",
                                  e, cmd, reason, events.size(), events.size() > 0 ? events[0] : 0));
    end
  endtask

  task t_regs();
    bit [31:0] status, prior, events[$];
    hrm_tb_pair p;
    bring_up();
    check_zero_selects(0);
    check_zero_selects(1);
    regs[0].write(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[0].write(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
    regs[1].write(hrm_pkg::REG_RESERVE, hrm_tb_base_pkg::POOL / 8);
    regs[1].write(hrm_pkg::REG_PULL_CAP, hrm_tb_base_pkg::POOL / 2);
    make_pairs(conns);
    setup_all();
    p = pairs[0];

    // a write to REG_CMD without byte 0 starts nothing
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h7);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, prior);
    regs[0].write(hrm_pkg::REG_CMD, 32'h3, 1'b0, 4'b1110);
    regs[0].expect_read(hrm_pkg::REG_CMD_STATUS, prior);
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 0);

    // refusals at the write leave busy, done and op alone
    refused(0, 32'd7, 2'd3, 4, prior);
    refused(0, hrm_tb_base_pkg::NUM_CONN + 3, hrm_pkg::CMD_QUERY, 4, prior);
    regs[0].write(hrm_pkg::REG_CMD_ARG3, 32'h0001_0000);
    refused(0, 32'd9, hrm_pkg::CMD_SETUP, 4, prior);

    // SETUP of an open connection starts and finishes refused with reason 3
    regs[0].setup(p, 0, 1'b0, 1'b1);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, status);
    if (status[9:0] != 10'h036) begin
      hrm_tb_log::error($sformatf("end 0: SETUP of an open connection ended with status %h, expected 036",
                                  status));
    end
    drain_events(0, events);
    if (events.size() != 1 || events[0] != {hrm_pkg::EVT_CMD_ERR, 14'(p.conn[0]), 8'b0, 4'd3, 2'd0}) begin
      hrm_tb_log::error($sformatf("end 0: %0d events after the SETUP refused for its state, first %h",
                                  events.size(), events.size() > 0 ? events[0] : 0));
    end
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);

    // a full event queue drops the next event and flags the overflow
    for (int unsigned k = 0; k < 64; k++) begin
      regs[0].write(hrm_pkg::REG_CMD_ARG0, 32'(k));
      regs[0].write(hrm_pkg::REG_CMD, 32'd3);
    end
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 32'h0000_0040);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h5);
    regs[0].write(hrm_pkg::REG_CMD_ARG0, 32'd64);
    regs[0].write(hrm_pkg::REG_CMD, 32'd3);
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 32'h8000_0040);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h7);
    drain_events(0, events);
    if (events.size() != 64) begin
      hrm_tb_log::error($sformatf("end 0: %0d events drained from the full queue, expected 64",
                                  events.size()));
    end
    foreach (events[k]) begin
      if (events[k][27:14] != k) begin
        hrm_tb_log::error($sformatf("end 0: event %0d of the full queue names conn %0d", k,
                                    events[k][27:14]));
        break;
      end
    end

    // the overflow bit outlives the drain and a write without byte 0
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 32'h8000_0000);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h6);
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h0000_0202, 1'b0, 4'b1110);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h6);
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h2);
    regs[0].expect_read(hrm_pkg::REG_EVT_COUNT, 0);
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
    regs[0].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
    repeat (20) @(posedge vif[0].clk);
    regs[0].read(hrm_pkg::REG_EVT_COUNT, status);
    if (status != 0) begin
      hrm_tb_log::error($sformatf("end 0: %0d events queued after the full queue was drained, the dropped one came later",
                                  status[6:0]));
      drain_events(0, events);
    end

    // a command written while a teardown waits for its records is refused with reason 2
    ini[0].cpl_hold = 1'b1;
    ini[0].plan_one(p, 1'b0, 64);
    while (model.open_push[0] == 0) @(posedge vif[0].clk);
    model.on_teardown(0, p);
    p.closing[0] = 1'b1;
    regs[0].write(hrm_pkg::REG_CMD_ARG0, 32'(p.conn[0]));
    regs[0].write(hrm_pkg::REG_CMD, hrm_pkg::CMD_TEARDOWN);
    regs[0].read(hrm_pkg::REG_CMD_STATUS, prior);
    if (!prior[0]) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN not busy with a record untaken (status %h)",
                                  prior));
    end else begin
      refused(0, 32'(pairs[1].conn[0]), hrm_pkg::CMD_QUERY, 2, prior);
    end
    ini[0].cpl_hold = 1'b0;
    do regs[0].read(hrm_pkg::REG_CMD_STATUS, status); while (status[0]);
    if (!status[1] || status[9:8] != hrm_pkg::CMD_TEARDOWN) begin
      hrm_tb_log::error($sformatf("end 0: TEARDOWN ended with status %h", status));
    end

    // the teardown kept the arguments captured at its start
    begin
      bit [31:0] q[5];
      regs[0].query(p.conn[0], q);
      if (q[0][3:0] != 0) begin
        hrm_tb_log::error($sformatf("end 0 conn %0d: query0 %h after its teardown", p.conn[0], q[0]));
      end
      regs[0].query(pairs[1].conn[0], q);
      if (q[0][1:0] != hrm_pkg::CONN_OPEN) begin
        hrm_tb_log::error($sformatf("end 0 conn %0d: query0 %h, torn down by a later ARG0 write",
                                    pairs[1].conn[0], q[0]));
      end
    end
    model.close_push_bufs(0, p);
    p.closing[0] = 1'b0;
    p.open[0]    = 1'b0;
    regs[0].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
    fork
      teardown_end(0, pairs.size());
      teardown_end(1, pairs.size());
    join
    wait_done();
    quiesce();
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);

    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Teardown with a target pull waiting out its RNR delay
  // ===========================================================================

  task t_teardown_rnr_pull();
    hrm_tb_pair p;
    hrm_tb_txn t;
    bit [31:0] status;
    longint unsigned t_rnr, deadline, stale;
    int unsigned deliveries;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];

    // one pull from A, which B's ULP refuses with a long retry delay
    tgt[1].rnr_pct = 100;
    tgt[1].rnr_max = 1;
    ini[0].plan_one(p, 1'b1, 256);
    t = null;
    while (t == null) begin
      @(posedge vif[0].clk);
      foreach (model.all[k]) if (model.all[k].is_pull && model.all[k].rnr_count > 0) t = model.all[k];
    end
    t_rnr      = vif[1].cycle;
    deliveries = t.deliveries;
    tgt[1].rnr_pct = 0;
    cov.sample_event(hrm_tb_cov::EV_RNR_TEARDOWN);

    // teardown at both ends while the pull waits at B for its re-delivery
    fork
      teardown_end(0, 1);
      teardown_end(1, 1);
    join
    deadline = t_rnr + ns_to_cycles(longint'(tgt[1].rnr_us) * 1000) + model.timer_slack() + 200;
    if (vif[1].cycle >= deadline) begin
      hrm_tb_log::error("teardown outlasted the RNR delay, the case proves nothing");
    end
    do begin
      regs[1].read(hrm_pkg::REG_STATUS, status);
    end while (status[28:16] != hrm_tb_base_pkg::POOL && vif[1].cycle < deadline);
    if (status[28:16] != hrm_tb_base_pkg::POOL) begin
      hrm_tb_log::error($sformatf("end 1: %0d descriptors free of %0d after the re-delivery timer expired",
                                  status[28:16], hrm_tb_base_pkg::POOL));
    end
    while (vif[1].cycle < deadline + 2000) @(posedge vif[1].clk);
    if (t.deliveries != deliveries) begin
      hrm_tb_log::error($sformatf("end 1: %s delivered again after its connection was torn down",
                                  t.name()));
    end
    check_free(1);
    regs[1].read_stat(hrm_pkg::ST_TMR_STALE, stale);
    hrm_tb_log::info($sformatf("end 1: ST_TMR_STALE %0d after the teardown", stale));
    if (stale < model.tmr_stale_min[1] || stale > model.tmr_stale_max[1]) begin
      hrm_tb_log::error($sformatf("end 1: ST_TMR_STALE %0d, expected %0d to %0d", stale,
                                  model.tmr_stale_min[1], model.tmr_stale_max[1]));
    end
    wait_done();
    quiesce();
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);

    // reuse the connection index
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task first_access(int unsigned e);
    bit [31:0] data, status;
    bit [31:0] events[$];
    hrm_tb_pkt pk;
    int unsigned delivered_before = model.delivered[e];
    int unsigned took[3];

    // a push, a pull and a packet wait from the first cycle out of reset
    ini[e].active.delete();
    ini[e].push_plan.delete();
    ini[e].pull_plan.delete();
    begin
      hrm_tb_ini_ulp::plan_t pl;
      pl.req      = '0;
      pl.req.conn = 1;
      pl.req.tag  = {e[0], 31'h7FFF_0000 + 31'(vif[e].cycle & 16'hFFFF)};
      pl.req.len  = 8;
      pl.req.addr = ini[e].alloc_push(8);
      pl.is_pull  = 1'b0;
      ini[e].push_plan.push_back(pl);
      pl.req.tag  = pl.req.tag + 1;
      pl.is_pull  = 1'b1;
      ini[e].pull_plan.push_back(pl);
    end
    pk = new();
    pk.src = 1 - e;
    for (int unsigned k = 0; k < 64; k++) pk.b.push_back(0);
    pk.b[4] = 8'h01;

    // The packet is queued only once reset is seen, or the link can take it
    // in this time step and drop it at the reset edge
    vif[e].rst_n <= 1'b0;
    @(posedge vif[e].clk);
    net[1 - e].inject.push_back(pk);
    model.on_reset(e);
    mon.clear_counts(e);
    hrm_tb_regs::on_reset(e);
    events_seen[e]    = 0;
    sec_seen[e]       = 0;
    stale_gen_seen[e] = 0;
    maybe_seen[e]     = 0;
    model.cpl_err[e]  = 0;
    model.tmr_stale_min[e] = 0;
    model.tmr_stale_max[e] = 0;
    repeat (8) @(posedge vif[e].clk);

    // register accesses presented from the cycle rst_n rises, held hold_end taken
    vif[e].rst_n          <= 1'b1;
    rise_at[e]            = vif[e].cycle;
    vif[e].s_axil_arvalid <= 1'b1;
    vif[e].s_axil_araddr  <= hrm_pkg::REG_ID;
    vif[e].s_axil_awvalid <= 1'b1;
    vif[e].s_axil_awaddr  <= hrm_pkg::REG_IRQ_ENABLE;
    vif[e].s_axil_wvalid  <= 1'b1;
    vif[e].s_axil_wdata   <= 32'h3;
    vif[e].s_axil_wstrb   <= 4'hF;
    vif[e].s_axil_rready  <= 1'b1;
    vif[e].s_axil_bready  <= 1'b1;
    cov.sample_event(hrm_tb_cov::EV_FIRST_ACCESS);
    took = '{0, 0, 0};
    fork
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_arvalid && vif[e].s_axil_arready));
        took[0] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_arvalid <= 1'b0;
        while (!(vif[e].s_axil_rvalid && vif[e].s_axil_rready)) @(posedge vif[e].clk);
        if (vif[e].s_axil_rdata != hrm_pkg::HRM_ID_VALUE) begin
          hrm_tb_log::error($sformatf("end %0d: first read returned %h", e, vif[e].s_axil_rdata));
        end
        vif[e].s_axil_rready <= 1'b0;
      end
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_awvalid && vif[e].s_axil_awready));
        took[1] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge vif[e].clk); while (!(vif[e].s_axil_wvalid && vif[e].s_axil_wready));
        took[2] = vif[e].cycle - rise_at[e];
        vif[e].s_axil_wvalid <= 1'b0;
      end
    join
    if (took[0] > 4 || took[1] > 4 || took[2] > 4) begin
      hrm_tb_log::error($sformatf({"end %0d: register port took its first access %0d, %0d and %0d ",
                                   "cycles after reset (ar, aw, w), bound 4"},
                                  e, took[0], took[1], took[2]));
    end
    while (!(vif[e].s_axil_bvalid && vif[e].s_axil_bready)) @(posedge vif[e].clk);
    if (vif[e].s_axil_bresp != 2'b00) begin
      hrm_tb_log::error($sformatf("end %0d: first write answered %0d", e, vif[e].s_axil_bresp));
    end
    vif[e].s_axil_bready <= 1'b0;
    @(posedge vif[e].clk);

    // a command during init is refused with reason 1 and an event naming ARG0's connection
    regs[e].write(hrm_pkg::REG_CMD_ARG0, 32'd5);
    regs[e].write(hrm_pkg::REG_CMD, hrm_pkg::CMD_QUERY);
    regs[e].read(hrm_pkg::REG_STATUS, status);
    regs[e].read(hrm_pkg::REG_CMD_STATUS, data);
    if (!status[0]) begin
      hrm_tb_log::info($sformatf("end %0d: init ended before the command test", e));
    end else if (data != 32'h14) begin
      hrm_tb_log::error($sformatf("end %0d: command during init gave status %h, expected 00000014",
                                  e, data));
    end
    wait_init(e);
    regs[e].expect_read(hrm_pkg::REG_IRQ_ENABLE, 32'h3);
    if (status[0]) begin
      repeat (2) @(posedge vif[e].clk);
      if (!vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq low with an event queued", e));
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h5);
      drain_events(e, events);
      if (events.size() != 1 || events[0][31:28] != hrm_pkg::EVT_CMD_ERR ||
          events[0][27:14] != 5 || events[0][13:0] != {8'b0, 4'd1, hrm_pkg::CMD_QUERY}) begin
        hrm_tb_log::error($sformatf("end %0d: %0d events after the refused command, first %h", e,
                                    events.size(), events.size() > 0 ? events[0] : 0));
      end

      // bit 0 follows the queue, bit 2 stays hold_end written with one
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq high with no enabled cause", e));
      regs[e].write(hrm_pkg::REG_IRQ_STATUS, 32'h1);
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      regs[e].write(hrm_pkg::REG_IRQ_ENABLE, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (!vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq low 2 cycles after its cause was enabled", e));
      regs[e].write(hrm_pkg::REG_IRQ_STATUS, 32'h4);
      repeat (2) @(posedge vif[e].clk);
      if (vif[e].irq) hrm_tb_log::error($sformatf("end %0d: irq high 2 cycles after its cause was cleared", e));
      regs[e].expect_read(hrm_pkg::REG_IRQ_STATUS, 0);
    end
    regs[e].write(hrm_pkg::REG_IRQ_ENABLE, 0);
    regs[e].write(hrm_pkg::REG_CMD_ARG0, 0);

    // the early push and pull complete as bad requests, the packet is dropped
    while (ini[e].pending() > 0 || model.outstanding > 0) @(posedge vif[e].clk);
    repeat (50) @(posedge vif[e].clk);
    if (check_stats) begin
      longint unsigned value;
      regs[e].read_stat(hrm_pkg::ST_RX_PKTS, value);
      if (value != 1) hrm_tb_log::error($sformatf("end %0d: ST_RX_PKTS %0d after one packet", e, value));
      regs[e].read_stat(hrm_pkg::ST_STALE_DROP, value);
      if (value != 1) hrm_tb_log::error($sformatf("end %0d: ST_STALE_DROP %0d after one packet", e, value));
    end
    if (tgt[e].pending() != 0 || model.delivered[e] != delivered_before) begin
      hrm_tb_log::error($sformatf("end %0d: a packet for a closed connection was delivered", e));
    end
  endtask

  task t_reset_first();
    for (int unsigned e = 0; e < 2; e++) vif[e].rst_n <= 1'b0;
    repeat (4) @(posedge vif[0].clk);
    fork
      first_access(0);
      first_access(1);
    join
    check_reset_values(0, 1'b1);
    check_reset_values(1, 1'b1);
    configure(0);
    configure(1);
    make_pairs(conns);
    setup_all();
    traffic(txns);
    quiesce();
    phase_checks(1'b0);

    // once more for one end alone, with the peer left open
    first_access(0);
    configure(0);
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_reset_alone();
    bring_up();
    make_pairs(conns);
    setup_all();
    traffic(txns);
    quiesce();
    phase_checks(1'b0);

    // reset one end while its peer holds open connections
    cov.sample_event(hrm_tb_cov::EV_RESET_IDLE);
    reset_end(0);
    wait_init(0);
    check_reset_values(0);
    configure(0);
    repeat (2000) @(posedge vif[0].clk);
    expect_no_events(1);
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  task t_reset_mid();
    int unsigned target;
    bit [31:0] events[$];
    bit hit[int unsigned];
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    target = txns / 3;
    while (model.cpl_count[0] + model.cpl_count[1] < target) @(posedge vif[0].clk);

    // reset one end with traffic in flight both ways
    cov.sample_event(hrm_tb_cov::EV_RESET_TRAFFIC);
    ini[1].drop_plans();
    reset_end(0);
    wait_init(0);
    configure(0);

    // the peer's transactions end by timeout or retry limit
    wait_done();
    drain_events(1, events);
    foreach (events[k]) begin
      int unsigned conn = events[k][27:14];
      if (events[k][31:28] != hrm_pkg::EVT_RETRY_LIMIT || !model.pair_of[1].exists(conn) ||
          hit.exists(conn)) begin
        hrm_tb_log::error($sformatf("end 1: unexpected event %h after the peer's reset", events[k]));
      end
      hit[conn] = 1;
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end == 1 && t.done && t.status == hrm_pkg::CPL_RETRY_EXC &&
          !hit.exists(t.conn)) begin
        hrm_tb_log::error($sformatf("end 1: %s ended by retry limit without EVT_RETRY_LIMIT",
                                    t.name()));
        hit[t.conn] = 1;
      end
    end

    // restore by teardown at the peer and a fresh SETUP at both ends
    teardown_end(1, pairs.size());
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // A loses its state in a reset with traffic in flight both ways. Each pair
  // whose receive side at B QUERY reports idle comes back by an unsynchronized
  // SETUP at A from B's receive values, and B resynchronizes A. Every other
  // pair is torn down at B and set up afresh at both ends (interface section
  // 13.4). With RESET_REFUSALS, B's ULP refuses A's requests with a long delay
  // just before the reset, so refusals and parked pulls are outstanding at it.
  task t_reset_unsync();
    int unsigned refusals = hrm_tb_knob::get("RESET_REFUSALS", 0);
    int unsigned open_b, refused_pulls, refused_pushes;
    int unsigned synced, renewed, parked_idle, limit;
    longint unsigned ok0, deadline, refused_at;
    hrm_tb_pair unsync_pairs[$];
    hrm_tb_pair fresh_pairs[$];
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    while (model.cpl_count[0] + model.cpl_count[1] < txns / 3) @(posedge vif[0].clk);

    // refusals at B of A's requests, outstanding at the reset
    if (refusals == 2) begin
      refuse_after_redelivery();
    end else if (refusals) begin
      tgt[1].rnr_pct = 100;
      deadline = vif[0].cycle + hrm_tb_knob::get64("REFUSAL_WINDOW", 20000);
      do begin
        @(posedge vif[0].clk);
        count_refused(refused_pulls, refused_pushes);
      end while ((refused_pulls == 0 || refused_pushes == 0) && vif[0].cycle < deadline);
      repeat (hrm_tb_knob::get("REFUSAL_TAIL", 2000)) @(posedge vif[0].clk);
    end

    // B's completions on an ordered connection wait in RSN order behind the
    // pulls that A lost, which end only by CPL_TIMEOUT. Their descriptors can
    // bring the pool down to REG_RESERVE, and the push port then stalls until
    // those pulls time out.
    limit = progress_limit;
    progress_limit += ns_to_cycles(model.txn_timeout_ns) + model.timer_slack();

    // reset A with traffic in flight, B's plan goes on
    cov.sample_event(hrm_tb_cov::EV_RESET_TRAFFIC);
    count_refused(refused_pulls, refused_pushes);
    refused_at = vif[1].cycle;
    open_b = model.open_push[1] + model.open_pull[1];
    reset_end(0);
    tgt[1].rnr_pct = 0;
    wait_init(0);
    configure(0);
    hrm_tb_log::info($sformatf("at A's reset B's ULP had refused %0d pulls of ordered connections and %0d pushes of A, not yet answered again",
                               refused_pulls, refused_pushes));
    if (refusals > 0 && (refused_pulls == 0 || refused_pushes == 0)) begin
      hrm_tb_log::error("no refused pull or no refused push outstanding at A's reset, the case proves nothing");
    end

    // the packets A sent before its reset leave the network
    while (net[0].in_flight() > 0) @(posedge vif[0].clk);
    repeat (2000) @(posedge vif[0].clk);

    // choose each pair's path from B's QUERY
    parked_idle = 0;
    foreach (pairs[k]) begin
      hrm_tb_pair p = pairs[k];
      bit [31:0] q[5];
      regs[1].query(p.conn[1], q);
      if (!q[0][5]) begin
        fresh_pairs.push_back(p);
        continue;
      end
      if (parked_at_b(p)) parked_idle++;
      p.tx_rsn[0]       = p.ordered ? q[1][23:0] : p.next_rsn[0];
      p.tx_req_psn[0]   = q[2][23:0];
      p.tx_data_psn[0]  = q[3][23:0];
      p.tx_pdata_psn[0] = q[4][23:0];
      unsync_pairs.push_back(p);
    end
    if (parked_idle > 0) begin
      hrm_tb_log::error($sformatf("end 1: receive side reported idle on %0d ordered connections with a refused pull of A parked",
                                  parked_idle));
    end

    // SETUP at A from B's receive values, with A's receive sides unsynchronized
    foreach (unsync_pairs[k]) begin
      hrm_tb_pair p = unsync_pairs[k];
      p.next_rsn[0]     = p.tx_rsn[0];
      p.open_q[0].delete();
      p.blocks[0].delete();
      p.closed_valid[0] = 1'b0;
      mon.restart_end(0, p);
      model.on_restore(0, p);
      p.opening[0] = 1'b1;
      regs[0].setup(p, 0, 1'b1);
      p.open[0]    = 1'b1;
      p.opening[0] = 1'b0;
    end
    synced = unsync_pairs.size();

    // teardown at B, then SETUP at both ends with a new generation
    foreach (fresh_pairs[k]) begin
      hrm_tb_pair p = fresh_pairs[k];
      teardown_pair(1, p);
      p.epoch++;
      fresh_numbers(p);
      for (int unsigned e = 0; e < 2; e++) begin
        p.opening[e] = 1'b1;
        regs[e].setup(p, e);
        p.open[e]    = 1'b1;
        p.opening[e] = 1'b0;
      end
    end
    renewed = fresh_pairs.size();
    ini[0].active.delete();
    foreach (pairs[k]) ini[0].active.push_back(pairs[k]);
    hrm_tb_log::info($sformatf("A set up again with %0d of B's transactions open: %0d pairs unsynchronized, %0d answers before the reset, and %0d pairs torn down and set up afresh",
                               open_b, synced, model.restored, renewed));
    if (open_b == 0) hrm_tb_log::error("no transaction of B open at A's reset, the case proves nothing");
    if (synced == 0) hrm_tb_log::error("no pair restored by the unsynchronized SETUP, the case proves nothing");
    if (refusals > 0 && renewed == 0) begin
      hrm_tb_log::error("no pair reported busy after the refusals, the case proves nothing");
    end

    // B's transactions finish, then traffic both ways on the restored connections
    ok0 = model.cpl_count[1];
    wait_done();
    quiesce();
    hrm_tb_log::info($sformatf("end 1: %0d NACK_UNSYNC received, %0d full RESYNC sent, %0d completions after the restore",
                               mon.unsync_nacks[1], mon.full_resyncs[1], model.cpl_count[1] - ok0));
    if (mon.unsync_nacks[1] == 0 || mon.full_resyncs[1] == 0) begin
      hrm_tb_log::error("B never resynchronized A, the case proves nothing");
    end
    progress_limit = limit;

    // A refused pull is delivered again, or released if its connection was
    // torn down, only when its delay has passed (interface sections 9.2 and
    // 9.12), so the traffic after the restore starts once the delays are over
    if (refusals > 0) begin
      deadline = refused_at + ns_to_cycles(longint'(tgt[1].rnr_us) * 1000) + model.timer_slack() + 200;
      while (vif[1].cycle < deadline) @(posedge vif[1].clk);
    end
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // On one ordered pair B's ULP refuses a pull of A with a short delay, then a
  // push and a pull behind it with a long one. The first pull is delivered
  // again and accepted before the reset, so the push waits for A to send it
  // again and the second pull stays parked behind it.
  task refuse_after_redelivery();
    hrm_tb_pair p = null;
    hrm_tb_txn  issued[$];
    int unsigned lat_min = tgt[1].lat_min;
    int unsigned lat_max = tgt[1].lat_max;
    longint unsigned deadline;
    foreach (pairs[k]) if (p == null && pairs[k].ordered) p = pairs[k];
    if (p == null) begin
      hrm_tb_log::error("no ordered pair to refuse on, the case proves nothing");
      return;
    end

    // A quiet, then three requests answered late enough to be delivered together
    ini[0].drop_plans();
    while (model.open_push[0] + model.open_pull[0] > 0 || tgt[1].pending() > 0) @(posedge vif[0].clk);
    tgt[1].lat_min = 2000;
    tgt[1].lat_max = 2000;
    tgt[1].rnr_next = '{2, tgt[1].rnr_us, tgt[1].rnr_us};
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned idle_cycles = 0;
      ini[0].plan_one(p, k != 1, 64);
      while (idle_cycles < 2) begin
        @(posedge vif[0].clk);
        idle_cycles = (ini[0].pending() == 0) ? idle_cycles + 1 : 0;
      end
      for (int j = model.all.size() - 1; j >= 0; j--) begin
        if (model.all[j].ini_end == 0) begin
          issued.push_back(model.all[j]);
          break;
        end
      end
    end

    // the first pull answered after its re-delivery, the others refused
    deadline = vif[0].cycle + 40000;
    while ((issued[0].final_rsp < 0 || issued[1].rnr_count == 0 || issued[2].rnr_count == 0) &&
           vif[0].cycle < deadline) begin
      @(posedge vif[0].clk);
    end
    tgt[1].lat_min = lat_min;
    tgt[1].lat_max = lat_max;
    foreach (issued[k]) hrm_tb_log::info($sformatf("%s: %0d deliveries, %0d RNR, final %0d", issued[k].name(),
                                                   issued[k].deliveries, issued[k].rnr_count,
                                                   issued[k].final_rsp));
    if (issued[0].final_rsp < 0 || issued[0].rnr_count != 1 || issued[1].rnr_count != 1 ||
        issued[2].rnr_count != 1 || issued[2].deliveries != 1) begin
      hrm_tb_log::error("the refusals did not come as planned, the case proves nothing");
    end

    // B has traffic in flight at the reset
    if (dir != 1) begin
      longint unsigned done_before = model.cpl_count[1];
      ini[1].plan(txns / 3);
      while (model.cpl_count[1] < done_before + txns / 6) @(posedge vif[0].clk);
    end
  endtask

  // A's requests that B's ULP refused and has not answered again
  function void count_refused(output int unsigned pulls, output int unsigned pushes);
    pulls  = 0;
    pushes = 0;
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end != 0 || t.done || t.lost || t.bad || t.rnr_count == 0 || t.final_rsp >= 0) continue;
      if (t.deliveries > t.rnr_count) continue;
      if (t.is_pull && t.ordered) pulls++;
      if (!t.is_pull) pushes++;
    end
  endfunction

  // A refused pull of A lost in its reset, still parked at B's target
  function bit parked_at_b(hrm_tb_pair p);
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.ini_end != 0 || t.pair != p || t.epoch != p.epoch || !t.is_pull || !t.ordered) continue;
      if (t.bad || t.rnr_count == 0 || t.final_rsp >= 0 || t.tgt_stale) continue;
      if (t.deliveries == t.rnr_count) return 1'b1;
    end
    return 1'b0;
  endfunction

  task teardown_pair(int unsigned e, hrm_tb_pair p);
    model.on_teardown(e, p);
    p.closing[e] = 1'b1;
    regs[e].teardown(p.conn[e]);
    model.close_push_bufs(e, p);
    p.closing[e]   = 1'b0;
    p.open[e]      = 1'b0;
    p.closed_at[e] = vif[e].cycle;
  endtask

  task t_teardown_busy();
    bit reuse = hrm_tb_knob::get("REUSE_INFLIGHT", 0);
    bring_up();
    make_pairs(conns);
    setup_all();
    if (dir != 2) ini[0].plan(txns);
    if (dir != 1) ini[1].plan(txns);
    while (model.cpl_count[0] + model.cpl_count[1] < txns / 2) @(posedge vif[0].clk);
    if (hrm_tb_knob::get("TEARDOWN_IN_FLIGHT", 0)) wait_in_flight(200000);

    // tear every connection down at both ends with traffic in flight
    cov.sample_event(hrm_tb_cov::EV_TEARDOWN_OPEN);
    ini[0].drop_plans();
    ini[1].drop_plans();
    fork
      teardown_end(0, pairs.size());
      teardown_end(1, pairs.size());
    join
    wait_done();

    // with REUSE_INFLIGHT the connections are set up again at once, while
    // packets of the old generation are still on the links
    if (reuse) begin
      int unsigned in_flight = net[0].in_flight() + net[1].in_flight();
      hrm_tb_log::info($sformatf("%0d packets on the links when the connections are set up again",
                                 in_flight));
      if (in_flight == 0) hrm_tb_log::error("no packet in flight at the new SETUP, the case proves nothing");
      renew_pairs();
      traffic(txns);
      quiesce();
      hrm_tb_log::info($sformatf("%0d and %0d packets of the old generation reached A and B open again, %0d and %0d of them data or requests",
                                 mon.old_gen_rx[0], mon.old_gen_rx[1], mon.old_gen_evt[0] + mon.old_gen_maybe[0],
                                 mon.old_gen_evt[1] + mon.old_gen_maybe[1]));
      if (mon.old_gen_evt[0] + mon.old_gen_evt[1] == 0) begin
        hrm_tb_log::error("no data or request packet of the old generation reached a connection open again, the case proves nothing");
      end
      phase_checks(1'b1);
      return;
    end
    quiesce();
    check_free(0);
    check_free(1);
    expect_no_events(0, 1'b1);
    expect_no_events(1, 1'b1);
    if (hrm_tb_knob::get("RECLAIM_BEFORE_REUSE", 0)) begin
      fork
        check_reclaim(0);
        check_reclaim(1);
      join
    end

    // reuse, while timer entries of the old generation still expire
    renew_pairs();
    traffic(txns);
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Top
  // ===========================================================================

  task run();
    idle_signals();
    start();
    hrm_tb_log::info($sformatf("case %s, build %s: %0d connections, pool %0d, windows %0d/%0d, %0d bits, MTU %0d",
                               test, hrm_tb_base_pkg::BUILD_NAME, hrm_tb_base_pkg::NUM_CONN,
                               hrm_tb_base_pkg::POOL, hrm_tb_base_pkg::DATA_WIN,
                               hrm_tb_base_pkg::REQ_WIN, hrm_tb_base_pkg::DATA_W,
                               hrm_tb_base_pkg::MTU));
    case (test)
      "traffic":              t_traffic();
      "reset_first":          t_reset_first();
      "reset_alone":          t_reset_alone();
      "reset_mid":            t_reset_mid();
      "teardown_busy":        t_teardown_busy();
      "reset_unsync":         t_reset_unsync();
      "teardown_rnr_pull":    t_teardown_rnr_pull();
      "regs":                 t_regs();
      "perf_tput":            t_perf_tput();
      "perf_hdr":             t_perf_hdr();
      "perf_rue":             t_perf_rue();
      "perf_tput_mix":        t_perf_tput_mix();
      "perf_txrate":          t_perf_txrate();
      "perf_loss":            t_perf_loss();
      "reg_reset":            t_reg_reset();
      "rnr_storage":          t_rnr_storage();
      "refusal":              t_refusal();
      "karn":                 t_karn();
      "cut_link":             t_cut_link();
      "walk_nacks":           t_walk_nacks();
      "late_acks":            t_late_acks();
      "refused_rto":          t_refused_rto();
      "drain":                t_drain();
      "unsync_repeat":        t_unsync_repeat();
      "resend_wait":          t_resend_wait();
      "dup_push":             t_dup_push();
      "release_retx":         t_release_retx();
      "rnr_push_floor":       t_rnr_push_floor();
      "tgt_timer_redelivery": t_tgt_timer_redelivery();
      "order_stale_rnr":      t_order_stale_rnr();
      "tgt_timer_refused":    t_tgt_timer_refused(1'b0);
      "tgt_timer_refused_rnr":t_tgt_timer_refused(1'b1);
      "tgt_timer_two_runs":   t_tgt_timer_two_runs();
      "tgt_timer_stress":     t_tgt_timer_stress();
      "tgt_timer_runs":       t_tgt_timer_runs();
      "tgt_timer_parked":     t_tgt_timer_parked();
      "tgt_timer_at_expected":t_tgt_timer_at_expected();
      "tgt_timer_teardown":   t_tgt_timer_teardown();
      "tgt_timer_late_rnr":   t_tgt_timer_late_rnr();
      "tgt_timer_script":     t_tgt_timer_script();
      "retry_limit_rx":       t_retry_limit_rx();
      "oos_win_drop":         t_oos_win_drop();
      "admit_refuse_stall":   t_admit_refuse_stall();
      "enable_holds_requests":t_enable_holds_requests();
      "reserve_stall":        t_reserve_stall();
      "delay_sample_echo":    t_delay_sample_echo();
      "teardown_busy_cpl":    t_teardown_busy_cpl();
      "teardown_pull_cpl":    t_teardown_pull_cpl();
      "teardown_ctrl_fence":  t_teardown_ctrl_fence();
      "ordered_pullreq_ack":  t_ordered_pullreq_ack();
      "fill":                 t_fill();
      "fill_unsent":          t_fill_unsent();
      "unsync_fill":          t_unsync_fill();
      "unsync_fill_lost":     t_unsync_fill(1'b1);
      "unsync_walk_under_way":t_unsync_walk_under_way();
      "ack_other_gen":        t_ack_other_gen();
      "refusal_resend_lost":  t_refusal_resend_lost();
      "wrr_shares":           t_wrr_shares();
      "rsn_order":            t_rsn_order();
      "rsn_order_rest":       t_rsn_order_rest();
      "parked_old_gen":       t_parked_old_gen();
      "parked_old_gen_sweep": t_parked_old_gen_sweep();
      "parked_old_head":      t_parked_old_head();
      "parked_old_buffered":  t_parked_old_buffered();
      "tgt_timer_fresh":      t_tgt_timer_fresh();
      "teardown_blocked_query":t_teardown_blocked_query();
      "tgt_timer_fill_parked":t_tgt_timer_fill_parked();
      "nack_time_wrap":       t_nack_time_wrap();
      "nack_resource_wrap":   t_nack_resource_wrap();
      "nack_stamp_alias":     t_nack_stamp_alias();
      default:                hrm_tb_log::error($sformatf("unknown case flow %s", test));
    endcase
    for (int unsigned e = 0; e < 2; e++) begin
      hrm_tb_log::info($sformatf({"end %0d: %0d packets sent, %0d received, %0d completions, ",
                                  "%0d deliveries, read bursts up to %0d and %0d bytes, ",
                                  "%0d dropped %0d duplicated %0d reordered %0d delayed by the link"},
                                 e, mon.tx_pkts[e], mon.rx_pkts[e], model.cpl_count[e],
                                 model.delivered[e], axi[e].max_bursts, axi[e].max_bytes,
                                 net[e].dropped, net[e].duplicated, net[e].reordered,
                                 net[e].delayed));
    end
  endtask

endclass
