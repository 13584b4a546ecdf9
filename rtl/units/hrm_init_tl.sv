// =============================================================================
// hrm_init_tl.sv : initiator transaction layer
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN = 1024,
  parameter int unsigned POOL     = 1024,
  parameter int unsigned DATA_W   = 256,
  parameter int unsigned MTU      = 9216
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  cfg_t                    cfg_i,
  input  logic [TS_W-1:0]         ts_i,
  input  logic                    init_done_i,

  // ULP push and pull requests
  input  logic                    push_valid_i,
  output logic                    push_ready_o,
  input  ini_req_t                push_i,
  input  logic                    pull_valid_i,
  output logic                    pull_ready_o,
  input  ini_req_t                pull_i,

  // ULP completions, RSN order on ordered connections
  output logic                    cpl_valid_o,
  input  logic                    cpl_ready_i,
  output ini_cpl_t                cpl_o,

  // ULP pull payload
  output logic                    pdata_valid_o,
  input  logic                    pdata_ready_i,
  output logic [DATA_W-1:0]       pdata_data_o,
  output logic [DATA_W/8-1:0]     pdata_keep_o,
  output logic                    pdata_last_o,
  output ini_pdata_meta_t         pdata_meta_o,

  // Free descriptors
  input  logic                    alloc_valid_i,
  output logic                    alloc_ready_o,
  input  desc_t                   alloc_desc_i,
  input  logic                    freed_valid_i,
  input  desc_t                   freed_desc_i,

  // Descriptor store
  output logic                    st_wr_valid_o,
  input  logic                    st_wr_ready_i,
  output desc_t                   st_wr_desc_o,
  output desc_static_t            st_wr_data_o,
  output logic                    st_rd_valid_o,
  input  logic                    st_rd_ready_i,
  output desc_t                   st_rd_desc_o,
  input  logic                    st_rsp_valid_i,
  input  desc_static_t            st_rsp_data_i,
  output logic                    psn_rd_valid_o,
  input  logic                    psn_rd_ready_i,
  output desc_t                   psn_rd_desc_o,
  input  logic                    psn_rsp_valid_i,
  input  desc_psn_t               psn_rsp_data_i,
  output logic                    lk_wr_valid_o,
  input  logic                    lk_wr_ready_i,
  output desc_t                   lk_wr_desc_o,
  output desc_t                   lk_wr_next_o,

  // tx_ctx client
  output logic                    ctx_req_valid_o,
  input  logic                    ctx_req_ready_i,
  output ctx_op_e                 ctx_req_op_o,
  output conn_t                   ctx_req_conn_o,
  output tx_ctx_t                 ctx_req_wdata_o,
  input  logic                    ctx_rsp_valid_i,
  input  tx_ctx_t                 ctx_rsp_data_i,
  output logic                    ctx_wr_valid_o,
  output conn_t                   ctx_wr_conn_o,
  output tx_ctx_t                 ctx_wr_data_o,

  // Connection moved from idle onto the scheduler's ring
  output logic                    wake_valid_o,
  input  logic                    wake_ready_i,
  output conn_t                   wake_conn_o,

  // Pull data class from the parser
  input  logic                    rx_valid_i,
  output logic                    rx_ready_o,
  input  logic [DATA_W-1:0]       rx_data_i,
  input  logic [DATA_W/8-1:0]     rx_keep_i,
  input  logic                    rx_last_i,
  input  rx_pkt_meta_t            rx_meta_i,

  // Pull data handed over or discarded, to be acknowledged
  output logic                    acc_valid_o,
  input  logic                    acc_ready_i,
  output accept_t                 acc_o,

  // Completion events from the acknowledgment processor
  input  logic                    evt_valid_i,
  output logic                    evt_ready_o,
  input  cpl_evt_t                evt_i,

  // Transaction timers
  output logic                    tmr_valid_o,
  input  logic                    tmr_ready_i,
  output tmr_cmd_t                tmr_cmd_o,
  input  logic                    exp_valid_i,
  output logic                    exp_ready_o,
  input  tmr_exp_t                exp_i,

  // References
  output logic                    ref_valid_o,
  input  logic                    ref_ready_i,
  output ref_msg_t                ref_o,

  output logic                    err_valid_o,
  output err_evt_t                err_o,
  output logic [ST_NUM-1:0]       stat_inc_o
);

  assign push_ready_o    = 1'b0;
  assign pull_ready_o    = 1'b0;
  assign cpl_valid_o     = 1'b0;
  assign cpl_o           = '0;
  assign pdata_valid_o   = 1'b0;
  assign pdata_data_o    = '0;
  assign pdata_keep_o    = '0;
  assign pdata_last_o    = 1'b0;
  assign pdata_meta_o    = '0;
  assign alloc_ready_o   = 1'b0;
  assign st_wr_valid_o   = 1'b0;
  assign st_wr_desc_o    = '0;
  assign st_wr_data_o    = '0;
  assign st_rd_valid_o   = 1'b0;
  assign st_rd_desc_o    = '0;
  assign psn_rd_valid_o  = 1'b0;
  assign psn_rd_desc_o   = '0;
  assign lk_wr_valid_o   = 1'b0;
  assign lk_wr_desc_o    = '0;
  assign lk_wr_next_o    = '0;
  assign ctx_req_valid_o = 1'b0;
  assign ctx_req_op_o    = CTX_READ;
  assign ctx_req_conn_o  = '0;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o  = 1'b0;
  assign ctx_wr_conn_o   = '0;
  assign ctx_wr_data_o   = '0;
  assign wake_valid_o    = 1'b0;
  assign wake_conn_o     = '0;
  assign rx_ready_o      = 1'b0;
  assign acc_valid_o     = 1'b0;
  assign acc_o           = '0;
  assign evt_ready_o     = 1'b0;
  assign tmr_valid_o     = 1'b0;
  assign tmr_cmd_o       = '0;
  assign exp_ready_o     = 1'b0;
  assign ref_valid_o     = 1'b0;
  assign ref_o           = '0;
  assign err_valid_o     = 1'b0;
  assign err_o           = '0;
  assign stat_inc_o      = '0;

endmodule
