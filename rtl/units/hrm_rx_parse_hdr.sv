// =============================================================================
// hrm_rx_parse_hdr.sv : receive beat intake and header decode
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_hdr
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned DATA_W   = 256,
    parameter  int unsigned MTU      = 9216,
    localparam int unsigned BYTES    = DATA_W / 8
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [TS_W-1:0] ts_i,
    input logic            init_done_i,

    input  logic                   rx_tvalid_i,
    output logic                   rx_tready_o,
    input  logic      [DATA_W-1:0] rx_tdata_i,
    input  logic      [ BYTES-1:0] rx_tkeep_i,
    input  logic                   rx_tlast_i,
    input  rx_tuser_t              rx_tuser_i,

    // Data, request and RESYNC packets, at their last beat
    output logic      pkt_valid_o,
    input  logic      pkt_ready_i,
    output rx_pinfo_t pkt_o,

    // ACK and NACK packets, at their last beat
    output logic     ctrl_valid_o,
    input  logic     ctrl_ready_i,
    output rx_ctrl_t ctrl_o,

    // Payload beats, realigned to byte 0
    output logic              hold_valid_o,
    input  logic              hold_ready_i,
    output logic [DATA_W-1:0] hold_data_o,
    output logic              hold_last_o,

    // Control packets dropped here
    output logic        ctrl_sec_drop_o,
    output logic        ctrl_bad_drop_o,
    output logic [23:0] ctrl_index_o,
    output logic        rx_pkt_o
);

  localparam int unsigned HDR_MAX = HDR_EACK_B;
  localparam int unsigned IN_W = DATA_W + BYTES + 2 + TIME_W;
  // Payload offset inside its first beat
  localparam int unsigned OFF = HDR_DATA_B % BYTES;
  localparam int unsigned HALF = DATA_W / 2;
  localparam int unsigned BIDX_W = 3;
  localparam int unsigned NB_W = $clog2(BYTES + 1);
  localparam int unsigned CONN_IW = $clog2(NUM_CONN);
  // Bytes still owed by a packet, signed so an overrun shows
  localparam int unsigned REM_W = 18;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic in_ready, in_valid, in_pop;
  logic [  IN_W-1:0] in_out;
  logic [DATA_W-1:0] beat_data;
  logic [ BYTES-1:0] beat_keep;
  logic beat_last, beat_sec;
  time_t       beat_time;
  logic  [1:0] unused_in_level;

  // The beat in use comes from the head register, so the decode starts from
  // a flop rather than from a read select
  hrm_fifo_head #(
      .DEPTH(2),
      .WIDTH(IN_W)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rx_tvalid_i && init_done_i),
      .in_ready_o (in_ready),
      .in_data_i  ({rx_tdata_i, rx_tkeep_i, rx_tlast_i, rx_tuser_i.sec_err, ts_i[TIME_W-1:0]}),
      .out_valid_o(in_valid),
      .out_ready_i(in_pop),
      .out_data_o (in_out),
      .count_o    (unused_in_level)
  );

  assign rx_tready_o = in_ready && init_done_i;
  assign {beat_data, beat_keep, beat_last, beat_sec, beat_time} = in_out;

  // ===========================================================================
  // Packet state
  // ===========================================================================

  logic        [   BIDX_W-1:0] bidx_q;  // beat index, saturating
  logic        [HDR_MAX*8-1:0] hbuf_q;  // header bytes in wire order
  logic                        sec_q;
  logic                        done_q;  // header complete on an earlier beat
  logic                        route_q;  // later beats go to the hold FIFO
  logic                        flush_q;  // one realigned tail beat owed
  logic                        over_q;  // more bytes than the header announced
  logic signed [    REM_W-1:0] rem_q;  // bytes owed from the next beat on
  time_t                       arrival_q;
  logic pkt_sent_q, ctrl_sent_q, hold_sent_q;

  // Header bytes seen so far, this beat included
  logic [HDR_MAX*8-1:0] hbuf;
  always_comb begin
    hbuf = hbuf_q;
    for (int unsigned k = 0; k < HDR_MAX; k++) begin
      if ((k / BYTES) == int'(bidx_q)) begin
        hbuf[8*k+:8] = beat_data[8*(k%BYTES)+:8];
      end
    end
  end

  // Type and header size from byte 4
  logic [7:0] type_byte;
  logic is_ctrl, is_data, has_pay;
  int unsigned hdr_bytes;

  assign type_byte = hbuf[8*4+:8];

  always_comb begin
    is_ctrl   = 1'b0;
    is_data   = 1'b0;
    has_pay   = 1'b0;
    hdr_bytes = HDR_SHORT_B;
    case (type_byte)
      PKT_PUSH_DATA, PKT_PULL_DATA: begin
        is_data   = 1'b1;
        has_pay   = 1'b1;
        hdr_bytes = HDR_DATA_B;
      end
      PKT_PULL_REQ: begin
        is_data   = 1'b1;
        hdr_bytes = HDR_DATA_B;
      end
      PKT_RESYNC: begin
        is_data = 1'b1;
      end
      PKT_BACK, PKT_NACK: begin
        is_ctrl = 1'b1;
      end
      PKT_EACK: begin
        is_ctrl   = 1'b1;
        hdr_bytes = HDR_EACK_B;
      end
      default: ;
    endcase
  end

  logic hdr_ends_here, hdr_end;

  assign hdr_ends_here = ((int'(bidx_q) + 1) * BYTES >= hdr_bytes);
  assign hdr_end       = !done_q && hdr_ends_here;

  // ===========================================================================
  // Decode
  // ===========================================================================

  // Struct images, MSB is byte 0
  logic        [HDR_DATA_B*8-1:0] img_data;
  logic        [HDR_EACK_B*8-1:0] img_ctrl;
  hdr_data_t                      hd;
  hdr_resync_t                    hr;
  logic                           sec;

  always_comb begin
    for (int unsigned k = 0; k < HDR_DATA_B; k++) begin
      img_data[8*(HDR_DATA_B-1-k)+:8] = hbuf[8*k+:8];
    end
    img_ctrl = '0;
    for (int unsigned k = 0; k < HDR_EACK_B; k++) begin
      if (k < hdr_bytes) img_ctrl[8*(hdr_bytes-1-k)+:8] = hbuf[8*k+:8];
    end
  end

  assign hd  = hdr_data_t'(img_data);
  assign hr  = hdr_resync_t'(img_data[HDR_DATA_B*8-1-:HDR_SHORT_B*8]);
  assign sec = sec_q || beat_sec;

  // Byte count. The type and length sit in the first beat, so the count
  // owed is known there and counted down by whole beats.
  logic [NB_W-1:0] nbytes;
  logic signed [REM_W-1:0] rem_cur;
  logic size_bad;

  always_comb begin
    nbytes = '0;
    for (int unsigned i = 0; i < BYTES; i++) begin
      if (beat_keep[i]) nbytes = NB_W'(i + 1);
    end
  end

  always_comb begin
    if (bidx_q == '0) begin
      rem_cur = REM_W'(hdr_bytes) + (has_pay ? REM_W'(hd.base.length) : '0);
    end else begin
      rem_cur = rem_q;
    end
  end

  // On the first beat the length is compared with the beat's own bytes less
  // the header, which keeps the add off the path to the handshakes
  logic size_bad_first;
  assign size_bad_first = has_pay ?
      (REM_W'(hd.base.length) != (REM_W'(nbytes) - REM_W'(HDR_DATA_B))) :
      (REM_W'(nbytes) != REM_W'(hdr_bytes));
  assign size_bad = (bidx_q == '0) ? size_bad_first : (over_q || (rem_q != REM_W'(nbytes)));

  logic bad_conn, bad_len, bad_win, bad_hdr, pay_ok;
  assign bad_conn = (hd.base.dst_cid.index >= 24'(NUM_CONN));
  assign bad_len  = has_pay && (hd.base.length > 16'(MTU - HDR_DATA_B));

  // Window field against the type
  always_comb begin
    case (type_byte)
      PKT_PUSH_DATA: bad_win = (hd.base.flags.window != WIN_DATA);
      PKT_PULL_REQ:  bad_win = (hd.base.flags.window != WIN_REQ);
      PKT_PULL_DATA: bad_win = (hd.base.flags.window != WIN_PDATA);
      PKT_RESYNC: begin
        bad_win = hr.flags.full_resync ? (2'(hr.flags.window) != 2'd0) :
            (2'(hr.flags.window) == 2'd3);
      end
      default:       bad_win = (2'(hd.base.flags.window) == 2'd3);
    endcase
  end

  assign bad_hdr = bad_conn || bad_len || bad_win;
  // Payload goes to the hold FIFO only for a packet still good at its header
  assign pay_ok  = is_data && has_pay && !bad_hdr && !sec;

  // ===========================================================================
  // Beat routing
  // ===========================================================================

  logic need_pkt, need_ctrl, need_hold, held, beat_done;
  logic [DATA_W-1:0] hold_data, flush_data;
  logic hold_last;
  logic flush_next;
  logic in_size;

  // A beat past the announced size is not held, so a packet never takes
  // more of the hold FIFO than its header allows
  assign in_size   = !over_q && (rem_cur > REM_W'(BYTES));
  assign need_pkt  = beat_last && is_data;
  assign need_ctrl = beat_last && is_ctrl && !sec && !size_bad && !bad_conn && !bad_win;

  if (OFF == 0) begin : g_route_aligned
    assign need_hold  = route_q && (in_size || beat_last);
    assign held       = route_q;
    assign hold_data  = beat_data;
    assign hold_last  = beat_last;
    assign flush_next = 1'b0;
    assign flush_data = '0;
  end else begin : g_route_split
    // The payload starts half way into beat 0, so each beat takes its low
    // half from the previous wire beat, and a tail may need one more beat.
    logic first_tail, upper_bytes;
    logic [HALF-1:0] prev_hi_q, flush_hi_q;

    always_ff @(posedge clk_i) begin
      if (beat_done) prev_hi_q <= beat_data[DATA_W-1:HALF];
      if (beat_done && flush_next) flush_hi_q <= beat_data[DATA_W-1:HALF];
    end

    assign upper_bytes = (beat_keep[BYTES-1:OFF] != '0);
    assign first_tail = hdr_end && pay_ok && beat_last && upper_bytes;
    assign need_hold = (route_q && (in_size || beat_last)) || first_tail;
    assign held = route_q || first_tail;
    assign hold_data  = first_tail ? {{HALF{1'b0}}, beat_data[DATA_W-1:HALF]}
                                   : {beat_data[HALF-1:0], prev_hi_q};
    assign hold_last = first_tail || (beat_last && !upper_bytes);
    assign flush_next = route_q && beat_last && upper_bytes;

    // The tail beat of a packet is written while the next packet's first
    // beat is decoded, so it has a register of its own
    assign flush_data = {{HALF{1'b0}}, flush_hi_q};
  end

  rx_pinfo_t pinfo;
  always_comb begin
    pinfo            = '0;
    pinfo.index      = hd.base.dst_cid.index;
    pinfo.pkt_type   = pkt_type_e'(type_byte);
    pinfo.flags      = hd.base.flags;
    pinfo.gen        = hd.base.dst_cid.gen;
    pinfo.psn        = hd.base.psn;
    pinfo.rsn        = hd.base.rsn;
    pinfo.req_psn    = hr.req_psn;
    pinfo.pdata_psn  = hr.pdata_psn;
    pinfo.kind       = hd.base.kind;
    pinfo.code       = hd.base.code;
    pinfo.handle     = hd.base.handle;
    pinfo.src_handle = hd.src_handle;
    pinfo.len        = len_t'(hd.base.length);
    pinfo.t1         = hd.base.timestamp;
    pinfo.ulp_hdr    = hd.ulp_hdr;
    pinfo.arrival    = (bidx_q == '0) ? beat_time : arrival_q;
    pinfo.hold       = held;
    if (sec) begin
      pinfo.noreq = NOREQ_SEC;
    end else if (size_bad || bad_hdr) begin
      pinfo.noreq = NOREQ_BAD;
    end else begin
      pinfo.noreq = NOREQ_NONE;
    end
  end

  // Each output of a beat is sent once; the beat leaves when all are sent
  logic pkt_fire, ctrl_fire, hold_fire;

  // A beat that needs no hold FIFO write proceeds beside a tail beat
  assign pkt_valid_o = in_valid && !(flush_q && need_hold) && need_pkt && !pkt_sent_q;
  assign ctrl_valid_o = in_valid && !(flush_q && need_hold) && need_ctrl && !ctrl_sent_q;
  assign hold_valid_o = flush_q || (in_valid && need_hold && !hold_sent_q);

  assign pkt_fire = pkt_valid_o && pkt_ready_i;
  assign ctrl_fire = ctrl_valid_o && ctrl_ready_i;
  assign hold_fire = hold_valid_o && hold_ready_i;

  assign beat_done = in_valid && !(flush_q && need_hold) &&
                     (!need_pkt || pkt_sent_q || pkt_ready_i) &&
                     (!need_ctrl || ctrl_sent_q || ctrl_ready_i) &&
                     (!need_hold || hold_sent_q || hold_ready_i);
  assign in_pop = beat_done;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign pkt_o = pinfo;
  assign ctrl_o.conn = conn_t'(hd.base.dst_cid.index[CONN_IW-1:0]);
  assign ctrl_o.arrival = (bidx_q == '0) ? beat_time : arrival_q;
  assign ctrl_o.hdr = img_ctrl;

  assign hold_data_o = flush_q ? flush_data : hold_data;
  assign hold_last_o = flush_q || hold_last;

  assign ctrl_sec_drop_o = beat_done && beat_last && !is_data && sec;
  assign ctrl_bad_drop_o = beat_done && beat_last && !is_data && !sec && !need_ctrl;
  assign ctrl_index_o = hd.base.dst_cid.index;
  assign rx_pkt_o = beat_done && (bidx_q == '0);

  // ===========================================================================
  // State update
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bidx_q      <= '0;
      sec_q       <= 1'b0;
      done_q      <= 1'b0;
      route_q     <= 1'b0;
      flush_q     <= 1'b0;
      over_q      <= 1'b0;
      rem_q       <= '0;
      arrival_q   <= '0;
      pkt_sent_q  <= 1'b0;
      ctrl_sent_q <= 1'b0;
      hold_sent_q <= 1'b0;
    end else begin
      if (flush_q && hold_ready_i) flush_q <= 1'b0;
      if (beat_done) begin
        pkt_sent_q  <= 1'b0;
        ctrl_sent_q <= 1'b0;
        hold_sent_q <= 1'b0;
        if (bidx_q == '0) arrival_q <= beat_time;
        if (beat_last) begin
          bidx_q  <= '0;
          sec_q   <= 1'b0;
          done_q  <= 1'b0;
          route_q <= 1'b0;
          over_q  <= 1'b0;
          if (flush_next) flush_q <= 1'b1;
        end else begin
          if (bidx_q != '1) bidx_q <= bidx_q + 1'b1;
          sec_q  <= sec;
          rem_q  <= rem_cur - REM_W'(BYTES);
          over_q <= over_q || !in_size;
          if (hdr_end) begin
            done_q  <= 1'b1;
            route_q <= pay_ok;
          end
        end
      end else begin
        if (pkt_fire) pkt_sent_q <= 1'b1;
        if (ctrl_fire) ctrl_sent_q <= 1'b1;
        if (hold_fire && !flush_q) hold_sent_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_done) begin
      hbuf_q <= hbuf;
    end
  end

  `HRM_ASSERT_HANDSHAKE(a_pkt, pkt_valid_o, pkt_ready_i, pkt_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctrl, ctrl_valid_o, ctrl_ready_i, ctrl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_hold, hold_valid_o, hold_ready_i, {hold_data_o, hold_last_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT(a_no_ready_before_init, !init_done_i |-> !rx_tready_o, clk_i, rst_ni)
  `HRM_ASSERT(a_flush_alone, (beat_done && flush_next) |-> !flush_q, clk_i, rst_ni)
  `HRM_ASSERT(a_keep_contiguous, (in_valid && !beat_last) |-> (beat_keep == '1), clk_i, rst_ni)

endmodule
