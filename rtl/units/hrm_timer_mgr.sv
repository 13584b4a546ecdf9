// =============================================================================
// hrm_timer_mgr.sv : timer wheel, descriptor free list and references
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // Timer commands: 0 ack_proc, 1 tgt_tl, 2 init_tl, 3 ack_gen,
    // 4 tx_sched (retransmission timer at a connection's first send)
    input  logic     [4:0] tmr_valid_i,
    output logic     [4:0] tmr_ready_o,
    input  tmr_cmd_t [4:0] tmr_cmd_i,

    // Expiries by owner: 0 ack_proc (RETX, RNR), 1 tgt_tl (REDELIVER, TGT),
    // 2 init_tl (TXN), 3 ack_gen (ACK)
    output logic     [3:0] exp_valid_o,
    input  logic     [3:0] exp_ready_i,
    output tmr_exp_t [3:0] exp_o,

    // Free descriptors for initiator intake, above the target reserve
    output logic  ini_alloc_valid_o,
    input  logic  ini_alloc_ready_i,
    output desc_t ini_alloc_desc_o,

    // Free descriptors for target pulls, reserve included, and those that
    // admission holds
    output logic            tgt_alloc_valid_o,
    input  logic            tgt_alloc_ready_i,
    output desc_t           tgt_alloc_desc_o,
    input  logic [DESC_W:0] tgt_alloc_spare_i,

    // Admission's descriptors given back above a lowered reserve
    output logic  tgt_ret_req_o,
    input  logic  tgt_ret_valid_i,
    input  desc_t tgt_ret_desc_i,

    // Reference takes and drops: 0 init_tl, 1 tgt_tl, 2 tx_sched,
    // 3 tx_fmt, 4 ack_proc. An allocated descriptor holds LIST and TXN.
    input  logic     [4:0] ref_valid_i,
    output logic     [4:0] ref_ready_o,
    input  ref_msg_t [4:0] ref_i,

    // A descriptor returned to the free list
    output logic  freed_valid_o,
    output desc_t freed_desc_o,

    output logic [DESC_W:0] free_count_o,
    output logic [    15:0] armed_count_o,
    output logic            init_done_o
);

  localparam int unsigned NOBJ = 3 * NUM_CONN + POOL;
  localparam int unsigned OBJ_W = $clog2(NOBJ);
  localparam int unsigned PIDX_W = $clog2(POOL);

  // Tick configuration
  logic      [       4:0] shift_q;
  time_t                  tick_ns_q;
  time_t                  mask_q;
  time_t                  mask8_q;
  time_t                  mask16_q;
  time_t                  mask24_q;
  time_t                  tick_mask_q;
  logic      [  DESC_W:0] reserve_q;
  time_t                  ts_lo_q;

  // Wheel command
  logic                   cmd_valid;
  logic                   cmd_ready;
  tmr_op_e                cmd_op;
  tmr_kind_e              cmd_kind;
  gen_t                   cmd_gen;
  logic      [ OBJ_W-1:0] cmd_obj;
  time_t                  cmd_expiry;
  logic      [      23:0] cmd_tick;

  // Descriptors
  logic                   wheel_init_done;
  logic                   ref_init_done;
  logic                   init_done;
  logic                   release_valid;
  logic      [PIDX_W-1:0] release_desc;
  logic      [PIDX_W-1:0] ini_desc;
  logic      [PIDX_W-1:0] tgt_desc;
  logic      [       1:0] ini_held;
  logic      [  DESC_W:0] list_count;

  function automatic time_t low_mask(logic [5:0] bits);
    return (bits >= 6'(TIME_W)) ? '1 : ((time_t'(1) << bits) - time_t'(1));
  endfunction

  // ===========================================================================
  // Configuration and time
  // ===========================================================================

  // A zero reserve takes an eighth of the pool
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q     <= CFG_DEFAULT.tick_shift;
      tick_ns_q   <= time_t'(1) << CFG_DEFAULT.tick_shift;
      mask_q      <= low_mask(6'(CFG_DEFAULT.tick_shift));
      mask8_q     <= low_mask(6'(CFG_DEFAULT.tick_shift) + 6'd8);
      mask16_q    <= low_mask(6'(CFG_DEFAULT.tick_shift) + 6'd16);
      mask24_q    <= low_mask(6'(CFG_DEFAULT.tick_shift) + 6'd24);
      tick_mask_q <= {TIME_W{1'b1}} >> CFG_DEFAULT.tick_shift;
      reserve_q   <= (DESC_W + 1)'(POOL / 8);
      ts_lo_q     <= '0;
    end else begin
      shift_q     <= cfg_i.tick_shift;
      tick_ns_q   <= time_t'(1) << cfg_i.tick_shift;
      mask_q      <= low_mask(6'(cfg_i.tick_shift));
      mask8_q     <= low_mask(6'(cfg_i.tick_shift) + 6'd8);
      mask16_q    <= low_mask(6'(cfg_i.tick_shift) + 6'd16);
      mask24_q    <= low_mask(6'(cfg_i.tick_shift) + 6'd24);
      tick_mask_q <= {TIME_W{1'b1}} >> cfg_i.tick_shift;
      reserve_q   <= (cfg_i.tgt_reserve == '0) ? (DESC_W + 1)'(POOL / 8) : cfg_i.tgt_reserve;
      ts_lo_q     <= ts_i[TIME_W-1:0];
    end
  end

  assign init_done   = wheel_init_done && ref_init_done;
  assign init_done_o = init_done;

  // ===========================================================================
  // Timer wheel
  // ===========================================================================

  hrm_timer_mgr_cmd #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .OBJ_W   (OBJ_W)
  ) u_cmd (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done),
      .shift_i     (shift_q),
      .mask_i      (mask_q),
      .tmr_valid_i (tmr_valid_i),
      .tmr_ready_o (tmr_ready_o),
      .tmr_cmd_i   (tmr_cmd_i),
      .cmd_valid_o (cmd_valid),
      .cmd_ready_i (cmd_ready),
      .cmd_op_o    (cmd_op),
      .cmd_kind_o  (cmd_kind),
      .cmd_gen_o   (cmd_gen),
      .cmd_obj_o   (cmd_obj),
      .cmd_expiry_o(cmd_expiry),
      .cmd_tick_o  (cmd_tick)
  );

  hrm_timer_mgr_wheel #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .OBJ_W   (OBJ_W)
  ) u_wheel (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .shift_i     (shift_q),
      .tick_ns_i   (tick_ns_q),
      .mask_i      (mask_q),
      .mask8_i     (mask8_q),
      .mask16_i    (mask16_q),
      .mask24_i    (mask24_q),
      .tick_mask_i (tick_mask_q),
      .ts_lo_i     (ts_lo_q),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_op_i    (cmd_op),
      .cmd_kind_i  (cmd_kind),
      .cmd_gen_i   (cmd_gen),
      .cmd_obj_i   (cmd_obj),
      .cmd_expiry_i(cmd_expiry),
      .cmd_tick_i  (cmd_tick),
      .exp_valid_o (exp_valid_o),
      .exp_ready_i (exp_ready_i),
      .exp_o       (exp_o),
      .init_done_o (wheel_init_done),
      .armed_o     (armed_count_o)
  );

  // ===========================================================================
  // Free list and references
  // ===========================================================================

  hrm_timer_mgr_free #(
      .POOL  (POOL),
      .PIDX_W(PIDX_W)
  ) u_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done),
      .reserve_i   (reserve_q),
      .tgt_spare_i (tgt_alloc_spare_i),
      .ret_req_o   (tgt_ret_req_o),
      .ret_valid_i (tgt_ret_valid_i),
      .ret_desc_i  (tgt_ret_desc_i[PIDX_W-1:0]),
      .push_valid_i(release_valid),
      .push_desc_i (release_desc),
      .ini_valid_o (ini_alloc_valid_o),
      .ini_ready_i (ini_alloc_ready_i),
      .ini_desc_o  (ini_desc),
      .tgt_valid_o (tgt_alloc_valid_o),
      .tgt_ready_i (tgt_alloc_ready_i),
      .tgt_desc_o  (tgt_desc),
      .free_count_o(list_count),
      .ini_held_o  (ini_held)
  );

  hrm_timer_mgr_ref #(
      .POOL  (POOL),
      .PIDX_W(PIDX_W)
  ) u_ref (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done),
      .ref_valid_i (ref_valid_i),
      .ref_ready_o (ref_ready_o),
      .ref_i       (ref_i),
      .free_valid_o(release_valid),
      .free_desc_o (release_desc),
      .ini_take_i  (ini_alloc_valid_o && ini_alloc_ready_i),
      .ini_desc_i  (ini_desc),
      .tgt_take_i  (tgt_alloc_valid_o && tgt_alloc_ready_i),
      .tgt_desc_i  (tgt_desc),
      .back_i      (tgt_ret_valid_i),
      .back_desc_i (tgt_ret_desc_i[PIDX_W-1:0]),
      .free_count_i(list_count),
      .ini_held_i  (ini_held),
      .init_done_o (ref_init_done)
  );

  assign ini_alloc_desc_o = desc_t'(ini_desc);
  assign tgt_alloc_desc_o = desc_t'(tgt_desc);
  assign freed_valid_o    = release_valid;

  // The initiator's offers are still free descriptors
  assign free_count_o     = list_count + (DESC_W + 1)'(ini_held);
  assign freed_desc_o     = desc_t'(release_desc);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_tmr_init, (|tmr_ready_o) |-> init_done, clk_i, rst_ni)
  `HRM_ASSERT(a_ref_init, (|ref_ready_o) |-> init_done, clk_i, rst_ni)
  `HRM_ASSERT(a_alloc_init, (ini_alloc_valid_o || tgt_alloc_valid_o) |-> init_done, clk_i, rst_ni)
  `HRM_ASSERT(a_free_max, 32'(free_count_o) <= POOL, clk_i, rst_ni)

endmodule
