// =============================================================================
// hrm_tx_fmt_out.sv : packet arbitration, beat assembly and timestamps
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt_out
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned MTU       = 9216,
    parameter  int unsigned CTRL_RUN  = 4,
    localparam int unsigned BYTES     = DATA_W / 8,
    localparam int unsigned LB        = $clog2(BYTES),
    localparam int unsigned BEAT_W    = $clog2(((MTU > 4096) ? MTU : 4096) / BYTES + 3),
    localparam int unsigned JOB_HDR_W = 416,
    localparam int unsigned CIW       = $clog2(NUM_CONN),
    localparam int unsigned PKT_W     = BEAT_W + LB + 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            active_i,
    // Time of the next cycle
    input logic [TS_W-1:0] ts_next_i,

    // Copy of the scheduler's flow labels
    input logic        label_wr_valid_i,
    input conn_t       label_wr_conn_i,
    input flow_label_t label_wr_data_i,

    // Control packets: 0 ack_gen, 1 ack_proc
    input  logic      [1:0] ctrl_valid_i,
    output logic      [1:0] ctrl_ready_o,
    input  ctrl_pkt_t [1:0] ctrl_i,

    // Next data packet in command order
    input  logic                        job_valid_i,
    output logic                        job_ready_o,
    input  logic        [JOB_HDR_W-1:0] job_hdr_i,
    input  logic                        job_pay_i,
    input  logic        [   BEAT_W-1:0] job_lastk_i,
    input  logic        [         LB:0] job_last_bytes_i,
    input  desc_t                       job_desc_i,
    input  conn_t                       job_conn_i,
    input  logic                        job_retx_i,

    // Realigned payload
    input  logic              start_i,
    input  logic              pay_valid_i,
    output logic              pay_ready_o,
    input  logic [DATA_W-1:0] pay_data_i,
    input  logic              pay_first_i,
    input  logic              pay_last_i,
    input  logic              pay_err_i,

    // AXI4-Stream out
    output logic                     tx_tvalid_o,
    input  logic                     tx_tready_i,
    output logic      [  DATA_W-1:0] tx_tdata_o,
    output logic      [DATA_W/8-1:0] tx_tkeep_o,
    output logic                     tx_tlast_o,
    output tx_tuser_t                tx_tuser_o,

    // Last beat of a packet built from a command, and of a control packet
    output logic       cmd_sent_o,
    output logic [1:0] ctrl_sent_o,

    // Send time of a data packet
    output logic                   time_wr_valid_o,
    output desc_t                  time_wr_desc_o,
    output desc_time_t             time_wr_data_o,
    // Wire bytes of the packet whose send time is written
    output logic       [PKT_W-1:0] sent_bytes_o,

    output logic [int'(ST_NUM)-1:0] stat_inc_o
);

  // ===========================================================================
  // Constants and types
  // ===========================================================================

  localparam int unsigned HDR_W = HDR_EACK_B * 8;
  localparam int unsigned SLICES = (HDR_W + DATA_W - 1) / DATA_W;
  localparam int unsigned HBEATS = HDR_DATA_B / BYTES;  // header beats before payload
  localparam int unsigned TAIL = HDR_DATA_B % BYTES;  // header bytes in that beat
  localparam int unsigned TS_BYTE = 16;  // timestamp, bytes 16..23
  localparam int unsigned HOLD_BYTE = 28;  // hold_ns, bytes 28..31
  localparam int unsigned RUN_W = $clog2(CTRL_RUN + 1);
  localparam int unsigned STARTS_W = 4;

  // Statistics carried with a packet
  localparam int unsigned SK_PKT = 0;
  localparam int unsigned SK_RETX = 1;
  localparam int unsigned SK_ACK = 2;
  localparam int unsigned SK_NACK = 3;

  typedef struct packed {
    logic [HDR_W-1:0]  image;
    logic [1:0]        lastk;
    logic [LB:0]       last_bytes;
    logic              hold;
    logic              t1;
    time_t             arrival;
    logic [CIW-1:0]    conn;
    logic [3:0]        stat;
  } cbuf_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  keep;
    logic              last;
    tx_tuser_t         user;
    logic              first;
    logic              ts;       // command packet: insert t1, write its send time
    logic              t1;       // control packet that carries t1 (full RESYNC)
    logic              hold;     // insert hold_ns
    time_t             arrival;
    desc_t             desc;
    logic [PKT_W-1:0]  bytes;
    logic [3:0]        stat;
    logic [1:0]        port;     // control port of the packet, one-hot
  } beat_t;

  function automatic logic [BYTES-1:0] keep_mask(logic [LB:0] count);
    logic [BYTES-1:0] keep;
    for (int unsigned t = 0; t < BYTES; t++) begin
      keep[t] = ((LB + 1)'(t) < count);
    end
    return keep;
  endfunction

  function automatic logic [DATA_W-1:0] byte_mask(logic [BYTES-1:0] keep);
    logic [DATA_W-1:0] mask;
    for (int unsigned t = 0; t < BYTES; t++) begin
      mask[8*t+:8] = {8{keep[t]}};
    end
    return mask;
  endfunction

  // Header byte k sits in TDATA[8k+7:8k], MSB of a field first
  function automatic logic [DATA_W-1:0] stamp(logic [DATA_W-1:0] data_in, logic put_ts,
                                              logic [TS_W-1:0] now);
    logic [DATA_W-1:0] data;
    data = data_in;
    if (put_ts) begin
      for (int unsigned j = 0; j < TS_W / 8; j++) begin
        data[8*(TS_BYTE+j)+:8] = now[8*(TS_W/8-1-j)+:8];
      end
    end
    return data;
  endfunction

  function automatic logic [DATA_W-1:0] put_hold(logic [DATA_W-1:0] data_in, logic put,
                                                 time_t hold);
    logic [DATA_W-1:0] data;
    data = data_in;
    if (put) begin
      for (int unsigned j = 0; j < TIME_W / 8; j++) begin
        data[8*(HOLD_BYTE+j)+:8] = hold[8*(TIME_W/8-1-j)+:8];
      end
    end
    return data;
  endfunction

  localparam logic [DATA_W-1:0] TAIL_MASK = byte_mask(keep_mask((LB + 1)'(TAIL)));

  // ===========================================================================
  // Control packet buffers
  // ===========================================================================

  // A control packet that arrives at an idle boundary with its buffer
  // empty is chosen straight from the port, which saves the buffer cycle
  // on the ACK path. Otherwise it waits in its buffer.
  logic  [1:0] cbuf_valid_q;
  cbuf_t [1:0] cbuf_q;
  cbuf_t [1:0] cand;
  logic  [1:0] cand_valid;
  logic  [1:0] pick_ctrl;

  for (genvar i = 0; i < 2; i++) begin : g_cbuf
    cbuf_t entry;
    logic  eack;

    assign eack = (ctrl_i[i].pkt_type == PKT_EACK);

    always_comb begin
      entry.image = eack ? hdr_to_wire(ctrl_i[i].hdr, HDR_EACK_B) :
          hdr_to_wire(ctrl_i[i].hdr, HDR_SHORT_B);
      entry.lastk = eack ? 2'((HDR_EACK_B - 1) / BYTES) : 2'((HDR_SHORT_B - 1) / BYTES);
      entry.last_bytes = eack ? (LB + 1)'((HDR_EACK_B - 1) % BYTES + 1)
                              : (LB + 1)'((HDR_SHORT_B - 1) % BYTES + 1);
      entry.hold = ctrl_i[i].hold_fix;
      entry.t1 = (ctrl_i[i].pkt_type == PKT_RESYNC);
      entry.arrival = ctrl_i[i].arrival;
      entry.conn = ctrl_i[i].conn[CIW-1:0];
      entry.stat = '0;
      entry.stat[SK_PKT] = 1'b1;
      entry.stat[SK_ACK] = (ctrl_i[i].pkt_type == PKT_BACK) || eack;
      entry.stat[SK_NACK] = (ctrl_i[i].pkt_type == PKT_NACK);
    end

    assign ctrl_ready_o[i] = active_i && (!cbuf_valid_q[i] || pick_ctrl[i]);
    assign cand_valid[i]   = cbuf_valid_q[i] || (active_i && ctrl_valid_i[i]);
    assign cand[i]         = cbuf_valid_q[i] ? cbuf_q[i] : entry;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cbuf_valid_q[i] <= 1'b0;
      end else if (ctrl_ready_o[i]) begin
        cbuf_valid_q[i] <= ctrl_valid_i[i] && !(pick_ctrl[i] && !cbuf_valid_q[i]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (ctrl_valid_i[i] && ctrl_ready_o[i]) begin
        cbuf_q[i] <= entry;
      end
    end
  end

  // ===========================================================================
  // Packet choice at a boundary
  // ===========================================================================

  // Control packets win, except that a data packet waits for at most
  // CTRL_RUN of them in a row. A data packet with payload is ready once
  // its first host beat entered the rotator, so it never holds the
  // stream while its read is outstanding.
  logic                cur_valid_q;
  logic                load_en;
  logic                data_ready;
  logic                use_data;
  logic                pick_data;
  logic [         1:0] grant;
  logic [   RUN_W-1:0] run_q;
  logic [STARTS_W-1:0] starts_q;

  assign data_ready  = job_valid_i && (!job_pay_i || (starts_q != '0));
  assign use_data    = data_ready && ((cand_valid == '0) || (run_q >= RUN_W'(CTRL_RUN)));
  assign pick_data   = load_en && use_data;
  assign pick_ctrl   = load_en ? grant : 2'b00;
  assign job_ready_o = pick_data;

  hrm_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (use_data ? 2'b00 : cand_valid),
      .advance_i(load_en),
      .grant_o  (grant)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q    <= '0;
      starts_q <= '0;
    end else begin
      if (pick_data) begin
        run_q <= '0;
      end else if ((pick_ctrl != '0) && data_ready && (run_q < RUN_W'(CTRL_RUN))) begin
        run_q <= run_q + 1'b1;
      end
      starts_q <= starts_q + STARTS_W'(start_i) - STARTS_W'(pick_data && job_pay_i);
    end
  end

  // ===========================================================================
  // Packet being sent
  // ===========================================================================

  logic                            beat_pay;
  logic                            beat_last;
  logic                            beat_valid;
  logic                            beat_take;
  logic                            ob_ready;
  logic        [       DATA_W-1:0] hdr_slice;
  logic        [       DATA_W-1:0] pay_part;
  beat_t                           beat;
  logic        [SLICES*DATA_W-1:0] cur_image_q;
  logic        [       BEAT_W-1:0] cur_k_q;
  logic        [       BEAT_W-1:0] cur_lastk_q;
  logic        [        BYTES-1:0] cur_keep_q;
  logic                            cur_pay_q;
  logic                            cur_ts_q;
  logic                            cur_t1_q;
  logic                            cur_hold_q;
  time_t                           cur_arrival_q;
  desc_t                           cur_desc_q;
  logic        [        PKT_W-1:0] cur_bytes_q;
  logic        [              3:0] cur_stat_q;
  logic        [              1:0] cur_port_q;
  cbuf_t                           cbuf_sel;
  logic        [              3:0] job_stat;

  assign cbuf_sel = grant[1] ? cand[1] : cand[0];

  always_comb begin
    job_stat          = '0;
    job_stat[SK_PKT]  = 1'b1;
    job_stat[SK_RETX] = job_retx_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_k_q     <= '0;
      cur_lastk_q <= '0;
      cur_keep_q  <= '0;
      cur_pay_q   <= 1'b0;
      cur_ts_q    <= 1'b0;
      cur_t1_q    <= 1'b0;
      cur_hold_q  <= 1'b0;
      cur_stat_q  <= '0;
      cur_port_q  <= '0;
    end else if (load_en) begin
      cur_valid_q <= pick_data || (pick_ctrl != '0);
      cur_k_q     <= '0;
      if (pick_data) begin
        cur_lastk_q <= job_lastk_i;
        cur_keep_q  <= keep_mask(job_last_bytes_i);
        cur_pay_q   <= job_pay_i;
        cur_ts_q    <= 1'b1;
        cur_t1_q    <= 1'b0;
        cur_hold_q  <= 1'b0;
        cur_stat_q  <= job_stat;
        cur_port_q  <= '0;
      end else if (pick_ctrl != '0) begin
        cur_lastk_q <= BEAT_W'(cbuf_sel.lastk);
        cur_keep_q  <= keep_mask(cbuf_sel.last_bytes);
        cur_pay_q   <= 1'b0;
        cur_ts_q    <= 1'b0;
        cur_t1_q    <= cbuf_sel.t1;
        cur_hold_q  <= cbuf_sel.hold;
        cur_stat_q  <= cbuf_sel.stat;
        cur_port_q  <= pick_ctrl;
      end
    end else if (beat_take) begin
      cur_k_q <= cur_k_q + 1'b1;
    end
  end

  // Header image and fields of the packet
  always_ff @(posedge clk_i) begin
    if (pick_data) begin
      cur_image_q                <= '0;
      cur_image_q[JOB_HDR_W-1:0] <= job_hdr_i;
      cur_arrival_q              <= '0;
      cur_desc_q                 <= job_desc_i;
      cur_bytes_q                <= (PKT_W'(job_lastk_i) << LB) + PKT_W'(job_last_bytes_i);
    end else if (pick_ctrl != '0) begin
      cur_image_q            <= '0;
      cur_image_q[HDR_W-1:0] <= cbuf_sel.image;
      cur_arrival_q          <= cbuf_sel.arrival;
      cur_desc_q             <= '0;
      cur_bytes_q            <= '0;
    end
  end

  // ===========================================================================
  // Flow labels
  // ===========================================================================

  // The label is read as the packet is chosen, so every packet, data or
  // control, leaves with its connection's current label, and labels never
  // step back on the wire. The RAM holds its read data until the next
  // choice, past the last beat.
  flow_label_t label;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(FLOW_LABEL_W)
  ) u_label (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (pick_data || (pick_ctrl != '0)),
      .raddr_i(pick_data ? job_conn_i[CIW-1:0] : cbuf_sel.conn),
      .rdata_o(label),
      .we_i   (label_wr_valid_i),
      .waddr_i(label_wr_conn_i[CIW-1:0]),
      .wdata_i(label_wr_data_i)
  );

  // ===========================================================================
  // Beat assembly
  // ===========================================================================

  assign beat_pay   = cur_pay_q && ((HBEATS == 0) || (cur_k_q >= BEAT_W'(HBEATS)));
  assign beat_last  = (cur_k_q == cur_lastk_q);
  assign beat_valid = cur_valid_q && (!beat_pay || pay_valid_i);
  assign beat_take  = beat_valid && ob_ready;
  assign load_en    = !cur_valid_q || (beat_take && beat_last);
  assign pay_ready_o = beat_take && beat_pay;

  always_comb begin
    hdr_slice = '0;
    for (int unsigned s = 0; s < SLICES; s++) begin
      if (cur_k_q == BEAT_W'(s)) begin
        hdr_slice = cur_image_q[s*DATA_W+:DATA_W];
      end
    end
  end

  // The header tail shares the first payload beat
  assign pay_part = (cur_k_q == BEAT_W'(HBEATS)) ? (pay_data_i & ~TAIL_MASK) : pay_data_i;

  always_comb begin
    beat.keep            = beat_last ? cur_keep_q : '1;
    beat.data            = (hdr_slice | (beat_pay ? pay_part : '0)) & byte_mask(beat.keep);
    beat.last            = beat_last;
    beat.user.flow_label = label;
    beat.user.pkt_abort  = beat_last && beat_pay && pay_err_i;
    beat.first           = (cur_k_q == '0);
    beat.ts              = cur_ts_q;
    beat.t1              = cur_t1_q;
    beat.hold            = cur_hold_q;
    beat.arrival         = cur_arrival_q;
    beat.desc            = cur_desc_q;
    beat.bytes           = cur_bytes_q;
    beat.stat            = cur_stat_q;
    beat.port            = cur_port_q;
  end

  // ===========================================================================
  // Output register and skid
  // ===========================================================================

  // The visible register takes t1 and hold_ns as a first beat enters it,
  // from the time of the next cycle, in which the beat is first presented.
  // The hold time waits beside the register and joins TDATA after it, so
  // that the subtract from the time input ends at a register.
  logic  ov_valid_q;
  beat_t ov_q;
  time_t ov_hold_q;
  logic  sk_valid_q;
  beat_t sk_q;
  logic  ov_free;
  logic  ov_load;
  beat_t ov_src;
  beat_t ov_next;

  assign ob_ready = !sk_valid_q;
  assign ov_free  = !ov_valid_q || tx_tready_i;
  assign ov_src   = sk_valid_q ? sk_q : beat;
  assign ov_load  = ov_free && (sk_valid_q || beat_take);

  always_comb begin
    ov_next = ov_src;
    ov_next.data = stamp(ov_src.data, ov_src.first && (ov_src.ts || ov_src.t1), ts_next_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ov_valid_q <= 1'b0;
      sk_valid_q <= 1'b0;
    end else begin
      if (ov_free) begin
        ov_valid_q <= sk_valid_q || beat_take;
        sk_valid_q <= 1'b0;
      end else if (beat_take) begin
        sk_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ov_load) begin
      ov_q      <= ov_next;
      ov_hold_q <= ts_next_i[TIME_W-1:0] - ov_src.arrival;
    end
    if (!ov_free && beat_take) begin
      sk_q <= beat;
    end
  end

  assign tx_tvalid_o = ov_valid_q;
  assign tx_tdata_o  = put_hold(ov_q.data, ov_q.first && ov_q.hold, ov_hold_q);
  assign tx_tkeep_o  = ov_q.keep;
  assign tx_tlast_o  = ov_q.last;
  assign tx_tuser_o  = ov_q.user;

  // ===========================================================================
  // Send time and statistics
  // ===========================================================================

  logic                          tw_valid_q;
  desc_t                         tw_desc_q;
  logic  [            PKT_W-1:0] tw_bytes_q;
  time_t                         tw_sent_q;
  logic  [$bits(stat_inc_o)-1:0] stat_q;
  logic                          tx_end;

  assign tx_end = tx_tvalid_o && tx_tready_i && tx_tlast_o;

  // Only packets built from a command carry t1
  assign cmd_sent_o  = tx_end && ov_q.ts;
  assign ctrl_sent_o = tx_end ? ov_q.port : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tw_valid_q <= 1'b0;
      tw_desc_q  <= '0;
      tw_bytes_q <= '0;
      tw_sent_q  <= '0;
      stat_q     <= '0;
    end else begin
      tw_valid_q <= ov_load && ov_src.first && ov_src.ts;
      if (ov_load && ov_src.first && ov_src.ts) begin
        tw_desc_q  <= ov_src.desc;
        tw_bytes_q <= ov_src.bytes;
        tw_sent_q  <= ts_next_i[TIME_W-1:0];
      end
      stat_q             <= '0;
      stat_q[ST_TX_PKTS] <= tx_end && ov_q.stat[SK_PKT];
      stat_q[ST_RETX]    <= tx_end && ov_q.stat[SK_RETX];
      stat_q[ST_ACK_TX]  <= tx_end && ov_q.stat[SK_ACK];
      stat_q[ST_NACK_TX] <= tx_end && ov_q.stat[SK_NACK];
    end
  end

  assign time_wr_valid_o     = tw_valid_q;
  assign time_wr_desc_o      = tw_desc_q;
  assign sent_bytes_o        = tw_bytes_q;
  assign time_wr_data_o.sent = tw_sent_q;
  assign stat_inc_o          = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_tx, tx_tvalid_o, tx_tready_i, {tx_tdata_o, tx_tkeep_o, tx_tlast_o,
                                                         tx_tuser_o}, clk_i, rst_ni)
  `HRM_ASSERT(a_keep_contig,
              tx_tvalid_o |-> (tx_tkeep_o != '0) && ((tx_tkeep_o & (tx_tkeep_o + 1'b1)) == '0),
              clk_i, rst_ni)
  `HRM_ASSERT(a_keep_full, tx_tvalid_o && !tx_tlast_o |-> (&tx_tkeep_o), clk_i, rst_ni)
  `HRM_ASSERT(a_abort_last, tx_tvalid_o && tx_tuser_o.pkt_abort |-> tx_tlast_o, clk_i, rst_ni)
  `HRM_ASSERT(a_pay_first, pay_ready_o |-> (pay_first_i == (cur_k_q == BEAT_W'(HBEATS))), clk_i,
              rst_ni)
  `HRM_ASSERT(a_pay_last, pay_ready_o |-> (pay_last_i == beat_last), clk_i, rst_ni)
  `HRM_ASSERT(a_pick_onehot, $onehot0({pick_data, pick_ctrl}), clk_i, rst_ni)
  `HRM_ASSERT(a_starts_range, start_i |-> (starts_q != '1), clk_i, rst_ni)
  `HRM_ASSERT(a_starts_known, pick_data && job_pay_i |-> (starts_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_run_limit, run_q <= RUN_W'(CTRL_RUN), clk_i, rst_ni)
  `HRM_ASSERT(a_no_skid_overflow, beat_take |-> !sk_valid_q, clk_i, rst_ni)
  `HRM_ASSERT_KNOWN(a_tvalid_known, tx_tvalid_o, clk_i, rst_ni)

`ifdef HRM_ASSERTIONS
  // Exactly one tlast for every packet started, first beat after it
  logic [2:0] open_q;
  logic       expect_first_q;
  logic       pkt_start;

  assign pkt_start = pick_data || (pick_ctrl != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= '0;
      expect_first_q <= 1'b1;
    end else begin
      open_q <= open_q + 3'(pkt_start) - 3'(tx_end);
      if (tx_tvalid_o && tx_tready_i) begin
        expect_first_q <= tx_tlast_o;
      end
    end
  end

  `HRM_ASSERT(a_tlast_once, tx_end |-> (open_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_open_bound, open_q <= 3'd3, clk_i, rst_ni)
  `HRM_ASSERT(a_first_beat, tx_tvalid_o |-> (ov_q.first == expect_first_q), clk_i, rst_ni)
`endif

endmodule
