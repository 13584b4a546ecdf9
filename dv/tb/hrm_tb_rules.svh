// =============================================================================
// hrm_tb_rules.svh : fills, generations, lost resends and weights
// =============================================================================

class hrm_tb_rules extends hrm_tb_recovery;

  // AXI4 read addresses accepted at each end, with their cycles
  longint unsigned ar_at[2][$];
  longint unsigned ar_addr[2][$];

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task watch_reads(int unsigned e);
    forever begin
      @(posedge vif[e].clk);
      if (vif[e].rst_n && vif[e].m_axi_arvalid && vif[e].m_axi_arready) begin
        ar_at[e].push_back(vif[e].cycle);
        ar_addr[e].push_back(vif[e].m_axi_araddr);
      end
    end
  endtask

  // Reads of the 16 KB buffer slot holding addr accepted after cycle from
  function int unsigned reads_after(int unsigned e, longint unsigned addr, longint unsigned from);
    int unsigned n = 0;
    foreach (ar_at[e][k]) begin
      if (ar_at[e][k] > from && (ar_addr[e][k] >> hrm_tb_hostmem::SLOT_SHIFT) ==
          (addr >> hrm_tb_hostmem::SLOT_SHIFT)) begin
        n++;
      end
    end
    return n;
  endfunction

  // Every transmission of a PSN by end e, from the wire monitor or, when the
  // testbench plays the peer, from the packets the link kept
  function void sends_of(int unsigned e, hrm_tb_pair p, int w, int unsigned psn, ref hrm_tb_pkt out[$]);
    longint unsigned k = mon.key(e, p, w, psn);
    out.delete();
    if (mon.enabled) begin
      if (mon.sent.exists(k)) out = mon.sent[k];
      return;
    end
    foreach (net[e].kept[j]) begin
      hrm_tb_pkt pk = net[e].kept[j];
      if (pk.dst_index() == p.conn[1 - e] && pk.win() == w && pk.psn() == psn) out.push_back(pk);
    end
  endfunction

  function string kind_of(hrm_tb_pkt pk);
    case (pk.ptype())
      8'h01:   return "PUSH_DATA";
      8'h02:   return "PULL_REQ";
      8'h03:   return pk.f_error() ? $sformatf("error PULL_DATA (kind %0d code %0d)", pk.kind(), pk.code()) :
                      $sformatf("PULL_DATA with %0d bytes", pk.plen());
      8'h04:   return pk.f_full() ? "full RESYNC" : "filling RESYNC";
      default: return $sformatf("type %02h", pk.ptype());
    endcase
  endfunction

  // Waits until end e has counted the given number of RTO expiries since
  // from, or until limit cycles have passed
  task wait_rtos(int unsigned e, longint unsigned from, int unsigned count, longint unsigned limit,
                 output longint unsigned rtos);
    longint unsigned t0 = vif[e].cycle;
    do begin
      repeat (500) @(posedge vif[e].clk);
      regs[e].read_stat(hrm_pkg::ST_RTO, rtos);
      rtos -= from;
    end while (rtos < count && vif[e].cycle < t0 + limit);
  endtask

  // Peer's view of a connection played by the testbench: a control packet
  // from end 0 to end 1 with the generation given
  function hrm_tb_pkt ctrl(hrm_tb_pair p, int unsigned bytes, int unsigned ptype, int unsigned gen);
    hrm_tb_pkt pk = blank(0, bytes);
    put(pk, 0, 1, gen);
    put(pk, 1, 3, p.conn[1]);
    pk.b[4] = 8'(ptype);
    return pk;
  endfunction

  // BACK from the played peer: bases of the three windows end 1 sends in,
  // echoing one of its packets
  function hrm_tb_pkt back(hrm_tb_pair p, int unsigned gen, int unsigned data_cum, int unsigned req_cum,
                           int unsigned pdata_cum, hrm_tb_pkt echo);
    hrm_tb_pkt pk = ctrl(p, 32, 8'h05, gen);
    put(pk, 6, 3, pdata_cum);
    put(pk, 9, 3, data_cum);
    put(pk, 13, 3, req_cum);
    if (echo != null) begin
      pk.b[5] = {4'b0, 2'(echo.win()), 2'b0};
      put(pk, 16, 8, echo.t1());
      put(pk, 25, 3, echo.psn());
    end
    return pk;
  endfunction

  // NACK from the played peer naming a packet end 1 sent
  function hrm_tb_pkt nack(hrm_tb_pair p, int unsigned gen, hrm_tb_pkt named, int unsigned kind,
                           int unsigned code = 0, int unsigned retry_ns = 0);
    hrm_tb_pkt pk = ctrl(p, 32, 8'h07, gen);
    pk.b[5] = {4'b0, 2'(named.win()), 2'b0};
    pk.b[6] = 8'(kind);
    pk.b[7] = 8'(code);
    put(pk, 9, 3, named.psn());
    put(pk, 13, 3, named.rsn());
    put(pk, 16, 4, retry_ns);
    put(pk, 24, 4, named.ptype() == 8'h04 ? 0 : named.src_handle());
    return pk;
  endfunction

  task play_peer(int unsigned count);
    bring_up();
    make_pairs(count);
    foreach (pairs[k]) pairs[k].ordered = 1'b0;
  endtask

  // The testbench plays end 0: only end 1 is set up, end 1's packets stay
  // on their link and only injected packets reach it
  task peer_setup();
    setup_end(1);
    mon.enabled        = 1'b0;
    net[0].inject_mode = 1'b1;
    net[1].sink_only   = 1'b1;
    net[1].keep        = 1'b1;
    ini[1].active.delete();
    foreach (pairs[k]) ini[1].active.push_back(pairs[k]);
  endtask

  // First packet end 1 sent on the pair after index from that matches
  function hrm_tb_pkt kept_first(hrm_tb_pair p, int unsigned ptype, int unsigned psn, bit retx,
                                 int unsigned from = 0);
    for (int unsigned k = from; k < net[1].kept.size(); k++) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.dst_index() == p.conn[0] && pk.ptype() == ptype && pk.psn() == psn && pk.f_retx() == retx) return pk;
    end
    return null;
  endfunction

  task wait_kept(hrm_tb_pair p, int unsigned ptype, int unsigned psn, bit retx, longint unsigned limit,
                 int unsigned from, output hrm_tb_pkt pk);
    longint unsigned t0 = vif[1].cycle;
    pk = kept_first(p, ptype, psn, retx, from);
    while (pk == null && vif[1].cycle < t0 + limit) begin
      @(posedge vif[1].clk);
      pk = kept_first(p, ptype, psn, retx, from);
    end
  endtask

  // ===========================================================================
  // Fills and error PULL_DATA
  // ===========================================================================

  // One unordered connection whose peer sends no ACK once the PSN under test
  // has been turned into its fill (or, for a pull response with a host-read
  // error, into its error PULL_DATA). Every later send of that PSN, from the
  // RTO or any other source, must be the fill again and read no host memory
  // (interface sections 9.4, 9.7, 9.9, 9.10 and 10). FILL_KIND selects the
  // input: push_host_err, pull_timeout, push_cie or pdata_host_err.
  task t_fill();
    string           kind  = hrm_tb_knob::get_str("FILL_KIND", "push_host_err");
    int unsigned     rtos  = hrm_tb_knob::get("FILL_RTOS", 4);
    longint unsigned limit = hrm_tb_knob::get64("FILL_WAIT", 60000);
    int unsigned     len   = hrm_tb_knob::get("LEN", 100);
    hrm_tb_pair      p;
    hrm_tb_txn       t;
    hrm_tb_pkt       sends[$];
    int unsigned     link, psn, later, fills;
    int              w;
    longint unsigned rto0, rto, t_fill, buffer, deadline;
    bit              pull_data = (kind == "pdata_host_err");
    string           name;

    // Names held as strings. A conditional of two string literals is a
    // packed value, and Verilator prints the shorter one padded with spaces.
    string           fill_name   = pull_data ? "error PULL_DATA" : "fill";
    string           buffer_name = pull_data ? "response" : "push";

    bring_up();
    make_pairs(1);
    pairs[0].ordered = 1'b0;
    setup_all();
    p = pairs[0];
    fork
      watch_reads(0);
      watch_reads(1);
    join_none

    // window of the PSN, which end 0 sends
    w        = (kind == "pull_timeout") ? 1 : pull_data ? 2 : 0;
    link     = 1;
    deadline = vif[0].cycle + limit;
    regs[0].read_stat(hrm_pkg::ST_RTO, rto0);

    case (kind)
      "push_host_err": begin
        net[1].cut = 1'b1;
        ini[0].err_pct = 100;
        ini[0].plan_one(p, 1'b0, len);
        ini[0].err_pct = 0;
      end
      "pull_timeout": begin
        link = 0;
        net[0].cut = 1'b1;
        ini[0].plan_one(p, 1'b1, len);
      end
      "push_cie": begin
        link = 0;
        tgt[1].cie_pct = 100;
        ini[0].plan_one(p, 1'b0, len);
      end
      default: begin
        tgt[0].err_pct = 100;
        ini[1].plan_one(p, 1'b1, len);
      end
    endcase
    t = null;
    while (t == null) begin
      @(posedge vif[0].clk);
      foreach (model.all[k]) if (model.all[k].pair == p) t = model.all[k];
    end
    name = t.name();

    // the peer goes silent once it has taken what the input needs from it
    if (kind == "push_cie") begin
      while (t.deliveries == 0) @(posedge vif[0].clk);
      net[0].cut = 1'b1;
      while (!t.done && vif[0].cycle < deadline) @(posedge vif[0].clk);
      tgt[1].cie_pct = 0;
    end else if (pull_data) begin
      while (t.deliveries == 0) @(posedge vif[0].clk);
      net[1].cut = 1'b1;
      while (!t.answered && vif[0].cycle < deadline) @(posedge vif[0].clk);
      tgt[0].err_pct = 0;
    end
    hrm_tb_log::info($sformatf("%s: input %s, link %0d cut", name, kind, link));

    // the first fill of the PSN
    t_fill = 0;
    while (t_fill == 0 && vif[0].cycle < deadline) begin
      @(posedge vif[0].clk);
      psn = pull_data ? t.pd_psn : t.psn;
      if (kind == "pull_timeout") begin
        psn = 0;
        foreach (mon.sent[k]) begin
          if (mon.sent[k][0].ptype() == 8'h02 && mon.sent[k][0].rsn() == t.rsn &&
              mon.sent[k][0].dst_index() == p.conn[1]) begin
            psn = mon.sent[k][0].psn();
          end
        end
      end
      sends_of(0, p, w, psn, sends);
      foreach (sends[k]) begin
        bit fill = pull_data ? (sends[k].ptype() == 8'h03 && sends[k].f_error()) :
                               (sends[k].ptype() == 8'h04 && !sends[k].f_full());
        if (t_fill == 0 && fill) t_fill = sends[k].t_first;
      end
    end
    if (t_fill == 0) begin
      hrm_tb_log::error($sformatf("%s: psn %06h never sent as its %s, the case proves nothing", name, psn,
                                  fill_name));
      return;
    end
    buffer = pull_data ? t.rsp_addr : t.addr;
    hrm_tb_log::info($sformatf("%s: psn %06h in window %0d sent as its %s at cycle %0d",
                               name, psn, w, fill_name, t_fill));

    // RTO expiries with the peer silent
    wait_rtos(0, rto0, rtos, limit, rto);

    // every later send is the fill, with no host read
    sends_of(0, p, w, psn, sends);
    later = 0;
    fills = 0;
    foreach (sends[k]) begin
      hrm_tb_pkt pk = sends[k];
      bit fill;
      string aborted;
      if (pk.t_first <= t_fill) continue;
      later++;
      fill = pull_data ? (pk.ptype() == 8'h03 && pk.f_error() && pk.kind() == 0 && pk.code() == 1 &&
                          pk.plen() == 0) :
                         (pk.ptype() == 8'h04 && !pk.f_full() && pk.rsn() == t.rsn);
      if (fill) begin
        fills++;
      end else begin
        aborted = pk.abort ? " (aborted)" : "";
        hrm_tb_log::error($sformatf("%s: psn %06h sent as %s%s at cycle %0d, after its %s at cycle %0d",
                                    name, psn, kind_of(pk), aborted, pk.t_first, fill_name, t_fill));
      end
    end
    if (kind != "pull_timeout" && reads_after(0, buffer, t_fill) > 0) begin
      hrm_tb_log::error($sformatf("%s: %0d host reads of its %s buffer after psn %06h was sent as its %s at cycle %0d",
                                  name, reads_after(0, buffer, t_fill), buffer_name, psn, fill_name, t_fill));
    end
    hrm_tb_log::info($sformatf("%s: %0d RTO expiries, psn %06h sent %0d times after its %s, %0d of them as it",
                               name, rto, psn, later, fill_name, fills));
    if (rto < rtos || later + 1 < rtos) begin
      hrm_tb_log::error($sformatf("%s: %0d RTO expiries and %0d sends after the fill, expected %0d and %0d, the case proves nothing",
                                  name, rto, later, rtos, rtos - 1));
    end

    // the peer hears again, and the fill is acknowledged at the next expiry
    net[link].cut = 1'b0;
    deadline = vif[0].cycle + 4 * ns_to_cycles(hrm_tb_knob::get64("REG_RTO_MAX", 1000000));
    while (!seq_before(psn, mon.una[0][p.id][w]) && vif[0].cycle < deadline) @(posedge vif[0].clk);
    if (!seq_before(psn, mon.una[0][p.id][w])) begin
      hrm_tb_log::error($sformatf("%s: psn %06h not acknowledged after the link was restored", name, psn));
    end
    wait_done();
    if (kind == "pull_timeout" && t.deliveries != 0) begin
      hrm_tb_log::error($sformatf("%s: delivered to the target ULP after its CPL_TIMEOUT", name));
    end
    quiesce();
    phase_checks(1'b1);
  endtask

  // One connection, unordered unless FILL_ORDERED is set, with its request
  // window of REQ_WIN_SET packets and a silent link from end 0. End 0 pulls
  // that many times and then FILL_UNSENT more, which wait for the window and
  // time out before their PULL_REQs can be taken. Once the link is back, the
  // first and every later send of their PSNs must be the fill, and the target
  // must never deliver them (interface sections 9.7 and 9.10). The ST_RETX
  // check of the last phase counts these fills as packets with retx.
  task t_fill_unsent();
    bit              ordered = hrm_tb_knob::get("FILL_ORDERED", 0);
    int unsigned     extra   = hrm_tb_knob::get("FILL_UNSENT", 2);
    int unsigned     len     = hrm_tb_knob::get("LEN", 100);
    longint unsigned limit   = hrm_tb_knob::get64("FILL_WAIT", 60000);
    hrm_tb_pair      p;
    hrm_tb_txn       late[$];
    longint unsigned deadline, t_back;
    int unsigned     fills;

    bring_up();
    make_pairs(1);
    pairs[0].ordered = ordered;
    setup_all();
    p = pairs[0];

    // a full request window, then the pulls behind it
    net[0].cut = 1'b1;
    for (int unsigned n = 0; n < p.req_win + extra; n++) ini[0].plan_one(p, 1'b1, len);
    deadline = vif[0].cycle + limit;
    while (late.size() < extra && vif[0].cycle < deadline) begin
      int unsigned seen = 0;
      @(posedge vif[0].clk);
      late.delete();
      foreach (model.all[k]) begin
        hrm_tb_txn t = model.all[k];
        if (t.pair != p || !t.is_pull) continue;
        if (seen++ >= p.req_win) late.push_back(t);
      end
    end
    if (late.size() < extra) begin
      hrm_tb_log::error($sformatf("%0d of %0d pulls behind the window accepted, the case proves nothing",
                                  late.size(), extra));
      return;
    end

    // each of them completes before the window can open
    foreach (late[k]) begin
      while (!late[k].done && vif[0].cycle < deadline) @(posedge vif[0].clk);
      if (!late[k].done || late[k].status != hrm_pkg::CPL_TIMEOUT) begin
        hrm_tb_log::error($sformatf("%s: status %0d at cycle %0d, expected CPL_TIMEOUT with its window full, the case proves nothing",
                                    late[k].name(), late[k].status, vif[0].cycle));
        return;
      end
      if (pull_sends(p, late[k].rsn, 8'h02) + pull_sends(p, late[k].rsn, 8'h04) != 0) begin
        hrm_tb_log::error($sformatf("%s: sent before its CPL_TIMEOUT with its window full", late[k].name()));
      end
    end
    hrm_tb_log::info($sformatf("%0d pulls timed out behind a full request window of %0d", extra, p.req_win));

    // the link comes back and every pull is settled
    repeat (200) @(posedge vif[0].clk);
    net[0].cut = 1'b0;
    t_back = vif[0].cycle;
    wait_done();
    quiesce();

    fills = 0;
    foreach (late[k]) begin
      int unsigned reqs = pull_sends(p, late[k].rsn, 8'h02);
      int unsigned sent = pull_sends(p, late[k].rsn, 8'h04);
      if (reqs != 0) begin
        hrm_tb_log::error($sformatf("%s: PULL_REQ sent %0d times after its CPL_TIMEOUT, expected its fill",
                                    late[k].name(), reqs));
      end
      if (sent == 0) begin
        hrm_tb_log::error($sformatf("%s: its rsn never sent as a fill after the link came back at cycle %0d",
                                    late[k].name(), t_back));
      end
      if (late[k].deliveries != 0) begin
        hrm_tb_log::error($sformatf("%s: delivered %0d times to the target ULP after its CPL_TIMEOUT",
                                    late[k].name(), late[k].deliveries));
      end
      fills += sent;
    end
    hrm_tb_log::info($sformatf("%0d fills of the pulls that timed out unsent", fills));
    phase_checks(1'b1);
  endtask

  // Packets of a type that end 0 sent on the pair with the RSN given
  function int unsigned pull_sends(hrm_tb_pair p, int unsigned rsn, byte unsigned ptype);
    int unsigned n = 0;
    foreach (mon.sent[k]) begin
      foreach (mon.sent[k][j]) begin
        hrm_tb_pkt pk = mon.sent[k][j];
        if (pk.ptype() == ptype && pk.rsn() == rsn && pk.dst_index() == p.conn[1] && pk.win() == 1 &&
            !(ptype == 8'h04 && pk.f_full())) begin
          n++;
        end
      end
    end
    return n;
  endfunction

  // ===========================================================================
  // Fills after NACK_UNSYNC
  // ===========================================================================

  // End 1 sends pushes p0 to p3 and then pulls r0 and r1 on one connection
  // (data_win 16, req_win 8). The peer reports p2 data-acknowledged, p3
  // received and r1 received, with both bases at p0 and r0, then asks for a
  // resynchronization naming p0. By interface section 9.8 the full RESYNC
  // names p0, r0 and the RSN of p0, each acknowledged packet above those
  // values becomes a fill, and the rest are sent again. On an unordered
  // connection r1 is acknowledged by being received. On an ordered one it is
  // not, because p0 and p1, ahead of it in RSN order, are not acknowledged.
  // An ordered receiver admits p2 only after p1, so there the EACK also
  // reports p1 received. With lost set the peer stays silent after the
  // NACK_UNSYNC, so the fills are lost. The RTO expiry must then send each
  // fill again as the fill (section 6.4, a fill is outstanding until the base
  // passes it), and a BACK past every packet lets a new push leave.
  task t_unsync_fill(bit lost = 1'b0);
    bit              ordered = hrm_tb_knob::get("ORDERED", 0);
    longint unsigned watch   = hrm_tb_knob::get64("WATCH_CYCLES", 3000);
    hrm_tb_pair      p;
    hrm_tb_pkt       push[4], pull[2], pk, full;
    hrm_tb_txn       p2;
    int unsigned     first_new;
    longint unsigned t_nack;
    string           conn;

    play_peer(1);
    p = pairs[0];
    p.ordered  = ordered;
    p.data_win = 16;
    p.req_win  = 8;
    peer_setup();
    conn = $sformatf("end 1 conn %0d (%s)", p.conn[1], ordered ? string'("ordered") : string'("unordered"));

    // four pushes, then two pulls, all on the wire
    for (int unsigned k = 0; k < 4; k++) ini[1].plan_one(p, 1'b0, 32);
    while (ini[1].pending() > 0 || model.open_push[1] < 4) @(posedge vif[1].clk);
    for (int unsigned k = 0; k < 2; k++) ini[1].plan_one(p, 1'b1, 0);
    for (int unsigned k = 0; k < 4; k++) begin
      wait_kept(p, 8'h01, seq_add(p.tx_data_psn[1], k), 1'b0, 5000, 0, push[k]);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      wait_kept(p, 8'h02, seq_add(p.tx_req_psn[1], k), 1'b0, 5000, 0, pull[k]);
    end
    foreach (push[k]) if (push[k] == null) hrm_tb_log::error($sformatf("%s: push %0d never sent", conn, k));
    foreach (pull[k]) if (pull[k] == null) hrm_tb_log::error($sformatf("%s: pull %0d never sent", conn, k));
    if (hrm_tb_log::errors > 0) return;

    // EACK: p2 data-acknowledged, p3 and r1 received
    p2 = null;
    foreach (model.all[k]) begin
      if (model.all[k].ini_end == 1 && !model.all[k].is_pull && model.all[k].rsn == push[2].rsn()) p2 = model.all[k];
    end
    if (p2 == null) begin
      hrm_tb_log::error($sformatf("%s: no transaction for rsn %06h", conn, push[2].rsn()));
      return;
    end
    p2.final_rsp = hrm_pkg::TRSP_ACCEPT;
    p2.answered  = 1'b1;
    pk = ctrl(p, 96, 8'h06, p.gen[1]);
    put(pk, 6, 3, p.tx_pdata_psn[1]);
    put(pk, 9, 3, push[0].psn());
    put(pk, 13, 3, pull[0].psn());
    put(pk, 16, 8, push[2].t1());
    put(pk, 25, 3, push[2].psn());
    pk.b[47] = 8'h02;
    pk.b[63] = ordered ? 8'h07 : 8'h06;
    pk.b[71] = 8'h01;
    net[0].inject.push_back(pk);
    // an ordered connection presents p2's record only after those of p0 and p1
    while (!p2.done && vif[1].cycle < push[3].t_last + 5000) @(posedge vif[1].clk);
    if (!ordered && (!p2.done || p2.status != hrm_pkg::CPL_OK)) begin
      hrm_tb_log::error($sformatf("%s: p2 not completed CPL_OK by the EACK (done %0d status %0d), the case proves nothing",
                                  conn, p2.done, p2.status));
    end

    // NACK_UNSYNC naming p0, then watch
    repeat (200) @(posedge vif[1].clk);
    first_new = net[1].kept.size();
    net[0].inject.push_back(nack(p, p.gen[1], push[0], 5));
    while (net[0].inject.size() > 0) @(posedge vif[1].clk);
    t_nack = vif[1].cycle;
    repeat (watch) @(posedge vif[1].clk);

    // the full RESYNC
    full = null;
    for (int unsigned k = first_new; k < net[1].kept.size(); k++) begin
      if (full == null && net[1].kept[k].ptype() == 8'h04 && net[1].kept[k].f_full()) full = net[1].kept[k];
    end
    if (full == null) begin
      hrm_tb_log::error($sformatf("%s: no full RESYNC within %0d cycles of the NACK_UNSYNC", conn, watch));
    end else if (full.psn() != push[0].psn() || full.field(25, 3) != pull[0].psn() ||
                 full.field(6, 3) != p.tx_pdata_psn[1] || full.rsn() != push[0].rsn()) begin
      hrm_tb_log::error($sformatf("%s: full RESYNC names push-data %06h request %06h pull-data %06h rsn %06h, expected %06h %06h %06h %06h",
                                  conn, full.psn(), full.field(25, 3), full.field(6, 3), full.rsn(),
                                  push[0].psn(), pull[0].psn(), p.tx_pdata_psn[1], push[0].rsn()));
    end

    // each packet as a fill or sent again, and never as itself once filled
    for (int unsigned k = 0; k < 6; k++) begin
      hrm_tb_pkt   orig = (k < 4) ? push[k] : pull[k - 4];
      bit          fill = (k == 2) || (k == 5 && !ordered);
      string       what = (k < 4) ? $sformatf("p%0d", k) : $sformatf("r%0d", k - 4);
      int unsigned as_fill = 0;
      int unsigned as_self = 0;
      for (int unsigned j = first_new; j < net[1].kept.size(); j++) begin
        hrm_tb_pkt s = net[1].kept[j];
        if (s.dst_index() != p.conn[0] || s.win() != orig.win() || s.psn() != orig.psn()) continue;
        if (s.ptype() == 8'h04 && s.rsn() == orig.rsn()) as_fill++;
        else if (s.ptype() == orig.ptype() && s.f_retx()) as_self++;
      end
      hrm_tb_log::info($sformatf("%s: %s (psn %06h rsn %06h) sent %0d times as a fill and %0d times again after the NACK_UNSYNC",
                                 conn, what, orig.psn(), orig.rsn(), as_fill, as_self));
      if (fill && as_fill == 0) begin
        hrm_tb_log::error($sformatf("%s: %s, acknowledged above the full RESYNC's value, not filled within %0d cycles of the NACK_UNSYNC",
                                    conn, what, watch));
      end
      if (fill && as_self > 0) begin
        hrm_tb_log::error($sformatf("%s: %s, acknowledged, sent again as %s", conn, what, kind_of(orig)));
      end
      if (!fill && as_self == 0) begin
        hrm_tb_log::error($sformatf("%s: %s, not acknowledged, not sent again within %0d cycles of the NACK_UNSYNC",
                                    conn, what, watch));
      end
      if (!fill && as_fill > 0) begin
        hrm_tb_log::error($sformatf("%s: %s, not acknowledged, filled", conn, what));
      end
    end
    hrm_tb_log::info($sformatf("%s: NACK_UNSYNC at cycle %0d, %0d packets sent in the %0d cycles after it",
                               conn, t_nack, net[1].kept.size() - first_new, watch));
    if (lost) unsync_fill_lost(p, push, pull, t_nack + watch, conn);
  endtask

  // Fills of t_unsync_fill lost: each sent again as the fill by the RTO
  // walk, which starts within the current RTO of the last packet the walks
  // after the NACK_UNSYNC sent
  task unsync_fill_lost(hrm_tb_pair p, hrm_tb_pkt push[4], hrm_tb_pkt pull[2], longint unsigned walks_end,
                        string conn);
    bit              ordered  = hrm_tb_knob::get("ORDERED", 0);
    longint unsigned rto_ns   = hrm_tb_knob::get64("REG_RTO_MIN", 20000);
    longint unsigned deadline = walks_end + ns_to_cycles(rto_ns) + model.timer_slack();
    int unsigned     first_rto = net[1].kept.size();
    hrm_tb_pkt       pk;

    // the fills again, and nothing of theirs as itself
    while (vif[1].cycle < deadline) @(posedge vif[1].clk);
    repeat (2000) @(posedge vif[1].clk);
    for (int unsigned k = 0; k < 6; k++) begin
      hrm_tb_pkt   orig = (k < 4) ? push[k] : pull[k - 4];
      bit          fill = (k == 2) || (k == 5 && !ordered);
      string       what = (k < 4) ? $sformatf("p%0d", k) : $sformatf("r%0d", k - 4);
      int unsigned as_fill = 0;
      int unsigned as_self = 0;
      longint unsigned t_fill = 0;
      if (!fill) continue;
      for (int unsigned j = first_rto; j < net[1].kept.size(); j++) begin
        hrm_tb_pkt s = net[1].kept[j];
        if (s.dst_index() != p.conn[0] || s.win() != orig.win() || s.psn() != orig.psn()) continue;
        if (s.ptype() == 8'h04 && s.rsn() == orig.rsn()) begin
          as_fill++;
          if (t_fill == 0) t_fill = s.t_first;
        end else if (s.ptype() == orig.ptype()) begin
          as_self++;
        end
      end
      hrm_tb_log::info($sformatf("%s: %s fill lost, sent %0d times again as the fill (first at cycle %0d, bound %0d)",
                                 conn, what, as_fill, t_fill, deadline));
      if (as_fill == 0 || t_fill > deadline) begin
        hrm_tb_log::error($sformatf("%s: %s, its fill lost, not filled again by cycle %0d", conn, what, deadline));
      end
      if (as_self > 0) begin
        hrm_tb_log::error($sformatf("%s: %s, filled, sent again as %s", conn, what, kind_of(orig)));
      end
    end

    // the connection goes on once the peer acknowledges every packet, which
    // accepts the pushes
    foreach (model.all[k]) begin
      foreach (push[j]) begin
        if (model.all[k].ini_end == 1 && !model.all[k].is_pull && model.all[k].rsn == push[j].rsn()) begin
          model.all[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
          model.all[k].answered  = 1'b1;
        end
      end
    end
    net[0].inject.push_back(back(p, p.gen[1], seq_add(push[3].psn(), 1), seq_add(pull[1].psn(), 1),
                                 p.tx_pdata_psn[1], null));
    while (net[0].inject.size() > 0) @(posedge vif[1].clk);
    repeat (200) @(posedge vif[1].clk);
    ini[1].plan_one(p, 1'b0, 32);
    wait_kept(p, 8'h01, seq_add(push[3].psn(), 1), 1'b0, 5000, first_rto, pk);
    if (pk == null) begin
      hrm_tb_log::error($sformatf("%s: no new push sent within 5000 cycles of the BACK past every packet", conn));
    end
  endtask

  // ===========================================================================
  // NACK_UNSYNC during a walk
  // ===========================================================================

  // The testbench plays A on one unordered connection. B sends PUSHES pushes
  // of LEN bytes, and an EACK with the base at p0 marks p2 data-acknowledged.
  // With B's TX held, the RTO starts a walk of the push-data window, which
  // passes p2 and stops when the transmit path is full, and a NACK_UNSYNC
  // naming p0 arrives while that walk is under way. TX then opens. By
  // interface section 9.8 the full RESYNC names p0 and its RSN, p2 leaves
  // only as a fill and every other push is sent again. The testbench then
  // plays the resynchronized receiver: it takes what B sends after the full
  // RESYNC, acknowledges it in PSN order, and every push must be covered
  // within WATCH_CYCLES of TX opening and complete CPL_OK.
  task t_unsync_walk_under_way();
    int unsigned     count = hrm_tb_knob::get("PUSHES", 48);
    int unsigned     len   = hrm_tb_knob::get("LEN", 1984);
    longint unsigned watch = hrm_tb_knob::get64("WATCH_CYCLES", 40000);
    int unsigned     ready = net[1].tx_gen.pct;
    hrm_tb_pair      p;
    hrm_tb_pkt       push[$], pk, full;
    hrm_tb_txn       txn[$];
    bit              got[$];
    longint unsigned rto0, rtos, t_open, t_end;
    int unsigned     first_new, scan, cum, open;
    string           conn;

    if (len > hrm_tb_base_pkg::MAX_PAYLOAD) len = hrm_tb_base_pkg::MAX_PAYLOAD;
    play_peer(1);
    p = pairs[0];
    p.data_win = hrm_tb_base_pkg::DATA_WIN;
    peer_setup();
    conn = $sformatf("end 1 conn %0d", p.conn[1]);

    // the pushes, all on the wire
    for (int unsigned k = 0; k < count; k++) ini[1].plan_one(p, 1'b0, len);
    for (int unsigned k = 0; k < count; k++) begin
      wait_kept(p, 8'h01, seq_add(p.tx_data_psn[1], k), 1'b0, 20000, 0, pk);
      if (pk == null) begin
        hrm_tb_log::error($sformatf("%s: push %0d of %0d never sent", conn, k, count));
        return;
      end
      push.push_back(pk);
    end
    foreach (push[k]) begin
      hrm_tb_txn t = null;
      foreach (model.all[j]) begin
        if (model.all[j].ini_end == 1 && !model.all[j].is_pull && model.all[j].rsn == push[k].rsn()) t = model.all[j];
      end
      if (t == null) begin
        hrm_tb_log::error($sformatf("%s: no transaction for rsn %06h", conn, push[k].rsn()));
        return;
      end
      txn.push_back(t);
    end

    // EACK: p2 data-acknowledged
    txn[2].final_rsp = hrm_pkg::TRSP_ACCEPT;
    txn[2].answered  = 1'b1;
    pk = ctrl(p, 96, 8'h06, p.gen[1]);
    put(pk, 6, 3, p.tx_pdata_psn[1]);
    put(pk, 9, 3, push[0].psn());
    put(pk, 13, 3, p.tx_req_psn[1]);
    put(pk, 16, 8, push[2].t1());
    put(pk, 25, 3, push[2].psn());
    pk.b[47] = 8'h02;
    pk.b[63] = 8'h02;
    net[0].inject.push_back(pk);
    while (net[0].inject.size() > 0) @(posedge vif[1].clk);
    repeat (200) @(posedge vif[1].clk);
    if (!txn[2].done || txn[2].status != hrm_pkg::CPL_OK) begin
      hrm_tb_log::error($sformatf("%s: p2 not completed CPL_OK by the EACK (done %0d status %0d), the case proves nothing",
                                  conn, txn[2].done, txn[2].status));
      return;
    end

    // TX held, the RTO walk, then the NACK_UNSYNC
    first_new          = net[1].kept.size();
    net[1].tx_gen.pct  = 0;
    net[1].tx_gen.left = 0;
    regs[1].read_stat(hrm_pkg::ST_RTO, rto0);
    wait_rtos(1, rto0, 1, 100000, rtos);
    if (rtos == 0) begin
      hrm_tb_log::error($sformatf("%s: no RTO within 100,000 cycles of the EACK, the case proves nothing", conn));
      net[1].tx_gen.pct = ready;
      return;
    end
    repeat (1000) @(posedge vif[1].clk);
    net[0].inject.push_back(nack(p, p.gen[1], push[0], 5));
    while (net[0].inject.size() > 0) @(posedge vif[1].clk);
    repeat (500) @(posedge vif[1].clk);
    net[1].tx_gen.pct  = ready;
    net[1].tx_gen.left = 0;
    t_open = vif[1].cycle;
    hrm_tb_log::info($sformatf("%s: RTO walk with TX held, NACK_UNSYNC before cycle %0d, TX open", conn, t_open));

    // the resynchronized receiver: what follows the full RESYNC, in PSN order
    full = null;
    scan = first_new;
    cum  = 0;
    got  = {};
    foreach (push[k]) got.push_back(1'b0);
    t_end = t_open + watch;
    while (vif[1].cycle < t_end && cum < count) begin
      int unsigned next;
      repeat (100) @(posedge vif[1].clk);
      for (; scan < net[1].kept.size(); scan++) begin
        hrm_tb_pkt   s = net[1].kept[scan];
        int unsigned off;
        if (s.dst_index() != p.conn[0]) continue;
        if (full == null) begin
          if (s.ptype() == 8'h04 && s.f_full()) full = s;
          continue;
        end
        off = seq_diff(s.psn(), push[0].psn());
        if (s.win() == 0 && off < count) got[off] = 1'b1;
      end
      next = cum;
      while (next < count && got[next]) next++;
      if (next == cum) continue;
      cum = next;
      for (int unsigned k = 0; k < cum; k++) begin
        txn[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
        txn[k].answered  = 1'b1;
      end
      net[0].inject.push_back(back(p, p.gen[1], seq_add(push[0].psn(), cum), p.tx_req_psn[1],
                                   p.tx_pdata_psn[1], null));
    end

    // the walk had passed the base when the NACK_UNSYNC was taken
    if (hrm_tb_probe::unsync_walks[1] == 0) begin
      hrm_tb_log::error($sformatf("%s: the NACK_UNSYNC met no walk past the base of its window, the case proves nothing", conn));
    end

    // the full RESYNC
    if (full == null) begin
      hrm_tb_log::error($sformatf("%s: no full RESYNC within %0d cycles of TX opening", conn, watch));
      return;
    end
    if (full.psn() != push[0].psn() || full.field(25, 3) != p.tx_req_psn[1] ||
        full.field(6, 3) != p.tx_pdata_psn[1] || full.rsn() != push[0].rsn()) begin
      hrm_tb_log::error($sformatf("%s: full RESYNC names push-data %06h request %06h pull-data %06h rsn %06h, expected %06h %06h %06h %06h",
                                  conn, full.psn(), full.field(25, 3), full.field(6, 3), full.rsn(),
                                  push[0].psn(), p.tx_req_psn[1], p.tx_pdata_psn[1], push[0].rsn()));
    end

    // p2 only as a fill, the others only as themselves
    foreach (push[k]) begin
      int unsigned as_fill = 0;
      int unsigned as_self = 0;
      for (int unsigned j = first_new; j < net[1].kept.size(); j++) begin
        hrm_tb_pkt s = net[1].kept[j];
        if (s.dst_index() != p.conn[0] || s.win() != 0 || s.psn() != push[k].psn()) continue;
        if (s.ptype() == 8'h04 && s.rsn() == push[k].rsn()) as_fill++;
        else if (s.ptype() == 8'h01 && s.f_retx()) as_self++;
      end
      if (k == 2 && as_self > 0) begin
        hrm_tb_log::error($sformatf("%s: p2, acknowledged, sent again as PUSH_DATA %0d times after the EACK", conn, as_self));
      end
      if (k != 2 && as_fill > 0) begin
        hrm_tb_log::error($sformatf("%s: p%0d, not acknowledged, filled", conn, k));
      end
    end

    // every push covered after the full RESYNC and completed
    if (cum < count) begin
      hrm_tb_log::error($sformatf("%s: p%0d (psn %06h) neither sent again nor filled after the full RESYNC within %0d cycles of TX opening, so the resynchronized receiver waits for it",
                                  conn, cum, push[cum].psn(), watch));
      return;
    end
    t_end = vif[1].cycle + 5000;
    do begin
      @(posedge vif[1].clk);
      open = 0;
      foreach (txn[k]) if (!txn[k].done) open++;
    end while (open > 0 && vif[1].cycle < t_end);
    foreach (txn[k]) begin
      if (!txn[k].done || txn[k].status != hrm_pkg::CPL_OK) begin
        hrm_tb_log::error($sformatf("%s: p%0d (rsn %06h) done %0d status %0d within 5,000 cycles of the last BACK, expected CPL_OK",
                                    conn, k, txn[k].rsn, txn[k].done, txn[k].status));
      end
    end

    hrm_tb_log::info($sformatf("%s: every push covered after the full RESYNC by cycle %0d, %0d packets sent since the EACK",
                               conn, vif[1].cycle, net[1].kept.size() - first_new));
  endtask

  // ===========================================================================
  // ACKs and NACKs of another generation
  // ===========================================================================

  // End 1 has three pushes outstanding on an open connection. The peer sends
  // a NACK_CIE naming the first, an EACK marking the other two
  // data-acknowledged, a BACK whose base passes all three and a NACK_UNSYNC,
  // each with another generation. All four are dropped,
  // counted in ST_STALE_DROP and reported by EVT_STALE_GEN (interface
  // sections 6.1, 7.9, 7.10 and 9.12): no completion and no packet follows.
  // The same BACK with the connection's own generation then completes the
  // three pushes, which shows that the packets were well formed.
  task t_ack_other_gen();
    longint unsigned watch = hrm_tb_knob::get64("WATCH_CYCLES", 4000);
    hrm_tb_pair      p;
    hrm_tb_pkt       push[3];
    hrm_tb_txn       txn[3];
    int unsigned     gen, sent_before, cpl_before, stale_gen, shown;
    longint unsigned stale0, stale, rx0, rx;
    bit [31:0]       events[$];
    string           conn;

    play_peer(1);
    p = pairs[0];
    peer_setup();
    conn = $sformatf("end 1 conn %0d", p.conn[1]);

    for (int unsigned k = 0; k < 3; k++) ini[1].plan_one(p, 1'b0, 64);
    for (int unsigned k = 0; k < 3; k++) begin
      wait_kept(p, 8'h01, seq_add(p.tx_data_psn[1], k), 1'b0, 5000, 0, push[k]);
      if (push[k] == null) begin
        hrm_tb_log::error($sformatf("%s: push %0d never sent", conn, k));
        return;
      end
      foreach (model.all[j]) if (model.all[j].ini_end == 1 && model.all[j].rsn == push[k].rsn()) txn[k] = model.all[j];
    end
    repeat (200) @(posedge vif[1].clk);
    drain_events(1, events);

    // another generation, g + k with k from 1 to 255
    gen = (p.gen[1] + rnd(1, 255)) & 8'hFF;
    sent_before = net[1].kept.size();
    cpl_before  = model.cpl_count[1];
    regs[1].read_stat(hrm_pkg::ST_STALE_DROP, stale0);
    regs[1].read_stat(hrm_pkg::ST_RX_PKTS, rx0);
    ini[1].cpl_hold = 1'b1;
    net[0].inject.push_back(nack(p, gen, push[0], 2, 8'h5C));
    begin
      hrm_tb_pkt eack = back(p, gen, push[0].psn(), p.tx_req_psn[1], p.tx_pdata_psn[1], push[2]);
      eack.b[4] = 8'h06;
      for (int unsigned b = 32; b < 96; b++) eack.b.push_back(0);
      eack.b[47] = 8'h03;
      eack.b[63] = 8'h03;
      net[0].inject.push_back(eack);
    end
    net[0].inject.push_back(back(p, gen, seq_add(push[2].psn(), 1), p.tx_req_psn[1], p.tx_pdata_psn[1],
                                 push[2]));
    net[0].inject.push_back(nack(p, gen, push[0], 5));
    while (net[0].inject.size() > 0) @(posedge vif[1].clk);
    repeat (watch) @(posedge vif[1].clk);

    // nothing completed, nothing sent, four drops counted and reported
    shown = 0;
    foreach (txn[k]) begin
      if (txn[k].cpl_presented) begin
        hrm_tb_log::error($sformatf("%s: %s completion presented at cycle %0d after a BACK, EACK or NACK of generation %0d (connection's %0d)",
                                    conn, txn[k].name(), txn[k].t_cpl_shown, gen, p.gen[1]));
        txn[k].relaxed = 1'b1;
        txn[k].extra_ok[hrm_pkg::CPL_CIE] = 1'b1;
        txn[k].extra_ok[hrm_pkg::CPL_OK]  = 1'b1;
        txn[k].cie_code = 8'h5C;
      end
    end
    for (int unsigned k = sent_before; k < net[1].kept.size(); k++) begin
      if (shown++ < 3) begin
        hrm_tb_log::error($sformatf("%s: sent %s at cycle %0d after packets of generation %0d",
                                    conn, kind_of(net[1].kept[k]), net[1].kept[k].t_first, gen));
      end
    end
    regs[1].read_stat(hrm_pkg::ST_STALE_DROP, stale);
    regs[1].read_stat(hrm_pkg::ST_RX_PKTS, rx);
    if (rx - rx0 != 4) begin
      hrm_tb_log::error($sformatf("%s: ST_RX_PKTS rose by %0d for 4 packets, the case proves nothing", conn, rx - rx0));
    end
    if (stale - stale0 != 4) begin
      hrm_tb_log::error($sformatf("%s: ST_STALE_DROP rose by %0d for 4 packets of generation %0d", conn,
                                  stale - stale0, gen));
    end
    drain_events(1, events);
    stale_gen = 0;
    foreach (events[k]) begin
      if (events[k][31:28] == hrm_pkg::EVT_STALE_GEN && events[k][27:14] == p.conn[1] &&
          events[k][7:0] == gen) begin
        stale_gen++;
      end else begin
        hrm_tb_log::error($sformatf("%s: unexpected event %h", conn, events[k]));
      end
    end
    if (stale_gen != 4) begin
      hrm_tb_log::error($sformatf("%s: %0d EVT_STALE_GEN events for 4 packets of generation %0d", conn,
                                  stale_gen, gen));
    end
    hrm_tb_log::info($sformatf("%s: generation %0d: %0d completions, %0d packets sent, ST_STALE_DROP +%0d, %0d EVT_STALE_GEN",
                               conn, gen, model.cpl_count[1] - cpl_before, net[1].kept.size() - sent_before,
                               stale - stale0, stale_gen));

    // the same BACK of the connection's own generation
    foreach (txn[k]) begin
      txn[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
      txn[k].answered  = 1'b1;
    end
    ini[1].cpl_hold = 1'b0;
    net[0].inject.push_back(back(p, p.gen[1], seq_add(push[2].psn(), 1), p.tx_req_psn[1], p.tx_pdata_psn[1],
                                 push[2]));
    repeat (2000) @(posedge vif[1].clk);
    foreach (txn[k]) begin
      if (!txn[k].done) hrm_tb_log::error($sformatf("%s: %s not completed by the BACK of generation %0d",
                                                    conn, txn[k].name(), p.gen[1]));
    end
    model.final_check();
  endtask

  // ===========================================================================
  // Lost copy of the refusal resend
  // ===========================================================================

  // End 1 is target and initiator on one connection (data_win 16). The peer
  // pulls twice, end 1 answers with PULL_DATA d0 and d1, and the peer
  // refuses d0 with NACK_RNR. Once d0 has come again and been acknowledged,
  // the resend of interface section 9.1 sends d1 again, and that copy is
  // lost. End 1 then keeps pushing while the peer acknowledges its pushes
  // every ACK_GAP ns with the pull-data base left at d1. The lost copy must
  // be sent again within REG_RTO_MAX + REG_TLP + 4 us of its departure,
  // whatever the push-data window does.
  task t_refusal_resend_lost();
    longint unsigned gap   = ns_to_cycles(hrm_tb_knob::get("ACK_GAP", 700));
    longint unsigned bound = ns_to_cycles(hrm_tb_knob::get64("REG_RTO_MAX", 1000000) +
                                          hrm_tb_knob::get64("REG_TLP", 10000) + 4000);
    longint unsigned run   = hrm_tb_knob::get64("RUN_NS", 20000);
    hrm_tb_pair      p;
    hrm_tb_pkt       d[2], again, lost, next;
    hrm_tb_txn       t[2];
    longint unsigned t_lost, t_end, t_again;
    int unsigned     data_next, mark, acks;
    string           conn;

    play_peer(1);
    p = pairs[0];
    p.data_win = 16;
    peer_setup();
    conn = $sformatf("end 1 conn %0d", p.conn[1]);

    // two PULL_REQs from the peer
    for (int unsigned k = 0; k < 2; k++) begin
      hrm_tb_pkt  pk = ctrl(p, 64, 8'h02, p.gen[1]);
      bit [127:0] hdr = {$urandom, $urandom, $urandom, $urandom};
      pk.b[5] = {4'b0, 2'd1, 2'b0};
      put(pk, 9, 3, seq_add(p.tx_req_psn[0], k));
      put(pk, 13, 3, seq_add(p.tx_rsn[0], k));
      put(pk, 16, 8, vif[0].ts);
      put(pk, 24, 4, k + 1);
      put(pk, 28, 2, 256);
      for (int unsigned b = 0; b < 16; b++) pk.b[32 + b] = hdr >> (120 - 8 * b);
      put(pk, 48, 4, k + 1);
      t[k] = model.on_inject(0, p, 32'h8000_0000 | k, hdr, seq_add(p.tx_rsn[0], k));
      t[k].is_pull = 1'b1;
      net[0].inject.push_back(pk);
    end
    for (int unsigned k = 0; k < 2; k++) begin
      wait_kept(p, 8'h03, seq_add(p.tx_pdata_psn[1], k), 1'b0, 10000, 0, d[k]);
      if (d[k] == null) begin
        hrm_tb_log::error($sformatf("%s: PULL_DATA %0d never sent", conn, k));
        return;
      end
    end

    // d0 refused, sent again alone after the delay, then acknowledged
    mark = net[1].kept.size();
    net[0].inject.push_back(nack(p, p.gen[1], d[0], 1, 0, 500));
    wait_kept(p, 8'h03, d[0].psn(), 1'b1, 10000, mark, again);
    if (again == null) begin
      hrm_tb_log::error($sformatf("%s: refused d0 never sent again", conn));
      return;
    end
    mark = net[1].kept.size();
    net[0].inject.push_back(back(p, p.gen[1], p.tx_data_psn[1], p.tx_req_psn[1], d[1].psn(), again));

    // the resend of d1, which the link loses
    wait_kept(p, 8'h03, d[1].psn(), 1'b1, 10000, mark, lost);
    if (lost == null) begin
      hrm_tb_log::error($sformatf("%s: d1 not sent again after d0 was acknowledged, the case proves nothing", conn));
      return;
    end
    t_lost = lost.t_first;
    mark   = net[1].kept.size();
    hrm_tb_log::info($sformatf("%s: d1 (psn %06h) sent again at cycle %0d and lost", conn, d[1].psn(), t_lost));

    // pushes acknowledged every gap, the pull-data base held at d1
    data_next = p.tx_data_psn[1];
    acks      = 0;
    t_end     = vif[1].cycle + ns_to_cycles(run);
    while (vif[1].cycle < t_end) begin
      hrm_tb_pkt newest = null;
      while (ini[1].push_plan.size() < 2) ini[1].plan_one(p, 1'b0, 64);
      repeat (gap) @(posedge vif[1].clk);
      foreach (net[1].kept[k]) begin
        hrm_tb_pkt pk = net[1].kept[k];
        if (pk.dst_index() == p.conn[0] && pk.ptype() == 8'h01 && !pk.f_retx() &&
            seq_diff(pk.psn(), data_next) < p.data_win) begin
          data_next = seq_add(pk.psn(), 1);
          newest    = pk;
        end
      end
      if (newest == null) continue;
      foreach (model.all[k]) begin
        if (model.all[k].ini_end == 1 && !model.all[k].is_pull) begin
          model.all[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
          model.all[k].answered  = 1'b1;
        end
      end
      net[0].inject.push_back(back(p, p.gen[1], data_next, p.tx_req_psn[1], d[1].psn(), newest));
      acks++;
    end

    // the lost copy sent again in the bound
    next = kept_first(p, 8'h03, d[1].psn(), 1'b1, mark);
    t_again = (next == null) ? 0 : next.t_first;
    $display("MEASURED d1 lost at cycle %0d, sent again %s, bound %0d cycles; %0d pushes acknowledged by %0d ACKs",
             t_lost, next == null ? "never" : $sformatf("%0d cycles later", t_again - t_lost), bound,
             seq_diff(data_next, p.tx_data_psn[1]), acks);
    if (acks == 0) begin
      hrm_tb_log::error($sformatf("%s: no push acknowledged while d1 was outstanding, the case proves nothing", conn));
    end
    if (next == null || t_again > t_lost + bound) begin
      hrm_tb_log::error($sformatf("%s: d1 (psn %06h), lost at cycle %0d, %s, bound %0d cycles (REG_RTO_MAX + REG_TLP + 4 us)",
                                  conn, d[1].psn(), t_lost,
                                  next == null ? $sformatf("not sent again in %0d cycles", vif[1].cycle - t_lost) :
                                  $sformatf("sent again %0d cycles later", t_again - t_lost), bound));
    end
  endtask

  // ===========================================================================
  // Weighted shares
  // ===========================================================================

  // Two unordered connections a and b of end 1 with weights WEIGHT_A and
  // WEIGHT_B. With tx_tready_i low the ULP queues PUSHES pushes of LEN bytes
  // on each, alternately, and then TX takes data in TX_READY_PCT percent of
  // the cycles. By interface section 6.5 each round gives a and b their
  // weights in packets while both are backlogged, so any n consecutive picks
  // hold at most w x (ceil(n / R) + 1) and at least w x (floor(n / R) - 1)
  // packets of a connection of weight w, with R the sum of the weights.
  //
  // Picks made while the pushes were still arriving may have found one
  // packet waiting. At most N packets (interface section 10) were queued
  // ahead of TX when it opened, so the first N on the wire are left out.
  // The window ends where the first connection sends its last push.
  task t_wrr_shares();
    int unsigned     each  = hrm_tb_knob::get("PUSHES", 30);
    int unsigned     len   = hrm_tb_knob::get("LEN", 1984);
    int unsigned     ready = hrm_tb_knob::get("TX_READY_PCT", 30);
    int unsigned     wt[2];
    int unsigned     seq[$];
    int unsigned     last[2];
    int unsigned     got[2];
    int unsigned     size, queued, first, stop, n, rounds_in, rounds_over, total;
    string           order = "";

    wt[0] = hrm_tb_knob::get("WEIGHT_A", 9);
    wt[1] = hrm_tb_knob::get("WEIGHT_B", 1);
    if (len > hrm_tb_base_pkg::MAX_PAYLOAD) len = hrm_tb_base_pkg::MAX_PAYLOAD;
    play_peer(2);
    foreach (pairs[k]) begin
      pairs[k].data_win  = hrm_tb_base_pkg::DATA_WIN;
      pairs[k].weight[1] = wt[k];
      if (wt[k] == 0) wt[k] = 1;
    end
    peer_setup();

    // queued with TX held
    net[1].tx_gen.pct  = 0;
    net[1].tx_gen.left = 0;
    for (int unsigned k = 0; k < each; k++) begin
      ini[1].plan_one(pairs[0], 1'b0, len);
      ini[1].plan_one(pairs[1], 1'b0, len);
    end
    begin
      longint unsigned t0 = vif[1].cycle;
      while (ini[1].pending() > 0 && vif[1].cycle < t0 + 20000) @(posedge vif[1].clk);
    end
    repeat (2000) @(posedge vif[1].clk);
    if (net[1].kept.size() != 0 || model.open_push[1] != 2 * each) begin
      hrm_tb_log::error($sformatf("%0d packets sent and %0d pushes taken with TX held, expected none and %0d",
                                  net[1].kept.size(), model.open_push[1], 2 * each));
      return;
    end

    // TX opens
    net[1].tx_gen.pct  = ready;
    net[1].tx_gen.left = 0;
    begin
      int unsigned seen = 0;
      int unsigned still = 0;
      while (seen < 2 * each && still < 40000) begin
        @(posedge vif[1].clk);
        still = (net[1].kept.size() == seen) ? still + 1 : 0;
        seen  = net[1].kept.size();
      end
    end
    foreach (net[1].kept[k]) begin
      hrm_tb_pkt pk = net[1].kept[k];
      if (pk.ptype() != 8'h01 || pk.f_retx()) continue;
      seq.push_back(pk.dst_index() == pairs[0].conn[0] ? 0 : 1);
      order = {order, pk.dst_index() == pairs[0].conn[0] ? "a" : "b"};
    end
    if (seq.size() != 2 * each) begin
      hrm_tb_log::error($sformatf("%0d of %0d pushes sent", seq.size(), 2 * each));
      return;
    end

    // window while both were backlogged
    size   = 64 + len;
    queued = (hrm_tb_base_pkg::READ_CREDIT_B + size - 1) / size;
    if (queued > hrm_tb_base_pkg::READ_BURSTS + hrm_tb_base_pkg::READ_BURSTS / 2 + 1) begin
      queued = hrm_tb_base_pkg::READ_BURSTS + hrm_tb_base_pkg::READ_BURSTS / 2 + 1;
    end
    first = 13 + queued;
    foreach (seq[k]) last[seq[k]] = k;
    stop  = (last[0] < last[1]) ? last[0] : last[1];
    n     = (stop > first) ? stop - first : 0;
    got   = '{0, 0};
    for (int unsigned k = first; k < stop; k++) got[seq[k]]++;
    total       = wt[0] + wt[1];
    rounds_over = (n + total - 1) / total + 1;
    rounds_in   = (n / total > 0) ? n / total - 1 : 0;
    $display("MEASURED %0d of %0d packets for weight %0d (%0.1f%%) after the first %0d, while both were backlogged; bounds %0d to %0d",
             got[0], n, wt[0], n > 0 ? 100.0 * got[0] / n : 0.0, first, wt[0] * rounds_in,
             n < wt[0] * rounds_over ? n : wt[0] * rounds_over);
    hrm_tb_log::info($sformatf("wire order, a of weight %0d, b of weight %0d: %s", wt[0], wt[1], order));
    if (n < total) begin
      hrm_tb_log::error($sformatf("%0d packets left after the first %0d while both connections were backlogged, fewer than one round, the case proves nothing",
                                  n, first));
    end
    for (int unsigned c = 0; c < 2; c++) begin
      if (got[c] > wt[c] * rounds_over || got[c] < wt[c] * rounds_in) begin
        hrm_tb_log::error($sformatf("connection %s of weight %0d sent %0d of %0d packets while both were backlogged, expected %0d to %0d",
                                    c ? "b" : "a", wt[c], got[c], n, wt[c] * rounds_in, wt[c] * rounds_over));
      end
    end
  endtask

endclass
