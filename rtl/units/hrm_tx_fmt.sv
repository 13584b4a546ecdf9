// =============================================================================
// hrm_tx_fmt.sv : header builder, payload fetch and transmit formatter
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN      = 1024,
    parameter int unsigned POOL          = 1024,
    parameter int unsigned DATA_W        = 256,
    parameter int unsigned MTU           = 9216,
    parameter int unsigned READ_CREDIT_B = 32768,
    parameter int unsigned READ_BURSTS   = 64
) (
    input logic            clk_i,
    input logic            rst_ni,
    // Time of the next cycle: send times are those of the cycle in which
    // a first beat is first presented
    input logic [TS_W-1:0] ts_next_i,

    // Flow labels written into the scheduler's parameter RAM
    input logic        label_wr_valid_i,
    input conn_t       label_wr_conn_i,
    input flow_label_t label_wr_data_i,

    // Packets from the scheduler
    input  logic    cmd_valid_i,
    output logic    cmd_ready_o,
    input  tx_cmd_t cmd_i,

    // Control packets: 0 ack_gen, 1 ack_proc
    input  logic      [1:0] ctrl_valid_i,
    output logic      [1:0] ctrl_ready_o,
    input  ctrl_pkt_t [1:0] ctrl_i,

    // Descriptor store
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    input  desc_conv_t   st_rsp_conv_i,
    output logic         time_wr_valid_o,
    output desc_t        time_wr_desc_o,
    output desc_time_t   time_wr_data_o,

    // AXI4 read master
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    output logic              m_axi_arid_o,
    output logic [ADDR_W-1:0] m_axi_araddr_o,
    output logic [       7:0] m_axi_arlen_o,
    output logic [       2:0] m_axi_arsize_o,
    output logic [       1:0] m_axi_arburst_o,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o,
    input  logic              m_axi_rid_i,
    input  logic [DATA_W-1:0] m_axi_rdata_i,
    input  logic [       1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,

    // AXI4-Stream to the security engine
    output logic                     tx_tvalid_o,
    input  logic                     tx_tready_i,
    output logic      [  DATA_W-1:0] tx_tdata_o,
    output logic      [DATA_W/8-1:0] tx_tkeep_o,
    output logic                     tx_tlast_o,
    output tx_tuser_t                tx_tuser_o,

    // Last beat of a packet built from a command, and of a control packet
    output logic       cmd_sent_o,
    output logic [1:0] ctrl_sent_o,

    // After a packet's last host read
    output logic     done_valid_o,
    input  logic     done_ready_i,
    output tx_done_t done_o,

    // Send-in-progress reference drops
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Sizes and job records
  // ===========================================================================

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned LB = $clog2(BYTES);
  localparam int unsigned BEAT_W = $clog2(((MTU > 4096) ? MTU : 4096) / BYTES + 3);
  localparam int unsigned JOB_HDR_W = 416;
  localparam int unsigned CMD_DEPTH = 2;
  localparam int unsigned SRD_DEPTH = 4;  // static reads in flight
  localparam int unsigned RCMD_DEPTH = 8;
  // A payload job holds at least one burst, and jobs without payload wait
  // behind them in command order, so the job queues hold half as many again
  localparam int unsigned JOB_DEPTH = READ_BURSTS + READ_BURSTS / 2;
  localparam int unsigned DONE_DEPTH = 8;
  // The stream runs ahead of the read side over jobs without payload, so
  // up to JOB_DEPTH stamped jobs can wait behind a full done queue
  localparam int unsigned STAMP_W = $clog2(JOB_DEPTH + DONE_DEPTH + 1);
  localparam int unsigned CTRL_RUN = 4;
  localparam int unsigned INFL_W = $clog2(SRD_DEPTH + 3);
  localparam int unsigned JCNT_W = $clog2(JOB_DEPTH + 2);
  localparam int unsigned RJCNT_W = $clog2(JOB_DEPTH + 1);
  localparam int unsigned RCNT_W = $clog2(RCMD_DEPTH + 1);
  localparam int unsigned SUM_W = JCNT_W + 1;
  localparam int unsigned PKT_W = BEAT_W + LB + 1;
  localparam int unsigned COMMIT_W = $clog2(READ_CREDIT_B + MTU + 1);

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [BEAT_W-1:0] beats;
  } rcmd_t;

  typedef struct packed {
    desc_t             desc;
    conn_t             conn;
    desc_kind_e        kind;
    logic              pay;
    logic [BEAT_W-1:0] beats;
    logic [LB-1:0]     rot;
    logic [LB-1:0]     thr;
    logic              skip;
    logic              flush;
  } rjob_t;

  typedef struct packed {
    logic [JOB_HDR_W-1:0] hdr;
    logic                 pay;
    logic [BEAT_W-1:0]    lastk;
    logic [LB:0]          last_bytes;
    desc_t                desc;
    conn_t                conn;
    logic                 retx;
  } ojob_t;

  typedef struct packed {
    desc_t desc;
    conn_t conn;
    logic  err;
  } done_t;

  // Ports take transfers from the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Command intake and static descriptor read
  // ===========================================================================

  logic                              cmd_in_ready;
  logic                              cmd_valid;
  tx_cmd_t                           cmd_head;
  logic                              wait_in_ready;
  logic                              wait_valid;
  tx_cmd_t                           wait_head;
  logic                              st_rd_take;
  logic    [             INFL_W-1:0] infl_q;
  logic                              reserve_ok;
  logic                              build_push;
  logic    [             JCNT_W-1:0] ojob_count;
  logic    [            RJCNT_W-1:0] rjob_count;
  logic    [             RCNT_W-1:0] rcmd_count;
  logic    [$clog2(CMD_DEPTH+1)-1:0] unused_cmd_count;
  logic    [$clog2(SRD_DEPTH+1)-1:0] unused_wait_count;
  logic                              commit_open_q;

  hrm_fifo #(
      .DEPTH(CMD_DEPTH),
      .WIDTH($bits(tx_cmd_t))
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i && active_q),
      .in_ready_o (cmd_in_ready),
      .in_data_i  (cmd_i),
      .out_valid_o(cmd_valid),
      .out_ready_i(st_rd_take),
      .out_data_o (cmd_head),
      .count_o    (unused_cmd_count)
  );

  assign cmd_ready_o = cmd_in_ready && active_q;

  // A read is issued only with room reserved in every job queue, so the
  // response, which has no backpressure, always finds space.
  assign reserve_ok = (SUM_W'(infl_q) + SUM_W'(ojob_count) < SUM_W'(JOB_DEPTH))
                   && (SUM_W'(infl_q) + SUM_W'(rjob_count) < SUM_W'(JOB_DEPTH))
                   && (SUM_W'(infl_q) + SUM_W'(rcmd_count) < SUM_W'(RCMD_DEPTH));

  assign st_rd_valid_o = cmd_valid && wait_in_ready && reserve_ok && commit_open_q;
  assign st_rd_desc_o = cmd_head.desc;
  assign st_rd_take = st_rd_valid_o && st_rd_ready_i;

  hrm_fifo #(
      .DEPTH(SRD_DEPTH),
      .WIDTH($bits(tx_cmd_t))
  ) u_wait_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (st_rd_take),
      .in_ready_o (wait_in_ready),
      .in_data_i  (cmd_head),
      .out_valid_o(wait_valid),
      .out_ready_i(st_rsp_valid_i),
      .out_data_o (wait_head),
      .count_o    (unused_wait_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      infl_q <= '0;
    end else begin
      infl_q <= infl_q + INFL_W'(st_rd_take) - INFL_W'(build_push);
    end
  end

  // ===========================================================================
  // Header and geometry build
  // ===========================================================================

  logic                        job_valid;
  logic        [   ADDR_W-1:0] job_addr;
  logic                        job_pay;
  logic        [   BEAT_W-1:0] job_rbeats;
  logic        [       LB-1:0] job_rot;
  logic        [       LB-1:0] job_thr;
  logic                        job_skip;
  logic                        job_flush;
  logic        [JOB_HDR_W-1:0] job_hdr;
  logic        [   BEAT_W-1:0] job_lastk;
  logic        [         LB:0] job_last_bytes;
  desc_t                       job_desc;
  conn_t                       job_conn;
  logic                        job_retx;
  desc_kind_e                  job_kind;

  hrm_tx_fmt_hdr #(
      .POOL  (POOL),
      .DATA_W(DATA_W),
      .MTU   (MTU)
  ) u_hdr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .in_valid_i      (st_rsp_valid_i),
      .cmd_i           (wait_head),
      .st_i            (st_rsp_data_i),
      .conv_i          (st_rsp_conv_i),
      .job_valid_o     (job_valid),
      .job_addr_o      (job_addr),
      .job_pay_o       (job_pay),
      .job_rbeats_o    (job_rbeats),
      .job_rot_o       (job_rot),
      .job_thr_o       (job_thr),
      .job_skip_o      (job_skip),
      .job_flush_o     (job_flush),
      .job_hdr_o       (job_hdr),
      .job_lastk_o     (job_lastk),
      .job_last_bytes_o(job_last_bytes),
      .job_desc_o      (job_desc),
      .job_conn_o      (job_conn),
      .job_retx_o      (job_retx),
      .job_kind_o      (job_kind)
  );

  assign build_push = job_valid;

  // ===========================================================================
  // Commitment ahead of the wire
  // ===========================================================================

  logic [   PKT_W-1:0] build_bytes;
  logic [   PKT_W-1:0] sent_bytes;
  logic [COMMIT_W-1:0] commit_q;
  logic [COMMIT_W-1:0] commit_d;
  logic [COMMIT_W-1:0] credit_q;

  // A descriptor read holds MTU bytes until its packet is built, and the
  // packet holds its wire bytes until its first beat is presented. Credits
  // return one cycle late, which only delays the next read.
  assign build_bytes = (PKT_W'(job_lastk) << LB) + PKT_W'(job_last_bytes);
  assign commit_d = commit_q + (st_rd_take ? COMMIT_W'(MTU) : '0) - credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q      <= '0;
      commit_q      <= '0;
      commit_open_q <= 1'b1;
    end else begin
      credit_q      <= (time_wr_valid_o ? COMMIT_W'(sent_bytes) : '0)
                     + (build_push ? COMMIT_W'(MTU) - COMMIT_W'(build_bytes) : '0);
      commit_q      <= commit_d;
      commit_open_q <= commit_d < COMMIT_W'(READ_CREDIT_B);
    end
  end

  // ===========================================================================
  // Job queues: host reads, read data order, stream order
  // ===========================================================================

  rcmd_t rcmd_in;
  rcmd_t rcmd_head;
  logic  rcmd_in_ready;
  logic  rcmd_valid;
  logic  rcmd_ready;
  rjob_t rjob_in;
  rjob_t rjob_head;
  logic  rjob_in_ready;
  logic  rjob_valid;
  logic  rjob_ready;
  ojob_t ojob_in;
  ojob_t ojob_head;
  logic  ojob_valid;
  logic  ojob_ready;

  assign rcmd_in = '{addr: job_addr, beats: job_rbeats};

  assign rjob_in = '{
          desc: job_desc,
          conn: job_conn,
          kind: job_kind,
          pay: job_pay,
          beats: job_rbeats,
          rot: job_rot,
          thr: job_thr,
          skip: job_skip,
          flush: job_flush
      };

  assign ojob_in = '{
          hdr: job_hdr,
          pay: job_pay,
          lastk: job_lastk,
          last_bytes: job_last_bytes,
          desc: job_desc,
          conn: job_conn,
          retx: job_retx
      };

  hrm_fifo #(
      .DEPTH(RCMD_DEPTH),
      .WIDTH($bits(rcmd_t))
  ) u_rcmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid && job_pay),
      .in_ready_o (rcmd_in_ready),
      .in_data_i  (rcmd_in),
      .out_valid_o(rcmd_valid),
      .out_ready_i(rcmd_ready),
      .out_data_o (rcmd_head),
      .count_o    (rcmd_count)
  );

  hrm_fifo_ram #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(rjob_t))
  ) u_rjob_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid),
      .in_ready_o (rjob_in_ready),
      .in_data_i  (rjob_in),
      .out_valid_o(rjob_valid),
      .out_ready_i(rjob_ready),
      .out_data_o (rjob_head),
      .count_o    (rjob_count)
  );

  hrm_tx_fmt_jobq #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(ojob_t))
  ) u_ojob_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (job_valid),
      .in_data_i  (ojob_in),
      .out_valid_o(ojob_valid),
      .out_ready_i(ojob_ready),
      .out_data_o (ojob_head),
      .count_o    (ojob_count)
  );

  // ===========================================================================
  // AXI4 read engine
  // ===========================================================================

  logic r_beat;
  logic r_last;

  assign r_beat = m_axi_rvalid_i && m_axi_rready_o;
  assign r_last = r_beat && m_axi_rlast_i;

  hrm_tx_fmt_read #(
      .DATA_W       (DATA_W),
      .MTU          (MTU),
      .READ_CREDIT_B(READ_CREDIT_B),
      .READ_BURSTS  (READ_BURSTS)
  ) u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (rcmd_valid),
      .job_ready_o    (rcmd_ready),
      .job_addr_i     (rcmd_head.addr),
      .job_beats_i    (rcmd_head.beats),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .r_beat_i       (r_beat),
      .r_last_i       (r_last)
  );

  // ===========================================================================
  // Realignment
  // ===========================================================================

  logic              done_push;
  logic              done_in_ready;
  logic              done_err;
  logic              start;
  logic              pay_valid;
  logic              pay_ready;
  logic [DATA_W-1:0] pay_data;
  logic              pay_first;
  logic              pay_last;
  logic              pay_err;

  hrm_tx_fmt_align #(
      .DATA_W(DATA_W),
      .MTU   (MTU)
  ) u_align (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .active_i      (active_q),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .m_axi_rdata_i (m_axi_rdata_i),
      .m_axi_rresp_i (m_axi_rresp_i),
      .job_valid_i   (rjob_valid),
      .job_ready_o   (rjob_ready),
      .job_pay_i     (rjob_head.pay),
      .job_beats_i   (rjob_head.beats),
      .job_rot_i     (rjob_head.rot),
      .job_thr_i     (rjob_head.thr),
      .job_skip_i    (rjob_head.skip),
      .job_flush_i   (rjob_head.flush),
      .done_valid_o  (done_push),
      .done_ready_i  (done_in_ready),
      .done_err_o    (done_err),
      .start_o       (start),
      .pay_valid_o   (pay_valid),
      .pay_ready_i   (pay_ready),
      .pay_data_o    (pay_data),
      .pay_first_o   (pay_first),
      .pay_last_o    (pay_last),
      .pay_err_o     (pay_err)
  );

  // ===========================================================================
  // Stream assembly
  // ===========================================================================

  hrm_tx_fmt_out #(
      .NUM_CONN(NUM_CONN),
      .DATA_W  (DATA_W),
      .MTU     (MTU),
      .CTRL_RUN(CTRL_RUN)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .active_i        (active_q),
      .ts_next_i       (ts_next_i),
      .label_wr_valid_i(label_wr_valid_i),
      .label_wr_conn_i (label_wr_conn_i),
      .label_wr_data_i (label_wr_data_i),
      .ctrl_valid_i    (ctrl_valid_i),
      .ctrl_ready_o    (ctrl_ready_o),
      .ctrl_i          (ctrl_i),
      .job_valid_i     (ojob_valid),
      .job_ready_o     (ojob_ready),
      .job_hdr_i       (ojob_head.hdr),
      .job_pay_i       (ojob_head.pay),
      .job_lastk_i     (ojob_head.lastk),
      .job_last_bytes_i(ojob_head.last_bytes),
      .job_desc_i      (ojob_head.desc),
      .job_conn_i      (ojob_head.conn),
      .job_retx_i      (ojob_head.retx),
      .start_i         (start),
      .pay_valid_i     (pay_valid),
      .pay_ready_o     (pay_ready),
      .pay_data_i      (pay_data),
      .pay_first_i     (pay_first),
      .pay_last_i      (pay_last),
      .pay_err_i       (pay_err),
      .tx_tvalid_o     (tx_tvalid_o),
      .tx_tready_i     (tx_tready_i),
      .tx_tdata_o      (tx_tdata_o),
      .tx_tkeep_o      (tx_tkeep_o),
      .tx_tlast_o      (tx_tlast_o),
      .tx_tuser_o      (tx_tuser_o),
      .cmd_sent_o      (cmd_sent_o),
      .ctrl_sent_o     (ctrl_sent_o),
      .time_wr_valid_o (time_wr_valid_o),
      .time_wr_desc_o  (time_wr_desc_o),
      .time_wr_data_o  (time_wr_data_o),
      .sent_bytes_o    (sent_bytes),
      .stat_inc_o      (stat_inc_o)
  );

  // ===========================================================================
  // Read completion, reference drop and error event
  // ===========================================================================

  done_t                               done_in;
  done_t                               done_head;
  logic                                done_valid;
  logic                                done_pop;
  logic                                head_ok;
  logic                                err_add;
  logic                                err_merged;
  logic                                merged_q;
  logic                                head_ref_valid;
  logic                                eq_ref_valid;
  ref_msg_t                            eq_ref;
  logic                                ref_eq_sel;
  logic                                ref_hold_q;
  logic                                ref_hold_eq_q;
  logic     [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;
  logic     [             STAMP_W-1:0] stamped_q;
  logic                                err_valid_q;
  err_evt_t                            err_q;

  assign done_in = '{desc: rjob_head.desc, conn: rjob_head.conn, err: done_err};

  hrm_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(done_t))
  ) u_done_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_in),
      .out_valid_o(done_valid),
      .out_ready_i(done_pop),
      .out_data_o (done_head),
      .count_o    (unused_done_count)
  );

  // The send time is written as the first beat leaves, which may follow
  // the last host read. The head waits for it, so the reference is dropped
  // after the last access to the descriptor and a freed descriptor never
  // takes a late time write. Reads and time writes come in command order,
  // so a count of the writes pairs them.
  assign head_ok        = done_valid && (stamped_q != '0);

  // A read error moves to the error queue at once, because its report waits
  // for the acknowledgment processor, whose retransmissions may wait here.
  // The queue keeps the send reference until the report is taken, unless
  // the descriptor is already there.
  assign err_add        = head_ok && done_head.err && !merged_q;
  assign head_ref_valid = head_ok && (!done_head.err || merged_q);

  hrm_tx_fmt_errq #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL)
  ) u_errq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .add_valid_i (err_add),
      .add_desc_i  (done_head.desc),
      .add_conn_i  (done_head.conn),
      .add_merged_o(err_merged),
      .rpt_valid_o (done_valid_o),
      .rpt_ready_i (done_ready_i),
      .rpt_o       (done_o),
      .ref_valid_o (eq_ref_valid),
      .ref_ready_i (ref_ready_i && ref_eq_sel),
      .ref_o       (eq_ref)
  );

  // Reference drops of the head and of the error queue share the port, and
  // a drop once presented stays until taken
  assign ref_eq_sel  = ref_hold_q ? ref_hold_eq_q : !head_ref_valid;
  assign ref_valid_o = ref_eq_sel ? eq_ref_valid : head_ref_valid;
  assign ref_o       = ref_eq_sel ? eq_ref : '{desc: done_head.desc, kind: REF_SEND, take: 1'b0};
  assign done_pop    = (err_add && !err_merged) || (head_ref_valid && !ref_eq_sel && ref_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merged_q      <= 1'b0;
      ref_hold_q    <= 1'b0;
      ref_hold_eq_q <= 1'b0;
    end else begin
      if (done_pop) begin
        merged_q <= 1'b0;
      end else if (err_add) begin
        merged_q <= 1'b1;
      end
      ref_hold_q    <= ref_valid_o && !ref_ready_i;
      ref_hold_eq_q <= ref_eq_sel;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamped_q <= '0;
    end else begin
      stamped_q <= stamped_q + STAMP_W'(time_wr_valid_o) - STAMP_W'(done_pop);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q       <= '0;
    end else begin
      err_valid_q <= done_push && done_in_ready && done_err;
      if (done_push && done_in_ready && done_err) begin
        err_q <= '{
            kind: EVT_HOST_READ,
            conn: rjob_head.conn,
            info: {2'(rjob_head.kind), 12'(rjob_head.desc)}
        };
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o       = err_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_done, done_valid_o, done_ready_i, done_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, st_rsp_valid_i |-> wait_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_infl_bound, infl_q <= INFL_W'(SRD_DEPTH + 2), clk_i, rst_ni)
  `HRM_ASSERT(a_rcmd_room, job_valid && job_pay |-> rcmd_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rjob_room, job_valid |-> rjob_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_ojob_room, job_valid |-> (ojob_count < JCNT_W'(JOB_DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_build_bytes, job_valid |-> (build_bytes <= PKT_W'(MTU)), clk_i, rst_ni)
  `HRM_ASSERT(a_commit_bound, int'(commit_q) < READ_CREDIT_B + MTU, clk_i, rst_ni)
  `HRM_ASSERT(a_commit_credit, credit_q <= commit_q, clk_i, rst_ni)
  `HRM_ASSERT(a_stamped_range, int'(stamped_q) <= JOB_DEPTH + DONE_DEPTH, clk_i, rst_ni)
  `HRM_ASSERT(a_rid, m_axi_rvalid_i |-> (m_axi_rid_i == 1'b0), clk_i, rst_ni)
  `HRM_ASSERT(a_merged_err, merged_q |-> (done_valid && done_head.err), clk_i, rst_ni)
  `HRM_ASSERT_KNOWN(a_valid_known, {st_rd_valid_o, m_axi_arvalid_o, tx_tvalid_o, done_valid_o,
                                    ref_valid_o, err_valid_o}, clk_i, rst_ni)

endmodule
