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
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  cfg_t                   cfg_i,
  input  logic [TS_W-1:0]        ts_i,

  // Timer commands: 0 ack_proc, 1 tgt_tl, 2 init_tl, 3 ack_gen
  input  logic     [3:0]         tmr_valid_i,
  output logic     [3:0]         tmr_ready_o,
  input  tmr_cmd_t [3:0]         tmr_cmd_i,

  // Expiries by owner: 0 ack_proc (RETX, RNR), 1 tgt_tl (REDELIVER, TGT),
  // 2 init_tl (TXN), 3 ack_gen (ACK)
  output logic     [3:0]         exp_valid_o,
  input  logic     [3:0]         exp_ready_i,
  output tmr_exp_t [3:0]         exp_o,

  // Free descriptors for initiator intake, above the target reserve
  output logic                   ini_alloc_valid_o,
  input  logic                   ini_alloc_ready_i,
  output desc_t                  ini_alloc_desc_o,

  // Free descriptors for target pulls, reserve included
  output logic                   tgt_alloc_valid_o,
  input  logic                   tgt_alloc_ready_i,
  output desc_t                  tgt_alloc_desc_o,

  // Reference takes and drops: 0 init_tl, 1 tgt_tl, 2 tx_sched,
  // 3 tx_fmt, 4 ack_proc. An allocated descriptor holds LIST and TXN.
  input  logic     [4:0]         ref_valid_i,
  output logic     [4:0]         ref_ready_o,
  input  ref_msg_t [4:0]         ref_i,

  // A descriptor returned to the free list
  output logic                   freed_valid_o,
  output desc_t                  freed_desc_o,

  output logic [DESC_W:0]        free_count_o,
  output logic                   init_done_o
);

  assign tmr_ready_o       = '0;
  assign exp_valid_o       = '0;
  assign exp_o             = '0;
  assign ini_alloc_valid_o = 1'b0;
  assign ini_alloc_desc_o  = '0;
  assign tgt_alloc_valid_o = 1'b0;
  assign tgt_alloc_desc_o  = '0;
  assign ref_ready_o       = '0;
  assign freed_valid_o     = 1'b0;
  assign freed_desc_o      = '0;
  assign free_count_o      = '0;
  assign init_done_o       = 1'b0;

endmodule
