// =============================================================================
// hrm_regs.sv : AXI4-Lite registers, connection commands and events
// =============================================================================

`include "hrm_assert.svh"

module hrm_regs
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN  = 1024,
  parameter int unsigned POOL      = 1024,
  parameter int unsigned DATA_WIN  = 128,
  parameter int unsigned REQ_WIN   = 32,
  parameter int unsigned DATA_W    = 256,
  parameter int unsigned MTU       = 9216,
  parameter int unsigned STAT_SRCS = 8,
  parameter int unsigned ERR_SRCS  = 5,
  localparam int unsigned RX_CTX_W = $bits(rx_ctx_t) + REQ_WIN + 2 * DATA_WIN
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // AXI4-Lite slave
  input  logic                              s_axil_awvalid_i,
  output logic                              s_axil_awready_o,
  input  logic [15:0]                       s_axil_awaddr_i,
  input  logic                              s_axil_wvalid_i,
  output logic                              s_axil_wready_o,
  input  logic [31:0]                       s_axil_wdata_i,
  input  logic [3:0]                        s_axil_wstrb_i,
  output logic                              s_axil_bvalid_o,
  input  logic                              s_axil_bready_i,
  output logic [1:0]                        s_axil_bresp_o,
  input  logic                              s_axil_arvalid_i,
  output logic                              s_axil_arready_o,
  input  logic [15:0]                       s_axil_araddr_i,
  output logic                              s_axil_rvalid_o,
  input  logic                              s_axil_rready_i,
  output logic [31:0]                       s_axil_rdata_o,
  output logic [1:0]                        s_axil_rresp_o,
  output logic                              irq_o,

  output cfg_t                              cfg_o,

  // Initialization of the stores and the free list
  input  logic                              tx_init_done_i,
  input  logic                              rx_init_done_i,
  input  logic                              tmr_init_done_i,
  input  logic                              rue_init_done_i,
  input  logic [DESC_W:0]                   free_count_i,

  // tx_ctx client
  output logic                              tctx_req_valid_o,
  input  logic                              tctx_req_ready_i,
  output ctx_op_e                           tctx_req_op_o,
  output conn_t                             tctx_req_conn_o,
  output tx_ctx_t                           tctx_req_wdata_o,
  input  logic                              tctx_rsp_valid_i,
  input  tx_ctx_t                           tctx_rsp_data_i,
  output logic                              tctx_wr_valid_o,
  output conn_t                             tctx_wr_conn_o,
  output tx_ctx_t                           tctx_wr_data_o,

  // rx_ctx client
  output logic                              rctx_req_valid_o,
  input  logic                              rctx_req_ready_i,
  output ctx_op_e                           rctx_req_op_o,
  output conn_t                             rctx_req_conn_o,
  output logic [RX_CTX_W-1:0]               rctx_req_wdata_o,
  input  logic                              rctx_rsp_valid_i,
  input  logic [RX_CTX_W-1:0]               rctx_rsp_data_i,
  output logic                              rctx_wr_valid_o,
  output conn_t                             rctx_wr_conn_o,
  output logic [RX_CTX_W-1:0]               rctx_wr_data_o,

  // Setup of the scheduler's parameters and the rate-update state
  output logic                              sched_setup_valid_o,
  input  logic                              sched_setup_ready_i,
  output rue_result_t                       sched_setup_o,
  output logic                              rue_setup_valid_o,
  input  logic                              rue_setup_ready_i,
  output conn_t                             rue_setup_conn_o,

  // Teardown through the acknowledgment processor's list walker
  output logic                              td_valid_o,
  input  logic                              td_ready_i,
  output conn_t                             td_conn_o,
  input  logic                              td_done_i,

  // Error events and statistics
  input  logic     [ERR_SRCS-1:0]           err_valid_i,
  input  err_evt_t [ERR_SRCS-1:0]           err_i,
  input  logic     [STAT_SRCS-1:0][ST_NUM-1:0] stat_inc_i
);

  assign s_axil_awready_o    = 1'b0;
  assign s_axil_wready_o     = 1'b0;
  assign s_axil_bvalid_o     = 1'b0;
  assign s_axil_bresp_o      = '0;
  assign s_axil_arready_o    = 1'b0;
  assign s_axil_rvalid_o     = 1'b0;
  assign s_axil_rdata_o      = '0;
  assign s_axil_rresp_o      = '0;
  assign irq_o               = 1'b0;
  assign cfg_o               = '0;
  assign tctx_req_valid_o    = 1'b0;
  assign tctx_req_op_o       = CTX_READ;
  assign tctx_req_conn_o     = '0;
  assign tctx_req_wdata_o    = '0;
  assign tctx_wr_valid_o     = 1'b0;
  assign tctx_wr_conn_o      = '0;
  assign tctx_wr_data_o      = '0;
  assign rctx_req_valid_o    = 1'b0;
  assign rctx_req_op_o       = CTX_READ;
  assign rctx_req_conn_o     = '0;
  assign rctx_req_wdata_o    = '0;
  assign rctx_wr_valid_o     = 1'b0;
  assign rctx_wr_conn_o      = '0;
  assign rctx_wr_data_o      = '0;
  assign sched_setup_valid_o = 1'b0;
  assign sched_setup_o       = '0;
  assign rue_setup_valid_o   = 1'b0;
  assign rue_setup_conn_o    = '0;
  assign td_valid_o          = 1'b0;
  assign td_conn_o           = '0;

endmodule
