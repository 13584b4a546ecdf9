// =============================================================================
// hrm_regs_evt.sv : error-event queue of the register block
// =============================================================================

`include "hrm_assert.svh"

module hrm_regs_evt
  import hrm_pkg::*;
#(
    parameter  int unsigned SRCS  = 7,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // One strobe per source, any number in a cycle
    input logic     [SRCS-1:0] src_valid_i,
    input err_evt_t [SRCS-1:0] src_evt_i,

    // Oldest event, removed by a pop
    output logic                 head_valid_o,
    output err_evt_t             head_o,
    input  logic                 pop_i,
    output logic     [CNT_W-1:0] count_o,

    // An event was dropped
    output logic drop_o
);

  localparam int unsigned SRC_DEPTH = 2;
  localparam int unsigned SRC_CNT_W = $clog2(SRC_DEPTH + 1);

  logic     [ SRCS-1:0]                src_ready;
  logic     [ SRCS-1:0]                src_take;
  logic     [ SRCS-1:0]                src_out_valid;
  err_evt_t [ SRCS-1:0]                src_out;
  logic     [ SRCS-1:0]                src_grant;
  logic     [ SRCS-1:0][SRC_CNT_W-1:0] src_count;
  logic                                in_valid;
  logic                                in_ready;
  err_evt_t                            in_evt;
  logic     [CNT_W-1:0]                held_q;
  logic     [CNT_W-1:0]                taken;
  logic     [CNT_W-1:0]                staged;

  // ===========================================================================
  // Staging per source
  // ===========================================================================

  // Events still staged count against the queue, so an event that finds
  // the queue full is dropped at once and never enters it later
  always_comb begin
    taken = '0;
    for (int s = 0; s < SRCS; s++) begin
      src_take[s] = src_valid_i[s] && src_ready[s] && (held_q + taken < CNT_W'(DEPTH));
      taken = taken + CNT_W'(src_take[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + taken - CNT_W'(pop_i && head_valid_o);
    end
  end

  for (genvar s = 0; s < SRCS; s++) begin : g_src
    hrm_fifo #(
        .DEPTH(SRC_DEPTH),
        .WIDTH($bits(err_evt_t))
    ) u_src (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (src_take[s]),
        .in_ready_o (src_ready[s]),
        .in_data_i  (src_evt_i[s]),
        .out_valid_o(src_out_valid[s]),
        .out_ready_i(src_grant[s] && in_ready),
        .out_data_o (src_out[s]),
        .count_o    (src_count[s])
    );
    `HRM_ASSERT(a_src_count, src_count[s] <= SRC_CNT_W'(SRC_DEPTH), clk_i, rst_ni)
  end

  assign drop_o = |(src_valid_i & ~src_take);

  // ===========================================================================
  // Queue
  // ===========================================================================

  hrm_rr_arb #(
      .N(SRCS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_out_valid),
      .advance_i(in_ready),
      .grant_o  (src_grant)
  );

  always_comb begin
    in_evt = '0;
    for (int s = 0; s < SRCS; s++) begin
      if (src_grant[s]) in_evt = src_out[s];
    end
  end

  assign in_valid = |src_out_valid;

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH($bits(err_evt_t))
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_evt),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (head_o),
      .count_o    (count_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  always_comb begin
    staged = count_o;
    for (int s = 0; s < SRCS; s++) staged = staged + CNT_W'(src_count[s]);
  end

  `HRM_ASSERT(a_no_overflow, in_valid && in_ready |-> count_o < CNT_W'(DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_held, held_q == staged, clk_i, rst_ni)
  `HRM_ASSERT(a_one_hot_grant, $onehot0(src_grant), clk_i, rst_ni)

endmodule
