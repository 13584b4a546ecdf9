// =============================================================================
// hrm_ack_props.sv : ACK bound after a coalescing threshold
// =============================================================================

module hrm_ack_props
  import hrm_pkg::*;
#(
    parameter  int unsigned DATA_WIN    = 128,
    parameter  int unsigned REQ_WIN     = 32,
    parameter  int unsigned BOUND       = 24,
    parameter  int unsigned TAKEN_BOUND = 16,
    localparam int unsigned RX_CTX_W    = rx_word_bits(REQ_WIN, DATA_WIN)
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

  typedef struct packed {
    logic  tracked;
    logic  turn;
    conn_t conn;
  } read_t;

  // Reads in flight, in order, the followed request's marked
  read_t read_q[$];
  read_t rsp_read;
  word_t rsp_word;
  logic  take, start, turn_q;

  assign rsp_word = word_t'(ctx_rsp_data_i);

  always_comb begin
    rsp_read = '0;
    if (read_q.size() != 0) rsp_read = read_q[0];
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q.delete();
    end else begin
      if (ctx_rsp_valid_i && (read_q.size() != 0)) void'(read_q.pop_front());
      if (ctx_req_valid_o && ctx_req_ready_i) begin
        read_q.push_back('{take, turn_q ^ start, ctx_req_conn_o});
      end
    end
  end

  // One threshold request followed at a time. Cycles in which the formatter
  // or the store holds ready low are not counted, as the proof assumes both
  // answer at once.
  logic track_q, taken_q, waiting_q, ack_out, stall, mine, gone, covered;
  conn_t track_conn_q;
  int unsigned age_q, since_q;

  assign start = !track_q && req_valid_i[0] && !waiting_q && (req_i[0].reason == AR_THRESHOLD);
  assign ack_out = pkt_valid_o && pkt_ready_i && (pkt_o.conn == track_conn_q) &&
                   (pkt_o.pkt_type != PKT_NACK);
  assign stall = (pkt_valid_o && !pkt_ready_i) || (ctx_req_valid_o && !ctx_req_ready_i);
  assign take = (start || (track_q && !taken_q)) && req_ready_o[0];

  // A closed connection owes no ACK. Neither does a read that finds no ack
  // event left unacknowledged, because an ACK built after the request already
  // took the count.
  assign mine = ctx_rsp_valid_i && rsp_read.tracked && (rsp_read.turn == turn_q);
  assign gone = mine && (rsp_word.c.state != CONN_OPEN);
  assign covered = mine && (rsp_word.c.ack_count == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q      <= 1'b0;
      taken_q      <= 1'b0;
      turn_q       <= 1'b0;
      waiting_q    <= 1'b0;
      track_conn_q <= '0;
      age_q        <= 0;
      since_q      <= 0;
    end else begin
      waiting_q <= req_valid_i[0] && !req_ready_o[0];
      if (start) begin
        track_q      <= 1'b1;
        taken_q      <= take;
        turn_q       <= !turn_q;
        track_conn_q <= req_i[0].conn;
        age_q        <= 0;
        since_q      <= 0;
      end else if (track_q) begin
        track_q <= !ack_out && !gone && !covered;
        taken_q <= !ack_out && !gone && !covered && (taken_q || take);
        age_q   <= age_q + (stall ? 0 : 1);
        since_q <= since_q + ((taken_q && !stall) ? 1 : 0);
      end
    end
  end

  a_ack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_q |-> (age_q < BOUND));

  a_ack_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q |-> (since_q < TAKEN_BOUND));

endmodule
