// =============================================================================
// hrm_win_props.sv : run-length checks of the window advance
// =============================================================================

module hrm_win_props #(
    parameter  int unsigned WIN   = 128,
    localparam int unsigned IDX_W = $clog2(WIN)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic [  WIN-1:0] bits_i,
    input logic [IDX_W-1:0] start_i,
    input logic [IDX_W-1:0] pos_o,
    input logic             carry_o,
    input logic [  WIN-1:0] clear_o
);

  logic [  WIN-1:0] bits_q;
  logic [IDX_W-1:0] start_q;
  logic live_q, check;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    bits_q  <= bits_i;
    start_q <= start_i;
  end

  // Reference: set bits counted from the start, circularly
  logic [  WIN-1:0] run_ref;
  logic [IDX_W-1:0] pos_ref;
  logic all_set, open;

  always_comb begin
    run_ref = '0;
    open    = 1'b1;
    pos_ref = start_q;
    for (int unsigned k = 0; k < WIN; k++) begin
      if (open && bits_q[IDX_W'(32'(start_q)+k)]) begin
        run_ref[IDX_W'(32'(start_q)+k)] = 1'b1;
      end else if (open) begin
        open    = 1'b0;
        pos_ref = IDX_W'(32'(start_q) + k);
      end
    end
  end

  assign all_set = (bits_q == '1);

  // The units feed the advance every cycle and use its result only after a
  // store response, so cycles with unknown inputs are skipped
  assign check   = live_q && !$isunknown({bits_q, start_q});

  // Bits passed were set, and the run stops at the first clear bit
  a_win_run_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> ((clear_o & ~bits_q) == '0));
  a_win_run_stop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check |-> (all_set || !bits_q[pos_o]));
  a_win_run_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check |-> ((clear_o == run_ref) && (all_set || (pos_o == pos_ref))));
  a_win_carry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    check |-> (carry_o == (all_set || (pos_o < start_q))));

endmodule
