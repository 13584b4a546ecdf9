// =============================================================================
// hrm_tgt_tl.sv : target transaction layer
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned POOL      = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned TGT_SLOTS = 64,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // Target requests class from the parser
    input  logic                        rx_valid_i,
    output logic                        rx_ready_o,
    input  logic         [  DATA_W-1:0] rx_data_i,
    input  logic         [DATA_W/8-1:0] rx_keep_i,
    input  logic                        rx_last_i,
    input  rx_pkt_meta_t                rx_meta_i,
    input  logic                        rx_ack_req_i,
    input  logic                        rx_probe_i,
    output logic                        push_slot_ret_o,
    input  logic         [         7:0] rx_admits_i,

    // ULP target requests
    output logic                         req_valid_o,
    input  logic                         req_ready_i,
    output logic          [  DATA_W-1:0] req_data_o,
    output logic          [DATA_W/8-1:0] req_keep_o,
    output logic                         req_last_o,
    output tgt_req_meta_t                req_meta_o,

    // ULP target responses
    input  logic     rsp_valid_i,
    output logic     rsp_ready_o,
    input  tgt_rsp_t rsp_i,

    // ULP pull-response buffer release
    output logic     rel_valid_o,
    input  logic     rel_ready_i,
    output tgt_rel_t rel_o,

    // Pull data acceptances from the initiator layer
    input  logic    acc_valid_i,
    output logic    acc_ready_o,
    input  accept_t acc_i,
    input  logic    acc_ack_req_i,

    // Teardown of a connection, which frees its CIE records
    input logic  td_done_i,
    input conn_t td_conn_i,

    // rx_ctx client
    output logic                   rctx_req_valid_o,
    input  logic                   rctx_req_ready_i,
    output ctx_op_e                rctx_req_op_o,
    output conn_t                  rctx_req_conn_o,
    output logic    [RX_CTX_W-1:0] rctx_req_wdata_o,
    input  logic                   rctx_rsp_valid_i,
    input  logic    [RX_CTX_W-1:0] rctx_rsp_data_i,
    output logic                   rctx_wr_valid_o,
    output conn_t                  rctx_wr_conn_o,
    output logic    [RX_CTX_W-1:0] rctx_wr_data_o,

    // tx_ctx client
    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output ctx_op_e tctx_req_op_o,
    output conn_t   tctx_req_conn_o,
    output tx_ctx_t tctx_req_wdata_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    // Descriptor store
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

    output logic  wake_valid_o,
    input  logic  wake_ready_i,
    output conn_t wake_conn_o,

    // Re-delivery and target timeouts
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,
    input  logic     freed_valid_i,
    input  desc_t    freed_desc_i,

    // ACK thresholds and NACK RNR and CIE
    output logic     ack_valid_o,
    input  logic     ack_ready_i,
    output ack_req_t ack_o,

    output logic [ST_NUM-1:0] stat_inc_o,

    // Free push slots and CIE records
    output logic [7:0] free_slots_o,
    output logic [7:0] records_o
);

  import hrm_tgt_tl_pkg::*;

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned SW = $clog2(TGT_SLOTS);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned ROOM_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = 2 + DATA_W + BYTES + 1 + $bits(tgt_req_meta_t);

  // ===========================================================================
  // Pull engine
  // ===========================================================================

  logic dlv_valid, dlv_first, dlv_ready;
  logic eng_rsp_valid, eng_rsp_ready;
  logic rdlv_valid, rdlv_ready, rdlv_hold, show, show_redlv;
  tgt_req_meta_t rdlv;
  logic eng_op_valid, eng_op_ready;
  tctx_op_t eng_op;
  logic res_valid, res_gen_ok, res_stale, res_go;
  logic [1:0] tmr_stale;
  logic rel_set_valid, rel_set_ready;
  desc_t rel_set_desc;
  conn_t rel_set_conn;
  htag_t rel_set_tag;
  logic eng_ready, srel_valid, srel_ready;
  tgt_rel_t srel;
  logic [7:0] taken_q;
  logic rsp_pull, owed_room;
  logic eng_tmr_valid, eng_tmr_ready, eng_tmr_rel;
  tmr_cmd_t eng_tmr_cmd;

  assign tctx_req_wdata_o = '0;

  // Inputs are refused in reset and until the first edge after it
  logic running_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  hrm_tgt_tl_pull #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_pull (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .ts_i            (ts_i),
      .dlv_valid_i     (dlv_valid),
      .dlv_first_i     (dlv_first),
      .dlv_ready_o     (dlv_ready),
      .dlv_meta_i      (rx_meta_i),
      .show_i          (show),
      .show_redlv_i    (show_redlv),
      .rsp_valid_i     (eng_rsp_valid),
      .rsp_ready_o     (eng_rsp_ready),
      .rsp_i           (rsp_i),
      .exp_valid_i     (exp_valid_i && running_q),
      .exp_ready_o     (exp_ready_o),
      .exp_i           (exp_i),
      .st_wr_valid_o   (st_wr_valid_o),
      .st_wr_ready_i   (st_wr_ready_i),
      .st_wr_desc_o    (st_wr_desc_o),
      .st_wr_data_o    (st_wr_data_o),
      .st_rd_valid_o   (st_rd_valid_o),
      .st_rd_ready_i   (st_rd_ready_i),
      .st_rd_desc_o    (st_rd_desc_o),
      .st_rsp_valid_i  (st_rsp_valid_i),
      .st_rsp_data_i   (st_rsp_data_i),
      .lk_wr_valid_o   (lk_wr_valid_o),
      .lk_wr_ready_i   (lk_wr_ready_i),
      .lk_wr_desc_o    (lk_wr_desc_o),
      .lk_wr_next_o    (lk_wr_next_o),
      .tctx_req_valid_o(tctx_req_valid_o),
      .tctx_req_ready_i(tctx_req_ready_i),
      .tctx_req_op_o   (tctx_req_op_o),
      .tctx_req_conn_o (tctx_req_conn_o),
      .tctx_rsp_valid_i(tctx_rsp_valid_i),
      .tctx_rsp_data_i (tctx_rsp_data_i),
      .tctx_wr_valid_o (tctx_wr_valid_o),
      .tctx_wr_conn_o  (tctx_wr_conn_o),
      .tctx_wr_data_o  (tctx_wr_data_o),
      .wake_valid_o    (wake_valid_o),
      .wake_ready_i    (wake_ready_i),
      .wake_conn_o     (wake_conn_o),
      .tmr_valid_o     (eng_tmr_valid),
      .tmr_ready_i     (eng_tmr_ready),
      .tmr_cmd_o       (eng_tmr_cmd),
      .tmr_rel_o       (eng_tmr_rel),
      .ref_valid_o     (ref_valid_o),
      .ref_ready_i     (ref_ready_i),
      .ref_o           (ref_o),
      .op_valid_o      (eng_op_valid),
      .op_ready_i      (eng_op_ready),
      .op_o            (eng_op),
      .res_valid_i     (res_valid),
      .res_gen_ok_i    (res_gen_ok),
      .res_stale_i     (res_stale),
      .res_go_i        (res_go),
      .rdlv_valid_o    (rdlv_valid),
      .rdlv_ready_i    (rdlv_ready),
      .rdlv_o          (rdlv),
      .rel_set_valid_o (rel_set_valid),
      .rel_set_ready_i (rel_set_ready),
      .rel_set_desc_o  (rel_set_desc),
      .rel_set_conn_o  (rel_set_conn),
      .rel_set_tag_o   (rel_set_tag),
      .admits_i        (rx_admits_i),
      .taken_i         (taken_q),
      .rdlv_hold_o     (rdlv_hold),
      .srel_valid_o    (srel_valid),
      .srel_ready_i    (srel_ready),
      .srel_o          (srel),
      .stale_o         (tmr_stale),
      .ready_o         (eng_ready)
  );


  // Timer commands leave from a register. A re-delivery delay gets the time
  // of the cycle in which the timer manager takes it, as it would without
  // the register.
  logic tq_rel;
  tmr_cmd_t tq_cmd;
  logic [1:0] unused_tq_level;

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(1 + $bits(tmr_cmd_t))
  ) u_tmr_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (eng_tmr_valid),
      .in_ready_o (eng_tmr_ready),
      .in_data_i  ({eng_tmr_rel, eng_tmr_cmd}),
      .out_valid_o(tmr_valid_o),
      .out_ready_i(tmr_ready_i),
      .out_data_o ({tq_rel, tq_cmd}),
      .count_o    (unused_tq_level)
  );

  always_comb begin
    tmr_cmd_o = tq_cmd;
    if (tq_rel) tmr_cmd_o.expiry = tq_cmd.expiry + ts_i[TIME_W-1:0];
  end

  // ===========================================================================
  // Delivery to the ULP, in class order, re-deliveries at packet boundaries
  // ===========================================================================

  logic oq_in_valid, oq_in_ready, oq_out_valid;
  logic [OUT_W-1:0] oq_in, oq_out;
  logic [1:0] unused_oq_level;
  logic in_pkt_q, pull_ok_q;
  logic [SW-1:0] cur_slot_q, new_slot;
  logic first, is_pull, probe, probe_ready, rdlv_go, rx_go, slot_alloc;
  tgt_req_meta_t meta;

  assign first = !in_pkt_q;
  assign is_pull = (rx_meta_i.pkt_type == PKT_PULL_REQ);
  assign probe = first && rx_probe_i;
  assign rdlv_go = first && rdlv_valid;
  assign rx_go = running_q && rx_valid_i && !rdlv_go && !(first && rdlv_hold) &&
                 (!is_pull || pull_ok_q || dlv_ready || !rx_last_i);

  // The record stays at the class head until the last beat, so a delivery
  // may finish after its first beat has passed
  assign dlv_valid = running_q && is_pull && !pull_ok_q && (rx_valid_i || !first);
  assign dlv_first = first;
  assign rdlv_ready = rdlv_go && oq_in_ready;
  assign rx_ready_o = rx_go && (probe ? probe_ready : oq_in_ready);
  assign oq_in_valid = rdlv_go || (rx_go && !probe);
  assign slot_alloc = rx_ready_o && first && !is_pull && !probe;

  always_comb begin
    meta = '0;
    meta.conn = rx_meta_i.conn;
    meta.kind = is_pull ? TREQ_PULL : TREQ_PUSH;
    meta.ordered = rx_meta_i.ordered;
    meta.rsn = rx_meta_i.rsn;
    meta.ulp_hdr = rx_meta_i.ulp_hdr;
    meta.len = rx_meta_i.len;
    meta.handle.kind = meta.kind;
    meta.handle.index = is_pull ? pull_index(rx_meta_i.desc, rx_meta_i.rsn[HTAG_W-1:0]) :
        29'(first ? new_slot : cur_slot_q);
    if (rdlv_go) meta = rdlv;
  end

  // Each entry carries whether it starts a pull and whether that pull is a
  // re-delivery
  assign oq_in = rdlv_go ? {2'b11, {DATA_W{1'b0}}, {BYTES{1'b0}}, 1'b1, rdlv}
                         : {is_pull && first, 1'b0, rx_data_i, rx_keep_i, rx_last_i, meta};

  // Class packets taken, against which a re-delivery waits for every
  // request admitted ahead of it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else if (rx_ready_o && rx_valid_i && first) begin
      taken_q <= taken_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pkt_q   <= 1'b0;
      pull_ok_q  <= 1'b0;
      cur_slot_q <= '0;
    end else begin
      if (dlv_ready) pull_ok_q <= 1'b1;
      if (rx_ready_o) begin
        in_pkt_q <= !rx_last_i;
        if (rx_last_i) pull_ok_q <= 1'b0;
      end
      if (slot_alloc) cur_slot_q <= new_slot;
    end
  end

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(OUT_W)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (oq_in_valid && oq_in_ready),
      .in_ready_o (oq_in_ready),
      .in_data_i  (oq_in),
      .out_valid_o(oq_out_valid),
      .out_ready_i(req_ready_i),
      .out_data_o (oq_out),
      .count_o    (unused_oq_level)
  );

  logic oq_pull, oq_redlv, shown_q;

  assign req_valid_o = oq_out_valid;
  assign {oq_pull, oq_redlv, req_data_o, req_keep_o, req_last_o, req_meta_o} = oq_out;

  // Target timer start: the first cycle a pull's first beat is at the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q <= 1'b0;
    end else begin
      shown_q <= req_valid_o && oq_pull && !req_ready_i;
    end
  end

  assign show       = req_valid_o && oq_pull && !shown_q;
  assign show_redlv = oq_redlv;

  // ===========================================================================
  // ULP answers: pulls to the engine, pushes through the slot table
  // ===========================================================================

  logic push_ready, push_op_valid, lk_op_valid, dup_drop;
  tctx_op_t push_op, lk_op;
  logic cie_res_valid, cie_res_stale;
  logic [7:0] cie_res_slot;
  logic close_valid, close_open;
  conn_t close_conn;
  gen_t  close_gen;
  logic [3:0] op_valid, op_ready;
  tctx_op_t [3:0] ops;

  // An accepted pull waits while every release the queue can hold is owed
  assign rsp_pull = (rsp_i.handle.kind == TREQ_PULL);
  assign eng_rsp_valid = running_q && rsp_valid_i && rsp_pull &&
                         (owed_room || (rsp_i.status != TRSP_ACCEPT));
  assign rsp_ready_o = rsp_pull ? eng_rsp_ready : push_ready;

  hrm_tgt_tl_push #(
      .TGT_SLOTS(TGT_SLOTS)
  ) u_push (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cfg_i         (cfg_i),
      .rx_meta_i     (rx_meta_i),
      .rx_ack_req_i  (rx_ack_req_i),
      .probe_take_i  (rx_valid_i && rx_ready_o && probe),
      .probe_ready_o (probe_ready),
      .slot_alloc_i  (slot_alloc),
      .new_slot_o    (new_slot),
      .slot_ret_o    (push_slot_ret_o),
      .ans_valid_i   (running_q && rsp_valid_i && !rsp_pull),
      .ans_ready_o   (push_ready),
      .ans_i         (rsp_i),
      .td_done_i     (td_done_i),
      .td_conn_i     (td_conn_i),
      .ans_op_valid_o(push_op_valid),
      .ans_op_ready_i(op_ready[1]),
      .ans_op_o      (push_op),
      .lk_op_valid_o (lk_op_valid),
      .lk_op_ready_i (op_ready[3]),
      .lk_op_o       (lk_op),
      .cie_valid_i   (cie_res_valid),
      .cie_stale_i   (cie_res_stale),
      .cie_slot_i    (cie_res_slot),
      .close_valid_i (close_valid),
      .close_conn_i  (close_conn),
      .close_open_i  (close_open),
      .close_gen_i   (close_gen),
      .dup_drop_o    (dup_drop),
      .free_slots_o  (free_slots_o),
      .records_o     (records_o)
  );

  always_comb begin
    ops[2]         = '0;
    ops[2].op      = TOP_ACC;
    ops[2].conn    = acc_i.conn;
    ops[2].psn     = acc_i.psn;
    ops[2].ack_req = acc_ack_req_i;
  end

  assign ops[0]       = eng_op;
  assign ops[1]       = push_op;
  assign ops[3]       = lk_op;
  assign op_valid     = {lk_op_valid, acc_valid_i && running_q, push_op_valid, eng_op_valid};
  assign eng_op_ready = op_ready[0];
  assign acc_ready_o  = op_ready[2];

  // ===========================================================================
  // Receive context updates and acknowledgment requests
  // ===========================================================================

  logic aq_in_valid, aq_in_ready;
  ack_req_t              aq_in;
  logic     [ROOM_W-1:0] aq_count;

  hrm_tgt_tl_ctx #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_ctx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .op_valid_i     (op_valid),
      .op_ready_o     (op_ready),
      .op_i           (ops),
      .ctx_req_valid_o(rctx_req_valid_o),
      .ctx_req_ready_i(rctx_req_ready_i),
      .ctx_req_op_o   (rctx_req_op_o),
      .ctx_req_conn_o (rctx_req_conn_o),
      .ctx_req_wdata_o(rctx_req_wdata_o),
      .ctx_rsp_valid_i(rctx_rsp_valid_i),
      .ctx_rsp_data_i (rctx_rsp_data_i),
      .ctx_wr_valid_o (rctx_wr_valid_o),
      .ctx_wr_conn_o  (rctx_wr_conn_o),
      .ctx_wr_data_o  (rctx_wr_data_o),
      .ack_room_i     (ROOM_W'(OUT_DEPTH) - aq_count),
      .ack_valid_o    (aq_in_valid),
      .ack_o          (aq_in),
      .res_valid_o    (res_valid),
      .res_gen_ok_o   (res_gen_ok),
      .res_stale_o    (res_stale),
      .res_go_o       (res_go),
      .cie_valid_o    (cie_res_valid),
      .cie_stale_o    (cie_res_stale),
      .cie_slot_o     (cie_res_slot),
      .close_valid_o  (close_valid),
      .close_conn_o   (close_conn),
      .close_open_o   (close_open),
      .close_gen_o    (close_gen)
  );

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(ack_req_t))
  ) u_ack_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aq_in_valid),
      .in_ready_o (aq_in_ready),
      .in_data_i  (aq_in),
      .out_valid_o(ack_valid_o),
      .out_ready_i(ack_ready_i),
      .out_data_o (ack_o),
      .count_o    (aq_count)
  );

  // ===========================================================================
  // Releases of descriptors that carried a pull response
  // ===========================================================================

  hrm_tgt_tl_rel #(
      .POOL(POOL)
  ) u_rel (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .set_valid_i  (rel_set_valid),
      .set_ready_o  (rel_set_ready),
      .set_desc_i   (rel_set_desc),
      .set_conn_i   (rel_set_conn),
      .set_tag_i    (rel_set_tag),
      .freed_valid_i(freed_valid_i),
      .freed_desc_i (freed_desc_i),
      .srel_valid_i (srel_valid),
      .srel_ready_o (srel_ready),
      .srel_i       (srel),
      .acc_taken_i  (eng_rsp_valid && eng_rsp_ready && (rsp_i.status == TRSP_ACCEPT)),
      .owed_room_o  (owed_room),
      .rel_valid_o  (rel_valid_o),
      .rel_ready_i  (rel_ready_i),
      .rel_o        (rel_o)
  );

  // ===========================================================================
  // Statistics
  // ===========================================================================

  // The two sources of stale timer entries can meet in one cycle, and the
  // counter input takes one a cycle, so the second waits here
  logic [1:0] stale_owed_q;
  logic       stale_inc;

  assign stale_inc = (stale_owed_q != '0) || (tmr_stale != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_owed_q <= '0;
    end else begin
      stale_owed_q <= stale_owed_q + 2'(tmr_stale[0]) + 2'(tmr_stale[1]) - 2'(stale_inc);
    end
  end

  // Registered, so the duplicate check of an arriving packet ends in a flop
  logic [ST_NUM-1:0] stat_inc_d, stat_inc_q;

  always_comb begin
    stat_inc_d = '0;
    stat_inc_d[ST_DUP_DROP] = dup_drop;
    stat_inc_d[ST_TMR_STALE] = stale_inc;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_inc_q <= '0;
    end else begin
      stat_inc_q <= stat_inc_d;
    end
  end

  assign stat_inc_o = stat_inc_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_probe_one_beat, (rx_valid_i && probe) |-> rx_last_i, clk_i, rst_ni)
  `HRM_ASSERT(a_ack_room, aq_in_valid |-> aq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_stale_owed_max, stale_owed_q < 2'd3, clk_i, rst_ni)
  `HRM_ASSERT(a_engine_swept, (dlv_ready || eng_rsp_ready) |-> eng_ready, clk_i, rst_ni)
  `HRM_ASSERT(
      a_pull_desc,
      (rx_valid_i && first && is_pull) |-> ((DESC_W + 1)'(rx_meta_i.desc) < (DESC_W + 1)'(POOL)),
      clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_req, req_valid_o, req_ready_i, {req_data_o, req_keep_o, req_last_o,
                                                          req_meta_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ack, ack_valid_o, ack_ready_i, ack_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_conn_o, clk_i, rst_ni)

endmodule
