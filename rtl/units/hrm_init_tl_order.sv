// =============================================================================
// hrm_init_tl_order.sv : completion records and RSN-order release
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_order
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned POOL     = 1024,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned DIW      = $clog2(POOL)
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic sweep_done_o,

    // New transaction, in RSN order per connection
    input  logic           app_valid_i,
    output logic           app_ready_o,
    input  logic [DIW-1:0] app_desc_i,
    input  logic [CIW-1:0] app_conn_i,
    input  logic           app_ordered_i,
    input  logic           app_pull_i,
    input  tag_t           app_tag_i,
    input  len_t           app_len_i,

    // Completion events from the acknowledgment processor
    input  logic     evt_valid_i,
    output logic     evt_ready_o,
    input  cpl_evt_t evt_i,

    // Transaction timeouts
    input  logic           tmo_valid_i,
    output logic           tmo_ready_o,
    input  logic [DIW-1:0] tmo_desc_i,

    // Pulls that timed out, for a fill of their PULL_REQ
    output logic           rpt_valid_o,
    input  logic           rpt_ready_i,
    output logic [DIW-1:0] rpt_desc_o,
    output logic [CIW-1:0] rpt_conn_o,

    // Pull data: claim the descriptor, then finish after the payload
    input  logic                  pd_valid_i,
    output logic                  pd_ready_o,
    input  logic                  pd_finish_i,
    input  logic        [DIW-1:0] pd_desc_i,
    input  logic        [CIW-1:0] pd_conn_i,
    input  cpl_status_e           pd_status_i,
    input  logic        [    7:0] pd_code_i,
    input  len_t                  pd_len_i,
    output logic                  claim_done_o,
    output logic                  claim_won_o,

    // Refused requests, completed at once
    input  logic     bad_valid_i,
    output logic     bad_ready_o,
    input  ini_cpl_t bad_i,

    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output ini_cpl_t cpl_o,

    // REF_TXN drops as the ULP takes records
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    // Teardown: every open transaction of the connection completes
    input  logic           td_valid_i,
    input  logic [CIW-1:0] td_conn_i,
    output logic           td_done_o,

    // A pull timeout that found no open pull
    output logic stale_tmo_o
);

  localparam int unsigned INJ_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned RPT_DEPTH = 4;

  typedef enum logic [3:0] {
    OP_APPEND,
    OP_COMPLETE,
    OP_TIMEOUT,
    OP_CLAIM,
    OP_FINISH,
    OP_DRAIN,
    OP_TD_START,
    OP_TD_STEP,
    OP_EMIT
  } op_kind_e;

  typedef struct packed {
    op_kind_e       kind;
    logic [DIW-1:0] desc;
    logic [CIW-1:0] conn;
    cpl_status_e    status;
    logic [7:0]     code;
    len_t           len;
    tag_t           tag;
    logic           ordered;
    logic           is_pull;
  } op_t;

  // Per-descriptor record
  typedef struct packed {
    logic           completed;  // first completion taken
    logic           ready;      // record may leave
    logic           ordered;
    logic           is_pull;
    logic [CIW-1:0] conn;
    tag_t           tag;
    len_t           len;
    cpl_status_e    status;
    logic [7:0]     code;
  } rec_t;

  // Open transactions of a connection, oldest RSN at the head, doubly
  // linked so that an unordered record leaves from any place
  typedef struct packed {
    logic           valid;
    logic [DIW-1:0] head;
    logic [DIW-1:0] tail;
  } olist_t;

  localparam int unsigned REC_W = $bits(rec_t);
  localparam int unsigned HELD_W = $clog2(POOL + 1);
  localparam int unsigned OL_W = $bits(olist_t);
  localparam int unsigned OP_W = $bits(op_t);

  // Record of no open transaction, written by the init sweep
  localparam rec_t REC_CLOSED = '{
      completed: 1'b1,
      ready: 1'b1,
      ordered: 1'b0,
      is_pull: 1'b0,
      conn: '0,
      tag: '0,
      len: '0,
      status: CPL_OK,
      code: '0
  };

  // ===========================================================================
  // Init sweep of the open lists and the records
  // ===========================================================================

  // Every record is written closed, so that a claim, completion or timeout
  // for a transaction lost by a reset finds nothing open. RAM contents left
  // from before the reset would otherwise still name an open pull.
  localparam int unsigned SWEEP_N = (NUM_CONN > POOL) ? NUM_CONN : POOL;
  localparam int unsigned SWW = $clog2(SWEEP_N);

  logic           sweep_q;
  logic [SWW-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == SWW'(SWEEP_N - 1)) sweep_q <= 1'b0;
    end
  end

  assign sweep_done_o = !sweep_q;

  // ===========================================================================
  // Input selection: drains first, then the backlog, then round robin
  // ===========================================================================

  logic s1_valid_q, s2_valid_q;
  op_t s1_q, s2_q;
  logic inj_in_valid, inj_in_ready, inj_out_valid, inj_take;
  op_t                            inj_in;
  logic [               OP_W-1:0] inj_out;
  logic [$clog2(INJ_DEPTH+1)-1:0] inj_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] cplq_count;
  logic [$clog2(RPT_DEPTH+1)-1:0] rptq_count;
  logic                           rpt_room;
  logic [3:0] ext_req, ext_grant;
  logic ext_take, room_ext;
  logic [2:0] in_flight;
  op_t ext_op, new_op, bl_op;

  assign in_flight = 3'(s1_valid_q) + 3'(s2_valid_q);

  // Every op in flight may inject one drain. A released record that finds
  // the output queue full waits in the backlog, so no input waits for the
  // ULP.
  assign room_ext  = (3'(inj_count) + in_flight < 3'(INJ_DEPTH)) && !inj_out_valid;

  // A timeout is taken only with room for its report
  assign rpt_room  = (3'(rptq_count) + in_flight < 3'(RPT_DEPTH));
  assign ext_req   = {pd_valid_i, tmo_valid_i && rpt_room, evt_valid_i, app_valid_i};

  hrm_rr_arb #(
      .N(4)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (ext_req),
      .advance_i(ext_take),
      .grant_o  (ext_grant)
  );

  // A teardown holds off every input until the pipeline is empty, then
  // walks the connection's list alone
  logic td_pend_q, td_run_q, td_start, td_end;
  logic [CIW-1:0] td_conn_q;
  logic pipe_empty;

  assign pipe_empty = !s1_valid_q && !s2_valid_q && (inj_count == '0) && !inj_out_valid;
  assign td_start   = td_pend_q && !td_run_q && !sweep_q && pipe_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_pend_q <= 1'b0;
      td_run_q  <= 1'b0;
      td_conn_q <= '0;
    end else begin
      if (td_valid_i) begin
        td_pend_q <= 1'b1;
        td_conn_q <= td_conn_i;
      end
      if (td_start) td_run_q <= 1'b1;
      if (td_end) begin
        td_pend_q <= 1'b0;
        td_run_q  <= 1'b0;
      end
    end
  end

  // No backlog record enters while a teardown waits for an empty pipeline
  logic bl_issue_en, bl_issue, bl_pop;
  logic [DIW-1:0] bl_desc;

  assign bl_pop = s2_valid_q && (s2_q.kind == OP_EMIT);
  assign bl_issue_en = !(s1_valid_q && (s1_q.kind == OP_EMIT)) && !inj_out_valid && !sweep_q &&
                       (td_run_q || !td_pend_q);

  always_comb begin
    bl_op      = '0;
    bl_op.kind = OP_EMIT;
    bl_op.desc = bl_desc;
  end

  assign inj_take = inj_out_valid;
  assign ext_take = !sweep_q && !td_pend_q && room_ext && !bl_issue && (ext_req != '0);

  assign app_ready_o = ext_take && ext_grant[0];
  assign evt_ready_o = ext_take && ext_grant[1];
  assign tmo_ready_o = ext_take && ext_grant[2];
  assign pd_ready_o = ext_take && ext_grant[3];

  always_comb begin
    ext_op = '0;
    if (td_pend_q) begin
      ext_op.kind = OP_TD_START;
      ext_op.conn = td_conn_q;
    end else if (ext_grant[0]) begin
      ext_op.kind    = OP_APPEND;
      ext_op.desc    = app_desc_i;
      ext_op.conn    = app_conn_i;
      ext_op.ordered = app_ordered_i;
      ext_op.is_pull = app_pull_i;
      ext_op.tag     = app_tag_i;
      ext_op.len     = app_len_i;
      ext_op.status  = CPL_OK;
    end else if (ext_grant[1]) begin
      ext_op.kind   = OP_COMPLETE;
      ext_op.desc   = evt_i.desc[DIW-1:0];
      ext_op.conn   = evt_i.conn[CIW-1:0];
      ext_op.status = evt_i.status;
      ext_op.code   = evt_i.code;
    end else if (ext_grant[2]) begin
      ext_op.kind   = OP_TIMEOUT;
      ext_op.desc   = tmo_desc_i;
      ext_op.status = CPL_TIMEOUT;
    end else begin
      ext_op.kind   = pd_finish_i ? OP_FINISH : OP_CLAIM;
      ext_op.desc   = pd_desc_i;
      ext_op.conn   = pd_conn_i;
      ext_op.status = pd_status_i;
      ext_op.code   = pd_code_i;
      ext_op.len    = pd_len_i;
    end
  end

  assign new_op = inj_take ? op_t'(inj_out) : (bl_issue ? bl_op : ext_op);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= inj_take || bl_issue || ext_take || td_start;
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s1_q <= new_op;
    s2_q <= s1_q;
  end

  // ===========================================================================
  // RAMs, read in stage 1 and written in stage 2
  // ===========================================================================

  logic rec_we, ol_we, cl_we, pl_we;
  logic [DIW-1:0] rec_waddr, cl_waddr, cl_wdata, pl_waddr, pl_wdata, nx, pv;
  logic   [  CIW-1:0] ol_waddr;
  rec_t               rec_wdata;
  rec_t               rec;
  olist_t             ol_wdata;
  olist_t             ol;
  logic   [REC_W-1:0] rec_rd;
  logic   [ OL_W-1:0] ol_rd;

  hrm_init_tl_lists #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .REC_W   (REC_W),
      .OL_W    (OL_W),
      .REC_INIT(REC_CLOSED)
  ) u_lists (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sweep_i     (sweep_q),
      .sweep_addr_i(sweep_addr_q),
      .re_i        (s1_valid_q),
      .s1_desc_i   (s1_q.desc),
      .s1_conn_i   (s1_q.conn),
      .rec_we_i    (rec_we),
      .rec_waddr_i (rec_waddr),
      .rec_wdata_i (rec_wdata),
      .ol_we_i     (ol_we),
      .ol_waddr_i  (ol_waddr),
      .ol_wdata_i  (ol_wdata),
      .cl_we_i     (cl_we),
      .cl_waddr_i  (cl_waddr),
      .cl_wdata_i  (cl_wdata),
      .pl_we_i     (pl_we),
      .pl_waddr_i  (pl_waddr),
      .pl_wdata_i  (pl_wdata),
      .s2_desc_i   (s2_q.desc),
      .s2_conn_i   (s2_q.conn),
      .rec_o       (rec_rd),
      .ol_o        (ol_rd),
      .next_o      (nx),
      .prev_o      (pv)
  );

  assign rec = rec_t'(rec_rd);
  assign ol  = olist_t'(ol_rd);

  // ===========================================================================
  // Stage 2
  // ===========================================================================

  // A record leaves its list when it is emitted: at the head of an ordered
  // list, from any place of an unordered one. A teardown step stands in
  // for the drain of the next record.
  logic first, at_head, emit, unlink, inject, step, closing;
  rec_t out_rec;
  logic conn_match;

  assign conn_match = (rec.conn == s2_q.conn);
  assign at_head    = ol.valid && (ol.head == s2_q.desc);

  always_comb begin
    rec_we    = 1'b0;
    rec_waddr = s2_q.desc;
    rec_wdata = rec;
    ol_we     = 1'b0;
    ol_waddr  = s2_q.conn;
    ol_wdata  = ol;
    cl_we     = 1'b0;
    cl_waddr  = ol.tail;
    cl_wdata  = s2_q.desc;
    pl_we     = 1'b0;
    pl_waddr  = s2_q.desc;
    pl_wdata  = ol.tail;
    first     = 1'b0;
    emit      = 1'b0;
    unlink    = 1'b0;
    inject    = 1'b0;
    step      = 1'b0;
    closing   = 1'b0;
    td_end    = 1'b0;
    inj_in    = '0;
    out_rec   = rec;

    if (s2_valid_q) begin
      case (s2_q.kind)
        OP_APPEND: begin
          rec_we = 1'b1;
          rec_wdata = '{
              completed: 1'b0,
              ready: 1'b0,
              ordered: s2_q.ordered,
              is_pull: s2_q.is_pull,
              conn: s2_q.conn,
              tag: s2_q.tag,
              len: s2_q.len,
              status: CPL_OK,
              code: '0
          };
          ol_we = 1'b1;
          if (ol.valid) begin
            cl_we         = 1'b1;
            pl_we         = 1'b1;
            ol_wdata.tail = s2_q.desc;
          end else begin
            ol_wdata = '{valid: 1'b1, head: s2_q.desc, tail: s2_q.desc};
          end
        end

        OP_COMPLETE, OP_TIMEOUT: begin
          // A timeout comes for a pull that may have been completed and
          // reused since, so it is taken only by an open pull. It names no
          // connection, so its record leaves through a drain.
          first = !rec.completed && ((s2_q.kind == OP_TIMEOUT) ? rec.is_pull : conn_match);
          if (first) begin
            rec_we              = 1'b1;
            rec_wdata.completed = 1'b1;
            rec_wdata.ready     = 1'b1;
            rec_wdata.status    = s2_q.status;
            rec_wdata.code      = s2_q.code;
            out_rec             = rec_wdata;
            if (s2_q.kind == OP_TIMEOUT) begin
              inject = 1'b1;
            end else if (!rec.ordered || at_head) begin
              emit   = 1'b1;
              unlink = 1'b1;
            end
          end
        end

        OP_CLAIM: begin
          first = !rec.completed && rec.is_pull && conn_match;
          if (first) begin
            rec_we              = 1'b1;
            rec_wdata.completed = 1'b1;
            rec_wdata.status    = s2_q.status;
            rec_wdata.code      = s2_q.code;
            rec_wdata.len       = s2_q.len;
          end
        end

        OP_FINISH: begin
          rec_we          = 1'b1;
          rec_wdata.ready = 1'b1;
          out_rec         = rec_wdata;
          if (!rec.ordered || at_head) begin
            emit   = 1'b1;
            unlink = 1'b1;
          end
        end

        OP_TD_START: begin
          if (ol.valid) begin
            inject = 1'b1;
            step   = 1'b1;
          end else begin
            td_end = 1'b1;
          end
        end

        OP_TD_STEP: begin
          // Close what is still open; a pull whose payload is passing
          // keeps its status and leaves at its finish
          closing = !rec.completed;
          if (closing) begin
            rec_we              = 1'b1;
            rec_wdata.completed = 1'b1;
            rec_wdata.ready     = 1'b1;
            rec_wdata.status    = CPL_CLOSED;
            rec_wdata.code      = '0;
            out_rec             = rec_wdata;
          end
          if (out_rec.ready && (!rec.ordered || at_head)) begin
            emit   = 1'b1;
            unlink = 1'b1;
          end
          if (ol.tail == s2_q.desc) begin
            td_end = 1'b1;
          end else begin
            inject = 1'b1;
            step   = 1'b1;
          end
        end

        OP_EMIT: begin
          // Backlog record, out of its list since its release
        end

        default: begin
          // Drain: release the head once its record is ready, or a timed
          // out unordered record from its place
          if (rec.ready && conn_match && (!rec.ordered || at_head)) begin
            emit   = 1'b1;
            unlink = 1'b1;
          end
        end
      endcase
    end

    // Take the record out of its list; the next one of an ordered list
    // may be ready to follow
    if (unlink) begin
      ol_we = 1'b1;
      if (at_head && (ol.tail == s2_q.desc)) begin
        ol_wdata.valid = 1'b0;
      end else if (at_head) begin
        ol_wdata.head = nx;
        if (rec.ordered && !step && (s2_q.kind != OP_TD_STEP)) inject = 1'b1;
      end else if (ol.tail == s2_q.desc) begin
        ol_wdata.tail = pv;
      end else begin
        ol_we    = 1'b0;
        cl_we    = 1'b1;
        cl_waddr = pv;
        cl_wdata = nx;
        pl_we    = 1'b1;
        pl_waddr = nx;
        pl_wdata = pv;
      end
    end

    if (inject) begin
      if (step) begin
        inj_in.kind = OP_TD_STEP;
        inj_in.desc = (s2_q.kind == OP_TD_START) ? ol.head : nx;
        inj_in.conn = s2_q.conn;
      end else begin
        inj_in.kind = OP_DRAIN;
        inj_in.desc = unlink ? nx : s2_q.desc;
        inj_in.conn = unlink ? s2_q.conn : rec.conn;
      end
    end
  end

  assign inj_in_valid = inject;

  // ===========================================================================
  // Teardown end
  // ===========================================================================

  // Records of an ordered list that wait behind a pull whose payload is
  // passing stay in the list after the walk. The teardown then ends only
  // when the list empties, after the pull's finish has released them.
  logic td_rest_q, list_left, td_rest_set, list_emptied, td_records_end;

  assign list_left    = ol_we ? ol_wdata.valid : ol.valid;
  assign td_rest_set  = td_end && list_left && rec.ordered;
  assign list_emptied = ol_we && !ol_wdata.valid && (ol_waddr == td_conn_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      td_rest_q <= 1'b0;
    end else if (td_rest_set) begin
      td_rest_q <= 1'b1;
    end else if (list_emptied) begin
      td_rest_q <= 1'b0;
    end
  end

  assign td_records_end = (td_end && !td_rest_set) || (td_rest_q && list_emptied);

  hrm_fifo #(
      .DEPTH(INJ_DEPTH),
      .WIDTH(OP_W)
  ) u_inj (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (inj_in_valid),
      .in_ready_o (inj_in_ready),
      .in_data_i  (inj_in),
      .out_valid_o(inj_out_valid),
      .out_ready_i(inj_take),
      .out_data_o (inj_out),
      .count_o    (inj_count)
  );

  assign claim_done_o = s2_valid_q && (s2_q.kind == OP_CLAIM);
  assign claim_won_o  = first;

  // Timed-out pulls
  logic rpt_in_valid, rpt_in_ready;

  assign rpt_in_valid = s2_valid_q && (s2_q.kind == OP_TIMEOUT) && first;

  logic stale_tmo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_tmo_q <= 1'b0;
    end else begin
      stale_tmo_q <= s2_valid_q && (s2_q.kind == OP_TIMEOUT) && !first;
    end
  end

  assign stale_tmo_o = stale_tmo_q;

  hrm_fifo #(
      .DEPTH(RPT_DEPTH),
      .WIDTH(DIW + CIW)
  ) u_rptq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rpt_in_valid),
      .in_ready_o (rpt_in_ready),
      .in_data_i  ({s2_q.desc, rec.conn}),
      .out_valid_o(rpt_valid_o),
      .out_ready_i(rpt_ready_i),
      .out_data_o ({rpt_desc_o, rpt_conn_o}),
      .count_o    (rptq_count)
  );

  // ===========================================================================
  // Backlog of released records
  // ===========================================================================

  logic emit_direct;
  logic [HELD_W-1:0] bl_count;

  hrm_init_tl_backlog #(
      .POOL     (POOL),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_backlog (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .s1_valid_i  (s1_valid_q),
      .s1_desc_i   (s1_q.desc),
      .s2_desc_i   (s2_q.desc),
      .emit_i      (emit),
      .cplq_count_i(cplq_count),
      .direct_o    (emit_direct),
      .issue_en_i  (bl_issue_en),
      .issue_o     (bl_issue),
      .issue_desc_o(bl_desc),
      .pop_i       (bl_pop),
      .held_o      (bl_count)
  );

  // ===========================================================================
  // Completion output
  // ===========================================================================

  ini_cpl_t emit_cpl;

  assign emit_cpl = '{
          conn: conn_t'(out_rec.conn),
          tag: out_rec.tag,
          is_pull: out_rec.is_pull,
          status: out_rec.status,
          code: out_rec.code,
          len: (out_rec.is_pull && (out_rec.status != CPL_OK)) ? '0 : out_rec.len
      };

  hrm_init_tl_cpl #(
      .POOL     (POOL),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .emit_i     (emit_direct || bl_pop),
      .emit_cpl_i (emit_cpl),
      .emit_desc_i(s2_q.desc),
      .count_o    (cplq_count),
      .held_i     (bl_count),
      .bad_valid_i(bad_valid_i),
      .bad_ready_o(bad_ready_o),
      .bad_i      (bad_i),
      .cpl_valid_o(cpl_valid_o),
      .cpl_ready_i(cpl_ready_i),
      .cpl_o      (cpl_o),
      .ref_valid_o(ref_valid_o),
      .ref_ready_i(ref_ready_i),
      .ref_o      (ref_o),
      .td_end_i   (td_records_end),
      .td_done_o  (td_done_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_sweep_alone, sweep_q |-> !s2_valid_q, clk_i, rst_ni)
  `HRM_ASSERT(a_inj_room, inj_in_valid |-> inj_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rptq_room, rpt_in_valid |-> rpt_in_ready, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rpt, rpt_valid_o, rpt_ready_i, {rpt_desc_o, rpt_conn_o}, clk_i, rst_ni)
  `HRM_ASSERT(
      a_finish_claimed,
      (s2_valid_q && (s2_q.kind == OP_FINISH)) |-> (rec.completed && !rec.ready && rec.is_pull),
      clk_i, rst_ni)
  `HRM_ASSERT(
      a_append_fresh,
      (s2_valid_q && (s2_q.kind == OP_APPEND) && s2_q.ordered && ol.valid) |-> (ol.tail != s2_q.desc),
      clk_i, rst_ni)
  `HRM_ASSERT(a_td_rest_alone, td_rest_q |-> !td_valid_i && !td_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_emit_ready, emit |-> out_rec.completed && out_rec.ready, clk_i, rst_ni)
  `HRM_ASSERT(a_bl_ready, bl_pop |-> rec.completed && rec.ready, clk_i, rst_ni)
  `HRM_ASSERT(
      a_evt_range,
      evt_valid_i |-> ((int'(evt_i.desc) < int'(POOL)) && (int'(evt_i.conn) < int'(NUM_CONN))),
      clk_i, rst_ni)

endmodule
