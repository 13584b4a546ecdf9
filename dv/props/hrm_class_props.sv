// =============================================================================
// hrm_class_props.sv : nothing lost or duplicated in a class buffer
// =============================================================================

module hrm_class_props
  import hrm_pkg::*;
#(
    parameter  int unsigned DATA_W = 256,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned BYTES  = DATA_W / 8,
    localparam int unsigned NB_W   = $clog2(BYTES + 1),
    localparam int unsigned BEAT_W = $clog2(DEPTH + 1)
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      wr_valid_i,
    input logic         [DATA_W-1:0] wr_data_i,
    input logic                      done_valid_i,
    input rx_pkt_meta_t              done_meta_i,
    input logic         [BEAT_W-1:0] done_beats_i,
    input logic                      out_valid_o,
    input logic                      out_ready_i,
    input logic         [DATA_W-1:0] out_data_o,
    input logic         [ BYTES-1:0] out_keep_o,
    input logic                      out_last_o,
    input rx_pkt_meta_t              out_meta_o
);

  typedef struct packed {
    rx_pkt_meta_t      meta;
    logic [BEAT_W-1:0] beats;
  } rec_t;

  // Beats and records written and not yet out, in order
  logic [DATA_W-1:0] beats[$];
  rec_t recs[$];
  int unsigned xfers;

  logic out_fire, out_beat, beat_ok, meta_ok, length_ok, known;

  assign out_fire = out_valid_o && out_ready_i;
  assign out_beat = out_fire && (out_keep_o != '0);

  always_comb begin
    known     = (recs.size() != 0);
    meta_ok   = known && (out_meta_o == recs[0].meta);
    beat_ok   = !out_beat || ((beats.size() != 0) && (out_data_o == beats[0]));
    length_ok = 1'b1;
    if (known && out_last_o) begin
      length_ok = ((xfers + 1) == ((recs[0].beats == '0) ? 1 : 32'(recs[0].beats)));
    end else if (known) begin
      length_ok = ((xfers + 1) < 32'(recs[0].beats));
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats.delete();
      recs.delete();
      xfers = 0;
    end else begin
      if (out_beat && (beats.size() != 0)) void'(beats.pop_front());
      if (out_fire) begin
        xfers = out_last_o ? 0 : xfers + 1;
        if (out_last_o && known) void'(recs.pop_front());
      end
      if (wr_valid_i) beats.push_back(wr_data_i);
      if (done_valid_i) recs.push_back('{meta: done_meta_i, beats: done_beats_i});
    end
  end

  a_class_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> meta_ok);
  a_class_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_beat |-> beat_ok);
  a_class_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire |-> length_ok);

endmodule
