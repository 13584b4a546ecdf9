// =============================================================================
// hrm_rx_parse_admit.sv : window check, admission and rx_ctx update
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_admit
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned TGT_SLOTS = 64,
    parameter  int unsigned TGT_BEATS = 1024,
    parameter  int unsigned TGT_PKTS  = 32,
    parameter  int unsigned PD_BEATS  = 1024,
    parameter  int unsigned PD_PKTS   = 32,
    parameter  int unsigned INFL      = 8,
    parameter  int unsigned HDR_BURST = 4,
    parameter  int unsigned OUT_DEPTH = 8,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned ROOM_W    = $clog2(OUT_DEPTH + 1)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    input  logic      pkt_valid_i,
    output logic      pkt_ready_o,
    input  rx_pinfo_t pkt_i,

    // rx_ctx client
    output logic                   ctx_req_valid_o,
    input  logic                   ctx_req_ready_i,
    output ctx_op_e                ctx_req_op_o,
    output conn_t                  ctx_req_conn_o,
    output logic    [RX_CTX_W-1:0] ctx_req_wdata_o,
    input  logic                   ctx_rsp_valid_i,
    input  logic    [RX_CTX_W-1:0] ctx_rsp_data_i,
    output logic                   ctx_wr_valid_o,
    output conn_t                  ctx_wr_conn_o,
    output logic    [RX_CTX_W-1:0] ctx_wr_data_o,

    // Credits
    input  logic             tgt_alloc_valid_i,
    output logic             tgt_alloc_ready_o,
    input  desc_t            tgt_alloc_desc_i,
    output logic  [DESC_W:0] tgt_alloc_spare_o,
    input  logic             tgt_ret_req_i,
    output logic             tgt_ret_valid_o,
    output desc_t            tgt_ret_desc_o,
    input  logic             push_slot_ret_i,
    input  logic             tgt_beat_free_i,
    input  logic             tgt_pkt_free_i,
    input  logic             pd_beat_free_i,
    input  logic             pd_pkt_free_i,

    // Free entries of the two output queues
    input logic [ROOM_W-1:0] disp_room_i,
    input logic [ROOM_W-1:0] ack_room_i,

    output logic     disp_valid_o,
    output rx_disp_t disp_o,
    output logic     ack_valid_o,
    output ack_req_t ack_o,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o,

    // Admission credits left
    output logic [10:0] tgt_beats_o,
    output logic [ 5:0] tgt_pkts_o,
    output logic [10:0] pd_beats_o,
    output logic [ 5:0] pd_pkts_o,
    output logic [ 7:0] push_cred_o
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned BSH = $clog2(BYTES);
  localparam int unsigned DIDX_W = $clog2(DATA_WIN);
  localparam int unsigned RIDX_W = $clog2(REQ_WIN);
  localparam int unsigned CONN_IW = $clog2(NUM_CONN);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // ===========================================================================
  // Issue: one context update per packet, in packet order
  // ===========================================================================

  logic      fq_pop;
  rx_pinfo_t fq_head;
  logic      s1_valid;

  hrm_rx_parse_issue #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .INFL     (INFL),
      .HDR_BURST(HDR_BURST),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .pkt_valid_i    (pkt_valid_i),
      .pkt_ready_o    (pkt_ready_o),
      .pkt_i          (pkt_i),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_op_o   (ctx_req_op_o),
      .ctx_req_conn_o (ctx_req_conn_o),
      .ctx_req_wdata_o(ctx_req_wdata_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .disp_room_i    (disp_room_i),
      .ack_room_i     (ack_room_i),
      .s1_valid_i     (s1_valid),
      .pop_o          (fq_pop),
      .head_o         (fq_head)
  );

  // ===========================================================================
  // Credits
  // ===========================================================================

  logic take_push, take_preq, take_pdata, take_probe, credit_ok, probe_ok;
  logic is_push, is_preq, is_pdata, is_rs, is_full, is_fill;
  desc_t desc_head;
  len_t beats;

  hrm_rx_parse_credit #(
      .TGT_SLOTS(TGT_SLOTS),
      .TGT_BEATS(TGT_BEATS),
      .TGT_PKTS (TGT_PKTS),
      .PD_BEATS (PD_BEATS),
      .PD_PKTS  (PD_PKTS)
  ) u_credit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tgt_alloc_valid_i(tgt_alloc_valid_i),
      .tgt_alloc_ready_o(tgt_alloc_ready_o),
      .tgt_alloc_desc_i (tgt_alloc_desc_i),
      .tgt_alloc_spare_o(tgt_alloc_spare_o),
      .tgt_ret_req_i    (tgt_ret_req_i),
      .tgt_ret_valid_o  (tgt_ret_valid_o),
      .tgt_ret_desc_o   (tgt_ret_desc_o),
      .push_slot_ret_i  (push_slot_ret_i),
      .tgt_beat_free_i  (tgt_beat_free_i),
      .tgt_pkt_free_i   (tgt_pkt_free_i),
      .pd_beat_free_i   (pd_beat_free_i),
      .pd_pkt_free_i    (pd_pkt_free_i),
      .is_push_i        (is_push),
      .is_preq_i        (is_preq),
      .is_pdata_i       (is_pdata),
      .beats_i          (beats),
      .ok_o             (credit_ok),
      .desc_o           (desc_head),
      .take_push_i      (take_push),
      .take_preq_i      (take_preq),
      .take_pdata_i     (take_pdata),
      .probe_ok_o       (probe_ok),
      .take_probe_i     (take_probe),
      .tgt_beats_o      (tgt_beats_o),
      .tgt_pkts_o       (tgt_pkts_o),
      .pd_beats_o       (pd_beats_o),
      .pd_pkts_o        (pd_pkts_o),
      .push_cred_o      (push_cred_o)
  );

  // ===========================================================================
  // Stage 0: decide on the response, forwarding own updates
  // ===========================================================================

  // Later stages, declared ahead of the forwarding mux
  logic s1_ctx, s2_valid, s2_ctx;
  conn_t s1_conn, s2_conn;
  word_t s1_fwd, s2_fwd;

  logic s0_valid, s0_ctx;
  conn_t s0_conn;
  word_t w;
  logic  gap1;

  assign s0_valid = fq_pop;
  assign s0_ctx   = ctx_rsp_valid_i;
  assign s0_conn  = conn_t'(fq_head.index[CONN_IW-1:0]);

  // The response holds every write made before its cycle, so only the two
  // write-backs still in stages 1 and 2 are forwarded. Stage 1 holds an
  // update one cycle older than the write stage; its base is not yet
  // advanced, and stage 1 of this packet finishes that advance.
  always_comb begin
    gap1 = 1'b0;
    if (s1_valid && s1_ctx && (s1_conn == s0_conn)) begin
      w    = s1_fwd;
      gap1 = 1'b1;
    end else if (s2_valid && s2_ctx && (s2_conn == s0_conn)) begin
      w = s2_fwd;
    end else begin
      w = word_t'(ctx_rsp_data_i);
    end
  end

  // Packet and connection facts
  rx_pinfo_t p;
  win_e pwin;
  logic win_req, win_pd, data_fill;
  logic [DWIN_W-1:0] eff_dwin;
  logic [RWIN_W-1:0] eff_rwin;
  seq_t base, off;
  logic below, in_win;
  logic [DIDX_W-1:0] idx_d;
  logic [RIDX_W-1:0] idx_r;
  logic rx_bit, ack_bit, req_bit, pd_bit, marked;
  logic stale, gen_err, unsync, ord_chk, echo_ok, push_open, preq_hold;
  logic fill_safe, fill_step, fill_join, fill_hold;
  seq_t exp_next, exp_prev;
  logic [7:0] nbytes;

  assign p = fq_head;
  assign is_push = (p.pkt_type == PKT_PUSH_DATA);
  assign is_preq = (p.pkt_type == PKT_PULL_REQ);
  assign is_pdata = (p.pkt_type == PKT_PULL_DATA);
  assign is_rs = (p.pkt_type == PKT_RESYNC);
  assign is_full = is_rs && p.flags.full_resync;
  assign is_fill = is_rs && !p.flags.full_resync;

  // The header stage drops a packet whose window field disagrees with its type
  always_comb begin
    if (is_push) begin
      pwin = WIN_DATA;
    end else if (is_preq) begin
      pwin = WIN_REQ;
    end else if (is_pdata) begin
      pwin = WIN_PDATA;
    end else begin
      pwin = p.flags.window;
    end
  end

  assign win_req = (pwin == WIN_REQ);
  assign win_pd = (pwin == WIN_PDATA);
  assign data_fill = is_fill && (pwin == WIN_DATA);

  assign eff_dwin = ((w.c.data_win == '0) || (w.c.data_win > DWIN_W'(DATA_WIN))) ?
                    DWIN_W'(DATA_WIN) : w.c.data_win;
  assign eff_rwin = ((w.c.req_win == '0) || (w.c.req_win > RWIN_W'(REQ_WIN))) ?
                    RWIN_W'(REQ_WIN) : w.c.req_win;

  always_comb begin
    unique case (pwin)
      WIN_REQ:   base = w.c.req_base;
      WIN_PDATA: base = w.c.pdata_base;
      default:   base = w.c.data_base;
    endcase
  end

  assign off = p.psn - base;
  assign below = off[SEQ_W-1];
  assign in_win = !below && (off < (win_req ? SEQ_W'(eff_rwin) : SEQ_W'(eff_dwin)));
  assign idx_d = p.psn[DIDX_W-1:0];
  assign idx_r = p.psn[RIDX_W-1:0];

  assign rx_bit = w.rx[idx_d];
  assign ack_bit = w.ack[idx_d];
  assign req_bit = w.req[idx_r];
  assign pd_bit = w.pdata[idx_d];
  assign marked = win_req ? req_bit : (win_pd ? pd_bit : rx_bit);

  assign gen_err = (w.c.gen != p.gen);
  assign stale = (w.c.state == CONN_CLOSED) || (w.c.state == CONN_ERROR) || gen_err;
  assign unsync = (w.c.state == CONN_UNSYNC);
  // The target layer writes the echo of a push again when the push is
  // accepted, and leaves echo_win alone, so a packet of another window
  // keeps off the echo while a push awaits its answer
  assign push_open = ((w.rx & ~w.ack) != '0);
  assign echo_ok = (pwin == WIN_DATA) || !push_open;

  // An ordered pull request behind a push not yet accepted waits, and a
  // later one joins the wait. It ends when the push-data base passes the
  // last push admitted ahead of them.
  assign preq_hold = is_preq && w.c.ordered && (push_open || w.c.preq_wait);

  // Gap below the packet: a PSN from the base up to this one not received.
  // The span is built from two thermometer codes rather than a compare per
  // bit, so it stays one decode and one reduction deep.
  logic [DATA_WIN-1:0] span_d, from_d, upto_d;
  logic [REQ_WIN-1:0] span_r, from_r, upto_r;
  logic [DATA_WIN-1:0] span_p, from_p, upto_p;
  logic gap_d, gap_r, gap_p, gap;

  always_comb begin
    from_d = {DATA_WIN{1'b1}} << w.c.data_base[DIDX_W-1:0];
    upto_d = {DATA_WIN{1'b1}} << idx_d;
    span_d = (idx_d >= w.c.data_base[DIDX_W-1:0]) ? (from_d & ~upto_d) : (from_d | ~upto_d);
    from_r = {REQ_WIN{1'b1}} << w.c.req_base[RIDX_W-1:0];
    upto_r = {REQ_WIN{1'b1}} << idx_r;
    span_r = (idx_r >= w.c.req_base[RIDX_W-1:0]) ? (from_r & ~upto_r) : (from_r | ~upto_r);
    from_p = {DATA_WIN{1'b1}} << w.c.pdata_base[DIDX_W-1:0];
    upto_p = {DATA_WIN{1'b1}} << idx_d;
    span_p = (idx_d >= w.c.pdata_base[DIDX_W-1:0]) ? (from_p & ~upto_p) : (from_p | ~upto_p);
  end

  assign gap_d = |(span_d & ~w.rx);
  assign gap_r = |(span_r & ~w.req);
  assign gap_p = |(span_p & ~w.pdata);
  assign gap = win_req ? gap_r : (win_pd ? gap_p : gap_d);

  // Pull data and its fills consume no RSN
  assign ord_chk = w.c.ordered && (is_push || is_preq || (is_fill && !win_pd));

  // A TRSP_RNR for a request still at the ULP moves the expected RSN back
  // below any later fill, which the sender has already released. A fill at
  // an unsettled RSN is therefore recorded as a run behind the request before
  // it, and waits when it cannot join the one run.
  assign exp_next = w.c.exp_rsn + 1'b1;
  assign exp_prev = w.c.exp_rsn - 1'b1;
  assign fill_safe = w.c.ans_v && (w.c.ans_next == w.c.exp_rsn);
  assign fill_step = w.c.fill_v && (w.c.fill_pred == w.c.exp_rsn);
  assign fill_join = w.c.fill_v && (w.c.fill_end == w.c.exp_rsn);
  assign fill_hold = w.c.fill_v && !fill_safe && !fill_step && !fill_join;

  assign beats = (is_push || is_pdata) ? len_t'((p.len + len_t'(BYTES - 1)) >> BSH) : '0;
  assign nbytes = (beats == '0) ? 8'd0 : ((p.len[BSH-1:0] == '0) ? 8'(BYTES) : 8'(p.len[BSH-1:0]));

  // Rate-limit prefilters
  logic oos_due, nack_due;

  hrm_rx_parse_limit u_limit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_i        (cfg_i),
      .ts_i         (ts_i),
      .last_oos_v_i (w.c.last_oos_v),
      .last_oos_i   (w.c.last_oos),
      .last_nack_v_i(w.c.last_nack_v),
      .last_nack_i  (w.c.last_nack),
      .win_i        (pwin),
      .oos_due_o    (oos_due),
      .nack_due_o   (nack_due)
  );

  // Decision
  word_t nw;
  logic wr, adv_r, adv_d, adv_p, adopt;
  rx_disp_t              disp;
  logic                  ack_v;
  ack_req_t              ack;
  logic     [ST_NUM-1:0] st;
  logic                  err_v;
  err_evt_t              err;
  logic     [       7:0] cnt_next;
  logic                  thr_hit;
  logic                  ask;

  assign cnt_next = (w.c.ack_count == 8'hFF) ? 8'hFF : (w.c.ack_count + 8'd1);
  assign thr_hit  = (cnt_next >= ((cfg_i.ack_count_thr == '0) ? 8'd1 : cfg_i.ack_count_thr));
  assign ask      = p.flags.ack_req && !preq_hold;

  always_comb begin
    nw                   = w;
    wr                   = 1'b0;
    adv_r                = 1'b0;
    adv_d                = 1'b0;
    adv_p                = 1'b0;
    adopt                = 1'b0;
    st                   = '0;
    err_v                = 1'b0;
    err                  = '0;
    err.kind             = EVT_SEC_ERR;
    err.conn             = s0_conn;
    take_push            = 1'b0;
    take_preq            = 1'b0;
    take_pdata           = 1'b0;
    take_probe           = 1'b0;

    disp                 = '0;
    disp.dest            = DEST_NONE;
    disp.hold            = p.hold;
    disp.beats           = beats;
    disp.nbytes          = nbytes;
    disp.meta.conn       = s0_conn;
    disp.meta.pkt_type   = p.pkt_type;
    disp.meta.ordered    = w.c.ordered;
    disp.meta.psn        = p.psn;
    disp.meta.rsn        = p.rsn;
    disp.meta.ulp_hdr    = p.ulp_hdr;
    disp.meta.gen        = w.c.gen;
    disp.meta.handle     = p.handle;
    disp.meta.src_handle = p.src_handle;
    disp.meta.len        = p.len;
    disp.meta.error      = is_pdata && p.flags.error;
    disp.meta.kind       = is_pdata ? p.kind : '0;
    disp.meta.code       = is_pdata ? p.code : '0;
    disp.meta.desc       = is_preq ? desc_head : '0;
    disp.meta.report     = is_preq && w.c.ordered && w.c.fill_v;
    disp.meta.t1         = p.t1;
    disp.meta.arrival    = p.arrival;

    ack_v                = 1'b0;
    ack                  = '0;
    ack.conn             = s0_conn;
    ack.reason           = AR_IMMEDIATE;
    ack.nack_kind        = NACK_RNR;
    ack.window           = pwin;
    ack.psn              = p.psn;
    ack.rsn              = p.rsn;
    ack.handle           = is_rs ? '0 : p.src_handle;
    ack.retry_ns         = cfg_i.rnr_min_ns;

    if (p.noreq == NOREQ_SEC) begin
      st[ST_SEC_DROP] = 1'b1;
      err_v           = 1'b1;
    end else if (p.noreq == NOREQ_BAD) begin
      st[ST_STALE_DROP] = 1'b1;
    end else if (stale) begin
      st[ST_STALE_DROP] = 1'b1;
      if ((w.c.state == CONN_OPEN) && gen_err) begin
        err_v    = 1'b1;
        err.kind = EVT_STALE_GEN;
        err.info = 14'(p.gen);
      end
    end else if (unsync) begin
      if (is_full) begin
        adopt           = 1'b1;
        wr              = 1'b1;
        nw.c.state      = CONN_OPEN;
        nw.c.data_base  = p.psn;
        nw.c.req_base   = p.req_psn;
        nw.c.pdata_base = p.pdata_psn;
        nw.c.exp_rsn    = p.rsn;
        nw.c.rnr_block  = 1'b0;
        nw.c.ans_v      = 1'b0;
        nw.c.fill_v     = 1'b0;
        nw.c.preq_wait  = 1'b0;
        nw.c.ack_count  = '0;
        nw.req          = '0;
        nw.ack          = '0;
        nw.rx           = '0;
        nw.pdata        = '0;
      end else begin
        ack_v         = 1'b1;
        ack.reason    = AR_NACK;
        ack.nack_kind = NACK_UNSYNC;
        ack.retry_ns  = '0;
      end
    end else if (is_full) begin
      st[ST_DUP_DROP] = 1'b1;
    end else if (below) begin
      st[ST_DUP_DROP] = 1'b1;
      ack_v           = 1'b1;
    end else if (!in_win) begin
      st[ST_WIN_DROP] = 1'b1;
    end else if (data_fill && rx_bit && !ack_bit) begin
      // Fill of a received push: the target layer applies it to a CIE
      // record, and otherwise counts it as a duplicate
      if (probe_ok) begin
        take_probe   = 1'b1;
        disp.dest    = DEST_TGT;
        disp.probe   = 1'b1;
        disp.ack_req = p.flags.ack_req;
      end else begin
        st[ST_ADMIT_REFUSE] = 1'b1;
      end
    end else if (marked) begin
      st[ST_DUP_DROP] = 1'b1;
      ack_v           = 1'b1;
      // A push sent again for a PSN not yet accepted may meet a CIE record
      if (is_push && !ack_bit && probe_ok) begin
        take_probe  = 1'b1;
        disp.dest   = DEST_TGT;
        disp.probe  = 1'b1;
        disp.beats  = '0;
        disp.nbytes = '0;
      end
    end else if (ord_chk && (p.rsn != w.c.exp_rsn)) begin
      if (seq_lt(p.rsn, w.c.exp_rsn)) begin
        st[ST_DUP_DROP] = 1'b1;
        ack_v           = 1'b1;
      end else if (w.c.rnr_block) begin
        // Later RSNs wait for the refused one
        st[ST_ADMIT_REFUSE] = 1'b1;
        ack_v               = !is_fill && nack_due;
        ack.reason          = AR_NACK;
        ack.nack_kind       = is_preq ? NACK_RESOURCE : NACK_RNR;
      end else begin
        st[ST_WIN_DROP] = 1'b1;
        ack_v           = oos_due;
        ack.reason          = AR_NACK;
        ack.nack_kind       = NACK_OOS;
        ack.rsn             = w.c.exp_rsn;
        ack.retry_ns        = '0;
      end
    end else if (ord_chk && is_fill && fill_hold) begin
      st[ST_ADMIT_REFUSE] = 1'b1;
    end else if (!credit_ok) begin
      st[ST_ADMIT_REFUSE] = 1'b1;
      ack_v               = nack_due;
      ack.reason          = AR_NACK;
      ack.nack_kind       = is_preq ? NACK_RESOURCE : NACK_RNR;
    end else begin
      wr = 1'b1;
      if (echo_ok) begin
        nw.c.echo_t1      = p.t1;
        nw.c.echo_psn     = p.psn;
        nw.c.echo_win     = pwin;
        nw.c.echo_arrival = p.arrival;
      end
      if (ord_chk) begin
        nw.c.exp_rsn = fill_step ? w.c.fill_end : exp_next;
        if (w.c.rnr_block && (p.rsn == w.c.rnr_rsn)) nw.c.rnr_block = 1'b0;
      end

      // Fill record
      if (ord_chk && is_fill) begin
        if (fill_safe) begin
          nw.c.ans_next = fill_step ? w.c.fill_end : exp_next;
          if (fill_step) nw.c.fill_v = 1'b0;
        end else if (!w.c.fill_v) begin
          nw.c.fill_v    = 1'b1;
          nw.c.fill_pred = exp_prev;
          nw.c.fill_end  = exp_next;
        end else if (fill_step) begin
          nw.c.fill_pred = exp_prev;
        end else begin
          nw.c.fill_end = exp_next;
        end
      end
      if (is_push) begin
        // Acknowledged when the ULP takes it
        nw.rx[idx_d]   = 1'b1;
        nw.c.data_next = p.psn + 1'b1;
        disp.dest      = DEST_TGT;
        take_push    = 1'b1;
        disp.ack_req = p.flags.ack_req;
        ack_v        = gap;
      end else begin
        // Pull requests, pull data and fills are acknowledged on admission
        nw.c.ack_count = cnt_next;
        ack_v          = ask || gap || thr_hit || (w.c.ack_count == '0);
        if (ask || gap) begin
          ack.reason = AR_IMMEDIATE;
        end else begin
          ack.reason = thr_hit ? AR_THRESHOLD : AR_ARM;
        end
        if (win_req) begin
          nw.req[idx_r] = 1'b1;
          adv_r         = 1'b1;
        end else if (win_pd) begin
          nw.pdata[idx_d] = 1'b1;
          adv_p           = 1'b1;
        end else begin
          nw.rx[idx_d]  = 1'b1;
          nw.ack[idx_d] = 1'b1;
          adv_d         = 1'b1;
        end
        if (is_preq) begin
          disp.dest = DEST_TGT;
          take_preq = 1'b1;
        end
        if (preq_hold) begin
          nw.c.preq_wait = 1'b1;
          nw.c.preq_data = w.c.data_next;
          nw.c.preq_ack  = p.flags.ack_req || (w.c.preq_wait && w.c.preq_ack);
          if (!w.c.preq_wait) nw.c.preq_psn = p.psn;
        end
        if (is_pdata) begin
          disp.dest  = DEST_PD;
          take_pdata = 1'b1;
        end
      end
    end

    if (!s0_valid) begin
      take_push  = 1'b0;
      take_preq  = 1'b0;
      take_pdata = 1'b0;
      take_probe = 1'b0;
    end
  end

  // Bitmaps with this packet's bit assumed set
  logic [REQ_WIN-1:0] hyp_req;
  logic [DATA_WIN-1:0] hyp_ack, hyp_pd;

  always_comb begin
    hyp_req = w.req;
    hyp_ack = w.ack;
    hyp_pd  = w.pdata;
    if (win_req) hyp_req[idx_r] = 1'b1;
    if (data_fill) hyp_ack[idx_d] = 1'b1;
    if (win_pd) hyp_pd[idx_d] = 1'b1;
  end

  // ===========================================================================
  // Stages 1 and 2
  // ===========================================================================

  logic [RX_CTX_W-1:0] s1_word, s2_word;

  assign s1_fwd = word_t'(s1_word);
  assign s2_fwd = word_t'(s2_word);

  hrm_rx_parse_commit #(
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN)
  ) u_commit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .s0_valid_i    (s0_valid),
      .s0_ctx_i      (s0_ctx),
      .s0_conn_i     (s0_conn),
      .gap1_i        (gap1),
      .wr_i          (wr),
      .adv_r_i       (adv_r),
      .adv_d_i       (adv_d),
      .adv_p_i       (adv_p),
      .adopt_i       (adopt),
      .preq_hold_i   (preq_hold && wr),
      .word_i        (nw),
      .disp_i        (disp),
      .ack_valid_i   (ack_v),
      .ack_i         (ack),
      .err_valid_i   (err_v),
      .err_i         (err),
      .stat_i        (st),
      .hyp_req_i     (hyp_req),
      .hyp_ack_i     (hyp_ack),
      .hyp_pdata_i   (hyp_pd),
      .req_start_i   (w.c.req_base[RIDX_W-1:0]),
      .data_start_i  (w.c.data_base[DIDX_W-1:0]),
      .pdata_start_i (w.c.pdata_base[DIDX_W-1:0]),
      .s1_valid_o    (s1_valid),
      .s1_ctx_o      (s1_ctx),
      .s1_conn_o     (s1_conn),
      .s1_word_o     (s1_word),
      .s2_valid_o    (s2_valid),
      .s2_ctx_o      (s2_ctx),
      .s2_conn_o     (s2_conn),
      .s2_word_o     (s2_word),
      .disp_valid_o  (disp_valid_o),
      .disp_o        (disp_o),
      .ack_valid_o   (ack_valid_o),
      .ack_o         (ack_o),
      .err_valid_o   (err_valid_o),
      .err_o         (err_o),
      .stat_inc_o    (stat_inc_o),
      .ctx_wr_valid_o(ctx_wr_valid_o),
      .ctx_wr_conn_o (ctx_wr_conn_o),
      .ctx_wr_data_o (ctx_wr_data_o)
  );

  // Outputs known out of reset
  `HRM_ASSERT_KNOWN(a_valid_known,
                    {pkt_ready_o, ctx_req_valid_o, ctx_wr_valid_o, disp_valid_o, ack_valid_o,
                     err_valid_o},
                    clk_i, rst_ni)

endmodule
