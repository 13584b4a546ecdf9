// =============================================================================
// hrm_tgt_tl_ctx.sv : target layer receive context updates
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_ctx
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned DATA_WIN = 128,
    parameter int unsigned REQ_WIN = 32,
    parameter int unsigned OUT_DEPTH = 8,
    localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned ROOM_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned NUM_SRC = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Operations: 0 pull engine, 1 push answers, 2 pull data acceptances,
    // 3 CIE record lookups
    input  logic     [NUM_SRC-1:0] op_valid_i,
    output logic     [NUM_SRC-1:0] op_ready_o,
    input  tctx_op_t [NUM_SRC-1:0] op_i,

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

    // Acknowledgment requests, room guaranteed by the caller's count
    input  logic     [ROOM_W-1:0] ack_room_i,
    output logic                  ack_valid_o,
    output ack_req_t              ack_o,

    // Result of a pull engine operation
    output logic res_valid_o,
    output logic res_gen_ok_o,
    output logic res_stale_o,
    output logic res_go_o,

    // Generation check of a push answered TRSP_CIE
    output logic       cie_valid_o,
    output logic       cie_stale_o,
    output logic [7:0] cie_slot_o,

    // Receive state of a torn-down connection
    output logic  close_valid_o,
    output conn_t close_conn_o,
    output logic  close_open_o,
    output gen_t  close_gen_o
);

  localparam int unsigned DIDX_W = $clog2(DATA_WIN);
  localparam int unsigned INFL = 8;
  localparam int unsigned IF_W = $clog2(INFL + 1);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // ===========================================================================
  // Issue, one source per cycle, the choice held while the store waits
  // ===========================================================================

  logic [NUM_SRC-1:0] grant, sel, held_q;
  logic held_valid_q, issue, room_ok;
  logic [IF_W-1:0] infl_q;
  logic s1_valid_q, s2_valid_q;
  tctx_op_t op_d;

  hrm_rr_arb #(
      .N(NUM_SRC)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (op_valid_i),
      .advance_i(issue),
      .grant_o  (grant)
  );

  assign sel = held_valid_q ? held_q : grant;
  always_comb begin
    op_d = op_i[NUM_SRC-1];
    for (int i = NUM_SRC - 2; i >= 0; i--) begin
      if (sel[i]) op_d = op_i[i];
    end
  end

  assign room_ok         = ((IF_W + 1)'(infl_q) < (IF_W + 1)'(ack_room_i));

  assign ctx_req_valid_o = (sel != '0) && room_ok;
  assign ctx_req_op_o    = CTX_RMW;
  assign ctx_req_conn_o  = op_d.conn;
  assign ctx_req_wdata_o = '0;
  assign issue           = ctx_req_valid_o && ctx_req_ready_i;
  assign op_ready_o      = issue ? sel : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q       <= '0;
      infl_q       <= '0;
    end else begin
      held_valid_q <= ctx_req_valid_o && !ctx_req_ready_i;
      held_q       <= sel;
      infl_q       <= infl_q + IF_W'(issue) - IF_W'(s1_valid_q);
    end
  end

  // The oldest operation is held in a register and the rest wait behind
  // it, so the decision on a response starts from a flop and not from the
  // queue's read mux
  logic head_v_q, head_free, head_take_in, oq_ready, body_ready, body_valid, body_pop;
  tctx_op_t op_q, body_op;
  logic [$clog2(INFL)-1:0] unused_oq_level;

  assign head_free    = !head_v_q || ctx_rsp_valid_i;
  assign body_pop     = head_free && body_valid;
  assign head_take_in = issue && head_free && !body_valid;
  assign oq_ready     = !head_v_q || body_ready;

  hrm_fifo #(
      .DEPTH(INFL - 1),
      .WIDTH($bits(tctx_op_t))
  ) u_op_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue && !head_take_in),
      .in_ready_o (body_ready),
      .in_data_i  (op_d),
      .out_valid_o(body_valid),
      .out_ready_i(body_pop),
      .out_data_o (body_op),
      .count_o    (unused_oq_level)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_v_q <= 1'b0;
    end else if (head_free) begin
      head_v_q <= body_valid || issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (body_pop) begin
      op_q <= body_op;
    end else if (head_take_in) begin
      op_q <= op_d;
    end
  end

  // ===========================================================================
  // Stage 0: decide on the response
  // ===========================================================================

  conn_t s1_conn_q, s2_conn_q;
  word_t s1_word_q, s2_word_q;
  word_t w, nw;
  logic gap1;

  // The response holds every write made before its cycle, so only the two
  // write-backs still in stages 1 and 2 are forwarded
  always_comb begin
    gap1 = 1'b0;
    if (s1_valid_q && (s1_conn_q == op_q.conn)) begin
      w    = s1_word_q;
      gap1 = 1'b1;
    end else if (s2_valid_q && (s2_conn_q == op_q.conn)) begin
      w = s2_word_q;
    end else begin
      w = word_t'(ctx_rsp_data_i);
    end
  end

  logic [DWIN_W-1:0] eff_dwin;
  seq_t              off;
  logic in_win, rx_bit, ack_bit, open_ok, gen_ok, ordered;
  logic [DIDX_W-1:0] idx;
  logic [       7:0] cnt_next;
  logic              thr_hit;

  assign eff_dwin = ((w.c.data_win == '0) || (w.c.data_win > DWIN_W'(DATA_WIN))) ?
                    DWIN_W'(DATA_WIN) : w.c.data_win;
  assign off = op_q.psn - w.c.data_base;
  assign in_win = !off[SEQ_W-1] && (off < SEQ_W'(eff_dwin));
  assign idx = op_q.psn[DIDX_W-1:0];
  assign rx_bit = w.rx[idx];
  assign ack_bit = w.ack[idx];
  assign open_ok = (w.c.state == CONN_OPEN);
  assign gen_ok = open_ok && (w.c.gen == op_q.gen);
  assign ordered = w.c.ordered;
  assign cnt_next = (w.c.ack_count == 8'hFF) ? 8'hFF : (w.c.ack_count + 8'd1);
  assign thr_hit = (cnt_next >= ((cfg_i.ack_count_thr == '0) ? 8'd1 : cfg_i.ack_count_thr));

  logic wr, adv, ack_v, res_go;
  ack_req_t ack;

  // Ordered answers and fill records
  logic ans_op, ans_raise, ans_free, fill_step, run_after;
  seq_t ans_next, settle_next;

  assign ans_op    = (op_q.op == TOP_PUSH_ACC) || (op_q.op == TOP_PUSH_CIE) || (op_q.op == TOP_PULL_ANS);
  assign ans_next = op_q.rsn + 1'b1;
  assign ans_raise = !w.c.ans_v || !seq_lt(op_q.rsn, w.c.ans_next);
  assign ans_free = w.c.fill_v && !seq_lt(op_q.rsn, w.c.fill_pred);
  assign fill_step = w.c.fill_v && (w.c.fill_pred == w.c.exp_rsn);

  // No answer will come for the recorded run, so the settled RSN that
  // reaches it moves past the whole run at once
  assign run_after = w.c.fill_v && (w.c.fill_pred == op_q.rsn);
  assign settle_next = run_after ? w.c.fill_end : ans_next;

  // Pull answered by the target timer
  logic tmo_settled;
  seq_t tmo_pred;

  assign tmo_settled = w.c.ans_v && (w.c.ans_next == op_q.rsn);
  assign tmo_pred    = op_q.rsn - 1'b1;

  always_comb begin
    nw           = w;
    wr           = 1'b0;
    adv          = 1'b0;
    ack_v        = 1'b0;
    res_go       = 1'b0;

    ack          = '0;
    ack.conn     = op_q.conn;
    ack.reason   = AR_ARM;
    ack.window   = WIN_DATA;
    ack.psn      = op_q.psn;
    ack.rsn      = op_q.rsn;
    ack.handle   = op_q.handle;
    ack.code     = op_q.code;
    ack.retry_ns = op_q.retry_ns;

    unique case (op_q.op)
      TOP_PUSH_ACC, TOP_ACC, TOP_FILL: begin
        if (((op_q.op == TOP_ACC) ? open_ok : gen_ok) && in_win && rx_bit && !ack_bit) begin
          wr             = 1'b1;
          adv            = 1'b1;
          nw.ack[idx]    = 1'b1;
          nw.c.ack_count = cnt_next;
          ack_v          = op_q.ack_req || thr_hit || (w.c.ack_count == '0);
          ack.reason     = op_q.ack_req ? AR_IMMEDIATE : (thr_hit ? AR_THRESHOLD : AR_ARM);
          if (op_q.op != TOP_ACC) begin
            nw.c.echo_t1      = op_q.t1;
            nw.c.echo_psn     = op_q.psn;
            nw.c.echo_arrival = op_q.arrival;
          end
          if (op_q.op == TOP_FILL) nw.c.echo_win = WIN_DATA;
        end
      end
      TOP_PUSH_RNR, TOP_PULL_RNR: begin
        if (gen_ok) begin
          if ((op_q.op == TOP_PUSH_RNR) && in_win && rx_bit && !ack_bit) begin
            wr         = 1'b1;
            nw.rx[idx] = 1'b0;
          end
          // The block lasts until the highest refused RSN is delivered
          // again, so it covers every parked pull. Every RSN below a refusal
          // that moves the expected RSN back was answered other than by RNR.
          if (ordered) begin
            wr = wr || !w.c.rnr_block || seq_lt(op_q.rsn, w.c.exp_rsn) ||
                seq_lt(w.c.rnr_rsn, op_q.rsn);
            nw.c.rnr_block = 1'b1;
            if (seq_lt(op_q.rsn, w.c.exp_rsn)) begin
              nw.c.exp_rsn  = op_q.rsn;
              nw.c.ans_v    = 1'b1;
              nw.c.ans_next = op_q.rsn;
            end
            if (!w.c.rnr_block || seq_lt(w.c.rnr_rsn, op_q.rsn)) nw.c.rnr_rsn = op_q.rsn;
          end
          ack_v         = (op_q.op == TOP_PUSH_RNR);
          ack.reason    = AR_NACK;
          ack.nack_kind = NACK_RNR;
        end
      end
      TOP_PUSH_CIE, TOP_CIE_AGAIN: begin
        ack_v         = gen_ok;
        ack.reason    = AR_NACK;
        ack.nack_kind = NACK_CIE;
        ack.retry_ns  = '0;
      end
      TOP_FILL_DUP: begin
        ack_v      = gen_ok;
        ack.reason = AR_IMMEDIATE;
      end
      TOP_REDLV: begin
        res_go = gen_ok && (!ordered || (op_q.rsn == w.c.exp_rsn));
        if (res_go && ordered) begin
          wr           = 1'b1;
          nw.c.exp_rsn = fill_step ? w.c.fill_end : (w.c.exp_rsn + 1'b1);
          if (w.c.rnr_block && (w.c.rnr_rsn == op_q.rsn)) nw.c.rnr_block = 1'b0;
        end
      end
      // The block answered this pull itself and nobody sends its RSN again.
      // An expected RSN resting on it steps past it, and one that a refusal
      // below may still move back finds it recorded as a fill where the run
      // allows. The pull then stays on its list, and each check there does
      // the same, so a run freed meanwhile is taken up again. It leaves the
      // list once the settled RSN is known to have passed it.
      TOP_PULL_TMO, TOP_PULL_PASS: begin
        if (gen_ok && ordered) begin
          if (tmo_settled) begin
            wr            = 1'b1;
            nw.c.ans_next = settle_next;
            if (run_after) nw.c.fill_v = 1'b0;
          end
          if (op_q.rsn == w.c.exp_rsn) begin
            wr           = 1'b1;
            nw.c.exp_rsn = fill_step ? w.c.fill_end : ans_next;
            if ((op_q.op == TOP_PULL_PASS) && w.c.rnr_block && (w.c.rnr_rsn == op_q.rsn))
              nw.c.rnr_block = 1'b0;
          end else if (!tmo_settled) begin
            if (!w.c.fill_v) begin
              wr             = 1'b1;
              nw.c.fill_v    = 1'b1;
              nw.c.fill_pred = tmo_pred;
              nw.c.fill_end  = ans_next;
            end else if (w.c.fill_end == op_q.rsn) begin
              wr            = 1'b1;
              nw.c.fill_end = ans_next;
            end else if (w.c.fill_pred == op_q.rsn) begin
              wr             = 1'b1;
              nw.c.fill_pred = tmo_pred;
            end
          end
        end
        res_go = gen_ok && (!ordered || (w.c.ans_v && (tmo_settled ||
                                                       seq_lt(op_q.rsn, w.c.ans_next))));
      end
      default: ;
    endcase

    // Answers other than RNR settle the RSNs up to their own, and free a
    // fill record behind a settled request
    if (ans_op && gen_ok && ordered) begin
      if (ans_raise) begin
        wr            = 1'b1;
        nw.c.ans_v    = 1'b1;
        nw.c.ans_next = settle_next;
      end
      if (ans_free) begin
        wr          = 1'b1;
        nw.c.fill_v = 1'b0;
      end
    end
  end

  // Run length with this update's ack bit assumed set
  logic [DATA_WIN-1:0] hyp_ack, clr;
  logic [DIDX_W-1:0] pos;
  logic carry, unused_adv;

  always_comb begin
    hyp_ack      = w.ack;
    hyp_ack[idx] = 1'b1;
  end

  hrm_win_advance #(
      .WIN(DATA_WIN)
  ) u_adv (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .bits_i (hyp_ack),
      .start_i(w.c.data_base[DIDX_W-1:0]),
      .pos_o  (pos),
      .carry_o(carry),
      .adv_o  (unused_adv),
      .clear_o(clr)
  );

  // ===========================================================================
  // Stage 1: finish the advance, hand on results
  // ===========================================================================

  logic s1_wr_q, s1_adv_q, s1_gap1_q, s1_ack_v_q, s1_res_q, s1_gen_ok_q, s1_stale_q, s1_go_q;
  logic s1_cie_q, s1_close_q, s1_open_q;
  logic [7:0] s1_slot_q;
  gen_t s1_gen_q;
  ack_req_t s1_ack_q;
  logic res_op;

  // Operations of the pull engine, each answered with a result
  assign res_op = (op_q.op == TOP_REDLV) || (op_q.op == TOP_PULL_RNR) ||
                  (op_q.op == TOP_PULL_ANS) || (op_q.op == TOP_PULL_TMO) ||
                  (op_q.op == TOP_PULL_PASS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_wr_q     <= 1'b0;
      s1_adv_q    <= 1'b0;
      s1_gap1_q   <= 1'b0;
      s1_ack_v_q  <= 1'b0;
      s1_res_q    <= 1'b0;
      s1_gen_ok_q <= 1'b0;
      s1_stale_q  <= 1'b0;
      s1_go_q     <= 1'b0;
      s1_cie_q    <= 1'b0;
      s1_close_q  <= 1'b0;
      s1_open_q   <= 1'b0;
      s1_gen_q    <= '0;
      s1_slot_q   <= '0;
      s1_conn_q   <= '0;
      s1_word_q   <= '0;
    end else begin
      s1_valid_q  <= ctx_rsp_valid_i;
      s1_wr_q     <= ctx_rsp_valid_i && wr;
      s1_adv_q    <= ctx_rsp_valid_i && adv;
      s1_gap1_q   <= ctx_rsp_valid_i && gap1;
      s1_ack_v_q  <= ctx_rsp_valid_i && ack_v;
      s1_res_q    <= ctx_rsp_valid_i && res_op;
      s1_gen_ok_q <= gen_ok;
      s1_stale_q  <= (w.c.gen != op_q.gen);
      s1_go_q     <= res_go;
      s1_cie_q    <= ctx_rsp_valid_i && (op_q.op == TOP_PUSH_CIE);
      s1_close_q  <= ctx_rsp_valid_i && (op_q.op == TOP_CLOSE);
      s1_open_q   <= open_ok;
      s1_gen_q    <= w.c.gen;
      s1_slot_q   <= op_q.slot;
      s1_conn_q   <= op_q.conn;
      s1_word_q   <= nw;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_ack_q <= ack;
  end

  word_t fin;
  logic [DATA_WIN-1:0] eff_clr, s2_clr_q;
  logic release_wait, release_ack;

  always_comb begin
    fin     = s1_word_q;
    eff_clr = '0;
    if (s1_adv_q) begin
      fin.c.data_base = {s1_word_q.c.data_base[SEQ_W-1:DIDX_W] + (SEQ_W - DIDX_W)'(carry), pos};
      eff_clr         = clr;
    end else if (s1_gap1_q) begin
      fin.c.data_base = s2_word_q.c.data_base;
      eff_clr         = s2_clr_q;
    end
    fin.ack = s1_word_q.ack & ~eff_clr;
    fin.rx  = s1_word_q.rx & ~eff_clr;
  end

  // Pull requests waiting for the pushes ahead of them. An update forwarded
  // from stage 1 still holds a wait that the update ahead of it released.
  seq_t base_before;

  assign base_before  = s1_gap1_q ? s2_word_q.c.data_base : s1_word_q.c.data_base;
  assign release_wait = fin.c.preq_wait && !seq_lt(fin.c.data_base, fin.c.preq_data);
  assign release_ack  = release_wait && s1_adv_q && fin.c.preq_ack &&
                        seq_lt(base_before, fin.c.preq_data);

  always_comb begin
    ack_o = s1_ack_q;
    if (release_ack) ack_o.reason = AR_IMMEDIATE;
  end

  assign ack_valid_o   = s1_ack_v_q || release_ack;
  assign res_valid_o   = s1_res_q;
  assign res_gen_ok_o  = s1_gen_ok_q;
  assign res_stale_o   = s1_stale_q;
  assign res_go_o      = s1_go_q;
  assign cie_valid_o   = s1_cie_q;
  assign cie_stale_o   = !s1_gen_ok_q;
  assign cie_slot_o    = s1_slot_q;
  assign close_valid_o = s1_close_q;
  assign close_conn_o  = s1_conn_q;
  assign close_open_o  = s1_open_q;
  assign close_gen_o   = s1_gen_q;

  // ===========================================================================
  // Stage 2: write-back
  // ===========================================================================

  logic s2_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_wr_q    <= 1'b0;
      s2_conn_q  <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_wr_q    <= s1_wr_q;
      s2_conn_q  <= s1_conn_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_word_q             <= fin;
    s2_word_q.c.preq_wait <= fin.c.preq_wait && !release_wait;
    s2_clr_q              <= eff_clr;
  end

  assign ctx_wr_valid_o = s2_valid_q && s2_wr_q;
  assign ctx_wr_conn_o  = s2_conn_q;
  assign ctx_wr_data_o  = s2_word_q;

  `HRM_ASSERT(a_op_room, issue |-> oq_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> head_v_q, clk_i, rst_ni)
  `HRM_ASSERT(a_head_first, body_valid |-> head_v_q, clk_i, rst_ni)
  `HRM_ASSERT(a_carry_source, s1_gap1_q |-> (s2_valid_q && (s2_conn_q == s1_conn_q)), clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, issue |-> ((CONN_W + 1)'(ctx_req_conn_o) < (CONN_W + 1)'(NUM_CONN)),
              clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, ctx_req_conn_o, clk_i, rst_ni)

endmodule
