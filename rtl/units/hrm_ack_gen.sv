// =============================================================================
// hrm_ack_gen.sv : acknowledgment and NACK generator
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_gen
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::stamp_recent;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    // Cycles between two visits of the stamp sweep
    parameter  int unsigned SWEEP_GAP = 2048,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // Requests: 0 rx_parse, 1 tgt_tl
    input  logic     [1:0] req_valid_i,
    output logic     [1:0] req_ready_o,
    input  ack_req_t [1:0] req_i,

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

    // Coalescing timers
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    // Control packets to the formatter
    output logic      pkt_valid_o,
    input  logic      pkt_ready_i,
    output ctrl_pkt_t pkt_o,
    // A packet entering the output queue, for the teardown fence
    output logic      pkt_built_o,

    output logic [ST_NUM-1:0] stat_inc_o
);

  localparam int unsigned DIDX_W = $clog2(DATA_WIN);
  localparam int unsigned RIDX_W = $clog2(REQ_WIN);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned INFL = 8;
  localparam int unsigned IF_W = $clog2(INFL + 1);
  localparam int unsigned OC_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  typedef enum logic [1:0] {
    OP_ACK   = 2'd0,  // threshold or immediate
    OP_TIMER = 2'd1,  // coalescing timer expired
    OP_NACK  = 2'd2,
    OP_SWEEP = 2'd3   // retire old NACK stamps
  } op_e;

  typedef struct packed {
    op_e      op;
    logic     limited;  // an admission refusal, subject to the rate limit
    ack_req_t req;
  } op_t;

  // The time is registered where it enters, so no sum hangs off the wide
  // fan-out of the timestamp. Timer arms take the time of the cycle before.
  time_t time_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= ts_i[TIME_W-1:0];
    end
  end

  // Inputs are refused in reset and until the first edge after it
  logic running_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Intake: timer arms go straight out, the rest need the context
  // ===========================================================================

  logic     [1:0] is_arm;
  logic     [1:0] arm_fire;
  logic           tq_ready;
  tmr_cmd_t       arm_cmd;
  logic     [1:0] unused_tq_level;

  assign is_arm[0]   = running_q && req_valid_i[0] && (req_i[0].reason == AR_ARM);
  assign is_arm[1]   = running_q && req_valid_i[1] && (req_i[1].reason == AR_ARM);

  // One arm per cycle, port 0 first
  assign arm_fire[0] = is_arm[0] && tq_ready;
  assign arm_fire[1] = is_arm[1] && tq_ready && !is_arm[0];

  always_comb begin
    arm_cmd        = '0;
    arm_cmd.op     = TMR_ARM;
    arm_cmd.kind   = TMR_ACK;
    arm_cmd.index  = CONN_W'(is_arm[0] ? req_i[0].conn : req_i[1].conn);
    arm_cmd.gen    = '0;
    arm_cmd.expiry = time_q + cfg_i.ack_delay_ns;
  end

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tmr_cmd_t))
  ) u_tmr_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (|arm_fire),
      .in_ready_o (tq_ready),
      .in_data_i  (arm_cmd),
      .out_valid_o(tmr_valid_o),
      .out_ready_i(tmr_ready_i),
      .out_data_o (tmr_cmd_o),
      .count_o    (unused_tq_level)
  );

  // ===========================================================================
  // Stamp sweep
  // ===========================================================================

  // One connection is visited every SWEEP_GAP cycles, in a cycle with no
  // other request. A visit that has waited another SWEEP_GAP cycles takes
  // the turn of the target layer or the timer, never that of the parser,
  // whose threshold ACKs have a bound.
  localparam int unsigned GAP_W = (SWEEP_GAP > 1) ? $clog2(SWEEP_GAP) : 1;

  logic [GAP_W-1:0] sweep_count_q;
  logic sweep_due_q, sweep_late_q, sweep_take, sweep_issue;
  conn_t sweep_conn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_count_q <= '0;
      sweep_due_q   <= 1'b0;
      sweep_late_q  <= 1'b0;
      sweep_conn_q  <= '0;
    end else if (sweep_issue) begin
      sweep_count_q <= '0;
      sweep_due_q   <= 1'b0;
      sweep_late_q  <= 1'b0;
      sweep_conn_q  <= (sweep_conn_q == conn_t'(NUM_CONN - 1)) ? '0 : sweep_conn_q + 1'b1;
    end else if (sweep_count_q == GAP_W'(SWEEP_GAP - 1)) begin
      sweep_count_q <= '0;
      sweep_due_q   <= 1'b1;
      sweep_late_q  <= sweep_due_q;
    end else begin
      sweep_count_q <= sweep_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Arbitration
  // ===========================================================================

  // Round robin over port 0, port 1 and timer expiries. A request is taken
  // in the cycle the store takes its context request, and the choice is held
  // while the store waits.
  logic [2:0] cand, grant;
  logic [3:0] sel, held_q;
  logic held_valid_q, issue;
  op_t  op_d;
  logic exp_ack;

  assign exp_ack = exp_valid_i && (exp_i.kind == TMR_ACK);
  assign cand    = running_q ? {exp_valid_i, req_valid_i[1] && !is_arm[1], req_valid_i[0] && !is_arm[0]}
                          : '0;

  hrm_rr_arb #(
      .N(3)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cand),
      .advance_i(issue),
      .grant_o  (grant)
  );

  assign sweep_take = running_q && sweep_due_q && ((cand == '0) || (sweep_late_q && !grant[0]));
  assign sel = held_valid_q ? held_q : (sweep_take ? 4'b1000 : {1'b0, grant});
  assign sweep_issue = issue && sel[3];

  always_comb begin
    op_d = '0;
    if (sel[3]) begin
      op_d.op       = OP_SWEEP;
      op_d.req.conn = sweep_conn_q;
    end else if (sel[2]) begin
      op_d.op         = OP_TIMER;
      op_d.req.conn   = conn_t'(exp_i.index);
      op_d.req.reason = AR_TIMER;
    end else begin
      op_d.req     = sel[1] ? req_i[1] : req_i[0];
      op_d.op      = (op_d.req.reason == AR_NACK) ? OP_NACK : OP_ACK;
      // Only the parser's admission refusals are rate limited
      op_d.limited = sel[0];
    end
  end

  // ===========================================================================
  // Context request, with room downstream for every packet in flight
  // ===========================================================================

  logic oq_in_valid, oq_in_ready;
  ctrl_pkt_t            oq_in;
  logic      [OC_W-1:0] oq_count;
  logic      [IF_W-1:0] infl_q;
  logic s0_valid, s1_valid_q, s2_valid_q;
  logic room_ok;

  assign room_ok         = (OC_W + 1)'(oq_count) + (OC_W + 1)'(infl_q) < (OC_W + 1)'(OUT_DEPTH);
  assign ctx_req_valid_o = (sel != '0) && room_ok;
  assign ctx_req_op_o    = CTX_RMW;
  assign ctx_req_conn_o  = op_d.req.conn;
  assign ctx_req_wdata_o = '0;
  assign issue           = ctx_req_valid_o && ctx_req_ready_i;

  assign req_ready_o[0]  = arm_fire[0] || (issue && sel[0]);
  assign req_ready_o[1]  = arm_fire[1] || (issue && sel[1]);
  assign exp_ready_o     = issue && sel[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_q       <= '0;
      infl_q       <= '0;
    end else begin
      held_valid_q <= ctx_req_valid_o && !ctx_req_ready_i;
      held_q       <= sel;
      infl_q       <= infl_q + IF_W'(issue) - IF_W'(s0_valid);
    end
  end

  // Operations in flight, in request order
  logic opq_valid;
  op_t opq_head;
  logic opq_ready;
  logic [$clog2(INFL+1)-1:0] unused_opq_level;

  hrm_fifo #(
      .DEPTH(INFL),
      .WIDTH($bits(op_t))
  ) u_op_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (opq_ready),
      .in_data_i  (op_d),
      .out_valid_o(opq_valid),
      .out_ready_i(ctx_rsp_valid_i),
      .out_data_o (opq_head),
      .count_o    (unused_opq_level)
  );

  // ===========================================================================
  // Stage 0: decide, stamp and build the packet in the response cycle
  // ===========================================================================

  // The packet leaves from the response cycle to keep the ACK bound, so the
  // rate-limit test compares a stamp with registered interval bounds rather
  // than subtracting and comparing in one stage. The bounds are subtracted
  // in two halves over two cycles to cut the carry chain, so the time is
  // three cycles old.
  localparam int unsigned HALF = TIME_W / 2;

  time_t now_q, time2_q, oos_lo_q, nack_lo_q, old_lo;
  logic [HALF:0] oos_low_q, nack_low_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time2_q    <= '0;
      oos_low_q  <= '0;
      nack_low_q <= '0;
      now_q      <= '0;
      oos_lo_q   <= '0;
      nack_lo_q  <= '0;
    end else begin
      time2_q <= time_q;
      oos_low_q <= {1'b0, time_q[HALF-1:0]} - {1'b0, cfg_i.oos_interval_ns[HALF-1:0]};
      nack_low_q <= {1'b0, time_q[HALF-1:0]} - {1'b0, cfg_i.nack_interval_ns[HALF-1:0]};
      now_q <= time2_q;
      oos_lo_q <= {
        time2_q[TIME_W-1:HALF] - cfg_i.oos_interval_ns[TIME_W-1:HALF] - oos_low_q[HALF],
        oos_low_q[HALF-1:0]
      };
      nack_lo_q <= {
        time2_q[TIME_W-1:HALF] - cfg_i.nack_interval_ns[TIME_W-1:HALF] - nack_low_q[HALF],
        nack_low_q[HALF-1:0]
      };
    end
  end

  conn_t s1_conn_q, s2_conn_q;
  word_t s1_word_q, s2_word_q;
  word_t w, nw;
  op_t  op;
  win_e nack_win;
  logic send_ack, send_nack, is_nack, is_ack, is_sweep, open_ok, closed;
  logic kind_oos, kind_rn, stamp_oos, stamp_nack, wr;
  logic keep_oos, sweep_wr, fwd1, fwd2, oos_recent;
  logic [NUM_WIN-1:0] nack_recent, keep_nack;
  logic [NUM_WIN:0] recent1, recent2, recent_rsp;
  word_t rsp_word;

  assign s0_valid = ctx_rsp_valid_i;
  assign op       = opq_head;

  // The response holds every write made before its cycle, so only the two
  // write-backs still in stages 1 and 2 are forwarded
  assign rsp_word = word_t'(ctx_rsp_data_i);
  assign fwd1     = s1_valid_q && (s1_conn_q == op.req.conn);
  assign fwd2     = s2_valid_q && (s2_conn_q == op.req.conn);

  always_comb begin
    if (fwd1) begin
      w = s1_word_q;
    end else if (fwd2) begin
      w = s2_word_q;
    end else begin
      w = rsp_word;
    end
  end

  // Rate-limit stamps of one source, NACK_OOS above the windows
  function automatic logic [NUM_WIN:0] stamps_recent(
      logic oos_v, time_t oos, logic [NUM_WIN-1:0] nack_v, time_t [NUM_WIN-1:0] nack, time_t oos_lo,
      time_t nack_lo, time_t now);
    logic [NUM_WIN:0] r;
    r[NUM_WIN] = stamp_recent(oos_v, oos, oos_lo, now);
    for (int unsigned k = 0; k < NUM_WIN; k++) begin
      r[k] = stamp_recent(nack_v[k], nack[k], nack_lo, now);
    end
    return r;
  endfunction

  // The stamps of each source are compared and the result forwarded, and
  // every window's result is chosen after, so the response passes one
  // compare and no wide select on its way to the packet
  assign recent1 = stamps_recent(
      s1_word_q.c.last_oos_v,
      s1_word_q.c.last_oos,
      s1_word_q.c.last_nack_v,
      s1_word_q.c.last_nack,
      oos_lo_q,
      nack_lo_q,
      now_q
  );
  assign recent2 = stamps_recent(
      s2_word_q.c.last_oos_v,
      s2_word_q.c.last_oos,
      s2_word_q.c.last_nack_v,
      s2_word_q.c.last_nack,
      oos_lo_q,
      nack_lo_q,
      now_q
  );
  assign recent_rsp = stamps_recent(
      rsp_word.c.last_oos_v,
      rsp_word.c.last_oos,
      rsp_word.c.last_nack_v,
      rsp_word.c.last_nack,
      oos_lo_q,
      nack_lo_q,
      now_q
  );
  assign {oos_recent, nack_recent} = fwd1 ? recent1 : (fwd2 ? recent2 : recent_rsp);

  assign open_ok = (w.c.state == CONN_OPEN);
  assign closed = (w.c.state == CONN_CLOSED);
  assign is_nack = (op.op == OP_NACK);
  assign is_ack = (op.op == OP_ACK) || (op.op == OP_TIMER);
  assign is_sweep = (op.op == OP_SWEEP);
  // A threshold request finds a zero count when an ACK built after it was
  // queued already covers it, and sends nothing
  assign send_ack = is_ack && open_ok &&
                    (((op.op == OP_ACK) && (op.req.reason != AR_THRESHOLD)) ||
                     (w.c.ack_count != '0));

  // Admission refusals are limited per window, NACK_OOS per connection
  assign nack_win = (op.req.window == WIN_REQ) ? WIN_REQ :
                    ((op.req.window == WIN_PDATA) ? WIN_PDATA : WIN_DATA);
  assign kind_oos = (op.req.nack_kind == NACK_OOS);
  assign kind_rn = op.limited && ((op.req.nack_kind == NACK_RNR) ||
                                  (op.req.nack_kind == NACK_RESOURCE));
  assign stamp_oos = is_nack && !closed && kind_oos && !oos_recent;
  assign stamp_nack = is_nack && !closed && kind_rn && !nack_recent[nack_win];
  assign send_nack = is_nack && !closed && (kind_oos ? stamp_oos : (kind_rn ? stamp_nack : 1'b1));

  // The sweep clears every stamp 2^31 ns old or older
  assign old_lo = {~now_q[TIME_W-1], now_q[TIME_W-2:0]};
  assign keep_oos = stamp_recent(w.c.last_oos_v, w.c.last_oos, old_lo, now_q);
  always_comb begin
    for (int unsigned k = 0; k < NUM_WIN; k++) begin
      keep_nack[k] = stamp_recent(w.c.last_nack_v[k], w.c.last_nack[k], old_lo, now_q);
    end
  end
  assign sweep_wr = is_sweep && ((w.c.last_oos_v && !keep_oos) || (w.c.last_nack_v != keep_nack));

  assign wr = (send_ack && ((w.c.ack_count != '0) || w.c.ack_due)) || stamp_oos || stamp_nack ||
              sweep_wr;

  always_comb begin
    nw = w;
    if (send_ack) begin
      nw.c.ack_count = '0;
      nw.c.ack_due   = 1'b0;
    end
    if (is_sweep) begin
      nw.c.last_oos_v  = keep_oos;
      nw.c.last_nack_v = keep_nack;
    end
    if (stamp_oos) begin
      nw.c.last_oos_v = 1'b1;
      nw.c.last_oos   = now_q;
    end
    if (stamp_nack) begin
      nw.c.last_nack_v[nack_win] = 1'b1;
      nw.c.last_nack[nack_win]   = now_q;
    end
  end

  // Bitmaps rotated so that bit i stands for base + 1 + i
  localparam int unsigned DBM = EACK_DATA_BM;
  localparam int unsigned RBM = EACK_REQ_BM;
  localparam int unsigned DREP = (DATA_WIN - 1 + DBM + DATA_WIN - 1) / DATA_WIN;
  localparam int unsigned RREP = (REQ_WIN - 1 + RBM + REQ_WIN - 1) / REQ_WIN;
  localparam int unsigned DXW = DATA_WIN * DREP;
  localparam int unsigned RXW = REQ_WIN * RREP;

  logic [DIDX_W-1:0] dsh, psh;
  logic [RIDX_W-1:0] rsh;
  logic [DXW-1:0] ext_ack, ext_rx, ext_pd;
  logic [RXW-1:0] ext_req;
  logic [DBM-1:0] bm_ack, bm_rx, bm_pd;
  logic [     RBM-1:0] bm_req;
  logic                gap;
  logic [DATA_WIN-1:0] base_bit;

  assign dsh     = w.c.data_base[DIDX_W-1:0] + 1'b1;
  assign psh     = w.c.pdata_base[DIDX_W-1:0] + 1'b1;
  assign rsh     = w.c.req_base[RIDX_W-1:0] + 1'b1;
  assign ext_ack = {DREP{w.ack}};
  assign ext_rx  = {DREP{w.rx}};
  assign ext_pd  = {DREP{w.pdata}};
  assign ext_req = {RREP{w.req}};

  // Bits past the window are cleared. While an ordered pull request waits
  // for the pushes ahead of it, req_cum stays at it and no request above it
  // is reported, so the sender sees no hole to resend.
  always_comb begin
    bm_ack = DBM'(ext_ack >> dsh);
    bm_rx  = DBM'(ext_rx >> dsh);
    bm_pd  = DBM'(ext_pd >> psh);
    bm_req = w.c.preq_wait ? '0 : RBM'(ext_req >> rsh);
    for (int unsigned i = 0; i < DBM; i++) begin
      if (i + 1 >= DATA_WIN) begin
        bm_ack[i] = 1'b0;
        bm_rx[i]  = 1'b0;
        bm_pd[i]  = 1'b0;
      end
    end
    for (int unsigned i = 0; i < RBM; i++) begin
      if (i + 1 >= REQ_WIN) bm_req[i] = 1'b0;
    end
  end

  // A gap is any PSN marked beyond a cumulative point. Pull data is marked
  // only above its base, which passes every mark it reaches.
  always_comb begin
    base_bit = '0;
    base_bit[w.c.data_base[DIDX_W-1:0]] = 1'b1;
  end
  assign gap = ((w.rx & ~base_bit) != '0) || (w.req != '0) || (w.pdata != '0);

  // Push at the base received and held by the target ULP
  logic base_rx;
  assign base_rx = ((w.rx & ~w.ack & base_bit) != '0);

  hdr_ack_t  hack;
  hdr_eack_t heack;
  hdr_nack_t hnack;

  always_comb begin
    hack               = '0;
    hack.dst_cid       = w.c.remote_cid;
    hack.pkt_type      = gap ? PKT_EACK : PKT_BACK;
    hack.flags.window  = w.c.echo_win;
    hack.flags.base_rx = base_rx;
    hack.pdata_cum     = w.c.pdata_base;
    hack.data_cum      = w.c.data_base;
    hack.req_cum       = w.c.preq_wait ? w.c.preq_psn : w.c.req_base;
    hack.echo_t1       = w.c.echo_t1;
    hack.echo_psn      = w.c.echo_psn;
    hack.hold_ns       = '0;

    heack              = '0;
    heack.ack          = hack;
    heack.data_ack     = bm_ack;
    heack.data_rx      = bm_rx;
    heack.req_rx       = bm_req;
    heack.pdata_ack    = bm_pd;

    hnack              = '0;
    hnack.dst_cid      = w.c.remote_cid;
    hnack.pkt_type     = PKT_NACK;
    hnack.flags.window = op.req.window;
    hnack.kind         = op.req.nack_kind;
    hnack.code         = op.req.code;
    hnack.psn          = op.req.psn;
    hnack.rsn          = op.req.rsn;
    hnack.retry_ns     = op.req.retry_ns;
    hnack.handle       = op.req.handle;
  end

  always_comb begin
    oq_in      = '0;
    oq_in.conn = op.req.conn;
    if (is_nack) begin
      oq_in.pkt_type = PKT_NACK;
      oq_in.hdr      = (HDR_EACK_B * 8)'(hnack);
    end else begin
      oq_in.pkt_type = hack.pkt_type;
      oq_in.hdr      = gap ? heack : (HDR_EACK_B * 8)'(hack);
      oq_in.hold_fix = 1'b1;
      oq_in.arrival  = w.c.echo_arrival;
    end
  end

  assign oq_in_valid = s0_valid && (send_ack || send_nack);
  assign pkt_built_o = oq_in_valid;

  logic [OC_W-1:0] oq_level;
  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(ctrl_pkt_t))
  ) u_out_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (oq_in_valid),
      .in_ready_o (oq_in_ready),
      .in_data_i  (oq_in),
      .out_valid_o(pkt_valid_o),
      .out_ready_i(pkt_ready_i),
      .out_data_o (pkt_o),
      .count_o    (oq_level)
  );

  assign oq_count = oq_level;

  // ===========================================================================
  // Stages 1 and 2: write-back two cycles after the response
  // ===========================================================================

  logic s1_wr_q, s2_wr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_wr_q    <= 1'b0;
      s1_conn_q  <= '0;
      s2_valid_q <= 1'b0;
      s2_wr_q    <= 1'b0;
      s2_conn_q  <= '0;
    end else begin
      s1_valid_q <= s0_valid;
      s1_wr_q    <= s0_valid && wr;
      s1_conn_q  <= op.req.conn;
      s2_valid_q <= s1_valid_q;
      s2_wr_q    <= s1_wr_q;
      s2_conn_q  <= s1_conn_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_word_q <= nw;
    s2_word_q <= s1_word_q;
  end

  assign ctx_wr_valid_o = s2_valid_q && s2_wr_q;
  assign ctx_wr_conn_o = s2_conn_q;
  assign ctx_wr_data_o = s2_word_q;

  // ACKs and NACKs are counted by the formatter as they leave. A coalescing
  // expiry that finds its connection no longer open is stale.
  logic stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= 1'b0;
    end else begin
      stale_q <= s0_valid && (op.op == OP_TIMER) && !open_ok;
    end
  end

  always_comb begin
    stat_inc_o               = '0;
    stat_inc_o[ST_TMR_STALE] = stale_q;
  end

  `HRM_ASSERT(a_out_room, oq_in_valid |-> oq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_op_room, issue |-> opq_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, ctx_rsp_valid_i |-> opq_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_exp_kind, exp_valid_i |-> exp_ack, clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, issue |-> ((CONN_W + 1)'(ctx_req_conn_o) < (CONN_W + 1)'(NUM_CONN)),
              clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_pkt, pkt_valid_o, pkt_ready_i, pkt_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, ctx_req_conn_o, clk_i, rst_ni)

endmodule
