// =============================================================================
// hrm_fv_free.sv : proof wrapper of the descriptor free list
// =============================================================================

module hrm_fv_free
  import hrm_pkg::*;
#(
    parameter  int unsigned POOL   = 4,
    localparam int unsigned PIDX_W = $clog2(POOL)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              enable_i,
    input logic [  DESC_W:0] reserve_i,
    input logic [  DESC_W:0] tgt_spare_i,
    input logic              push_valid_i,
    input logic [PIDX_W-1:0] push_desc_i,
    input logic              ret_valid_i,
    input logic [PIDX_W-1:0] ret_desc_i,
    input logic              ini_ready_i,
    input logic              tgt_ready_i
);

  // Unit ports used: every port of hrm_timer_mgr_free
  logic ini_valid, tgt_valid, ret_req;
  logic [1:0] ini_held;
  logic [PIDX_W-1:0] ini_desc, tgt_desc;
  logic [DESC_W:0] free_count;

  hrm_timer_mgr_free #(
      .POOL  (POOL),
      .PIDX_W(PIDX_W)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (enable_i),
      .reserve_i   (reserve_i),
      .tgt_spare_i (tgt_spare_i),
      .ret_req_o   (ret_req),
      .ret_valid_i (ret_valid_i),
      .ret_desc_i  (ret_desc_i),
      .push_valid_i(push_valid_i),
      .push_desc_i (push_desc_i),
      .ini_valid_o (ini_valid),
      .ini_ready_i (ini_ready_i),
      .ini_desc_o  (ini_desc),
      .tgt_valid_o (tgt_valid),
      .tgt_ready_i (tgt_ready_i),
      .tgt_desc_o  (tgt_desc),
      .free_count_o(free_count),
      .ini_held_o  (ini_held)
  );

  // ===========================================================================
  // Reset at the first cycle
  // ===========================================================================

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  // ===========================================================================
  // Ownership record
  // ===========================================================================

  logic [POOL-1:0] owned_q;
  logic ini_take, tgt_take;

  assign ini_take = ini_valid && ini_ready_i;
  assign tgt_take = tgt_valid && tgt_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      if (push_valid_i) owned_q[push_desc_i] <= 1'b0;
      if (ret_valid_i) owned_q[ret_desc_i] <= 1'b0;
      if (ini_take) owned_q[ini_desc] <= 1'b1;
      if (tgt_take) owned_q[tgt_desc] <= 1'b1;
    end
  end

  logic [DESC_W:0] owned_count;

  always_comb begin
    owned_count = '0;
    for (int unsigned i = 0; i < POOL; i++) begin
      owned_count = owned_count + (DESC_W + 1)'(owned_q[i]);
    end
  end

  // ===========================================================================
  // Input rules
  // ===========================================================================

  // Only an owned descriptor is freed, at most one per cycle. One is given
  // back only in the cycle after a request, and is neither freed then nor
  // given back twice.
  logic ret_asked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_asked_q <= 1'b0;
    end else begin
      ret_asked_q <= ret_req;
    end
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (push_valid_i) assume (owned_q[push_desc_i]);
    if (ret_valid_i) assume (ret_asked_q && owned_q[ret_desc_i]);
    if (ret_valid_i && push_valid_i) assume (ret_desc_i != push_desc_i);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      assert (!(ini_take && owned_q[ini_desc]));
      assert (!(tgt_take && owned_q[tgt_desc]));
      assert (!(ini_take && tgt_take && (ini_desc == tgt_desc)));
      assert (!(ini_valid && tgt_valid && (ini_desc == tgt_desc)));
      assert (32'(free_count) == POOL - 32'(owned_count) - 32'(ini_held));
    end
  end

endmodule
