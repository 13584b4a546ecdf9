// =============================================================================
// hrm_desc_store.sv : packet descriptor RAMs and list links
// =============================================================================

`include "hrm_assert.svh"

module hrm_desc_store
  import hrm_pkg::*;
#(
  parameter int unsigned POOL = 1024
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,

  // Fields fixed at allocation: writers 0 init_tl, 1 tgt_tl
  input  logic         [1:0]          st_wr_valid_i,
  output logic         [1:0]          st_wr_ready_o,
  input  desc_t        [1:0]          st_wr_desc_i,
  input  desc_static_t [1:0]          st_wr_data_i,

  // Readers 0 tx_fmt, 1 init_tl, 2 tgt_tl, 3 ack_proc
  input  logic         [3:0]          st_rd_valid_i,
  output logic         [3:0]          st_rd_ready_o,
  input  desc_t        [3:0]          st_rd_desc_i,
  output logic         [3:0]          st_rsp_valid_o,
  output desc_static_t [3:0]          st_rsp_data_o,

  // Per-send fields: PSN from the scheduler
  input  logic                        psn_wr_valid_i,
  input  desc_t                       psn_wr_desc_i,
  input  desc_psn_t                   psn_wr_data_i,
  // readers 0 ack_proc, 1 init_tl
  input  logic         [1:0]          psn_rd_valid_i,
  output logic         [1:0]          psn_rd_ready_o,
  input  desc_t        [1:0]          psn_rd_desc_i,
  output logic         [1:0]          psn_rsp_valid_o,
  output desc_psn_t    [1:0]          psn_rsp_data_o,

  // Per-send fields: send time from the formatter
  input  logic                        time_wr_valid_i,
  input  desc_t                       time_wr_desc_i,
  input  desc_time_t                  time_wr_data_i,
  input  logic                        time_rd_valid_i,
  output logic                        time_rd_ready_o,
  input  desc_t                       time_rd_desc_i,
  output logic                        time_rsp_valid_o,
  output desc_time_t                  time_rsp_data_o,

  // Per-send fields: acknowledgment marks, owned by ack_proc
  input  logic                        ack_wr_valid_i,
  input  desc_t                       ack_wr_desc_i,
  input  desc_ack_t                   ack_wr_data_i,
  input  logic                        ack_rd_valid_i,
  output logic                        ack_rd_ready_o,
  input  desc_t                       ack_rd_desc_i,
  output logic                        ack_rsp_valid_o,
  output desc_ack_t                   ack_rsp_data_o,

  // List links: writers 0 init_tl, 1 tgt_tl, 2 tx_sched, 3 ack_proc
  input  logic         [3:0]          lk_wr_valid_i,
  output logic         [3:0]          lk_wr_ready_o,
  input  desc_t        [3:0]          lk_wr_desc_i,
  input  desc_t        [3:0]          lk_wr_next_i,
  // readers 0 tx_sched, 1 ack_proc
  input  logic         [1:0]          lk_rd_valid_i,
  output logic         [1:0]          lk_rd_ready_o,
  input  desc_t        [1:0]          lk_rd_desc_i,
  output logic         [1:0]          lk_rsp_valid_o,
  output desc_t        [1:0]          lk_rsp_next_o,
  output desc_kind_e   [1:0]          lk_rsp_kind_o    // kind of the next descriptor
);

  assign st_wr_ready_o    = '0;
  assign st_rd_ready_o    = '0;
  assign st_rsp_valid_o   = '0;
  assign st_rsp_data_o    = '0;
  assign psn_rd_ready_o   = '0;
  assign psn_rsp_valid_o  = '0;
  assign psn_rsp_data_o   = '0;
  assign time_rd_ready_o  = 1'b0;
  assign time_rsp_valid_o = 1'b0;
  assign time_rsp_data_o  = '0;
  assign ack_rd_ready_o   = 1'b0;
  assign ack_rsp_valid_o  = 1'b0;
  assign ack_rsp_data_o   = '0;
  assign lk_wr_ready_o    = '0;
  assign lk_rd_ready_o    = '0;
  assign lk_rsp_valid_o   = '0;
  assign lk_rsp_next_o    = '0;
  assign lk_rsp_kind_o    = '{default: DK_PUSH};

endmodule
