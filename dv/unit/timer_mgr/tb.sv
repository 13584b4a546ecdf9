// =============================================================================
// tb.sv : timer and reclamation manager unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 8;
  localparam int unsigned POOL = 24;
  localparam int unsigned NOBJ = 3 * NUM_CONN + POOL;
  localparam int unsigned NALT = 128;
  localparam int unsigned NREF = 5;
  localparam int unsigned SEND_MAX = 127;  // queued sends of one descriptor
  localparam longint unsigned WATCHDOG = 64'd3_000_000;

  // ===========================================================================
  // Clock, reset, time
  // ===========================================================================

  logic        clk = 1'b0;
  logic        rst_n;
  logic [63:0] ts;
  cfg_t        cfg;

  always #1 clk = ~clk;

  // DUT ports
  // Command clients: ack_proc, tgt_tl, init_tl, ack_gen, tx_sched
  localparam int NCMD = 5;
  logic     [NCMD-1:0] tmr_valid;
  logic     [NCMD-1:0] tmr_ready;
  tmr_cmd_t [NCMD-1:0] tmr_cmd;
  logic     [     3:0] exp_valid;
  logic     [     3:0] exp_ready;
  tmr_exp_t [     3:0] exp;
  logic                ini_valid;
  logic                ini_ready;
  desc_t               ini_desc;
  logic                tgt_valid;
  logic                tgt_ready;
  desc_t               tgt_desc;
  logic     [NREF-1:0] ref_valid;
  logic     [NREF-1:0] ref_ready;
  ref_msg_t [NREF-1:0] ref_msg;
  logic                freed_valid;
  desc_t               freed_desc;
  logic     [DESC_W:0] free_count;
  logic     [DESC_W:0] tgt_spare = '0;
  bit                  spare_on = 1'b0;
  desc_t               spare_q[$];
  logic                tgt_ret_req;
  logic                tgt_ret_valid = 1'b0;
  desc_t               tgt_ret_desc = '0;
  logic                init_done;

  hrm_timer_mgr #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ts_i             (ts),
      .tmr_valid_i      (tmr_valid),
      .tmr_ready_o      (tmr_ready),
      .tmr_cmd_i        (tmr_cmd),
      .exp_valid_o      (exp_valid),
      .exp_ready_i      (exp_ready),
      .exp_o            (exp),
      .ini_alloc_valid_o(ini_valid),
      .ini_alloc_ready_i(ini_ready),
      .ini_alloc_desc_o (ini_desc),
      .tgt_alloc_valid_o(tgt_valid),
      .tgt_alloc_ready_i(tgt_ready),
      .tgt_alloc_desc_o (tgt_desc),
      .tgt_alloc_spare_i(tgt_spare),
      .tgt_ret_req_o    (tgt_ret_req),
      .tgt_ret_valid_i  (tgt_ret_valid),
      .tgt_ret_desc_i   (tgt_ret_desc),
      .ref_valid_i      (ref_valid),
      .ref_ready_o      (ref_ready),
      .ref_i            (ref_msg),
      .freed_valid_o    (freed_valid),
      .freed_desc_o     (freed_desc),
      .free_count_o     (free_count),
      .init_done_o      (init_done)
  );

  // ===========================================================================
  // Test control
  // ===========================================================================

  longint unsigned cyc = 0;
  bit trace;
  int unsigned step_ns;
  int unsigned shift;
  longint unsigned tick_ns;
  longint unsigned slack_ns;  // allowed lateness beyond one tick
  int unsigned reserve;

  // Timer stimulus
  bit cmd_on;
  int unsigned cmd_pct;  // chance per client and cycle
  int unsigned cancel_pct;
  int unsigned long_pct;  // level-2 expiries
  int unsigned far_pct;  // beyond the wheel
  int unsigned medium_max;  // ticks
  int unsigned exp_mode[4];  // 0 ready, 1 random, 2 held low

  // Descriptor stimulus
  bit ref_on;
  bit release_all;
  int unsigned ref_pct;
  int unsigned ini_mode;  // 0 off, 1 random, 2 always
  int unsigned tgt_mode;

  // Directed requests, presented by the drivers ahead of random ones
  bit dir_pending[NCMD];
  tmr_cmd_t dir_cmd[NCMD];
  bit dir_done[NCMD];
  bit tmr_dir[NCMD];
  bit dref_pending[NREF];
  ref_msg_t dref_msg[NREF];
  bit dref_done[NREF];
  bit ref_dir[NREF];
  bit ts_load;
  logic [63:0] ts_load_value;

  // Results
  int unsigned n_cmd;
  int unsigned n_exp;
  int unsigned n_alt;
  int unsigned n_alloc;
  int unsigned n_free;
  int unsigned n_returned;
  int unsigned n_ref;
  int unsigned n_strict;
  int unsigned n_order;

  function automatic void fail(string why);
    if (trace) $display("wheel time %0h, timestamp %0h", dut.u_wheel.cur_ns_q, ts[31:0]);
    $display("TEST FAILED: %s (cycle %0d)", why, cyc);
    $fatal(1, "%s", why);
  endfunction

  // ===========================================================================
  // Timer model
  // ===========================================================================

  // Object numbering follows the interface: connection timers, then one
  // timer per descriptor.
  function automatic int unsigned obj_of(tmr_kind_e kind, int unsigned index);
    case (kind)
      TMR_RETX: return index;
      TMR_RNR:  return NUM_CONN + index;
      TMR_ACK:  return 2 * NUM_CONN + index;
      default:  return 3 * NUM_CONN + index;
    endcase
  endfunction

  function automatic int unsigned owner_of(tmr_kind_e kind);
    case (kind)
      TMR_RETX, TMR_RNR:      return 0;
      TMR_REDELIVER, TMR_TGT: return 1;
      TMR_TXN:                return 2;
      default:                return 3;
    endcase
  endfunction

  typedef struct {
    bit              armed;
    bit              far;
    tmr_kind_e       kind;
    gen_t            gen;
    longint unsigned due;    // requested expiry, or the arm time if earlier
    bit              fresh;  // armed while idle, far enough ahead to be judged for order
    int              band;   // wheel level of the delay, -1 near a level boundary
    longint unsigned seq;    // acceptance order of the arm
  } tmr_state_t;

  tmr_state_t tmr[NOBJ];
  tmr_state_t alt[NOBJ][NALT];  // may still fire from before a command
  longint unsigned stall_ts[4];  // last time each owner held ready low
  longint unsigned ready_cnt[4];  // cycles each owner was ready
  longint unsigned alt_mark[NOBJ][NALT];

  function automatic void timers_clear();
    for (int o = 0; o < NOBJ; o++) begin
      tmr[o].armed = 1'b0;
      tmr[o].far   = 1'b0;
      for (int a = 0; a < NALT; a++) begin
        alt[o][a].armed = 1'b0;
      end
    end
  endfunction

  function automatic bit gen_used(int unsigned o, gen_t g);
    if (tmr[o].armed && tmr[o].gen == g) return 1'b1;
    for (int a = 0; a < NALT; a++) begin
      if (alt[o][a].armed && alt[o][a].gen == g) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Absolute time of a 32-bit expiry, the nearest to now
  function automatic longint unsigned full_time(time_t expiry, longint unsigned now);
    int signed delta;
    delta = int'(expiry - now[31:0]);
    return now + longint'(delta);
  endfunction

  // A command on an object whose entry may already be off the wheel: the
  // old expiry may still arrive, once.
  function automatic void keep_alt(int unsigned o, longint unsigned now);
    if (!tmr[o].armed || tmr[o].far) return;
    if (tmr[o].due > now + 64 * step_ns + 2 * tick_ns) return;
    for (int a = 0; a < NALT; a++) begin
      if (!alt[o][a].armed) begin
        alt[o][a]      = tmr[o];
        alt_mark[o][a] = 0;
        n_alt++;
        return;
      end
    end
    fail("testbench alternate list full");
  endfunction

  // Order of expiries: an owner receives its timers in the order of their
  // ticks, and those of one tick in the order they were armed. Only arms of
  // an idle object count, far enough ahead that the wheel files them as
  // asked, and for one tick only pairs filed on the same level, because
  // entries of one tick that entered the wheel on different levels meet in
  // the order of their cascades.
  function automatic longint unsigned order_margin();
    return (slack_ns + 64 * step_ns) / tick_ns + 2;
  endfunction

  function automatic int band_of(longint unsigned d);
    longint unsigned dt = d / tick_ns;
    longint unsigned m = order_margin();
    if (dt + m < 256) return 0;
    if (dt >= 256 + m && dt + m < 65536) return 1;
    if (dt >= 65536 + m && dt + m < (64'd1 << 24)) return 2;
    return -1;
  endfunction

  function automatic longint unsigned tick_of(longint unsigned t);
    return (t + tick_ns - 1) / tick_ns;
  endfunction

  function automatic void check_order(int unsigned owner, int unsigned o);
    longint unsigned to, tp;
    to = tick_of(tmr[o].due);
    for (int p = 0; p < NOBJ; p++) begin
      if (p == o || !tmr[p].armed || !tmr[p].fresh || owner_of(tmr[p].kind) != owner) continue;
      tp = tick_of(tmr[p].due);
      if (tp < to) begin
        fail($sformatf("expiry obj %0d of tick %0h came before obj %0d of tick %0h", o, to, p, tp));
      end else if (tp > to) begin
        n_order++;
      end else if (tmr[p].band == tmr[o].band && tmr[p].band >= 0) begin
        if (tmr[p].seq < tmr[o].seq) begin
          fail($sformatf("expiry obj %0d came before obj %0d, armed earlier for the same tick", o, p));
        end
        n_order++;
      end
    end
  endfunction

  function automatic void apply_cmd(tmr_cmd_t c, longint unsigned now);
    int unsigned     o;
    longint unsigned e;
    bit              idle;
    o = obj_of(c.kind, 32'(c.index));
    idle = !tmr[o].armed;
    if (trace)
      $display(
          "%0d cmd op %0d obj %0d gen %0h exp %0h now %0h", cyc, c.op, o, c.gen, c.expiry, now
      );
    keep_alt(o, now);
    n_cmd++;
    if (c.op == TMR_CANCEL) begin
      tmr[o].armed = 1'b0;
      return;
    end
    e = full_time(c.expiry, now);
    tmr[o].armed = 1'b1;
    tmr[o].kind = c.kind;
    tmr[o].gen = c.gen;
    tmr[o].due = (e < now) ? now : e;
    tmr[o].far = (e > now) && ((e - now) >= (64'd1 << (shift + 24)));
    tmr[o].seq = n_cmd;
    tmr[o].fresh = idle && !tmr[o].far && (e >= now + order_margin() * tick_ns);
    tmr[o].band = tmr[o].fresh ? band_of(e - now) : -1;
  endfunction

  function automatic void check_exp(int unsigned owner, tmr_exp_t x, longint unsigned now);
    int unsigned o;
    o = obj_of(x.kind, 32'(x.index));
    if (trace) $display("%0d exp obj %0d gen %0h now %0h", cyc, o, x.gen, now);
    n_exp++;
    if (owner_of(x.kind) != owner) fail($sformatf("expiry kind %0d at owner %0d", x.kind, owner));
    if ((x.kind inside {TMR_RETX, TMR_RNR, TMR_ACK}) ? (32'(x.index) >= NUM_CONN) : (32'(x.index) >= POOL)) begin
      fail("expiry index out of range");
    end
    if (tmr[o].armed && tmr[o].kind == x.kind && tmr[o].gen == x.gen) begin
      if (now < tmr[o].due) fail($sformatf("early expiry obj %0d by %0d ns", o, tmr[o].due - now));
      if (tmr[o].far) fail($sformatf("far timer %0d fired", o));
      if (tmr[o].fresh) check_order(owner, o);
      if (stall_ts[owner] < tmr[o].due) begin
        n_strict++;
        if (now > tmr[o].due + tick_ns + slack_ns) begin
          fail($sformatf("late expiry obj %0d by %0d ns", o, now - tmr[o].due));
        end
      end
      tmr[o].armed = 1'b0;
      return;
    end
    for (int a = 0; a < NALT; a++) begin
      if (alt[o][a].armed && alt[o][a].kind == x.kind && alt[o][a].gen == x.gen) begin
        if (now < alt[o][a].due) fail($sformatf("early expiry of replaced obj %0d", o));
        alt[o][a].armed = 1'b0;
        return;
      end
    end
    fail($sformatf("unexpected expiry obj %0d kind %0d gen %0d", o, x.kind, x.gen));
  endfunction

  // Every armed timer due long enough ago, at an owner that was ready, has fired
  function automatic void check_overdue(longint unsigned now);
    for (int o = 0; o < NOBJ; o++) begin
      if (tmr[o].armed && !tmr[o].far && (stall_ts[owner_of(
              tmr[o].kind
          )] < tmr[o].due) && (now > tmr[o].due + tick_ns + slack_ns + 4 * step_ns)) begin
        fail($sformatf("timer obj %0d never fired", o));
      end
      // A replaced entry that did not fire once its owner has been ready for
      // long enough after its time never will
      for (int a = 0; a < NALT; a++) begin
        if (alt[o][a].armed && (now > alt[o][a].due + tick_ns + slack_ns + 64 * step_ns)) begin
          if (alt_mark[o][a] == 0) begin
            alt_mark[o][a] = ready_cnt[owner_of(alt[o][a].kind)] + 1;
          end else if (ready_cnt[owner_of(alt[o][a].kind)] > alt_mark[o][a] + 2 * NOBJ) begin
            alt[o][a].armed = 1'b0;
          end
        end
      end
    end
  endfunction

  function automatic int unsigned armed_count();
    int unsigned n = 0;
    for (int o = 0; o < NOBJ; o++) n += (tmr[o].armed && !tmr[o].far) ? 1 : 0;
    return n;
  endfunction

  // ===========================================================================
  // Descriptor model
  // ===========================================================================

  typedef enum int {
    D_FREE,
    D_ALLOC,
    D_RELEASING
  } dstate_e;

  typedef struct {
    dstate_e         state;
    bit              list;
    bit              txn;
    int unsigned     send;
    bit              busy;   // a message for it waits at a client
    longint unsigned since;
  } desc_state_t;

  desc_state_t desc[POOL];

  function automatic void descs_clear();
    for (int d = 0; d < POOL; d++) begin
      desc[d].state = D_FREE;
      desc[d].busy  = 1'b0;
    end
  endfunction

  function automatic int unsigned free_model();
    int unsigned n = 0;
    for (int d = 0; d < POOL; d++) n += (desc[d].state == D_FREE) ? 1 : 0;
    return n;
  endfunction

  function automatic void take_alloc(desc_t dsc);
    int unsigned d;
    d = 32'(dsc);
    if (d >= POOL) fail("allocated descriptor out of range");
    if (desc[d].state != D_FREE) fail($sformatf("descriptor %0d allocated twice", d));
    desc[d].state = D_ALLOC;
    desc[d].list  = 1'b1;
    desc[d].txn   = 1'b1;
    desc[d].send  = 0;
    desc[d].busy  = 1'b0;
    n_alloc++;
  endfunction

  function automatic void apply_ref(ref_msg_t m);
    int unsigned d;
    d = 32'(m.desc);
    if (desc[d].state != D_ALLOC) fail("reference message on a descriptor not allocated");
    n_ref++;
    desc[d].busy = 1'b0;
    case (m.kind)
      REF_LIST: desc[d].list = m.take;
      REF_TXN:  desc[d].txn = m.take;
      default:  desc[d].send = m.take ? desc[d].send + 1 : desc[d].send - 1;
    endcase
    if (!desc[d].list && !desc[d].txn && desc[d].send == 0) begin
      desc[d].state = D_RELEASING;
      desc[d].since = cyc;
    end
  endfunction

  // A descriptor that admission gives back is free again
  function automatic void give_back(desc_t dsc);
    int unsigned d;
    d = 32'(dsc);
    if (desc[d].state != D_ALLOC) fail($sformatf("descriptor %0d given back while not held", d));
    desc[d].state = D_FREE;
    n_returned++;
  endfunction

  function automatic void check_freed(desc_t dsc);
    int unsigned d;
    d = 32'(dsc);
    if (d >= POOL) fail("freed descriptor out of range");
    if (desc[d].state != D_RELEASING)
      fail($sformatf("descriptor %0d freed while referenced or twice", d));
    desc[d].state = D_FREE;
    n_free++;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================

  bit                     tmr_taken        [NCMD];
  bit                     ref_taken        [NREF];
  bit                     seen_init;
  bit                     first_access_due;
  int unsigned            quiet;
  logic        [DESC_W:0] last_count;
  logic                   last_ini;

  always @(posedge clk) begin
    cyc++;
    if (cyc > WATCHDOG) fail("watchdog");
    for (int i = 0; i < NCMD; i++) tmr_taken[i] = 1'b0;
    for (int i = 0; i < NREF; i++) ref_taken[i] = 1'b0;

    if (!rst_n) begin
      timers_clear();
      descs_clear();
      seen_init = 1'b0;
      quiet     = 0;
    end else begin
      for (int o = 0; o < 4; o++) begin
        if (!exp_ready[o]) stall_ts[o] = ts;
        else ready_cnt[o]++;
      end

      // Nothing is accepted or offered before init ends, and the first cycle
      // after it takes a command that waited through it
      if (!init_done) begin
        if ((|tmr_ready) || (|ref_ready) || ini_valid || tgt_valid) fail("accepted during init");
      end else if (!seen_init) begin
        seen_init = 1'b1;
        if (first_access_due && !(tmr_valid[0] && tmr_ready[0]))
          fail("first cycle after init refused");
        first_access_due = 1'b0;
      end

      for (int i = 0; i < NCMD; i++) begin
        if (tmr_valid[i] && tmr_ready[i]) begin
          apply_cmd(tmr_cmd[i], ts);
          tmr_taken[i] = 1'b1;
          if (tmr_dir[i]) dir_done[i] = 1'b1;
        end
      end
      for (int o = 0; o < 4; o++) begin
        if (exp_valid[o] && exp_ready[o]) check_exp(o, exp[o], ts);
      end
      if (freed_valid) check_freed(freed_desc);
      if (ini_valid && ini_ready) take_alloc(ini_desc);
      if (tgt_valid && tgt_ready) take_alloc(tgt_desc);

      // Admission holds the target offers while spare_on and gives the
      // oldest back in the cycle after a request
      if (tgt_valid && tgt_ready && spare_on) spare_q.push_back(tgt_desc);
      tgt_ret_valid <= 1'b0;
      if (tgt_ret_req && (spare_q.size() != 0)) begin
        tgt_ret_valid <= 1'b1;
        tgt_ret_desc  <= spare_q[0];
        give_back(spare_q.pop_front());
      end
      tgt_spare <= (DESC_W + 1)'(spare_q.size());
      for (int i = 0; i < NREF; i++) begin
        if (ref_valid[i] && ref_ready[i]) begin
          apply_ref(ref_msg[i]);
          ref_taken[i] = 1'b1;
          if (ref_dir[i]) dref_done[i] = 1'b1;
        end
      end

      check_overdue(ts);
      // Four banks of four released descriptors share the free list's one
      // push a cycle, behind a read-modify-write of three stages
      for (int d = 0; d < POOL; d++) begin
        if (desc[d].state == D_RELEASING && cyc > desc[d].since + 20)
          fail($sformatf("descriptor %0d never freed", d));
      end

      // Free count once nothing moved for a while
      if (freed_valid || (ini_valid && ini_ready) || (tgt_valid && tgt_ready) ||
          free_count != last_count || ini_valid != last_ini) begin
        quiet = 0;
      end else if (quiet < 8) begin
        quiet++;
      end
      if (init_done && quiet == 6 && (32'(free_count) != free_model())) begin
        fail($sformatf("free count %0d, model %0d", free_count, free_model()));
      end
      last_count = free_count;
      last_ini   = ini_valid;
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  function automatic tmr_cmd_t random_cmd(int unsigned client, longint unsigned now);
    tmr_cmd_t        c;
    int unsigned     o;
    int unsigned     r;
    longint unsigned d;
    c = '0;
    case (client)
      0:       c.kind = ($urandom_range(1) == 0) ? TMR_RETX : TMR_RNR;
      1:       c.kind = ($urandom_range(1) == 0) ? TMR_REDELIVER : TMR_TGT;
      2:       c.kind = TMR_TXN;
      3:       c.kind = TMR_ACK;
      default: c.kind = TMR_RETX;
    endcase
    c.index = CONN_W'((c.kind inside {TMR_RETX, TMR_RNR, TMR_ACK}) ? $urandom_range(NUM_CONN - 1) :
                      $urandom_range(POOL - 1));
    o = obj_of(c.kind, 32'(c.index));
    c.op = ($urandom_range(99) < cancel_pct) ? TMR_CANCEL : TMR_ARM;
    do c.gen = gen_t'($urandom()); while (gen_used(o, c.gen));
    r = $urandom_range(99);
    if (r < 5) begin
      d = 0;
      c.expiry = time_t'(now - 64'($urandom_range(5000)));
    end else begin
      if (r < 5 + far_pct) begin
        d = (64'd1 << (shift + 24)) + 64'($urandom_range(1 << 20));
      end else if (r < 5 + far_pct + long_pct) begin
        d = tick_ns * $urandom_range(70000, 65536);
      end else if (r < 60) begin
        d = tick_ns * $urandom_range(255);
      end else begin
        d = tick_ns * $urandom_range(medium_max, 256);
      end
      c.expiry = time_t'(now + d + 64'($urandom_range(32'(tick_ns - 1))));
    end
    return c;
  endfunction

  function automatic bit random_ref(output ref_msg_t m);
    int unsigned d;
    int unsigned pick;
    for (int tries = 0; tries < 8; tries++) begin
      d = $urandom_range(POOL - 1);
      if (desc[d].state != D_ALLOC || desc[d].busy) continue;
      m      = '0;
      m.desc = desc_t'(d);
      for (int k = 0; k < 8; k++) begin
        pick = $urandom_range(release_all ? 2 : 3);
        case (pick)
          0:
          if (desc[d].list) begin
            m.kind = REF_LIST;
            m.take = 1'b0;
            return 1'b1;
          end
          1:
          if (desc[d].txn) begin
            m.kind = REF_TXN;
            m.take = 1'b0;
            return 1'b1;
          end
          2:
          if (desc[d].send > 0) begin
            m.kind = REF_SEND;
            m.take = 1'b0;
            return 1'b1;
          end
          default:
          if (desc[d].send < SEND_MAX) begin
            m.kind = REF_SEND;
            m.take = 1'b1;
            return 1'b1;
          end
        endcase
      end
    end
    return 1'b0;
  endfunction

  function automatic bit ready_by(int unsigned mode, int unsigned pct);
    case (mode)
      0:       return 1'b0;
      1:       return ($urandom_range(99) < pct);
      default: return 1'b1;
    endcase
  endfunction

  always @(negedge clk) begin
    if (ts_load) begin
      ts      <= ts_load_value;
      ts_load <= 1'b0;
    end else begin
      ts <= ts + 64'(step_ns);
    end

    // Timer commands. A directed command is held through reset.
    for (int i = 0; i < NCMD; i++) begin
      if (!rst_n) begin
        if (dir_pending[i]) begin
          tmr_valid[i] <= 1'b1;
          tmr_cmd[i]   <= dir_cmd[i];
          tmr_dir[i]   <= 1'b1;
          dir_pending[i] = 1'b0;
        end else if (!tmr_dir[i]) begin
          tmr_valid[i] <= 1'b0;
        end
      end else if (!tmr_valid[i] || tmr_taken[i]) begin
        tmr_valid[i] <= 1'b0;
        tmr_dir[i]   <= 1'b0;
        if (dir_pending[i]) begin
          tmr_valid[i] <= 1'b1;
          tmr_cmd[i]   <= dir_cmd[i];
          tmr_dir[i]   <= 1'b1;
          dir_pending[i] = 1'b0;
        end else if (cmd_on && $urandom_range(99) < cmd_pct) begin
          tmr_valid[i] <= 1'b1;
          tmr_cmd[i]   <= random_cmd(i, ts);
        end
      end
    end
    for (int o = 0; o < 4; o++) begin
      exp_ready[o] <= (exp_mode[o] == 0) ?
          1'b1 : (exp_mode[o] == 1) ? ($urandom_range(99) < 60) : 1'b0;
    end

    // References
    for (int i = 0; i < NREF; i++) begin
      if (!rst_n) begin
        ref_valid[i] <= 1'b0;
        ref_dir[i]   <= 1'b0;
      end else if (!ref_valid[i] || ref_taken[i]) begin
        ref_msg_t m;
        ref_valid[i] <= 1'b0;
        ref_dir[i]   <= 1'b0;
        if (dref_pending[i]) begin
          ref_valid[i] <= 1'b1;
          ref_msg[i]   <= dref_msg[i];
          ref_dir[i]   <= 1'b1;
          dref_pending[i] = 1'b0;
        end else if (ref_on && init_done && $urandom_range(99) < ref_pct && random_ref(m)) begin
          desc[32'(m.desc)].busy = 1'b1;
          ref_valid[i] <= 1'b1;
          ref_msg[i]   <= m;
        end
      end
    end
    ini_ready <= ready_by(ini_mode, 25);
    tgt_ready <= ready_by(tgt_mode, 25);
  end

  // ===========================================================================
  // Sequences
  // ===========================================================================

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  task automatic stop_stimulus();
    cmd_on = 1'b0;
    ref_on = 1'b0;
    wait_cycles(4);
  endtask

  // Reset with a command already waiting, so the first cycle after init
  // must take it
  task automatic reset_phase(int unsigned new_shift, int unsigned new_step,
                             int unsigned new_reserve, longint unsigned start_ts);
    @(negedge clk);
    rst_n           = 1'b0;
    shift           = new_shift;
    step_ns         = new_step;
    tick_ns         = 64'd1 << new_shift;
    reserve         = (new_reserve == 0) ? POOL / 8 : new_reserve;
    ts_load_value   = start_ts;
    ts_load         = 1'b1;
    cfg             = CFG_DEFAULT;
    cfg.tick_shift  = 5'(new_shift);
    cfg.tgt_reserve = (DESC_W + 1)'(new_reserve);
    cmd_on          = 1'b0;
    ref_on          = 1'b0;
    ini_mode        = 0;
    tgt_mode        = 0;
    for (int o = 0; o < 4; o++) exp_mode[o] = 0;
    repeat (3) @(negedge clk);
    dir_cmd[0]        = '0;
    dir_cmd[0].op     = TMR_ARM;
    dir_cmd[0].kind   = TMR_RETX;
    dir_cmd[0].index  = CONN_W'(1);
    dir_cmd[0].gen    = 8'h5A;
    dir_cmd[0].expiry = time_t'(ts + 64'd300 * tick_ns);
    dir_done[0]       = 1'b0;
    dir_pending[0]    = 1'b1;
    first_access_due  = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    wait (init_done === 1'b1);
    wait_cycles(2);
    if (first_access_due || !dir_done[0]) fail("first access not checked");
  endtask

  function automatic int unsigned client_of(tmr_kind_e kind);
    case (kind)
      TMR_RETX, TMR_RNR:      return 0;
      TMR_REDELIVER, TMR_TGT: return 1;
      TMR_TXN:                return 2;
      default:                return 3;
    endcase
  endfunction

  task automatic send_cmd(tmr_cmd_t c);
    int unsigned client;
    client = client_of(c.kind);
    while (dir_pending[client]) @(posedge clk);
    dir_cmd[client]     = c;
    dir_done[client]    = 1'b0;
    dir_pending[client] = 1'b1;
    while (!dir_done[client]) @(posedge clk);
  endtask

  // Directed commands, each waiting for its acceptance
  task automatic arm(tmr_kind_e kind, int unsigned index, longint signed delta_ns);
    tmr_cmd_t c;
    gen_t     g;
    do g = gen_t'($urandom()); while (gen_used(obj_of(kind, index), g));
    c        = '0;
    c.op     = TMR_ARM;
    c.kind   = kind;
    c.index  = CONN_W'(index);
    c.gen    = g;
    c.expiry = time_t'(longint'(ts) + delta_ns);
    send_cmd(c);
  endtask

  task automatic cancel(tmr_kind_e kind, int unsigned index);
    tmr_cmd_t c;
    c       = '0;
    c.op    = TMR_CANCEL;
    c.kind  = kind;
    c.index = CONN_W'(index);
    send_cmd(c);
  endtask

  task automatic wait_timers(longint unsigned limit);
    longint unsigned start = cyc;
    while (armed_count() != 0) begin
      if (cyc - start > limit) fail("timers still armed at the end of a phase");
      @(posedge clk);
    end
  endtask

  function automatic bit armed_now(tmr_kind_e kind, int unsigned index);
    return tmr[obj_of(kind, index)].armed;
  endfunction

  // Levels, moves earlier and later, cancels, past expiries
  task automatic directed_timers();
    longint unsigned t = tick_ns;
    slack_ns = 24 * step_ns;
    arm(TMR_RETX, 0, 50 * t);  // level 0
    arm(TMR_RNR, 0, 1000 * t);  // level 1
    arm(TMR_ACK, 0, 66000 * t);  // level 2
    arm(TMR_TXN, 0, -1000);  // already past
    arm(TMR_TXN, 1, 0);  // due now
    arm(TMR_RETX, 2, 5000 * t);  // level 1, moved into level 0
    arm(TMR_RETX, 2, 30 * t);
    arm(TMR_RNR, 2, 40 * t);  // level 0, moved into level 2
    arm(TMR_RNR, 2, 65600 * t);
    arm(TMR_ACK, 2, 70000 * t);  // level 2, moved into level 1
    arm(TMR_ACK, 2, 3000 * t);
    arm(TMR_TGT, 3, 100 * t);  // same slot, new generation
    arm(TMR_TGT, 3, 100 * t);
    arm(TMR_REDELIVER, 4, 90 * t);  // kind change on one descriptor
    arm(TMR_TGT, 4, 95 * t);
    arm(TMR_RETX, 3, 60 * t);  // cancels on each level
    arm(TMR_RNR, 3, 2000 * t);
    arm(TMR_ACK, 3, 67000 * t);
    cancel(TMR_RETX, 3);
    cancel(TMR_RNR, 3);
    cancel(TMR_ACK, 3);
    cancel(TMR_ACK, 5);  // never armed
    arm(TMR_TXN, 5, 64'(longint'(1) << (shift + 25)));  // beyond the wheel
    arm(TMR_RETX, 4, 1);
    wait_cycles(200);
    if (armed_now(
            TMR_RETX, 0
        ) || armed_now(
            TMR_TXN, 0
        ) || armed_now(
            TMR_TXN, 1
        ) || armed_now(
            TMR_RETX, 2
        )) begin
      fail("short timers not fired");
    end
    cancel(TMR_TXN, 5);
    // Inner unlink: three timers in one slot, the middle one cancelled
    arm(TMR_RETX, 5, 150 * t);
    arm(TMR_RETX, 6, 150 * t);
    arm(TMR_RETX, 7, 150 * t);
    cancel(TMR_RETX, 6);
    arm(TMR_RNR, 5, 150 * t);
    arm(TMR_RNR, 6, 150 * t);
    arm(TMR_RNR, 7, 150 * t);
    arm(TMR_RNR, 6, 2 * t);
    wait_timers(64'd400_000);
  endtask

  // Commands meeting a cascade: many timers in one level-1 slot, moved and
  // cancelled while it cascades
  task automatic cascade_collision();
    longint unsigned boundary;
    longint unsigned t = tick_ns;
    slack_ns = (6 * 3 * NUM_CONN + 64) * step_ns;  // one cascade of every connection timer
    boundary = ((ts / (256 * t)) + 2) * 256 * t;
    for (int i = 0; i < NUM_CONN; i++) begin
      arm(TMR_RETX, i, longint'(boundary - ts) + 40 * t + i * t);
      arm(TMR_RNR, i, longint'(boundary - ts) + 200 * t);
      arm(TMR_ACK, i, longint'(boundary - ts) + 100 * t);
    end
    while (ts + 6 * step_ns < boundary) @(posedge clk);
    for (int i = 0; i < NUM_CONN; i++) begin
      if (i % 2 == 0) cancel(TMR_RNR, i);
      else arm(TMR_RNR, i, 20 * t);
      arm(TMR_ACK, i, (i % 3 == 0) ? 300 * t : 3 * t);
    end
    wait_timers(64'd200_000);
  endtask

  // One owner holds ready low while the others keep receiving on time
  task automatic owner_stall();
    longint unsigned t = tick_ns;
    slack_ns = 64 * step_ns;
    exp_mode[1] = 2;
    for (int i = 0; i < POOL; i++)
      arm((i % 2 == 1) ? TMR_TGT : TMR_REDELIVER, i, 20 * t + i * 7 * t);
    for (int i = 0; i < NUM_CONN; i++) begin
      arm(TMR_RETX, i, 30 * t + i * 11 * t);
      arm(TMR_ACK, i, 25 * t + i * 13 * t);
    end
    wait_cycles(3000);
    for (int i = 0; i < POOL; i++) begin
      if (!armed_now((i % 2 == 1) ? TMR_TGT : TMR_REDELIVER, i))
        fail("stalled owner received an expiry");
    end
    if (armed_now(TMR_RETX, NUM_CONN - 1) || armed_now(TMR_ACK, NUM_CONN - 1)) begin
      fail("a stalled owner blocked the others");
    end
    // Re-arm and cancel parked entries before the owner returns
    arm(TMR_TGT, 1, 40 * t);
    cancel(TMR_REDELIVER, 2);
    exp_mode[1] = 0;
    wait_timers(64'd20_000);
  endtask

  // Parked expiries drain while new ones of the same owner expire back to
  // back, with the owner ready at random
  task automatic park_race();
    longint unsigned t = tick_ns;
    longint unsigned start = ts;
    slack_ns = (6 * NOBJ + 64) * step_ns;
    exp_mode[1] = 2;
    for (int i = 0; i < POOL / 2; i++) arm(TMR_TGT, i, longint'(start + 10 * t - ts));
    for (int i = POOL / 2; i < POOL; i++) arm(TMR_REDELIVER, i, longint'(start + 60 * t - ts));
    while (ts < start + 50 * t) @(posedge clk);
    exp_mode[1] = 1;
    wait_timers(64'd20_000);
    exp_mode[1] = 0;
  endtask

  // Groups of one tick on each level, two owners interleaved, then a group
  // parked while its owner stalls and a later group falling due as the
  // parked ones drain
  task automatic fifo_order();
    longint unsigned t = tick_ns;
    longint unsigned delay[3] = '{160, 1000, 70000};
    longint unsigned due[3];
    longint unsigned first_due, second_due;
    int unsigned judged;
    tmr_kind_e other[3] = '{TMR_RETX, TMR_RNR, TMR_ACK};
    judged   = n_order;
    slack_ns = 32 * step_ns;
    for (int l = 0; l < 3; l++) due[l] = ts + delay[l] * t;
    for (int l = 0; l < 3; l++) begin
      for (int i = 0; i < 8; i++) begin
        arm(TMR_TXN, 8 * l + i, longint'(due[l] - ts));
        arm(other[l], i, longint'(due[l] - ts));
      end
    end
    wait_timers(64'd400_000);
    if (n_order - judged < 3 * 2 * 28) begin
      fail($sformatf("level groups judged %0d pairs", n_order - judged));
    end

    judged   = n_order;
    slack_ns = (6 * NOBJ + 64) * step_ns;
    exp_mode[2] = 2;
    first_due  = ts + 1000 * t;
    second_due = first_due + 20 * t;
    for (int i = 0; i < 8; i++) arm(TMR_TXN, i, longint'(first_due - ts));
    for (int i = 8; i < 16; i++) arm(TMR_TXN, i, longint'(second_due - ts));
    while (ts + 4 * t < second_due) @(posedge clk);
    exp_mode[2] = 1;
    wait_timers(64'd20_000);
    exp_mode[2] = 0;
    if (n_order - judged < 2 * 28 + 64) fail($sformatf("parked groups judged %0d pairs", n_order - judged));
  endtask

  // Reference drops in every order
  task automatic drop_orders();
    ref_kind_e order[6][3] = '{
        '{REF_LIST, REF_TXN, REF_SEND},
        '{REF_LIST, REF_SEND, REF_TXN},
        '{REF_TXN, REF_LIST, REF_SEND},
        '{REF_TXN, REF_SEND, REF_LIST},
        '{REF_SEND, REF_LIST, REF_TXN},
        '{REF_SEND, REF_TXN, REF_LIST}
    };
    desc_t d;
    for (int p = 0; p < 6; p++) begin
      tgt_mode = 2;
      @(posedge clk);
      while (!(tgt_valid && tgt_ready)) @(posedge clk);
      d = tgt_desc;
      tgt_mode = 0;
      send_ref(p % NREF, d, REF_SEND, 1'b1);
      send_ref((p + 1) % NREF, d, REF_SEND, 1'b1);
      send_ref((p + 2) % NREF, d, REF_SEND, 1'b0);
      for (int k = 0; k < 3; k++) begin
        if (desc[32'(d)].state != D_ALLOC) fail("descriptor freed before its last drop");
        send_ref((p + k) % NREF, d, order[p][k], 1'b0);
      end
      wait_cycles(6);
      if (desc[32'(d)].state != D_FREE) fail("descriptor not freed after its last drop");
    end
  endtask

  task automatic send_ref(int unsigned client, desc_t d, ref_kind_e kind, bit take);
    while (dref_pending[client]) @(posedge clk);
    dref_msg[client]     = '{desc: d, kind: kind, take: take};
    desc[32'(d)].busy    = 1'b1;
    dref_done[client]    = 1'b0;
    dref_pending[client] = 1'b1;
    while (!dref_done[client]) @(posedge clk);
  endtask

  // A descriptor with every send it can have queued, freed by the last drop
  task automatic deep_sends();
    desc_t d;
    tgt_mode = 2;
    @(posedge clk);
    while (!(tgt_valid && tgt_ready)) @(posedge clk);
    d = tgt_desc;
    tgt_mode = 0;
    for (int k = 0; k < SEND_MAX; k++) send_ref(k % NREF, d, REF_SEND, 1'b1);
    send_ref(0, d, REF_LIST, 1'b0);
    send_ref(1, d, REF_TXN, 1'b0);
    for (int k = 0; k < SEND_MAX; k++) begin
      if (desc[32'(d)].state != D_ALLOC) fail("descriptor freed before its last send drop");
      send_ref(k % NREF, d, REF_SEND, 1'b0);
    end
    wait_cycles(6);
    if (desc[32'(d)].state != D_FREE) fail("descriptor not freed after its last send drop");
  endtask

  // Exhaustion: the initiator side stops at the reserve, counting the
  // descriptors that admission holds as free, the target side takes the
  // rest, then everything comes back. With lower set the reserve falls to
  // the held count less under after the target offers were fetched, so the
  // initiator must take those offers back, and under descriptors that
  // admission holds come back to it.
  task automatic exhaustion(bit lower, int unsigned under = 0);
    int unsigned idle;
    int unsigned held;
    int unsigned saved_reserve;
    int unsigned returned_before;
    ref_on = 1'b0;
    held = (reserve < 3) ? reserve : 3;
    spare_on = 1'b1;
    for (int unsigned k = 0; k < held; k++) begin
      tgt_mode = 2;
      @(posedge clk);
      while (!(tgt_valid && tgt_ready)) @(posedge clk);
      tgt_mode = 0;
    end
    saved_reserve   = reserve;
    returned_before = n_returned;
    if (lower) begin
      wait_cycles(10);
      reserve         = held - under;
      cfg.tgt_reserve = (DESC_W + 1)'(reserve);
    end
    ini_mode = 2;
    idle = 0;
    while (idle < 40) begin
      @(posedge clk);
      idle = (ini_valid && ini_ready) ? 0 : idle + 1;
    end
    if (free_model() + spare_q.size() != reserve)
      fail($sformatf("initiator stopped at %0d free and %0d held, reserve %0d", free_model(),
                     spare_q.size(), reserve));
    if (32'(free_count) + spare_q.size() != reserve) fail("free count at the reserve");
    if (n_returned - returned_before != under)
      fail($sformatf("admission gave %0d descriptors back, expected %0d",
                     n_returned - returned_before, under));
    spare_on = 1'b0;
    spare_q.delete();
    reserve = saved_reserve;
    cfg.tgt_reserve = (DESC_W + 1)'(saved_reserve);
    ini_mode = 0;
    tgt_mode = 2;
    idle = 0;
    while (idle < 40) begin
      @(posedge clk);
      idle = (tgt_valid && tgt_ready) ? 0 : idle + 1;
    end
    if (free_model() != 0 || free_count != 0) fail("target side left descriptors");
    tgt_mode    = 0;
    release_all = 1'b1;
    ref_on      = 1'b1;
    while (free_model() != POOL) begin
      if (cyc > WATCHDOG) fail("release stuck");
      @(posedge clk);
    end
    ref_on      = 1'b0;
    release_all = 1'b0;
    wait_cycles(20);
  endtask

  // Every descriptor back, and the count agrees
  task automatic release_pool();
    ini_mode    = 0;
    tgt_mode    = 0;
    release_all = 1'b1;
    ref_on      = 1'b1;
    while (free_model() != POOL) @(posedge clk);
    ref_on      = 1'b0;
    release_all = 1'b0;
    wait_cycles(10);
    if (32'(free_count) != POOL) fail("free count after the release of every descriptor");
  endtask

  // Random traffic on every channel
  task automatic random_phase(int unsigned cycles, int unsigned rate);
    slack_ns = (6 * NOBJ + 64) * step_ns;
    cmd_pct  = rate;
    cmd_on   = 1'b1;
    ref_on   = 1'b1;
    ref_pct  = 50;
    ini_mode = 1;
    tgt_mode = 1;
    for (int o = 0; o < 4; o++) exp_mode[o] = (o % 2 == 0) ? 0 : 1;
    wait_cycles(cycles / 2);
    exp_mode[2] = 2;
    wait_cycles(cycles / 4);
    for (int o = 0; o < 4; o++) exp_mode[o] = 1;
    wait_cycles(cycles / 4);
    cmd_on = 1'b0;
    for (int o = 0; o < 4; o++) exp_mode[o] = 0;
    wait_cycles(40);
    for (int o = 0; o < NOBJ; o++) begin
      if (tmr[o].armed && tmr[o].far) begin
        tmr_state_t s;
        s = tmr[o];
        cancel(s.kind, (o < 3 * NUM_CONN) ? o % NUM_CONN : o - 3 * NUM_CONN);
      end
    end
  endtask

  // Phase A runs a fast timestamp across the 32-bit wrap with a 32 ns tick
  task automatic phase_a();
    reset_phase(5, 16, 0, 64'h0000_0002_FFFF_0000);
    directed_timers();
    cascade_collision();
    owner_stall();
    park_race();
    fifo_order();
    drop_orders();
    deep_sends();
    exhaustion(1'b0);
    random_phase(60_000, 12);
    ref_on   = 1'b0;
    ini_mode = 0;
    tgt_mode = 0;
    wait_timers(64'd400_000);
    release_pool();
    // Reset in the middle of traffic
    cmd_on   = 1'b1;
    ref_on   = 1'b1;
    ini_mode = 1;
    tgt_mode = 1;
    wait_cycles(3000);
  endtask

  // Phase B: 256 ns tick, explicit reserve, 32-bit wrap of expiries
  task automatic phase_b();
    reset_phase(8, 128, 5, 64'h0000_0007_FFF0_0000);
    far_pct = 0;
    directed_timers();
    fifo_order();
    exhaustion(1'b0);
    exhaustion(1'b1);
    exhaustion(1'b1, 2);
    random_phase(40_000, 12);
    ref_on   = 1'b0;
    ini_mode = 0;
    tgt_mode = 0;
    wait_timers(64'd400_000);
    release_pool();
    cmd_on   = 1'b1;
    ref_on   = 1'b1;
    ini_mode = 1;
    tgt_mode = 1;
    wait_cycles(1000);
  endtask

  // A new tick size with no timer armed realigns the wheel
  task automatic retune(int unsigned new_shift, int unsigned new_step);
    longint unsigned t;
    @(negedge clk);
    shift          = new_shift;
    step_ns        = new_step;
    tick_ns        = 64'd1 << new_shift;
    cfg.tick_shift = 5'(new_shift);
    wait_cycles(4);
    t        = tick_ns;
    slack_ns = 24 * step_ns;
    arm(TMR_RETX, 0, 10 * t);
    arm(TMR_ACK, 1, 300 * t);
    arm(TMR_TXN, 2, 1);
    arm(TMR_RNR, 3, 2000 * t);
    arm(TMR_TGT, 4, -50);
    wait_timers(64'd20_000);
  endtask

  // Phase C: a 1 ms tick, so the 32-bit time and the tick index wrap every
  // 8,192 cycles, and no level 2 exists
  task automatic phase_c();
    reset_phase(20, 1 << 19, 0, 64'h0000_0005_FFF8_0000);
    long_pct   = 0;
    far_pct    = 0;
    medium_max = 1000;
    slack_ns   = (6 * NOBJ + 64) * step_ns;
    random_phase(40_000, 10);
    ref_on   = 1'b0;
    ini_mode = 0;
    tgt_mode = 0;
    wait_timers(64'd100_000);
    release_pool();
    retune(4, 8);
  endtask

  initial begin
    trace            = $test$plusargs("trace");
    rst_n            = 1'b0;
    ts               = '0;
    step_ns          = 16;
    shift            = 5;
    tick_ns          = 32;
    slack_ns         = 0;
    cfg              = CFG_DEFAULT;
    tmr_valid        = '0;
    tmr_cmd          = '0;
    ref_valid        = '0;
    ref_msg          = '0;
    exp_ready        = '1;
    ini_ready        = 1'b0;
    tgt_ready        = 1'b0;
    cmd_on           = 1'b0;
    ref_on           = 1'b0;
    release_all      = 1'b0;
    cmd_pct          = 0;
    cancel_pct       = 10;
    long_pct         = 4;
    far_pct          = 3;
    medium_max       = 4000;
    ref_pct          = 50;
    ini_mode         = 0;
    tgt_mode         = 0;
    first_access_due = 1'b0;
    ts_load          = 1'b0;
    for (int i = 0; i < 4; i++) begin
      dir_pending[i] = 1'b0;
      dir_done[i]    = 1'b0;
      tmr_dir[i]     = 1'b0;
    end
    for (int i = 0; i < NREF; i++) begin
      dref_pending[i] = 1'b0;
      dref_done[i]    = 1'b0;
      ref_dir[i]      = 1'b0;
    end
    for (int o = 0; o < 4; o++) begin
      exp_mode[o]  = 0;
      stall_ts[o]  = 0;
      ready_cnt[o] = 0;
    end
    timers_clear();
    descs_clear();

    phase_a();
    phase_b();
    phase_c();

    if (n_exp < 1000 || n_free < 200 || n_alt == 0) begin
      fail($sformatf("too little traffic: %0d expiries, %0d frees, %0d races", n_exp, n_free, n_alt
           ));
    end
    $display(
        "cycles %0d, commands %0d, expiries %0d (strict %0d, races %0d, ordered pairs %0d), allocations %0d, frees %0d, messages %0d, given back %0d",
        cyc, n_cmd, n_exp, n_strict, n_alt, n_order, n_alloc, n_free, n_ref, n_returned);
    $display("TEST PASSED");
    $finish;
  end

endmodule
