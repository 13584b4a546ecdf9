// =============================================================================
// hrm_init_tl_lists.sv : order-stage records, open lists and links
// =============================================================================

`include "hrm_assert.svh"

module hrm_init_tl_lists #(
    parameter  int unsigned             NUM_CONN = 1024,
    parameter  int unsigned             POOL     = 1024,
    parameter  int unsigned             REC_W    = 1,
    parameter  int unsigned             OL_W     = 1,
    parameter  logic        [REC_W-1:0] REC_INIT = '0,
    localparam int unsigned             CIW      = $clog2(NUM_CONN),
    localparam int unsigned             DIW      = $clog2(POOL),
    localparam int unsigned             SWW      = $clog2((NUM_CONN > POOL) ? NUM_CONN : POOL)
) (
    input logic clk_i,
    input logic rst_ni,

    // Init sweep
    input logic           sweep_i,
    input logic [SWW-1:0] sweep_addr_i,

    // Read in stage 1
    input logic           re_i,
    input logic [DIW-1:0] s1_desc_i,
    input logic [CIW-1:0] s1_conn_i,

    // Write in stage 2
    input logic             rec_we_i,
    input logic [  DIW-1:0] rec_waddr_i,
    input logic [REC_W-1:0] rec_wdata_i,
    input logic             ol_we_i,
    input logic [  CIW-1:0] ol_waddr_i,
    input logic [ OL_W-1:0] ol_wdata_i,
    input logic             cl_we_i,
    input logic [  DIW-1:0] cl_waddr_i,
    input logic [  DIW-1:0] cl_wdata_i,
    input logic             pl_we_i,
    input logic [  DIW-1:0] pl_waddr_i,
    input logic [  DIW-1:0] pl_wdata_i,

    // Read data at stage 2
    input  logic [  DIW-1:0] s2_desc_i,
    input  logic [  CIW-1:0] s2_conn_i,
    output logic [REC_W-1:0] rec_o,
    output logic [ OL_W-1:0] ol_o,
    output logic [  DIW-1:0] next_o,
    output logic [  DIW-1:0] prev_o
);

  // ===========================================================================
  // RAMs
  // ===========================================================================

  logic sweep_ol, sweep_rec;
  logic [REC_W-1:0] rec_raw;
  logic [ OL_W-1:0] ol_raw;
  logic [  DIW-1:0] cl_raw;
  logic [  DIW-1:0] pl_raw;

  assign sweep_ol  = sweep_i && (32'(sweep_addr_i) < NUM_CONN);
  assign sweep_rec = sweep_i && (32'(sweep_addr_i) < POOL);

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(REC_W)
  ) u_rec (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(s1_desc_i),
      .rdata_o(rec_raw),
      .we_i   (rec_we_i || sweep_rec),
      .waddr_i(sweep_i ? DIW'(sweep_addr_i) : rec_waddr_i),
      .wdata_i(sweep_i ? REC_INIT : rec_wdata_i)
  );

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(OL_W)
  ) u_olist (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(s1_conn_i),
      .rdata_o(ol_raw),
      .we_i   (ol_we_i || sweep_ol),
      .waddr_i(sweep_i ? CIW'(sweep_addr_i) : ol_waddr_i),
      .wdata_i(sweep_i ? '0 : ol_wdata_i)
  );

  // Next and previous links
  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(DIW)
  ) u_clink (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(s1_desc_i),
      .rdata_o(cl_raw),
      .we_i   (cl_we_i),
      .waddr_i(cl_waddr_i),
      .wdata_i(cl_wdata_i)
  );

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(DIW)
  ) u_plink (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (re_i),
      .raddr_i(s1_desc_i),
      .rdata_o(pl_raw),
      .we_i   (pl_we_i),
      .waddr_i(pl_waddr_i),
      .wdata_i(pl_wdata_i)
  );

  // ===========================================================================
  // Write forwarding
  // ===========================================================================

  // Stage 1 read in the cycle of the previous stage-2 write, so that
  // write is forwarded
  logic fw_rec_q, fw_ol_q, fw_cl_q, fw_pl_q;
  logic [DIW-1:0] fw_rec_addr_q, fw_cl_addr_q, fw_cl_data_q, fw_pl_addr_q, fw_pl_data_q;
  logic [  CIW-1:0] fw_ol_addr_q;
  logic [REC_W-1:0] fw_rec_data_q;
  logic [ OL_W-1:0] fw_ol_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fw_rec_q <= 1'b0;
      fw_ol_q  <= 1'b0;
      fw_cl_q  <= 1'b0;
      fw_pl_q  <= 1'b0;
    end else begin
      fw_rec_q <= rec_we_i;
      fw_ol_q  <= ol_we_i;
      fw_cl_q  <= cl_we_i;
      fw_pl_q  <= pl_we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fw_rec_addr_q <= rec_waddr_i;
    fw_rec_data_q <= rec_wdata_i;
    fw_ol_addr_q  <= ol_waddr_i;
    fw_ol_data_q  <= ol_wdata_i;
    fw_cl_addr_q  <= cl_waddr_i;
    fw_cl_data_q  <= cl_wdata_i;
    fw_pl_addr_q  <= pl_waddr_i;
    fw_pl_data_q  <= pl_wdata_i;
  end

  assign rec_o  = (fw_rec_q && (fw_rec_addr_q == s2_desc_i)) ? fw_rec_data_q : rec_raw;
  assign ol_o   = (fw_ol_q && (fw_ol_addr_q == s2_conn_i)) ? fw_ol_data_q : ol_raw;
  assign next_o = (fw_cl_q && (fw_cl_addr_q == s2_desc_i)) ? fw_cl_data_q : cl_raw;
  assign prev_o = (fw_pl_q && (fw_pl_addr_q == s2_desc_i)) ? fw_pl_data_q : pl_raw;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_sweep_alone, sweep_i |-> !rec_we_i && !ol_we_i && !cl_we_i && !pl_we_i, clk_i,
              rst_ni)

endmodule
