// =============================================================================
// hrm_tb_ulp.svh : initiator and target ULP models
// =============================================================================

// =============================================================================
// Initiator ULP
// =============================================================================

class hrm_tb_ini_ulp;
  typedef struct {
    hrm_pkg::ini_req_t req;
    bit                is_pull;
  } plan_t;

  virtual hrm_tb_if vif;
  int unsigned      end_id;
  hrm_tb_model      model;
  hrm_tb_hostmem    mem;
  hrm_tb_cov        cov;
  hrm_tb_pair       active[$];

  plan_t            push_plan[$];
  plan_t            pull_plan[$];
  int unsigned      tag_count;
  int unsigned      slot_count;
  int unsigned      offset_count;
  int unsigned      accepted;
  int unsigned      issue_gap;
  int unsigned      gap_min;

  // profile
  int unsigned      pull_pct;
  int unsigned      bad_pct;
  int unsigned      err_pct;
  int unsigned      len_mode;
  int unsigned      len_fixed;
  int unsigned      len_max;
  int unsigned      addr_mode;
  int unsigned      max_open_push;
  bit               cpl_hold;
  bit               pdata_hold;

  hrm_tb_ready_gen  cpl_gen;
  hrm_tb_ready_gen  pdata_gen;

  localparam longint unsigned PUSH_BASE = 64'h0000_4000_0000_0000;
  localparam longint unsigned ERR_BASE  = 64'h0000_0BAD_0000_0000;

  function new(virtual hrm_tb_if vif, int unsigned end_id, hrm_tb_model model,
               hrm_tb_hostmem mem, hrm_tb_cov cov);
    this.vif    = vif;
    this.end_id = end_id;
    this.model  = model;
    this.mem    = mem;
    this.cov    = cov;
    pull_pct    = hrm_tb_knob::get("PULL_PCT", 40);
    bad_pct     = hrm_tb_knob::get("BAD_PCT", 0);
    err_pct     = hrm_tb_knob::get("MEM_ERR_PCT", 0);
    len_mode    = hrm_tb_knob::get("LEN_MODE", 0);
    len_fixed   = hrm_tb_knob::get("LEN", 256);
    len_max     = hrm_tb_knob::get("LEN_MAX", hrm_tb_base_pkg::MAX_PAYLOAD);
    addr_mode   = hrm_tb_knob::get("ADDR_MODE", 0);
    issue_gap   = hrm_tb_knob::get("ISSUE_GAP", 4);
    gap_min     = hrm_tb_knob::get("ISSUE_GAP_MIN", 0);
    max_open_push = hrm_tb_knob::get("MAX_OPEN_PUSH", 0);
    cpl_gen     = new(hrm_tb_knob::get("CPL_READY_PCT", 100), hrm_tb_knob::get("CPL_READY_BURST", 8));
    pdata_gen   = new(hrm_tb_knob::get("PDATA_READY_PCT", 100),
                      hrm_tb_knob::get("PDATA_READY_BURST", 8));
    mem.err_lo  = ERR_BASE + (longint'(end_id) << 36);
    mem.err_hi  = mem.err_lo + (longint'(1) << 34);
  endfunction

  // ===========================================================================
  // Request generation
  // ===========================================================================

  function int unsigned pick_len();
    int unsigned edges[8];
    edges = '{0, 1, hrm_tb_base_pkg::BEAT_B - 1, hrm_tb_base_pkg::BEAT_B,
              hrm_tb_base_pkg::BEAT_B + 1, 4096 % (hrm_tb_base_pkg::MAX_PAYLOAD + 1),
              hrm_tb_base_pkg::MAX_PAYLOAD - 1, hrm_tb_base_pkg::MAX_PAYLOAD};
    case (len_mode)
      1: return len_fixed;
      2: return edges[tag_count % 8] > len_max ? len_max : edges[tag_count % 8];
      default: begin
        if (chance(25)) return edges[rnd(0, 7)] > len_max ? len_max : edges[rnd(0, 7)];
        return rnd(0, len_max);
      end
    endcase
  endfunction

  function int unsigned pick_offset(int unsigned len);
    int unsigned k = offset_count++;
    case (addr_mode)
      1: begin
        case (k % 3)
          0: return k % hrm_tb_base_pkg::BEAT_B;
          1: return 2048 + (k * 7) % hrm_tb_base_pkg::BEAT_B;
          default: return 4095 - (k % (2 * hrm_tb_base_pkg::BEAT_B));
        endcase
      end
      2: return 0;
      default: return rnd(0, 4095);
    endcase
  endfunction

  function longint unsigned alloc_push(int unsigned len);
    longint unsigned base;
    base = chance(err_pct) ? mem.err_lo : PUSH_BASE + (longint'(end_id) << 40);
    base = base + (longint'(slot_count++) << hrm_tb_hostmem::SLOT_SHIFT);
    mem.open(base, $sformatf("push buffer %0d", slot_count - 1));
    return base + pick_offset(len);
  endfunction

  function plan_t make(hrm_tb_pair p, bit is_pull, int unsigned len);
    plan_t pl;
    pl.is_pull     = is_pull;
    pl.req.conn    = p.conn[end_id];
    pl.req.gen     = p.gen[end_id];
    pl.req.tag     = {end_id[0], 31'(tag_count++)};
    pl.req.ulp_hdr = {$urandom, $urandom, $urandom, $urandom};
    pl.req.len     = len;
    pl.req.addr    = is_pull ? {$urandom, $urandom} : alloc_push(len);

    if (chance(bad_pct)) begin
      case (rnd(0, 2))
        0: pl.req.gen = p.gen[end_id] ^ 8'h5A;
        1: pl.req.len = hrm_tb_base_pkg::MAX_PAYLOAD + rnd(1, 64);
        default: pl.req.conn = closed_conn();
      endcase
    end
    return pl;
  endfunction

  function int unsigned closed_conn();
    for (int unsigned k = 0; k < 64; k++) begin
      int unsigned c = rnd(0, (1 << hrm_pkg::CONN_W) - 1);
      if (!model.pair_of[end_id].exists(c)) return c;
    end
    return (1 << hrm_pkg::CONN_W) - 1;
  endfunction

  function void plan(int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      hrm_tb_pair p = active[rnd(0, active.size() - 1)];
      bit is_pull = chance(pull_pct);
      plan_t pl = make(p, is_pull, pick_len());
      if (is_pull) pull_plan.push_back(pl);
      else push_plan.push_back(pl);
    end
  endfunction

  function void plan_one(hrm_tb_pair p, bit is_pull, int unsigned len);
    plan_t pl = make(p, is_pull, len);
    if (is_pull) pull_plan.push_back(pl);
    else push_plan.push_back(pl);
  endfunction

  // A pull issued by the target side of the same end, ahead of the plan
  function bit [31:0] urgent_pull(hrm_tb_pair p, int unsigned len);
    plan_t pl = make(p, 1'b1, len);
    pull_plan.push_front(pl);
    return pl.req.tag;
  endfunction

  function int unsigned pending();
    return push_plan.size() + pull_plan.size() + (vif.ini_push_valid ? 1 : 0) +
           (vif.ini_pull_valid ? 1 : 0);
  endfunction

  function void drop_plans();
    push_plan.delete();
    pull_plan.delete();
  endfunction

  // ===========================================================================
  // Processes
  // ===========================================================================

  function void idle_signals();
    vif.ini_push_valid  <= 1'b0;
    vif.ini_push        <= '0;
    vif.ini_pull_valid  <= 1'b0;
    vif.ini_pull        <= '0;
    vif.ini_cpl_ready   <= 1'b0;
    vif.ini_pdata_ready <= 1'b0;
  endfunction

  task run();
    int unsigned push_wait, pull_wait;
    bit push_on, pull_on;
    push_wait = 0;
    pull_wait = 0;
    push_on   = 1'b0;
    pull_on   = 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.drv_ok) begin
        vif.ini_push_valid  <= 1'b0;
        vif.ini_pull_valid  <= 1'b0;
        vif.ini_cpl_ready   <= 1'b0;
        vif.ini_pdata_ready <= 1'b0;
        push_on = 1'b0;
        pull_on = 1'b0;
        continue;
      end

      // completions and pull payload
      if (vif.ini_cpl_valid) begin
        model.on_cpl_presented(end_id, vif.ini_cpl, vif.cycle);
        if (!vif.ini_cpl_ready) cov.sample_bp(hrm_tb_cov::BP_CPL);
      end
      if (vif.ini_cpl_valid && vif.ini_cpl_ready) model.on_cpl(end_id, vif.ini_cpl, vif.cycle);
      if (vif.ini_pdata_valid) model.on_pdata_presented(end_id, vif.ini_pdata_meta, vif.cycle);
      if (vif.ini_pdata_valid && vif.ini_pdata_ready) begin
        model.on_pdata(end_id, vif.ini_pdata_data, vif.ini_pdata_keep, vif.ini_pdata_last,
                       vif.ini_pdata_meta, vif.cycle);
      end
      if (vif.ini_pdata_valid && !vif.ini_pdata_ready) cov.sample_bp(hrm_tb_cov::BP_PDATA);
      vif.ini_cpl_ready   <= cpl_gen.next() && !cpl_hold;
      vif.ini_pdata_ready <= pdata_gen.next() && !pdata_hold;

      // push stream
      if (push_on && vif.ini_push_ready) begin
        void'(model.on_request(end_id, 1'b0, vif.ini_push, vif.cycle));
        accepted++;
        push_on   = 1'b0;
        push_wait = rnd(gap_min, issue_gap);
      end else if (push_on) begin
        cov.sample_bp(hrm_tb_cov::BP_PUSH);
      end
      if (!push_on && push_wait > 0) push_wait--;
      if (!push_on && push_wait == 0 && push_plan.size() > 0 &&
          (max_open_push == 0 || model.open_push[end_id] < max_open_push)) begin
        plan_t pl = push_plan.pop_front();
        vif.ini_push <= pl.req;
        push_on = 1'b1;
      end
      vif.ini_push_valid <= push_on;

      // pull stream
      if (pull_on && vif.ini_pull_ready) begin
        void'(model.on_request(end_id, 1'b1, vif.ini_pull, vif.cycle));
        accepted++;
        pull_on   = 1'b0;
        pull_wait = rnd(gap_min, issue_gap);
      end else if (pull_on) begin
        cov.sample_bp(hrm_tb_cov::BP_PULL);
      end
      if (!pull_on && pull_wait > 0) pull_wait--;
      if (!pull_on && pull_wait == 0 && pull_plan.size() > 0) begin
        plan_t pl = pull_plan.pop_front();
        vif.ini_pull <= pl.req;
        pull_on = 1'b1;
      end
      vif.ini_pull_valid <= pull_on;
    end
  endtask
endclass

// =============================================================================
// Target ULP
// =============================================================================

class hrm_tb_tgt_item;
  hrm_tb_txn              txn;
  hrm_pkg::tgt_req_meta_t meta;
  int unsigned            didx;
  longint unsigned        due;
  bit [31:0]              wait_tag;
  bit                     waiting;
endclass

class hrm_tb_tgt_ulp;
  virtual hrm_tb_if  vif;
  int unsigned       end_id;
  hrm_tb_model       model;
  hrm_tb_hostmem     mem;
  hrm_tb_cov         cov;
  hrm_tb_ini_ulp     ini;

  hrm_tb_tgt_item    items[$];
  byte unsigned      payload[$];
  bit                in_req;
  longint unsigned   first_valid;
  hrm_tb_ready_gen   req_gen;
  hrm_tb_ready_gen   rel_gen;
  hrm_tb_ready_gen   rsp_gen;
  bit                hold;

  // pull response buffers
  int unsigned       buf_free[$];
  int unsigned       buf_uses[];

  // profile
  int unsigned       lat_min;
  int unsigned       lat_max;
  int unsigned       rnr_pct;
  int unsigned       cie_pct;
  int unsigned       late_pct;
  int unsigned       late_cycles;
  int unsigned       slow_pct;
  int unsigned       slow_cycles;
  int unsigned       pull_extra;
  int unsigned       rnr_us;
  int unsigned       rnr_us_max;
  int unsigned       rnr_max;
  int unsigned       pull_lat_max;
  int unsigned       rnr_guard;
  int unsigned       pull_len_mode;
  int unsigned       err_pct;
  int unsigned       hold_after;
  int unsigned       hold_cycles;
  bit                nvme;
  int unsigned       answered;

  // pushes of one connection refused until a cycle, and a timed request hold
  int                rnr_only_conn;
  longint unsigned   rnr_until;
  longint unsigned   hold_from;
  longint unsigned   hold_until;

  // delays in microseconds of the next answers, each of them an RNR, and
  // a count of answers after them given TRSP_ACCEPT whatever the rules say
  int unsigned       rnr_next[$];
  int unsigned       accept_next;

  // delays in microseconds of the first answer to a request RSN, an RNR
  int unsigned       rnr_rsn[int unsigned];

  // requests of a torn-down generation hold back no later delivery
  bit                old_last;

  localparam longint unsigned BUF_BASE = 64'h0000_2000_0000_0000;

  function new(virtual hrm_tb_if vif, int unsigned end_id, hrm_tb_model model,
               hrm_tb_hostmem mem, hrm_tb_cov cov, hrm_tb_ini_ulp ini);
    int unsigned bufs;
    this.vif      = vif;
    this.end_id   = end_id;
    this.model    = model;
    this.mem      = mem;
    this.cov      = cov;
    this.ini      = ini;
    lat_min       = hrm_tb_knob::get("TGT_LAT_MIN", 0);
    lat_max       = hrm_tb_knob::get("TGT_LAT_MAX", 40);
    rnr_pct       = hrm_tb_knob::get("TGT_RNR_PCT", 0);
    cie_pct       = hrm_tb_knob::get("TGT_CIE_PCT", 0);
    late_pct      = hrm_tb_knob::get("TGT_LATE_PCT", 0);
    late_cycles   = hrm_tb_knob::get("TGT_LATE_CYCLES", 0);
    slow_pct      = hrm_tb_knob::get("TGT_SLOW_PCT", 0);
    slow_cycles   = hrm_tb_knob::get("TGT_SLOW_CYCLES", 0);
    pull_extra    = hrm_tb_knob::get("TGT_PULL_EXTRA", 0);
    rnr_us        = hrm_tb_knob::get("TGT_RNR_US", 1);
    rnr_us_max    = hrm_tb_knob::get("TGT_RNR_US_MAX", 0);
    rnr_max       = hrm_tb_knob::get("TGT_RNR_MAX", 3);
    pull_lat_max  = hrm_tb_knob::get("TGT_PULL_LAT_MAX", 0);
    rnr_guard     = hrm_tb_knob::get("TGT_RNR_GUARD", 0);
    pull_len_mode = hrm_tb_knob::get("TGT_PULL_LEN_MODE", 0);
    err_pct       = hrm_tb_knob::get("TGT_ERR_PCT", 0);
    hold_after    = hrm_tb_knob::get("TGT_HOLD_AFTER", 0);
    hold_cycles   = hrm_tb_knob::get("TGT_HOLD_CYCLES", 0);
    nvme          = hrm_tb_knob::get("NVME", 0) == end_id + 1;
    req_gen       = new(hrm_tb_knob::get("TGT_READY_PCT", 100), hrm_tb_knob::get("TGT_READY_BURST", 8));
    rel_gen       = new(hrm_tb_knob::get("REL_READY_PCT", 100),
                        hrm_tb_knob::get("REL_READY_BURST", 8));
    rsp_gen       = new(hrm_tb_knob::get("TGT_RSP_PCT", 100));
    bufs          = hrm_tb_knob::get("TGT_BUFS", 48);
    rnr_only_conn = -1;
    hold_from     = hrm_tb_knob::get("TGT_STALL_AT", 0);
    hold_until    = hold_from + hrm_tb_knob::get("TGT_STALL_CYCLES", 0);
    buf_uses      = new[bufs];
    for (int unsigned k = 0; k < bufs; k++) buf_free.push_back(k);
  endfunction

  function void idle_signals();
    vif.tgt_req_ready <= 1'b0;
    vif.tgt_rsp_valid <= 1'b0;
    vif.tgt_rsp       <= '0;
    vif.tgt_rel_ready <= 1'b0;
  endfunction

  function void lose_all();
    items.delete();
    payload.delete();
    in_req = 1'b0;
    hold   = 1'b0;
  endfunction

  function int unsigned pending();
    return items.size();
  endfunction

  // Requests held by the ULP, for a hang report
  function void dump(int unsigned limit);
    foreach (items[k]) begin
      if (k >= limit) break;
      $display("target %0d holds %s: due %0d%s, conn %0d handle %h", end_id, items[k].txn.name(),
               items[k].due, items[k].waiting ? string'(", waiting for its own pull") : "",
               items[k].meta.conn, items[k].meta.handle);
    end
  endfunction

  // ===========================================================================
  // Requests
  // ===========================================================================

  function void take_beat();
    logic [hrm_tb_base_pkg::BEAT_B-1:0] keep = vif.tgt_req_keep;
    hrm_tb_tgt_item it;
    hrm_tb_txn t;
    int unsigned didx;
    for (int unsigned k = 0; k < hrm_tb_base_pkg::BEAT_B; k++) begin
      if (keep[k]) payload.push_back(vif.tgt_req_data[8*k +: 8]);
    end
    if (!vif.tgt_req_last) return;
    in_req = 1'b0;
    t = model.on_delivery(end_id, vif.tgt_req_meta, payload, vif.cycle, first_valid, didx);
    payload.delete();
    if (t == null) return;
    it      = new();
    it.txn  = t;
    it.meta = vif.tgt_req_meta;
    it.didx = didx;
    it.due  = vif.cycle + rnd(lat_min, (t.is_pull && pull_lat_max > 0) ? pull_lat_max : lat_max);
    if (hold_after > 0 && model.delivered[end_id] > hold_after) it.due += hold_cycles;
    if (t.is_pull) it.due += pull_extra;
    if (!t.is_pull && chance(slow_pct)) it.due += slow_cycles;
    if (t.is_pull && chance(late_pct)) begin
      it.due = vif.cycle + (late_cycles > 0 ? late_cycles : 2 * ns_to_cycles(model.tgt_timeout_ns));
      cov.sample_event(hrm_tb_cov::EV_STALE_RSP);
    end

    // a storage target fetches the data of a write before it answers
    if (nvme && !t.is_pull && t.pair != null && t.pair.open[end_id]) begin
      it.wait_tag = ini.urgent_pull(t.pair, t.len);
      it.waiting  = 1'b1;
      hold        = 1'b1;
      cov.sample_event(hrm_tb_cov::EV_NVME_HOLD);
    end
    items.push_back(it);
  endfunction

  // ===========================================================================
  // Answers
  // ===========================================================================

  function bit eligible(int unsigned k);
    hrm_tb_tgt_item it = items[k];
    if (it.waiting || it.due > vif.cycle) return 1'b0;
    if (!it.meta.ordered) return 1'b1;
    for (int unsigned j = 0; j < k; j++) begin
      if (items[j].meta.conn != it.meta.conn) continue;
      if (old_last && items[j].txn.pair != null && items[j].txn.epoch != items[j].txn.pair.epoch) continue;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // A pull must not be refused from RNR_GUARD cycles before its target
  // timer expires until the timer has certainly fired, because the block
  // may take either the answer or the timer first. The answer is put off
  // past that span instead, where a refusal is stale.
  function bit rnr_barred(hrm_tb_tgt_item it);
    longint unsigned tmo, late, age;
    if (rnr_guard == 0 || !it.txn.is_pull) return 1'b0;
    tmo  = ns_to_cycles(model.tgt_timeout_ns);
    late = tmo + ns_to_cycles(longint'(2) << model.tick_shift) + 512 + rnr_guard;
    age  = vif.cycle - it.txn.t_deliver_valid;
    if (age + rnr_guard < tmo || age > late) return 1'b0;
    it.due = it.txn.t_deliver_valid + late + 1;
    return 1'b1;
  endfunction

  function bit build(hrm_tb_tgt_item it, output hrm_pkg::tgt_rsp_t rsp);
    hrm_tb_txn t = it.txn;
    rsp          = '0;
    rsp.handle   = it.meta.handle;
    rsp.conn     = it.meta.conn;
    rsp.delay_us = 16'(rnr_us_max > rnr_us ? rnd(rnr_us, rnr_us_max) : rnr_us);
    if (rnr_next.size() > 0) begin
      if (rnr_barred(it)) return 1'b0;
      rsp.status   = hrm_pkg::TRSP_RNR;
      rsp.delay_us = 16'(rnr_next.pop_front());
      return 1'b1;
    end
    if (rnr_rsn.exists(t.rsn)) begin
      rsp.status   = hrm_pkg::TRSP_RNR;
      rsp.delay_us = 16'(rnr_rsn[t.rsn]);
      rnr_rsn.delete(t.rsn);
      return 1'b1;
    end
    if (accept_next > 0) begin
      accept_next--;
    end else if (!t.is_pull && int'(it.meta.conn) == rnr_only_conn && vif.cycle < rnr_until) begin
      rsp.status = hrm_pkg::TRSP_RNR;
      return 1'b1;
    end else if (model.must_rnr(t, it.didx)) begin
      if (rnr_barred(it)) return 1'b0;
      rsp.status = hrm_pkg::TRSP_RNR;
      cov.sample_forced(t);
      return 1'b1;
    end else if (t.rnr_count < rnr_max && chance(rnr_pct)) begin
      if (rnr_barred(it)) return 1'b0;
      rsp.status = hrm_pkg::TRSP_RNR;
      return 1'b1;
    end else if (chance(cie_pct)) begin
      rsp.status = hrm_pkg::TRSP_CIE;
      rsp.code   = 8'(rnd(1, 255));
      return 1'b1;
    end
    rsp.status = hrm_pkg::TRSP_ACCEPT;
    if (t.is_pull) begin
      int unsigned b;
      longint unsigned base;
      if (buf_free.size() == 0) return 1'b0;
      b = buf_free.pop_front();
      t.rsp_buf = b;
      rsp.len = (pull_len_mode == 1) ? rnd(0, hrm_tb_base_pkg::MAX_PAYLOAD) : it.meta.len;
      if (rsp.len > hrm_tb_base_pkg::MAX_PAYLOAD) rsp.len = hrm_tb_base_pkg::MAX_PAYLOAD;
      base = chance(err_pct) ? mem.err_lo + (longint'(1) << 33) : BUF_BASE + (longint'(end_id) << 40);
      base = base + (longint'(b) << hrm_tb_hostmem::SLOT_SHIFT);
      if (buf_uses[b]++ > 0) cov.sample_event(hrm_tb_cov::EV_BUF_REUSE);
      mem.open(base, $sformatf("pull response buffer %0d", b));
      rsp.addr = base + rnd(0, 4095);
    end
    return 1'b1;
  endfunction

  task run();
    hrm_tb_tgt_item cur;
    cur = null;
    forever begin
      @(posedge vif.clk);
      if (!vif.drv_ok) begin
        vif.tgt_req_ready <= 1'b0;
        vif.tgt_rsp_valid <= 1'b0;
        vif.tgt_rel_ready <= 1'b0;
        lose_all();
        cur = null;
        continue;
      end

      // requests
      if (vif.tgt_req_valid && !in_req) begin
        in_req      = 1'b1;
        first_valid = vif.cycle;
      end
      if (vif.tgt_req_valid && vif.tgt_req_ready) take_beat();
      if (vif.tgt_req_valid && !vif.tgt_req_ready) cov.sample_bp(hrm_tb_cov::BP_TREQ);

      // releases
      if (vif.tgt_rel_valid && vif.tgt_rel_ready) begin
        hrm_tb_txn t = model.on_release(end_id, vif.tgt_rel);
        if (t != null && t.rsp_buf >= 0) begin
          mem.close(t.rsp_addr);
          buf_free.push_back(t.rsp_buf);
          t.rsp_buf = -1;
        end
      end
      if (vif.tgt_rel_valid && !vif.tgt_rel_ready) cov.sample_bp(hrm_tb_cov::BP_REL);

      // responses
      if (cur != null && vif.tgt_rsp_valid && vif.tgt_rsp_ready) begin
        model.on_answer(end_id, cur.txn, vif.tgt_rsp, vif.cycle);
        answered++;
        cur = null;
      end else if (cur != null && !vif.tgt_rsp_ready) begin
        cov.sample_bp(hrm_tb_cov::BP_TRSP);
      end
      if (cur == null) begin
        hrm_pkg::tgt_rsp_t rsp;
        vif.tgt_rsp_valid <= 1'b0;
        foreach (items[k]) begin
          if (items[k].waiting && model.tag_done(end_id, items[k].wait_tag)) begin
            items[k].waiting = 1'b0;
            items[k].due     = vif.cycle;
          end
        end
        hold = 1'b0;
        foreach (items[k]) if (items[k].waiting) hold = 1'b1;
        if (rsp_gen.next()) begin
          for (int unsigned k = 0; k < items.size(); k++) begin
            if (eligible(k) && build(items[k], rsp)) begin
              cur = items[k];
              items.delete(k);
              vif.tgt_rsp       <= rsp;
              vif.tgt_rsp_valid <= 1'b1;
              break;
            end
          end
        end
      end
      vif.tgt_req_ready <= req_gen.next() && !hold &&
                           !(vif.cycle >= hold_from && vif.cycle < hold_until);
      vif.tgt_rel_ready <= rel_gen.next();
    end
  endtask
endclass
