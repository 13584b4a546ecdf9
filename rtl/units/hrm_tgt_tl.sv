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

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o
);

  import hrm_tgt_tl_pkg::*;

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned SW = $clog2(TGT_SLOTS);
  localparam int unsigned PW = $clog2(POOL);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned ROOM_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned OUT_W = DATA_W + BYTES + 1 + $bits(tgt_req_meta_t);
  localparam int unsigned OWED_W = $clog2(POOL + 1);
  localparam int unsigned REL_W = $bits(tgt_rel_t);

  // ===========================================================================
  // Pull engine
  // ===========================================================================

  logic dlv_valid, dlv_ready;
  logic eng_rsp_valid, eng_rsp_ready;
  logic rdlv_valid, rdlv_ready, rdlv_hold;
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
      .dlv_ready_o     (dlv_ready),
      .dlv_meta_i      (rx_meta_i),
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
      .tmr_valid_o     (tmr_valid_o),
      .tmr_ready_i     (tmr_ready_i),
      .tmr_cmd_o       (tmr_cmd_o),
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

  // ===========================================================================
  // Delivery to the ULP, in class order, re-deliveries at packet boundaries
  // ===========================================================================

  logic oq_in_valid, oq_in_ready, oq_out_valid;
  logic [OUT_W-1:0] oq_in, oq_out;
  logic [1:0] unused_oq_level;
  logic in_pkt_q, pull_ok_q;
  logic [SW-1:0] cur_slot_q;
  logic first, is_pull, probe, lk_ready, rdlv_go, rx_go, close_go;
  logic [SW:0] fresh_q;
  logic fl_valid, fl_in_valid, fl_in_ready;
  logic [SW-1:0] fl_head, fl_in, new_slot;
  logic          [$clog2(TGT_SLOTS+1)-1:0] unused_fl_level;
  logic                                    slot_alloc;
  tgt_req_meta_t                           meta;
  logic          [          TGT_SLOTS-1:0] live_q;

  assign first = !in_pkt_q;
  assign is_pull = (rx_meta_i.pkt_type == PKT_PULL_REQ);
  assign probe = first && rx_probe_i;
  assign rdlv_go = first && rdlv_valid;
  assign rx_go = running_q && rx_valid_i && !rdlv_go && !(first && rdlv_hold) &&
                 (!first || !is_pull || pull_ok_q || dlv_ready);

  assign dlv_valid = running_q && rx_valid_i && first && is_pull && !pull_ok_q;
  assign rdlv_ready = rdlv_go && oq_in_ready;
  assign rx_ready_o = rx_go && (probe ? (lk_ready && !close_go) : oq_in_ready);
  assign oq_in_valid = rdlv_go || (rx_go && !probe);

  // Free slots: never used ones from a counter, then returned ones
  assign new_slot = (fresh_q < (SW + 1)'(TGT_SLOTS)) ? SW'(fresh_q) : fl_head;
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

  assign oq_in = rdlv_go ? {{DATA_W{1'b0}}, {BYTES{1'b0}}, 1'b1, rdlv}
                         : {rx_data_i, rx_keep_i, rx_last_i, meta};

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
      fresh_q    <= '0;
    end else begin
      if (dlv_ready) pull_ok_q <= 1'b1;
      if (rx_ready_o) begin
        in_pkt_q <= !rx_last_i;
        if (rx_last_i) pull_ok_q <= 1'b0;
      end
      if (slot_alloc) begin
        cur_slot_q <= new_slot;
        if (fresh_q < (SW + 1)'(TGT_SLOTS)) fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  hrm_fifo #(
      .DEPTH(TGT_SLOTS),
      .WIDTH(SW)
  ) u_free_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fl_in_valid),
      .in_ready_o (fl_in_ready),
      .in_data_i  (fl_in),
      .out_valid_o(fl_valid),
      .out_ready_i(slot_alloc && (fresh_q == (SW + 1)'(TGT_SLOTS))),
      .out_data_o (fl_head),
      .count_o    (unused_fl_level)
  );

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

  assign req_valid_o = oq_out_valid;
  assign {req_data_o, req_keep_o, req_last_o, req_meta_o} = oq_out;

  // Pushes held by the ULP
  slot_t slot_wdata, slot_rdata;
  logic          slot_re;
  logic [SW-1:0] slot_raddr;

  always_comb begin
    slot_wdata         = '0;
    slot_wdata.conn    = rx_meta_i.conn;
    slot_wdata.gen     = rx_meta_i.gen;
    slot_wdata.ordered = rx_meta_i.ordered;
    slot_wdata.psn     = rx_meta_i.psn;
    slot_wdata.rsn     = rx_meta_i.rsn;
    slot_wdata.handle  = rx_meta_i.src_handle;
    slot_wdata.t1      = rx_meta_i.t1;
    slot_wdata.arrival = rx_meta_i.arrival;
    slot_wdata.ack_req = rx_ack_req_i;
  end

  hrm_ram_1r1w #(
      .DEPTH(TGT_SLOTS),
      .WIDTH($bits(slot_t))
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (slot_re),
      .raddr_i(slot_raddr),
      .rdata_o(slot_rdata),
      .we_i   (slot_alloc),
      .waddr_i(new_slot),
      .wdata_i(slot_wdata)
  );

  // ===========================================================================
  // ULP answers: pulls to the engine, pushes through the slot table
  // ===========================================================================

  localparam int unsigned P1_DEPTH = 3;

  logic rsp_pull, push_take, rd_pend_q, p1_valid, p1_fire, p1_in_ready;
  tgt_rsp_t rd_rsp_q, p1_rsp;
  slot_t p1_slot;
  logic [$clog2(P1_DEPTH+1)-1:0] p1_count;
  logic [3:0] op_valid, op_ready;
  tctx_op_t [3:0] ops;
  logic           slot_live;
  logic           owed_room;

  // An accepted pull waits while every release the queue can hold is owed
  assign rsp_pull = (rsp_i.handle.kind == TREQ_PULL);
  assign eng_rsp_valid = running_q && rsp_valid_i && rsp_pull &&
                         (owed_room || (rsp_i.status != TRSP_ACCEPT));
  // One answer a cycle: the queue has room for the slot read in flight
  assign push_take     = running_q && rsp_valid_i && !rsp_pull &&
                         ((32'(p1_count) + 32'(rd_pend_q)) < P1_DEPTH);
  assign rsp_ready_o = rsp_pull ? eng_rsp_ready : push_take;
  assign slot_re = push_take;
  assign slot_raddr = SW'(rsp_i.handle.index);
  assign slot_live = live_q[SW'(rd_rsp_q.handle.index)];
  assign p1_fire = p1_valid && op_ready[1];

  // An answer for a slot not held is dropped
  hrm_fifo #(
      .DEPTH(P1_DEPTH),
      .WIDTH($bits(tgt_rsp_t) + $bits(slot_t))
  ) u_push_ans (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_pend_q && slot_live),
      .in_ready_o (p1_in_ready),
      .in_data_i  ({rd_rsp_q, slot_rdata}),
      .out_valid_o(p1_valid),
      .out_ready_i(p1_fire),
      .out_data_o ({p1_rsp, p1_slot}),
      .count_o    (p1_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_rsp_q  <= '0;
      live_q    <= '0;
    end else begin
      rd_pend_q <= push_take;
      if (push_take) rd_rsp_q <= rsp_i;
      if (slot_alloc) live_q[new_slot] <= 1'b1;
      if (rd_pend_q && slot_live) live_q[SW'(rd_rsp_q.handle.index)] <= 1'b0;
    end
  end

  // ===========================================================================
  // Close of a torn-down connection
  // ===========================================================================

  // The register block closes the receive side only after the teardown
  // walk, so a TRSP_CIE answer in between passes its generation check. The
  // receive state is read again until it is closed or of another
  // generation, and the records it rules out are then freed.
  typedef enum logic {
    CL_IDLE,
    CL_POLL
  } close_e;

  close_e close_q;
  conn_t close_conn_q, close_conn;
  gen_t close_gen_q, close_gen;
  logic close_out_q, close_seen_q, close_valid, close_open, close_res, close_done;
  tctx_op_t close_op;

  assign close_go   = (close_q == CL_POLL) && !close_out_q && lk_ready;
  assign close_res  = close_valid && (close_q == CL_POLL) && (close_conn == close_conn_q);
  assign close_done = close_res && (!close_open || (close_seen_q && (close_gen != close_gen_q)));

  always_comb begin
    close_op      = '0;
    close_op.op   = TOP_CLOSE;
    close_op.conn = close_conn_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q      <= CL_IDLE;
      close_conn_q <= '0;
      close_gen_q  <= '0;
      close_out_q  <= 1'b0;
      close_seen_q <= 1'b0;
    end else begin
      if (close_valid) close_out_q <= 1'b0;
      if (close_go) close_out_q <= 1'b1;
      if (td_done_i) begin
        close_q      <= CL_POLL;
        close_conn_q <= td_conn_i;
        close_seen_q <= 1'b0;
      end else if (close_done) begin
        close_q <= CL_IDLE;
      end else if (close_res && !close_seen_q) begin
        close_seen_q <= 1'b1;
        close_gen_q  <= close_gen;
      end
    end
  end

  // ===========================================================================
  // CIE records
  // ===========================================================================

  // A push answered TRSP_CIE keeps its slot as the record. The record is
  // looked up by a push sent again or a fill, both of which the parser
  // passes on as a probe without payload, in class order.
  cie_rec_t [TGT_SLOTS-1:0] rec_q, rec_c;
  logic [TGT_SLOTS-1:0] rec_valid_q, rec_valid_c, rec_wait_q, dead_q;
  logic [TGT_SLOTS-1:0] hit, kill, td_hit, stale_hit, close_hit, drainable, drain_pick;
  logic [SW-1:0] ans_slot, drain_slot;
  logic cie_new, ans_ret, drain_any, lk_take, lk_fill, lk_hit;
  logic [7:0] lk_code;
  logic cie_res_valid, cie_res_stale;
  logic [7:0] cie_res_slot;

  assign ans_slot = SW'(rd_rsp_q.handle.index);
  assign cie_new  = rd_pend_q && slot_live && (rd_rsp_q.status == TRSP_CIE);
  assign ans_ret  = rd_pend_q && slot_live && (rd_rsp_q.status != TRSP_CIE);

  always_comb begin
    rec_c       = rec_q;
    rec_valid_c = rec_valid_q;
    if (cie_new) begin
      rec_c[ans_slot].conn  = slot_rdata.conn;
      rec_c[ans_slot].gen   = slot_rdata.gen;
      rec_c[ans_slot].psn   = slot_rdata.psn;
      rec_c[ans_slot].code  = rd_rsp_q.code;
      rec_valid_c[ans_slot] = 1'b1;
    end
  end

  // Lookup
  always_comb begin
    lk_code = '0;
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      hit[i] = rec_valid_q[i] && (rec_q[i].conn == rx_meta_i.conn) &&
               (rec_q[i].gen == rx_meta_i.gen) && (rec_q[i].psn == rx_meta_i.psn);
      if (hit[i]) lk_code = lk_code | rec_q[i].code;
    end
  end

  assign lk_hit  = (hit != '0);
  assign lk_take = rx_valid_i && rx_ready_o && probe;
  assign lk_fill = (rx_meta_i.pkt_type == PKT_RESYNC);

  // Frees: a fill, a teardown, or an answer whose connection has gone
  always_comb begin
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      td_hit[i] = td_done_i && rec_valid_c[i] && (rec_c[i].conn == td_conn_i);
      stale_hit[i] = cie_res_valid && cie_res_stale && (cie_res_slot == 8'(i)) && rec_valid_c[i];
      close_hit[i] = close_done && rec_valid_c[i] && (rec_c[i].conn == close_conn_q) &&
                     !(close_open && (rec_c[i].gen == close_gen));
    end
  end

  assign kill = td_hit | stale_hit | close_hit | ((lk_take && lk_fill) ? hit : '0);

  // A record whose generation check is still out keeps its slot, so the
  // check never lands on a reused slot
  assign drainable = dead_q & ~rec_wait_q;
  assign drain_pick = drainable & (~drainable + 1'b1);
  assign drain_any = !ans_ret && (drainable != '0);

  always_comb begin
    drain_slot = '0;
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      if (drain_pick[i]) drain_slot = SW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_wait_q  <= '0;
      dead_q      <= '0;
    end else begin
      rec_valid_q <= rec_valid_c & ~kill;
      dead_q      <= (dead_q & ~(drain_any ? drain_pick : '0)) | kill;
      if (cie_res_valid) rec_wait_q[SW'(cie_res_slot)] <= 1'b0;
      if (cie_new) rec_wait_q[ans_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q <= rec_c;
  end

  assign fl_in_valid     = ans_ret || drain_any;
  assign fl_in           = ans_ret ? ans_slot : drain_slot;
  assign push_slot_ret_o = fl_in_valid;

  // Lookup results for the receive context
  logic lk_in_valid, lk_valid;
  tctx_op_t lk_op, lk_in;
  logic [1:0] unused_lk_level;

  always_comb begin
    lk_in         = '0;
    lk_in.conn    = rx_meta_i.conn;
    lk_in.gen     = rx_meta_i.gen;
    lk_in.psn     = rx_meta_i.psn;
    lk_in.rsn     = rx_meta_i.rsn;
    lk_in.handle  = rx_meta_i.src_handle;
    lk_in.t1      = rx_meta_i.t1;
    lk_in.arrival = rx_meta_i.arrival;
    lk_in.code    = lk_code;
    lk_in.ack_req = rx_ack_req_i;
    if (!lk_fill) begin
      lk_in.op = TOP_CIE_AGAIN;
    end else begin
      lk_in.op = lk_hit ? TOP_FILL : TOP_FILL_DUP;
    end
  end

  // A push sent again with no record was counted by the parser
  assign lk_in_valid = lk_take && (lk_fill || lk_hit);

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tctx_op_t))
  ) u_lookup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_in_valid || close_go),
      .in_ready_o (lk_ready),
      .in_data_i  (close_go ? close_op : lk_in),
      .out_valid_o(lk_valid),
      .out_ready_i(op_ready[3]),
      .out_data_o (lk_op),
      .count_o    (unused_lk_level)
  );

  always_comb begin
    ops[1] = '0;
    ops[1].conn = p1_slot.conn;
    ops[1].gen = p1_slot.gen;
    ops[1].psn = p1_slot.psn;
    ops[1].rsn = p1_slot.rsn;
    ops[1].handle = p1_slot.handle;
    ops[1].t1 = p1_slot.t1;
    ops[1].arrival = p1_slot.arrival;
    ops[1].code = p1_rsp.code;
    ops[1].ack_req = p1_slot.ack_req;
    ops[1].slot = 8'(p1_rsp.handle.index[SW-1:0]);
    ops[1].retry_ns = (time_t'(p1_rsp.delay_us) << 10) - (time_t'(p1_rsp.delay_us) << 4) -
                      (time_t'(p1_rsp.delay_us) << 3);
    unique case (p1_rsp.status)
      TRSP_ACCEPT: ops[1].op = TOP_PUSH_ACC;
      TRSP_RNR:    ops[1].op = TOP_PUSH_RNR;
      default:     ops[1].op = TOP_PUSH_CIE;
    endcase
  end

  always_comb begin
    ops[2]         = '0;
    ops[2].op      = TOP_ACC;
    ops[2].conn    = acc_i.conn;
    ops[2].psn     = acc_i.psn;
    ops[2].ack_req = acc_ack_req_i;
  end

  assign ops[0]       = eng_op;
  assign ops[3]       = lk_op;
  assign op_valid     = {lk_valid, acc_valid_i && running_q, p1_valid, eng_op_valid};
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

  // One entry per descriptor: carried a response, its connection and the
  // handle tag.
  // Cleared by a sweep after reset; a release ahead of the sweep is ignored.
  logic rel_re, rel_we, rel_pend_q, sweep_done_q;
  logic [PW-1:0] rel_waddr, sweep_q;
  logic [HTAG_W+CONN_W:0] rel_wdata, rel_rdata;
  desc_t    rel_desc_q;
  logic     rq_in_valid;
  tgt_rel_t rq_in;

  assign rel_re = freed_valid_i && (!sweep_done_q ? (PW'(freed_desc_i) < sweep_q) : 1'b1);

  always_comb begin
    rel_we        = 1'b0;
    rel_waddr     = PW'(rel_set_desc);
    rel_wdata     = {1'b1, rel_set_tag, rel_set_conn};
    rel_set_ready = 1'b0;
    if (!sweep_done_q) begin
      rel_we    = 1'b1;
      rel_waddr = sweep_q;
      rel_wdata = '0;
    end else if (rel_pend_q && rel_rdata[HTAG_W+CONN_W]) begin
      rel_we    = 1'b1;
      rel_waddr = PW'(rel_desc_q);
      rel_wdata = '0;
    end else if (rel_set_valid) begin
      rel_we        = 1'b1;
      rel_set_ready = 1'b1;
    end
  end

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(HTAG_W + CONN_W + 1)
  ) u_rel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rel_re),
      .raddr_i(PW'(freed_desc_i)),
      .rdata_o(rel_rdata),
      .we_i   (rel_we),
      .waddr_i(rel_waddr),
      .wdata_i(rel_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pend_q   <= 1'b0;
      rel_desc_q   <= '0;
      sweep_q      <= '0;
      sweep_done_q <= 1'b0;
    end else begin
      rel_pend_q <= rel_re;
      rel_desc_q <= freed_desc_i;
      if (!sweep_done_q) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == PW'(POOL - 1)) sweep_done_q <= 1'b1;
      end
    end
  end

  // Freed responses first, since a free cannot wait
  logic rq_freed;
  assign rq_freed    = rel_pend_q && rel_rdata[HTAG_W+CONN_W];
  assign srel_ready  = !rq_freed;
  assign rq_in_valid = rq_freed || srel_valid;

  always_comb begin
    rq_in = srel;
    if (rq_freed) begin
      rq_in.handle.rsvd  = '0;
      rq_in.handle.kind  = TREQ_PULL;
      rq_in.handle.index = {rel_rdata[HTAG_W+CONN_W-1:CONN_W], rel_desc_q};
      rq_in.conn         = conn_t'(rel_rdata[CONN_W-1:0]);
    end
  end

  // ===========================================================================
  // Release queue
  // ===========================================================================

  // Every TRSP_ACCEPT of a pull owes the ULP one release, from the answer
  // until the ULP takes it. Accepted answers wait while POOL releases are
  // owed, so a queue of POOL entries never overflows, however long the
  // ULP holds its ready low.
  logic [OWED_W-1:0] owed_q;
  logic acc_taken, rel_taken;

  assign owed_room = (owed_q < OWED_W'(POOL));
  assign acc_taken = eng_rsp_valid && eng_rsp_ready && (rsp_i.status == TRSP_ACCEPT);
  assign rel_taken = rel_valid_o && rel_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(acc_taken) - OWED_W'(rel_taken);
    end
  end

  // RAM of POOL entries, then a two-entry output stage filled one cycle
  // after each read
  logic [PW-1:0] rq_wr_ptr_q, rq_rd_ptr_q;
  logic [OWED_W-1:0] rq_count_q;
  logic rq_re, rq_rd_pend_q, rq_out_ready;
  logic [REL_W-1:0] rq_rdata;
  logic [1:0] rq_out_level;

  assign rq_re = (rq_count_q != '0) && ((rq_out_level + {1'b0, rq_rd_pend_q}) < 2'd2);

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(REL_W)
  ) u_rel_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rq_re),
      .raddr_i(rq_rd_ptr_q),
      .rdata_o(rq_rdata),
      .we_i   (rq_in_valid),
      .waddr_i(rq_wr_ptr_q),
      .wdata_i(rq_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_wr_ptr_q  <= '0;
      rq_rd_ptr_q  <= '0;
      rq_count_q   <= '0;
      rq_rd_pend_q <= 1'b0;
    end else begin
      if (rq_in_valid) rq_wr_ptr_q <= (rq_wr_ptr_q == PW'(POOL - 1)) ? '0 : rq_wr_ptr_q + 1'b1;
      if (rq_re) rq_rd_ptr_q <= (rq_rd_ptr_q == PW'(POOL - 1)) ? '0 : rq_rd_ptr_q + 1'b1;
      rq_count_q   <= rq_count_q + OWED_W'(rq_in_valid) - OWED_W'(rq_re);
      rq_rd_pend_q <= rq_re;
    end
  end

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(REL_W)
  ) u_rel_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rq_rd_pend_q),
      .in_ready_o (rq_out_ready),
      .in_data_i  (rq_rdata),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    (rq_out_level)
  );

  assign err_valid_o = 1'b0;
  assign err_o       = '0;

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

  always_comb begin
    stat_inc_o = '0;
    stat_inc_o[ST_DUP_DROP] = lk_take && lk_fill && !lk_hit;
    stat_inc_o[ST_TMR_STALE] = stale_inc;
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_slot_free, slot_alloc |-> ((fresh_q < (SW + 1)'(TGT_SLOTS)) || fl_valid), clk_i,
              rst_ni)
  `HRM_ASSERT(a_slot_list_room, fl_in_valid |-> fl_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_probe_one_beat, (rx_valid_i && probe) |-> rx_last_i, clk_i, rst_ni)
  `HRM_ASSERT(a_record_unique, $onehot0(hit), clk_i, rst_ni)
  `HRM_ASSERT(a_record_slot_held, cie_new |-> !rec_valid_q[ans_slot] && !dead_q[ans_slot], clk_i,
              rst_ni)
  `HRM_ASSERT(a_record_check_owed, cie_res_valid |-> rec_wait_q[SW'(cie_res_slot)], clk_i, rst_ni)
  `HRM_ASSERT(a_close_one_out, close_valid |-> close_out_q, clk_i, rst_ni)
  `HRM_ASSERT(a_close_lookup_alone, close_go |-> !lk_in_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_push_ans_room, (rd_pend_q && slot_live) |-> p1_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_ack_room, aq_in_valid |-> aq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_stale_owed_max, stale_owed_q < 2'd3, clk_i, rst_ni)
  `HRM_ASSERT(a_engine_swept, (dlv_ready || eng_rsp_ready) |-> eng_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rel_room, rq_in_valid |-> (32'(rq_count_q) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_rel_out_room, rq_rd_pend_q |-> rq_out_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rel_owed_max, 32'(owed_q) <= POOL, clk_i, rst_ni)
  `HRM_ASSERT(a_rel_queued_owed,
              (32'(rq_count_q) + 32'(rq_rd_pend_q) + 32'(rq_out_level)) <= 32'(owed_q), clk_i,
              rst_ni)
  `HRM_ASSERT(
      a_pull_desc,
      (rx_valid_i && first && is_pull) |-> ((DESC_W + 1)'(rx_meta_i.desc) < (DESC_W + 1)'(POOL)),
      clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_req, req_valid_o, req_ready_i, {req_data_o, req_keep_o, req_last_o,
                                                          req_meta_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ack, ack_valid_o, ack_ready_i, ack_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rel, rel_valid_o, rel_ready_i, rel_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_conn_o, clk_i, rst_ni)

endmodule
