// =============================================================================
// hrm_ctx_store.sv : banked connection context store
// =============================================================================

`include "hrm_assert.svh"

module hrm_ctx_store
  import hrm_pkg::*;
#(
  parameter int unsigned NUM_CONN    = 1024,
  parameter int unsigned WIDTH       = 64,
  parameter int unsigned NUM_CLIENTS = 4,
  parameter int unsigned CACHE_SIZE  = 64,
  // Context written by the init sweep
  parameter logic [WIDTH-1:0] CLOSED_VALUE = '0
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Client requests, client 0 has the highest priority
  input  logic    [NUM_CLIENTS-1:0]             req_valid_i,
  output logic    [NUM_CLIENTS-1:0]             req_ready_o,
  input  ctx_op_e [NUM_CLIENTS-1:0]             req_op_i,
  input  conn_t   [NUM_CLIENTS-1:0]             req_conn_i,
  input  logic    [NUM_CLIENTS-1:0][WIDTH-1:0]  req_wdata_i,

  // Responses to READ, RMW and LOCK, in request order per client
  output logic    [NUM_CLIENTS-1:0]             rsp_valid_o,
  output logic    [NUM_CLIENTS-1:0][WIDTH-1:0]  rsp_data_o,

  // Write-back of RMW (two cycles after the response) and LOCK (any time)
  input  logic    [NUM_CLIENTS-1:0]             wr_valid_i,
  input  conn_t   [NUM_CLIENTS-1:0]             wr_conn_i,
  input  logic    [NUM_CLIENTS-1:0][WIDTH-1:0]  wr_data_i,

  output logic                                  init_done_o
);

  assign req_ready_o = '0;
  assign rsp_valid_o = '0;
  assign rsp_data_o  = '0;
  assign init_done_o = 1'b0;

endmodule
