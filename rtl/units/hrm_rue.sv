// =============================================================================
// hrm_rue.sv : rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN = 1024
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  cfg_t                 cfg_i,

  // Events from the acknowledgment processor
  input  logic                 evt_valid_i,
  output logic                 evt_ready_o,
  input  rue_evt_t             evt_i,

  // Connection setup resets the engine's state
  input  logic                 setup_valid_i,
  output logic                 setup_ready_o,
  input  conn_t                setup_conn_i,

  // Results for the scheduler's parameter RAM
  output logic                 res_valid_o,
  input  logic                 res_ready_i,
  output rue_result_t          res_o,

  output logic                 init_done_o,
  output logic [ST_NUM-1:0]    stat_inc_o
);

  assign evt_ready_o   = 1'b0;
  assign setup_ready_o = 1'b0;
  assign res_valid_o   = 1'b0;
  assign res_o         = '0;
  assign init_done_o   = 1'b0;
  assign stat_inc_o    = '0;

endmodule
