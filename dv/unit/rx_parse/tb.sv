// =============================================================================
// tb.sv : receive parser unit testbench
// =============================================================================

// Model arithmetic mixes int with narrower fields, and both reset and the
// beat driver drive the stream inputs
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off MULTIDRIVEN */
module tb_rx_parse_run
  import hrm_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int MTU    = 9216
) (
    output bit done,
    output int errs
);

  localparam int NUM_CONN = 256;
  localparam int DATA_WIN = 128;
  localparam int REQ_WIN = 32;
  localparam int TGT_SLOTS = 16;
  localparam int CYCLES = 200000;

  localparam int BYTES = DATA_W / 8;
  localparam int RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN);
  localparam int PAY_MAX = MTU - 64;
  // Guaranteed class buffer size: two MTU packets and 32 records
  localparam int CLS_BEATS = 2 * ((PAY_MAX + BYTES - 1) / BYTES);
  localparam int CLS_PKTS = 32;
  localparam longint TS0 = 64'h0000_0001_0000_0000;
  localparam int SEQ_MASK = 24'hFFFFFF;

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // ===========================================================================
  // Clock, time, configuration
  // ===========================================================================

  logic clk = 0;
  logic rst_n = 0;
  longint cycle = 0;
  logic [63:0] ts;
  cfg_t cfg;
  int errors = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign ts = TS0 + 64'(cycle) * 2;

  task automatic fail(string msg);
    errors++;
    $error("%0d-bit, %0d: %s", DATA_W, cycle, msg);
  endtask

  initial begin
    cfg                  = CFG_DEFAULT;
    cfg.ack_count_thr    = 8'd4;
    cfg.oos_interval_ns  = 32'd300;
    cfg.nack_interval_ns = 32'd100;
    cfg.rnr_min_ns       = 32'd1500;
  end

  // ===========================================================================
  // DUT and context store
  // ===========================================================================

  logic rx_tvalid = 0, rx_tready, rx_tlast = 0;
  logic      [DATA_W-1:0] rx_tdata = '0;
  logic      [ BYTES-1:0] rx_tkeep = '0;
  rx_tuser_t              rx_tuser = '0;
  logic tgt_alloc_valid = 0, tgt_alloc_ready;
  desc_t tgt_alloc_desc = '0;
  logic  push_slot_ret = 0;
  logic tgt_valid, tgt_ready = 0, tgt_last;
  logic         [DATA_W-1:0] tgt_data;
  logic         [ BYTES-1:0] tgt_keep;
  rx_pkt_meta_t              tgt_meta;
  logic                      tgt_ack_req;
  logic                      tgt_probe;
  logic         [       7:0] tgt_admits;
  logic         [       7:0] tgt_out_n;
  logic pd_valid, pd_ready = 0, pd_last;
  logic         [DATA_W-1:0] pd_data;
  logic         [ BYTES-1:0] pd_keep;
  rx_pkt_meta_t              pd_meta;
  logic                      pd_ack_req;
  logic ctrl_valid, ctrl_ready = 0;
  rx_ctrl_t ctrl;
  logic ack_valid, ack_ready = 0;
  ack_req_t              ack;
  logic                  err_valid;
  err_evt_t              err;
  logic     [ST_NUM-1:0] stat_inc;

  logic [1:0] cs_req_valid, cs_req_ready, cs_rsp_valid, cs_wr_valid;
  ctx_op_e [1:0] cs_req_op;
  conn_t [1:0] cs_req_conn, cs_wr_conn;
  logic [1:0][RX_CTX_W-1:0] cs_req_wdata, cs_rsp_data, cs_wr_data;
  logic init_done;

  hrm_rx_parse #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .DATA_W   (DATA_W),
      .MTU      (MTU),
      .TGT_SLOTS(TGT_SLOTS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .ts_i             (ts),
      .init_done_i      (init_done),
      .rx_tvalid_i      (rx_tvalid),
      .rx_tready_o      (rx_tready),
      .rx_tdata_i       (rx_tdata),
      .rx_tkeep_i       (rx_tkeep),
      .rx_tlast_i       (rx_tlast),
      .rx_tuser_i       (rx_tuser),
      .ctx_req_valid_o  (cs_req_valid[0]),
      .ctx_req_ready_i  (cs_req_ready[0]),
      .ctx_req_op_o     (cs_req_op[0]),
      .ctx_req_conn_o   (cs_req_conn[0]),
      .ctx_req_wdata_o  (cs_req_wdata[0]),
      .ctx_rsp_valid_i  (cs_rsp_valid[0]),
      .ctx_rsp_data_i   (cs_rsp_data[0]),
      .ctx_wr_valid_o   (cs_wr_valid[0]),
      .ctx_wr_conn_o    (cs_wr_conn[0]),
      .ctx_wr_data_o    (cs_wr_data[0]),
      .tgt_alloc_valid_i(tgt_alloc_valid),
      .tgt_alloc_ready_o(tgt_alloc_ready),
      .tgt_alloc_desc_i (tgt_alloc_desc),
      .tgt_alloc_spare_o(),
      .tgt_ret_req_i    (1'b0),
      .tgt_ret_valid_o  (),
      .tgt_ret_desc_o   (),
      .push_slot_ret_i  (push_slot_ret),
      .tgt_admits_o     (tgt_admits),
      .tgt_valid_o      (tgt_valid),
      .tgt_ready_i      (tgt_ready),
      .tgt_data_o       (tgt_data),
      .tgt_keep_o       (tgt_keep),
      .tgt_last_o       (tgt_last),
      .tgt_meta_o       (tgt_meta),
      .tgt_ack_req_o    (tgt_ack_req),
      .tgt_probe_o      (tgt_probe),
      .pd_valid_o       (pd_valid),
      .pd_ready_i       (pd_ready),
      .pd_data_o        (pd_data),
      .pd_keep_o        (pd_keep),
      .pd_last_o        (pd_last),
      .pd_meta_o        (pd_meta),
      .pd_ack_req_o     (pd_ack_req),
      .ctrl_valid_o     (ctrl_valid),
      .ctrl_ready_i     (ctrl_ready),
      .ctrl_o           (ctrl),
      .ack_valid_o      (ack_valid),
      .ack_ready_i      (ack_ready),
      .ack_o            (ack),
      .err_valid_o      (err_valid),
      .err_o            (err),
      .stat_inc_o       (stat_inc)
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
  ) u_store (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(cs_req_valid),
      .req_ready_o(cs_req_ready),
      .req_op_i   (cs_req_op),
      .req_conn_i (cs_req_conn),
      .req_wdata_i(cs_req_wdata),
      .rsp_valid_o(cs_rsp_valid),
      .rsp_data_o (cs_rsp_data),
      .wr_valid_i (cs_wr_valid),
      .wr_conn_i  (cs_wr_conn),
      .wr_data_i  (cs_wr_data),
      .init_done_o(init_done)
  );

  // The store counts edges from reset. This offset turns its event times into
  // the testbench's cycle numbers, and it is sampled at the falling edge,
  // where both counts are stable.
  longint store_base = 0;
  always @(negedge clk) if (rst_n) store_base = cycle - u_store.edge_count;

  // ===========================================================================
  // Reference model state
  // ===========================================================================

  typedef struct {
    int id;
    int ptype;
    int index;
    int gen;
    bit f_ord, f_ackreq, f_full, f_err;
    int win;      // window flag
    int pdata_psn;
    int code;
    int psn, rsn, req_psn;
    longint t1;
    int handle;
    int src_handle;
    int kind;
    int len;
    logic [127:0] ulp;
    bit sec, runt;
    bit sec_last;  // sec_err on the last beat only
    bit longer;    // bytes past the announced length
    int bytes_hdr;
    longint arrival;
    byte raw[$];  // header bytes as sent, control packets
  } tpkt_t;

  typedef enum int {
    O_SEC,
    O_BAD,
    O_STALE,
    O_ADOPT,
    O_UNSYNC,
    O_FULL_DROP,
    O_BELOW,
    O_WIN,
    O_CIE_FILL,
    O_DUP,
    O_PAST,
    O_BLOCKED,
    O_OOS,
    O_FILL_WAIT,
    O_REFUSE,
    O_ADMIT
  } outcome_e;

  word_t mdl        [NUM_CONN];  // expected store contents
  bit    last_valid;
  int last_conn, last_dbase, last_rbase, last_pbase;
  longint last_rsp;
  tpkt_t  sent_q     [$];  // data-path packets in arrival order
  longint grant_rsp_q[$];  // response cycle per parser grant
  int     model_out  [int];  // outcome counts

  // Expected and seen outputs
  typedef struct {
    rx_pkt_meta_t meta;
    int           id;
    int           len;
    bit           pay;
    bit           ack_req;
    bit           probe;  // CIE record lookup for the target layer
    bit           maybe;  // a probe the packet credit may have refused
  } exp_cls_t;
  exp_cls_t exp_tgt[$], exp_pd[$];
  err_evt_t got_evt[$];
  ack_req_t exp_ack[$], got_ack[$];
  rx_ctrl_t exp_ctrl[$], got_ctrl[$];
  longint exp_stat[ST_NUM];
  longint got_stat[ST_NUM];
  int exp_err, got_err, n_gen_evt;
  int n_pd_own, n_pd_fill, n_pd_refuse;
  err_evt_t exp_evt[$];

  // Credit accounting for refusal checks
  longint adm_tgt_beats, adm_tgt_pkts, adm_pd_beats, adm_pd_pkts, adm_push, adm_preq;
  longint dlv_tgt_beats, dlv_tgt_pkts, dlv_pd_beats, dlv_pd_pkts, slot_rets, desc_handed;
  typedef struct {longint tgt_beats, tgt_pkts, pd_beats, pd_pkts, rets, handed;} snap_t;
  snap_t grant_snap_q[$];
  desc_t desc_q[$];
  int refusals, oos_sent, nacks_sent, admits, n_probe, n_gap;

  function automatic int seq(longint v);
    return int'(v & SEQ_MASK);
  endfunction

  function automatic bit s_lt(int a, int b);  // a before b
    return (((a - b) & SEQ_MASK) >= 24'h800000);
  endfunction

  function automatic int eff_dwin(word_t w);
    return (w.c.data_win == 0 || w.c.data_win > DATA_WIN) ? DATA_WIN : int'(w.c.data_win);
  endfunction

  function automatic int eff_rwin(word_t w);
    return (w.c.req_win == 0 || w.c.req_win > REQ_WIN) ? REQ_WIN : int'(w.c.req_win);
  endfunction

  // Advance over accepted PSNs, clearing what the base passes
  function automatic word_t adv_data(word_t w);
    for (int i = 0; i < DATA_WIN; i++) begin
      int b;
      b = int'(w.c.data_base) % DATA_WIN;
      if (!w.ack[b]) break;
      w.ack[b]      = 1'b0;
      w.rx[b]       = 1'b0;
      w.c.data_base = seq_t'(w.c.data_base + 1);
    end
    return w;
  endfunction

  function automatic word_t adv_req(word_t w);
    for (int i = 0; i < REQ_WIN; i++) begin
      int b;
      b = int'(w.c.req_base) % REQ_WIN;
      if (!w.req[b]) break;
      w.req[b]     = 1'b0;
      w.c.req_base = seq_t'(w.c.req_base + 1);
    end
    return w;
  endfunction

  function automatic word_t adv_pdata(word_t w);
    for (int i = 0; i < DATA_WIN; i++) begin
      int b;
      b = int'(w.c.pdata_base) % DATA_WIN;
      if (!w.pdata[b]) break;
      w.pdata[b]     = 1'b0;
      w.c.pdata_base = seq_t'(w.c.pdata_base + 1);
    end
    return w;
  endfunction

  // Window a data or request packet's type names
  function automatic int win_of(tpkt_t p);
    if (p.ptype == PKT_PUSH_DATA) return WIN_DATA;
    if (p.ptype == PKT_PULL_REQ) return WIN_REQ;
    if (p.ptype == PKT_PULL_DATA) return WIN_PDATA;
    return p.win;
  endfunction

  // Window field that is 3 or disagrees with the type, a full RESYNC carrying 0
  function automatic bit win_bad(int ptype, bit full, int win);
    case (ptype)
      PKT_PUSH_DATA: return win != WIN_DATA;
      PKT_PULL_REQ:  return win != WIN_REQ;
      PKT_PULL_DATA: return win != WIN_PDATA;
      PKT_RESYNC:    return full ? (win != 0) : (win == 3);
      default:       return win == 3;
    endcase
  endfunction

  function automatic bit is_bad(tpkt_t p);
    bit pay;
    pay = (p.ptype == PKT_PUSH_DATA || p.ptype == PKT_PULL_DATA);
    return p.runt || p.longer || p.index >= NUM_CONN || (pay && p.len > PAY_MAX) ||
        win_bad(p.ptype, p.f_full, p.win);
  endfunction

  function automatic int beats_of(int len);
    return (len + BYTES - 1) / BYTES;
  endfunction

  function automatic byte pay_byte(int id, int i);
    return byte'(id * 31 + i * 7 + 3);
  endfunction

  // ===========================================================================
  // Reference decision for one packet
  // ===========================================================================

  // A packet whose response follows, by one cycle, an update of the same
  // connection is checked against that update's base before its advance
  // (ub_valid, ub_dbase, ub_rbase), so the upper window edge lags by it.
  function automatic outcome_e decide(tpkt_t p, word_t w, longint now, bit ub_valid, int ub_dbase,
                                      int ub_rbase, int ub_pbase, output word_t nw,
                                      output bit ack_v, output ack_req_t a,
                                      output bit credit_dep, output bit gen_evt);
    bit win_req, win_pd, own_pd, is_push, is_preq, is_pdata, is_fill, data_fill, echo_ok;
    int pwin;
    int base, off, win, idx;
    bit marked, stale, ord_chk, gap, fill_safe, fill_step, preq_hold, release_ack;
    int thr, cnt;
    outcome_e o;

    nw         = w;
    ack_v      = 0;
    preq_hold  = 0;
    credit_dep = 0;
    gen_evt    = 0;
    a          = '0;
    is_push    = (p.ptype == PKT_PUSH_DATA);
    is_preq    = (p.ptype == PKT_PULL_REQ);
    is_pdata   = (p.ptype == PKT_PULL_DATA);
    is_fill    = (p.ptype == PKT_RESYNC) && !p.f_full;
    pwin       = win_of(p);
    win_req    = (pwin == WIN_REQ);
    win_pd     = (pwin == WIN_PDATA);
    own_pd     = is_pdata && win_pd;
    data_fill  = is_fill && (pwin == WIN_DATA);
    a.conn     = conn_t'(p.index);
    a.window   = win_e'(pwin);
    a.psn      = seq_t'(p.psn);
    a.rsn      = seq_t'(p.rsn);
    a.handle   = (p.ptype == PKT_RESYNC) ? 0 : p.src_handle;
    a.retry_ns = cfg.rnr_min_ns;
    a.reason   = AR_IMMEDIATE;
    thr        = (cfg.ack_count_thr == 0) ? 1 : int'(cfg.ack_count_thr);

    if (p.sec) return O_SEC;
    if (is_bad(p)) return O_BAD;
    stale = (w.c.state == CONN_CLOSED) || (w.c.state == CONN_ERROR) || (int'(w.c.gen) != p.gen);
    if (stale) begin
      gen_evt = (w.c.state == CONN_OPEN);
      return O_STALE;
    end
    if (w.c.state == CONN_UNSYNC) begin
      if (p.ptype == PKT_RESYNC && p.f_full) begin
        nw.c.state     = CONN_OPEN;
        nw.c.data_base = seq_t'(p.psn);
        nw.c.req_base  = seq_t'(p.req_psn);
        nw.c.pdata_base = seq_t'(p.pdata_psn);
        nw.c.exp_rsn   = seq_t'(p.rsn);
        nw.c.rnr_block = 0;
        nw.c.ans_v     = 0;
        nw.c.fill_v    = 0;
        nw.c.preq_wait = 0;
        nw.c.ack_count = 0;
        nw.req         = '0;
        nw.ack         = '0;
        nw.rx          = '0;
        nw.pdata       = '0;
        return O_ADOPT;
      end
      ack_v = 1;
      a.reason = AR_NACK;
      a.nack_kind = NACK_UNSYNC;
      a.retry_ns = 0;
      return O_UNSYNC;
    end
    if (p.ptype == PKT_RESYNC && p.f_full) return O_FULL_DROP;

    // A push awaiting its ULP answer keeps the echo for its acceptance
    echo_ok = (pwin == WIN_DATA) || ((w.rx & ~w.ack) == '0);
    base = win_req ? int'(w.c.req_base) : win_pd ? int'(w.c.pdata_base) : int'(w.c.data_base);
    win  = win_req ? eff_rwin(w) : eff_dwin(w);
    off  = (p.psn - base) & SEQ_MASK;
    if (off >= 24'h800000) begin
      ack_v = 1;
      return O_BELOW;
    end
    if (off >= win) return O_WIN;
    if (ub_valid && (((p.psn - (win_req ? ub_rbase : win_pd ? ub_pbase : ub_dbase)) & SEQ_MASK) >= win))
      return O_WIN;
    idx = win_req ? (p.psn % REQ_WIN) : (p.psn % DATA_WIN);
    if (data_fill && w.rx[idx] && !w.ack[idx]) begin
      // Left to the target layer, which holds the CIE records
      return O_CIE_FILL;
    end else begin
      marked = win_req ? w.req[idx] : win_pd ? w.pdata[idx] : w.rx[idx];
      if (marked) begin
        ack_v = 1;
        return O_DUP;
      end
      ord_chk = w.c.ordered && (is_push || is_preq || (is_fill && !win_pd));
      if (ord_chk && p.rsn != int'(w.c.exp_rsn)) begin
        if (s_lt(p.rsn, int'(w.c.exp_rsn))) begin
          ack_v = 1;
          return O_PAST;
        end
        a.reason = AR_NACK;
        if (w.c.rnr_block) begin
          a.nack_kind = is_preq ? NACK_RESOURCE : NACK_RNR;
          ack_v = !is_fill && (!w.c.last_nack_v[pwin] ||
                               (32'(now - longint'(w.c.last_nack[pwin])) >= cfg.nack_interval_ns));
          return O_BLOCKED;
        end
        a.nack_kind = NACK_OOS;
        a.rsn = w.c.exp_rsn;
        a.retry_ns = 0;
        ack_v = !w.c.last_oos_v || (32'(now - longint'(w.c.last_oos)) >= cfg.oos_interval_ns);
        return O_OOS;
      end
      // An ordered fill not known to be safe joins the recorded run behind
      // the request before it, or waits
      fill_safe = w.c.ans_v && w.c.ans_next == w.c.exp_rsn;
      fill_step = w.c.fill_v && w.c.fill_pred == w.c.exp_rsn;
      if (ord_chk && is_fill && w.c.fill_v && !fill_safe && !fill_step && w.c.fill_end != w.c.exp_rsn)
        return O_FILL_WAIT;
      credit_dep = is_push || is_preq || is_pdata;
      // A PSN of the window between its base and this packet not received
      // draws an immediate ACK
      gap = 0;
      for (int k = 0; k < off; k++) begin
        int j;
        j = (base + k) & SEQ_MASK;
        if (win_req ? !w.req[j % REQ_WIN] : win_pd ? !w.pdata[j % DATA_WIN] : !w.rx[j % DATA_WIN])
          gap = 1;
      end
      if (gap) n_gap++;
      if (ord_chk) begin
        if (w.c.rnr_block && p.rsn == int'(w.c.rnr_rsn)) nw.c.rnr_block = 0;
        nw.c.exp_rsn = fill_step ? w.c.fill_end : seq_t'(w.c.exp_rsn + 1);
      end
      if (ord_chk && is_fill) begin
        if (fill_safe) begin
          nw.c.ans_next = nw.c.exp_rsn;
          if (fill_step) nw.c.fill_v = 0;
        end else if (!w.c.fill_v) begin
          nw.c.fill_v    = 1;
          nw.c.fill_pred = seq_t'(w.c.exp_rsn - 1);
          nw.c.fill_end  = seq_t'(w.c.exp_rsn + 1);
        end else if (fill_step) begin
          nw.c.fill_pred = seq_t'(w.c.exp_rsn - 1);
        end else begin
          nw.c.fill_end = seq_t'(w.c.exp_rsn + 1);
        end
      end
      if (echo_ok) begin
        nw.c.echo_t1 = p.t1;
        nw.c.echo_psn = seq_t'(p.psn);
        nw.c.echo_win = win_e'(pwin);
        nw.c.echo_arrival = time_t'(p.arrival);
      end
      if (is_push || (is_pdata && !own_pd)) begin
        // Acknowledged at acceptance, so the ACK request travels with it
        nw.rx[idx] = 1;
        if (is_push) nw.c.data_next = seq_t'(p.psn + 1);
        ack_v = gap;
        if (release_wait(nw, w, 0)) begin
          ack_v    = 1;
          a.reason = AR_IMMEDIATE;
        end
        return O_ADMIT;
      end
      // An ordered pull request behind a push not yet accepted waits for it
      // to be acknowledged (interface section 6.3)
      preq_hold = is_preq && w.c.ordered && (((w.rx & ~w.ack) != '0) || w.c.preq_wait);
      if (preq_hold) begin
        nw.c.preq_wait = 1;
        nw.c.preq_data = w.c.data_next;
        nw.c.preq_ack  = p.f_ackreq || (w.c.preq_wait && w.c.preq_ack);
        if (!w.c.preq_wait) nw.c.preq_psn = seq_t'(p.psn);
      end
      if (win_req) begin
        nw.req[idx] = 1;
        nw = adv_req(nw);
      end else if (win_pd) begin
        nw.pdata[idx] = 1;
        nw = adv_pdata(nw);
      end else begin
        nw.rx[idx] = 1;
        nw.ack[idx] = 1;
        nw = adv_data(nw);
      end
      o = O_ADMIT;
      release_ack = release_wait(nw, w, preq_hold);
    end
    // Acknowledged on arrival: fills, pull requests and pull data
    cnt = int'(w.c.ack_count) + 1;
    if (cnt > 255) cnt = 255;
    nw.c.ack_count = 8'(cnt);
    if (echo_ok) begin
      nw.c.echo_t1 = p.t1;
      nw.c.echo_psn = seq_t'(p.psn);
      nw.c.echo_win = win_e'(pwin);
      nw.c.echo_arrival = time_t'(p.arrival);
    end
    if ((p.f_ackreq && !preq_hold) || gap) begin
      ack_v = 1;
      a.reason = AR_IMMEDIATE;
    end else if (cnt >= thr) begin
      ack_v = 1;
      a.reason = AR_THRESHOLD;
    end else if (w.c.ack_count == 0) begin
      ack_v = 1;
      a.reason = AR_ARM;
    end
    if (release_ack) begin
      ack_v = 1;
      a.reason = AR_IMMEDIATE;
    end
    return o;
  endfunction

  // A push-data base that reaches the PSN a waiting pull request needs
  // acknowledges it, at once if it asked for an ACK. The ACK goes with the
  // update that moves the base there, or with a pull request that finds the
  // wait already over.
  function automatic bit release_wait(ref word_t nw, input word_t w, input bit hold);
    if (!nw.c.preq_wait || s_lt(int'(nw.c.data_base), int'(nw.c.preq_data))) return 0;
    nw.c.preq_wait = 0;
    return nw.c.preq_ack && (hold || s_lt(int'(w.c.data_base), int'(nw.c.preq_data)));
  endfunction

  function automatic rx_pkt_meta_t exp_meta(tpkt_t p, word_t w);
    rx_pkt_meta_t m;
    m            = '0;
    m.conn       = conn_t'(p.index);
    m.pkt_type   = pkt_type_e'(p.ptype);
    m.ordered    = w.c.ordered;
    m.psn        = seq_t'(p.psn);
    m.rsn        = seq_t'(p.rsn);
    m.ulp_hdr    = p.ulp;
    m.gen        = w.c.gen;
    m.handle     = p.handle;
    m.src_handle = p.src_handle;
    m.len        = len_t'(p.len);
    m.error      = (p.ptype == PKT_PULL_DATA) && p.f_err;
    m.kind       = (p.ptype == PKT_PULL_DATA) ? 8'(p.kind) : 8'h00;
    m.code       = (p.ptype == PKT_PULL_DATA) ? 8'(p.code) : 8'h00;
    m.report     = (p.ptype == PKT_PULL_REQ) && w.c.ordered && w.c.fill_v;
    m.t1         = p.t1;
    m.arrival    = time_t'(p.arrival);
    return m;
  endfunction

  // Apply one data-path packet in commit order
  task automatic model_packet(tpkt_t p, bit has_grant, longint rsp_cyc, bit wrote,
                              logic [RX_CTX_W-1:0] wdata, snap_t sn);
    word_t w, nw;
    bit ack_v, cdep, gen_evt;
    ack_req_t a;
    outcome_e o;
    longint now;
    int beats;
    bit refuse_ok;
    bit gap;

    // Rate limits use the time of two cycles before the response
    now = TS0 + (rsp_cyc - 2) * 2;
    w   = (p.index < NUM_CONN) ? mdl[p.index] : '0;
    gap = has_grant && last_valid && (last_conn == p.index) && (last_rsp == rsp_cyc - 1);
    o   = decide(p, w, now, gap, last_dbase, last_rbase, last_pbase, nw, ack_v, a, cdep, gen_evt);
    if (has_grant) begin
      last_valid = 1;
      last_conn  = p.index;
      last_rsp   = rsp_cyc;
      if (o == O_ADOPT) begin
        last_dbase = int'(nw.c.data_base);
        last_rbase = int'(nw.c.req_base);
        last_pbase = int'(nw.c.pdata_base);
      end else if (!gap) begin
        last_dbase = int'(w.c.data_base);
        last_rbase = int'(w.c.req_base);
        last_pbase = int'(w.c.pdata_base);
      end
    end
    beats = (p.ptype == PKT_PUSH_DATA || p.ptype == PKT_PULL_DATA) ? beats_of(p.len) : 0;

    if (!has_grant) begin
      if (!(o == O_SEC || o == O_BAD)) fail($sformatf("packet %0d retired without access", p.id));
    end else if (o == O_SEC || o == O_BAD) begin
      fail($sformatf("packet %0d should not access the store", p.id));
    end else if (cdep && !wrote) begin
      // Refused for lack of credit: legal only if a credit could be short
      refuse_ok = 0;
      if (p.ptype == PKT_PUSH_DATA) begin
        refuse_ok = (adm_tgt_beats - sn.tgt_beats + beats > CLS_BEATS) ||
                    (adm_tgt_pkts - sn.tgt_pkts + 1 > CLS_PKTS) || (adm_push - sn.rets + 1 > TGT_SLOTS);
      end else if (p.ptype == PKT_PULL_REQ) begin
        refuse_ok = (sn.handed - adm_preq <= 0) || (adm_tgt_pkts - sn.tgt_pkts + 1 > CLS_PKTS);
      end else begin
        refuse_ok = (adm_pd_beats - sn.pd_beats + beats > CLS_BEATS) ||
                    (adm_pd_pkts - sn.pd_pkts + 1 > CLS_PKTS);
      end
      if (!refuse_ok) fail($sformatf("packet %0d refused with credit available", p.id));
      o = O_REFUSE;
      nw = w;
      a.reason = AR_NACK;
      a.nack_kind = (p.ptype == PKT_PULL_REQ) ? NACK_RESOURCE : NACK_RNR;
      a.rsn = seq_t'(p.rsn);
      ack_v = !w.c.last_nack_v[win_of(p)] ||
              (32'(now - longint'(w.c.last_nack[win_of(p)])) >= cfg.nack_interval_ns);
      refusals++;
      if ($test$plusargs("trace"))
        $display(
            "%0d refuse id %0d conn %0d psn %h base %h last_nack %h now %h ack %0d",
            cycle,
            p.id,
            p.index,
            p.psn,
            w.c.data_base,
            w.c.last_nack[WIN_DATA],
            32'(now),
            ack_v
        );
    end

    model_out[o] = model_out.exists(o) ? model_out[o] + 1 : 1;
    if (o == O_ADMIT && win_of(p) == WIN_PDATA) begin
      if (p.ptype == PKT_PULL_DATA) n_pd_own++;
      else n_pd_fill++;
    end
    if (o == O_REFUSE && win_of(p) == WIN_PDATA) n_pd_refuse++;

    // Store write
    if (has_grant) begin
      bit exp_wr;
      exp_wr = (nw != w);
      if (exp_wr != wrote) begin
        fail($sformatf(
             "packet %0d type %0d outcome %s: write %0d expected %0d",
             p.id,
             p.ptype,
             o.name(),
             wrote,
             exp_wr
             ));
      end else if (wrote && (word_t'(wdata) != nw)) begin
        word_t g;
        g = word_t'(wdata);
        fail($sformatf(
             "packet %0d outcome %s: context mismatch base %h/%h req %h/%h exp %h/%h cnt %0d/%0d",
             p.id,
             o.name(),
             g.c.data_base,
             nw.c.data_base,
             g.c.req_base,
             nw.c.req_base,
             g.c.exp_rsn,
             nw.c.exp_rsn,
             g.c.ack_count,
             nw.c.ack_count
             ));
        $display("  got rx %h ack %h req %h", g.rx, g.ack, g.req);
        $display("  exp rx %h ack %h req %h", nw.rx, nw.ack, nw.req);
      end
      mdl[p.index] = nw;
    end

    // Statistics
    case (o)
      O_SEC: exp_stat[ST_SEC_DROP]++;
      O_BAD, O_STALE: exp_stat[ST_STALE_DROP]++;
      O_FULL_DROP, O_BELOW, O_DUP, O_PAST: exp_stat[ST_DUP_DROP]++;
      O_WIN, O_OOS: exp_stat[ST_WIN_DROP]++;
      O_BLOCKED, O_FILL_WAIT, O_REFUSE: exp_stat[ST_ADMIT_REFUSE]++;
      default: ;
    endcase
    if (o == O_SEC) begin
      exp_err++;
      exp_evt.push_back('{EVT_SEC_ERR, conn_t'(p.index % NUM_CONN), 14'd0});
    end
    if (gen_evt) begin
      exp_err++;
      n_gen_evt++;
      exp_evt.push_back('{EVT_STALE_GEN, conn_t'(p.index), 14'(p.gen)});
    end
    if (ack_v) begin
      exp_ack.push_back(a);
      if (a.reason == AR_NACK && a.nack_kind == NACK_OOS) oos_sent++;
      if (a.reason == AR_NACK) nacks_sent++;
    end

    // CIE record lookups: a fill of a received push, or a push sent again
    // before its acceptance. The packet credit at the decision is at least
    // the one seen at the grant.
    if (has_grant && (o == O_CIE_FILL || (o == O_DUP && p.ptype == PKT_PUSH_DATA &&
                                          w.rx[p.psn % DATA_WIN] && !w.ack[p.psn % DATA_WIN]))) begin
      exp_cls_t e;
      e.meta    = exp_meta(p, w);
      e.id      = p.id;
      e.len     = 0;
      e.pay     = 0;
      e.ack_req = (o == O_CIE_FILL) && p.f_ackreq;
      e.probe   = 1;
      e.maybe   = (adm_tgt_pkts - sn.tgt_pkts + 1 > CLS_PKTS);
      if (!e.maybe) adm_tgt_pkts++;
      exp_tgt.push_back(e);
      n_probe++;
    end

    // Delivery
    if (o == O_ADMIT) begin
      exp_cls_t e;
      admits++;
      e.meta = exp_meta(p, w);
      e.id   = p.id;
      e.len  = p.len;
      e.pay  = (beats > 0);
      e.ack_req = p.f_ackreq && (p.ptype == PKT_PUSH_DATA);
      e.probe = 0;
      e.maybe = 0;
      if (p.ptype == PKT_PUSH_DATA) begin
        adm_tgt_beats += beats;
        adm_tgt_pkts++;
        adm_push++;
        exp_tgt.push_back(e);
      end else if (p.ptype == PKT_PULL_REQ) begin
        if (desc_q.size() == 0) begin
          fail("pull request admitted without a descriptor");
        end else begin
          e.meta.desc = desc_q.pop_front();
        end
        adm_tgt_pkts++;
        adm_preq++;
        exp_tgt.push_back(e);
      end else if (p.ptype == PKT_PULL_DATA) begin
        adm_pd_beats += beats;
        adm_pd_pkts++;
        exp_pd.push_back(e);
      end
    end
  endtask

  // ===========================================================================
  // Commit-order processing of store events
  // ===========================================================================

  snap_t wr_snap_q[$];

  task automatic retire_noreq();
    while (sent_q.size() > 0 && (sent_q[0].sec || is_bad(sent_q[0]))) begin
      snap_t z;
      z = '{0, 0, 0, 0, 0, 0};
      model_packet(sent_q.pop_front(), 0, 0, 0, '0, z);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      while (u_store.ev_kind.size() > 0) begin
        int k, c, conn;
        logic [RX_CTX_W-1:0] d;
        longint t;
        k    = u_store.ev_kind.pop_front();
        c    = u_store.ev_client.pop_front();
        conn = u_store.ev_conn.pop_front();
        t    = u_store.ev_cyc.pop_front() + store_base;
        d    = u_store.ev_data.pop_front();
        if (c == 0 && k == 1) begin
          grant_rsp_q.push_back(t);
        end else if (c == 0 && (k == 2 || k == 3)) begin
          longint r;
          snap_t  sn;
          retire_noreq();
          if (sent_q.size() == 0 || grant_rsp_q.size() == 0 || grant_snap_q.size() == 0) begin
            fail("store access with no packet");
          end else begin
            r  = grant_rsp_q.pop_front();
            sn = grant_snap_q.pop_front();
            if (sent_q[0].index != conn) begin
              fail($sformatf("access for %0d, packet for %0d", conn, sent_q[0].index));
              for (int j = 0; j < 4 && j < sent_q.size(); j++)
              $display(
                  "  sent %0d: id %0d type %0d conn %0d len %0d sec %0d runt %0d",
                  j,
                  sent_q[j].id,
                  sent_q[j].ptype,
                  sent_q[j].index,
                  sent_q[j].len,
                  sent_q[j].sec,
                  sent_q[j].runt
              );
            end
            model_packet(sent_q.pop_front(), 1, r, (k == 2), d, sn);
          end
        end else if (c == 1 && k == 2) begin
          mdl[conn] = word_t'(d);
        end
      end
    end
  end

  // Credit snapshot at each parser grant, with the counts from before the
  // grant's edge. The store grants a request a cycle or more after taking it,
  // so the handshake would give an older and looser snapshot.
  snap_t  snap_prev;
  longint grants_seen = 0;
  always @(negedge clk) begin
    if (!rst_n) begin
      grants_seen = 0;
    end else begin
      while (grants_seen < u_store.grants[0]) begin
        grant_snap_q.push_back(snap_prev);
        grants_seen++;
      end
    end
    snap_prev = '{dlv_tgt_beats, dlv_tgt_pkts, dlv_pd_beats, dlv_pd_pkts, slot_rets, desc_handed};
  end

  // ===========================================================================
  // Output monitors
  // ===========================================================================

  int tgt_beat_n, pd_beat_n;
  byte tgt_bytes[$], pd_bytes[$];
  int ret_delay[$];
  bit tgt_stall = 0, pd_stall = 0;
  int ready_pct = 75;

  // A RESYNC header has no ULP header or handles, so a fill's probe is
  // compared without them
  function automatic rx_pkt_meta_t probe_key(rx_pkt_meta_t m);
    if (m.pkt_type == PKT_RESYNC) begin
      m.ulp_hdr    = '0;
      m.handle     = '0;
      m.src_handle = '0;
    end
    return m;
  endfunction

  // A probe the credit may have refused is dropped from the expected
  // stream when the next packet is not that probe
  task automatic skip_maybe(ref exp_cls_t q[$], input bit probe, rx_pkt_meta_t m);
    while (q.size() > 0 && q[0].maybe && !(probe && probe_key(m) == probe_key(q[0].meta))) begin
      if (q[0].meta.pkt_type == PKT_RESYNC) exp_stat[ST_ADMIT_REFUSE]++;
      void'(q.pop_front());
    end
    if (q.size() > 0 && q[0].maybe) adm_tgt_pkts++;
  endtask

  task automatic check_cls(string name, ref exp_cls_t q[$], rx_pkt_meta_t m, logic ack_req,
                           input logic probe, ref byte b[$], input int nbeats);
    exp_cls_t e;
    skip_maybe(q, probe, m);
    if (q.size() == 0) begin
      fail($sformatf("%s packet with none expected, psn %h", name, m.psn));
      return;
    end
    e = q.pop_front();
    if (probe !== e.probe) begin
      fail($sformatf("%s probe flag %b, expected %b, packet %0d", name, probe, e.probe, e.id));
    end
    if (ack_req !== e.ack_req) begin
      fail($sformatf("%s ack request %b, expected %b, packet %0d", name, ack_req, e.ack_req, e.id));
    end
    if (e.probe) begin
      m = probe_key(m);
      e.meta = probe_key(e.meta);
    end
    if (m != e.meta) begin
      fail($sformatf(
           "%s meta mismatch, packet %0d: conn %0d/%0d psn %h/%h type %0d/%0d desc %0d/%0d",
           name,
           e.id,
           m.conn,
           e.meta.conn,
           m.psn,
           e.meta.psn,
           m.pkt_type,
           e.meta.pkt_type,
           m.desc,
           e.meta.desc
           ));
    end
    if (e.pay) begin
      if (b.size() != e.len)
        fail($sformatf("%s packet %0d length %0d expected %0d", name, e.id, b.size(), e.len));
      for (int i = 0; i < b.size() && i < e.len; i++) begin
        if (b[i] !== pay_byte(e.id, i)) begin
          fail($sformatf("%s packet %0d byte %0d wrong", name, e.id, i));
          break;
        end
      end
    end else if (b.size() != 0 || nbeats != 1) begin
      fail($sformatf(
           "%s packet %0d without payload: %0d bytes %0d beats", name, e.id, b.size(), nbeats));
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tgt_bytes.delete();
      pd_bytes.delete();
      tgt_beat_n = 0;
      pd_beat_n  = 0;
      tgt_out_n  = 0;
    end else begin
      if (tgt_valid && tgt_ready) begin
        for (int i = 0; i < BYTES; i++) if (tgt_keep[i]) tgt_bytes.push_back(tgt_data[8*i+:8]);
        tgt_beat_n++;
        if (tgt_keep != '0) dlv_tgt_beats++;
        if (tgt_last) begin
          check_cls("target", exp_tgt, tgt_meta, tgt_ack_req, tgt_probe, tgt_bytes, tgt_beat_n);
          if (tgt_meta.pkt_type == PKT_PUSH_DATA && !tgt_probe)
            ret_delay.push_back($urandom_range(0, 12));
          dlv_tgt_pkts++;
          tgt_out_n = tgt_out_n + 8'd1;
          tgt_bytes.delete();
          tgt_beat_n = 0;
        end
      end
      if (pd_valid && pd_ready) begin
        for (int i = 0; i < BYTES; i++) if (pd_keep[i]) pd_bytes.push_back(pd_data[8*i+:8]);
        pd_beat_n++;
        if (pd_keep != '0) dlv_pd_beats++;
        if (pd_last) begin
          check_cls("pull data", exp_pd, pd_meta, pd_ack_req, 1'b0, pd_bytes, pd_beat_n);
          dlv_pd_pkts++;
          pd_bytes.delete();
          pd_beat_n = 0;
        end
      end
      if (ack_valid && ack_ready) got_ack.push_back(ack);
      if (ctrl_valid && ctrl_ready) got_ctrl.push_back(ctrl);
      if (err_valid) begin
        got_err++;
        got_evt.push_back(err);
      end
      for (int s = 0; s < ST_NUM; s++) if (stat_inc[s]) got_stat[s]++;
    end
  end

  // In-order comparison of requests and control packets
  always @(posedge clk) begin
    while (got_ack.size() > 0 && exp_ack.size() > 0) begin
      ack_req_t g, e;
      g = got_ack.pop_front();
      e = exp_ack.pop_front();
      if (g.conn != e.conn || g.reason != e.reason ||
          (e.reason == AR_NACK && (g.nack_kind != e.nack_kind || g.window != e.window ||
                                   g.psn != e.psn || g.rsn != e.rsn || g.handle != e.handle ||
                                   g.retry_ns != e.retry_ns))) begin
        fail($sformatf("ack request %p, expected %p", g, e));
      end
    end
    while (got_ctrl.size() > 0 && exp_ctrl.size() > 0) begin
      rx_ctrl_t g, e;
      g = got_ctrl.pop_front();
      e = exp_ctrl.pop_front();
      if (g != e)
        fail($sformatf(
             "control packet mismatch conn %0d/%0d arrival %0d/%0d",
             g.conn,
             e.conn,
             g.arrival,
             e.arrival
             ));
    end
  end

  // Consumers, slot returns and descriptor supply
  always @(posedge clk) begin
    if (!rst_n) begin
      tgt_ready       <= 0;
      pd_ready        <= 0;
      ack_ready       <= 0;
      ctrl_ready      <= 0;
      push_slot_ret   <= 0;
      tgt_alloc_valid <= 0;
      ret_delay.delete();
    end else begin
      tgt_ready <= !tgt_stall && ($urandom_range(0, 99) < ready_pct);
      pd_ready <= !pd_stall && ($urandom_range(0, 99) < ready_pct);
      ack_ready <= ($urandom_range(0, 99) < ready_pct + 10);
      ctrl_ready <= ($urandom_range(0, 99) < ready_pct);
      push_slot_ret <= 0;
      if (ret_delay.size() > 0) begin
        if (ret_delay[0] == 0) begin
          void'(ret_delay.pop_front());
          push_slot_ret <= 1;
          slot_rets++;
        end else begin
          ret_delay[0]--;
        end
      end
      if (tgt_alloc_valid && tgt_alloc_ready) begin
        desc_q.push_back(tgt_alloc_desc);
        desc_handed++;
        tgt_alloc_desc  <= desc_t'((int'(tgt_alloc_desc) + 1) % 1024);
        tgt_alloc_valid <= ($urandom_range(0, 99) < 80);
      end else if (!tgt_alloc_valid) begin
        tgt_alloc_valid <= ($urandom_range(0, 99) < 80);
      end
    end
  end

  // ===========================================================================
  // Packet generation and the network driver
  // ===========================================================================

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  keep;
    bit                last;
    bit                sec;
    bit                first;
    int                pidx;   // index into the packet table, first beat only
  } beat_t;

  beat_t beat_q       [$];
  tpkt_t pend_pkt     [int];
  int    next_id = 1;
  int    gap_pct = 10;

  task automatic put_be(ref byte b[$], input int pos, input longint v, input int n);
    for (int i = 0; i < n; i++) b[pos+i] = byte'(v >> (8 * (n - 1 - i)));
  endtask

  task automatic send(tpkt_t p);
    byte b[$];
    int total, nb, hdr;
    hdr = p.bytes_hdr;
    for (int i = 0; i < hdr; i++) b.push_back(8'h00);
    b[0] = byte'(p.gen);
    put_be(b, 1, p.index, 3);
    b[4] = byte'(p.ptype);
    b[5] = byte'({p.f_ord, p.f_ackreq, 1'b0, p.f_full, 2'(p.win), p.f_err, 1'b0});
    b[6] = byte'(p.kind);
    b[7] = byte'(p.code);
    put_be(b, 9, p.psn, 3);
    put_be(b, 13, p.rsn, 3);
    put_be(b, 16, p.t1, 8);
    put_be(b, 24, p.handle, 4);
    if (p.ptype == PKT_RESYNC) begin
      put_be(b, 6, p.pdata_psn, 3);
      put_be(b, 25, p.req_psn, 3);
    end
    put_be(b, 28, p.len, 2);
    if (hdr >= 48) begin
      for (int i = 0; i < 16; i++) b[32+i] = p.ulp[8*(15-i)+:8];
    end
    if (hdr >= 64) put_be(b, 48, p.src_handle, 4);
    if (p.raw.size() > 0) begin
      for (int i = 0; i < hdr; i++) b[i] = p.raw[i];
    end
    p.raw.delete();
    for (int i = 0; i < hdr; i++) p.raw.push_back(b[i]);
    if (p.ptype == PKT_PUSH_DATA || p.ptype == PKT_PULL_DATA) begin
      for (int i = 0; i < p.len; i++) b.push_back(pay_byte(p.id, i));
    end
    if (p.runt) begin
      while (b.size() > 20) void'(b.pop_back());
    end
    if (p.longer) begin
      int extra;
      extra = $urandom_range(1, 2 * BYTES + 5);
      for (int i = 0; i < extra; i++) b.push_back(byte'($urandom));
    end
    total = b.size();
    nb = (total + BYTES - 1) / BYTES;
    pend_pkt[p.id] = p;
    for (int k = 0; k < nb; k++) begin
      beat_t bt;
      bt.data = '0;
      bt.keep = '0;
      for (int i = 0; i < BYTES; i++) begin
        if (k * BYTES + i < total) begin
          bt.data[8*i+:8] = b[k*BYTES+i];
          bt.keep[i] = 1'b1;
        end
      end
      bt.last  = (k == nb - 1);
      bt.sec   = p.sec && (!p.sec_last || k == nb - 1);
      bt.first = (k == 0);
      bt.pidx  = p.id;
      beat_q.push_back(bt);
    end
  endtask

  // Record arrival at the first beat's handshake and queue the expectation
  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_tvalid && rx_tready) begin
        beat_t bt;
        bt = beat_q.pop_front();
        if (bt.first) begin
          tpkt_t p;
          p = pend_pkt[bt.pidx];
          pend_pkt.delete(bt.pidx);
          p.arrival = longint'(ts[31:0]);
          if (p.ptype == PKT_BACK || p.ptype == PKT_EACK || p.ptype == PKT_NACK) begin
            if (!p.sec && !p.runt && !p.longer && p.index < NUM_CONN &&
                !win_bad(p.ptype, 1'b0, int'(p.raw[5][3:2]))) begin
              rx_ctrl_t e;
              e.conn    = conn_t'(p.index);
              e.arrival = time_t'(p.arrival);
              e.hdr     = '0;
              for (int i = 0; i < p.bytes_hdr; i++) e.hdr[8*(p.bytes_hdr-1-i)+:8] = p.raw[i];
              exp_ctrl.push_back(e);
            end else begin
              exp_stat[p.sec?ST_SEC_DROP : ST_STALE_DROP]++;
              if (p.sec) begin
                exp_err++;
                exp_evt.push_back('{EVT_SEC_ERR, conn_t'(p.index % NUM_CONN), 14'd0});
              end
            end
          end else if (p.ptype >= 1 && p.ptype <= 4) begin
            sent_q.push_back(p);
          end else if (p.sec) begin
            exp_stat[ST_SEC_DROP]++;
            exp_err++;
            exp_evt.push_back('{EVT_SEC_ERR, conn_t'(p.index % NUM_CONN), 14'd0});
          end else begin
            exp_stat[ST_STALE_DROP]++;
          end
          exp_stat[ST_RX_PKTS]++;
        end
      end
      if (!rx_tvalid || rx_tready) begin
        if (beat_q.size() > 0 && $urandom_range(0, 99) >= gap_pct) begin
          rx_tvalid <= 1;
          rx_tdata  <= beat_q[0].data;
          rx_tkeep  <= beat_q[0].keep;
          rx_tlast  <= beat_q[0].last;
          rx_tuser  <= '{sec_err: beat_q[0].sec};
        end else begin
          rx_tvalid <= 0;
        end
      end
    end
  end

  // Per-connection sender view used to pick interesting sequence numbers
  int active_lo = 0, active_n = 16;
  int mix_bad = 1;

  function automatic int pick_data_psn(word_t w);
    int base, win, r;
    base = int'(w.c.data_base);
    win = eff_dwin(w);
    r = $urandom_range(0, 99);
    if (r < 55) begin
      for (int i = 0; i < win; i++) if (!w.rx[(base+i)%DATA_WIN]) return (base + i) & SEQ_MASK;
      return (base + win) & SEQ_MASK;
    end
    if (r < 80) return (base + $urandom_range(0, win - 1)) & SEQ_MASK;
    if (r < 90) return (base - $urandom_range(1, 4)) & SEQ_MASK;
    if (r < 95) return (base + win + $urandom_range(0, 3)) & SEQ_MASK;
    return (base + 24'h400000 + $urandom_range(0, 10)) & SEQ_MASK;
  endfunction

  function automatic int pick_pdata_psn(word_t w);
    int base, win, r;
    base = int'(w.c.pdata_base);
    win = eff_dwin(w);
    r = $urandom_range(0, 99);
    if (r < 60) begin
      for (int i = 0; i < win; i++) if (!w.pdata[(base+i)%DATA_WIN]) return (base + i) & SEQ_MASK;
      return (base + win) & SEQ_MASK;
    end
    if (r < 85) return (base + $urandom_range(0, win - 1)) & SEQ_MASK;
    if (r < 95) return (base - $urandom_range(1, 4)) & SEQ_MASK;
    return (base + win + $urandom_range(0, 3)) & SEQ_MASK;
  endfunction

  function automatic int pick_req_psn(word_t w);
    int base, win, r;
    base = int'(w.c.req_base);
    win = eff_rwin(w);
    r = $urandom_range(0, 99);
    if (r < 60) begin
      for (int i = 0; i < win; i++) if (!w.req[(base+i)%REQ_WIN]) return (base + i) & SEQ_MASK;
      return (base + win) & SEQ_MASK;
    end
    if (r < 85) return (base + $urandom_range(0, win - 1)) & SEQ_MASK;
    if (r < 95) return (base - $urandom_range(1, 4)) & SEQ_MASK;
    return (base + win + $urandom_range(0, 3)) & SEQ_MASK;
  endfunction

  function automatic int pick_rsn(word_t w);
    int r;
    r = $urandom_range(0, 99);
    if (r < 82) return int'(w.c.exp_rsn);
    if (r < 94) return (int'(w.c.exp_rsn) + $urandom_range(1, 3)) & SEQ_MASK;
    return (int'(w.c.exp_rsn) - $urandom_range(1, 2)) & SEQ_MASK;
  endfunction

  // Keep a few packets queued so picks see a recent window
  task automatic feed(int n, int max_len);
    for (int i = 0; i < n; i++) begin
      while (beat_q.size() > 6) @(posedge clk);
      gen_packet(max_len);
    end
  endtask

  function automatic int outs(outcome_e o);
    return model_out.exists(o) ? model_out[o] : 0;
  endfunction

  task automatic gen_packet(int max_len);
    tpkt_t p;
    word_t w;
    int r;
    p.id         = next_id++;
    p.index      = active_lo + $urandom_range(0, active_n - 1);
    w            = mdl[p.index];
    p.gen        = int'(w.c.gen);
    p.f_ord      = w.c.ordered;
    p.t1         = {$urandom, $urandom};
    p.handle     = $urandom;
    p.src_handle = $urandom;
    p.ulp        = {$urandom, $urandom, $urandom, $urandom};
    p.rsn        = pick_rsn(w);
    p.f_ackreq   = ($urandom_range(0, 99) < 8);
    p.bytes_hdr  = 64;
    r            = $urandom_range(0, 99);
    if (r < 34) begin
      p.ptype = PKT_PUSH_DATA;
      p.psn   = pick_data_psn(w);
      p.len   = ($urandom_range(0, 9) == 0) ? $urandom_range(0, max_len) : $urandom_range(0, 70);
    end else if (r < 56) begin
      p.ptype = PKT_PULL_REQ;
      p.win   = WIN_REQ;
      p.psn   = pick_req_psn(w);
      p.len   = $urandom_range(1, 4000);
    end else if (r < 70) begin
      p.ptype = PKT_PULL_DATA;
      p.win   = WIN_PDATA;
      p.psn   = pick_pdata_psn(w);
      p.f_err = ($urandom_range(0, 4) == 0);
      p.kind  = p.f_err ? 2 * $urandom_range(0, 1) : 0;
      p.code  = p.f_err ? $urandom_range(1, 255) : 0;
      p.len   = p.f_err ? 0 : ($urandom_range(0, 9) == 0) ? $urandom_range(0, max_len) :
          $urandom_range(0, 90);
    end else if (r < 80) begin
      p.ptype = PKT_RESYNC;
      p.bytes_hdr = 32;
      p.win = $urandom_range(0, 2);
      if (p.win == WIN_REQ) begin
        p.psn = pick_req_psn(w);
      end else if (p.win == WIN_PDATA) begin
        p.psn = pick_pdata_psn(w);
      end else begin
        p.psn = pick_data_psn(w);
        // Aim at a PSN received but not accepted
        for (int i = 0; i < eff_dwin(w); i++) begin
          int b;
          b = (int'(w.c.data_base) + i) % DATA_WIN;
          if (w.rx[b] && !w.ack[b] && $urandom_range(0, 1)) begin
            p.psn = (int'(w.c.data_base) + i) & SEQ_MASK;
            break;
          end
        end
      end
      p.req_psn = $urandom & SEQ_MASK;
      p.pdata_psn = $urandom & SEQ_MASK;
    end else if (r < 83) begin
      p.ptype = PKT_RESYNC;
      p.bytes_hdr = 32;
      p.f_full = 1;
      p.psn = $urandom & SEQ_MASK;
      p.req_psn = $urandom & SEQ_MASK;
      p.pdata_psn = $urandom & SEQ_MASK;
      p.rsn = $urandom & SEQ_MASK;
    end else if (r < 93) begin
      int k;
      k = $urandom_range(0, 2);
      p.ptype = (k == 0) ? PKT_BACK : (k == 1) ? PKT_EACK : PKT_NACK;
      p.bytes_hdr = (k == 1) ? 96 : 32;
      for (int i = 0; i < p.bytes_hdr; i++) p.raw.push_back(byte'($urandom));
      p.raw[0] = byte'(p.gen);
      put_be(p.raw, 1, p.index, 3);
      p.raw[4] = byte'(p.ptype);
    end else begin
      p.ptype = PKT_PUSH_DATA;
      p.psn   = pick_data_psn(w);
      p.len   = $urandom_range(0, 40);
      if (mix_bad) begin
        case ($urandom_range(
            0, 10
        ))
          0: p.sec = 1;
          1: p.index = NUM_CONN + $urandom_range(0, 100);
          2: p.gen = (p.gen + 1) & 8'hFF;
          3: p.runt = 1;
          4: p.len = PAY_MAX + 1 + $urandom_range(0, 30);
          5: begin
            p.sec = 1;
            p.sec_last = 1;
            p.len = $urandom_range(0, 3 * BYTES);
          end
          6: p.longer = 1;
          7: begin
            p.ptype = PKT_RESYNC;
            p.bytes_hdr = 32;
            p.win = 3;
          end
          8: begin
            // A data packet flagged with another window than its type's
            p.ptype = ($urandom_range(0, 1) == 0) ? PKT_PUSH_DATA : PKT_PULL_DATA;
            p.win = (p.ptype == PKT_PUSH_DATA) ? $urandom_range(1, 3) : $urandom_range(0, 1);
            p.psn = (p.ptype == PKT_PUSH_DATA) ? pick_pdata_psn(w) : pick_data_psn(w);
          end
          9: begin
            p.ptype = PKT_RESYNC;
            p.bytes_hdr = 32;
            p.f_full = 1;
            p.win = $urandom_range(1, 3);
          end
          default: begin
            p.ptype = 8'h09;
            p.bytes_hdr = 32;
            for (int i = 0; i < 32; i++) p.raw.push_back(byte'($urandom));
            p.raw[4] = 8'h09;
          end
        endcase
      end
    end
    send(p);
  endtask

  // ===========================================================================
  // Connection setup and the TB client that plays the other units
  // ===========================================================================

  function automatic word_t new_conn(int i, int mode);
    word_t w;
    w = '0;
    w.c.state = CONN_OPEN;
    w.c.gen = gen_t'($urandom);
    w.c.ordered = ($urandom_range(0, 1) == 1);
    w.c.remote_cid = $urandom;
    w.c.req_win = ($urandom_range(0, 3) == 0) ? RWIN_W'($urandom_range(4, REQ_WIN)) :
        RWIN_W'(REQ_WIN);
    w.c.data_win = ($urandom_range(0, 3) == 0) ? DWIN_W'($urandom_range(8, DATA_WIN)) :
        DWIN_W'(DATA_WIN);
    w.c.data_base = (i % 3 == 0) ? seq_t'(24'hFFFFFF - $urandom_range(0, 40)) : seq_t'($urandom);
    w.c.req_base = (i % 3 == 1) ? seq_t'(24'hFFFFFF - $urandom_range(0, 20)) : seq_t'($urandom);
    w.c.exp_rsn = (i % 2 == 0) ? seq_t'(24'hFFFFFF - $urandom_range(0, 10)) : seq_t'($urandom);
    w.c.pdata_base = (i % 3 == 2) ? seq_t'(24'hFFFFFF - $urandom_range(0, 40)) : seq_t'($urandom);
    // No NACK sent yet, while the time's low half is near zero
    w.c.last_oos_v = 0;
    w.c.last_nack_v = '0;
    w.c.last_oos = 0;
    for (int k = 0; k < NUM_WIN; k++) w.c.last_nack[k] = 0;
    if (mode == 1) w.c.state = CONN_UNSYNC;
    if (mode == 2) w.c.state = CONN_CLOSED;
    return w;
  endfunction


  // The second client accepts pushes and pull data like the target and
  // initiator layers do, and stamps NACK times like the generator does.
  logic                  tb_req_valid = 0;
  conn_t                 tb_req_conn = '0;
  logic                  tb_wr_valid = 0;
  conn_t                 tb_wr_conn = '0;
  logic   [RX_CTX_W-1:0] tb_wr_data = '0;
  int                    tb_state = 0;  // 0 idle, 1 waiting, 2 write next, 3 writing
  int                    tb_mode;
  bit                    tb_enable = 0;
  int                    stamp_conn                                                  [$];
  int                    stamp_kind                                                  [$];
  int                    stamp_win                                                   [$];
  int                    tb_win;
  longint                tb_rsp_cyc;

  assign cs_req_valid[1] = tb_req_valid;
  assign cs_req_op[1]    = CTX_RMW;
  assign cs_req_conn[1]  = tb_req_conn;
  assign cs_req_wdata[1] = '0;
  assign cs_wr_valid[1]  = tb_wr_valid;
  assign cs_wr_conn[1]   = tb_wr_conn;
  assign cs_wr_data[1]   = tb_wr_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      tb_req_valid <= 0;
      tb_wr_valid  <= 0;
      tb_state = 0;
      stamp_conn.delete();
      stamp_kind.delete();
      stamp_win.delete();
    end else begin
      if (ack_valid && ack_ready && ack.reason == AR_NACK &&
          (ack.nack_kind == NACK_OOS || ack.nack_kind == NACK_RNR || ack.nack_kind == NACK_RESOURCE)) begin
        stamp_conn.push_back(int'(ack.conn));
        stamp_kind.push_back(int'(ack.nack_kind));
        stamp_win.push_back(int'(ack.window));
      end
      tb_wr_valid <= 0;
      case (tb_state)
        0: begin
          if (stamp_conn.size() > 0) begin
            tb_req_valid <= 1;
            tb_req_conn  <= conn_t'(stamp_conn[0]);
            tb_mode = (stamp_kind[0] == NACK_OOS) ? 1 : 2;
            tb_win = stamp_win[0];
            void'(stamp_conn.pop_front());
            void'(stamp_kind.pop_front());
            void'(stamp_win.pop_front());
            tb_state = 1;
          end else if (tb_enable && $urandom_range(0, 99) < 40) begin
            tb_req_valid <= 1;
            tb_req_conn  <= conn_t'(active_lo + $urandom_range(0, active_n - 1));
            tb_mode  = 0;
            tb_state = 1;
          end
        end
        1: begin
          if (tb_req_valid && cs_req_ready[1]) tb_req_valid <= 0;
          if (cs_rsp_valid[1]) begin
            word_t w, nw;
            w  = word_t'(cs_rsp_data[1]);
            nw = w;
            if (tb_mode == 1) begin
              nw.c.last_oos_v = 1;
              nw.c.last_oos   = time_t'(ts);
            end else if (tb_mode == 2) begin
              nw.c.last_nack_v[tb_win] = 1;
              nw.c.last_nack[tb_win]   = time_t'(ts);
            end else if (w.c.state == CONN_OPEN) begin
              // Accept the oldest received PSN, or refuse one now and then
              for (int i = 0; i < eff_dwin(w); i++) begin
                int b;
                b = (int'(w.c.data_base) + i) % DATA_WIN;
                if (w.rx[b] && !w.ack[b]) begin
                  if ($urandom_range(0, 9) == 0) begin
                    nw.rx[b] = 0;
                    if (w.c.ordered) begin
                      nw.c.rnr_block = 1;
                      nw.c.rnr_rsn   = w.c.exp_rsn;
                    end
                  end else begin
                    nw.ack[b] = 1;
                    nw = adv_data(nw);

                    // The target layer ends a pull-request wait whose push-data
                    // base it has moved to the end of the wait
                    if (nw.c.preq_wait && !s_lt(int'(nw.c.data_base), int'(nw.c.preq_data))) begin
                      nw.c.preq_wait = 0;
                    end
                  end
                  break;
                end
              end
            end
            tb_state = 2;
            tb_wr_conn <= tb_req_conn;
            tb_wr_data <= nw;
            tb_rsp_cyc = (nw != w) ? 1 : 0;
          end
        end
        2: begin
          tb_wr_valid <= (tb_rsp_cyc == 1);
          tb_state = 3;
        end
        default: tb_state = 0;
      endcase
    end
  end

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  // Target packets owed, leaving out probes the credit may have refused
  function automatic int tgt_owed();
    int n;
    n = 0;
    foreach (exp_tgt[i]) if (!exp_tgt[i].maybe) n++;
    return n;
  endfunction

  task automatic wait_idle(int max_cycles);
    int n;
    n = 0;
    while ((beat_q.size() > 0 || sent_q.size() > 0 || tgt_owed() > 0 || exp_pd.size() > 0 ||
            exp_ack.size() > 0 || exp_ctrl.size() > 0 || got_ack.size() > 0) && n < max_cycles) begin
      @(posedge clk);
      retire_noreq();
      n++;
    end
    repeat (20) @(posedge clk);
    retire_noreq();
    skip_maybe(exp_tgt, 1'b0, '0);
    if (n >= max_cycles)
      fail($sformatf(
           "not idle: beats %0d sent %0d tgt %0d pd %0d ack %0d/%0d ctrl %0d",
           beat_q.size(),
           sent_q.size(),
           exp_tgt.size(),
           exp_pd.size(),
           exp_ack.size(),
           got_ack.size(),
           exp_ctrl.size()
           ));
  endtask

  task automatic clear_model();
    beat_q.delete();
    pend_pkt.delete();
    sent_q.delete();
    grant_rsp_q.delete();
    grant_snap_q.delete();
    exp_tgt.delete();
    exp_pd.delete();
    exp_ack.delete();
    got_ack.delete();
    exp_ctrl.delete();
    got_ctrl.delete();
    desc_q.delete();
    for (int s = 0; s < ST_NUM; s++) begin
      exp_stat[s] = 0;
      got_stat[s] = 0;
    end
    exp_err = 0;
    got_err = 0;
    exp_evt.delete();
    got_evt.delete();
    last_valid = 0;
    adm_tgt_beats = 0;
    adm_tgt_pkts = 0;
    adm_pd_beats = 0;
    adm_pd_pkts = 0;
    adm_push = 0;
    adm_preq = 0;
    dlv_tgt_beats = 0;
    dlv_tgt_pkts = 0;
    dlv_pd_beats = 0;
    dlv_pd_pkts = 0;
    slot_rets = 0;
    desc_handed = 0;
  endtask

  // Reset, then offer a packet in the first cycle after reset ends
  task automatic do_reset();
    rst_n     <= 0;
    rx_tvalid <= 0;
    repeat (3) @(posedge clk);
    clear_model();
    for (int i = 0; i < NUM_CONN; i++) begin
      int m;
      m = ($urandom_range(0, 99) < 5) ? 1 : ($urandom_range(0, 99) < 3) ? 2 : 0;
      mdl[i] = new_conn(i, m);
    end
    gen_packet(40);
    @(posedge clk);
    rst_n     <= 1;
    rx_tvalid <= 1;
    rx_tdata  <= beat_q[0].data;
    rx_tkeep  <= beat_q[0].keep;
    rx_tlast  <= beat_q[0].last;
    rx_tuser  <= '{sec_err: beat_q[0].sec};
    wait (u_store.init_count >= 3);
    @(posedge clk);
    for (int i = 0; i < NUM_CONN; i++) u_store.bd_write(i, mdl[i]);
    wait (init_done);
    @(posedge clk);
  endtask

  task automatic check_store();
    bit en;
    en = tb_enable;
    tb_enable = 0;
    while (tb_state != 0 || stamp_conn.size() > 0) @(posedge clk);
    repeat (4) @(posedge clk);
    tb_enable = en;
    for (int i = 0; i < NUM_CONN; i++) begin
      if (word_t'(u_store.mem[i]) != mdl[i])
        fail($sformatf("final context of connection %0d differs", i));
    end
  endtask

  task automatic check_counts(string phase);
    skip_maybe(exp_tgt, 1'b0, '0);
    for (int s = 0; s < ST_NUM; s++) begin
      if (exp_stat[s] != got_stat[s])
        fail($sformatf(
             "%s: statistic %0d counted %0d, expected %0d", phase, s, got_stat[s], exp_stat[s]));
    end
    if (exp_err != got_err)
      fail($sformatf("%s: %0d error events, expected %0d", phase, got_err, exp_err));
    // Control-packet events come from the decoder, so events match in any order
    while (got_evt.size() > 0) begin
      err_evt_t g;
      int k;
      g = got_evt.pop_front();
      k = -1;
      foreach (exp_evt[j]) begin
        if (exp_evt[j] == g) begin
          k = j;
          break;
        end
      end
      if (k < 0) fail($sformatf("%s: event %p not expected", phase, g));
      else exp_evt.delete(k);
    end
    if (exp_evt.size() != 0) fail($sformatf("%s: %0d events missing", phase, exp_evt.size()));
  endtask

  // One maximum-size push or pull data, rejected on its last beat or not
  int n_sec_max;

  task automatic gen_max(bit pull, bit reject);
    tpkt_t p;
    word_t w;
    p.id         = next_id++;
    p.index      = active_lo + $urandom_range(0, active_n - 1);
    w            = mdl[p.index];
    p.gen        = int'(w.c.gen);
    p.f_ord      = w.c.ordered;
    p.t1         = {$urandom, $urandom};
    p.handle     = $urandom;
    p.src_handle = $urandom;
    p.ulp        = {$urandom, $urandom, $urandom, $urandom};
    p.rsn        = int'(w.c.exp_rsn);
    p.bytes_hdr  = 64;
    p.len        = PAY_MAX;
    if (pull) begin
      p.ptype = PKT_PULL_DATA;
      p.win   = WIN_PDATA;
      p.psn   = pick_pdata_psn(w);
    end else begin
      p.ptype = PKT_PUSH_DATA;
      p.psn   = pick_data_psn(w);
    end
    if (reject) begin
      p.sec      = 1;
      p.sec_last = 1;
      n_sec_max++;
    end
    send(p);
  endtask

  // Packets of one class back to back on random connections, each at the
  // next PSN of its window. Classes: 0 PUSH_DATA, 1 PULL_REQ, 2 PULL_DATA,
  // 3 BACK, 4 EACK, 5 maximum-size PULL_DATA.
  task automatic rate_phase(int cls, int n_pkts);
    string name;
    int nbeats, hdr, stalls, firsts;
    longint t0, t1;
    real rate, need;
    for (int i = 0; i < n_pkts; i++) begin
      tpkt_t p;
      word_t w;
      p.id = next_id++;
      p.ulp = {$urandom, $urandom, $urandom, $urandom};
      p.index = $urandom_range(0, NUM_CONN - 1);
      w = mdl[p.index];
      p.gen = w.c.gen;
      p.f_ord = w.c.ordered;
      p.t1 = {$urandom, $urandom};
      p.src_handle = $urandom;
      p.bytes_hdr = 64;
      p.rsn = int'(w.c.exp_rsn);
      case (cls)
        0: begin
          p.ptype = PKT_PUSH_DATA;
          p.psn = int'(w.c.data_base);
          mdl[p.index].c.data_base = seq_t'(w.c.data_base + 1);
          mdl[p.index].c.exp_rsn = seq_t'(w.c.exp_rsn + 1);
        end
        1: begin
          p.ptype = PKT_PULL_REQ;
          p.win = WIN_REQ;
          p.len = $urandom_range(1, 4000);
          p.psn = int'(w.c.req_base);
          mdl[p.index].c.req_base = seq_t'(w.c.req_base + 1);
          mdl[p.index].c.exp_rsn = seq_t'(w.c.exp_rsn + 1);
        end
        2, 5: begin
          p.ptype = PKT_PULL_DATA;
          p.win = WIN_PDATA;
          p.psn = int'(w.c.pdata_base);
          mdl[p.index].c.pdata_base = seq_t'(w.c.pdata_base + 1);
          if (cls == 5) begin
            p.len = PAY_MAX;
          end else begin
            p.f_err = 1;
            p.kind = 2;
            p.code = $urandom_range(1, 255);
          end
        end
        default: begin
          p.ptype = (cls == 3) ? PKT_BACK : PKT_EACK;
          p.bytes_hdr = (cls == 3) ? 32 : 96;
          for (int b = 0; b < p.bytes_hdr; b++) p.raw.push_back(byte'($urandom));
          p.raw[0] = byte'(p.gen);
          put_be(p.raw, 1, p.index, 3);
          p.raw[4] = byte'(p.ptype);
        end
      endcase
      send(p);
    end
    // Restore the model view, the generator only borrowed the bases
    for (int i = 0; i < NUM_CONN; i++) mdl[i] = word_t'(u_store.mem[i]);
    t0 = -1;
    t1 = -1;
    stalls = 0;
    firsts = 0;
    while (beat_q.size() > 0) begin
      @(posedge clk);
      if (rx_tvalid && rx_tready && beat_q[0].first) begin
        if (t0 < 0) t0 = cycle;
        t1 = cycle;
        firsts++;
      end
      if (rx_tvalid && !rx_tready && t0 >= 0) stalls++;
    end
    wait_idle(40000);
    check_store();
    hdr = (cls == 3) ? 32 : (cls == 4) ? 96 : 64;
    nbeats = (hdr + ((cls == 5) ? PAY_MAX : 0) + BYTES - 1) / BYTES;
    rate = real'(firsts - 1) / real'(t1 - t0);
    // One packet per two cycles, or back to back for longer packets
    need = (nbeats >= 2) ? 1.0 / real'(nbeats) : 0.5;
    case (cls)
      0: name = "PUSH_DATA";
      1: name = "PULL_REQ";
      2: name = "PULL_DATA";
      3: name = "BACK";
      4: name = "EACK";
      default: name = "maximum-size PULL_DATA";
    endcase
    $display("%0d-bit header rate, %s: %0d packets of %0d beats, %0.3f per cycle, %0d stall cycles",
             DATA_W, name, firsts, nbeats, rate, stalls);
    if (firsts != n_pkts) fail($sformatf("%s: %0d packets timed", name, firsts));
    if (rate < need * 0.98) fail($sformatf("%s: %0.3f packets per cycle, need %0.3f", name, rate, need));
    if (nbeats >= 2 && stalls != 0) fail($sformatf("%s: %0d stall cycles at wire rate", name, stalls));
    check_counts(name);
  endtask

  // Requests back to back on one unordered connection while the target ULP
  // holds its ready low, so admission takes them until the class buffer is
  // full and refuses them after. rx_tready may fall only at the header rate
  // (interface section 11), so the burst takes no longer than its beats with
  // each packet given at least two cycles.
  task automatic refusal_rate_phase(int n_pkts);
    int saved_gap, saved_ready, firsts, conn, bound, nbeats, pushes, pulls;
    longint t0, t1;
    word_t w;
    saved_gap   = gap_pct;
    saved_ready = ready_pct;
    gap_pct     = 0;
    ready_pct   = 100;
    tgt_stall   = 1;
    pd_stall    = 1;
    tb_enable   = 0;
    conn        = 12;
    mdl[conn]   = new_conn(conn, 0);
    mdl[conn].c.ordered  = 0;
    mdl[conn].c.data_win = DWIN_W'(DATA_WIN);
    mdl[conn].c.req_win  = RWIN_W'(REQ_WIN);
    u_store.bd_write(conn, mdl[conn]);
    wait_idle(2000);
    refusals = 0;
    bound    = 0;
    pushes   = 0;
    pulls    = 0;
    w = mdl[conn];
    for (int i = 0; i < n_pkts; i++) begin
      tpkt_t p;
      p.id         = next_id++;
      p.index      = conn;
      p.gen        = int'(w.c.gen);
      p.f_ord      = 0;
      p.t1         = {$urandom, $urandom};
      p.handle     = $urandom;
      p.src_handle = $urandom;
      p.ulp        = {$urandom, $urandom, $urandom, $urandom};
      p.bytes_hdr  = 64;
      // A third of the pushes up to the largest payload, the rest short. A
      // refused packet is not marked, so the burst takes its PSNs again
      // within the windows.
      if ($urandom_range(0, 1) == 0) begin
        p.ptype = PKT_PUSH_DATA;
        p.psn   = (int'(w.c.data_base) + (pushes % DATA_WIN)) & SEQ_MASK;
        p.len   = (pushes % 3 == 0) ? $urandom_range(64, PAY_MAX) : $urandom_range(0, 63);
        pushes++;
      end else begin
        p.ptype = PKT_PULL_REQ;
        p.win   = WIN_REQ;
        p.len   = $urandom_range(1, 4000);
        p.psn   = (int'(w.c.req_base) + (pulls % REQ_WIN)) & SEQ_MASK;
        pulls++;
      end
      send(p);
      nbeats = (64 + ((p.ptype == PKT_PUSH_DATA) ? p.len : 0) + BYTES - 1) / BYTES;
      bound += (nbeats < 2) ? 2 : nbeats;
    end
    firsts = 0;
    t0 = -1;
    t1 = -1;
    while (beat_q.size() > 0) begin
      @(posedge clk);
      if (rx_tvalid && rx_tready) begin
        if (t0 < 0) t0 = cycle;
        t1 = cycle;
        if (beat_q[0].first) firsts++;
      end
    end
    repeat (3000) @(posedge clk);
    tgt_stall = 0;
    pd_stall  = 0;
    wait_idle(40000);
    check_store();
    check_counts("refusal rate");
    $display("%0d-bit refusal rate phase: %0d packets, %0d refusals, %0d cycles, bound %0d",
             DATA_W, firsts, refusals, t1 - t0 + 1, bound);
    if (refusals < n_pkts / 2) fail($sformatf("refusal rate phase: %0d refusals", refusals));
    if (t1 - t0 + 1 > bound + 4)
      fail($sformatf("refusal rate phase: %0d cycles beyond the header rate", t1 - t0 + 1 - bound));
    gap_pct   = saved_gap;
    ready_pct = saved_ready;
  endtask

  // Watchdog
  initial begin
    #(CYCLES * 2);
    $error("watchdog expired");
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1);
  end

  // Any-cycle rule: no handshake before init
  always @(posedge clk) begin
    if (rst_n && !init_done && rx_tready) fail("rx_tready before init done");
  end


  initial begin
    clear_model();

    // Reset, with a packet offered from the first cycle
    rst_n = 0;
    repeat (4) @(posedge clk);
    do_reset();
    wait_idle(2000);

    // ---- Window check across wraparound, duplicates, out of window ----
    tb_enable = 1;
    active_lo = 0;
    active_n  = 6;
    mix_bad   = 0;
    feed(600, 100);
    wait_idle(20000);
    if (outs(
            O_BELOW
        ) == 0 || outs(
            O_WIN
        ) == 0 || outs(
            O_DUP
        ) == 0 || outs(
            O_ADMIT
        ) == 0 || outs(
            O_CIE_FILL
        ) == 0 || n_probe == outs(
            O_CIE_FILL
        ) || n_gap == 0)
      fail("window phase missed a case");
    check_store();
    check_counts("window");
    $display(
        "window phase: admits %0d dup %0d below %0d win %0d cie-fill %0d oos %0d past %0d probes %0d gaps %0d",
        outs(O_ADMIT), outs(O_DUP), outs(O_BELOW), outs(O_WIN), outs(O_CIE_FILL), outs(O_OOS),
        outs(O_PAST), n_probe, n_gap);

    // ---- Admission refusal without credit ----
    tgt_stall = 1;
    pd_stall  = 1;
    tb_enable = 0;
    active_lo = 8;
    active_n  = 4;
    for (int i = 8; i < 12; i++) begin
      mdl[i] = new_conn(i, 0);
      mdl[i].c.ordered = 0;
      u_store.bd_write(i, mdl[i]);
    end
    refusals = 0;
    feed(300, PAY_MAX);
    repeat (3000) @(posedge clk);
    if (refusals == 0) fail("no refusal with class buffers full");
    tgt_stall = 0;
    pd_stall  = 0;
    wait_idle(20000);
    check_store();
    check_counts("refusal");
    $display("refusal phase: %0d refusals", refusals);

    // ---- Refusals at the header rate ----
    refusal_rate_phase(300);

    // ---- Pull data refused while its class buffer is held full ----
    pd_stall = 1;
    begin
      int pbase[4];
      for (int i = 0; i < 4; i++) pbase[i] = int'(mdl[8+i].c.pdata_base);
      for (int k = 0; k < CLS_PKTS + 12; k++) begin
        tpkt_t p;
        while (beat_q.size() > 6) @(posedge clk);
        p.id         = next_id++;
        p.index      = 8 + (k % 4);
        p.gen        = int'(mdl[p.index].c.gen);
        p.t1         = {$urandom, $urandom};
        p.src_handle = $urandom;
        p.ulp        = '0;
        p.bytes_hdr  = 64;
        p.ptype      = PKT_PULL_DATA;
        p.win        = WIN_PDATA;
        p.psn        = pbase[k%4];
        p.len        = $urandom_range(1, 200);
        pbase[k%4]   = (pbase[k%4] + 1) & SEQ_MASK;
        send(p);
      end
    end
    repeat (2000) @(posedge clk);
    pd_stall = 0;
    wait_idle(20000);
    check_store();
    check_counts("pull-data refusal");
    $display("%0d-bit pull-data refusal phase: %0d refused", DATA_W, n_pd_refuse);

    // ---- Ordered connections, OOS rate limit ----
    active_lo = 12;
    active_n  = 2;
    for (int i = 12; i < 14; i++) begin
      mdl[i] = new_conn(i, 0);
      mdl[i].c.ordered = 1;
      u_store.bd_write(i, mdl[i]);
    end
    oos_sent = 0;
    model_out[O_OOS] = 0;
    for (int k = 0; k < 300; k++) begin
      feed(1, 60);
      if (k % 4 == 0) repeat ($urandom_range(0, 60)) @(posedge clk);
    end
    wait_idle(20000);
    if (outs(O_OOS) == 0 || oos_sent == 0 || oos_sent >= outs(O_OOS))
      fail($sformatf("OOS limit not exercised: early %0d, NACKs %0d", outs(O_OOS), oos_sent));
    check_store();
    check_counts("ordered");
    $display("ordered phase: early %0d, OOS NACKs %0d", outs(O_OOS), oos_sent);

    // ---- A full RESYNC at an unsynchronized receiver clears the RNR block ----
    begin
      tpkt_t p;
      int adopts, early;
      adopts = outs(O_ADOPT);
      early  = outs(O_OOS);
      mdl[14] = new_conn(14, 1);
      mdl[14].c.ordered   = 1;
      mdl[14].c.rnr_block = 1;
      mdl[14].c.rnr_rsn   = seq_t'(mdl[14].c.exp_rsn + 3);
      u_store.bd_write(14, mdl[14]);
      p.id        = next_id++;
      p.index     = 14;
      p.gen       = int'(mdl[14].c.gen);
      p.t1        = {$urandom, $urandom};
      p.ptype     = PKT_RESYNC;
      p.bytes_hdr = 32;
      p.f_full    = 1;
      p.psn       = $urandom & SEQ_MASK;
      p.req_psn   = $urandom & SEQ_MASK;
      p.pdata_psn = $urandom & SEQ_MASK;
      p.rsn       = $urandom & SEQ_MASK;
      send(p);
      wait_idle(2000);

      // A push ahead of the adopted RSN now draws NACK_OOS, not NACK_RNR
      p.id         = next_id++;
      p.ptype      = PKT_PUSH_DATA;
      p.bytes_hdr  = 64;
      p.f_full     = 0;
      p.f_ord      = 1;
      p.win        = WIN_DATA;
      p.psn        = int'(mdl[14].c.data_base);
      p.rsn        = (int'(mdl[14].c.exp_rsn) + 2) & SEQ_MASK;
      p.src_handle = $urandom;
      p.len        = 16;
      send(p);
      wait_idle(2000);
      if (outs(O_ADOPT) != adopts + 1 || outs(O_OOS) != early + 1)
        fail($sformatf("full RESYNC phase: %0d adoptions and %0d early pushes",
                       outs(O_ADOPT) - adopts, outs(O_OOS) - early));
      check_store();
      check_counts("full RESYNC");
    end

    // ---- Random traffic with backpressure and every packet kind ----
    tb_enable = 1;
    mix_bad   = 1;
    active_lo = 0;
    active_n  = 32;
    feed(1500, PAY_MAX);
    // Reset in mid-operation
    repeat (400) @(posedge clk);
    do_reset();
    tb_enable = 1;
    feed(800, PAY_MAX);
    wait_idle(40000);
    check_store();
    check_counts("random");
    $display("%0d-bit pull-data window: %0d admitted, %0d fills, %0d refused; %0d stale generations",
             DATA_W, n_pd_own, n_pd_fill, n_pd_refuse, n_gen_evt);
    if (n_pd_own == 0 || n_pd_fill == 0 || n_pd_refuse == 0 || n_gen_evt == 0)
      fail("a pull-data or generation case was not reached");

    // ---- Rejection on the last beat of maximum-size packets in mid-traffic ----
    tb_enable = 1;
    mix_bad   = 1;
    active_lo = 0;
    active_n  = 32;
    n_sec_max = 0;
    for (int k = 0; k < 12; k++) begin
      feed(12, 200);
      while (beat_q.size() > 6) @(posedge clk);
      gen_max(k % 2, (k % 3) != 2);
    end
    feed(40, 200);
    wait_idle(40000);
    check_store();
    check_counts("maximum size");
    $display("%0d-bit maximum size: %0d packets of %0d bytes rejected on their last beat",
             DATA_W, n_sec_max, MTU);
    if (n_sec_max == 0) fail("no maximum-size rejection");

    // ---- Header rate with uniformly random connections, every class ----
    tb_enable = 0;
    mix_bad = 0;
    ready_pct = 100;
    gap_pct = 0;
    u_store.stall_pct = 5;
    active_lo = 0;
    active_n = NUM_CONN;
    for (int i = 0; i < NUM_CONN; i++) begin
      mdl[i] = new_conn(i, 0);
      u_store.bd_write(i, mdl[i]);
    end
    wait_idle(2000);
    for (int cls = 0; cls < 5; cls++) rate_phase(cls, 600);

    // ---- Back-to-back maximum-size packets at wire rate ----
    rate_phase(5, 6);

    // The admission count matches the target-class packets delivered
    if (tgt_admits != tgt_out_n)
      fail($sformatf("target admissions %0d, packets delivered %0d", tgt_admits, tgt_out_n));
    if (u_store.errors != 0) fail("store protocol errors");
    $display("%0d-bit receive parser: %0d errors", DATA_W, errors);
    errs = errors;
    done = 1;
  end

endmodule


/* verilator lint_on WIDTHEXPAND */
/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on MULTIDRIVEN */

// Both datapath widths of the builds, at the largest MTU
module tb;
  bit done_small, done_large;
  int errs_small, errs_large;

  tb_rx_parse_run #(
      .DATA_W(256),
      .MTU   (9216)
  ) u_small (
      .done(done_small),
      .errs(errs_small)
  );

  tb_rx_parse_run #(
      .DATA_W(1024),
      .MTU   (9216)
  ) u_large (
      .done(done_large),
      .errs(errs_large)
  );

  initial begin
    wait (done_small && done_large);
    if (errs_small + errs_large == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errs_small + errs_large);
      $fatal(1);
    end
    $finish;
  end

endmodule
