// =============================================================================
// hrm_ack_props.sv : ACK bound after a coalescing threshold
// =============================================================================

module hrm_ack_props
  import hrm_pkg::*;
#(
    parameter int unsigned DATA_WIN = 128,
    parameter int unsigned REQ_WIN  = 32,
    parameter int unsigned BOUND    = 24,
    localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic      [         1:0] req_valid_i,
    input logic      [         1:0] req_ready_o,
    input ack_req_t  [         1:0] req_i,
    input logic                     ctx_req_valid_o,
    input logic                     ctx_req_ready_i,
    input conn_t                    ctx_req_conn_o,
    input logic                     ctx_rsp_valid_i,
    input logic      [RX_CTX_W-1:0] ctx_rsp_data_i,
    input logic                     pkt_valid_o,
    input logic                     pkt_ready_i,
    input ctrl_pkt_t                pkt_o
);

  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  // Connections of the reads in flight, in order
  conn_t read_conn[$];
  conn_t rsp_conn;
  word_t rsp_word;

  assign rsp_word = word_t'(ctx_rsp_data_i);

  always_comb begin
    rsp_conn = '0;
    if (read_conn.size() != 0) rsp_conn = read_conn[0];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_conn.delete();
    end else begin
      if (ctx_rsp_valid_i && (read_conn.size() != 0)) void'(read_conn.pop_front());
      if (ctx_req_valid_o && ctx_req_ready_i) read_conn.push_back(ctx_req_conn_o);
    end
  end

  // One threshold request followed at a time. Cycles in which the formatter
  // or the store holds ready low are not counted, as the proof assumes both
  // answer at once.
  logic track_q, waiting_q, start, ack_out, stall, gone;
  conn_t track_conn_q;
  int unsigned age_q;

  assign start = !track_q && req_valid_i[0] && !waiting_q && (req_i[0].reason == AR_THRESHOLD);
  assign ack_out = pkt_valid_o && pkt_ready_i && (pkt_o.conn == track_conn_q) &&
                   (pkt_o.pkt_type != PKT_NACK);
  assign stall = (pkt_valid_o && !pkt_ready_i) || (ctx_req_valid_o && !ctx_req_ready_i);
  assign gone = ctx_rsp_valid_i && (rsp_conn == track_conn_q) && (rsp_word.c.state != CONN_OPEN);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q      <= 1'b0;
      waiting_q    <= 1'b0;
      track_conn_q <= '0;
      age_q        <= 0;
    end else begin
      waiting_q <= req_valid_i[0] && !req_ready_o[0];
      if (start) begin
        track_q      <= 1'b1;
        track_conn_q <= req_i[0].conn;
        age_q        <= 0;
      end else if (track_q) begin
        track_q <= !ack_out && !gone;
        age_q   <= age_q + (stall ? 0 : 1);
      end
    end
  end

  a_ack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> (age_q < BOUND));

endmodule
