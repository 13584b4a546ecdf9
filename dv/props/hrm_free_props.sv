// =============================================================================
// hrm_free_props.sv : ownership checks of the descriptor free list
// =============================================================================

module hrm_free_props
  import hrm_pkg::*;
#(
    parameter int unsigned POOL   = 1024,
    parameter int unsigned PIDX_W = $clog2(POOL)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_valid_i,
    input logic [PIDX_W-1:0] push_desc_i,
    input logic              ret_valid_i,
    input logic [PIDX_W-1:0] ret_desc_i,
    input logic              ini_valid_o,
    input logic              ini_ready_i,
    input logic [PIDX_W-1:0] ini_desc_o,
    input logic              tgt_valid_o,
    input logic              tgt_ready_i,
    input logic [PIDX_W-1:0] tgt_desc_o,
    input logic [  DESC_W:0] free_count_o,
    input logic [       1:0] ini_held_o
);

  logic [POOL-1:0] owned_q;
  logic [DESC_W:0] owned_count_q;
  logic ini_take, tgt_take;

  assign ini_take = ini_valid_o && ini_ready_i;
  assign tgt_take = tgt_valid_o && tgt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q       <= '0;
      owned_count_q <= '0;
    end else begin
      if (push_valid_i) owned_q[push_desc_i] <= 1'b0;
      if (ret_valid_i) owned_q[ret_desc_i] <= 1'b0;
      if (ini_take) owned_q[ini_desc_o] <= 1'b1;
      if (tgt_take) owned_q[tgt_desc_o] <= 1'b1;
      owned_count_q <= owned_count_q + (DESC_W + 1)'(ini_take) + (DESC_W + 1)'(tgt_take) -
                       (DESC_W + 1)'(push_valid_i) - (DESC_W + 1)'(ret_valid_i);
    end
  end

  // Input rules: only an owned descriptor is freed or given back
  a_free_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_i |-> owned_q[push_desc_i]);
  a_free_ret_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ret_valid_i |-> owned_q[ret_desc_i] && !(push_valid_i && (push_desc_i == ret_desc_i)));

  a_free_ini_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ini_take |-> !owned_q[ini_desc_o]);
  a_free_tgt_new :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tgt_take |-> !owned_q[tgt_desc_o]);
  a_free_offers_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ini_valid_o && tgt_valid_o) |-> (ini_desc_o != tgt_desc_o));
  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    32'(free_count_o) == POOL - 32'(owned_count_q) - 32'(ini_held_o));

endmodule
