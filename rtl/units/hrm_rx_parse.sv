// =============================================================================
// hrm_rx_parse.sv : receive parser, window check and admission
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned MTU       = 9216,
    parameter  int unsigned TGT_SLOTS = 64,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,
    input logic            init_done_i,

    // AXI4-Stream from the security engine
    input  logic                     rx_tvalid_i,
    output logic                     rx_tready_o,
    input  logic      [  DATA_W-1:0] rx_tdata_i,
    input  logic      [DATA_W/8-1:0] rx_tkeep_i,
    input  logic                     rx_tlast_i,
    input  rx_tuser_t                rx_tuser_i,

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

    // Admission credits: target descriptors and push delivery slots
    input  logic             tgt_alloc_valid_i,
    output logic             tgt_alloc_ready_o,
    input  desc_t            tgt_alloc_desc_i,
    output logic  [DESC_W:0] tgt_alloc_spare_o,
    input  logic             tgt_ret_req_i,
    output logic             tgt_ret_valid_o,
    output desc_t            tgt_ret_desc_o,
    input  logic             push_slot_ret_i,

    // Target requests class
    output logic                        tgt_valid_o,
    input  logic                        tgt_ready_i,
    output logic         [  DATA_W-1:0] tgt_data_o,
    output logic         [DATA_W/8-1:0] tgt_keep_o,
    output logic                        tgt_last_o,
    output rx_pkt_meta_t                tgt_meta_o,
    output logic                        tgt_ack_req_o,
    output logic                        tgt_probe_o,

    // Pull data class
    output logic                        pd_valid_o,
    input  logic                        pd_ready_i,
    output logic         [  DATA_W-1:0] pd_data_o,
    output logic         [DATA_W/8-1:0] pd_keep_o,
    output logic                        pd_last_o,
    output rx_pkt_meta_t                pd_meta_o,
    output logic                        pd_ack_req_o,

    // Packets admitted to the target class, a free-running count
    output logic [7:0] tgt_admits_o,

    // ACK and NACK class
    output logic     ctrl_valid_o,
    input  logic     ctrl_ready_i,
    output rx_ctrl_t ctrl_o,

    // Immediate ACKs, thresholds and admission NACKs
    output logic     ack_valid_o,
    input  logic     ack_ready_i,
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

  import hrm_rx_parse_pkg::*;

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned PAY_BEATS = (2 * (MTU - HDR_DATA_B) + BYTES - 1) / BYTES;
  localparam int unsigned CLS_BEATS = 2 ** $clog2(PAY_BEATS);
  localparam int unsigned CLS_PKTS = 32;
  // The hold FIFO keeps a whole packet until its last beat, when sec_err is
  // final, plus the beats of the next packet that arrive while the first
  // waits for admission
  localparam int unsigned HOLD_PKT = (MTU - HDR_DATA_B + BYTES - 1) / BYTES + 2;
  localparam int unsigned HOLD_SLACK = 32;
  localparam int unsigned HOLD_DEPTH = 2 ** $clog2(HOLD_PKT + HOLD_SLACK);
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned ROOM_W = $clog2(OUT_DEPTH + 1);
  // A packet drains from its last beat on, for as many cycles as it took to
  // arrive, and the packets behind it wait in the dispatch queue. Every
  // admitted packet holds a class record until it has drained, so a queue
  // with an entry per record never fills.
  localparam int unsigned DISP_DEPTH = 2 * CLS_PKTS;
  localparam int unsigned DQ_W = $clog2(DISP_DEPTH + 1);
  localparam int unsigned CB_W = $clog2(CLS_BEATS + 1);
  localparam int unsigned NB_W = $clog2(BYTES + 1);

  // ===========================================================================
  // Beat intake and header decode
  // ===========================================================================

  logic hp_valid, hp_ready, pk_valid, pk_ready;
  rx_pinfo_t hp, pk;
  logic [2:0] unused_pk_level;
  logic cq_in_valid, cq_in_ready;
  rx_ctrl_t       cq_in;
  logic     [2:0] unused_ctrl_level;
  logic hd_valid, hd_ready, hd_last;
  logic [DATA_W-1:0] hd_data;
  logic ctrl_sec_drop, ctrl_bad_drop, rx_pkt;
  logic [23:0] ctrl_index;

  hrm_rx_parse_hdr #(
      .NUM_CONN(NUM_CONN),
      .DATA_W  (DATA_W),
      .MTU     (MTU)
  ) u_hdr (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ts_i           (ts_i),
      .init_done_i    (init_done_i),
      .rx_tvalid_i    (rx_tvalid_i),
      .rx_tready_o    (rx_tready_o),
      .rx_tdata_i     (rx_tdata_i),
      .rx_tkeep_i     (rx_tkeep_i),
      .rx_tlast_i     (rx_tlast_i),
      .rx_tuser_i     (rx_tuser_i),
      .pkt_valid_o    (hp_valid),
      .pkt_ready_i    (hp_ready),
      .pkt_o          (hp),
      .ctrl_valid_o   (cq_in_valid),
      .ctrl_ready_i   (cq_in_ready),
      .ctrl_o         (cq_in),
      .hold_valid_o   (hd_valid),
      .hold_ready_i   (hd_ready),
      .hold_data_o    (hd_data),
      .hold_last_o    (hd_last),
      .ctrl_sec_drop_o(ctrl_sec_drop),
      .ctrl_bad_drop_o(ctrl_bad_drop),
      .ctrl_index_o   (ctrl_index),
      .rx_pkt_o       (rx_pkt)
  );

  // Decoded headers ride out short store stalls here
  hrm_fifo #(
      .DEPTH(4),
      .WIDTH($bits(rx_pinfo_t))
  ) u_pkt_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hp_valid),
      .in_ready_o (hp_ready),
      .in_data_i  (hp),
      .out_valid_o(pk_valid),
      .out_ready_i(pk_ready),
      .out_data_o (pk),
      .count_o    (unused_pk_level)
  );

  // ACK and NACK class
  hrm_fifo #(
      .DEPTH(4),
      .WIDTH($bits(rx_ctrl_t))
  ) u_ctrl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cq_in_valid),
      .in_ready_o (cq_in_ready),
      .in_data_i  (cq_in),
      .out_valid_o(ctrl_valid_o),
      .out_ready_i(ctrl_ready_i),
      .out_data_o (ctrl_o),
      .count_o    (unused_ctrl_level)
  );

  // Payload waits here for its admission result
  logic hq_valid, hq_ready, hq_last;
  logic [DATA_W-1:0] hq_data;

  hrm_rx_parse_hold #(
      .DEPTH(HOLD_DEPTH),
      .WIDTH(DATA_W + 1)
  ) u_hold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (hd_valid),
      .in_ready_o (hd_ready),
      .in_data_i  ({hd_data, hd_last}),
      .out_valid_o(hq_valid),
      .out_ready_i(hq_ready),
      .out_data_o ({hq_data, hq_last})
  );

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic dq_in_valid, dq_valid, dq_pop;
  rx_disp_t dq_in, dq;
  logic [ROOM_W-1:0] aq_count, disp_room;
  logic [  DQ_W-1:0] dq_count;
  logic     aq_in_valid;
  ack_req_t aq_in;
  logic tgt_beat_free, tgt_pkt_free, pd_beat_free, pd_pkt_free;
  logic                  adm_err_valid;
  err_evt_t              adm_err;
  logic     [ST_NUM-1:0] adm_stat;

  hrm_rx_parse_admit #(
      .NUM_CONN (NUM_CONN),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .DATA_W   (DATA_W),
      .TGT_SLOTS(TGT_SLOTS),
      .TGT_BEATS(CLS_BEATS),
      .TGT_PKTS (CLS_PKTS),
      .PD_BEATS (CLS_BEATS),
      .PD_PKTS  (CLS_PKTS),
      .INFL     (8),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_admit (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .ts_i             (ts_i),
      .pkt_valid_i      (pk_valid),
      .pkt_ready_o      (pk_ready),
      .pkt_i            (pk),
      .ctx_req_valid_o  (ctx_req_valid_o),
      .ctx_req_ready_i  (ctx_req_ready_i),
      .ctx_req_op_o     (ctx_req_op_o),
      .ctx_req_conn_o   (ctx_req_conn_o),
      .ctx_req_wdata_o  (ctx_req_wdata_o),
      .ctx_rsp_valid_i  (ctx_rsp_valid_i),
      .ctx_rsp_data_i   (ctx_rsp_data_i),
      .ctx_wr_valid_o   (ctx_wr_valid_o),
      .ctx_wr_conn_o    (ctx_wr_conn_o),
      .ctx_wr_data_o    (ctx_wr_data_o),
      .tgt_alloc_valid_i(tgt_alloc_valid_i),
      .tgt_alloc_ready_o(tgt_alloc_ready_o),
      .tgt_alloc_desc_i (tgt_alloc_desc_i),
      .tgt_alloc_spare_o(tgt_alloc_spare_o),
      .tgt_ret_req_i    (tgt_ret_req_i),
      .tgt_ret_valid_o  (tgt_ret_valid_o),
      .tgt_ret_desc_o   (tgt_ret_desc_o),
      .push_slot_ret_i  (push_slot_ret_i),
      .tgt_beat_free_i  (tgt_beat_free),
      .tgt_pkt_free_i   (tgt_pkt_free),
      .pd_beat_free_i   (pd_beat_free),
      .pd_pkt_free_i    (pd_pkt_free),
      .disp_room_i      (disp_room),
      .ack_room_i       (ROOM_W'(OUT_DEPTH) - aq_count),
      .disp_valid_o     (dq_in_valid),
      .disp_o           (dq_in),
      .ack_valid_o      (aq_in_valid),
      .ack_o            (aq_in),
      .err_valid_o      (adm_err_valid),
      .err_o            (adm_err),
      .stat_inc_o       (adm_stat),
      .tgt_beats_o      (tgt_beats_o),
      .tgt_pkts_o       (tgt_pkts_o),
      .pd_beats_o       (pd_beats_o),
      .pd_pkts_o        (pd_pkts_o),
      .push_cred_o      (push_cred_o)
  );

  logic dq_in_ready, aq_in_ready;

  // Target-class admissions, in the order the class buffer delivers them
  logic [7:0] tgt_admits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tgt_admits_q <= '0;
    end else if (dq_in_valid && (dq_in.dest == DEST_TGT)) begin
      tgt_admits_q <= tgt_admits_q + 1'b1;
    end
  end

  assign tgt_admits_o = tgt_admits_q;

  // Refused packets hold no class record and take no entry of the dispatch
  // queue. Each entry carries the number of refused packets ahead of it,
  // whose beats the drain discards first, and the refusals after the last
  // entry are counted apart.
  localparam int unsigned SKIP_MAX = HOLD_DEPTH + 32;
  localparam int unsigned SKIP_W = $clog2(SKIP_MAX + 1);

  logic refuse_in, queue_in, skip_ready, skip_valid;
  logic [SKIP_W-1:0] tail_q, tail_left, dq_skip;
  logic [DQ_W-1:0] unused_skip_level;
  logic tail_dec;

  assign refuse_in = dq_in_valid && (dq_in.dest == DEST_NONE);
  assign queue_in  = dq_in_valid && (dq_in.dest != DEST_NONE);
  assign tail_left = tail_q - SKIP_W'(tail_dec);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (queue_in) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_left + SKIP_W'(refuse_in);
    end
  end

  assign disp_room = (32'(DISP_DEPTH) - 32'(dq_count) > OUT_DEPTH) ? ROOM_W'(OUT_DEPTH) :
                     ROOM_W'(DISP_DEPTH - 32'(dq_count));

  hrm_fifo_ram #(
      .DEPTH(DISP_DEPTH),
      .WIDTH($bits(rx_disp_t))
  ) u_disp_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_in),
      .in_ready_o (dq_in_ready),
      .in_data_i  (dq_in),
      .out_valid_o(dq_valid),
      .out_ready_i(dq_pop),
      .out_data_o (dq),
      .count_o    (dq_count)
  );

  hrm_fifo #(
      .DEPTH(DISP_DEPTH),
      .WIDTH(SKIP_W)
  ) u_skip_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_in),
      .in_ready_o (skip_ready),
      .in_data_i  (tail_left),
      .out_valid_o(skip_valid),
      .out_ready_i(dq_pop),
      .out_data_o (dq_skip),
      .count_o    (unused_skip_level)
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
  // Drain: payload from the hold FIFO into the admitted class
  // ===========================================================================

  // Admission reserved the beats the header promised, so a short packet is
  // padded and the excess of a long one is dropped.
  len_t written_q;
  logic seen_q;
  logic cur_seen, need_w, take_hold, write, done;
  len_t written_next;

  // Beats of refused packets ahead of the head entry, or after the last one
  logic [SKIP_W-1:0] skipped_q;
  logic skipping, discard, discard_end, head_run;

  // An entry on its way through the dispatch queue's RAM is not yet valid at
  // its output, so the tail count applies only to an empty queue
  assign skipping    = dq_valid ? (skipped_q != dq_skip) : ((dq_count == '0) && (tail_q != '0));
  assign discard     = skipping && hq_valid;
  assign discard_end = discard && hq_last;
  assign tail_dec    = discard_end && !dq_valid;
  assign head_run    = dq_valid && !skipping;

  assign cur_seen = seen_q || !dq.hold;
  assign need_w = (dq.dest != DEST_NONE) && (written_q < dq.beats);
  assign take_hold = head_run && !cur_seen && hq_valid;
  assign write = head_run && need_w && (cur_seen || hq_valid);
  assign written_next = written_q + len_t'(write);
  assign done         = head_run && ((dq.dest == DEST_NONE) || (written_next == dq.beats)) &&
                        (cur_seen || (take_hold && hq_last));
  assign hq_ready = take_hold || discard;
  assign dq_pop = done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      seen_q    <= 1'b0;
      skipped_q <= '0;
    end else if (done) begin
      written_q <= '0;
      seen_q    <= 1'b0;
      skipped_q <= '0;
    end else begin
      written_q <= written_next;
      if (take_hold && hq_last) seen_q <= 1'b1;
      if (discard_end && dq_valid) skipped_q <= skipped_q + 1'b1;
    end
  end

  logic [DATA_W-1:0] wr_data;
  assign wr_data = cur_seen ? '0 : hq_data;

  hrm_rx_class_buf #(
      .DATA_W(DATA_W),
      .DEPTH (CLS_BEATS),
      .MDEPTH(CLS_PKTS)
  ) u_tgt_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (write && (dq.dest == DEST_TGT)),
      .wr_data_i    (wr_data),
      .done_valid_i (done && (dq.dest == DEST_TGT)),
      .done_meta_i  (dq.meta),
      .done_beats_i (CB_W'(dq.beats)),
      .done_nbytes_i(NB_W'(dq.nbytes)),
      .out_valid_o  (tgt_valid_o),
      .out_ready_i  (tgt_ready_i),
      .out_data_o   (tgt_data_o),
      .out_keep_o   (tgt_keep_o),
      .out_last_o   (tgt_last_o),
      .out_meta_o   (tgt_meta_o),
      .beat_free_o  (tgt_beat_free),
      .pkt_free_o   (tgt_pkt_free)
  );

  hrm_rx_class_buf #(
      .DATA_W(DATA_W),
      .DEPTH (CLS_BEATS),
      .MDEPTH(CLS_PKTS)
  ) u_pd_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (write && (dq.dest == DEST_PD)),
      .wr_data_i    (wr_data),
      .done_valid_i (done && (dq.dest == DEST_PD)),
      .done_meta_i  (dq.meta),
      .done_beats_i (CB_W'(dq.beats)),
      .done_nbytes_i(NB_W'(dq.nbytes)),
      .out_valid_o  (pd_valid_o),
      .out_ready_i  (pd_ready_i),
      .out_data_o   (pd_data_o),
      .out_keep_o   (pd_keep_o),
      .out_last_o   (pd_last_o),
      .out_meta_o   (pd_meta_o),
      .beat_free_o  (pd_beat_free),
      .pkt_free_o   (pd_pkt_free)
  );

  // Acknowledgment requests ride beside the class records, one per packet
  // from its admission until its last beat is taken
  localparam int unsigned AR_DEPTH = CLS_PKTS + 4;
  localparam int unsigned AR_CW = $clog2(AR_DEPTH + 1);

  logic tar_ready, tar_valid, par_ready, par_valid;
  logic [AR_CW-1:0] unused_tar_level, unused_par_level;

  hrm_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(2)
  ) u_tgt_ack_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done && (dq.dest == DEST_TGT)),
      .in_ready_o (tar_ready),
      .in_data_i  ({dq.probe, dq.ack_req}),
      .out_valid_o(tar_valid),
      .out_ready_i(tgt_valid_o && tgt_ready_i && tgt_last_o),
      .out_data_o ({tgt_probe_o, tgt_ack_req_o}),
      .count_o    (unused_tar_level)
  );

  hrm_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(1)
  ) u_pd_ack_req (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done && (dq.dest == DEST_PD)),
      .in_ready_o (par_ready),
      .in_data_i  (dq.ack_req),
      .out_valid_o(par_valid),
      .out_ready_i(pd_valid_o && pd_ready_i && pd_last_o),
      .out_data_o (pd_ack_req_o),
      .count_o    (unused_par_level)
  );

  // ===========================================================================
  // Statistics and error events
  // ===========================================================================

  // Drops of control packets are counted a cycle later if admission counts
  // the same statistic in that cycle. The strobes leave through a register,
  // because the header decode behind them takes most of the cycle.
  logic [ST_NUM-1:0] hdr_stat, owed_q, stat_now, stat_q;
  logic     hdr_err_q;
  err_evt_t hdr_evt_q;

  always_comb begin
    hdr_stat                = '0;
    hdr_stat[ST_RX_PKTS]    = rx_pkt;
    hdr_stat[ST_SEC_DROP]   = ctrl_sec_drop;
    hdr_stat[ST_STALE_DROP] = ctrl_bad_drop;
  end

  assign stat_now   = adm_stat | hdr_stat | owed_q;
  assign stat_inc_o = stat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q    <= '0;
      stat_q    <= '0;
      hdr_err_q <= 1'b0;
      hdr_evt_q <= '0;
    end else begin
      owed_q <= (adm_stat & hdr_stat) | ((adm_stat | hdr_stat) & owed_q);
      stat_q <= stat_now;
      if (ctrl_sec_drop) begin
        hdr_err_q      <= 1'b1;
        hdr_evt_q      <= '0;
        hdr_evt_q.kind <= EVT_SEC_ERR;
        hdr_evt_q.conn <= conn_t'(ctrl_index[$clog2(NUM_CONN)-1:0]);
      end else if (!adm_err_valid) begin
        hdr_err_q <= 1'b0;
      end
    end
  end

  assign err_valid_o = adm_err_valid || hdr_err_q;
  assign err_o       = adm_err_valid ? adm_err : hdr_evt_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_disp_room, queue_in |-> (dq_in_ready && skip_ready), clk_i, rst_ni)
  `HRM_ASSERT(a_refused_held, refuse_in |-> dq_in.hold, clk_i, rst_ni)
  `HRM_ASSERT(a_skip_bound, refuse_in |-> (32'(tail_left) < SKIP_MAX), clk_i, rst_ni)
  `HRM_ASSERT(a_skip_present, dq_valid |-> skip_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_ack_room, aq_in_valid |-> aq_in_ready, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ack, ack_valid_o, ack_ready_i, ack_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctrl, ctrl_valid_o, ctrl_ready_i, ctrl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tgt, tgt_valid_o, tgt_ready_i, {tgt_data_o, tgt_keep_o, tgt_last_o,
                                                          tgt_meta_o}, clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_ack_req_room, (done && (dq.dest == DEST_TGT)) |-> tar_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_pd_ack_req_room, (done && (dq.dest == DEST_PD)) |-> par_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_ack_req_present, tgt_valid_o |-> tar_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_pd_ack_req_present, pd_valid_o |-> par_valid, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_pd, pd_valid_o, pd_ready_i, {pd_data_o, pd_keep_o, pd_last_o, pd_meta_o},
                        clk_i, rst_ni)
  `HRM_ASSERT(a_no_ready_before_init, !init_done_i |-> !rx_tready_o, clk_i, rst_ni)

endmodule
