// =============================================================================
// hrm_rx_class_buf.sv : receive class buffer, payload and packet records
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_class_buf
  import hrm_pkg::*;
#(
    parameter int unsigned DATA_W  = 256,
    parameter int unsigned DEPTH   = 1024,   // payload beats
    parameter int unsigned MDEPTH  = 32,     // packets
    localparam int unsigned BYTES  = DATA_W / 8,
    localparam int unsigned NB_W   = $clog2(BYTES + 1),
    localparam int unsigned BEAT_W = $clog2(DEPTH + 1),
    localparam int unsigned META_W = $bits(rx_pkt_meta_t)
) (
    input logic clk_i,
    input logic rst_ni,

    // Payload beats of the packet being written
    input logic              wr_valid_i,
    input logic [DATA_W-1:0] wr_data_i,

    // Packet complete: its record, beat count and bytes in the last beat
    input logic                      done_valid_i,
    input rx_pkt_meta_t              done_meta_i,
    input logic         [BEAT_W-1:0] done_beats_i,
    input logic         [  NB_W-1:0] done_nbytes_i,

    // Class stream; a packet without payload is one transfer with no bytes
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output logic         [DATA_W-1:0] out_data_o,
    output logic         [ BYTES-1:0] out_keep_o,
    output logic                      out_last_o,
    output rx_pkt_meta_t              out_meta_o,

    // Space given back
    output logic beat_free_o,
    output logic pkt_free_o
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned MAW = $clog2(MDEPTH);
  localparam int unsigned LEN_FIFO_W = BEAT_W + NB_W;
  localparam int unsigned OUT_W = DATA_W + NB_W + 1;

  // ===========================================================================
  // Write side
  // ===========================================================================

  logic [ AW-1:0] wr_ptr_q;
  logic [MAW-1:0] mwr_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q  <= '0;
      mwr_ptr_q <= '0;
    end else begin
      if (wr_valid_i) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (done_valid_i) mwr_ptr_q <= mwr_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Storage
  // ===========================================================================

  logic data_re, meta_re;
  logic [    AW-1:0] rd_ptr_q;
  logic [   MAW-1:0] mrd_ptr_q;
  logic [DATA_W-1:0] data_rd;
  logic [META_W-1:0] meta_rd;

  hrm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_W)
  ) u_data (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (data_re),
      .raddr_i(rd_ptr_q),
      .rdata_o(data_rd),
      .we_i   (wr_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(wr_data_i)
  );

  hrm_ram_1r1w #(
      .DEPTH(MDEPTH),
      .WIDTH(META_W)
  ) u_meta (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (meta_re),
      .raddr_i(mrd_ptr_q),
      .rdata_o(meta_rd),
      .we_i   (done_valid_i),
      .waddr_i(mwr_ptr_q),
      .wdata_i(done_meta_i)
  );

  // Beat counts of complete packets
  logic len_valid, len_pop, len_ready;
  logic [      LEN_FIFO_W-1:0] len_out;
  logic [$clog2(MDEPTH+1)-1:0] unused_len_level;
  logic [          BEAT_W-1:0] len_beats;
  logic [            NB_W-1:0] len_nbytes;

  hrm_fifo #(
      .DEPTH(MDEPTH),
      .WIDTH(LEN_FIFO_W)
  ) u_len (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_valid_i),
      .in_ready_o (len_ready),
      .in_data_i  ({done_beats_i, done_nbytes_i}),
      .out_valid_o(len_valid),
      .out_ready_i(len_pop),
      .out_data_o (len_out),
      .count_o    (unused_len_level)
  );

  assign {len_beats, len_nbytes} = len_out;

  // ===========================================================================
  // Read side: one beat or one empty packet per cycle into the output stage
  // ===========================================================================

  logic              active_q;
  logic [BEAT_W-1:0] left_q;
  logic [  NB_W-1:0] nbytes_q;
  logic issue, issue_first, issue_last;
  logic rd_pending_q, rd_first_q, rd_last_q, rd_empty_q;
  logic [NB_W-1:0] rd_nbytes_q;
  logic [1:0] dq_count, mq_count;
  logic dq_ready, mq_ready, dq_valid, mq_valid;
  logic [OUT_W-1:0] dq_out;
  logic can_beat, can_first;

  // Room for everything in flight, so the output stage never overflows
  assign can_beat    = (3'(dq_count) + 3'(rd_pending_q)) < 3'd3;
  assign can_first   = can_beat && ((3'(mq_count) + 3'(rd_pending_q && rd_first_q)) < 3'd3);

  assign issue_first = !active_q && len_valid && can_first;
  assign issue       = issue_first || (active_q && can_beat);
  assign issue_last  = issue_first ? (len_beats <= BEAT_W'(1)) : (left_q == BEAT_W'(1));

  assign len_pop     = issue_first;
  assign meta_re     = issue_first;
  assign data_re     = issue && !(issue_first && (len_beats == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      left_q       <= '0;
      nbytes_q     <= '0;
      rd_ptr_q     <= '0;
      mrd_ptr_q    <= '0;
      rd_pending_q <= 1'b0;
      rd_first_q   <= 1'b0;
      rd_last_q    <= 1'b0;
      rd_empty_q   <= 1'b0;
      rd_nbytes_q  <= '0;
    end else begin
      rd_pending_q <= issue;
      rd_first_q   <= issue_first;
      rd_last_q    <= issue_last;
      rd_empty_q   <= issue_first && (len_beats == '0);
      if (issue_first) begin
        mrd_ptr_q <= mrd_ptr_q + 1'b1;
        nbytes_q  <= len_nbytes;
        left_q    <= len_beats - BEAT_W'(len_beats != '0);
        active_q  <= (len_beats > BEAT_W'(1));
        rd_nbytes_q <= (len_beats <= BEAT_W'(1)) ? len_nbytes : NB_W'(BYTES);
      end else if (issue) begin
        left_q      <= left_q - 1'b1;
        active_q    <= (left_q > BEAT_W'(1));
        rd_nbytes_q <= (left_q == BEAT_W'(1)) ? nbytes_q : NB_W'(BYTES);
      end
      if (data_re) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  // ===========================================================================
  // Output stage: beats and the record of the packet at the head
  // ===========================================================================

  logic            out_fire;
  logic [NB_W-1:0] out_nbytes;

  hrm_fifo #(
      .DEPTH(3),
      .WIDTH(OUT_W)
  ) u_out_data (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_pending_q),
      .in_ready_o (dq_ready),
      .in_data_i  ({rd_empty_q ? '0 : data_rd, rd_nbytes_q, rd_last_q}),
      .out_valid_o(dq_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (dq_out),
      .count_o    (dq_count)
  );

  hrm_fifo #(
      .DEPTH(3),
      .WIDTH(META_W)
  ) u_out_meta (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_pending_q && rd_first_q),
      .in_ready_o (mq_ready),
      .in_data_i  (meta_rd),
      .out_valid_o(mq_valid),
      .out_ready_i(out_fire && out_last_o),
      .out_data_o (out_meta_o),
      .count_o    (mq_count)
  );

  assign out_valid_o = dq_valid;
  assign {out_data_o, out_nbytes, out_last_o} = dq_out;
  assign out_fire = out_valid_o && out_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) begin
      out_keep_o[i] = (NB_W'(i) < out_nbytes);
    end
  end

  assign beat_free_o = data_re;
  assign pkt_free_o  = meta_re;

  // ===========================================================================
  // Checks
  // ===========================================================================

  logic [ AW:0] used_q;
  logic [MAW:0] pkts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      pkts_q <= '0;
    end else begin
      used_q <= used_q + (AW + 1)'(wr_valid_i) - (AW + 1)'(data_re);
      pkts_q <= pkts_q + (MAW + 1)'(done_valid_i) - (MAW + 1)'(meta_re);
    end
  end

  `HRM_ASSERT(a_data_room, wr_valid_i |-> (used_q < (AW + 1)'(DEPTH)), clk_i, rst_ni)
  `HRM_ASSERT(a_pkt_room, done_valid_i |-> (len_ready && (pkts_q < (MAW + 1)'(MDEPTH))), clk_i,
              rst_ni)
  `HRM_ASSERT(a_out_room, rd_pending_q |-> dq_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_meta_room, (rd_pending_q && rd_first_q) |-> mq_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_meta_present, dq_valid |-> mq_valid, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_out, out_valid_o, out_ready_i, {out_data_o, out_keep_o, out_last_o,
                                                          out_meta_o}, clk_i, rst_ni)

endmodule
