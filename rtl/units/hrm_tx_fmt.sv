// =============================================================================
// hrm_tx_fmt.sv : header builder, payload fetch and transmit formatter
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_fmt
  import hrm_pkg::*;
#(
  parameter int unsigned POOL          = 1024,
  parameter int unsigned DATA_W        = 256,
  parameter int unsigned MTU           = 9216,
  parameter int unsigned READ_CREDIT_B = 32768,
  parameter int unsigned READ_BURSTS   = 64
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  cfg_t                  cfg_i,
  input  logic [TS_W-1:0]       ts_i,

  // Packets from the scheduler
  input  logic                  cmd_valid_i,
  output logic                  cmd_ready_o,
  input  tx_cmd_t               cmd_i,

  // Control packets: 0 ack_gen, 1 ack_proc
  input  logic      [1:0]       ctrl_valid_i,
  output logic      [1:0]       ctrl_ready_o,
  input  ctrl_pkt_t [1:0]       ctrl_i,

  // Descriptor store
  output logic                  st_rd_valid_o,
  input  logic                  st_rd_ready_i,
  output desc_t                 st_rd_desc_o,
  input  logic                  st_rsp_valid_i,
  input  desc_static_t          st_rsp_data_i,
  output logic                  time_wr_valid_o,
  output desc_t                 time_wr_desc_o,
  output desc_time_t            time_wr_data_o,

  // AXI4 read master
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic                  m_axi_arid_o,
  output logic [ADDR_W-1:0]     m_axi_araddr_o,
  output logic [7:0]            m_axi_arlen_o,
  output logic [2:0]            m_axi_arsize_o,
  output logic [1:0]            m_axi_arburst_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic                  m_axi_rid_i,
  input  logic [DATA_W-1:0]     m_axi_rdata_i,
  input  logic [1:0]            m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,

  // AXI4-Stream to the security engine
  output logic                  tx_tvalid_o,
  input  logic                  tx_tready_i,
  output logic [DATA_W-1:0]     tx_tdata_o,
  output logic [DATA_W/8-1:0]   tx_tkeep_o,
  output logic                  tx_tlast_o,
  output tx_tuser_t             tx_tuser_o,

  // After a packet's last host read
  output logic                  done_valid_o,
  input  logic                  done_ready_i,
  output tx_done_t              done_o,

  // Send-in-progress reference drops
  output logic                  ref_valid_o,
  input  logic                  ref_ready_i,
  output ref_msg_t              ref_o,

  output logic                  err_valid_o,
  output err_evt_t              err_o,
  output logic [ST_NUM-1:0]     stat_inc_o
);

  assign cmd_ready_o     = 1'b0;
  assign ctrl_ready_o    = '0;
  assign st_rd_valid_o   = 1'b0;
  assign st_rd_desc_o    = '0;
  assign time_wr_valid_o = 1'b0;
  assign time_wr_desc_o  = '0;
  assign time_wr_data_o  = '0;
  assign m_axi_arvalid_o = 1'b0;
  assign m_axi_arid_o    = 1'b0;
  assign m_axi_araddr_o  = '0;
  assign m_axi_arlen_o   = '0;
  assign m_axi_arsize_o  = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_rready_o  = 1'b0;
  assign tx_tvalid_o     = 1'b0;
  assign tx_tdata_o      = '0;
  assign tx_tkeep_o      = '0;
  assign tx_tlast_o      = 1'b0;
  assign tx_tuser_o      = '0;
  assign done_valid_o    = 1'b0;
  assign done_o          = '0;
  assign ref_valid_o     = 1'b0;
  assign ref_o           = '0;
  assign err_valid_o     = 1'b0;
  assign err_o           = '0;
  assign stat_inc_o      = '0;

endmodule
