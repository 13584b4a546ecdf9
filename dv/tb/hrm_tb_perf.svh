// =============================================================================
// hrm_tb_perf.svh : measurement cases
// =============================================================================

class hrm_tb_perf extends hrm_tb_env;

  function new(virtual hrm_tb_if a, virtual hrm_tb_if b);
    super.new(a, b);
  endfunction

  // ===========================================================================
  // Packets written by the testbench
  // ===========================================================================

  function hrm_tb_pkt blank(int unsigned src, int unsigned bytes);
    hrm_tb_pkt pk = new();
    pk.src      = src;
    pk.injected = 1'b1;
    for (int unsigned b = 0; b < bytes; b++) pk.b.push_back(0);
    return pk;
  endfunction

  function void put(hrm_tb_pkt pk, int unsigned offset, int unsigned bytes, longint unsigned value);
    for (int unsigned b = 0; b < bytes; b++) pk.b[offset + b] = 8'(value >> (8 * (bytes - 1 - b)));
  endfunction

  function void put_cid(hrm_tb_pkt pk, hrm_tb_pair p, int unsigned dst);
    put(pk, 0, 1, p.gen[dst]);
    put(pk, 1, 3, p.conn[dst]);
  endfunction

  // ===========================================================================
  // Waits
  // ===========================================================================

  // Returns at the count, or when deliveries stop for 50,000 cycles
  task wait_delivered(int unsigned count);
    int unsigned last = model.delivered[1];
    int unsigned still = 0;
    while (model.delivered[1] < count && still < 50000) begin
      @(posedge vif[0].clk);
      still = (model.delivered[1] == last) ? still + 1 : 0;
      last  = model.delivered[1];
    end
  endtask

  // Returns at the count of completions at end e, or when they stop for a while
  task wait_cpl(int unsigned e, int unsigned count, int unsigned limit = 50000);
    int unsigned last = model.cpl_count[e];
    int unsigned still = 0;
    while (model.cpl_count[e] < count && still < limit) begin
      @(posedge vif[0].clk);
      still = (model.cpl_count[e] == last) ? still + 1 : 0;
      last  = model.cpl_count[e];
    end
  endtask

  function real gbps(longint unsigned bytes, longint unsigned cycles);
    if (cycles == 0) return 0.0;
    return real'(bytes) * 8.0 * 1000.0 / (real'(cycles) * hrm_tb_base_pkg::CLK_PS);
  endfunction

  // ===========================================================================
  // Goodput with 4 KB pushes
  // ===========================================================================

  task t_perf_tput();
    int unsigned per_conn = hrm_tb_knob::get("TXNS_PER_CONN", 4);
    int unsigned total;
    longint unsigned t0, t1, b0, b1;
    real rate, target;
    bring_up();
    make_pairs(conns);
    setup_all();
    for (int unsigned r = 0; r < per_conn; r++) begin
      foreach (pairs[k]) ini[0].plan_one(pairs[k], 1'b0, hrm_tb_knob::get("LEN", 4096));
    end
    total = per_conn * pairs.size();
    wait_delivered(total / 10);
    t0 = vif[0].cycle;
    b0 = model.goodput_bytes[1];
    wait_delivered(total * 9 / 10);
    t1 = vif[0].cycle;
    b1 = model.goodput_bytes[1];
    if (model.delivered[1] < total * 9 / 10) begin
      hrm_tb_log::error($sformatf("deliveries stalled at %0d of %0d pushes", model.delivered[1],
                                  total));
    end
    rate   = gbps(b1 - b0, t1 - t0);
    target = 0.95 * hrm_tb_base_pkg::LINE_GBPS;
    $display("MEASURED goodput %0.1f Gb/s over %0d cycles, target %0.1f Gb/s (%0d connections, %0d pushes)",
             rate, t1 - t0, target, pairs.size(), total);
    if (rate < target) begin
      hrm_tb_log::error($sformatf("goodput %0.1f Gb/s below the target %0.1f Gb/s", rate, target));
    end
    if (model.delivered[1] < total * 9 / 10) return;
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Goodput with short pushes and pulls, reported with its limit
  // ===========================================================================

  task t_perf_tput_mix();
    int unsigned per_conn = hrm_tb_knob::get("TXNS_PER_CONN", 4);
    int unsigned len      = hrm_tb_knob::get("LEN", 256);
    int unsigned total;
    longint unsigned t0, t1, push_start, pull_start, wire0[2], pkts0[2], cycles, open_sum;
    longint unsigned probe0[2][TXW_NUM];
    real push_rate, pull_rate, occupancy[2], pkt_rate[2], line_b, ack_to_cpl, ring_wait[2], tmr_wait[2];
    int unsigned acked_pushes;
    string limit;
    bring_up();
    make_pairs(conns);
    setup_all();
    for (int unsigned r = 0; r < per_conn; r++) begin
      foreach (pairs[k]) ini[0].plan_one(pairs[k], chance(ini[0].pull_pct), len);
    end
    total = per_conn * pairs.size();
    wait_cpl(0, total / 10);
    t0    = vif[0].cycle;
    push_start = model.goodput_bytes[1];
    pull_start = model.pull_bytes[0];
    for (int unsigned e = 0; e < 2; e++) begin
      wire0[e]  = net[e].bytes_sent;
      pkts0[e]  = net[e].pkts_sent;
      probe0[e] = hrm_tb_probe::tx_wait[e];
    end

    // open transactions summed over the interval, for the average in flight
    open_sum = 0;
    begin
      int unsigned last = model.cpl_count[0];
      int unsigned still = 0;
      while (model.cpl_count[0] < total * 9 / 10 && still < 50000) begin
        @(posedge vif[0].clk);
        open_sum += model.outstanding;
        still = (model.cpl_count[0] == last) ? still + 1 : 0;
        last  = model.cpl_count[0];
      end
    end
    t1 = vif[0].cycle;
    cycles = t1 - t0;
    if (model.cpl_count[0] < total * 9 / 10) begin
      hrm_tb_log::error($sformatf("completions stalled at %0d of %0d", model.cpl_count[0], total));
    end

    // the link in each direction against its line rate and the header rate
    line_b = real'(hrm_tb_base_pkg::LINE_MB_PER_CYCLE) / 1000.0;
    for (int unsigned e = 0; e < 2; e++) begin
      occupancy[e] = (cycles > 0) ? real'(net[e].bytes_sent - wire0[e]) / (real'(cycles) * line_b) : 0.0;
      pkt_rate[e]  = (cycles > 0) ? real'(net[e].pkts_sent - pkts0[e]) / real'(cycles) : 0.0;
    end
    // cycles from the ACK of a push to its completion record
    ack_to_cpl   = 0.0;
    acked_pushes = 0;
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.is_pull || t.t_acked == 0 || t.t_cpl_shown < t0 || t.t_cpl_shown > t1) continue;
      ack_to_cpl += real'(t.t_cpl_shown - t.t_acked);
      acked_pushes++;
    end
    if (acked_pushes > 0) ack_to_cpl = ack_to_cpl / real'(acked_pushes);
    // Connections waiting on the scheduler's ring, and timer commands waiting
    // for the wheel's issue slot, as the transmit probe counts them
    for (int unsigned e = 0; e < 2; e++) begin
      ring_wait[e] = 0.0;
      tmr_wait[e]  = 0.0;
      if (cycles == 0) continue;
      ring_wait[e] = real'(hrm_tb_probe::tx_wait[e][TXW_RING_NO_PICK] - probe0[e][TXW_RING_NO_PICK] +
                           hrm_tb_probe::tx_wait[e][TXW_RING_NO_SLOT] - probe0[e][TXW_RING_NO_SLOT]) /
                     real'(cycles);
      tmr_wait[e]  = real'(hrm_tb_probe::tx_wait[e][TXW_TMR_CMD_WAIT] - probe0[e][TXW_TMR_CMD_WAIT]) /
                     real'(cycles);
    end
    push_rate = gbps(model.goodput_bytes[1] - push_start, cycles);
    pull_rate = gbps(model.pull_bytes[0] - pull_start, cycles);
    if (occupancy[0] >= 0.9 || occupancy[1] >= 0.9) begin
      limit = $sformatf("the line rate of the %s link, with a 64-byte header on every %0d-byte payload",
                        occupancy[0] >= occupancy[1] ? "A to B" : "B to A", len);
    end else if (pkt_rate[0] >= 0.45 || pkt_rate[1] >= 0.45) begin
      limit = "the header rate of one packet every two cycles";
    end else if (ack_to_cpl > 1000.0) begin
      limit = $sformatf("the acknowledgment path, a push completes %0.0f cycles after its ACK on average",
                        ack_to_cpl);
    end else if (real'(open_sum) >= 0.75 * real'(cycles) * (hrm_tb_base_pkg::POOL - hrm_tb_base_pkg::POOL / 8)) begin
      limit = $sformatf("the descriptor pool, %0.0f transactions open on average of %0d descriptors above the reserve",
                        real'(open_sum) / real'(cycles), hrm_tb_base_pkg::POOL - hrm_tb_base_pkg::POOL / 8);
    end else if (ring_wait[0] >= 0.25 || ring_wait[1] >= 0.25) begin
      limit = $sformatf("the transmit scheduler, whose ring waits for a pick or a command slot in %0.0f%% of the cycles at A and %0.0f%% at B",
                        100.0 * ring_wait[0], 100.0 * ring_wait[1]);
    end else if (tmr_wait[0] >= 0.25 || tmr_wait[1] >= 0.25) begin
      limit = $sformatf("the timer manager, whose command port waits in %0.0f%% of the cycles at A and %0.0f%% at B",
                        100.0 * tmr_wait[0], 100.0 * tmr_wait[1]);
    end else if (axi[0].max_bursts >= hrm_tb_base_pkg::READ_BURSTS ||
                 axi[1].max_bursts >= hrm_tb_base_pkg::READ_BURSTS) begin
      limit = $sformatf("the host reads, %0d bursts outstanding over a read latency of %0d to %0d cycles",
                        hrm_tb_base_pkg::READ_BURSTS, axi[0].lat_min, axi[0].lat_max);
    end else begin
      limit = $sformatf({"none seen at the ports (links, header rate, acknowledgment path, pool, transmit scheduler, timer manager, host reads), %0.0f ",
                         "transactions open on average, read latency %0d to %0d cycles, %0d read bursts at most, ",
                         "completion %0.0f cycles after the ACK"},
                        cycles > 0 ? real'(open_sum) / real'(cycles) : 0.0, axi[0].lat_min, axi[0].lat_max,
                        axi[0].max_bursts, ack_to_cpl);
    end
    $display("MEASURED goodput %0.1f Gb/s (push %0.1f, pull %0.1f) of %0d Gb/s per direction with %0d-byte payloads, no target (%0d connections, %0d transactions)",
             push_rate + pull_rate, push_rate, pull_rate, hrm_tb_base_pkg::LINE_GBPS, len, pairs.size(),
             total);
    $display("MEASURED links A to B %0.1f%% and B to A %0.1f%% busy, %0.3f and %0.3f packets per cycle, limit: %s",
             100.0 * occupancy[0], 100.0 * occupancy[1], pkt_rate[0], pkt_rate[1], limit);
    for (int unsigned e = 0; e < 2; e++) begin
      $display("PROBE end %s", e == 0 ? "A" : "B");
      hrm_tb_probe::tx_report(e, probe0[e], net[e].pkts_sent - pkts0[e], cycles);
    end
    if (model.cpl_count[0] < total * 9 / 10) return;
    wait_done();
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Transmit packet rate with short pushes
  // ===========================================================================

  // Pushes of one length to uniformly random connections, offered faster
  // than they can leave. The rate counts A's packets between the first and
  // the last eighth of the phase.
  task txrate_phase(int unsigned len, int unsigned npkt);
    longint unsigned base = net[0].pkts_sent;
    int unsigned     warm = npkt / 8;
    int unsigned     size = 64 + len;
    int unsigned     beats = (size + hrm_tb_base_pkg::BEAT_B - 1) / hrm_tb_base_pkg::BEAT_B;
    longint unsigned t0, t1, n0, n1, last;
    longint unsigned probe0[TXW_NUM];
    int unsigned     still;
    real             rate, target, line_rate;

    for (int unsigned k = 0; k < npkt; k++) begin
      ini[0].plan_one(pairs[rnd(0, pairs.size() - 1)], 1'b0, len);
    end

    still = 0;
    last  = base;
    while (net[0].pkts_sent - base < warm && still < 20000) begin
      @(posedge vif[0].clk);
      still = (net[0].pkts_sent == last) ? still + 1 : 0;
      last  = net[0].pkts_sent;
    end
    t0 = vif[0].cycle;
    n0 = net[0].pkts_sent;
    probe0 = hrm_tb_probe::tx_wait[0];
    while (net[0].pkts_sent - base < npkt - warm && still < 20000) begin
      @(posedge vif[0].clk);
      still = (net[0].pkts_sent == last) ? still + 1 : 0;
      last  = net[0].pkts_sent;
    end
    t1 = vif[0].cycle;
    n1 = net[0].pkts_sent;
    if (n1 - base < npkt - warm) begin
      hrm_tb_log::error($sformatf("%0d-byte pushes: A sent %0d of %0d packets", len, n1 - base,
                                  npkt));
      return;
    end

    // One packet every two cycles, or the line rate where the packet takes
    // longer on the wire (the small build's 100 Gb/s is 23.45 bytes a cycle)
    rate      = (t1 > t0) ? real'(n1 - n0) / real'(t1 - t0) : 0.0;
    line_rate = real'(hrm_tb_base_pkg::LINE_MB_PER_CYCLE) / 1000.0 / real'(size);
    target    = (line_rate < 0.5) ? line_rate : 0.5;
    $display("MEASURED transmit rate %0.3f packets per cycle with %0d-byte pushes (%0d beats) over %0d packets, target %0.3f, read latency %0d to %0d cycles, %0d read bursts at most",
             rate, len, beats, n1 - n0, target, axi[0].lat_min, axi[0].lat_max, axi[0].max_bursts);
    hrm_tb_probe::tx_report(0, probe0, n1 - n0, t1 - t0);
    if (rate < target - 0.0005) begin
      hrm_tb_log::error($sformatf("transmit rate %0.3f packets per cycle below %0.3f with %0d-byte pushes",
                                  rate, target, len));
    end
    wait_done();
  endtask

  task t_perf_txrate();
    int unsigned npkt = hrm_tb_knob::get("PKTS", 4 * conns);
    bring_up();
    make_pairs(conns);
    setup_all();
    txrate_phase(0, npkt);
    txrate_phase(64, npkt);
    quiesce();
    phase_checks(1'b1);
  endtask

  // ===========================================================================
  // Header rate per packet class
  // ===========================================================================

  // Pushes and pull requests arrive at B as A would send them. For pull data
  // and acknowledgments B first issues its own pulls or pushes, which are
  // captured on the way to a silent A and then answered at header rate.
  task t_perf_hdr();
    string       cls = hrm_tb_knob::get_str("PKT_CLASS", "push");
    int unsigned npkt = hrm_tb_knob::get("PKTS", 4 * conns);
    int unsigned warm = npkt / 16;
    int unsigned count[int unsigned];
    bit          from_b;
    int unsigned size, beats, got;
    real         rate, target;
    longint unsigned span;
    hrm_tb_pkt   todo[int unsigned][$];
    int unsigned ids[$];

    from_b = (cls == "pdata" || cls == "back" || cls == "eack");
    bring_up();
    make_pairs(conns);
    setup_end(1);
    mon.enabled = 1'b0;
    net[0].inject_mode = 1'b1;
    net[1].sink_only   = 1'b1;
    net[1].keep        = 1'b1;

    if (from_b) begin
      ini[1].active.delete();
      foreach (pairs[k]) ini[1].active.push_back(pairs[k]);
      for (int unsigned k = 0; k < npkt; k++) begin
        hrm_tb_pair p;
        do p = pairs[rnd(0, pairs.size() - 1)];
        while (count.exists(p.id) && count[p.id] + 1 >= (cls == "pdata" ? p.req_win : p.data_win));
        count[p.id] = count.exists(p.id) ? count[p.id] + 1 : 1;
        ini[1].plan_one(p, cls == "pdata", 0);
      end
      begin
        int unsigned still = 0;
        int unsigned last = 0;
        while (net[1].pkts_sent < npkt && still < 20000) begin
          @(posedge vif[0].clk);
          still = (net[1].pkts_sent == last) ? still + 1 : 0;
          last  = net[1].pkts_sent;
        end
      end
      if (net[1].pkts_sent != npkt) begin
        hrm_tb_log::error($sformatf("B sent %0d packets, %0d to be answered", net[1].pkts_sent,
                                    npkt));
        return;
      end

      // the injector plays the peer, so every transaction of B is accepted
      foreach (model.all[k]) begin
        if (model.all[k].ini_end != 1 || model.all[k].bad) continue;
        model.all[k].final_rsp = hrm_pkg::TRSP_ACCEPT;
        model.all[k].answered  = 1'b1;
        model.all[k].rsp_len   = 0;
      end
      foreach (net[1].kept[k]) begin
        hrm_tb_pkt  sent = net[1].kept[k];
        hrm_tb_pair p;
        hrm_tb_pkt  pk;
        if (!sent.is_data_pkt()) continue;
        p = model.pairs[model.pair_of[0][sent.dst_index()]];
        if (!todo.exists(p.id)) ids.push_back(p.id);
        if (cls == "pdata") begin
          pk = blank(0, 64);
          put_cid(pk, p, 1);
          pk.b[4] = 8'h03;
          pk.b[5] = {sent.f_ordered(), 3'b0, 2'd2, 2'b0};
          put(pk, 9, 3, seq_add(p.tx_pdata_psn[0], todo[p.id].size()));
          put(pk, 13, 3, sent.rsn());
          put(pk, 24, 4, sent.handle());
          for (int unsigned b = 32; b < 48; b++) pk.b[b] = sent.b[b];
          put(pk, 48, 4, k % hrm_tb_base_pkg::POOL);
        end else begin
          pk = blank(0, cls == "eack" ? 96 : 32);
          put_cid(pk, p, 1);
          pk.b[4] = (cls == "eack") ? 8'h06 : 8'h05;
          put(pk, 6, 3, p.tx_pdata_psn[1]);
          put(pk, 9, 3, seq_add(sent.psn(), 1));
          put(pk, 13, 3, p.tx_req_psn[1]);
          put(pk, 16, 8, sent.t1());
          put(pk, 25, 3, sent.psn());
        end
        todo[p.id].push_back(pk);
      end
    end else begin
      for (int unsigned k = 0; k < npkt; k++) begin
        hrm_tb_pair p;
        hrm_tb_pkt  pk;
        hrm_tb_txn  t;
        int unsigned n, rsn;
        bit pull = (cls == "pullreq");
        bit [127:0] hdr = {$urandom, $urandom, $urandom, $urandom};
        do p = pairs[rnd(0, pairs.size() - 1)];
        while (count.exists(p.id) && count[p.id] + 1 >= (pull ? p.req_win : p.data_win));
        n   = count.exists(p.id) ? count[p.id] : 0;
        count[p.id] = n + 1;
        rsn = seq_add(p.tx_rsn[0], n);
        pk  = blank(0, 64);
        put_cid(pk, p, 1);
        pk.b[4] = pull ? 8'h02 : 8'h01;
        pk.b[5] = {p.ordered, 3'b0, pull ? 2'd1 : 2'd0, 2'b0};
        put(pk, 9, 3, seq_add(pull ? p.tx_req_psn[0] : p.tx_data_psn[0], n));
        put(pk, 13, 3, rsn);
        put(pk, 26, 2, k % hrm_tb_base_pkg::POOL);
        for (int unsigned b = 0; b < 16; b++) pk.b[32 + b] = hdr >> (120 - 8 * b);
        put(pk, 50, 2, k % hrm_tb_base_pkg::POOL);
        t = model.on_inject(0, p, 32'h8000_0000 | k, hdr, rsn);
        t.is_pull = pull;
        if (!todo.exists(p.id)) ids.push_back(p.id);
        todo[p.id].push_back(pk);
      end
    end

    // uniformly random connections, each connection's packets in PSN order
    while (ids.size() > 0) begin
      int unsigned j = rnd(0, ids.size() - 1);
      hrm_tb_pkt pk = todo[ids[j]].pop_front();
      for (int unsigned b = 0; b < 8; b++) begin
        if (pk.b[4] inside {8'h01, 8'h02, 8'h03}) pk.b[16 + b] = vif[0].ts >> (56 - 8 * b);
      end
      net[0].inject.push_back(pk);
      if (todo[ids[j]].size() == 0) ids.delete(j);
    end
    size  = net[0].inject[0].b.size();
    beats = (size + hrm_tb_base_pkg::BEAT_B - 1) / hrm_tb_base_pkg::BEAT_B;

    // the injector never resends, so a refused packet is never delivered or answered
    while (net[0].rx_first_beats.size() < npkt) @(posedge vif[0].clk);
    begin
      int unsigned last = 0;
      int unsigned still = 0;
      do begin
        @(posedge vif[0].clk);
        got = (cls == "push") ? tgt[1].answered : (cls == "pullreq") ? model.delivered[1] :
              model.cpl_count[1];
        still = (got == last) ? still + 1 : 0;
        last  = got;
      end while (got < npkt && still < 20000);
    end
    if (got < npkt) begin
      int unsigned kinds[int unsigned];
      foreach (net[1].kept[k]) begin
        if (net[1].kept[k].ptype() == 8'h07) begin
          int unsigned kind = net[1].kept[k].kind();
          kinds[kind] = kinds.exists(kind) ? kinds[kind] + 1 : 1;
        end
      end
      hrm_tb_log::error($sformatf("%0d of %0d %s packets at header rate never took effect (%0d NACKs sent)",
                                  npkt - got, npkt, cls, mon.nack_tx[1]));
      foreach (kinds[kind]) hrm_tb_log::info($sformatf("%0d NACKs of kind %0d", kinds[kind], kind));
    end

    span   = net[0].rx_first_beats[npkt - warm - 1] - net[0].rx_first_beats[warm];
    rate   = real'(npkt - 2 * warm - 1) / real'(span);
    target = (beats > 2) ? 1.0 / real'(beats) : 0.5;
    $display("MEASURED header rate %0.3f %s packets per cycle over %0d packets of %0d bytes, target %0.3f",
             rate, cls, npkt - 2 * warm, size, target);
    if (rate < target - 0.0005) begin
      hrm_tb_log::error($sformatf("header rate %0.3f packets per cycle below %0.3f", rate, target));
    end
    foreach (model.all[k]) begin
      hrm_tb_txn t = model.all[k];
      if (t.no_cpl && t.deliveries > 1) begin
        hrm_tb_log::error($sformatf("injected rsn %06h delivered %0d times", t.rsn, t.deliveries));
      end
      if (from_b && t.ini_end == 1 && t.done && t.status != hrm_pkg::CPL_OK) begin
        hrm_tb_log::error($sformatf("%s completed with status %0d", t.name(), t.status));
      end
    end
    if (cls inside {"push", "back", "eack"}) begin
      repeat (2000) @(posedge vif[0].clk);
      check_free(1);
    end
  endtask

  // ===========================================================================
  // Rate-update latency
  // ===========================================================================

  // ACK bound at B, and at A the time from each ACK's last beat to the next
  // write of A's connection into the scheduler's parameter RAM. With
  // RELEASE_MIN set, only ACKs that release at least that many descriptors
  // are timed.
  task t_perf_rue();
    hrm_tb_pair p;
    longint unsigned t_accept, t_intake, stall;
    longint unsigned ack_lat, rue_lat, rue_max;
    int unsigned acks, matched, next_write, over;
    int unsigned release_min = hrm_tb_knob::get("RELEASE_MIN", 0);
    int unsigned release_max;
    longint unsigned first_lat;
    bring_up();
    make_pairs(1);
    setup_all();
    p = pairs[0];
    repeat (2000) @(posedge vif[0].clk);
    mon.watch_on[0]    = 1'b1;
    mon.watch_label[0] = p.flow_label[0];
    hrm_tb_probe::prm_cycle[0].delete();
    hrm_tb_probe::prm_conn[0].delete();

    // one push, then a steady stream of empty pushes that picks up the new label
    ini[0].plan_one(p, 1'b0, 0);
    while (ini[0].accepted == 0) @(posedge vif[0].clk);
    t_intake = vif[0].cycle;
    while (mon.tx_pkts[0] == 0) @(posedge vif[0].clk);
    $display("MEASURED push intake to first TX beat %0d cycles on an idle connection (for reference)",
             vif[0].cycle - t_intake);
    if (release_min == 0) begin
      while (tgt[1].answered == 0) @(posedge vif[1].clk);
      t_accept = model.all[0].t_answer;
    end
    ini[0].plan(hrm_tb_knob::get("TXNS", 400));
    if (release_min == 0) begin
      stall = 0;
      while (mon.ack_tx_first[1].size() == 0) begin
        @(posedge vif[1].clk);
        if (!vif[1].tx_tready) stall++;
      end
      ack_lat = mon.ack_tx_first[1][0] - t_accept - stall;
      $display("MEASURED ACK first beat %0d cycles after the acceptance, target 16", ack_lat);
      if (ack_lat > 16) hrm_tb_log::error($sformatf("ACK after %0d cycles, bound 16", ack_lat));
    end

    wait_done();
    quiesce();
    model.final_check();

    // every ACK A received is followed by a result within 100 cycles
    acks        = 0;
    matched     = 0;
    rue_max     = 0;
    next_write  = 0;
    over        = 0;
    first_lat   = 0;
    release_max = 0;
    for (int k = 0; k < mon.ack_rx_last[0].size(); k++) begin
      longint unsigned t_ack = mon.ack_rx_last[0][k];
      if (mon.ack_rx_adv[0][k] > release_max) release_max = mon.ack_rx_adv[0][k];
      if (mon.ack_rx_adv[0][k] < release_min) continue;
      acks++;
      while (next_write < hrm_tb_probe::prm_cycle[0].size() &&
             (hrm_tb_probe::prm_cycle[0][next_write] <= t_ack ||
              hrm_tb_probe::prm_conn[0][next_write] != p.conn[0])) begin
        next_write++;
      end
      if (next_write >= hrm_tb_probe::prm_cycle[0].size()) begin
        hrm_tb_log::error($sformatf("no rate-update result after the ACK at cycle %0d", t_ack));
        break;
      end
      rue_lat = hrm_tb_probe::prm_cycle[0][next_write] - t_ack;
      if (rue_lat > rue_max) rue_max = rue_lat;
      if (rue_lat > 100) over++;
      if (matched == 0) first_lat = rue_lat;
      matched++;
    end
    if (release_min > 0) begin
      $display("MEASURED rate update written %0d cycles at most after the last beat of an ACK releasing %0d or more descriptors, over %0d such ACKs (largest release %0d), target 100",
               rue_max, release_min, matched, release_max);
    end else begin
      $display("MEASURED rate update written %0d cycles at most after an ACK's last beat over %0d ACKs (%0d over 100, first %0d), target 100",
               rue_max, matched, over, first_lat);
    end
    if (acks == 0) begin
      hrm_tb_log::error($sformatf("no ACK releasing %0d or more descriptors reached A (largest %0d)",
                                  release_min, release_max));
    end
    if (rue_max > 100) hrm_tb_log::error($sformatf("rate update after %0d cycles, bound 100", rue_max));
    if (release_min > 0) return;
    if (mon.label_change_at[0] == 0) begin
      hrm_tb_log::error("no repath seen after congested rounds");
    end else if (mon.label_new[0] != label_step(p.flow_label[0])) begin
      hrm_tb_log::error($sformatf("flow label %h after repath, expected %h", mon.label_new[0],
                                  label_step(p.flow_label[0])));
    end
  endtask

  // ===========================================================================
  // Loss recovery
  // ===========================================================================

  function longint unsigned delivered_both();
    return longint'(model.delivered[0]) + longint'(model.delivered[1]);
  endfunction

  function longint unsigned losses();
    return net[0].dropped + net[1].dropped;
  endfunction

  // Pushes of LEN bytes from both ends on every pair, with independent random
  // drop in both directions. The plans are topped up every cycle, so that no
  // connection runs dry. The feed stops once the links have dropped
  // min_losses packets, or without a minimum once count pushes have been
  // delivered after the warm-up. Goodput is the average of both directions
  // from the end of the warm-up to the end of the feed.
  task loss_run(int unsigned drop_ppm, int unsigned min_losses, int unsigned count, output real rate);
    int unsigned len = hrm_tb_knob::get("LEN", 1024);
    longint unsigned warm = hrm_tb_knob::get("WARM_PUSHES", 8) * 2 * pairs.size();
    longint unsigned base = delivered_both();
    longint unsigned drops0 = losses();
    longint unsigned t0 = 0;
    longint unsigned b0 = 0;
    longint unsigned last = base;
    longint unsigned still = 0;
    bit measuring = 1'b0;
    bit done = 1'b0;
    net[0].drop_ppm = drop_ppm;
    net[1].drop_ppm = drop_ppm;
    rate = 0.0;

    // feed
    while (!done) begin
      @(posedge vif[0].clk);
      for (int unsigned e = 0; e < 2; e++) begin
        if (ini[e].push_plan.size() < pairs.size()) begin
          foreach (pairs[k]) ini[e].plan_one(pairs[k], 1'b0, len);
        end
      end
      if (!measuring && delivered_both() >= base + warm) begin
        measuring = 1'b1;
        t0        = vif[0].cycle;
        b0        = model.goodput_bytes[0] + model.goodput_bytes[1];
      end
      if (measuring) begin
        done = (min_losses > 0) ? (losses() - drops0 >= min_losses) :
                                  (delivered_both() >= base + warm + count);
      end
      still = (delivered_both() == last) ? still + 1 : 0;
      last  = delivered_both();
      if (still >= 50000) begin
        hrm_tb_log::error($sformatf("deliveries stalled after %0d pushes with %0d ppm drop",
                                    delivered_both() - base, drop_ppm));
        return;
      end
    end
    rate = gbps(model.goodput_bytes[0] + model.goodput_bytes[1] - b0, vif[0].cycle - t0) / 2.0;

    // drain, still with drop
    wait_done();
    net[0].drop_ppm = 0;
    net[1].drop_ppm = 0;
    quiesce();
  endtask

  // Lost data and request packets whose PSN was first sent again more than
  // REG_RTO_MIN after the lost copy. With REG_TLP and REG_REORDER well below
  // REG_RTO_MIN, probes and loss detection act sooner, so these point at the RTO.
  task early_resends(string kind);
    longint unsigned rto_cycles = ns_to_cycles(hrm_tb_knob::get("REG_RTO_MIN", 20000));
    int unsigned total = 0;
    int unsigned late = 0;
    int unsigned never = 0;
    for (int unsigned e = 0; e < 2; e++) begin
      foreach (net[e].lost[k]) begin
        hrm_tb_pkt pk = net[e].lost[k];
        hrm_tb_pair p;
        longint unsigned sk;
        bit again = 1'b0;
        if (!model.pair_of[1 - e].exists(pk.dst_index())) continue;
        p  = model.pairs[model.pair_of[1 - e][pk.dst_index()]];
        sk = mon.key(e, p, pk.win(), pk.psn());
        total++;
        if (mon.sent.exists(sk)) begin
          foreach (mon.sent[sk][j]) begin
            if (!again && mon.sent[sk][j].t_first > pk.t_last) begin
              again = 1'b1;
              if (mon.sent[sk][j].t_first - pk.t_first > rto_cycles) late++;
            end
          end
        end
        if (!again) never++;
      end
    end
    hrm_tb_log::info($sformatf("%s: %0d lost data and request packets, %0d of them first sent again more than REG_RTO_MIN after the lost copy, %0d never sent again",
                               kind, total, late, never));
  endtask

  // Arrival cycles of the ACKs and NACKs at each end, per connection of
  // that end, taken from the first beat on the receive port
  longint unsigned ctrl_at[2][int unsigned][$];

  task watch_ctrl(int unsigned e);
    bit first = 1'b1;
    int unsigned conn;
    forever begin
      @(posedge vif[e].clk);
      if (vif[e].rx_tvalid && vif[e].rx_tready) begin
        conn = {vif[e].rx_tdata[15:8], vif[e].rx_tdata[23:16], vif[e].rx_tdata[31:24]};
        if (first && vif[e].rx_tdata[39:32] inside {8'h05, 8'h06, 8'h07}) begin
          ctrl_at[e][conn].push_back(vif[e].cycle);
        end
        first = vif[e].rx_tlast;
      end
    end
  endtask

  // Latest arrival in a list in time order at or before cycle t, or 0
  function longint unsigned ctrl_before(longint unsigned at[$], longint unsigned t);
    int lo = 0;
    int hi = at.size() - 1;
    longint unsigned found = 0;
    while (lo <= hi) begin
      int mid = (lo + hi) / 2;
      if (at[mid] <= t) begin
        found = at[mid];
        lo    = mid + 1;
      end else begin
        hi = mid - 1;
      end
    end
    return found;
  endfunction

  // RTO expiries as the links saw them. A copy of a data or request packet
  // was sent by an RTO when it left more than (REG_TLP + REG_RTO_MIN) / 2
  // after the copy before it and more than REG_RTO_MIN / 2 after the last
  // ACK or NACK of its connection reached the sender. A probe follows the
  // newest send by REG_TLP, and loss detection and a NACK_OOS resend follow
  // the ACK or NACK that caused them within a round trip and REG_REORDER.
  // Such copies of one connection less than REG_TLP apart are one expiry.
  function int unsigned timeouts_seen(longint unsigned from);
    longint unsigned gap = ns_to_cycles((hrm_tb_knob::get("REG_TLP", 10000) +
                                         hrm_tb_knob::get("REG_RTO_MIN", 20000)) / 2);
    longint unsigned quiet = ns_to_cycles(hrm_tb_knob::get("REG_RTO_MIN", 20000) / 2);
    longint unsigned apart = ns_to_cycles(hrm_tb_knob::get("REG_TLP", 10000));
    longint unsigned at[longint unsigned][$];
    int unsigned count = 0;
    foreach (mon.sent[k]) begin
      for (int j = 1; j < mon.sent[k].size(); j++) begin
        longint unsigned t = mon.sent[k][j].t_first;
        int unsigned s = k >> 63;
        hrm_tb_pair p;
        int unsigned conn;
        int unsigned id;
        if (t < from || t - mon.sent[k][j - 1].t_first <= gap) continue;

        // A queue indexed by the masked key itself reads null in Verilator
        // 5.052 once the epoch bits of the key are set, so the index is taken
        // into a variable first
        id   = (k >> 27) & 23'h7F_FFFF;
        p    = model.pairs[id];
        conn = p.conn[s];
        if (ctrl_at[s].exists(conn) && t - ctrl_before(ctrl_at[s][conn], t) <= quiet) continue;
        at[k >> 27].push_back(t);
      end
    end
    foreach (at[c]) begin
      at[c].sort();
      foreach (at[c][j]) begin
        if (j == 0 || at[c][j] - at[c][j - 1] >= apart) count++;
      end
    end
    return count;
  endfunction

  // The lossless reference runs CLEAN_PUSHES per pair and end after the
  // warm-up, the lossy run until LOSS_COUNT packets were dropped
  task t_perf_loss();
    int unsigned drop_ppm = hrm_tb_knob::get("LOSS_PPM", 10000);
    int unsigned min_losses = hrm_tb_knob::get("LOSS_COUNT", 1000);
    int unsigned clean_count = hrm_tb_knob::get("CLEAN_PUSHES", 16) * 2 * conns;
    bring_up();
    make_pairs(conns);
    foreach (pairs[k]) pairs[k].ordered = 1'b0;
    setup_all();
    fork
      watch_ctrl(0);
      watch_ctrl(1);
    join_none
    for (int unsigned ordered = 0; ordered < 2; ordered++) begin
      real clean, lossy, share;
      longint unsigned rto0[2], rto1[2], drops0, drops, from;
      longint unsigned sent0[2][hrm_tb_net::NUM_CLASSES], lost0[2][hrm_tb_net::NUM_CLASSES];
      int unsigned seen, counted;
      string kind = ordered ? "ordered" : "unordered";
      if (ordered) begin
        fork
          teardown_end(0, pairs.size());
          teardown_end(1, pairs.size());
        join
        quiesce();
        foreach (pairs[k]) pairs[k].ordered = 1'b1;
        renew_pairs();
      end
      loss_run(0, 0, clean_count, clean);
      for (int unsigned e = 0; e < 2; e++) regs[e].read_stat(hrm_pkg::ST_RTO, rto0[e]);
      drops0 = losses();
      from   = vif[0].cycle;
      for (int unsigned c = 0; c < hrm_tb_net::NUM_CLASSES; c++) begin
        for (int unsigned e = 0; e < 2; e++) begin
          sent0[e][c] = net[e].class_sent[c];
          lost0[e][c] = net[e].class_dropped[c];
        end
      end
      for (int unsigned e = 0; e < 2; e++) begin
        net[e].lost.delete();
        net[e].keep_losses = 1'b1;
      end
      loss_run(drop_ppm, min_losses, 0, lossy);
      for (int unsigned e = 0; e < 2; e++) net[e].keep_losses = 1'b0;
      for (int unsigned e = 0; e < 2; e++) regs[e].read_stat(hrm_pkg::ST_RTO, rto1[e]);
      early_resends(kind);
      drops   = losses() - drops0;
      seen    = timeouts_seen(from);
      counted = rto1[0] + rto1[1] - rto0[0] - rto0[1];

      // losses by class, the evidence that every class sent was subject to the drop
      for (int unsigned c = 0; c < hrm_tb_net::NUM_CLASSES; c++) begin
        if (net[0].class_sent[c] == sent0[0][c] && net[1].class_sent[c] == sent0[1][c]) continue;
        hrm_tb_log::info($sformatf("%s: %-14s sent %0d and %0d, dropped %0d and %0d (A to B, B to A)",
                                   kind, hrm_tb_net::class_name(c), net[0].class_sent[c] - sent0[0][c],
                                   net[1].class_sent[c] - sent0[1][c],
                                   net[0].class_dropped[c] - lost0[0][c],
                                   net[1].class_dropped[c] - lost0[1][c]));
      end
      share = (drops > 0) ? 1.0 - real'(seen) / real'(drops) : 0.0;
      if (share < 0.0) share = 0.0;
      $display("MEASURED %s: %0d losses, %0d RTO expiries seen on the links (ST_RTO %0d), %0.1f%% recovered without an RTO, target 99%%",
               kind, drops, seen, counted, 100.0 * share);
      $display("MEASURED %s: goodput %0.1f Gb/s per direction with %0d ppm drop, %0.1f Gb/s without, %0.1f%%, target 90%%",
               kind, lossy, drop_ppm, clean, clean > 0.0 ? 100.0 * lossy / clean : 0.0);
      if (drops < min_losses) begin
        hrm_tb_log::error($sformatf("%s: %0d losses, fewer than the %0d the figure needs", kind,
                                    drops, min_losses));
      end
      if (counted > seen) begin
        hrm_tb_log::error($sformatf("%s: the links show %0d RTO expiries and ST_RTO counted %0d",
                                    kind, seen, counted));
      end
      if (share < 0.99) begin
        hrm_tb_log::error($sformatf("%s: %0.1f%% of losses recovered without an RTO, target 99%%",
                                    kind, 100.0 * share));
      end
      if (clean == 0.0 || lossy < 0.9 * clean) begin
        hrm_tb_log::error($sformatf("%s: goodput with loss %0.1f%% of the lossless run, target 90%%",
                                    kind, clean > 0.0 ? 100.0 * lossy / clean : 0.0));
      end
    end
    phase_checks(1'b1);
  endtask

endclass
