// =============================================================================
// hrm_tgt_tl.sv : target transaction layer
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN  = 1024,
  parameter int unsigned POOL      = 1024,
  parameter int unsigned DATA_WIN  = 128,
  parameter int unsigned REQ_WIN   = 32,
  parameter int unsigned DATA_W    = 256,
  parameter int unsigned TGT_SLOTS = 64,
  localparam int unsigned RX_CTX_W = $bits(rx_ctx_t) + REQ_WIN + 2 * DATA_WIN
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  cfg_t                    cfg_i,
  input  logic [TS_W-1:0]         ts_i,

  // Target requests class from the parser
  input  logic                    rx_valid_i,
  output logic                    rx_ready_o,
  input  logic [DATA_W-1:0]       rx_data_i,
  input  logic [DATA_W/8-1:0]     rx_keep_i,
  input  logic                    rx_last_i,
  input  rx_pkt_meta_t            rx_meta_i,
  output logic                    push_slot_ret_o,

  // ULP target requests
  output logic                    req_valid_o,
  input  logic                    req_ready_i,
  output logic [DATA_W-1:0]       req_data_o,
  output logic [DATA_W/8-1:0]     req_keep_o,
  output logic                    req_last_o,
  output tgt_req_meta_t           req_meta_o,

  // ULP target responses
  input  logic                    rsp_valid_i,
  output logic                    rsp_ready_o,
  input  tgt_rsp_t                rsp_i,

  // ULP pull-response buffer release
  output logic                    rel_valid_o,
  input  logic                    rel_ready_i,
  output tgt_rel_t                rel_o,

  // Pull data acceptances from the initiator layer
  input  logic                    acc_valid_i,
  output logic                    acc_ready_o,
  input  accept_t                 acc_i,

  // rx_ctx client
  output logic                    rctx_req_valid_o,
  input  logic                    rctx_req_ready_i,
  output ctx_op_e                 rctx_req_op_o,
  output conn_t                   rctx_req_conn_o,
  output logic [RX_CTX_W-1:0]     rctx_req_wdata_o,
  input  logic                    rctx_rsp_valid_i,
  input  logic [RX_CTX_W-1:0]     rctx_rsp_data_i,
  output logic                    rctx_wr_valid_o,
  output conn_t                   rctx_wr_conn_o,
  output logic [RX_CTX_W-1:0]     rctx_wr_data_o,

  // tx_ctx client
  output logic                    tctx_req_valid_o,
  input  logic                    tctx_req_ready_i,
  output ctx_op_e                 tctx_req_op_o,
  output conn_t                   tctx_req_conn_o,
  output tx_ctx_t                 tctx_req_wdata_o,
  input  logic                    tctx_rsp_valid_i,
  input  tx_ctx_t                 tctx_rsp_data_i,
  output logic                    tctx_wr_valid_o,
  output conn_t                   tctx_wr_conn_o,
  output tx_ctx_t                 tctx_wr_data_o,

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
  output logic                    lk_wr_valid_o,
  input  logic                    lk_wr_ready_i,
  output desc_t                   lk_wr_desc_o,
  output desc_t                   lk_wr_next_o,

  output logic                    wake_valid_o,
  input  logic                    wake_ready_i,
  output conn_t                   wake_conn_o,

  // Re-delivery and target timeouts
  output logic                    tmr_valid_o,
  input  logic                    tmr_ready_i,
  output tmr_cmd_t                tmr_cmd_o,
  input  logic                    exp_valid_i,
  output logic                    exp_ready_o,
  input  tmr_exp_t                exp_i,

  output logic                    ref_valid_o,
  input  logic                    ref_ready_i,
  output ref_msg_t                ref_o,
  input  logic                    freed_valid_i,
  input  desc_t                   freed_desc_i,

  // ACK thresholds and NACK RNR and CIE
  output logic                    ack_valid_o,
  input  logic                    ack_ready_i,
  output ack_req_t                ack_o,

  output logic                    err_valid_o,
  output err_evt_t                err_o,
  output logic [ST_NUM-1:0]       stat_inc_o
);

  assign rx_ready_o       = 1'b0;
  assign push_slot_ret_o  = 1'b0;
  assign req_valid_o      = 1'b0;
  assign req_data_o       = '0;
  assign req_keep_o       = '0;
  assign req_last_o       = 1'b0;
  assign req_meta_o       = '0;
  assign rsp_ready_o      = 1'b0;
  assign rel_valid_o      = 1'b0;
  assign rel_o            = '0;
  assign acc_ready_o      = 1'b0;
  assign rctx_req_valid_o = 1'b0;
  assign rctx_req_op_o    = CTX_READ;
  assign rctx_req_conn_o  = '0;
  assign rctx_req_wdata_o = '0;
  assign rctx_wr_valid_o  = 1'b0;
  assign rctx_wr_conn_o   = '0;
  assign rctx_wr_data_o   = '0;
  assign tctx_req_valid_o = 1'b0;
  assign tctx_req_op_o    = CTX_READ;
  assign tctx_req_conn_o  = '0;
  assign tctx_req_wdata_o = '0;
  assign tctx_wr_valid_o  = 1'b0;
  assign tctx_wr_conn_o   = '0;
  assign tctx_wr_data_o   = '0;
  assign st_wr_valid_o    = 1'b0;
  assign st_wr_desc_o     = '0;
  assign st_wr_data_o     = '0;
  assign st_rd_valid_o    = 1'b0;
  assign st_rd_desc_o     = '0;
  assign lk_wr_valid_o    = 1'b0;
  assign lk_wr_desc_o     = '0;
  assign lk_wr_next_o     = '0;
  assign wake_valid_o     = 1'b0;
  assign wake_conn_o      = '0;
  assign tmr_valid_o      = 1'b0;
  assign tmr_cmd_o        = '0;
  assign exp_ready_o      = 1'b0;
  assign ref_valid_o      = 1'b0;
  assign ref_o            = '0;
  assign ack_valid_o      = 1'b0;
  assign ack_o            = '0;
  assign err_valid_o      = 1'b0;
  assign err_o            = '0;
  assign stat_inc_o       = '0;

endmodule
