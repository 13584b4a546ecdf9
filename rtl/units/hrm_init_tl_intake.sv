// =============================================================================
// hrm_init_tl_intake.sv : ULP request intake, RSN assignment and queueing
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_intake
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    parameter  int unsigned MTU      = 9216,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned DIW      = $clog2(POOL)
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,
    input logic  init_ok_i,

    // ULP requests
    input  logic     push_valid_i,
    output logic     push_ready_o,
    input  ini_req_t push_i,
    input  logic     pull_valid_i,
    output logic     pull_ready_o,
    input  ini_req_t pull_i,

    // Free descriptors, and pulls returned to the pool
    input  logic             alloc_valid_i,
    output logic             alloc_ready_o,
    input  desc_t            alloc_desc_i,
    output logic  [DESC_W:0] alloc_spare_o,
    input  logic             freed_pull_i,

    // tx_ctx client
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output ctx_op_e ctx_req_op_o,
    output conn_t   ctx_req_conn_o,
    output tx_ctx_t ctx_req_wdata_o,
    input  logic    ctx_rsp_valid_i,
    input  tx_ctx_t ctx_rsp_data_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o,

    // Descriptor store
    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    // Transaction timer arms; the load names the descriptor of the next
    output logic           tmr_valid_o,
    input  logic           tmr_ready_i,
    output tmr_cmd_t       tmr_cmd_o,
    output logic           tmr_load_o,
    output logic [DIW-1:0] tmr_load_desc_o,

    // New transaction for completion ordering
    output logic           app_valid_o,
    input  logic           app_ready_i,
    output logic [DIW-1:0] app_desc_o,
    output logic [CIW-1:0] app_conn_o,
    output logic           app_ordered_o,
    output logic           app_pull_o,
    output tag_t           app_tag_o,
    output len_t           app_len_o,

    // Pull mark of a descriptor, for the pull cap
    output logic           pb_valid_o,
    input  logic           pb_ready_i,
    output logic [DIW-1:0] pb_desc_o,

    // Refused requests
    output logic     bad_valid_o,
    input  logic     bad_ready_i,
    output ini_cpl_t bad_o
);

  // A LOCK waits in the store behind the scheduler's and the acknowledgment
  // processor's requests of its bank, often more than eight cycles, so
  // eight LOCKs are kept in flight to hold one request every two cycles.
  localparam int unsigned WAIT_DEPTH = 8;
  localparam int unsigned JOIN_MAX = 8;
  localparam int unsigned MAX_LEN = MTU - HDR_DATA_B;
  // A request is accepted only with a descriptor set aside for it and for
  // every request ahead of it, so the prefetch covers the wait list, the
  // issue queue and the refill loop
  localparam int unsigned PF_DEPTH = 16;

  typedef struct packed {
    ini_req_t req;
    logic     is_pull;
  } entry_t;

  // ===========================================================================
  // Descriptor prefetch
  // ===========================================================================

  logic pf_valid, pf_pop, pf_in_ready;
  logic [               DIW-1:0] pf_desc;
  logic [$clog2(PF_DEPTH+1)-1:0] pf_count;

  assign alloc_ready_o = init_ok_i && pf_in_ready;
  assign alloc_spare_o = (DESC_W + 1)'(pf_count);

  hrm_fifo #(
      .DEPTH(PF_DEPTH),
      .WIDTH(DIW)
  ) u_pf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_valid_i && alloc_ready_o),
      .in_ready_o (pf_in_ready),
      .in_data_i  (alloc_desc_i[DIW-1:0]),
      .out_valid_o(pf_valid),
      .out_ready_i(pf_pop),
      .out_data_o (pf_desc),
      .count_o    (pf_count)
  );

  // ===========================================================================
  // Acceptance: push and pull in turn, refusals of range and length at once
  // ===========================================================================

  logic [DESC_W:0] cap, pull_cnt_q;
  logic push_pre_bad, pull_pre_bad;
  logic i1_in_ready, bad_room, e2_bad_push;
  logic [1:0] acc_req, acc_grant;
  logic acc_open, acc_fire, acc_good, acc_pull, acc_bad;
  ini_req_t acc_r;

  assign cap = (cfg_i.pull_cap == '0) ? (DESC_W + 1)'(POOL / 2) : cfg_i.pull_cap;

  function automatic logic pre_bad(conn_t c, len_t l);
    return (int'(c) >= int'(NUM_CONN)) || (int'(l) > int'(MAX_LEN));
  endfunction

  assign push_pre_bad = pre_bad(push_i.conn, push_i.len);
  assign pull_pre_bad = pre_bad(pull_i.conn, pull_i.len);

  // A request is taken only with a descriptor set aside for it (desc_room)
  logic desc_room;

  assign acc_req[0] = push_valid_i && (push_pre_bad ? bad_room : (i1_in_ready && desc_room));
  assign acc_req[1] = pull_valid_i && (pull_pre_bad ? bad_room :
                                       (i1_in_ready && desc_room && (pull_cnt_q < cap)));

  hrm_rr_arb #(
      .N(2)
  ) u_acc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (acc_req),
      .advance_i(acc_fire),
      .grant_o  (acc_grant)
  );

  assign acc_open     = init_ok_i && cfg_i.enable;
  assign acc_fire     = acc_open && (acc_req != '0);
  assign push_ready_o = acc_open && acc_grant[0];
  assign pull_ready_o = acc_open && acc_grant[1];
  assign acc_pull     = acc_grant[1];
  assign acc_r        = acc_pull ? pull_i : push_i;
  assign acc_bad      = acc_fire && (acc_pull ? pull_pre_bad : push_pre_bad);
  assign acc_good     = acc_fire && !acc_bad;

  // ===========================================================================
  // Issue: LOCK unless this unit already holds or awaits the connection
  // ===========================================================================

  logic i1_valid, i1_pop;
  logic   [$bits(entry_t)-1:0] i1_raw;
  entry_t                      i1;
  logic   [           CIW-1:0] i1_conn;
  logic   [               1:0] i1_count;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(entry_t))
  ) u_i1 (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (acc_good),
      .in_ready_o (i1_in_ready),
      .in_data_i  ({acc_r, acc_pull}),
      .out_valid_o(i1_valid),
      .out_ready_i(i1_pop),
      .out_data_o (i1_raw),
      .count_o    (i1_count)
  );

  assign i1      = entry_t'(i1_raw);
  assign i1_conn = i1.req.conn[CIW-1:0];

  // Requests behind a LOCK, oldest first. An attached entry follows an
  // older entry of its own connection and commits under the same LOCK.
  entry_t                  w_ent_q    [WAIT_DEPTH];
  logic   [WAIT_DEPTH-1:0] w_attach_q;
  logic [$clog2(WAIT_DEPTH)-1:0] w_wr_q, w_rd_q, w_young;
  logic [$clog2(WAIT_DEPTH+1)-1:0] w_count_q;

  logic held_valid_q, held_wake_q;
  logic    [CIW-1:0] held_conn_q;
  tx_ctx_t           work_q;
  logic    [    4:0] run_cnt_q;

  logic conflict, young_same, run_ok, desc_ok, issue_fire, attach, w_push;
  logic direct_ok, direct_take, lock_take, attach_take, next_same, wb;

  assign w_young = w_wr_q - 1'b1;

  always_comb begin
    logic [$clog2(WAIT_DEPTH)-1:0] idx;
    conflict = held_valid_q && (held_conn_q == i1_conn);
    idx      = w_rd_q;
    for (int unsigned i = 0; i < WAIT_DEPTH; i++) begin
      if ((int'(w_count_q) > i) && (w_ent_q[idx].req.conn[CIW-1:0] == i1_conn)) begin
        conflict = 1'b1;
      end
      idx = idx + 1'b1;
    end
  end

  // A run of requests for one connection is bounded, so a LOCK is never
  // held for long while the scheduler waits
  assign run_ok = (run_cnt_q < 5'(JOIN_MAX));
  assign young_same = (w_count_q != '0) && (w_ent_q[w_young].req.conn[CIW-1:0] == i1_conn);

  // Every entry behind a LOCK has a prefetched descriptor waiting, so a
  // LOCK is never held while the free list is empty
  assign desc_ok = int'(pf_count) > int'(w_count_q);

  // An accepted request never waits on the free list. Left waiting there it
  // could meet a teardown or the retry limit before its commit, and would
  // then be refused although it was accepted first.
  assign desc_room = int'(pf_count) > (int'(i1_count) + int'(w_count_q));

  assign ctx_req_valid_o = i1_valid && !conflict && desc_ok && (int'(w_count_q) < WAIT_DEPTH);
  assign ctx_req_op_o = CTX_LOCK;
  assign ctx_req_conn_o = conn_t'(i1_conn);
  assign ctx_req_wdata_o = '0;
  assign issue_fire = ctx_req_valid_o && ctx_req_ready_i;
  assign attach = i1_valid && young_same && run_ok && desc_ok && (int'(w_count_q) < WAIT_DEPTH);
  assign w_push = issue_fire || attach;

  // With nothing waiting, a request for the held connection commits at once
  assign direct_ok = i1_valid && held_valid_q && (held_conn_q == i1_conn) &&
                     (w_count_q == '0) && run_ok && desc_ok;

  assign i1_pop = w_push || direct_take;

  // ===========================================================================
  // Commit: checks, RSN, queue append; one request per cycle
  // ===========================================================================

  logic e2_valid_q, e2_done;
  logic e2_good_q, e2_pull_q, e2_lk_q;
  logic st_done_q, lk_done_q, tmr_done_q, app_done_q, pb_done_q, bad_done_q;
  logic         [DIW-1:0] e2_desc_q;
  desc_static_t           e2_static_q;
  desc_t                  e2_lk_desc_q;
  tmr_cmd_t               e2_tmr_q;
  ini_cpl_t               e2_bad_q;
  logic                   e2_free;

  logic st_ok, lk_ok, tmr_ok, app_ok, pb_ok, bad_ok;

  assign st_ok   = !e2_good_q || st_done_q || st_wr_ready_i;
  assign lk_ok   = !e2_good_q || !e2_lk_q || lk_done_q || lk_wr_ready_i;
  assign tmr_ok  = !e2_good_q || !e2_pull_q || tmr_done_q || tmr_ready_i;
  assign app_ok  = !e2_good_q || app_done_q || app_ready_i;
  assign pb_ok   = !e2_good_q || !e2_pull_q || pb_done_q || pb_ready_i;
  assign bad_ok  = e2_good_q || bad_done_q || e2_bad_push;
  assign e2_done = e2_valid_q && st_ok && lk_ok && tmr_ok && app_ok && pb_ok && bad_ok;
  assign e2_free = !e2_valid_q || e2_done;

  // Write back the held connection once no request of it follows
  logic wakeq_in_ready, rspq_valid;
  tx_ctx_t rspq_ctx;
  logic head_attach;

  assign head_attach = (w_count_q != '0) && w_attach_q[w_rd_q];
  assign next_same = head_attach || direct_ok;
  assign direct_take = direct_ok && e2_free;
  assign attach_take = head_attach && e2_free;
  assign wb = held_valid_q && e2_free && !next_same && (!held_wake_q || wakeq_in_ready);
  assign lock_take = (w_count_q != '0) && !w_attach_q[w_rd_q] && rspq_valid &&
                     (!held_valid_q || wb) && e2_free;

  // Request and context for this cycle's commit
  entry_t c_ent;
  tx_ctx_t c_ctx, c_new;
  logic c_take, c_ok, c_to_pull, c_wake;
  list_t c_q;
  seq_t  c_rsn;

  assign c_take = direct_take || attach_take || lock_take;
  assign c_ent  = direct_take ? i1 : w_ent_q[w_rd_q];
  assign c_ctx  = lock_take ? rspq_ctx : work_q;

  always_comb begin
    c_ok      = (c_ctx.state == CONN_OPEN) && (c_ctx.gen == c_ent.req.gen);
    c_rsn     = c_ctx.next_rsn;
    c_to_pull = c_ent.is_pull && !c_ctx.ordered;
    c_q       = c_to_pull ? c_ctx.pull_q : c_ctx.push_q;
    c_wake    = 1'b0;
    c_new     = c_ctx;
    if (c_ok) begin
      c_new.next_rsn = c_rsn + 1'b1;
      if (c_q.valid) begin
        c_q.tail = desc_t'(pf_desc);
      end else begin
        c_q = '{valid: 1'b1, head: desc_t'(pf_desc), tail: desc_t'(pf_desc)};
        if (!c_to_pull) c_new.push_q_head_pull = c_ent.is_pull;
      end
      if (c_to_pull) c_new.pull_q = c_q;
      else c_new.push_q = c_q;
      if ((c_ctx.sched == SCH_IDLE) || (c_ctx.sched == SCH_BLOCKED)) begin
        c_new.sched = SCH_RING;
        c_wake      = 1'b1;
      end
    end
  end

  assign pf_pop = c_take && c_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_valid_q   <= 1'b0;
      e2_good_q    <= 1'b0;
      e2_pull_q    <= 1'b0;
      e2_lk_q      <= 1'b0;
      st_done_q    <= 1'b0;
      lk_done_q    <= 1'b0;
      tmr_done_q   <= 1'b0;
      app_done_q   <= 1'b0;
      pb_done_q    <= 1'b0;
      bad_done_q   <= 1'b0;
      held_valid_q <= 1'b0;
      held_wake_q  <= 1'b0;
      held_conn_q  <= '0;
    end else begin
      // Port handshakes of the request in stage 2
      if (e2_done || !e2_valid_q) begin
        st_done_q  <= 1'b0;
        lk_done_q  <= 1'b0;
        tmr_done_q <= 1'b0;
        app_done_q <= 1'b0;
        pb_done_q  <= 1'b0;
        bad_done_q <= 1'b0;
      end else begin
        if (st_wr_valid_o && st_wr_ready_i) st_done_q <= 1'b1;
        if (lk_wr_valid_o && lk_wr_ready_i) lk_done_q <= 1'b1;
        if (tmr_valid_o && tmr_ready_i) tmr_done_q <= 1'b1;
        if (app_valid_o && app_ready_i) app_done_q <= 1'b1;
        if (pb_valid_o && pb_ready_i) pb_done_q <= 1'b1;
        if (e2_bad_push) bad_done_q <= 1'b1;
      end

      if (c_take) begin
        e2_valid_q <= 1'b1;
        e2_good_q  <= c_ok;
        e2_pull_q  <= c_ent.is_pull;
        e2_lk_q    <= c_ok && c_q.valid && (c_to_pull ? c_ctx.pull_q.valid : c_ctx.push_q.valid);
      end else if (e2_done) begin
        e2_valid_q <= 1'b0;
      end

      // Held connection
      if (c_take) begin
        held_valid_q <= 1'b1;
        held_conn_q  <= c_ent.req.conn[CIW-1:0];
        held_wake_q  <= (!lock_take && held_wake_q) || c_wake;
      end else if (wb) begin
        held_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_take) begin
      work_q <= c_new;
      e2_desc_q <= pf_desc;
      e2_lk_desc_q <= (c_to_pull ? c_ctx.pull_q.tail : c_ctx.push_q.tail);
      e2_static_q <= '{
          kind: c_ent.is_pull ? DK_PULL_REQ : DK_PUSH,
          conn: c_ent.req.conn,
          gen: c_ctx.gen,
          ordered: c_ctx.ordered,
          rsn: c_rsn,
          tag: c_ent.req.tag,
          ulp_hdr: c_ent.req.ulp_hdr,
          addr: c_ent.is_pull ? '0 : c_ent.req.addr,
          len: c_ent.is_pull ? '0 : c_ent.req.len,
          pull_len: c_ent.is_pull ? c_ent.req.len : '0,
          error: 1'b0,
          cie: 1'b0,
          code: '0,
          peer_handle: '0
      };
      e2_tmr_q <= '{
          op: TMR_ARM,
          kind: TMR_TXN,
          index: CONN_W'(pf_desc),
          gen: c_ctx.gen,
          expiry: now_i + cfg_i.txn_timeout_ns
      };
      e2_bad_q <= '{
          conn: c_ent.req.conn,
          tag: c_ent.req.tag,
          is_pull: c_ent.is_pull,
          status: CPL_BAD_REQ,
          code: '0,
          len: c_ent.is_pull ? '0 : c_ent.req.len
      };
    end
  end

  // Stage 2 ports, each held until taken
  assign st_wr_valid_o = e2_valid_q && e2_good_q && !st_done_q;
  assign st_wr_desc_o  = desc_t'(e2_desc_q);
  assign st_wr_data_o  = e2_static_q;
  assign lk_wr_valid_o = e2_valid_q && e2_good_q && e2_lk_q && !lk_done_q;
  assign lk_wr_desc_o  = e2_lk_desc_q;
  assign lk_wr_next_o  = desc_t'(e2_desc_q);
  assign tmr_valid_o   = e2_valid_q && e2_good_q && e2_pull_q && !tmr_done_q;
  assign tmr_cmd_o     = e2_tmr_q;
  assign app_valid_o   = e2_valid_q && e2_good_q && !app_done_q;
  assign app_desc_o    = e2_desc_q;
  assign app_conn_o    = e2_static_q.conn[CIW-1:0];
  assign app_ordered_o = e2_static_q.ordered;
  assign app_pull_o    = e2_pull_q;
  assign app_tag_o     = e2_static_q.tag;
  assign app_len_o     = e2_pull_q ? e2_static_q.pull_len : e2_static_q.len;
  assign pb_valid_o    = e2_valid_q && e2_good_q && e2_pull_q && !pb_done_q;
  assign pb_desc_o     = e2_desc_q;

  // Descriptor of the arm that stage 2 loads, for its timer mark
  assign tmr_load_o      = c_take;
  assign tmr_load_desc_o = pf_desc;

  // ===========================================================================
  // Write-back and wake
  // ===========================================================================

  logic           wakeq_valid;
  logic [CIW-1:0] wakeq_conn;
  logic [    1:0] wakeq_count;

  assign ctx_wr_valid_o = wb;
  assign ctx_wr_conn_o  = conn_t'(held_conn_q);
  assign ctx_wr_data_o  = work_q;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(CIW)
  ) u_wakeq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wb && held_wake_q),
      .in_ready_o (wakeq_in_ready),
      .in_data_i  (held_conn_q),
      .out_valid_o(wakeq_valid),
      .out_ready_i(wake_ready_i),
      .out_data_o (wakeq_conn),
      .count_o    (wakeq_count)
  );

  assign wake_valid_o = wakeq_valid;
  assign wake_conn_o  = conn_t'(wakeq_conn);

  // ===========================================================================
  // Refusals: the commit stage has priority over range and length refusals
  // ===========================================================================

  logic badq_in_ready, badq_in_valid;
  ini_cpl_t                        badq_in;
  logic     [$bits(ini_cpl_t)-1:0] badq_out;
  logic     [                 1:0] badq_count;

  assign e2_bad_push = e2_valid_q && !e2_good_q && !bad_done_q && badq_in_ready;
  assign bad_room = badq_in_ready && !(e2_valid_q && !e2_good_q && !bad_done_q);
  assign badq_in_valid = e2_bad_push || acc_bad;
  assign badq_in = e2_bad_push ? e2_bad_q : '{
          conn: acc_r.conn,
          tag: acc_r.tag,
          is_pull: acc_pull,
          status: CPL_BAD_REQ,
          code: '0,
          len: acc_pull ? '0 : acc_r.len
      };

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(ini_cpl_t))
  ) u_badq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (badq_in_valid),
      .in_ready_o (badq_in_ready),
      .in_data_i  (badq_in),
      .out_valid_o(bad_valid_o),
      .out_ready_i(bad_ready_i),
      .out_data_o (badq_out),
      .count_o    (badq_count)
  );

  assign bad_o = ini_cpl_t'(badq_out);

  // ===========================================================================
  // Counters and the wait list
  // ===========================================================================

  logic c_bad_pull;

  assign c_bad_pull = c_take && !c_ok && c_ent.is_pull;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pull_cnt_q <= '0;
      run_cnt_q  <= '0;
      w_wr_q     <= '0;
      w_rd_q     <= '0;
      w_count_q  <= '0;
    end else begin
      pull_cnt_q <= pull_cnt_q + (DESC_W + 1)'(acc_good && acc_pull) -
                    (DESC_W + 1)'(c_bad_pull) - (DESC_W + 1)'(freed_pull_i);

      if (issue_fire) begin
        run_cnt_q <= '0;
      end else if (attach || direct_take) begin
        run_cnt_q <= run_cnt_q + 1'b1;
      end
      if (w_push) begin
        w_wr_q <= w_wr_q + 1'b1;
      end
      if (attach_take || lock_take) begin
        w_rd_q <= w_rd_q + 1'b1;
      end
      w_count_q <= w_count_q + $bits(
          w_count_q
      )'(w_push) - $bits(
          w_count_q
      )'(attach_take || lock_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_push) begin
      w_ent_q[w_wr_q]    <= i1;
      w_attach_q[w_wr_q] <= !issue_fire;
    end
  end

  // LOCK responses, in request order, taken by the LOCK entries in order.
  // Eight contexts pass the array limit, so they sit behind the RAM wrapper.
  logic [     $bits(tx_ctx_t)-1:0] rspq_raw;
  logic                            rspq_in_ready;
  logic [$clog2(WAIT_DEPTH+1)-1:0] rspq_count;

  hrm_fifo_ram #(
      .DEPTH(WAIT_DEPTH),
      .WIDTH($bits(tx_ctx_t))
  ) u_rspq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ctx_rsp_valid_i),
      .in_ready_o (rspq_in_ready),
      .in_data_i  (ctx_rsp_data_i),
      .out_valid_o(rspq_valid),
      .out_ready_i(lock_take),
      .out_data_o (rspq_raw),
      .count_o    (rspq_count)
  );

  assign rspq_ctx = tx_ctx_t'(rspq_raw);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_wait_pow2, (WAIT_DEPTH & (WAIT_DEPTH - 1)) == 0, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_room, ctx_rsp_valid_i |-> rspq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_bound, int'(rspq_count) <= int'(w_count_q), clk_i, rst_ni)
  `HRM_ASSERT(a_attach_held,
              attach_take |-> held_valid_q && (held_conn_q == w_ent_q[w_rd_q].req.conn[CIW-1:0]),
              clk_i, rst_ni)
  `HRM_ASSERT(a_pf_for_commit, pf_pop |-> pf_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_i1_bound, i1_count <= 2'd2, clk_i, rst_ni)
  `HRM_ASSERT(a_no_ready_before_init,
              (push_ready_o || pull_ready_o || alloc_ready_o) |-> init_ok_i, clk_i, rst_ni)
  `HRM_ASSERT(a_no_ready_disabled, (push_ready_o || pull_ready_o) |-> cfg_i.enable, clk_i, rst_ni)
  `HRM_ASSERT(a_wb_after_link, wb |-> !(e2_valid_q && !e2_done), clk_i, rst_ni)
  `HRM_ASSERT(a_badq_bound, badq_count <= 2'd2, clk_i, rst_ni)
  `HRM_ASSERT(a_wakeq_bound, wakeq_count <= 2'd2, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, ctx_req_conn_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_o, st_wr_ready_i, {st_wr_desc_o, st_wr_data_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_wr, lk_wr_valid_o, lk_wr_ready_i, {lk_wr_desc_o, lk_wr_next_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_app, app_valid_o, app_ready_i, {app_desc_o, app_conn_o, app_len_o},
                        clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_conn_o, clk_i, rst_ni)

endmodule
