// =============================================================================
// hrm_fv_class.sv : proof wrapper of the receive class buffer
// =============================================================================

module hrm_fv_class
  import hrm_pkg::*;
#(
    parameter  int unsigned DATA_W = 16,
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned MDEPTH = 2,
    localparam int unsigned BYTES  = DATA_W / 8,
    localparam int unsigned NB_W   = $clog2(BYTES + 1),
    localparam int unsigned BEAT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      wr_valid_i,
    input logic         [DATA_W-1:0] wr_data_i,
    input logic                      done_valid_i,
    input rx_pkt_meta_t              done_meta_i,
    input logic         [BEAT_W-1:0] done_beats_i,
    input logic         [  NB_W-1:0] done_nbytes_i,
    input logic                      out_ready_i
);

  rx_pkt_meta_t meta_free;

  always_comb begin
    meta_free      = '0;
    meta_free.conn = '1;
    meta_free.rsn  = '1;
  end

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Unit ports used: every port of hrm_rx_class_buf
  logic out_valid, out_last, beat_free, pkt_free;
  logic [DATA_W-1:0] out_data;
  logic [BYTES-1:0] out_keep;
  rx_pkt_meta_t out_meta;

  hrm_rx_class_buf #(
      .DATA_W(DATA_W),
      .DEPTH (DEPTH),
      .MDEPTH(MDEPTH)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .wr_valid_i   (wr_valid_i),
      .wr_data_i    (wr_data_i),
      .done_valid_i (done_valid_i),
      .done_meta_i  (done_meta_i),
      .done_beats_i (done_beats_i),
      .done_nbytes_i(done_nbytes_i),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_data),
      .out_keep_o   (out_keep),
      .out_last_o   (out_last),
      .out_meta_o   (out_meta),
      .beat_free_o  (beat_free),
      .pkt_free_o   (pkt_free)
  );

  // ===========================================================================
  // Writer rules: credits, and a record that counts the beats written
  // ===========================================================================

  logic [BEAT_W:0] beats_used_q, cur_beats_q;
  logic [$clog2(MDEPTH+1):0] pkts_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_used_q <= '0;
      pkts_used_q  <= '0;
      cur_beats_q  <= '0;
    end else begin
      beats_used_q <= beats_used_q + (BEAT_W + 1)'(wr_valid_i) - (BEAT_W + 1)'(beat_free);
      pkts_used_q  <= pkts_used_q + 1'(done_valid_i) - 1'(pkt_free);
      cur_beats_q  <= done_valid_i ? '0 : cur_beats_q + (BEAT_W + 1)'(wr_valid_i);
    end
  end

  logic out_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_wait_q <= 1'b0;
    end else begin
      out_wait_q <= out_valid && !out_ready_i;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (wr_valid_i) assume (32'(beats_used_q) < DEPTH);
    if (done_valid_i) begin
      assume (32'(pkts_used_q) < MDEPTH);
      assume ((BEAT_W + 1)'(done_beats_i) == cur_beats_q + (BEAT_W + 1)'(wr_valid_i));
      assume ((done_beats_i == '0) ? (done_nbytes_i == '0) :
              ((done_nbytes_i != '0) && (32'(done_nbytes_i) <= BYTES)));
    end
    if (!done_valid_i) assume (32'(cur_beats_q) + 32'(wr_valid_i) <= DEPTH);

    // Only the connection and RSN of a record vary, which keeps the record
    // RAM small for the solver. Every bit still takes the same path.
    assume ((done_meta_i & ~meta_free) == '0);
  end

  // ===========================================================================
  // One beat and one packet followed through, chosen freely
  // ===========================================================================

  logic [7:0] pick_beat_q, pick_pkt_q;

  always_ff @(posedge clk_i) begin
    pick_beat_q <= pick_beat_q;
    pick_pkt_q  <= pick_pkt_q;
  end

  logic [7:0] in_beats_q, out_beats_q, in_pkts_q, out_pkts_q;
  logic [DATA_W-1:0] beat_data_q;
  rx_pkt_meta_t pkt_meta_q;
  logic [BEAT_W-1:0] pkt_beats_q, pkt_xfers_q;
  logic [NB_W-1:0] pkt_nbytes_q;
  logic out_fire, out_beat;

  assign out_fire = out_valid && out_ready_i;
  assign out_beat = out_fire && (out_keep != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_beats_q  <= '0;
      out_beats_q <= '0;
      in_pkts_q   <= '0;
      out_pkts_q  <= '0;
      pkt_xfers_q <= '0;
    end else begin
      in_beats_q  <= in_beats_q + 8'(wr_valid_i);
      out_beats_q <= out_beats_q + 8'(out_beat);
      in_pkts_q   <= in_pkts_q + 8'(done_valid_i);
      out_pkts_q  <= out_pkts_q + 8'(out_fire && out_last);
      if (out_fire) pkt_xfers_q <= out_last ? '0 : pkt_xfers_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i && (in_beats_q == pick_beat_q)) beat_data_q <= wr_data_i;
    if (done_valid_i && (in_pkts_q == pick_pkt_q)) begin
      pkt_meta_q   <= done_meta_i;
      pkt_beats_q  <= done_beats_i;
      pkt_nbytes_q <= done_nbytes_i;
    end
  end

  // Keep of the last transfer from the byte count
  logic [BYTES-1:0] keep_ref;
  always_comb begin
    for (int unsigned i = 0; i < BYTES; i++) keep_ref[i] = (i < 32'(pkt_nbytes_q));
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      // Beats leave in order, each once, with the data written
      assert (!out_beat || (out_beats_q != in_beats_q));
      if (out_beat && (out_beats_q == pick_beat_q)) assert (out_data == beat_data_q);

      // Packets leave in order, each once, with their record and length
      assert (!out_fire || (out_pkts_q != in_pkts_q));
      if (out_fire && (out_pkts_q == pick_pkt_q)) begin
        assert (out_meta == pkt_meta_q);
        if (out_last) begin
          assert ((pkt_xfers_q + 1'b1) == ((pkt_beats_q == '0) ? BEAT_W'(1) : pkt_beats_q));
          assert (out_keep == keep_ref);
        end else begin
          assert ((pkt_xfers_q + 1'b1) < pkt_beats_q);
          assert (out_keep == '1);
        end
      end

      // Reachability of the pointer wrap of both RAMs
      cover (out_beat && (out_beats_q == 8'(DEPTH + 1)));
      cover (out_fire && out_last && (out_pkts_q == 8'(MDEPTH)));
    end
  end

endmodule
