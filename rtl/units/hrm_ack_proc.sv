// =============================================================================
// hrm_ack_proc.sv : acknowledgment processor and retransmission engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN = 1024,
  parameter int unsigned POOL     = 1024,
  parameter int unsigned DATA_WIN = 128,
  parameter int unsigned REQ_WIN  = 32
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  cfg_t                 cfg_i,
  input  logic [TS_W-1:0]      ts_i,

  // ACK and NACK class from the parser
  input  logic                 rx_valid_i,
  output logic                 rx_ready_o,
  input  rx_ctrl_t             rx_i,

  // Formatter reports
  input  logic                 done_valid_i,
  output logic                 done_ready_o,
  input  tx_done_t             done_i,

  // Teardown commands from the register block
  input  logic                 td_valid_i,
  output logic                 td_ready_o,
  input  conn_t                td_conn_i,
  output logic                 td_done_o,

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
  output logic                 st_rd_valid_o,
  input  logic                 st_rd_ready_i,
  output desc_t                st_rd_desc_o,
  input  logic                 st_rsp_valid_i,
  input  desc_static_t         st_rsp_data_i,
  output logic                 psn_rd_valid_o,
  input  logic                 psn_rd_ready_i,
  output desc_t                psn_rd_desc_o,
  input  logic                 psn_rsp_valid_i,
  input  desc_psn_t            psn_rsp_data_i,
  output logic                 time_rd_valid_o,
  input  logic                 time_rd_ready_i,
  output desc_t                time_rd_desc_o,
  input  logic                 time_rsp_valid_i,
  input  desc_time_t           time_rsp_data_i,
  output logic                 ack_wr_valid_o,
  output desc_t                ack_wr_desc_o,
  output desc_ack_t            ack_wr_data_o,
  output logic                 ack_rd_valid_o,
  input  logic                 ack_rd_ready_i,
  output desc_t                ack_rd_desc_o,
  input  logic                 ack_rsp_valid_i,
  input  desc_ack_t            ack_rsp_data_i,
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

  // Completions for the initiator layer
  output logic                 cpl_valid_o,
  input  logic                 cpl_ready_i,
  output cpl_evt_t             cpl_o,

  // Retransmissions, fills and wakes for the scheduler
  output logic                 retx_valid_o,
  input  logic                 retx_ready_i,
  output retx_req_t            retx_o,
  output logic                 wake_valid_o,
  input  logic                 wake_ready_i,
  output conn_t                wake_conn_o,

  // Rate-update events
  output logic                 rue_valid_o,
  input  logic                 rue_ready_i,
  output rue_evt_t             rue_o,

  // Full RESYNC to the formatter
  output logic                 ctrl_valid_o,
  input  logic                 ctrl_ready_i,
  output ctrl_pkt_t            ctrl_o,

  // Retransmission and RNR timers
  output logic                 tmr_valid_o,
  input  logic                 tmr_ready_i,
  output tmr_cmd_t             tmr_cmd_o,
  input  logic                 exp_valid_i,
  output logic                 exp_ready_o,
  input  tmr_exp_t             exp_i,

  output logic                 ref_valid_o,
  input  logic                 ref_ready_i,
  output ref_msg_t             ref_o,

  output logic                 err_valid_o,
  output err_evt_t             err_o,
  output logic [ST_NUM-1:0]    stat_inc_o
);

  assign rx_ready_o      = 1'b0;
  assign done_ready_o    = 1'b0;
  assign td_ready_o      = 1'b0;
  assign td_done_o       = 1'b0;
  assign ctx_req_valid_o = 1'b0;
  assign ctx_req_op_o    = CTX_READ;
  assign ctx_req_conn_o  = '0;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o  = 1'b0;
  assign ctx_wr_conn_o   = '0;
  assign ctx_wr_data_o   = '0;
  assign st_rd_valid_o   = 1'b0;
  assign st_rd_desc_o    = '0;
  assign psn_rd_valid_o  = 1'b0;
  assign psn_rd_desc_o   = '0;
  assign time_rd_valid_o = 1'b0;
  assign time_rd_desc_o  = '0;
  assign ack_wr_valid_o  = 1'b0;
  assign ack_wr_desc_o   = '0;
  assign ack_wr_data_o   = '0;
  assign ack_rd_valid_o  = 1'b0;
  assign ack_rd_desc_o   = '0;
  assign lk_rd_valid_o   = 1'b0;
  assign lk_rd_desc_o    = '0;
  assign lk_wr_valid_o   = 1'b0;
  assign lk_wr_desc_o    = '0;
  assign lk_wr_next_o    = '0;
  assign cpl_valid_o     = 1'b0;
  assign cpl_o           = '0;
  assign retx_valid_o    = 1'b0;
  assign retx_o          = '0;
  assign wake_valid_o    = 1'b0;
  assign wake_conn_o     = '0;
  assign rue_valid_o     = 1'b0;
  assign rue_o           = '0;
  assign ctrl_valid_o    = 1'b0;
  assign ctrl_o          = '0;
  assign tmr_valid_o     = 1'b0;
  assign tmr_cmd_o       = '0;
  assign exp_ready_o     = 1'b0;
  assign ref_valid_o     = 1'b0;
  assign ref_o           = '0;
  assign err_valid_o     = 1'b0;
  assign err_o           = '0;
  assign stat_inc_o      = '0;

endmodule
