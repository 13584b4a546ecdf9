// =============================================================================
// hrm_tgt_tl_match.sv : target match of pull answers and timer events
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_match
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter  int unsigned POOL = 1024,
    localparam int unsigned PW   = $clog2(POOL)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic ready_i,

    // ULP answers to pulls
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tgt_rsp_t rsp_i,

    // Timer wheel expiries
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    // Head of the timeout queue
    input  logic   tq_valid_i,
    output logic   tq_ready_o,
    input  tq_op_t tq_op_i,

    // New head of a list of parked pulls
    input  logic  kick_valid_i,
    output logic  kick_ready_o,
    input  desc_t kick_desc_i,

    // Match words: the read, every write for forwarding, and the match's own
    output logic                        re_o,
    output logic   [            PW-1:0] raddr_o,
    input  logic   [$bits(dword_t)-1:0] rdata_i,
    input  logic                        wr_valid_i,
    input  logic   [            PW-1:0] wr_addr_i,
    input  dword_t                      wr_data_i,
    output logic                        we_o,
    output logic   [            PW-1:0] waddr_o,
    output dword_t                      wdata_o,

    // Jobs for response queuing, re-delivery and refusal
    output logic  qjob_valid_o,
    input  logic  qjob_ready_i,
    output rjob_t qjob_o,
    output logic  xjob_valid_o,
    input  logic  xjob_pop_i,
    output xjob_t xjob_o,
    output logic  njob_valid_o,
    input  logic  njob_pop_i,
    output njob_t njob_o,

    // Target timers moved to the wheel
    output logic     spill_valid_o,
    input  logic     spill_ready_i,
    output tmr_cmd_t spill_cmd_o,

    // Release of a TRSP_ACCEPT that matched nothing
    output logic     srel_valid_o,
    input  logic     srel_ready_i,
    output tgt_rel_t srel_o
);

  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CW = $clog2(JOB_DEPTH + 1);

  // ===========================================================================
  // Match stages
  // ===========================================================================

  // Spilled target timers
  typedef struct packed {
    desc_t desc;
    gen_t  gen;
    time_t deadline;
  } sjob_t;

  logic m0_take, m0_rsp, m0_exp, m0_tq, m0_kick, m_room, m_room_base, kick_room, tq_room_ok;
  logic [3:0] m0_grant;
  logic m1_valid_q, m1_rsp_q, m1_tq_q, m1_kick_q;
  tgt_rsp_t m1_ans_q;
  tmr_kind_e m1_kind_q;
  tq_op_t m1_tq_op_q;
  desc_t m1_desc_q;
  logic [JOB_CW-1:0] qjob_level, xjob_level, njob_level, srelq_level, sjob_level;

  // Room for whatever the stage in flight and this one may produce
  assign m_room_base = (32'(qjob_level) + 32'(m1_valid_q) < JOB_DEPTH) &&
                       (32'(njob_level) + 32'(m1_valid_q) < JOB_DEPTH) &&
                       (32'(srelq_level) + 32'(m1_valid_q) < JOB_DEPTH) &&
                       (32'(sjob_level) + 32'(m1_valid_q) < JOB_DEPTH);
  assign m_room = m_room_base && (32'(xjob_level) + 32'(m1_valid_q) < JOB_DEPTH);

  // The re-delivery engine's own job leaves its queue as its kick is taken,
  // so a kick needs no further room there. Without this, a full queue would
  // wait for the engine, and the engine for the kick.
  assign kick_room = m_room_base && (32'(xjob_level) + 32'(m1_valid_q) <= JOB_DEPTH);

  // A spill makes no re-delivery job, so it needs no room there either
  assign tq_room_ok = m_room_base && (tq_op_i.spill || m_room);

  // Answers, wheel expiries, timeout-queue heads and new list heads take
  // turns
  hrm_rr_arb #(
      .N(4)
  ) u_m0_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i({
        kick_valid_i && kick_room,
        tq_valid_i && tq_room_ok,
        {exp_valid_i, rsp_valid_i} & {2{m_room}}
      }),
      .advance_i(m0_take),
      .grant_o(m0_grant)
  );

  assign m0_rsp = m0_grant[0];
  assign m0_exp = m0_grant[1];
  assign m0_tq = m0_grant[2];
  assign m0_kick = m0_grant[3];
  assign m0_take = ready_i && (m0_grant != '0);
  assign rsp_ready_o = m0_take && m0_rsp;
  assign exp_ready_o = m0_take && m0_exp;
  assign tq_ready_o = m0_take && m0_tq;
  assign kick_ready_o = m0_take && m0_kick;
  assign re_o = m0_take;

  always_comb begin
    if (m0_rsp) begin
      raddr_o = PW'(rsp_i.handle.index);
    end else if (m0_exp) begin
      raddr_o = PW'(exp_i.index);
    end else if (m0_tq) begin
      raddr_o = PW'(tq_op_i.desc);
    end else begin
      raddr_o = PW'(kick_desc_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m1_valid_q <= 1'b0;
      m1_rsp_q   <= 1'b0;
      m1_tq_q    <= 1'b0;
      m1_kick_q  <= 1'b0;
    end else begin
      m1_valid_q <= m0_take;
      m1_rsp_q   <= m0_rsp;
      m1_tq_q    <= m0_tq;
      m1_kick_q  <= m0_kick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m0_take) begin
      m1_ans_q   <= rsp_i;
      m1_kind_q  <= exp_i.kind;
      m1_tq_op_q <= tq_op_i;
      m1_desc_q  <= desc_t'(raddr_o);
    end
  end

  // The write made in the cycle of the read is forwarded
  logic fw_q;
  logic [PW-1:0] fw_addr_q;
  dword_t fw_data_q, word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_q <= 1'b0;
    end else begin
      fw_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_addr_q <= wr_addr_i;
    fw_data_q <= wr_data_i;
  end

  assign word = (fw_q && (fw_addr_q == PW'(m1_desc_q))) ? fw_data_q : dword_t'(rdata_i);

  logic owner, at_ulp, tq_live, tmr_answer, m_qjob, m_xjob, m_njob, m_sjob, m_srel_in;
  rjob_t qjob_in;
  xjob_t xjob_in;
  njob_t njob_in;
  sjob_t sjob_in;

  assign owner = (word.conn == m1_ans_q.conn) && (m1_ans_q.handle.index == pull_index(
      m1_desc_q, word.rsn[HTAG_W-1:0]
  ));
  assign at_ulp = (word.st == DS_AT_ULP);
  assign tq_live = at_ulp && !word.spilled && (word.serial == m1_tq_op_q.serial);

  // Target timeout from the queue head, or from the wheel after a spill
  assign tmr_answer = m1_valid_q && !m1_rsp_q && !m1_kick_q &&
                      (m1_tq_q ? (tq_live && !m1_tq_op_q.spill) :
                                 ((m1_kind_q == TMR_TGT) && at_ulp && word.spilled));

  always_comb begin
    we_o           = 1'b0;
    waddr_o        = PW'(m1_desc_q);
    wdata_o        = word;
    m_qjob         = 1'b0;
    m_xjob         = 1'b0;
    m_njob         = 1'b0;
    m_sjob         = 1'b0;
    m_srel_in      = 1'b0;

    qjob_in        = '0;
    qjob_in.desc   = m1_desc_q;
    qjob_in.conn   = word.conn;
    qjob_in.tag    = word.rsn[HTAG_W-1:0];
    qjob_in.accept = m1_rsp_q && (m1_ans_q.status == TRSP_ACCEPT);
    qjob_in.cancel = m1_rsp_q && word.spilled;
    qjob_in.cie    = m1_rsp_q && (m1_ans_q.status != TRSP_ACCEPT);
    qjob_in.timer  = !m1_rsp_q;
    qjob_in.keep   = !m1_rsp_q && word.ordered;
    qjob_in.code   = m1_ans_q.code;
    qjob_in.addr   = m1_ans_q.addr;
    qjob_in.len    = m1_ans_q.len;

    xjob_in        = '{desc: m1_desc_q, word: word, pop: 1'b0};
    njob_in        = '{
        desc: m1_desc_q,
        word: word,
        delay_us: m1_rsp_q ? m1_ans_q.delay_us : '0,
        answered: 1'b0,
        timer: !m1_rsp_q
    };
    sjob_in        = '{desc: m1_desc_q, gen: word.gen, deadline: m1_tq_op_q.deadline};

    if (m1_valid_q) begin
      if (m1_rsp_q) begin
        // An answer must name the pull the descriptor holds now. A refusal
        // arms the re-delivery timer, which takes the place of a spilled
        // target timer.
        // A refused pull of an ordered connection joins the connection's
        // list of parked pulls, or stays at its head, and leaves it with
        // any other answer.
        if (at_ulp && owner) begin
          we_o            = 1'b1;
          wdata_o.spilled = 1'b0;
          wdata_o.due     = 1'b0;
          if (m1_ans_q.status == TRSP_RNR) begin
            wdata_o.st     = DS_PARKED;
            wdata_o.listed = word.ordered;
            m_njob         = 1'b1;
          end else begin
            wdata_o.st       = DS_NONE;
            wdata_o.listed   = 1'b0;
            m_qjob           = 1'b1;
            m_xjob           = word.listed;
            m_njob           = word.ordered;
            xjob_in.pop      = 1'b1;
            njob_in.answered = 1'b1;
          end
        end else begin
          m_srel_in = (m1_ans_q.status == TRSP_ACCEPT);
        end
      end else if (m1_tq_q) begin
        if (tq_live && m1_tq_op_q.spill) begin
          // Queue full: the wheel times this pull from here on
          we_o            = 1'b1;
          wdata_o.spilled = 1'b1;
          m_sjob          = 1'b1;
        end
      end else if (m1_kick_q) begin
        // New list head whose delay has already passed
        if ((word.st == DS_PARKED) && word.due) begin
          we_o       = 1'b1;
          wdata_o.st = DS_BUSY;
          m_xjob     = 1'b1;
        end
      end else if ((m1_kind_q == TMR_REDELIVER) && (word.st == DS_PARKED)) begin
        we_o       = 1'b1;
        wdata_o.st = DS_BUSY;
        m_xjob     = 1'b1;
      end
    end

    // No answer in time: an error response. An ordered pull stays parked
    // as an answered entry of its list, or joins the list, and holds its
    // descriptor until the expected RSN has passed it for good.
    if (tmr_answer) begin
      we_o             = 1'b1;
      wdata_o.st       = word.ordered ? DS_PARKED : DS_NONE;
      wdata_o.listed   = word.ordered;
      wdata_o.spilled  = 1'b0;
      wdata_o.due      = 1'b0;
      wdata_o.answered = word.ordered;
      m_qjob           = 1'b1;
      m_njob           = word.ordered;
      njob_in.answered = 1'b1;
    end
  end

  // ===========================================================================
  // Job queues
  // ===========================================================================

  logic qjob_in_ready;
  logic [$bits(rjob_t)-1:0] qjob_raw;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(rjob_t))
  ) u_qjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_qjob),
      .in_ready_o (qjob_in_ready),
      .in_data_i  (qjob_in),
      .out_valid_o(qjob_valid_o),
      .out_ready_i(qjob_ready_i),
      .out_data_o (qjob_raw),
      .count_o    (qjob_level)
  );

  assign qjob_o = rjob_t'(qjob_raw);

  logic xjob_in_ready;
  logic [$bits(xjob_t)-1:0] xjob_raw;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(xjob_t))
  ) u_xjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_xjob),
      .in_ready_o (xjob_in_ready),
      .in_data_i  (xjob_in),
      .out_valid_o(xjob_valid_o),
      .out_ready_i(xjob_pop_i),
      .out_data_o (xjob_raw),
      .count_o    (xjob_level)
  );

  assign xjob_o = xjob_t'(xjob_raw);

  logic njob_in_ready;
  logic [$bits(njob_t)-1:0] njob_raw;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(njob_t))
  ) u_njob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_njob),
      .in_ready_o (njob_in_ready),
      .in_data_i  (njob_in),
      .out_valid_o(njob_valid_o),
      .out_ready_i(njob_pop_i),
      .out_data_o (njob_raw),
      .count_o    (njob_level)
  );

  assign njob_o = njob_t'(njob_raw);

  logic sjob_valid, sjob_in_ready;
  logic [$bits(sjob_t)-1:0] sjob_raw;
  sjob_t sjob;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(sjob_t))
  ) u_sjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_sjob),
      .in_ready_o (sjob_in_ready),
      .in_data_i  (sjob_in),
      .out_valid_o(sjob_valid),
      .out_ready_i(spill_valid_o && spill_ready_i),
      .out_data_o (sjob_raw),
      .count_o    (sjob_level)
  );

  assign sjob = sjob_t'(sjob_raw);
  assign spill_valid_o = sjob_valid;
  assign spill_cmd_o = '{
          op: TMR_ARM,
          kind: TMR_TGT,
          index: CONN_W'(sjob.desc),
          gen: sjob.gen,
          expiry: sjob.deadline
      };

  logic srelq_in_ready;
  logic [$bits(tgt_rel_t)-1:0] m_srel_raw;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(tgt_rel_t))
  ) u_srelq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_srel_in),
      .in_ready_o (srelq_in_ready),
      .in_data_i  ({m1_ans_q.handle, m1_ans_q.conn}),
      .out_valid_o(srel_valid_o),
      .out_ready_i(srel_ready_i),
      .out_data_o (m_srel_raw),
      .count_o    (srelq_level)
  );

  assign srel_o = tgt_rel_t'(m_srel_raw);

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_qjob_room, m_qjob |-> qjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_xjob_room, m_xjob |-> xjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_njob_room, m_njob |-> njob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_sjob_room, m_sjob |-> sjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_kick_own_job, kick_valid_i |-> xjob_valid_o, clk_i, rst_ni)
  `HRM_ASSERT(a_srelq_room, m_srel_in |-> srelq_in_ready, clk_i, rst_ni)

endmodule
