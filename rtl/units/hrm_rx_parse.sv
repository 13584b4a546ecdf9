// =============================================================================
// hrm_rx_parse.sv : receive parser, window check and admission
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN  = 1024,
  parameter int unsigned DATA_WIN  = 128,
  parameter int unsigned REQ_WIN   = 32,
  parameter int unsigned DATA_W    = 256,
  parameter int unsigned MTU       = 9216,
  parameter int unsigned TGT_SLOTS = 64,
  localparam int unsigned RX_CTX_W = $bits(rx_ctx_t) + REQ_WIN + 2 * DATA_WIN
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  cfg_t                    cfg_i,
  input  logic [TS_W-1:0]         ts_i,
  input  logic                    init_done_i,

  // AXI4-Stream from the security engine
  input  logic                    rx_tvalid_i,
  output logic                    rx_tready_o,
  input  logic [DATA_W-1:0]       rx_tdata_i,
  input  logic [DATA_W/8-1:0]     rx_tkeep_i,
  input  logic                    rx_tlast_i,
  input  rx_tuser_t               rx_tuser_i,

  // rx_ctx client
  output logic                    ctx_req_valid_o,
  input  logic                    ctx_req_ready_i,
  output ctx_op_e                 ctx_req_op_o,
  output conn_t                   ctx_req_conn_o,
  output logic [RX_CTX_W-1:0]     ctx_req_wdata_o,
  input  logic                    ctx_rsp_valid_i,
  input  logic [RX_CTX_W-1:0]     ctx_rsp_data_i,
  output logic                    ctx_wr_valid_o,
  output conn_t                   ctx_wr_conn_o,
  output logic [RX_CTX_W-1:0]     ctx_wr_data_o,

  // Admission credits: target descriptors and push delivery slots
  input  logic                    tgt_alloc_valid_i,
  output logic                    tgt_alloc_ready_o,
  input  desc_t                   tgt_alloc_desc_i,
  input  logic                    push_slot_ret_i,

  // Target requests class
  output logic                    tgt_valid_o,
  input  logic                    tgt_ready_i,
  output logic [DATA_W-1:0]       tgt_data_o,
  output logic [DATA_W/8-1:0]     tgt_keep_o,
  output logic                    tgt_last_o,
  output rx_pkt_meta_t            tgt_meta_o,

  // Pull data class
  output logic                    pd_valid_o,
  input  logic                    pd_ready_i,
  output logic [DATA_W-1:0]       pd_data_o,
  output logic [DATA_W/8-1:0]     pd_keep_o,
  output logic                    pd_last_o,
  output rx_pkt_meta_t            pd_meta_o,

  // ACK and NACK class
  output logic                    ctrl_valid_o,
  input  logic                    ctrl_ready_i,
  output rx_ctrl_t                ctrl_o,

  // Immediate ACKs, thresholds and admission NACKs
  output logic                    ack_valid_o,
  input  logic                    ack_ready_i,
  output ack_req_t                ack_o,

  output logic                    err_valid_o,
  output err_evt_t                err_o,
  output logic [ST_NUM-1:0]       stat_inc_o
);

  assign rx_tready_o       = 1'b0;
  assign ctx_req_valid_o   = 1'b0;
  assign ctx_req_op_o      = CTX_READ;
  assign ctx_req_conn_o    = '0;
  assign ctx_req_wdata_o   = '0;
  assign ctx_wr_valid_o    = 1'b0;
  assign ctx_wr_conn_o     = '0;
  assign ctx_wr_data_o     = '0;
  assign tgt_alloc_ready_o = 1'b0;
  assign tgt_valid_o       = 1'b0;
  assign tgt_data_o        = '0;
  assign tgt_keep_o        = '0;
  assign tgt_last_o        = 1'b0;
  assign tgt_meta_o        = '0;
  assign pd_valid_o        = 1'b0;
  assign pd_data_o         = '0;
  assign pd_keep_o         = '0;
  assign pd_last_o         = 1'b0;
  assign pd_meta_o         = '0;
  assign ctrl_valid_o      = 1'b0;
  assign ctrl_o            = '0;
  assign ack_valid_o       = 1'b0;
  assign ack_o             = '0;
  assign err_valid_o       = 1'b0;
  assign err_o             = '0;
  assign stat_inc_o        = '0;

endmodule
