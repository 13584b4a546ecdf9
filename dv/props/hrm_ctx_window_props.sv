// =============================================================================
// hrm_ctx_window_props.sv : window checks of rx_ctx write-backs
// =============================================================================

module hrm_ctx_window_props
  import hrm_pkg::*;
#(
    parameter  int unsigned DATA_WIN = 128,
    parameter  int unsigned REQ_WIN  = 32,
    localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                ctx_wr_valid_o,
    input logic [RX_CTX_W-1:0] ctx_wr_data_o
);

  localparam int unsigned DIDX_W = $clog2(DATA_WIN);
  localparam int unsigned RIDX_W = $clog2(REQ_WIN);

  // Layout of an rx_ctx store word, as the writers declare it
  typedef struct packed {
    rx_ctx_t             c;
    logic [REQ_WIN-1:0]  req;
    logic [DATA_WIN-1:0] ack;
    logic [DATA_WIN-1:0] rx;
    logic [DATA_WIN-1:0] pdata;
  } word_t;

  word_t w;
  logic [DWIN_W-1:0] dwin;
  logic [RWIN_W-1:0] rwin;
  logic data_outside, req_outside;

  assign w = word_t'(ctx_wr_data_o);
  assign dwin = ((w.c.data_win == '0) || (w.c.data_win > DWIN_W'(DATA_WIN))) ?
                DWIN_W'(DATA_WIN) : w.c.data_win;
  assign rwin = ((w.c.req_win == '0) || (w.c.req_win > RWIN_W'(REQ_WIN))) ?
                RWIN_W'(REQ_WIN) : w.c.req_win;

  // Marked positions at or past base + window
  always_comb begin
    data_outside = 1'b0;
    req_outside  = 1'b0;
    for (int unsigned k = 0; k < DATA_WIN; k++) begin
      if ((k >= 32'(dwin)) &&
          (w.ack[DIDX_W'(32'(w.c.data_base[DIDX_W-1:0]) + k)] ||
           w.rx[DIDX_W'(32'(w.c.data_base[DIDX_W-1:0]) + k)])) begin
        data_outside = 1'b1;
      end
    end
    for (int unsigned k = 0; k < REQ_WIN; k++) begin
      if ((k >= 32'(rwin)) && w.req[RIDX_W'(32'(w.c.req_base[RIDX_W-1:0])+k)]) begin
        req_outside = 1'b1;
      end
    end
  end

  // Only open connections keep live bitmaps
  logic open;
  assign open = (w.c.state == CONN_OPEN);

  a_ctx_data_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_wr_valid_o && open) |-> !data_outside);
  a_ctx_req_inside :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_wr_valid_o && open) |-> !req_outside);
  a_ctx_data_base_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_wr_valid_o && open) |-> !w.ack[w.c.data_base[DIDX_W-1:0]]);
  a_ctx_req_base_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ctx_wr_valid_o && open) |-> !w.req[w.c.req_base[RIDX_W-1:0]]);

endmodule
