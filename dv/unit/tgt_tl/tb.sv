// =============================================================================
// tb.sv : target transaction layer unit testbench
// =============================================================================

// Model arithmetic mixes int with narrower fields, and both reset and the
// class driver drive the stream inputs
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off MULTIDRIVEN */
module tb;
  import hrm_pkg::*;

  parameter int NUM_CONN = 16;
  parameter int POOL = 64;
  parameter int DATA_WIN = 64;
  parameter int REQ_WIN = 32;
  parameter int DATA_W = 256;
  parameter int TGT_SLOTS = 8;
  parameter int CYCLES = 150000;

  localparam int BYTES = DATA_W / 8;
  localparam int RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN);
  localparam int TX_CTX_W = $bits(tx_ctx_t);
  localparam longint TS0 = 64'h0000_0003_0000_0000;
  localparam int SEQ_MASK = 24'hFFFFFF;

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // Receive context operations, as the specification names them
  typedef enum logic [3:0] {
    Q_PUSH_ACC = 4'd0,
    Q_PUSH_RNR = 4'd1,
    Q_PUSH_CIE = 4'd2,
    Q_ACC = 4'd3,
    Q_PULL_RNR = 4'd4,
    Q_REDLV = 4'd5,
    Q_CIE_AGAIN = 4'd6,
    Q_FILL = 4'd7,
    Q_FILL_DUP = 4'd8,
    Q_CLOSE = 4'd9,
    Q_PULL_ANS = 4'd10,
    Q_PULL_TMO = 4'd11,
    Q_PULL_PASS = 4'd12
  } qop_e;

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  logic [63:0] ts;
  cfg_t cfg;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign ts = TS0 + 64'(cycle) * 2;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endfunction

  initial begin
    cfg                = CFG_DEFAULT;
    cfg.ack_count_thr  = 8'd3;
    cfg.tgt_timeout_ns = 32'd6000;
    cfg.rnr_min_ns     = 32'd400;
  end

  // ===========================================================================
  // DUT
  // ===========================================================================

  logic rx_valid = 0, rx_ready, rx_last = 0;
  logic         [DATA_W-1:0] rx_data = '0;
  logic         [ BYTES-1:0] rx_keep = '0;
  rx_pkt_meta_t              rx_meta = '0;
  logic                      rx_ack_req = 0;
  logic                      rx_probe = 0;
  logic                      td_done = 0;
  conn_t                     td_conn = '0;
  logic                      push_slot_ret;
  logic req_valid, req_ready = 0, req_last;
  logic          [DATA_W-1:0] req_data;
  logic          [ BYTES-1:0] req_keep;
  tgt_req_meta_t              req_meta;
  logic rsp_valid = 0, rsp_ready;
  tgt_rsp_t rsp = '0;
  logic rel_valid, rel_ready = 0;
  tgt_rel_t rel;
  logic acc_valid = 0, acc_ready;
  accept_t acc = '0;
  logic acc_ack_req = 0;
  logic st_wr_valid, st_wr_ready = 0, st_rd_valid, st_rd_ready = 0, st_rsp_valid = 0;
  desc_t st_wr_desc, st_rd_desc;
  desc_static_t st_wr_data, st_rsp_data = '0;
  logic lk_wr_valid, lk_wr_ready = 0;
  desc_t lk_wr_desc, lk_wr_next;
  logic wake_valid, wake_ready = 0;
  conn_t wake_conn;
  logic tmr_valid, tmr_ready = 0;
  tmr_cmd_t tmr_cmd;
  logic exp_valid = 0, exp_ready;
  tmr_exp_t exp_in = '0;
  logic ref_valid, ref_ready = 0;
  ref_msg_t ref_msg;
  logic     freed_valid = 0;
  desc_t    freed_desc = '0;
  logic ack_valid, ack_ready = 0;
  ack_req_t              ack;
  logic     [ST_NUM-1:0] stat_inc;

  logic [1:0] rc_req_valid, rc_req_ready, rc_rsp_valid, rc_wr_valid;
  ctx_op_e [1:0] rc_req_op;
  conn_t [1:0] rc_req_conn, rc_wr_conn;
  logic [1:0][RX_CTX_W-1:0] rc_req_wdata, rc_rsp_data, rc_wr_data;
  logic [0:0] tc_req_valid, tc_req_ready, tc_rsp_valid, tc_wr_valid;
  ctx_op_e [0:0] tc_req_op;
  conn_t [0:0] tc_req_conn, tc_wr_conn;
  tx_ctx_t tc_req_wdata_t, tc_rsp_data_t, tc_wr_data_t;
  logic [0:0][TX_CTX_W-1:0] tc_req_wdata, tc_rsp_data, tc_wr_data;
  logic rinit, tinit;

  assign tc_req_wdata[0] = tc_req_wdata_t;
  assign tc_wr_data[0]   = tc_wr_data_t;
  assign tc_rsp_data_t   = tx_ctx_t'(tc_rsp_data[0]);

  // Packets admitted to the class stream, counted as the parser does
  logic [7:0] admits = '0;

  hrm_tgt_tl #(
      .NUM_CONN (NUM_CONN),
      .POOL     (POOL),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .DATA_W   (DATA_W),
      .TGT_SLOTS(TGT_SLOTS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ts_i            (ts),
      .rx_valid_i      (rx_valid),
      .rx_ready_o      (rx_ready),
      .rx_data_i       (rx_data),
      .rx_keep_i       (rx_keep),
      .rx_last_i       (rx_last),
      .rx_meta_i       (rx_meta),
      .rx_ack_req_i    (rx_ack_req),
      .rx_probe_i      (rx_probe),
      .push_slot_ret_o (push_slot_ret),
      .rx_admits_i     (admits),
      .req_valid_o     (req_valid),
      .req_ready_i     (req_ready),
      .req_data_o      (req_data),
      .req_keep_o      (req_keep),
      .req_last_o      (req_last),
      .req_meta_o      (req_meta),
      .rsp_valid_i     (rsp_valid),
      .rsp_ready_o     (rsp_ready),
      .rsp_i           (rsp),
      .rel_valid_o     (rel_valid),
      .rel_ready_i     (rel_ready),
      .rel_o           (rel),
      .acc_valid_i     (acc_valid),
      .acc_ready_o     (acc_ready),
      .acc_i           (acc),
      .acc_ack_req_i   (acc_ack_req),
      .td_done_i       (td_done),
      .td_conn_i       (td_conn),
      .rctx_req_valid_o(rc_req_valid[0]),
      .rctx_req_ready_i(rc_req_ready[0]),
      .rctx_req_op_o   (rc_req_op[0]),
      .rctx_req_conn_o (rc_req_conn[0]),
      .rctx_req_wdata_o(rc_req_wdata[0]),
      .rctx_rsp_valid_i(rc_rsp_valid[0]),
      .rctx_rsp_data_i (rc_rsp_data[0]),
      .rctx_wr_valid_o (rc_wr_valid[0]),
      .rctx_wr_conn_o  (rc_wr_conn[0]),
      .rctx_wr_data_o  (rc_wr_data[0]),
      .tctx_req_valid_o(tc_req_valid[0]),
      .tctx_req_ready_i(tc_req_ready[0]),
      .tctx_req_op_o   (tc_req_op[0]),
      .tctx_req_conn_o (tc_req_conn[0]),
      .tctx_req_wdata_o(tc_req_wdata_t),
      .tctx_rsp_valid_i(tc_rsp_valid[0]),
      .tctx_rsp_data_i (tc_rsp_data_t),
      .tctx_wr_valid_o (tc_wr_valid[0]),
      .tctx_wr_conn_o  (tc_wr_conn[0]),
      .tctx_wr_data_o  (tc_wr_data_t),
      .st_wr_valid_o   (st_wr_valid),
      .st_wr_ready_i   (st_wr_ready),
      .st_wr_desc_o    (st_wr_desc),
      .st_wr_data_o    (st_wr_data),
      .st_rd_valid_o   (st_rd_valid),
      .st_rd_ready_i   (st_rd_ready),
      .st_rd_desc_o    (st_rd_desc),
      .st_rsp_valid_i  (st_rsp_valid),
      .st_rsp_data_i   (st_rsp_data),
      .lk_wr_valid_o   (lk_wr_valid),
      .lk_wr_ready_i   (lk_wr_ready),
      .lk_wr_desc_o    (lk_wr_desc),
      .lk_wr_next_o    (lk_wr_next),
      .wake_valid_o    (wake_valid),
      .wake_ready_i    (wake_ready),
      .wake_conn_o     (wake_conn),
      .tmr_valid_o     (tmr_valid),
      .tmr_ready_i     (tmr_ready),
      .tmr_cmd_o       (tmr_cmd),
      .exp_valid_i     (exp_valid),
      .exp_ready_o     (exp_ready),
      .exp_i           (exp_in),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_msg),
      .freed_valid_i   (freed_valid),
      .freed_desc_i    (freed_desc),
      .ack_valid_o     (ack_valid),
      .ack_ready_i     (ack_ready),
      .ack_o           (ack),
      .stat_inc_o      (stat_inc)
  );

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (RX_CTX_W),
      .CLIENTS    (2),
      .LAT_MIN    (1),
      .LAT_MAX    (4),
      .READY_PCT  (80),
      .STALL_PCT  (20),
      .INIT_CYCLES(24),
      .LOG        (1'b1)
  ) u_rx_store (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(rc_req_valid),
      .req_ready_o(rc_req_ready),
      .req_op_i   (rc_req_op),
      .req_conn_i (rc_req_conn),
      .req_wdata_i(rc_req_wdata),
      .rsp_valid_o(rc_rsp_valid),
      .rsp_data_o (rc_rsp_data),
      .wr_valid_i (rc_wr_valid),
      .wr_conn_i  (rc_wr_conn),
      .wr_data_i  (rc_wr_data),
      .init_done_o(rinit)
  );

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (TX_CTX_W),
      .CLIENTS    (1),
      .LAT_MIN    (1),
      .LAT_MAX    (4),
      .READY_PCT  (80),
      .STALL_PCT  (20),
      .INIT_CYCLES(24),
      .LOG        (1'b0)
  ) u_tx_store (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(tc_req_valid),
      .req_ready_o(tc_req_ready),
      .req_op_i   (tc_req_op),
      .req_conn_i (tc_req_conn),
      .req_wdata_i(tc_req_wdata),
      .rsp_valid_o(tc_rsp_valid),
      .rsp_data_o (tc_rsp_data),
      .wr_valid_i (tc_wr_valid),
      .wr_conn_i  (tc_wr_conn),
      .wr_data_i  (tc_wr_data),
      .init_done_o(tinit)
  );

  // ===========================================================================
  // Reference state
  // ===========================================================================

  typedef struct {
    qop_e        op;
    int          conn,    gen, psn, rsn, code;
    logic [31:0] handle;
    logic [63:0] t1;
    int          arrival;
    logic [31:0] retry;
    bit          ack_req;
  } xop_t;

  typedef enum int {
    P_FREE,
    P_CLASS,
    P_AT_ULP,
    P_ANSWERED,
    P_PARKED,
    P_APPENDED,
    P_RELEASED
  } pst_e;

  typedef struct {
    pst_e st;
    rx_pkt_meta_t meta;
    int answer;  // 0 accept, 1 RNR, 2 CIE, 3 timeout
    logic [63:0] addr;
    int len, code;
    bit cancel_seen, txn_seen, list_seen, st_seen, appended;
    bit accepted;  // answered TRSP_ACCEPT while at the ULP
    bit tmo_pushed;  // target timer started for the next delivery
    bit shown;  // first beat of this delivery presented on req_*
    bit spilled;  // target timer moved to the wheel
    bit kept;  // timed out on an ordered connection, still on its list
    bit orphan;  // kept, but of a generation gone before it was listed
    bit cancel_owed;  // answered with its timer on the wheel
    longint tmo_deadline;
    longint rnr_ts;
    int delay_us;
    int redeliveries;
  } pull_t;

  word_t  rmdl     [NUM_CONN];
  int     gens     [NUM_CONN];
  bit     ordered_c[NUM_CONN];
  xop_t   xpend    [       $];  // expected operations not yet issued
  xop_t   xcommit  [       $];  // issued, in store order
  longint rsp_cyc_q[       $];
  ack_req_t exp_ack[$], got_ack[$];
  pull_t        pulls         [    POOL];
  // Parked pulls of each ordered connection in RSN order, the head
  // re-delivered first, and those whose delay passed behind the head
  int           plist         [NUM_CONN] [$];
  bit           pdue          [    POOL];
  desc_static_t st_mem        [    POOL];
  desc_t        links         [    POOL];
  int           appended_order[NUM_CONN] [$];
  int n_ord_timeout;
  int n_push_ans, n_slot_ret, n_rel, n_redeliver, n_timeout, n_stale, n_pull_acc, n_spill;
  int n_tmr_stale, n_tmr_stale_stat;
  int n_list_due, n_list_kick, n_list_max;
  int n_pass, n_pass_step, n_pass_left, n_pass_behind;
  int n_orphan, n_orphan_left;
  int      free_descs  [       $];
  bit      acc_on = 0;
  int      wake_owed   [NUM_CONN];
  tx_ctx_t locked      [NUM_CONN];
  int      n_push_sent;
  bit      fast = 0;  // rate case: every port ready, answers at once
  bit      late = 0;  // race case: answers near the target timeout
  int      n_ans_first, n_tmr_first;
  bit      rnr_first = 0;  // rate case: a pull is refused once, then accepted
  longint ev_dlv[$], ev_ans[$], ev_app[$], ev_rel[$], ev_rnr[$];

  // CIE records: a push answered TRSP_CIE on an open connection of its
  // generation, until its fill or the teardown of its connection
  typedef struct {
    int conn, gen, psn, rsn, code;
    bit filling;
  } rec_t;

  rec_t recs[$];
  int   n_rec_freed, n_cie_ans, n_fill, n_fill_dup, n_again, n_dup_stat;
  longint dup_cycle = -1;  // cycle of the last fill taken without a record
  bit   cie_fill_on = 1;
  bit   cie_all = 0;  // the ULP answers every push TRSP_CIE
  bit   hold_ans = 0;  // the ULP holds its answers back

  function automatic int rec_find(int conn, int gen, int psn);
    foreach (recs[i])
    if (recs[i].conn == conn && recs[i].gen == gen && recs[i].psn == (psn & SEQ_MASK)) return i;
    return -1;
  endfunction

  function automatic int eff_dwin(word_t w);
    return (w.c.data_win == 0 || w.c.data_win > DATA_WIN) ? DATA_WIN : int'(w.c.data_win);
  endfunction

  function automatic bit s_lt(int a, int b);
    return (((a - b) & SEQ_MASK) >= 24'h800000);
  endfunction

  // Settled RSN once every RSN up to rsn is settled. A recorded run of
  // fills behind rsn draws no answer, so it is passed as well (interface
  // section 9.7).
  function automatic seq_t settle_after(word_t w, int rsn);
    if (w.c.fill_v && int'(w.c.fill_pred) == rsn) return w.c.fill_end;
    return seq_t'(rsn + 1);
  endfunction

  function automatic word_t adv_data(word_t w);
    for (int i = 0; i < DATA_WIN; i++) begin
      int b;
      b = int'(w.c.data_base) % DATA_WIN;
      if (!w.ack[b]) break;
      w.ack[b] = 0;
      w.rx[b] = 0;
      w.c.data_base = seq_t'(w.c.data_base + 1);
    end
    return w;
  endfunction

  // Expected effect of one operation; returns the REDLV verdict
  task automatic model_op(xop_t o, bit wrote, logic [RX_CTX_W-1:0] wd, output bit gen_ok,
                          output bit go);
    word_t w, nw;
    bit open_ok, in_win, rxb, ackb;
    int off, idx, cnt;
    ack_req_t a;
    bit av;
    w        = rmdl[o.conn];
    nw       = w;
    open_ok  = (w.c.state == CONN_OPEN);
    gen_ok   = open_ok && (int'(w.c.gen) == o.gen);
    go       = 0;
    off      = (o.psn - int'(w.c.data_base)) & SEQ_MASK;
    in_win   = off < eff_dwin(w);
    idx      = o.psn % DATA_WIN;
    rxb      = w.rx[idx];
    ackb     = w.ack[idx];
    av       = 0;
    a        = '0;
    a.conn   = conn_t'(o.conn);
    a.window = WIN_DATA;
    a.psn    = seq_t'(o.psn);
    a.rsn    = seq_t'(o.rsn);
    a.handle = o.handle;
    case (o.op)
      Q_PUSH_ACC, Q_ACC, Q_FILL: begin
        if ((o.op == Q_ACC ? open_ok : gen_ok) && in_win && rxb && !ackb) begin
          nw.ack[idx] = 1;
          cnt = int'(w.c.ack_count) + 1;
          if (cnt > 255) cnt = 255;
          nw.c.ack_count = 8'(cnt);
          if (o.op != Q_ACC) begin
            nw.c.echo_t1 = o.t1;
            nw.c.echo_psn = seq_t'(o.psn);
            nw.c.echo_arrival = time_t'(o.arrival);
          end
          if (o.op == Q_FILL) nw.c.echo_win = WIN_DATA;
          nw = adv_data(nw);
          if (o.ack_req) begin
            av = 1;
            a.reason = AR_IMMEDIATE;
          end else if (cnt >= cfg.ack_count_thr) begin
            av = 1;
            a.reason = AR_THRESHOLD;
          end else if (w.c.ack_count == 0) begin
            av = 1;
            a.reason = AR_ARM;
          end
          // A waiting ordered pull request is acknowledged once the base
          // passes the pushes ahead of it (interface section 6.3)
          if (nw.c.preq_wait && !s_lt(int'(nw.c.data_base), int'(nw.c.preq_data))) begin
            nw.c.preq_wait = 0;
            if (nw.c.preq_ack) begin
              av = 1;
              a.reason = AR_IMMEDIATE;
            end
          end
        end
      end
      Q_PUSH_RNR, Q_PULL_RNR: begin
        if (gen_ok) begin
          if (o.op == Q_PUSH_RNR && in_win && rxb && !ackb) nw.rx[idx] = 0;
          if (w.c.ordered) begin
            nw.c.rnr_block = 1;
            if (s_lt(o.rsn, int'(w.c.exp_rsn))) begin
              nw.c.exp_rsn  = seq_t'(o.rsn);
              nw.c.ans_v    = 1;
              nw.c.ans_next = seq_t'(o.rsn);
            end
            if (!w.c.rnr_block || s_lt(int'(w.c.rnr_rsn), o.rsn)) nw.c.rnr_rsn = seq_t'(o.rsn);
          end
          if (o.op == Q_PUSH_RNR) begin
            av = 1;
            a.reason = AR_NACK;
            a.nack_kind = NACK_RNR;
            a.retry_ns = o.retry;
          end
        end
      end
      Q_PUSH_CIE, Q_CIE_AGAIN: begin
        if (gen_ok) begin
          av = 1;
          a.reason = AR_NACK;
          a.nack_kind = NACK_CIE;
          a.code = 8'(o.code);
        end
        // The record of an answer whose connection has gone is freed
        if (o.op == Q_PUSH_CIE) begin
          if (gen_ok) recs.push_back('{o.conn, o.gen, o.psn & SEQ_MASK, o.rsn, o.code, 0});
          else n_rec_freed++;
        end
      end
      Q_FILL_DUP: begin
        if (gen_ok) begin
          av = 1;
          a.reason = AR_IMMEDIATE;
        end
      end
      Q_REDLV: begin
        go = gen_ok && (!w.c.ordered || o.rsn == int'(w.c.exp_rsn));
        if (go && w.c.ordered) begin
          nw.c.exp_rsn = (w.c.fill_v && w.c.fill_pred == w.c.exp_rsn) ? w.c.fill_end :
              seq_t'(w.c.exp_rsn + 1);
          if (w.c.rnr_block && int'(w.c.rnr_rsn) == o.rsn) nw.c.rnr_block = 0;
        end
      end
      // The expected RSN passes a pull its timer answered, which stays on
      // its list until the settled RSN is known to be past it, and each
      // check there records it as a fill where the run allows (interface
      // section 9.3)
      Q_PULL_TMO, Q_PULL_PASS: begin
        bit settled;
        settled = w.c.ans_v && int'(w.c.ans_next) == o.rsn;
        if (gen_ok && w.c.ordered) begin
          if (settled) begin
            nw.c.ans_next = settle_after(w, o.rsn);
            if (w.c.fill_v && int'(w.c.fill_pred) == o.rsn) nw.c.fill_v = 0;
          end
          if (int'(w.c.exp_rsn) == o.rsn) begin
            nw.c.exp_rsn = (w.c.fill_v && w.c.fill_pred == w.c.exp_rsn) ? w.c.fill_end :
                seq_t'(o.rsn + 1);
            if (o.op == Q_PULL_PASS && w.c.rnr_block && int'(w.c.rnr_rsn) == o.rsn) nw.c.rnr_block = 0;
          end else if (!settled) begin
            if (!w.c.fill_v) begin
              nw.c.fill_v    = 1;
              nw.c.fill_pred = seq_t'(o.rsn - 1);
              nw.c.fill_end  = seq_t'(o.rsn + 1);
            end else if (int'(w.c.fill_end) == o.rsn) begin
              nw.c.fill_end = seq_t'(o.rsn + 1);
            end else if (int'(w.c.fill_pred) == o.rsn) begin
              nw.c.fill_pred = seq_t'(o.rsn - 1);
            end
          end
        end
        // A check behind the head leaves nothing, and one of an old
        // generation waits there until the pull heads its list
        if (o.op == Q_PULL_PASS) begin
          int d, k;
          go = gen_ok && (!w.c.ordered || (w.c.ans_v && (settled || s_lt(o.rsn, int'(w.c.ans_next)))));
          n_pass++;
          if (gen_ok && w.c.ordered && int'(w.c.exp_rsn) == o.rsn) n_pass_step++;
          d = orphan_pull(o.conn, o.gen, o.rsn);
          k = (d < 0) ? -1 : 0;
          if (d < 0) begin
            d = kept_pull(o.conn, o.rsn);
            k = (d < 0) ? -1 : list_pos(o.conn, d);
          end
          if (d >= 0 && pulls[d].orphan) begin
            // With no list of its generation the pull goes at its first check
            if (gen_ok) fail($sformatf("pull %0d checked as an orphan of an open generation", d));
            pulls[d].kept   = 0;
            pulls[d].orphan = 0;
            n_orphan_left++;
            if (int'(w.c.gen) != o.gen) n_tmr_stale++;
          end else if (k < 0) begin
            fail($sformatf("pass check on %0d rsn %h with no such pull listed", o.conn, o.rsn));
          end else if (k == 0) begin
            if (go) n_pass_left++;
            if (go || !gen_ok) begin
              pulls[d].kept = 0;
              list_pop(o.conn);
            end
            // Released by a timer entry of an old generation
            if (!gen_ok && int'(w.c.gen) != o.gen) n_tmr_stale++;
          end else begin
            n_pass_behind++;
            if (!gen_ok) pdue[d] = 1;
          end
        end
      end
      default: ;
    endcase
    // Ordered answers other than RNR settle every RSN up to their own
    if ((o.op == Q_PUSH_ACC || o.op == Q_PUSH_CIE || o.op == Q_PULL_ANS) && gen_ok && w.c.ordered) begin
      if (!w.c.ans_v || !s_lt(o.rsn, int'(w.c.ans_next))) begin
        nw.c.ans_v    = 1;
        nw.c.ans_next = settle_after(w, o.rsn);
      end
      if (w.c.fill_v && !s_lt(o.rsn, int'(w.c.fill_pred))) nw.c.fill_v = 0;
    end
    if ((nw != w) != wrote)
      fail($sformatf("op %s on %0d: write %0d expected %0d", o.op.name(), o.conn, wrote, nw != w));
    else if (wrote && word_t'(wd) != nw)
      fail($sformatf("op %s on %0d: context differs", o.op.name(), o.conn));
    rmdl[o.conn] = nw;
    if ((o.op == Q_PUSH_RNR || o.op == Q_PULL_RNR) && ordered_c[o.conn]) rnr_inflight[o.conn]--;
    if (av) exp_ack.push_back(a);
  endtask

  // Issued operations must match an expected one
  always @(posedge clk) begin
    if (rst_n && dut.u_ctx.issue) begin
      hrm_tgt_tl_pkg::tctx_op_t d;
      bit found;
      d = dut.u_ctx.op_d;
      found = 0;
      // The receive state of the last connection torn down is read until
      // it is closed
      if (d.op == hrm_tgt_tl_pkg::TOP_CLOSE) begin
        xop_t o;
        o = '{Q_CLOSE, int'(d.conn), 0, 0, 0, 0, 0, 0, 0, 0, 0};
        if (int'(d.conn) != int'(td_conn)) fail($sformatf("close read of %0d", d.conn));
        xcommit.push_back(o);
        found = 1;
      end
      if (d.op == hrm_tgt_tl_pkg::TOP_ACC) begin
        xop_t o;
        o = '{Q_ACC, int'(acc.conn), 0, int'(acc.psn), 0, 0, 0, 0, 0, 0, acc_ack_req};
        if (!(acc_valid && acc.conn == d.conn && acc.psn == d.psn && acc_ack_req == d.ack_req))
          fail("acceptance operation differs");
        xcommit.push_back(o);
        found = 1;
      end
      foreach (xpend[i]) begin
        if (!found && int'(d.op) == int'(xpend[i].op) && int'(d.conn) == xpend[i].conn &&
            int'(d.psn) == (xpend[i].psn & SEQ_MASK) &&
            (d.op == hrm_tgt_tl_pkg::TOP_ACC || (int'(d.gen) == xpend[i].gen)) &&
            (!(d.op inside {hrm_tgt_tl_pkg::TOP_PUSH_ACC, hrm_tgt_tl_pkg::TOP_FILL}) ||
             (d.t1 == xpend[i].t1 && int'(d.arrival) == xpend[i].arrival &&
              d.ack_req == xpend[i].ack_req)) &&
            (d.op != hrm_tgt_tl_pkg::TOP_PUSH_RNR || d.retry_ns == xpend[i].retry) &&
            (!(d.op inside {hrm_tgt_tl_pkg::TOP_PUSH_CIE, hrm_tgt_tl_pkg::TOP_CIE_AGAIN}) ||
             int'(d.code) == xpend[i].code) &&
            (d.op != hrm_tgt_tl_pkg::TOP_CIE_AGAIN || d.handle == xpend[i].handle) &&
            ((d.op == hrm_tgt_tl_pkg::TOP_ACC) || (int'(d.rsn) == (xpend[i].rsn & SEQ_MASK)))) begin
          xcommit.push_back(xpend[i]);
          xpend.delete(i);
          found = 1;
        end
      end
      if (!found)
        fail($sformatf("unexpected receive context operation %0d on %0d psn %h", d.op, d.conn, d.psn
             ));
    end
  end

  // Commit order from the store log
  bit redlv_res[$];
  always @(posedge clk) begin
    if (rst_n) begin
      while (u_rx_store.ev_kind.size() > 0) begin
        int k, c, conn;
        longint t;
        logic [RX_CTX_W-1:0] d;
        k    = u_rx_store.ev_kind.pop_front();
        c    = u_rx_store.ev_client.pop_front();
        conn = u_rx_store.ev_conn.pop_front();
        t    = u_rx_store.ev_cyc.pop_front();
        d    = u_rx_store.ev_data.pop_front();
        if (c == 0 && (k == 2 || k == 3)) begin
          if (xcommit.size() == 0) begin
            fail("store access without an operation");
          end else begin
            xop_t o;
            bit g, go;
            o = xcommit.pop_front();
            if (o.conn != conn) fail("operation for another connection");
            model_op(o, k == 2, d, g, go);
          end
        end else if (c == 1 && k == 2) begin
          rmdl[conn] = word_t'(d);
        end
      end
      while (got_ack.size() > 0 && exp_ack.size() > 0) begin
        ack_req_t g, e;
        g = got_ack.pop_front();
        e = exp_ack.pop_front();
        if (g.conn != e.conn || g.reason != e.reason ||
            (e.reason == AR_NACK && (g.nack_kind != e.nack_kind || g.psn != e.psn || g.rsn != e.rsn ||
             g.handle != e.handle || (e.nack_kind == NACK_RNR && g.retry_ns != e.retry_ns) ||
             (e.nack_kind == NACK_CIE && g.code != e.code))))
          fail($sformatf("ack request %p, expected %p", g, e));
      end
    end
  end

  // ===========================================================================
  // Admission by the testbench: marks a push received, like the parser
  // ===========================================================================

  int n_fill_admit = 0;

  // Ordered fill at the expected RSN by the rules of interface section 9.7.
  // A fill that would need a second run is not admitted.
  function automatic bit fill_admit(inout word_t w);
    bit safe, step, joins;
    safe = w.c.ans_v && w.c.ans_next == w.c.exp_rsn;
    step = w.c.fill_v && w.c.fill_pred == w.c.exp_rsn;
    joins = w.c.fill_v && w.c.fill_end == w.c.exp_rsn;
    if (safe) begin
      w.c.ans_next = step ? w.c.fill_end : seq_t'(w.c.exp_rsn + 1);
      if (step) w.c.fill_v = 0;
    end else if (!w.c.fill_v) begin
      w.c.fill_v    = 1;
      w.c.fill_pred = seq_t'(w.c.exp_rsn - 1);
      w.c.fill_end  = seq_t'(w.c.exp_rsn + 1);
    end else if (step) begin
      w.c.fill_pred = seq_t'(w.c.exp_rsn - 1);
    end else if (joins) begin
      w.c.fill_end = seq_t'(w.c.exp_rsn + 1);
    end else begin
      return 0;
    end
    if (w.c.rnr_block && w.c.rnr_rsn == w.c.exp_rsn) w.c.rnr_block = 0;
    w.c.exp_rsn = step ? w.c.fill_end : seq_t'(w.c.exp_rsn + 1);
    return 1;
  endfunction

  typedef struct {
    rx_pkt_meta_t meta;
    int           id;
    bit           ack_req;
    bit           probe;
    bit           fill;  // ordered fill, recorded at admission only
  } cls_t;

  cls_t adm_q  [$];  // waiting for their mark
  cls_t cls_q  [$];  // marked, to the class stream
  cls_t exp_dlv[$];  // in class order
  logic ad_req_valid = 0, ad_wr_valid = 0;
  conn_t ad_req_conn = '0, ad_wr_conn = '0;
  logic [RX_CTX_W-1:0] ad_wr_data = '0;
  int                  ad_state = 0;
  bit                  ad_write;

  assign rc_req_valid[1] = ad_req_valid;
  assign rc_req_op[1]    = CTX_RMW;
  assign rc_req_conn[1]  = ad_req_conn;
  assign rc_req_wdata[1] = '0;
  assign rc_wr_valid[1]  = ad_wr_valid;
  assign rc_wr_conn[1]   = ad_wr_conn;
  assign rc_wr_data[1]   = ad_wr_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      ad_req_valid <= 0;
      ad_wr_valid  <= 0;
      // The push offered at reset counts as admitted
      admits       <= 8'd1;
      ad_state = 0;
    end else begin
      ad_wr_valid <= 0;
      case (ad_state)
        0:
        if (adm_q.size() > 0 && adm_q[0].probe) begin
          // A CIE record lookup needs no context change at admission
          cls_q.push_back(adm_q.pop_front());
          admits <= admits + 1'b1;
        end else if (fast && adm_q.size() > 0 && adm_q[0].meta.pkt_type == PKT_PULL_REQ &&
            !ordered_c[adm_q[0].meta.conn]) begin
          // Rate case: an unordered pull needs no context change at admission
          cls_t p;
          p = adm_q.pop_front();
          p.meta.gen = rmdl[p.meta.conn].c.gen;
          cls_q.push_back(p);
          admits <= admits + 1'b1;
          pulls[int'(p.meta.desc)].meta = p.meta;
        end else if (adm_q.size() > 0) begin
          ad_req_valid <= 1;
          ad_req_conn  <= adm_q[0].meta.conn;
          ad_state = 1;
        end
        1: begin
          if (ad_req_valid && rc_req_ready[1]) ad_req_valid <= 0;
          if (rc_rsp_valid[1]) begin
            word_t w;
            cls_t  p;
            w = word_t'(rc_rsp_data[1]);
            p = adm_q.pop_front();
            // The push carries the connection's current generation
            p.meta.gen = w.c.gen;
            ad_write = 1;
            if (w.c.ordered) begin
              // RSN order: an RSN held by a parked pull waits for it, and
              // one of a refused push is taken only by a push, which stands
              // for the initiator's resend
              for (int d = 0; d < POOL; d++) begin
                if (pulls[d].st == P_PARKED && pulls[d].meta.conn == p.meta.conn &&
                    pulls[d].meta.rsn == w.c.exp_rsn)
                  ad_write = 0;
              end
              if (rnr_inflight[p.meta.conn] > 0) ad_write = 0;
              // A resend of an RSN still at the ULP would be a duplicate
              foreach (ordq_rsn[p.meta.conn][i]) begin
                if (ordq_rsn[p.meta.conn][i] == int'(w.c.exp_rsn)) ad_write = 0;
              end
              if (p.meta.pkt_type == PKT_PULL_REQ) begin
                foreach (refused[p.meta.conn][i]) begin
                  if (refused[p.meta.conn][i] == int'(w.c.exp_rsn)) begin
                    ad_write = 0;
                    need_push[p.meta.conn] = 1;
                  end
                end
              end
              if (ad_write && p.fill) begin
                p.meta.rsn = w.c.exp_rsn;
                ad_write   = fill_admit(w);
              end else if (ad_write) begin
                p.meta.rsn = w.c.exp_rsn;
                if (w.c.rnr_block && w.c.rnr_rsn == w.c.exp_rsn) w.c.rnr_block = 0;
                w.c.exp_rsn = seq_t'(w.c.exp_rsn + 1);
              end
            end
            if (ad_write && p.meta.pkt_type == PKT_PUSH_DATA) begin
              p.meta.psn = seq_t'(int'(w.c.data_base) + $urandom_range(0, 3));
              while (w.rx[int'(p.meta.psn) % DATA_WIN] && ((p.meta.psn - w.c.data_base) & SEQ_MASK) < DATA_WIN - 1)
              p.meta.psn = seq_t'(p.meta.psn + 1);
              if (!w.rx[int'(p.meta.psn)%DATA_WIN]) w.rx[int'(p.meta.psn)%DATA_WIN] = 1;
            end
            ad_wr_conn <= p.meta.conn;
            ad_wr_data <= w;
            if (ad_write && p.fill) begin
              n_fill_admit++;
            end else if (ad_write) begin
              cls_q.push_back(p);
              admits <= admits + 1'b1;
              if (p.meta.pkt_type == PKT_PULL_REQ) pulls[int'(p.meta.desc)].meta = p.meta;
            end else begin
              adm_q.push_back(p);
            end
            ad_state = 2;
          end
        end
        2: begin
          ad_wr_valid <= ad_write;
          ad_state = 3;
        end
        default: ad_state = 0;
      endcase
    end
  end

  // A probe taken from the class stream looks its PSN up in the records
  task automatic probe_taken(cls_t p);
    xop_t o;
    int   k;
    k         = rec_find(int'(p.meta.conn), int'(p.meta.gen), int'(p.meta.psn));
    o.conn    = int'(p.meta.conn);
    o.gen     = int'(p.meta.gen);
    o.psn     = int'(p.meta.psn);
    o.rsn     = int'(p.meta.rsn);
    o.handle  = p.meta.src_handle;
    o.t1      = p.meta.t1;
    o.arrival = int'(p.meta.arrival);
    o.code    = (k >= 0) ? recs[k].code : 0;
    o.retry   = 0;
    o.ack_req = p.ack_req;
    if (p.meta.pkt_type == PKT_RESYNC) begin
      if (k >= 0) begin
        o.op = Q_FILL;
        recs.delete(k);
        n_rec_freed++;
        n_fill++;
      end else begin
        o.op = Q_FILL_DUP;
        n_fill_dup++;
        dup_cycle = cycle;
      end
      xpend.push_back(o);
    end else if (k >= 0) begin
      o.op = Q_CIE_AGAIN;
      n_again++;
      xpend.push_back(o);
    end
  endtask

  // The initiator's side of a CIE: the push sent again now and then, and
  // the fill that ends the record. Lookups that miss come from fills of
  // PSNs without a record and pushes sent again for PSNs never recorded.
  task automatic send_probe(int conn, int gen, int psn, int rsn, bit fill);
    cls_t p;
    p.id              = next_id++;
    p.probe           = 1;
    p.ack_req         = fill && ($urandom_range(0, 1) == 0);
    p.meta            = '0;
    p.meta.conn       = conn_t'(conn);
    p.meta.gen        = gen_t'(gen);
    p.meta.pkt_type   = fill ? PKT_RESYNC : PKT_PUSH_DATA;
    p.meta.psn        = seq_t'(psn);
    p.meta.rsn        = seq_t'(rsn);
    p.meta.src_handle = fill ? 0 : $urandom;
    p.meta.t1         = {$urandom, $urandom};
    p.meta.arrival    = $urandom;
    adm_q.push_back(p);
  endtask

  always @(posedge clk) begin
    if (rst_n && cie_fill_on && $urandom_range(0, 15) == 0) begin
      int r;
      r = $urandom_range(0, 9);
      if (recs.size() > 0 && r < 8) begin
        int k;
        k = $urandom_range(0, recs.size() - 1);
        if (!recs[k].filling) begin
          recs[k].filling = (r >= 3);
          send_probe(recs[k].conn, recs[k].gen, recs[k].psn, recs[k].rsn, r >= 3);
        end
      end else if (r == 8) begin
        int c;
        c = $urandom_range(0, 7);
        send_probe(c, gens[c], int'(rmdl[c].c.data_base) ^ 24'h400000, $urandom, 0);
      end else if (r == 9) begin
        int c;
        c = $urandom_range(0, 7);
        send_probe(c, gens[c], int'(rmdl[c].c.data_base) ^ 24'h400000, $urandom, 1);
      end
    end
  end

  // Class stream driver
  int beat_i = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_valid && rx_ready) begin
        if (rx_last) begin
          cls_t t;
          t = cls_q.pop_front();
          if (t.probe) probe_taken(t);
          else exp_dlv.push_back(t);
          beat_i = 0;
        end else begin
          beat_i++;
        end
      end
      if (!rx_valid || rx_ready) begin
        if (cls_q.size() > 0 && (fast || $urandom_range(0, 3) != 0)) begin
          cls_t p;
          int nb, len;
          p   = cls_q[0];
          len = (p.meta.pkt_type == PKT_PUSH_DATA && !p.probe) ? int'(p.meta.len) : 0;
          nb  = (len == 0) ? 1 : (len + BYTES - 1) / BYTES;
          rx_valid <= 1;
          rx_meta  <= p.meta;
          rx_ack_req <= p.ack_req;
          rx_probe <= p.probe;
          rx_last  <= (beat_i == nb - 1);
          for (int i = 0; i < BYTES; i++) begin
            int b;
            b = beat_i * BYTES + i;
            rx_data[8*i+:8] <= 8'(p.id * 13 + b);
            rx_keep[i]      <= (b < len);
          end
        end else begin
          rx_valid <= 0;
        end
      end
    end
  end

  // ===========================================================================
  // ULP model
  // ===========================================================================

  typedef struct {
    tgt_rsp_t r;
    longint   due;
  } ans_t;

  int   stale_rel          [int];  // releases of stale accepts owed
  ans_t ans_q              [$];

  // On an ordered connection the ULP answers in delivery order, and a
  // request delivered after a refused one and before that one is delivered
  // again is refused as well (ordered-RNR rule). Answers wait here by
  // handle, in delivery order, and the RSNs refused are kept until they
  // come again.
  logic [31:0] ordq    [NUM_CONN] [$];
  int          ordq_rsn[NUM_CONN] [$];
  int          refused [NUM_CONN] [$];
  bit          need_push [NUM_CONN];
  // A refusal is applied before the initiator could resend its request, so
  // admission waits while a refusal of the connection is in flight
  int          rnr_inflight [NUM_CONN];

  // Delivery of RSN x on ordered connection c: true when it must be refused
  function automatic bit ord_delivered(int c, int x, logic [31:0] h);
    bit force_rnr;
    force_rnr = 0;
    for (int i = refused[c].size() - 1; i >= 0; i--) begin
      if (refused[c][i] == x) refused[c].delete(i);
    end
    foreach (refused[c][i]) begin
      if (((x - refused[c][i]) & SEQ_MASK) inside {[1 : SEQ_MASK / 2]}) force_rnr = 1;
    end
    ordq[c].push_back(h);
    ordq_rsn[c].push_back(x);
    return force_rnr;
  endfunction

  function automatic void ord_answered(int c, logic [31:0] h);
    for (int i = 0; i < ordq[c].size(); i++) begin
      if (ordq[c][i] == h) begin
        ordq[c].delete(i);
        ordq_rsn[c].delete(i);
        break;
      end
    end
  endfunction
  int   slot_of            [int];  // push handle index -> class id
  cls_t held               [int];  // outstanding pushes by slot
  int   no_answer_pct = 10;
  int   ans_script         [$];  // answers of the next pull deliveries, as pull_t.answer
  bit   ulp_rnr_all = 0;
  byte  dlv_bytes          [$];
  int   dlv_beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      dlv_bytes.delete();
      dlv_beats = 0;
    end else if (req_valid && req_ready) begin
      for (int i = 0; i < BYTES; i++) if (req_keep[i]) dlv_bytes.push_back(req_data[8*i+:8]);
      dlv_beats++;
      if (req_last) begin
        cls_t e;
        ans_t an;
        int   d;
        an.due = cycle + (fast ? 1 : $urandom_range(1, 60));
        an.r = '0;
        an.r.handle = req_meta.handle;
        an.r.conn = req_meta.conn;
        if (req_meta.kind == TREQ_PULL) begin
          d = int'(req_meta.handle.index[DESC_W-1:0]);
          // The RSN's low bits sit above the descriptor
          if (req_meta.handle.index[28:DESC_W] != req_meta.rsn[28-DESC_W:0])
            fail($sformatf("pull %0d handle %h does not carry its RSN", d, req_meta.handle));
          if (pulls[d].st == P_PARKED) begin
            // Re-delivery of a refused pull
            n_redeliver++;
            if (req_meta.conn != pulls[d].meta.conn || req_meta.rsn != pulls[d].meta.rsn ||
                req_meta.len != pulls[d].meta.len || req_meta.ulp_hdr != pulls[d].meta.ulp_hdr)
              fail($sformatf("re-delivered pull %0d differs", d));
          end else begin
            if (exp_dlv.size() == 0) fail("pull delivered with none expected");
            else begin
              e = exp_dlv.pop_front();
              if (e.meta.pkt_type != PKT_PULL_REQ || e.meta.desc != desc_t'(d) || req_meta.conn != e.meta.conn ||
                  req_meta.rsn != e.meta.rsn || req_meta.len != e.meta.len || req_meta.ordered != e.meta.ordered ||
                  req_meta.ulp_hdr != e.meta.ulp_hdr)
                fail($sformatf("pull delivery differs, desc %0d", d));
            end
            if (pulls[d].st != P_CLASS)
              fail($sformatf("pull %0d delivered in state %0d", d, pulls[d].st));
          end
          if (!pulls[d].tmo_pushed) fail($sformatf("pull %0d delivered without its timer", d));
          pulls[d].tmo_pushed = 0;
          pulls[d].st = P_AT_ULP;
          if (fast) ev_dlv.push_back(cycle);
          pulls[d].answer = fast ? ((rnr_first && pulls[d].redeliveries == 0) ? 1 : 0) :
              ulp_rnr_all ? 1 : ($urandom_range(0, 99) < no_answer_pct) ? 3 :
              $urandom_range(0, 9) < 6 ? 0 : $urandom_range(1, 2);
          if (ans_script.size() > 0) pulls[d].answer = ans_script.pop_front();
          an.r.status   = (pulls[d].answer == 1) ? TRSP_RNR : (pulls[d].answer == 2) ? TRSP_CIE : TRSP_ACCEPT;
          an.r.delay_us = rnr_first ? 16'd8 : 16'($urandom_range(1, 3));
          an.r.code = 8'($urandom_range(1, 200));
          an.r.addr = {$urandom, $urandom};
          an.r.len = len_t'($urandom_range(0, 4000));
          if (ordered_c[req_meta.conn]) begin
            if (ord_delivered(int'(req_meta.conn), int'(req_meta.rsn), req_meta.handle)) begin
              pulls[d].answer = 1;
              an.r.status     = TRSP_RNR;
            end
            if (pulls[d].answer == 1) refused[req_meta.conn].push_back(int'(req_meta.rsn));
          end
          pulls[d].addr = an.r.addr;
          pulls[d].len = int'(an.r.len);
          pulls[d].code = int'(an.r.code);
          pulls[d].delay_us = int'(an.r.delay_us);
          // Race phase: the answer comes about when the target timer fires
          if (late) an.due = cycle + $urandom_range(70, 130);
          if (pulls[d].answer != 3) ans_q.push_back(an);
        end else begin
          if (exp_dlv.size() == 0) fail("push delivered with none expected");
          else begin
            e = exp_dlv.pop_front();
            if (e.meta.pkt_type != PKT_PUSH_DATA || req_meta.conn != e.meta.conn || req_meta.rsn != e.meta.rsn ||
                req_meta.len != e.meta.len || req_meta.ulp_hdr != e.meta.ulp_hdr)
              fail("push delivery differs");
            if (dlv_bytes.size() != int'(e.meta.len)) fail("push payload length differs");
            foreach (dlv_bytes[i])
            if (dlv_bytes[i] != 8'(e.id * 13 + i)) begin
              fail("push payload differs");
              break;
            end
            if (held.exists(int'(req_meta.handle.index))) fail("push slot given twice");
            held[int'(req_meta.handle.index)] = e;
          end
          an.r.status   = ulp_rnr_all ? TRSP_RNR : cie_all ? TRSP_CIE : nack_pick();
          if (ordered_c[req_meta.conn]) begin
            if (ord_delivered(int'(req_meta.conn), int'(req_meta.rsn), req_meta.handle))
              an.r.status = TRSP_RNR;
            if (an.r.status == TRSP_RNR) refused[req_meta.conn].push_back(int'(req_meta.rsn));
          end
          an.r.delay_us = 16'($urandom_range(0, 5));
          an.r.code     = 8'($urandom_range(1, 255));
          ans_q.push_back(an);
        end
        dlv_bytes.delete();
        dlv_beats = 0;
      end
    end
  end

  function automatic tgt_rsp_e nack_pick();
    int r;
    r = $urandom_range(0, 99);
    return (r < 70) ? TRSP_ACCEPT : (r < 85) ? TRSP_RNR : TRSP_CIE;
  endfunction

  // Answers, in due order
  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 0;
    end else begin
      if (rsp_valid && rsp_ready) begin
        if (rsp.handle.kind == TREQ_PUSH) begin
          cls_t e;
          xop_t o;
          if (!held.exists(int'(rsp.handle.index)))
            fail($sformatf("answer for push slot %0d not held", rsp.handle.index));
          e = held[int'(rsp.handle.index)];
          held.delete(int'(rsp.handle.index));
          n_push_ans++;
          if (rsp.status == TRSP_CIE) n_cie_ans++;
          o.op      = (rsp.status == TRSP_ACCEPT) ? Q_PUSH_ACC : (rsp.status == TRSP_RNR) ? Q_PUSH_RNR : Q_PUSH_CIE;
          o.conn = int'(e.meta.conn);
          o.gen = int'(e.meta.gen);
          o.psn = int'(e.meta.psn);
          o.rsn = int'(e.meta.rsn);
          o.handle = e.meta.src_handle;
          o.t1 = e.meta.t1;
          o.arrival = int'(e.meta.arrival);
          o.code = int'(rsp.code);
          // NACK_RNR retry: 1,000 x delay_us, at least REG_RNR_MIN
          o.retry = 32'(rsp.delay_us) * 1000;
          if (o.retry < cfg.rnr_min_ns) o.retry = cfg.rnr_min_ns;
          o.ack_req = e.ack_req;
          xpend.push_back(o);
        end else begin
          int d;
          d = int'(rsp.handle.index[DESC_W-1:0]);
          if (fast) ev_ans.push_back(cycle);
          if (fast && rsp.status == TRSP_RNR) ev_rnr.push_back(cycle);
          // An answer after the timeout found the descriptor is dropped;
          // an accept among them has its release presented at once
          if (pulls[d].st == P_AT_ULP) n_ans_first++;
          else n_tmr_first++;
          if ((pulls[d].st != P_AT_ULP) && (rsp.status == TRSP_ACCEPT)) begin
            if (!stale_rel.exists(d)) stale_rel[d] = 0;
            stale_rel[d]++;
          end
          if (pulls[d].st == P_AT_ULP) begin
            if (rsp.status == TRSP_RNR) list_refused(d);
            else list_left(d);
            if (rsp.status != TRSP_RNR) expect_pull_ans(d);
            pulls[d].cancel_owed = pulls[d].spilled && (rsp.status != TRSP_RNR);
            pulls[d].spilled = 0;
            pulls[d].accepted = (rsp.status == TRSP_ACCEPT);
            pulls[d].st = (rsp.status == TRSP_RNR) ? P_PARKED : P_ANSWERED;
            pulls[d].rnr_ts = longint'(ts);
          end
          if (rsp.status == TRSP_RNR && ordered_c[rsp.conn] && !(pulls[d].st == P_PARKED))
            rnr_inflight[rsp.conn]--;
          if (pulls[d].st == P_PARKED && rsp.status == TRSP_RNR && ordered_c[pulls[d].meta.conn]) begin
            xop_t o;
            o = '{
                Q_PULL_RNR,
                int'(pulls[d].meta.conn),
                int'(pulls[d].meta.gen),
                0,
                int'(pulls[d].meta.rsn),
                0,
                0,
                0,
                0,
                0,
                0
            };
            xpend.push_back(o);
          end
        end
      end
      if (!rsp_valid || rsp_ready) begin
        rsp_valid <= 0;
        for (int i = 0; i < ans_q.size(); i++) begin
          int c;
          c = int'(ans_q[i].r.conn);
          if (ordered_c[c] && (ordq[c].size() == 0 || ordq[c][0] != ans_q[i].r.handle)) continue;
          if (ans_q[i].due <= cycle && !hold_ans && (fast || $urandom_range(0, 2) != 0)) begin
            rsp_valid <= 1;
            rsp       <= ans_q[i].r;
            if (ordered_c[c]) begin
              void'(ordq[c].pop_front());
              void'(ordq_rsn[c].pop_front());
              if (ans_q[i].r.status == TRSP_RNR) rnr_inflight[c]++;
            end
            ans_q.delete(i);
            break;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Descriptor store, timers, references, wake-ups and releases
  // ===========================================================================

  typedef struct {
    bit     armed;
    longint expiry;
    int     gen;
  } tmr_t;

  tmr_t         tmrs      [6] [POOL];
  desc_static_t st_rsp_q  [$];
  longint       st_rsp_due[$];
  // Releases owed for freed descriptors, oldest first; a descriptor can be
  // freed and reused while its release still waits for the ULP
  typedef struct {
    int d;
    int conn;
  } owed_rel_t;

  owed_rel_t rel_pending                                                  [$];
  bit        rel_hold = 0;
  int        rel_owed = 0;  // accepted pull answers not yet released
  int        rel_owed_max = 0;
  longint    rel_limit_cycles = 0;  // an accepted pull waits at the limit

  always @(posedge clk) begin
    if (!rst_n) begin
      st_rsp_q.delete();
      st_rsp_due.delete();
      st_rsp_valid <= 0;
    end else begin
      st_wr_ready <= fast || ($urandom_range(0, 99) < 70);
      st_rd_ready <= fast || ($urandom_range(0, 99) < 70);
      lk_wr_ready <= fast || ($urandom_range(0, 99) < 70);
      tmr_ready   <= fast || ($urandom_range(0, 99) < 70);
      ref_ready   <= fast || ($urandom_range(0, 99) < 70);
      wake_ready  <= fast || ($urandom_range(0, 99) < 70);
      ack_ready   <= fast || ($urandom_range(0, 99) < 70);
      rel_ready   <= !rel_hold && (fast || ($urandom_range(0, 99) < 70));
      req_ready   <= fast || ($urandom_range(0, 99) < 70);

      // Static writes
      if (st_wr_valid && st_wr_ready) begin
        int d;
        desc_static_t e;
        d = int'(st_wr_desc);
        e = '0;
        e.kind = DK_PULL_DATA;
        e.conn = pulls[d].meta.conn;
        e.gen = pulls[d].meta.gen;
        e.ordered = pulls[d].meta.ordered;
        e.rsn = pulls[d].meta.rsn;
        e.ulp_hdr = pulls[d].meta.ulp_hdr;
        e.pull_len = pulls[d].meta.len;
        e.peer_handle = pulls[d].meta.handle;
        if (pulls[d].st == P_ANSWERED) begin
          if (pulls[d].answer == 0) begin
            e.addr = pulls[d].addr;
            e.len  = len_t'(pulls[d].len);
          end else begin
            // CIE keeps the ULP code; a timeout sends code 0x02
            e.error = 1'b1;
            e.cie   = (pulls[d].answer == 2);
            e.code  = (pulls[d].answer == 2) ? 8'(pulls[d].code) : 8'h02;
          end
          pulls[d].st_seen = 1;
        end else if (pulls[d].st != P_CLASS) begin
          fail($sformatf("static write for descriptor %0d in state %0d", d, pulls[d].st));
        end
        if (st_wr_data != e)
          fail($sformatf("static image of descriptor %0d differs: %p expected %p", d, st_wr_data, e
               ));
        st_mem[d] = st_wr_data;
      end
      if (st_rd_valid && st_rd_ready) begin
        st_rsp_q.push_back(st_mem[int'(st_rd_desc)]);
        st_rsp_due.push_back(cycle + $urandom_range(1, 3));
      end
      st_rsp_valid <= 0;
      if (st_rsp_q.size() > 0 && st_rsp_due[0] <= cycle) begin
        st_rsp_valid <= 1;
        st_rsp_data  <= st_rsp_q.pop_front();
        void'(st_rsp_due.pop_front());
      end

      if (lk_wr_valid && lk_wr_ready) links[int'(lk_wr_desc)] = lk_wr_next;

      // Timer commands
      if (tmr_valid && tmr_ready) begin
        int d;
        d = int'(tmr_cmd.index);
        if (tmr_cmd.op == TMR_ARM) begin
          if (tmr_cmd.kind == TMR_REDELIVER && pulls[d].st == P_PARKED &&
              tmr_cmd.expiry != time_t'(ts) + cfg.rnr_min_ns) begin
            longint want;
            want = pulls[d].rnr_ts + longint'(pulls[d].delay_us) * 1000;
            if (longint'(tmr_cmd.expiry) < (want & 64'hFFFFFFFF) ||
                longint'(tmr_cmd.expiry) > ((want + 200) & 64'hFFFFFFFF))
              fail($sformatf(
                   "re-delivery timer of %0d at %0d, answer at %0d",
                   d,
                   tmr_cmd.expiry,
                   pulls[d].rnr_ts
                   ));
          end
          // A timed-out pull kept on its list is checked at once, and again
          // after every REG_RNR_MIN while it stays there
          if (tmr_cmd.kind == TMR_REDELIVER && pulls[d].st != P_PARKED &&
              !(pulls[d].kept && (tmr_cmd.expiry == time_t'(ts) ||
                                  tmr_cmd.expiry == time_t'(ts) + cfg.rnr_min_ns)))
            fail($sformatf("re-delivery timer of %0d armed in state %0d", d, pulls[d].st));
          // Only a pull whose queue entry spilled has its target timer on
          // the wheel, and it keeps the deadline it had
          if (tmr_cmd.kind == TMR_TGT && !(pulls[d].st == P_AT_ULP && pulls[d].spilled &&
                                           tmr_cmd.expiry == time_t'(pulls[d].tmo_deadline)))
            fail($sformatf("target timer of %0d armed in state %0d", d, pulls[d].st));
          // One object per descriptor: an arm replaces the entry of any kind
          tmrs[TMR_TGT][d].armed = 0;
          tmrs[TMR_REDELIVER][d].armed = 0;
          tmrs[tmr_cmd.kind][d] = '{1, longint'(tmr_cmd.expiry), int'(tmr_cmd.gen)};
        end else begin
          tmrs[TMR_TGT][d].armed = 0;
          tmrs[TMR_REDELIVER][d].armed = 0;
          if (pulls[d].st != P_ANSWERED && pulls[d].st != P_APPENDED && pulls[d].st != P_RELEASED)
            fail($sformatf("timer cancel for %0d in state %0d", d, pulls[d].st));
          if (!pulls[d].cancel_owed) fail($sformatf("timer cancel for %0d with none on the wheel", d));
          pulls[d].cancel_owed = 0;
          pulls[d].cancel_seen = 1;
        end
      end

      // References dropped
      if (ref_valid && ref_ready) begin
        int d;
        d = int'(ref_msg.desc);
        if (ref_msg.take) fail("reference taken");
        if (ref_msg.kind == REF_TXN) begin
          if (pulls[d].kept) fail($sformatf("transaction reference of %0d dropped on its list", d));
          pulls[d].txn_seen = 1;
          if (pulls[d].list_seen) pulls[d].st = P_RELEASED;
          else if (pulls[d].appended) pulls[d].st = P_APPENDED;
          else fail($sformatf("transaction reference of %0d dropped early", d));
        end else begin
          pulls[d].list_seen = 1;
          n_stale++;
          // Released by its own target timer, whose entry is now stale
          if (pulls[d].answer == 3) n_tmr_stale++;
          // A torn-down connection's accepted pull is released at once
          if (pulls[d].accepted) begin
            if (!stale_rel.exists(d)) stale_rel[d] = 0;
            stale_rel[d]++;
          end
        end
      end

      // Unlock writes carry the list append
      if (tc_wr_valid[0]) begin
        tx_ctx_t n;
        int c;
        n = tc_wr_data_t;
        c = int'(tc_wr_conn[0]);
        // The answered descriptors of this connection whose response
        // images are written go on the end of the list, in link order
        begin
          int cand[$], got[$];
          int d;
          cand.delete();
          got.delete();
          for (int k = 0; k < POOL; k++) begin
            if (pulls[k].st == P_ANSWERED && pulls[k].st_seen && !pulls[k].appended &&
                int'(pulls[k].meta.conn) == c)
              cand.push_back(k);
          end
          if (cand.size() == 0) begin
            if (n.pdata_q != locked[c].pdata_q) fail("list changed with no response to append");
          end else if (!n.pdata_q.valid) begin
            fail("responses written but the list is empty");
          end else begin
            if (locked[c].pdata_q.valid) begin
              if (n.pdata_q.head != locked[c].pdata_q.head) fail("list head changed by an append");
              d = int'(links[int'(locked[c].pdata_q.tail)]);
            end else begin
              d = int'(n.pdata_q.head);
            end
            // Walk the links from the old tail to the new one
            for (int k = 0; k < cand.size(); k++) begin
              got.push_back(d);
              if (desc_t'(d) == n.pdata_q.tail) break;
              d = int'(links[d]);
            end
            if (got.size() != cand.size() || desc_t'(got[$]) != n.pdata_q.tail)
              fail($sformatf("conn %0d: %0d responses written, %0d appended", c, cand.size(),
                             got.size()));
            foreach (got[i]) begin
              bit hit;
              hit = 0;
              foreach (cand[j]) if (cand[j] == got[i]) hit = 1;
              if (!hit) fail($sformatf("descriptor %0d appended without its response", got[i]));
              appended_order[c].push_back(got[i]);
              pulls[got[i]].appended = 1;
              n_pull_acc++;
              if (fast) ev_app.push_back(cycle);
            end
            if (locked[c].sched == SCH_IDLE || locked[c].sched == SCH_BLOCKED) begin
              if (n.sched != SCH_RING) fail("idle connection with work not put on the ring");
              wake_owed[c]++;
            end else if (n.sched != locked[c].sched) begin
              fail("scheduler state changed");
            end
          end
        end
      end

      // Releases
      if (rel_valid && rel_ready) begin
        int d, k;
        d = int'(rel.handle.index[DESC_W-1:0]);
        k = -1;
        foreach (rel_pending[i]) if (k < 0 && rel_pending[i].d == d) k = i;
        if (stale_rel.exists(d) && (stale_rel[d] > 0)) begin
          stale_rel[d]--;
        end else if (k < 0) begin
          fail($sformatf("release of %0d not expected", d));
        end else begin
          if (rel.conn != conn_t'(rel_pending[k].conn) || rel.handle.kind != TREQ_PULL)
            fail("release differs");
          rel_pending.delete(k);
        end
        n_rel++;
        rel_owed--;
        if (fast) ev_rel.push_back(cycle);
      end

      // Every accepted pull answer owes one release, and at most POOL are
      // owed: an accepted answer waits at that limit
      if (rsp_valid && rsp.handle.kind == TREQ_PULL && rsp.status == TRSP_ACCEPT) begin
        if (rsp_ready) rel_owed++;
        else if (rel_owed == POOL) rel_limit_cycles++;
      end
      if (rel_owed > POOL) fail($sformatf("%0d releases owed", rel_owed));
      if (rel_owed > rel_owed_max) rel_owed_max = rel_owed;

      if (push_slot_ret) n_slot_ret++;
      if (stat_inc[ST_DUP_DROP]) n_dup_stat++;
      if (stat_inc[ST_TMR_STALE]) n_tmr_stale_stat++;
      if (ack_valid && ack_ready) got_ack.push_back(ack);
    end
  end

  // Timer expiries when due, and frees of appended descriptors
  always @(posedge clk) begin
    if (rst_n) begin
      if (exp_valid && exp_ready) begin
        int d;
        d = int'(exp_in.index);
        if (exp_in.kind == TMR_TGT && pulls[d].st == P_AT_ULP && pulls[d].spilled) begin
          tmo_left(d);
          expect_pull_tmo(d);
          pulls[d].spilled = 0;
          pulls[d].st = P_ANSWERED;
          pulls[d].answer = 3;
          n_timeout++;
        end else if (exp_in.kind == TMR_REDELIVER && (pulls[d].st == P_PARKED || pulls[d].kept)) begin
          int c;
          c = int'(pulls[d].meta.conn);
          if (ordered_c[c] && list_pos(c, d) > 0 && !pulls[d].kept) begin
            pdue[d] = 1;
            n_list_due++;
          end
          else expect_check(d);
        end
      end
      if (!exp_valid || exp_ready) begin
        exp_valid <= 0;
        for (int k = 0; k < 6; k++) begin
          for (int d = 0; d < POOL; d++) begin
            if (tmrs[k][d].armed && ((longint'(ts[31:0]) - tmrs[k][d].expiry) & 64'h80000000) == 0 &&
                !exp_valid) begin
              tmrs[k][d].armed = 0;
              exp_valid    <= 1;
              exp_in       <= '0;
              exp_in.kind  <= tmr_kind_e'(k);
              exp_in.index <= CONN_W'(d);
              exp_in.gen   <= gen_t'(tmrs[k][d].gen);
              k = 6;
              break;
            end
          end
        end
      end
      freed_valid <= 0;
      for (int d = 0; d < POOL; d++) begin
        if ((pulls[d].st == P_APPENDED || pulls[d].st == P_RELEASED) &&
            (fast || $urandom_range(0, 30) == 0)) begin
          freed_valid <= 1;
          freed_desc  <= desc_t'(d);
          // Only an accepted response is released
          if ((pulls[d].st == P_APPENDED) && pulls[d].accepted)
            rel_pending.push_back('{d, int'(pulls[d].meta.conn)});
          pulls[d] = empty_pull();
          pulls[d].st = P_FREE;
          free_descs.push_back(d);
          break;
        end
      end
    end
  end

  // Pull data acceptances for PSNs received on the data window
  always @(posedge clk) begin
    if (rst_n) begin
      if (!acc_valid || acc_ready) begin
        acc_valid <= 0;
        if (acc_on && $urandom_range(0, 99) < 4) begin
          int c;
          c = $urandom_range(0, NUM_CONN - 1);
          acc_valid  <= 1;
          acc.conn   <= conn_t'(c);
          acc.window <= WIN_DATA;
          acc.psn    <= seq_t'(int'(rmdl[c].c.data_base) + $urandom_range(0, 6));
          acc_ack_req <= ($urandom_range(0, 3) == 0);
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int next_id = 1;

  task automatic setup(int c, bit ord);
    word_t   w;
    tx_ctx_t t;
    w             = '0;
    w.c.state     = CONN_OPEN;
    w.c.gen       = gen_t'($urandom);
    w.c.ordered   = ord;
    w.c.data_win  = DWIN_W'(DATA_WIN);
    w.c.req_win   = RWIN_W'(REQ_WIN);
    w.c.data_base = (c % 2 == 0) ? seq_t'(24'hFFFFFF - $urandom_range(0, 30)) : seq_t'($urandom);
    w.c.exp_rsn   = (c % 3 == 0) ? seq_t'(24'hFFFFFE) : seq_t'($urandom);
    // SETUP settles every RSN below the first one, and connection 11 stands
    // for one after a full RESYNC, which leaves the settled RSN unknown
    if (ord && c != 11) begin
      w.c.ans_v    = 1;
      w.c.ans_next = w.c.exp_rsn;
    end
    if (ord && (c % 2 == 1)) begin
      w.c.preq_wait = 1;
      w.c.preq_ack  = ($urandom_range(0, 1) == 1);
      w.c.preq_psn  = seq_t'($urandom);
      w.c.preq_data = seq_t'(w.c.data_base + $urandom_range(1, 4));
    end
    rmdl[c]       = w;
    gens[c]       = int'(w.c.gen);
    ordered_c[c]  = ord;
    u_rx_store.bd_write(c, w);
    t         = '0;
    t.state   = CONN_OPEN;
    t.gen     = w.c.gen;
    t.ordered = ord;
    t.sched   = sched_state_e'($urandom_range(0, 4));
    u_tx_store.bd_write(c, t);
    appended_order[c].delete();
  endtask

  task automatic send(int c, bit pull);
    cls_t p;
    p.id = next_id++;
    if (!pull) n_push_sent++;
    p.meta            = '0;
    p.meta.conn       = conn_t'(c);
    p.meta.pkt_type   = pull ? PKT_PULL_REQ : PKT_PUSH_DATA;
    p.meta.ordered    = ordered_c[c];
    p.meta.report     = pull && ordered_c[c] && ($urandom_range(0, 3) == 0);
    p.meta.rsn        = seq_t'($urandom);
    p.meta.ulp_hdr    = {$urandom, $urandom, $urandom, $urandom};
    p.meta.handle     = $urandom;
    p.meta.src_handle = $urandom;
    p.meta.len        = pull ? len_t'($urandom_range(1, 4000)) : len_t'($urandom_range(0, 90));
    p.meta.t1         = {$urandom, $urandom};
    p.meta.arrival    = $urandom;
    p.ack_req         = !pull && ($urandom_range(0, 3) == 0);
    if (pull) begin
      int d, k;
      // Responses never leave the lists here, so a descriptor that is still
      // a list's tail is not given out again, or its next append would
      // rewrite the link of the older list
      k = 0;
      while (k >= free_descs.size() || list_tail(free_descs[k])) begin
        if (k >= free_descs.size()) begin
          @(posedge clk);
          k = 0;
        end else begin
          k++;
        end
      end
      d = free_descs[k];
      free_descs.delete(k);
      p.meta.desc = desc_t'(d);
      pulls[d] = empty_pull();
      pulls[d].st = P_CLASS;
    end
    adm_q.push_back(p);
  endtask

  // Ordered fill of the connection's next RSN, as the parser admits it
  task automatic send_fill(int c);
    cls_t p;
    p.id            = next_id++;
    p.meta          = '0;
    p.meta.conn     = conn_t'(c);
    p.meta.pkt_type = PKT_RESYNC;
    p.meta.ordered  = 1;
    p.ack_req       = 0;
    p.probe         = 0;
    p.fill          = 1;
    adm_q.push_back(p);
  endtask

  function automatic bit list_tail(int d);
    for (int c = 0; c < NUM_CONN; c++) begin
      tx_ctx_t t;
      t = tx_ctx_t'(u_tx_store.mem[c]);
      if (t.pdata_q.valid && t.pdata_q.tail == desc_t'(d)) return 1;
    end
    return 0;
  endfunction

  // A wake is owed for every append to an idle or blocked connection
  int lock_conn_q[$];
  always @(posedge clk) begin
    if (rst_n) begin
      if (tc_req_valid[0] && tc_req_ready[0]) lock_conn_q.push_back(int'(tc_req_conn[0]));
      if (tc_rsp_valid[0]) begin
        if (lock_conn_q.size() == 0) fail("context response with no request");
        else locked[lock_conn_q.pop_front()] = tc_rsp_data_t;
      end
      if (wake_valid && wake_ready) begin
        if (wake_owed[int'(wake_conn)] == 0) fail("wake-up not owed");
        else wake_owed[int'(wake_conn)]--;
      end
    end
  end

  // A pull held at admission for the RSN of a refused push gets that push
  task automatic send_owed_pushes();
    for (int c = 0; c < NUM_CONN; c++) begin
      if (need_push[c] && n_push_sent - n_slot_ret < TGT_SLOTS) begin
        need_push[c] = 0;
        send(c, 0);
      end
    end
  endtask

  task automatic traffic(int n, int conn_lo, int conn_n, int pull_pct);
    for (int i = 0; i < n; i++) begin
      bit pl;
      pl = ($urandom_range(0, 99) < pull_pct);
      // The parser's slot credit: pushes admitted and not yet returned. A
      // refused push is sent again meanwhile, since the pulls that wait for
      // its RSN can fill the admission queue.
      while (adm_q.size() + cls_q.size() > 4 || free_descs.size() < 2 ||
             (!pl && n_push_sent - n_slot_ret >= TGT_SLOTS)) begin
        send_owed_pushes();
        @(posedge clk);
      end
      send(conn_lo + $urandom_range(0, conn_n - 1), pl);
      send_owed_pushes();
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end
  endtask

  function automatic int stale_owed();
    int n;
    n = 0;
    foreach (stale_rel[d]) n += stale_rel[d];
    return n;
  endfunction

  task automatic wait_idle(int max);
    int n;
    n = 0;
    while ((adm_q.size() > 0 || cls_q.size() > 0 || exp_dlv.size() > 0 || held.size() > 0 ||
            (cie_fill_on && recs.size() > 0) ||
            ans_q.size() > 0 || xpend.size() > 0 || xcommit.size() > 0 || exp_ack.size() > 0 ||
            rel_pending.size() > 0 || stale_owed() > 0 || busy_pulls() > 0 || acc_valid ||
            owed_wakes() > 0) && n < max) begin
      // The initiator resends refused requests in RSN order, which lets a
      // parked pull on an ordered connection reach its turn
      send_owed_pushes();
      if (adm_q.size() == 0 && cls_q.size() == 0 && n_push_sent - n_slot_ret < TGT_SLOTS) begin
        for (int d = 0; d < POOL; d++) begin
          int c;
          c = int'(pulls[d].meta.conn);
          if (pulls[d].st == P_PARKED && ordered_c[c] && pulls[d].meta.rsn != rmdl[c].c.exp_rsn) begin
            send(c, 0);
            break;
          end
        end
      end
      @(posedge clk);
      n++;
    end
    repeat (30) @(posedge clk);
    if (n >= max)
      fail($sformatf(
           "not idle: adm %0d cls %0d dlv %0d held %0d ans %0d ops %0d/%0d acks %0d rel %0d pulls %0d",
           adm_q.size(),
           cls_q.size(),
           exp_dlv.size(),
           held.size(),
           ans_q.size(),
           xpend.size(),
           xcommit.size(),
           exp_ack.size(),
           rel_pending.size(),
           busy_pulls()
           ));
    if (n >= max) begin
      for (int d = 0; d < POOL; d++)
      if (pulls[d].st != P_FREE)
        $display(
            "  pull %0d state %0d conn %0d rsn %h redeliveries %0d, exp_rsn %h block %0d rnr_rsn %h",
            d,
            pulls[d].st,
            pulls[d].meta.conn,
            pulls[d].meta.rsn,
            pulls[d].redeliveries,
            rmdl[pulls[d].meta.conn].c.exp_rsn,
            rmdl[pulls[d].meta.conn].c.rnr_block,
            rmdl[pulls[d].meta.conn].c.rnr_rsn
        );
    end
  endtask

  function automatic logic [28:0] pull_index_tb(int d);
    return {pulls[d].meta.rsn[28-DESC_W:0], desc_t'(d)};
  endfunction

  // Q_REDLV expected for pull d, whose re-delivery check is made now
  function automatic void expect_redlv(int d);
    xop_t o;
    o = '{
        Q_REDLV,
        int'(pulls[d].meta.conn),
        int'(pulls[d].meta.gen),
        0,
        int'(pulls[d].meta.rsn),
        0,
        0,
        0,
        0,
        0,
        0
    };
    xpend.push_back(o);
    pulls[d].redeliveries++;
  endfunction

  function automatic int list_pos(int c, int d);
    foreach (plist[c][i]) if (plist[c][i] == d) return i;
    return -1;
  endfunction

  // A refusal on an ordered connection: a pull refused at its first
  // delivery joins the tail, one delivered again stays at the head, and
  // one of a gone generation may join no list
  function automatic void list_refused(int d);
    int c, k;
    c = int'(pulls[d].meta.conn);
    if (!ordered_c[c]) return;
    k = list_pos(c, d);
    pdue[d] = 0;
    if (k < 0 && unlisted(d)) begin
      pulls[d].orphan = 1;
      n_orphan++;
      return;
    end
    if (k < 0) begin
      if (plist[c].size() > 0 &&
          !(((int'(pulls[d].meta.rsn) - int'(pulls[plist[c][$]].meta.rsn)) & SEQ_MASK) inside {[1:SEQ_MASK/2]}))
        fail($sformatf("pull %0d refused out of RSN order", d));
      plist[c].push_back(d);
      if (plist[c].size() > n_list_max) n_list_max = plist[c].size();
    end else if (k != 0) begin
      fail($sformatf("pull %0d refused again behind the head of its list", d));
    end
  endfunction

  // An ordered pull reports an answer other than RNR to the receive
  // context
  function automatic void expect_pull_ans(int d);
    xop_t o;
    if (!ordered_c[pulls[d].meta.conn]) return;
    o = '{Q_PULL_ANS, int'(pulls[d].meta.conn), int'(pulls[d].meta.gen), 0, int'(pulls[d].meta.rsn), 0, 0,
          0, 0, 0, 0};
    xpend.push_back(o);
  endfunction

  // A timeout of an ordered pull is reported to the receive context
  function automatic void expect_pull_tmo(int d);
    xop_t o;
    if (!ordered_c[pulls[d].meta.conn]) return;
    n_ord_timeout++;
    o = '{Q_PULL_TMO, int'(pulls[d].meta.conn), int'(pulls[d].meta.gen), 0, int'(pulls[d].meta.rsn), 0, 0,
          0, 0, 0, 0};
    xpend.push_back(o);
  endfunction

  // An answer other than RNR takes the head off its list
  function automatic void list_left(int d);
    int c, k;
    c = int'(pulls[d].meta.conn);
    drop_owed_answer(d);
    k = list_pos(c, d);
    if (k < 0) return;
    if (k != 0) fail($sformatf("pull %0d left its list from behind the head", d));
    list_pop(c);
  endfunction

  // The head leaves, and a new head whose delay has passed is checked
  function automatic void list_pop(int c);
    void'(plist[c].pop_front());
    if (plist[c].size() > 0 && pdue[plist[c][0]]) begin
      n_list_kick++;
      pdue[plist[c][0]] = 0;
      expect_check(plist[c][0]);
    end
  endfunction

  // A timeout on an ordered connection keeps the pull on its list, at the
  // tail or at the head it already holds
  function automatic void tmo_left(int d);
    int c;
    c = int'(pulls[d].meta.conn);
    if (!ordered_c[c]) begin
      list_left(d);
      return;
    end
    drop_owed_answer(d);

    // A refusal already on the response port when the timer fired is stale
    // and binds nothing (interface section 5.4)
    for (int k = refused[c].size() - 1; k >= 0; k--) begin
      if (refused[c][k] == int'(pulls[d].meta.rsn)) refused[c].delete(k);
    end
    pulls[d].kept = 1;
    list_refused(d);
  endfunction

  // A pull whose generation has gone joins only a list of its own
  // generation, and never takes over the list of a newer one
  function automatic bit unlisted(int d);
    int c;
    c = int'(pulls[d].meta.conn);
    return !(rmdl[c].c.state == CONN_OPEN && rmdl[c].c.gen == pulls[d].meta.gen) &&
        !(plist[c].size() > 0 && pulls[plist[c][0]].meta.gen == pulls[d].meta.gen);
  endfunction

  // Timed-out pull of an old generation that no list holds
  function automatic int orphan_pull(int c, int gen, int rsn);
    for (int d = 0; d < POOL; d++) begin
      if (pulls[d].orphan && int'(pulls[d].meta.conn) == c && int'(pulls[d].meta.gen) == gen &&
          int'(pulls[d].meta.rsn) == (rsn & SEQ_MASK))
        return d;
    end
    return -1;
  endfunction

  // Timed-out pull of connection c with RSN rsn on its list
  function automatic int kept_pull(int c, int rsn);
    foreach (plist[c][i]) begin
      if (pulls[plist[c][i]].kept && int'(pulls[plist[c][i]].meta.rsn) == (rsn & SEQ_MASK))
        return plist[c][i];
    end
    return -1;
  endfunction

  function automatic void expect_check(int d);
    if (pulls[d].kept) expect_pass(d);
    else expect_redlv(d);
  endfunction

  function automatic void expect_pass(int d);
    xop_t o;
    o = '{Q_PULL_PASS, int'(pulls[d].meta.conn), int'(pulls[d].meta.gen), 0, int'(pulls[d].meta.rsn), 0,
          0, 0, 0, 0, 0};
    xpend.push_back(o);
  endfunction

  // The ULP's answer owed to a pull that leaves the ULP without it
  function automatic void drop_owed_answer(int d);
    int c;
    c = int'(pulls[d].meta.conn);
    if (ordered_c[c]) begin
      tgt_handle_t h;
      h = '{rsvd: '0, kind: TREQ_PULL, index: pull_index_tb(d)};
      ord_answered(c, h);
      // The ULP answers an ordered connection in delivery order, so an
      // answer still owed to a pull its timer has taken is never given, and
      // a refusal it would have made no longer holds back later requests
      for (int i = ans_q.size() - 1; i >= 0; i--) begin
        if (ans_q[i].r.handle == h) begin
          if (ans_q[i].r.status == TRSP_RNR) begin
            for (int k = refused[c].size() - 1; k >= 0; k--) begin
              if (refused[c][k] == int'(pulls[d].meta.rsn)) refused[c].delete(k);
            end
          end
          ans_q.delete(i);
        end
      end
    end
  endfunction

  function automatic pull_t empty_pull();
    pull_t p;
    p.st           = P_FREE;
    p.meta         = '0;
    p.answer       = 0;
    p.addr         = '0;
    p.len          = 0;
    p.code         = 0;
    p.cancel_seen  = 0;
    p.tmo_pushed   = 0;
    p.shown        = 0;
    p.spilled      = 0;
    p.kept         = 0;
    p.orphan       = 0;
    p.cancel_owed  = 0;
    p.tmo_deadline = 0;
    p.accepted     = 0;
    p.txn_seen     = 0;
    p.list_seen    = 0;
    p.st_seen      = 0;
    p.appended     = 0;
    p.rnr_ts       = 0;
    p.delay_us     = 0;
    p.redeliveries = 0;
    return p;
  endfunction

  function automatic int owed_wakes();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) n += wake_owed[c];
    return n;
  endfunction

  function automatic int busy_pulls();
    int n;
    n = 0;
    for (int d = 0; d < POOL; d++) if (pulls[d].st != P_FREE) n++;
    return n;
  endfunction

  // Target timers kept in presentation order inside the layer. The
  // match-word write that puts the pull at the ULP takes the timer, which
  // runs from the first cycle the pull is presented on req_*, at each
  // delivery. The queue head is decided by the match in the order of its
  // turn against the answers: at its deadline an error response, or when
  // the queue is full a move to the wheel with the same deadline.
  localparam longint TMO_LATE_NS = 4000;
  bit req_mid = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_mid = 0;
    end else begin
      if (dut.u_pull.tq_push) begin
        int d;
        d = int'(dut.u_pull.sr_waddr);
        if (pulls[d].tmo_pushed) fail($sformatf("target timer of %0d started twice", d));
        pulls[d].tmo_pushed   = 1;
        pulls[d].spilled      = 0;
        // A re-delivery is presented after this write, while the first
        // beat of a two-beat pull request may be presented before it
        if (pulls[d].st == P_PARKED) pulls[d].shown = 0;
      end
      if (req_valid && !req_mid && req_meta.kind == TREQ_PULL &&
          !pulls[int'(req_meta.handle.index[DESC_W-1:0])].shown) begin
        int d;
        d = int'(req_meta.handle.index[DESC_W-1:0]);
        pulls[d].shown        = 1;
        pulls[d].tmo_deadline = (longint'(ts[31:0]) + longint'(cfg.tgt_timeout_ns)) & 64'hFFFFFFFF;
      end
      if (req_valid && req_ready) req_mid = !req_last;
      if (dut.u_pull.tq_valid && dut.u_pull.tq_ready) begin
        int d;
        d = int'(dut.u_pull.tq_op.desc);
        if (pulls[d].st == P_AT_ULP && !pulls[d].spilled &&
            longint'(dut.u_pull.tq_op.deadline) == pulls[d].tmo_deadline) begin
          if (dut.u_pull.tq_op.spill) begin
            pulls[d].spilled = 1;
            n_spill++;
          end else begin
            if (((longint'(ts[31:0]) - pulls[d].tmo_deadline) & 64'h80000000) != 0)
              fail($sformatf("pull %0d timed out before its deadline", d));
            tmo_left(d);
            expect_pull_tmo(d);
            pulls[d].st = P_ANSWERED;
            pulls[d].answer = 3;
            n_timeout++;
          end
        end
      end
    end
  end

  // A pull left at the ULP times out soon after its deadline; sampled
  // between edges, once the model's updates have settled
  always @(negedge clk) begin
    if (rst_n && cycle % 64 == 0) begin
      for (int d = 0; d < POOL; d++) begin
        if (pulls[d].st == P_AT_ULP &&
            (((longint'(ts[31:0]) - pulls[d].tmo_deadline - TMO_LATE_NS) & 64'h80000000) == 0) &&
            (((longint'(ts[31:0]) - pulls[d].tmo_deadline) & 64'h80000000) == 0))
          fail($sformatf("pull %0d still at the ULP past its deadline", d));
      end
    end
  end

  // Every push answer but TRSP_CIE returns its slot, and every freed CIE
  // record returns one later
  task automatic check_slots();
    int exp_ret;
    int exp_dup;

    // Probes keep arriving in the background, and the duplicate count is
    // registered, so a fill taken at the last edge is not counted yet
    @(negedge clk);
    exp_dup = n_fill_dup - ((dup_cycle == cycle - 1) ? 1 : 0);
    exp_ret = n_push_ans - n_cie_ans + n_rec_freed;
    if (n_slot_ret != exp_ret)
      fail($sformatf("%0d slot returns, expected %0d", n_slot_ret, exp_ret));
    if ($countones(dut.u_push.rec_valid_q) != recs.size())
      fail($sformatf("%0d CIE records held, expected %0d", $countones(dut.u_push.rec_valid_q), recs.size()));
    if (n_dup_stat != exp_dup)
      fail($sformatf("%0d duplicate fills counted, expected %0d", n_dup_stat, exp_dup));
    if (n_tmr_stale_stat != n_tmr_stale)
      fail($sformatf("%0d stale timer entries counted, expected %0d", n_tmr_stale_stat, n_tmr_stale));
  endtask

  // Teardown of a connection: the end of its walk, then the close of its
  // receive side
  task automatic teardown_pulse(int c);
    walk_end(c);
    close_rx(c);
  endtask

  task automatic walk_end(int c);
    td_conn <= conn_t'(c);
    td_done <= 1;
    @(posedge clk);
    td_done <= 0;
    for (int i = recs.size() - 1; i >= 0; i--) begin
      if (recs[i].conn == c) begin
        recs.delete(i);
        n_rec_freed++;
      end
    end
  endtask

  // Written under a testbench lock like a generation change. A closed
  // connection keeps no record.
  task automatic close_rx(int c);
    while (!u_rx_store.tb_lock(c)) @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    rmdl[c].c.state = CONN_CLOSED;
    rmdl[c].c.gen = gen_t'(rmdl[c].c.gen + 1);
    gens[c] = int'(rmdl[c].c.gen);
    u_rx_store.bd_write(c, rmdl[c]);
    u_rx_store.tb_unlock(c);
    for (int i = recs.size() - 1; i >= 0; i--) begin
      if (recs[i].conn == c) begin
        recs.delete(i);
        n_rec_freed++;
      end
    end
  endtask

  task automatic check_store();
    repeat (10) @(posedge clk);
    for (int c = 0; c < NUM_CONN; c++) begin
      if (word_t'(u_rx_store.mem[c]) != rmdl[c]) fail($sformatf("receive context %0d differs", c));
    end
  endtask

  task automatic do_reset();
    rst_n <= 0;
    rx_valid <= 0;
    rsp_valid <= 0;
    acc_valid <= 0;
    exp_valid <= 0;
    repeat (3) @(posedge clk);
    adm_q.delete();
    cls_q.delete();
    exp_dlv.delete();
    ans_q.delete();
    held.delete();
    xpend.delete();
    xcommit.delete();
    exp_ack.delete();
    got_ack.delete();
    rel_pending.delete();
    stale_rel.delete();
    lock_conn_q.delete();
    rel_owed = 0;
    free_descs.delete();
    beat_i = 0;
    for (int c = 0; c < NUM_CONN; c++) wake_owed[c] = 0;
    n_push_sent = 1;
    n_slot_ret  = 0;
    n_push_ans  = 0;
    n_ord_timeout = 0;
    n_cie_ans   = 0;
    n_rec_freed = 0;
    n_tmr_stale = 0;
    n_tmr_stale_stat = 0;
    n_fill_dup = 0;
    n_dup_stat = 0;
    dup_cycle = -1;
    recs.delete();
    for (int c = 0; c < NUM_CONN; c++) begin
      plist[c].delete();
      ordq[c].delete();
      ordq_rsn[c].delete();
      rnr_inflight[c] = 0;
      refused[c].delete();
      need_push[c] = 0;
    end
    for (int d = 0; d < POOL; d++) pdue[d] = 0;
    for (int d = 0; d < POOL; d++) begin
      pulls[d] = empty_pull();
      pulls[d].st = P_FREE;
      free_descs.push_back(d);
      for (int k = 0; k < 6; k++) tmrs[k][d] = '{0, 0, 0};
    end
    // A push offered in the first cycle after reset
    begin
      cls_t p;
      p.id = 0;
      p.ack_req = 0;
      p.meta = '0;
      p.meta.pkt_type = PKT_PUSH_DATA;
      cls_q.push_back(p);
      rx_meta <= p.meta;
    end
    rx_valid <= 1;
    rx_last  <= 1;
    rx_keep  <= '0;
    rx_ack_req <= 0;
    rx_probe <= 0;
    @(posedge clk);
    rst_n <= 1;
    wait (u_rx_store.init_count >= 3);
    @(posedge clk);
    for (int c = 0; c < NUM_CONN; c++) setup(c, 0);
    wait (rinit && tinit);
    // The first push was delivered on connection 0, answer it
    @(posedge clk);
  endtask

  initial begin
    #(CYCLES * 2);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1);
  end


  initial begin
    rst_n = 0;
    repeat (4) @(posedge clk);
    do_reset();
    wait_first();

    // Unordered traffic, every answer kind, acceptances of pull data
    acc_on = 1;
    traffic(400, 0, 8, 40);
    acc_on = 0;
    wait_idle(40000);
    check_store();
    $display(
        "unordered: push answers %0d, slot returns %0d, pull responses %0d, timeouts %0d, re-deliveries %0d, releases %0d",
        n_push_ans, n_slot_ret, n_pull_acc, n_timeout, n_redeliver, n_rel);
    check_slots();
    if (n_pull_acc == 0 || n_timeout == 0 || n_redeliver == 0 || n_rel == 0)
      fail("a case was not reached");

    // Ordered connections: refusals rewind the expected RSN, and refused
    // pulls wait on their connection's list in RSN order
    for (int c = 8; c < 12; c++) setup(c, 1);
    traffic(200, 8, 4, 40);
    wait_idle(40000);
    check_store();
    $display("ordered: %0d parked pulls due behind the head of their list, %0d checked when they became the head, %0d parked at most",
             n_list_due, n_list_kick, n_list_max);
    if (n_list_kick == 0) fail("no parked pull reached the head of its list with its delay passed");
    $display("timed-out ordered pulls: %0d checks on their lists, %0d behind the head, %0d passed by the expected RSN there, %0d left",
             n_pass, n_pass_behind, n_pass_step, n_pass_left);
    if (n_pass_left == 0) fail("no timed-out ordered pull left its list");

    fresh_timeout_case();
    old_gen_case();
    timer_fill_case();

    // CIE records: a push sent again is answered from its record, teardown
    // frees the records of its connection, and an answer that comes after
    // its connection has gone keeps no record
    begin
      rec_t r;
      int again0;
      cie_fill_on = 0;
      cie_all = 1;
      for (int i = 0; i < 3; i++) send(14, 0);
      wait_idle(20000);
      if (recs.size() != 3) fail($sformatf("%0d CIE records on connection 14, expected 3", recs.size()));
      check_slots();
      again0 = n_again;
      r = recs[0];
      send_probe(r.conn, r.gen, r.psn, r.rsn, 0);
      wait_idle(5000);
      if (n_again != again0 + 1) fail("push sent again drew no NACK_CIE from its record");
      teardown_pulse(14);
      send_probe(r.conn, r.gen, r.psn, r.rsn, 0);
      wait_idle(5000);
      check_slots();
      if (n_again != again0 + 1) fail("a record outlived the teardown of its connection");

      hold_ans = 1;
      for (int i = 0; i < 2; i++) send(15, 0);
      while (held.size() < 2) @(posedge clk);

      // Generation change under a testbench lock. A push can reach the ULP
      // before its admission write-back lands, so the change waits until no
      // RMW of the connection is in flight and the commit log has caught up.
      while (!u_rx_store.tb_lock(15)) @(posedge clk);
      @(posedge clk);
      @(negedge clk);
      rmdl[15].c.gen = gen_t'(rmdl[15].c.gen + 1);
      gens[15] = int'(rmdl[15].c.gen);
      u_rx_store.bd_write(15, rmdl[15]);
      u_rx_store.tb_unlock(15);
      hold_ans = 0;
      wait_idle(5000);
      check_slots();
      check_store();

      cie_all = 0;
      cie_fill_on = 1;
      $display("CIE records: %0d answers, %0d pushes sent again, %0d fills, %0d fills without a record",
               n_cie_ans, n_again, n_fill, n_fill_dup);
      if (n_fill == 0 || n_fill_dup == 0) fail("a CIE case was not reached");
    end

    // A connection torn down while its pull is at the ULP
    begin
      int st0;
      st0 = n_stale;
      no_answer_pct = 0;
      send(12, 1);
      begin
        bit any;
        any = 0;
        while (!any) begin
          for (int d = 0; d < POOL; d++) if (pulls[d].st == P_AT_ULP) any = 1;
          @(posedge clk);
        end
      end
      begin
        tx_ctx_t t;
        t = tx_ctx_t'(u_tx_store.mem[12]);
        t.gen = gen_t'(t.gen + 1);
        u_tx_store.bd_write(12, t);
      end
      wait_idle(20000);
      if (n_stale == st0) fail("stale pull was not released");

      // Left unanswered, a pull of the torn-down connection goes at its
      // target timer, which counts once as stale
      st0 = n_tmr_stale;
      no_answer_pct = 100;
      send(12, 1);
      wait_idle(20000);
      no_answer_pct = 0;
      check_slots();
      if (n_tmr_stale != st0 + 1) fail("stale pull was not released by its target timer");
    end

    // The ULP holds the release ready low until every release it can be
    // owed is waiting; accepted pull answers then wait for room. The target
    // timeout is long here, so no answer arrives after its pull timed out.
    begin
      int rel0;
      longint c0;
      rel0 = n_rel;
      rel_owed_max = 0;
      rel_limit_cycles = 0;
      cfg.tgt_timeout_ns = 32'd10_000_000;
      no_answer_pct = 0;
      rel_hold = 1;
      fork
        traffic(300, 0, 8, 90);
        begin
          c0 = cycle;
          while (rel_owed < POOL && cycle < c0 + 30000) @(posedge clk);
          repeat (2000) @(posedge clk);
          if (rel_valid && rel_ready) fail("release taken while held");
          rel_hold = 0;
        end
      join
      wait_idle(40000);
      check_store();
      cfg.tgt_timeout_ns = 32'd6000;
      $display("held releases: %0d owed at most, %0d released, %0d cycles at the limit",
               rel_owed_max, n_rel - rel0, rel_limit_cycles);
      if (rel_owed_max != POOL || rel_limit_cycles == 0)
        fail("the release limit was not reached while the ULP held ready low");
      if (rel_owed != 0) fail($sformatf("%0d releases still owed", rel_owed));
    end

    pull_rate_case();
    check_store();
    pull_rnr_rate_case();
    check_store();

    // Answers racing the target timer of the same pull: an answer first is
    // a response, a timer first makes an error response and a stale answer
    begin
      int to0;
      to0 = n_timeout;
      n_ans_first = 0;
      n_tmr_first = 0;
      late = 1;
      no_answer_pct = 0;
      cfg.tgt_timeout_ns = 32'd200;
      traffic(300, 0, 8, 80);
      wait_idle(40000);
      check_store();
      late = 0;
      cfg.tgt_timeout_ns = 32'd6000;
      $display("answer and timer race: %0d answers first, %0d timers first, %0d timeouts, %0d ordered",
               n_ans_first, n_tmr_first, n_timeout - to0, n_ord_timeout);
      if (n_ans_first == 0 || n_tmr_first == 0) fail("the race of answer and timer was not reached");
    end

    // An answer that lands between the end of the walk and the close
    // passes its generation check, and the close frees its record
    begin
      bit got;
      int n;
      cie_all = 1;
      cie_fill_on = 0;
      hold_ans = 1;
      send(13, 0);
      while (held.size() < 1) @(posedge clk);
      walk_end(13);
      hold_ans = 0;
      got = 0;
      n = 0;
      while (!got && n < 5000) begin
        foreach (recs[i]) if (recs[i].conn == 13) got = 1;
        @(posedge clk);
        n++;
      end
      if (!got) fail("no record made between the end of the walk and the close");
      close_rx(13);
      wait_idle(5000);
      check_slots();
      check_store();
      if (dut.u_push.close_q.name() != "CL_IDLE") fail("receive state still read after the close");
      cie_all = 0;
      cie_fill_on = 1;
    end

    // Reset in mid-operation
    no_answer_pct = 10;
    traffic(60, 0, 6, 50);
    do_reset();
    wait_first();
    traffic(150, 0, 8, 40);
    wait_idle(40000);
    check_store();
    check_slots();

    if (u_rx_store.errors != 0 || u_tx_store.errors != 0) fail("store protocol errors");
    $display("target timers moved to the wheel: %0d", n_spill);
    if (n_spill == 0) fail("no target timer was moved to the wheel");
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  // Events of one kind a cycle, in a window of cycles away from the start
  // and end of a run
  function automatic real win_rate(longint ev[$], longint t0, longint t1);
    int n;
    n = 0;
    foreach (ev[i]) if (ev[i] >= t0 && ev[i] < t1) n++;
    return real'(n) / real'(t1 - t0);
  endfunction

  // One event every two cycles, where a kind may be up to two events out of
  // step with the window at each of its ends
  function automatic bit half_rate(real r, longint t0, longint t1);
    return r + 4.0 / real'(t1 - t0) >= 0.5;
  endfunction

  // Pull rate: back-to-back pulls on unordered connections, every port
  // ready, each answered TRSP_ACCEPT at once. The stores run without random
  // backpressure here, like the design's store, because the budget is set for
  // it and the model's stalls alone pull the rate below one every two cycles.
  task automatic pull_rate_case();
    real r_dlv, r_ans, r_app, r_rel;
    longint t0, t1;
    fast = 1;
    u_rx_store.ready_pct = 100;
    u_tx_store.ready_pct = 100;
    u_rx_store.stall_pct = 0;
    u_tx_store.stall_pct = 0;
    no_answer_pct = 0;
    ev_dlv.delete();
    ev_ans.delete();
    ev_app.delete();
    ev_rel.delete();
    for (int i = 0; i < 400; i++) begin
      while (adm_q.size() + cls_q.size() > 4 || free_descs.size() < 2) @(posedge clk);
      send(i % 8, 1);
      @(posedge clk);
    end
    wait_idle(20000);
    fast = 0;
    u_rx_store.ready_pct = 80;
    u_tx_store.ready_pct = 80;
    u_rx_store.stall_pct = 20;
    u_tx_store.stall_pct = 20;
    t0 = ev_dlv[50];
    t1 = ev_dlv[350];
    r_dlv = win_rate(ev_dlv, t0, t1);
    r_ans = win_rate(ev_ans, t0, t1);
    r_app = win_rate(ev_app, t0, t1);
    r_rel = win_rate(ev_rel, t0, t1);
    $display("pull rate: %0d pulls, cycles %0d to %0d, per cycle: delivered %0.3f, answered %0.3f, queued %0.3f, released %0.3f",
             ev_dlv.size(), t0, t1, r_dlv, r_ans, r_app, r_rel);
    if (ev_dlv.size() != 400 || ev_ans.size() != 400 || ev_app.size() != 400 || ev_rel.size() != 400)
      fail("pull rate: not every pull was delivered, answered, queued and released");
    if (!half_rate(r_dlv, t0, t1) || !half_rate(r_ans, t0, t1) || !half_rate(r_app, t0, t1) ||
        !half_rate(r_rel, t0, t1))
      fail("pull rate: a pull event below one every two cycles");
  endtask

  // Refusal rate: every pull refused with RNR at its first delivery and
  // accepted when it comes again, 8 us later, so the burst of refusals fits
  // in the pool
  task automatic pull_rnr_rate_case();
    real r_rnr;
    longint t0, t1;
    int rd0;
    fast = 1;
    rnr_first = 1;
    no_answer_pct = 0;
    rd0 = n_redeliver;
    ev_rnr.delete();
    for (int i = 0; i < 56; i++) begin
      while (adm_q.size() + cls_q.size() > 4 || free_descs.size() < 2) @(posedge clk);
      send(i % 8, 1);
      @(posedge clk);
    end
    wait_idle(40000);
    fast = 0;
    rnr_first = 0;
    if (ev_rnr.size() < 56) begin
      fail($sformatf("refusal rate: %0d refusals", ev_rnr.size()));
    end else begin
      t0 = ev_rnr[8];
      t1 = ev_rnr[48];
      r_rnr = win_rate(ev_rnr, t0, t1);
      $display("refusal rate: %0d pulls refused, %0d delivered again, cycles %0d to %0d, %0.3f refusals per cycle",
               ev_rnr.size(), n_redeliver - rd0, t0, t1, r_rnr);
      if (!half_rate(r_rnr, t0, t1)) fail("refusal rate: below one RNR answer every two cycles");
    end
    if (ev_rnr.size() != 56 || n_redeliver - rd0 != 56)
      fail("refusal rate: not every pull was refused once and delivered again");
  endtask

  // A pull of connection c at the ULP, or -1
  function automatic int pull_at_ulp(int c);
    for (int d = 0; d < POOL; d++) if (pulls[d].st == P_AT_ULP && int'(pulls[d].meta.conn) == c) return d;
    return -1;
  endfunction

  // The ULP drops what it holds of a connection's old generation
  function automatic void ulp_forget(int c);
    ordq[c].delete();
    ordq_rsn[c].delete();
    refused[c].delete();
    need_push[c] = 0;
  endfunction

  // The first pull of a connection just set up times out and leaves its
  // list at its first check, with no other answer on the connection
  task automatic fresh_timeout_case();
    int left0, d, n;
    ulp_forget(8);
    setup(8, 1);
    left0 = n_pass_left;
    no_answer_pct = 100;
    send(8, 1);
    d = -1;
    n = 0;
    while (d < 0 && n < 2000) begin
      d = pull_at_ulp(8);
      @(posedge clk);
      n++;
    end
    no_answer_pct = 0;
    if (d < 0) begin
      fail("fresh connection: pull not delivered");
      return;
    end
    // Its timeout, one REG_RNR_MIN and the free, in cycles of 2 ns
    n = 0;
    while (pulls[d].st != P_FREE && n < int'(cfg.tgt_timeout_ns + cfg.rnr_min_ns) / 2 + 500) begin
      @(posedge clk);
      n++;
    end
    if (pulls[d].st != P_FREE || n_pass_left != left0 + 1)
      fail($sformatf("fresh connection: timed-out pull %0d still held, state %0d", d, pulls[d].st));
    wait_idle(20000);
    check_store();
    $display("fresh connection: timed-out pull left its list %0d cycles after delivery", n);
  endtask

  // A pull of a generation that has gone times out after the connection's
  // new generation has started its list of parked pulls. It must take no
  // part in that list, whose second pull falls due behind the head. The ULP
  // answers in delivery order (interface section 5.4), so its refusal of the
  // old pull cannot follow the new generation's refusals, and the old pull
  // reaches the list by its target timer.
  task automatic old_gen_case();
    int c, a, b1, b2, n, orphan0;
    tx_ctx_t t;
    c = 10;
    orphan0 = n_orphan_left;

    // A push refused earlier is sent again first
    n = 0;
    while (refused[c].size() > 0 && n < 20) begin
      need_push[c] = 1;
      send_owed_pushes();
      wait_idle(20000);
      n++;
    end

    // Old generation: a pull left unanswered, with a short timeout
    cfg.tgt_timeout_ns = 32'd3000;
    no_answer_pct = 100;
    send(c, 1);
    a = -1;
    n = 0;
    while (a < 0 && n < 2000) begin
      a = pull_at_ulp(c);
      @(posedge clk);
      n++;
    end
    no_answer_pct = 0;
    cfg.tgt_timeout_ns = 32'd6000;
    if (a < 0) begin
      fail("old generation: pull not delivered");
      return;
    end

    // Teardown and setup again, as a generation change of both contexts.
    // The ULP drops what it holds of the old generation.
    while (!u_rx_store.tb_lock(c)) @(posedge clk);
    @(posedge clk);
    @(negedge clk);
    rmdl[c].c.gen = gen_t'(rmdl[c].c.gen + 1);
    gens[c] = int'(rmdl[c].c.gen);
    u_rx_store.bd_write(c, rmdl[c]);
    u_rx_store.tb_unlock(c);
    t = tx_ctx_t'(u_tx_store.mem[c]);
    t.gen = gen_t'(t.gen + 1);
    u_tx_store.bd_write(c, t);
    ulp_forget(c);

    // New generation: two pulls refused with a long delay
    hold_ans = 1;
    ulp_rnr_all = 1;
    rnr_first = 1;
    send(c, 1);
    send(c, 1);
    n = 0;
    while (ordq[c].size() < 2 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    hold_ans = 0;
    n = 0;
    while (plist[c].size() < 2 && n < 2000) begin
      @(posedge clk);
      n++;
    end
    ulp_rnr_all = 0;
    rnr_first = 0;
    if (plist[c].size() != 2) begin
      fail($sformatf("old generation: %0d pulls of the new generation parked, expected 2",
                     plist[c].size()));
      return;
    end
    b1 = plist[c][0];
    b2 = plist[c][1];

    // The old pull times out and goes while both wait
    n = 0;
    while (pulls[a].st != P_FREE && n < 4000) begin
      @(posedge clk);
      n++;
    end
    if (n_orphan_left != orphan0 + 1 || pulls[b1].st != P_PARKED || pulls[b2].st != P_PARKED)
      fail($sformatf("old generation: pull %0d in state %0d, %0d released unlisted",
                     a, pulls[a].st, n_orphan_left - orphan0));

    // The head goes out again and its answer waits until the pull behind
    // it has fallen due there
    hold_ans = 1;
    n = 0;
    while (!pdue[b2] && n < 8000) begin
      @(posedge clk);
      n++;
    end
    hold_ans = 0;
    if (!pdue[b2]) fail("old generation: the second pull did not fall due behind the head");
    wait_idle(40000);
    check_store();
    check_slots();
    $display("old generation: timed-out pull released unlisted, new list of pulls %0d and %0d kept its order",
             b1, b2);
  endtask

  // Pulls r, r + 2 and r + 3 with a fill at r + 1, all refused in turn. Pull
  // r comes back and is accepted, and pull r + 2 comes back and is answered
  // by its target timer. The settled RSN then passes the fill, so r + 2
  // leaves its list and r + 3 goes out again (interface sections 9.3 and
  // 9.7).
  task automatic timer_fill_case();
    int c, n, r, redlv0, fills0;
    int d[3];
    bit ok;
    c = 9;
    ulp_forget(c);
    setup(c, 1);
    r = int'(rmdl[c].c.exp_rsn);
    redlv0 = n_redeliver;
    fills0 = n_fill_admit;
    hold_ans = 1;
    ans_script = '{1, 1, 1, 0, 3, 0};
    send(c, 1);
    send_fill(c);
    send(c, 1);
    send(c, 1);
    n = 0;
    while (ordq[c].size() < 3 && n < 4000) begin
      @(posedge clk);
      n++;
    end
    hold_ans = 0;
    if (ordq[c].size() != 3 || n_fill_admit != fills0 + 1) begin
      fail($sformatf("timer behind a fill: %0d pulls delivered, %0d fills admitted", ordq[c].size(),
                     n_fill_admit - fills0));
      return;
    end
    foreach (d[k]) d[k] = -1;
    for (int k = 0; k < POOL; k++) begin
      if (pulls[k].st != P_FREE && int'(pulls[k].meta.conn) == c) begin
        int i;
        i = (int'(pulls[k].meta.rsn) - r) & SEQ_MASK;
        i = (i == 0) ? 0 : (i == 2) ? 1 : (i == 3) ? 2 : 3;
        if (i < 3) d[i] = k;
      end
    end

    // Two refusal delays, the target timeout and a few checks, in cycles
    n = 0;
    while ((pulls[d[0]].st != P_FREE || pulls[d[1]].st != P_FREE || pulls[d[2]].st != P_FREE) &&
           n < 20000) begin
      @(posedge clk);
      n++;
    end
    ok = pulls[d[0]].st == P_FREE && pulls[d[1]].st == P_FREE && pulls[d[2]].st == P_FREE &&
        n_redeliver == redlv0 + 3 && ans_script.size() == 0;
    if (!ok)
      fail($sformatf({"timer behind a fill: pulls %0d %0d %0d in states %0d %0d %0d, %0d re-deliveries, ",
                      "%0d answers unused, expected RSN %h"}, d[0], d[1], d[2], pulls[d[0]].st,
                     pulls[d[1]].st, pulls[d[2]].st, n_redeliver - redlv0, ans_script.size(),
                     rmdl[c].c.exp_rsn));
    ans_script.delete();
    wait_idle(20000);
    check_store();
    if (ok)
      $display("timer behind a fill: the pull behind the timed-out pull went out again, all free after %0d cycles",
               n);
  endtask

  // The push offered at reset reaches the ULP with a fresh slot
  task automatic wait_first();
    int n;
    n = 0;
    while (held.size() == 0 && n < 200) begin
      @(posedge clk);
      n++;
    end
    wait_idle(5000);
  endtask

endmodule

/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on MULTIDRIVEN */
