// =============================================================================
// hrm_tx_sched.sv : transmit scheduler, pacer and retransmission queue
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN = 1024,
  parameter int unsigned POOL     = 1024
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  cfg_t                 cfg_i,
  input  logic [TS_W-1:0]      ts_i,
  input  logic                 init_done_i,

  // Wakes: 0 init_tl, 1 tgt_tl, 2 ack_proc. The sender already moved
  // the connection's state to SCH_RING in its own tx_ctx update.
  input  logic  [2:0]          wake_valid_i,
  output logic  [2:0]          wake_ready_o,
  input  conn_t [2:0]          wake_conn_i,

  // Retransmissions and fills, strict priority
  input  logic                 retx_valid_i,
  output logic                 retx_ready_o,
  input  retx_req_t            retx_i,

  // Rate-update results for the parameter RAM
  input  logic                 rue_valid_i,
  output logic                 rue_ready_o,
  input  rue_result_t          rue_i,

  // Parameter RAM initialization at connection setup
  input  logic                 setup_valid_i,
  output logic                 setup_ready_o,
  input  rue_result_t          setup_i,

  // tx_ctx client
  output logic                 ctx_req_valid_o,
  input  logic                 ctx_req_ready_i,
  output ctx_op_e              ctx_req_op_o,
  output conn_t                ctx_req_conn_o,
  output tx_ctx_t              ctx_req_wdata_o,
  input  logic                 ctx_rsp_valid_i,
  input  tx_ctx_t              ctx_rsp_data_i,
  output logic                 ctx_wr_valid_o,
  output conn_t                ctx_wr_conn_o,
  output tx_ctx_t              ctx_wr_data_o,

  // Descriptor store
  output logic                 lk_rd_valid_o,
  input  logic                 lk_rd_ready_i,
  output desc_t                lk_rd_desc_o,
  input  logic                 lk_rsp_valid_i,
  input  desc_t                lk_rsp_next_i,
  input  desc_kind_e           lk_rsp_kind_i,
  output logic                 lk_wr_valid_o,
  input  logic                 lk_wr_ready_i,
  output desc_t                lk_wr_desc_o,
  output desc_t                lk_wr_next_o,
  output logic                 psn_wr_valid_o,
  output desc_t                psn_wr_desc_o,
  output desc_psn_t            psn_wr_data_o,

  // Send-in-progress references
  output logic                 ref_valid_o,
  input  logic                 ref_ready_i,
  output ref_msg_t             ref_o,

  // Packets to the formatter
  output logic                 cmd_valid_o,
  input  logic                 cmd_ready_i,
  output tx_cmd_t              cmd_o,

  output logic [ST_NUM-1:0]    stat_inc_o
);

  assign wake_ready_o    = '0;
  assign retx_ready_o    = 1'b0;
  assign rue_ready_o     = 1'b0;
  assign setup_ready_o   = 1'b0;
  assign ctx_req_valid_o = 1'b0;
  assign ctx_req_op_o    = CTX_READ;
  assign ctx_req_conn_o  = '0;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o  = 1'b0;
  assign ctx_wr_conn_o   = '0;
  assign ctx_wr_data_o   = '0;
  assign lk_rd_valid_o   = 1'b0;
  assign lk_rd_desc_o    = '0;
  assign lk_wr_valid_o   = 1'b0;
  assign lk_wr_desc_o    = '0;
  assign lk_wr_next_o    = '0;
  assign psn_wr_valid_o  = 1'b0;
  assign psn_wr_desc_o   = '0;
  assign psn_wr_data_o   = '0;
  assign ref_valid_o     = 1'b0;
  assign ref_o           = '0;
  assign cmd_valid_o     = 1'b0;
  assign cmd_o           = '0;
  assign stat_inc_o      = '0;

endmodule
