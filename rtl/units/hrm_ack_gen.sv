// =============================================================================
// hrm_ack_gen.sv : acknowledgment and NACK generator
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_gen
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN  = 1024,
  parameter int unsigned DATA_WIN  = 128,
  parameter int unsigned REQ_WIN   = 32,
  localparam int unsigned RX_CTX_W = $bits(rx_ctx_t) + REQ_WIN + 2 * DATA_WIN
) (
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  cfg_t                    cfg_i,
  input  logic [TS_W-1:0]         ts_i,

  // Requests: 0 rx_parse, 1 tgt_tl
  input  logic     [1:0]          req_valid_i,
  output logic     [1:0]          req_ready_o,
  input  ack_req_t [1:0]          req_i,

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

  // Coalescing timers
  output logic                    tmr_valid_o,
  input  logic                    tmr_ready_i,
  output tmr_cmd_t                tmr_cmd_o,
  input  logic                    exp_valid_i,
  output logic                    exp_ready_o,
  input  tmr_exp_t                exp_i,

  // Control packets to the formatter
  output logic                    pkt_valid_o,
  input  logic                    pkt_ready_i,
  output ctrl_pkt_t               pkt_o,

  output logic [ST_NUM-1:0]       stat_inc_o
);

  assign req_ready_o     = '0;
  assign ctx_req_valid_o = 1'b0;
  assign ctx_req_op_o    = CTX_READ;
  assign ctx_req_conn_o  = '0;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o  = 1'b0;
  assign ctx_wr_conn_o   = '0;
  assign ctx_wr_data_o   = '0;
  assign tmr_valid_o     = 1'b0;
  assign tmr_cmd_o       = '0;
  assign exp_ready_o     = 1'b0;
  assign pkt_valid_o     = 1'b0;
  assign pkt_o           = '0;
  assign stat_inc_o      = '0;

endmodule
