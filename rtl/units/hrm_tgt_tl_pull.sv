// =============================================================================
// hrm_tgt_tl_pull.sv : target pull delivery, answers, timers and re-delivery
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_pull
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // A new pull request at the head of the class stream; ready when its
    // descriptor, timer and state are set up
    input  logic         dlv_valid_i,
    output logic         dlv_ready_o,
    input  rx_pkt_meta_t dlv_meta_i,

    // ULP answers to pulls
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tgt_rsp_t rsp_i,

    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic         st_wr_valid_o,
    input  logic         st_wr_ready_i,
    output desc_t        st_wr_desc_o,
    output desc_static_t st_wr_data_o,
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output ctx_op_e tctx_req_op_o,
    output conn_t   tctx_req_conn_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Receive context checks
    output logic     op_valid_o,
    input  logic     op_ready_i,
    output tctx_op_t op_o,
    input  logic     res_valid_i,
    input  logic     res_gen_ok_i,
    input  logic     res_stale_i,
    input  logic     res_go_i,

    // Pulls going out again
    output logic          rdlv_valid_o,
    input  logic          rdlv_ready_i,
    output tgt_req_meta_t rdlv_o,

    // A descriptor now carries a pull response
    output logic  rel_set_valid_o,
    input  logic  rel_set_ready_i,
    output desc_t rel_set_desc_o,
    output conn_t rel_set_conn_o,
    output htag_t rel_set_tag_o,

    // Target-class packets admitted and taken. A pull goes out again only
    // after every request admitted before its re-delivery was granted, and
    // the class stream holds the requests admitted later until it has.
    input  logic [7:0] admits_i,
    input  logic [7:0] taken_i,
    output logic       rdlv_hold_o,

    // Release of a stale TRSP_ACCEPT, presented at once
    output logic     srel_valid_o,
    input  logic     srel_ready_i,
    output tgt_rel_t srel_o,

    // Timer entries of an old generation that released their pull
    output logic [1:0] stale_o,

    output logic ready_o
);

  localparam int unsigned PW = $clog2(POOL);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_CW = $clog2(JOB_DEPTH + 1);
  localparam int unsigned DW_W = $bits(dword_t);

  time_t now;
  assign now = ts_i[TIME_W-1:0];

  // ===========================================================================
  // Match words, cleared after reset
  // ===========================================================================

  logic sweep_q;
  logic [PW-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == PW'(POOL - 1)) sweep_q <= 1'b0;
    end
  end

  assign ready_o = !sweep_q;

  // One write a cycle: the sweep, then the match stage, then the
  // re-delivery engine, then delivery. A write that puts a pull at the ULP
  // also pushes it onto the timeout queue and takes its serial.
  logic sr_re, sr_we;
  logic [PW-1:0] sr_raddr, sr_waddr;
  dword_t sr_wdata;
  logic [DW_W-1:0] sr_rdata;
  logic m_we, x_we, d_we, x_wgrant, d_wgrant, x_push;
  logic [PW-1:0] m_waddr, x_waddr, d_waddr;
  dword_t m_wdata, x_wdata, d_wdata;
  logic tq_room, tq_push;
  tser_t tq_serial;

  assign x_push   = x_we && (x_wdata.st == DS_AT_ULP);
  assign x_wgrant = !sweep_q && !m_we && x_we && (!x_push || tq_room);
  assign d_wgrant = !sweep_q && !m_we && !x_we && d_we && tq_room;
  assign sr_we    = sweep_q || m_we || x_wgrant || d_wgrant;
  assign tq_push  = (x_wgrant && x_push) || d_wgrant;

  always_comb begin
    sr_waddr = d_waddr;
    sr_wdata = d_wdata;
    if (sweep_q) begin
      sr_waddr = sweep_addr_q;
      sr_wdata = '0;
    end else if (m_we) begin
      sr_waddr = m_waddr;
      sr_wdata = m_wdata;
    end else if (x_we) begin
      sr_waddr = x_waddr;
      sr_wdata = x_wdata;
    end
    if (tq_push) begin
      sr_wdata.serial  = tq_serial;
      sr_wdata.spilled = 1'b0;
    end
  end

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(DW_W)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (sr_re),
      .raddr_i(sr_raddr),
      .rdata_o(sr_rdata),
      .we_i   (sr_we),
      .waddr_i(sr_waddr),
      .wdata_i(sr_wdata)
  );

  // ===========================================================================
  // Shared ports, the choice held while a request waits
  // ===========================================================================

  // Static writes: responses and deliveries take turns
  logic q_st_wr_valid, d_st_valid, st_wr_pick_q, st_wr_hold_q, st_wr_q_src, st_wr_turn_q;
  desc_t q_st_wr_desc;
  desc_static_t q_st_wr_data, d_st_data;
  desc_t d_st_desc;

  assign st_wr_q_src = st_wr_hold_q ? st_wr_pick_q :
                            (q_st_wr_valid && (!d_st_valid || st_wr_turn_q));
  assign st_wr_valid_o = st_wr_q_src ? q_st_wr_valid : d_st_valid;
  assign st_wr_desc_o = st_wr_q_src ? q_st_wr_desc : d_st_desc;
  assign st_wr_data_o = st_wr_q_src ? q_st_wr_data : d_st_data;

  // Static reads: responses, then the re-delivery engine
  logic q_st_rd_valid, x_st_rd_valid, st_rd_pick_q, st_rd_hold_q, st_rd_q_src;
  desc_t q_st_rd_desc, x_st_rd_desc;

  assign st_rd_q_src   = st_rd_hold_q ? st_rd_pick_q : q_st_rd_valid;
  assign st_rd_valid_o = st_rd_q_src ? q_st_rd_valid : x_st_rd_valid;
  assign st_rd_desc_o  = st_rd_q_src ? q_st_rd_desc : x_st_rd_desc;

  // Timer commands: re-delivery engine, refusals, then response cancels
  // and spilled target timers in turn
  logic x_tmr_valid, q_tmr_valid, s_tmr_valid, n_tmr_valid;
  tmr_cmd_t x_tmr_cmd, q_tmr_cmd, s_tmr_cmd, n_tmr_cmd;
  logic [3:0] tmr_req, tmr_pick, tmr_pick_q;
  logic tmr_hold_q, tmr_turn_q;

  assign tmr_req = {n_tmr_valid, s_tmr_valid, q_tmr_valid, x_tmr_valid};

  always_comb begin
    tmr_pick = tmr_hold_q ? tmr_pick_q : 4'b0000;
    if (!tmr_hold_q) begin
      if (tmr_req[0]) tmr_pick = 4'b0001;
      else if (tmr_req[3]) tmr_pick = 4'b1000;
      else if (tmr_req[1] && (!tmr_req[2] || tmr_turn_q)) tmr_pick = 4'b0010;
      else if (tmr_req[2]) tmr_pick = 4'b0100;
    end
  end

  assign tmr_valid_o = |(tmr_pick & tmr_req);

  always_comb begin
    unique case (1'b1)
      tmr_pick[0]: tmr_cmd_o = x_tmr_cmd;
      tmr_pick[1]: tmr_cmd_o = q_tmr_cmd;
      tmr_pick[3]: tmr_cmd_o = n_tmr_cmd;
      default:     tmr_cmd_o = s_tmr_cmd;
    endcase
  end

  // Receive context checks: re-delivery engine, then refusals. Results come
  // back in issue order, and only the engine waits for them.
  logic x_op_valid, n_op_valid, op_pick_q, op_hold_q, op_x_src;
  tctx_op_t x_op, n_op;

  assign op_x_src   = op_hold_q ? op_pick_q : x_op_valid;
  assign op_valid_o = op_x_src ? x_op_valid : n_op_valid;
  assign op_o       = op_x_src ? x_op : n_op;

  logic reso_valid, reso_in_ready, reso_engine;
  logic [$clog2(8+1)-1:0] unused_reso_level;

  hrm_fifo #(
      .DEPTH(8),
      .WIDTH(1)
  ) u_res_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_valid_o && op_ready_i),
      .in_ready_o (reso_in_ready),
      .in_data_i  (op_x_src),
      .out_valid_o(reso_valid),
      .out_ready_i(res_valid_i),
      .out_data_o (reso_engine),
      .count_o    (unused_reso_level)
  );

  // References: responses, then the re-delivery engine
  logic q_ref_valid, x_ref_valid, ref_pick_q, ref_hold_q, ref_q_src;
  ref_msg_t q_ref, x_ref;

  assign ref_q_src   = ref_hold_q ? ref_pick_q : q_ref_valid;
  assign ref_valid_o = ref_q_src ? q_ref_valid : x_ref_valid;
  assign ref_o       = ref_q_src ? q_ref : x_ref;

  // Stale releases: answers that matched nothing, then torn-down responses
  logic m_srel_valid, q_srel_valid, srel_pick_q, srel_hold_q, srel_m_src;
  tgt_rel_t m_srel, q_srel;

  assign srel_m_src   = srel_hold_q ? srel_pick_q : m_srel_valid;
  assign srel_valid_o = srel_m_src ? m_srel_valid : q_srel_valid;
  assign srel_o       = srel_m_src ? m_srel : q_srel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_wr_hold_q <= 1'b0;
      st_wr_pick_q <= 1'b0;
      st_wr_turn_q <= 1'b0;
      tmr_turn_q   <= 1'b0;
      st_rd_hold_q <= 1'b0;
      st_rd_pick_q <= 1'b0;
      tmr_hold_q   <= 1'b0;
      tmr_pick_q   <= '0;
      op_hold_q    <= 1'b0;
      op_pick_q    <= 1'b0;
      ref_hold_q   <= 1'b0;
      ref_pick_q   <= 1'b0;
      srel_hold_q  <= 1'b0;
      srel_pick_q  <= 1'b0;
    end else begin
      st_wr_hold_q <= st_wr_valid_o && !st_wr_ready_i;
      st_wr_pick_q <= st_wr_q_src;
      if (st_wr_valid_o && st_wr_ready_i) st_wr_turn_q <= !st_wr_q_src;
      if (tmr_valid_o && tmr_ready_i && (tmr_pick[1] || tmr_pick[2])) tmr_turn_q <= tmr_pick[2];
      st_rd_hold_q <= st_rd_valid_o && !st_rd_ready_i;
      st_rd_pick_q <= st_rd_q_src;
      tmr_hold_q   <= tmr_valid_o && !tmr_ready_i;
      tmr_pick_q   <= tmr_pick;
      op_hold_q    <= op_valid_o && !op_ready_i;
      op_pick_q    <= op_x_src;
      ref_hold_q   <= ref_valid_o && !ref_ready_i;
      ref_pick_q   <= ref_q_src;
      srel_hold_q  <= srel_valid_o && !srel_ready_i;
      srel_pick_q  <= srel_m_src;
    end
  end

  // Static responses return in read order to the unit that asked
  logic rdo_valid, rdo_in_ready, rdo_engine;
  logic [$clog2(8+1)-1:0] unused_rdo_level;

  hrm_fifo #(
      .DEPTH(8),
      .WIDTH(1)
  ) u_rd_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_rd_valid_o && st_rd_ready_i),
      .in_ready_o (rdo_in_ready),
      .in_data_i  (!st_rd_q_src),
      .out_valid_o(rdo_valid),
      .out_ready_i(st_rsp_valid_i),
      .out_data_o (rdo_engine),
      .count_o    (unused_rdo_level)
  );

  // ===========================================================================
  // Delivery: static image, and the match word with its timeout entry
  // ===========================================================================

  logic d_st_done_q, d_sr_done_q, d_st_ok, d_sr_ok;

  always_comb begin
    d_st_data             = '0;
    d_st_data.kind        = DK_PULL_DATA;
    d_st_data.conn        = dlv_meta_i.conn;
    d_st_data.gen         = dlv_meta_i.gen;
    d_st_data.ordered     = dlv_meta_i.ordered;
    d_st_data.rsn         = dlv_meta_i.rsn;
    d_st_data.ulp_hdr     = dlv_meta_i.ulp_hdr;
    d_st_data.pull_len    = dlv_meta_i.len;
    d_st_data.peer_handle = dlv_meta_i.handle;
  end

  assign d_st_desc = dlv_meta_i.desc;
  assign d_st_valid = dlv_valid_i && ready_o && !d_st_done_q;
  assign d_we = dlv_valid_i && ready_o && !d_sr_done_q;
  assign d_waddr = PW'(dlv_meta_i.desc);
  assign d_wdata = '{
          st: DS_AT_ULP,
          ordered: dlv_meta_i.ordered,
          conn: dlv_meta_i.conn,
          gen: dlv_meta_i.gen,
          rsn: dlv_meta_i.rsn,
          serial: '0,
          spilled: 1'b0,
          listed: 1'b0,
          due: 1'b0
      };

  assign d_st_ok = d_st_done_q || (!st_wr_q_src && st_wr_ready_i);
  assign d_sr_ok = d_sr_done_q || d_wgrant;
  assign dlv_ready_o = dlv_valid_i && ready_o && d_st_ok && d_sr_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_st_done_q <= 1'b0;
      d_sr_done_q <= 1'b0;
    end else if (dlv_ready_o) begin
      d_st_done_q <= 1'b0;
      d_sr_done_q <= 1'b0;
    end else begin
      if (d_st_valid && d_st_ok) d_st_done_q <= 1'b1;
      if (d_we && d_wgrant) d_sr_done_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Target timers: a queue in delivery order, the wheel only for spills
  // ===========================================================================

  logic tq_valid, tq_ready;
  tq_op_t tq_op;

  hrm_tgt_tl_tmo #(
      .POOL(POOL)
  ) u_tmo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .now_i      (now),
      .wr_valid_i (sr_we),
      .wr_addr_i  (sr_waddr),
      .wr_data_i  (sr_wdata),
      .room_o     (tq_room),
      .serial_o   (tq_serial),
      .push_i     (tq_push),
      .push_desc_i(sr_waddr),
      .op_valid_o (tq_valid),
      .op_ready_i (tq_ready),
      .op_o       (tq_op)
  );

  // ===========================================================================
  // Match: ULP answers and timer expiries against the descriptor's state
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
  logic kick_valid, kick_ready;
  desc_t kick_desc;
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
  assign tq_room_ok = m_room_base && (tq_op.spill || m_room);

  // Answers, wheel expiries, timeout-queue heads and new list heads take
  // turns
  hrm_rr_arb #(
      .N(4)
  ) u_m0_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i({
        kick_valid && kick_room, tq_valid && tq_room_ok, {exp_valid_i, rsp_valid_i} & {2{m_room}}
      }),
      .advance_i(m0_take),
      .grant_o(m0_grant)
  );

  assign m0_rsp = m0_grant[0];
  assign m0_exp = m0_grant[1];
  assign m0_tq = m0_grant[2];
  assign m0_kick = m0_grant[3];
  assign m0_take = ready_o && (m0_grant != '0);
  assign rsp_ready_o = m0_take && m0_rsp;
  assign exp_ready_o = m0_take && m0_exp;
  assign tq_ready = m0_take && m0_tq;
  assign kick_ready = m0_take && m0_kick;
  assign sr_re = m0_take;

  always_comb begin
    if (m0_rsp) begin
      sr_raddr = PW'(rsp_i.handle.index);
    end else if (m0_exp) begin
      sr_raddr = PW'(exp_i.index);
    end else if (m0_tq) begin
      sr_raddr = PW'(tq_op.desc);
    end else begin
      sr_raddr = PW'(kick_desc);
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
      m1_tq_op_q <= tq_op;
      m1_desc_q  <= desc_t'(sr_raddr);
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
      fw_q <= sr_we;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_addr_q <= sr_waddr;
    fw_data_q <= sr_wdata;
  end

  assign word = (fw_q && (fw_addr_q == PW'(m1_desc_q))) ? fw_data_q : dword_t'(sr_rdata);

  logic owner, at_ulp, tq_live, m_qjob, m_xjob, m_njob, m_sjob, m_srel_in;
  rjob_t qjob_in;
  xjob_t xjob_in;
  njob_t njob_in;
  sjob_t sjob_in;

  assign owner = (word.conn == m1_ans_q.conn) && (m1_ans_q.handle.index == pull_index(
      m1_desc_q, word.rsn[HTAG_W-1:0]
  ));
  assign at_ulp = (word.st == DS_AT_ULP);
  assign tq_live = at_ulp && !word.spilled && (word.serial == m1_tq_op_q.serial);

  always_comb begin
    m_we           = 1'b0;
    m_waddr        = PW'(m1_desc_q);
    m_wdata        = word;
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
    qjob_in.code   = m1_ans_q.code;
    qjob_in.addr   = m1_ans_q.addr;
    qjob_in.len    = m1_ans_q.len;

    xjob_in        = '{desc: m1_desc_q, word: word, pop: 1'b0};
    njob_in        = '{desc: m1_desc_q, word: word, delay_us: m1_ans_q.delay_us};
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
          m_we            = 1'b1;
          m_wdata.spilled = 1'b0;
          m_wdata.due     = 1'b0;
          if (m1_ans_q.status == TRSP_RNR) begin
            m_wdata.st     = DS_PARKED;
            m_wdata.listed = word.ordered;
            m_njob         = 1'b1;
          end else begin
            m_wdata.st     = DS_NONE;
            m_wdata.listed = 1'b0;
            m_qjob         = 1'b1;
            m_xjob         = word.listed;
            xjob_in.pop    = 1'b1;
          end
        end else begin
          m_srel_in = (m1_ans_q.status == TRSP_ACCEPT);
        end
      end else if (m1_tq_q) begin
        if (tq_live && m1_tq_op_q.spill) begin
          // Queue full: the wheel times this pull from here on
          m_we            = 1'b1;
          m_wdata.spilled = 1'b1;
          m_sjob          = 1'b1;
        end else if (tq_live) begin
          // No answer in time: an error response
          m_we           = 1'b1;
          m_wdata.st     = DS_NONE;
          m_wdata.listed = 1'b0;
          m_qjob         = 1'b1;
          m_xjob         = word.listed;
          xjob_in.pop    = 1'b1;
        end
      end else if (m1_kick_q) begin
        // New list head whose delay has already passed
        if ((word.st == DS_PARKED) && word.due) begin
          m_we       = 1'b1;
          m_wdata.st = DS_BUSY;
          m_xjob     = 1'b1;
        end
      end else if ((m1_kind_q == TMR_TGT) && at_ulp && word.spilled) begin
        m_we            = 1'b1;
        m_wdata.st      = DS_NONE;
        m_wdata.spilled = 1'b0;
        m_wdata.listed  = 1'b0;
        m_qjob          = 1'b1;
        m_xjob          = word.listed;
        xjob_in.pop     = 1'b1;
      end else if ((m1_kind_q == TMR_REDELIVER) && (word.st == DS_PARKED)) begin
        m_we       = 1'b1;
        m_wdata.st = DS_BUSY;
        m_xjob     = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Job queues
  // ===========================================================================

  logic qjob_valid, qjob_ready, qjob_in_ready;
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
      .out_valid_o(qjob_valid),
      .out_ready_i(qjob_ready),
      .out_data_o (qjob_raw),
      .count_o    (qjob_level)
  );

  logic xjob_valid, xjob_pop, xjob_in_ready, x_done;
  logic [$bits(xjob_t)-1:0] xjob_raw;
  xjob_t xjob;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(xjob_t))
  ) u_xjob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_xjob),
      .in_ready_o (xjob_in_ready),
      .in_data_i  (xjob_in),
      .out_valid_o(xjob_valid),
      .out_ready_i(xjob_pop),
      .out_data_o (xjob_raw),
      .count_o    (xjob_level)
  );

  assign xjob = xjob_t'(xjob_raw);

  logic njob_valid, njob_pop, njob_in_ready;
  logic [$bits(njob_t)-1:0] njob_raw;
  njob_t njob;

  hrm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(njob_t))
  ) u_njob (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (m_njob),
      .in_ready_o (njob_in_ready),
      .in_data_i  (njob_in),
      .out_valid_o(njob_valid),
      .out_ready_i(njob_pop),
      .out_data_o (njob_raw),
      .count_o    (njob_level)
  );

  assign njob = njob_t'(njob_raw);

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
      .out_ready_i(s_tmr_valid && tmr_pick[2] && tmr_ready_i),
      .out_data_o (sjob_raw),
      .count_o    (sjob_level)
  );

  assign sjob = sjob_t'(sjob_raw);
  assign s_tmr_valid = sjob_valid;
  assign s_tmr_cmd = '{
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
      .out_valid_o(m_srel_valid),
      .out_ready_i(srel_m_src && srel_ready_i),
      .out_data_o (m_srel_raw),
      .count_o    (srelq_level)
  );

  assign m_srel = tgt_rel_t'(m_srel_raw);

  // ===========================================================================
  // Response queuing
  // ===========================================================================

  logic  q_lock_valid;
  conn_t q_lock_conn;

  hrm_tgt_tl_rspq u_rspq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (qjob_valid),
      .job_ready_o     (qjob_ready),
      .job_i           (rjob_t'(qjob_raw)),
      .st_rd_valid_o   (q_st_rd_valid),
      .st_rd_ready_i   (st_rd_q_src && st_rd_ready_i),
      .st_rd_desc_o    (q_st_rd_desc),
      .st_rsp_valid_i  (st_rsp_valid_i && !rdo_engine),
      .st_rsp_data_i   (st_rsp_data_i),
      .st_wr_valid_o   (q_st_wr_valid),
      .st_wr_ready_i   (st_wr_q_src && st_wr_ready_i),
      .st_wr_desc_o    (q_st_wr_desc),
      .st_wr_data_o    (q_st_wr_data),
      .lk_wr_valid_o   (lk_wr_valid_o),
      .lk_wr_ready_i   (lk_wr_ready_i),
      .lk_wr_desc_o    (lk_wr_desc_o),
      .lk_wr_next_o    (lk_wr_next_o),
      .tctx_req_valid_o(q_lock_valid),
      .tctx_req_ready_i(tctx_req_ready_i),
      .tctx_req_conn_o (q_lock_conn),
      .tctx_rsp_valid_i(tctx_rsp_valid_i),
      .tctx_rsp_data_i (tctx_rsp_data_i),
      .tctx_wr_valid_o (tctx_wr_valid_o),
      .tctx_wr_conn_o  (tctx_wr_conn_o),
      .tctx_wr_data_o  (tctx_wr_data_o),
      .wake_valid_o    (wake_valid_o),
      .wake_ready_i    (wake_ready_i),
      .wake_conn_o     (wake_conn_o),
      .tmr_valid_o     (q_tmr_valid),
      .tmr_ready_i     (tmr_pick[1] && tmr_ready_i),
      .tmr_cmd_o       (q_tmr_cmd),
      .rel_set_valid_o (rel_set_valid_o),
      .rel_set_ready_i (rel_set_ready_i),
      .rel_set_desc_o  (rel_set_desc_o),
      .rel_set_conn_o  (rel_set_conn_o),
      .rel_set_tag_o   (rel_set_tag_o),
      .srel_valid_o    (q_srel_valid),
      .srel_ready_i    (!srel_m_src && srel_ready_i),
      .srel_o          (q_srel),
      .ref_valid_o     (q_ref_valid),
      .ref_ready_i     (ref_q_src && ref_ready_i),
      .ref_o           (q_ref),
      .stale_o         (stale_o[0])
  );

  assign tctx_req_valid_o = q_lock_valid;
  assign tctx_req_op_o    = CTX_LOCK;
  assign tctx_req_conn_o  = q_lock_conn;

  // ===========================================================================
  // Refusals: re-delivery timer, RNR rewind and the lists of parked pulls
  // ===========================================================================

  logic pl_valid, pl_pop, pl_done, pl_head, pl_orphan, pl_next_valid;
  conn_t pl_conn;
  gen_t  pl_gen;
  desc_t pl_desc, pl_next;

  hrm_tgt_tl_refuse #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_refuse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .now_i           (now),
      .job_valid_i     (njob_valid),
      .job_pop_o       (njob_pop),
      .job_i           (njob),
      .tmr_valid_o     (n_tmr_valid),
      .tmr_grant_i     (tmr_pick[3] && tmr_ready_i),
      .tmr_cmd_o       (n_tmr_cmd),
      .op_valid_o      (n_op_valid),
      .op_grant_i      (!op_x_src && op_ready_i),
      .op_o            (n_op),
      .eng_valid_i     (pl_valid),
      .eng_pop_i       (pl_pop),
      .eng_done_o      (pl_done),
      .eng_conn_i      (pl_conn),
      .eng_gen_i       (pl_gen),
      .eng_desc_i      (pl_desc),
      .eng_head_o      (pl_head),
      .eng_orphan_o    (pl_orphan),
      .eng_next_valid_o(pl_next_valid),
      .eng_next_o      (pl_next)
  );

  // ===========================================================================
  // Re-delivery engine
  // ===========================================================================

  hrm_tgt_tl_redlv #(
      .POOL(POOL)
  ) u_redlv (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .now_i          (now),
      .job_valid_i    (xjob_valid),
      .job_done_o     (x_done),
      .job_i          (xjob),
      .st_rd_valid_o  (x_st_rd_valid),
      .st_rd_grant_i  (!st_rd_q_src && st_rd_ready_i),
      .st_rd_desc_o   (x_st_rd_desc),
      .st_rsp_valid_i (st_rsp_valid_i && rdo_engine),
      .st_rsp_data_i  (st_rsp_data_i),
      .op_valid_o     (x_op_valid),
      .op_grant_i     (op_x_src && op_ready_i),
      .op_o           (x_op),
      .res_valid_i    (res_valid_i && reso_engine),
      .res_gen_ok_i   (res_gen_ok_i),
      .res_stale_i    (res_stale_i),
      .res_go_i       (res_go_i),
      .sr_we_o        (x_we),
      .sr_grant_i     (x_wgrant),
      .sr_waddr_o     (x_waddr),
      .sr_wdata_o     (x_wdata),
      .tmr_valid_o    (x_tmr_valid),
      .tmr_grant_i    (tmr_pick[0] && tmr_ready_i),
      .tmr_cmd_o      (x_tmr_cmd),
      .ref_valid_o    (x_ref_valid),
      .ref_grant_i    (!ref_q_src && ref_ready_i),
      .ref_o          (x_ref),
      .pl_valid_o     (pl_valid),
      .pl_pop_o       (pl_pop),
      .pl_done_i      (pl_done),
      .pl_conn_o      (pl_conn),
      .pl_gen_o       (pl_gen),
      .pl_desc_o      (pl_desc),
      .pl_head_i      (pl_head),
      .pl_orphan_i    (pl_orphan),
      .pl_next_valid_i(pl_next_valid),
      .pl_next_i      (pl_next),
      .kick_valid_o   (kick_valid),
      .kick_ready_i   (kick_ready),
      .kick_desc_o    (kick_desc),
      .admits_i       (admits_i),
      .taken_i        (taken_i),
      .hold_o         (rdlv_hold_o),
      .rdlv_valid_o   (rdlv_valid_o),
      .rdlv_ready_i   (rdlv_ready_i),
      .rdlv_o         (rdlv_o),
      .stale_o        (stale_o[1])
  );

  assign xjob_pop = x_done;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_st_wr, st_wr_valid_o, st_wr_ready_i, {st_wr_desc_o, st_wr_data_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o.index, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_srel, srel_valid_o, srel_ready_i, srel_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rdo_room, (st_rd_valid_o && st_rd_ready_i) |-> rdo_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, st_rsp_valid_i |-> rdo_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_qjob_room, m_qjob |-> qjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_xjob_room, m_xjob |-> xjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_njob_room, m_njob |-> njob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_sjob_room, m_sjob |-> sjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_kick_own_job, kick_valid |-> xjob_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_tq_push_write, tq_push |-> (sr_we && (sr_wdata.st == DS_AT_ULP)), clk_i, rst_ni)
  `HRM_ASSERT(a_res_order_room, (op_valid_o && op_ready_i) |-> reso_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_res_expected, res_valid_i |-> reso_valid, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_op, op_valid_o, op_ready_i, op_o, clk_i, rst_ni)
  `HRM_ASSERT(a_srelq_room, m_srel_in |-> srelq_in_ready, clk_i, rst_ni)

endmodule
