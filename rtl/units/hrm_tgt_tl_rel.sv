// =============================================================================
// hrm_tgt_tl_rel.sv : target pull-response releases and their queue
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_rel
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic clk_i,
    input logic rst_ni,

    // A descriptor now carries a pull response
    input  logic  set_valid_i,
    output logic  set_ready_o,
    input  desc_t set_desc_i,
    input  conn_t set_conn_i,
    input  htag_t set_tag_i,

    // Descriptor freed by the timer manager
    input logic  freed_valid_i,
    input desc_t freed_desc_i,

    // Release of a stale TRSP_ACCEPT, presented at once
    input  logic     srel_valid_i,
    output logic     srel_ready_o,
    input  tgt_rel_t srel_i,

    // Accepted pull answers, throttled by the releases owed
    input  logic acc_taken_i,
    output logic owed_room_o,

    // ULP pull-response buffer release
    output logic     rel_valid_o,
    input  logic     rel_ready_i,
    output tgt_rel_t rel_o
);

  localparam int unsigned PW = $clog2(POOL);
  localparam int unsigned OWED_W = $clog2(POOL + 1);
  localparam int unsigned REL_W = $bits(tgt_rel_t);

  // ===========================================================================
  // Releases of descriptors that carried a pull response
  // ===========================================================================

  // One entry per descriptor: carried a response, its connection and the
  // handle tag.
  // Cleared by a sweep after reset; a release ahead of the sweep is ignored.
  logic rel_re, rel_we, rel_pend_q, sweep_done_q;
  logic [PW-1:0] rel_waddr, sweep_q;
  logic [HTAG_W+CONN_W:0] rel_wdata, rel_rdata;
  desc_t    rel_desc_q;
  logic     rq_in_valid;
  tgt_rel_t rq_in;

  assign rel_re = freed_valid_i && (!sweep_done_q ? (PW'(freed_desc_i) < sweep_q) : 1'b1);

  always_comb begin
    rel_we      = 1'b0;
    rel_waddr   = PW'(set_desc_i);
    rel_wdata   = {1'b1, set_tag_i, set_conn_i};
    set_ready_o = 1'b0;
    if (!sweep_done_q) begin
      rel_we    = 1'b1;
      rel_waddr = sweep_q;
      rel_wdata = '0;
    end else if (rel_pend_q && rel_rdata[HTAG_W+CONN_W]) begin
      rel_we    = 1'b1;
      rel_waddr = PW'(rel_desc_q);
      rel_wdata = '0;
    end else if (set_valid_i) begin
      rel_we      = 1'b1;
      set_ready_o = 1'b1;
    end
  end

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(HTAG_W + CONN_W + 1)
  ) u_rel (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rel_re),
      .raddr_i(PW'(freed_desc_i)),
      .rdata_o(rel_rdata),
      .we_i   (rel_we),
      .waddr_i(rel_waddr),
      .wdata_i(rel_wdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_pend_q   <= 1'b0;
      rel_desc_q   <= '0;
      sweep_q      <= '0;
      sweep_done_q <= 1'b0;
    end else begin
      rel_pend_q <= rel_re;
      rel_desc_q <= freed_desc_i;
      if (!sweep_done_q) begin
        sweep_q <= sweep_q + 1'b1;
        if (sweep_q == PW'(POOL - 1)) sweep_done_q <= 1'b1;
      end
    end
  end

  // Freed responses first, since a free cannot wait
  logic rq_freed;
  assign rq_freed     = rel_pend_q && rel_rdata[HTAG_W+CONN_W];
  assign srel_ready_o = !rq_freed;
  assign rq_in_valid  = rq_freed || srel_valid_i;

  always_comb begin
    rq_in = srel_i;
    if (rq_freed) begin
      rq_in.handle.rsvd  = '0;
      rq_in.handle.kind  = TREQ_PULL;
      rq_in.handle.index = {rel_rdata[HTAG_W+CONN_W-1:CONN_W], rel_desc_q};
      rq_in.conn         = conn_t'(rel_rdata[CONN_W-1:0]);
    end
  end

  // ===========================================================================
  // Release queue
  // ===========================================================================

  // Every TRSP_ACCEPT of a pull owes the ULP one release, from the answer
  // until the ULP takes it. Accepted answers wait while POOL releases are
  // owed, so a queue of POOL entries never overflows, however long the
  // ULP holds its ready low.
  logic [OWED_W-1:0] owed_q;
  logic rel_taken;

  assign owed_room_o = (owed_q < OWED_W'(POOL));
  assign rel_taken   = rel_valid_o && rel_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_q + OWED_W'(acc_taken_i) - OWED_W'(rel_taken);
    end
  end

  // RAM of POOL entries, then a two-entry output stage filled one cycle
  // after each read
  logic [PW-1:0] rq_wr_ptr_q, rq_rd_ptr_q;
  logic [OWED_W-1:0] rq_count_q;
  logic rq_re, rq_rd_pend_q, rq_out_ready;
  logic [REL_W-1:0] rq_rdata;
  logic [1:0] rq_out_level;

  assign rq_re = (rq_count_q != '0) && ((rq_out_level + {1'b0, rq_rd_pend_q}) < 2'd2);

  hrm_ram_1r1w #(
      .DEPTH(POOL),
      .WIDTH(REL_W)
  ) u_rel_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (rq_re),
      .raddr_i(rq_rd_ptr_q),
      .rdata_o(rq_rdata),
      .we_i   (rq_in_valid),
      .waddr_i(rq_wr_ptr_q),
      .wdata_i(rq_in)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_wr_ptr_q  <= '0;
      rq_rd_ptr_q  <= '0;
      rq_count_q   <= '0;
      rq_rd_pend_q <= 1'b0;
    end else begin
      if (rq_in_valid) rq_wr_ptr_q <= (rq_wr_ptr_q == PW'(POOL - 1)) ? '0 : rq_wr_ptr_q + 1'b1;
      if (rq_re) rq_rd_ptr_q <= (rq_rd_ptr_q == PW'(POOL - 1)) ? '0 : rq_rd_ptr_q + 1'b1;
      rq_count_q   <= rq_count_q + OWED_W'(rq_in_valid) - OWED_W'(rq_re);
      rq_rd_pend_q <= rq_re;
    end
  end

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH(REL_W)
  ) u_rel_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rq_rd_pend_q),
      .in_ready_o (rq_out_ready),
      .in_data_i  (rq_rdata),
      .out_valid_o(rel_valid_o),
      .out_ready_i(rel_ready_i),
      .out_data_o (rel_o),
      .count_o    (rq_out_level)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_rel_room, rq_in_valid |-> (32'(rq_count_q) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_rel_out_room, rq_rd_pend_q |-> rq_out_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rel_owed_max, 32'(owed_q) <= POOL, clk_i, rst_ni)
  `HRM_ASSERT(a_rel_queued_owed,
              (32'(rq_count_q) + 32'(rq_rd_pend_q) + 32'(rq_out_level)) <= 32'(owed_q), clk_i,
              rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rel, rel_valid_o, rel_ready_i, rel_o, clk_i, rst_ni)

endmodule
