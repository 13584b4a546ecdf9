// =============================================================================
// hrm_tx_sched_rue.sv : wake of connections blocked on cwnd
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_rue
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned DEPTH    = 4,
    localparam int unsigned CIW      = $clog2(NUM_CONN)
) (
    input logic clk_i,
    input logic rst_ni,

    // Connections of the rate-update results, one a cycle
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  logic [CIW-1:0] in_conn_i,

    // Blocked marks: set by a write-back that parks the connection in
    // SCH_BLOCKED, cleared by any other write-back of this path or by setup
    input logic           mark_we_i,
    input logic [CIW-1:0] mark_conn_i,
    input logic           mark_set_i,

    // tx_ctx LOCK of a marked connection
    output logic              lock_valid_o,
    output logic    [CIW-1:0] conn_o,
    input  logic              lock_take_i,
    input  logic              rsp_valid_i,
    input  tx_ctx_t           rsp_data_i,
    output logic              wr_valid_o,
    input  logic              wr_ready_i,
    output tx_ctx_t           wr_data_o,

    // Append to the ring
    output logic rq_valid_o,
    input  logic rq_ready_i
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  typedef enum logic [1:0] {
    R_IDLE,
    R_LOCK,
    R_RSP,
    R_WB
  } rue_state_e;

  // ===========================================================================
  // Mark lookup
  // ===========================================================================

  // The RAM returns the old value for a write in the cycle of the read, so
  // that write is forwarded from a register
  logic mark_rdata;
  logic look_valid_q, fwd_valid_q, fwd_set_q;
  logic [CIW-1:0] look_conn_q;
  logic marked;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH(1)
  ) u_mark (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (in_valid_i),
      .raddr_i(in_conn_i),
      .rdata_o(mark_rdata),
      .we_i   (mark_we_i),
      .waddr_i(mark_conn_i),
      .wdata_i(mark_set_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_valid_q <= 1'b0;
      fwd_valid_q  <= 1'b0;
    end else begin
      look_valid_q <= in_valid_i;
      fwd_valid_q  <= in_valid_i && mark_we_i && (mark_conn_i == in_conn_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      look_conn_q <= in_conn_i;
      fwd_set_q   <= mark_set_i;
    end
  end

  assign marked = look_valid_q && (fwd_valid_q ? fwd_set_q : mark_rdata);

  // ===========================================================================
  // Marked connections
  // ===========================================================================

  logic blk_valid, blk_in_ready, blk_pop;
  logic [  CIW-1:0] blk_conn;
  logic [CNT_W-1:0] blk_count;

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(CIW)
  ) u_blocked (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (marked),
      .in_ready_o (blk_in_ready),
      .in_data_i  (look_conn_q),
      .out_valid_o(blk_valid),
      .out_ready_i(blk_pop),
      .out_data_o (blk_conn),
      .count_o    (blk_count)
  );

  // A result is taken only with a place kept for the lookup ahead of it
  assign in_ready_o = ((CNT_W + 1)'(blk_count) + (CNT_W + 1)'(look_valid_q)) < (CNT_W + 1)'(DEPTH);

  // ===========================================================================
  // LOCK, check and wake of one marked connection
  // ===========================================================================

  rue_state_e state_q;
  logic [CIW-1:0] conn_q;
  tx_ctx_t ctx_q;
  logic wake;
  logic wr_done_q, rq_done_q;

  assign blk_pop      = (state_q == R_IDLE) && blk_valid;
  assign lock_valid_o = (state_q == R_LOCK);
  assign conn_o       = conn_q;
  assign wake         = (ctx_q.sched == SCH_BLOCKED) && (ctx_q.state == CONN_OPEN);
  assign wr_valid_o   = (state_q == R_WB) && !wr_done_q;
  assign rq_valid_o   = (state_q == R_WB) && wake && !rq_done_q;

  always_comb begin
    wr_data_o = ctx_q;
    if (wake) wr_data_o.sched = SCH_RING;
  end

  logic wr_ok, rq_ok;

  assign wr_ok = wr_done_q || (wr_valid_o && wr_ready_i);
  assign rq_ok = !wake || rq_done_q || (rq_valid_o && rq_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= R_IDLE;
      conn_q    <= '0;
      wr_done_q <= 1'b0;
      rq_done_q <= 1'b0;
    end else begin
      case (state_q)
        R_IDLE: begin
          if (blk_pop) begin
            conn_q  <= blk_conn;
            state_q <= R_LOCK;
          end
        end
        R_LOCK: if (lock_take_i) state_q <= R_RSP;
        R_RSP:  if (rsp_valid_i) state_q <= R_WB;
        default: begin
          if (wr_valid_o && wr_ready_i) wr_done_q <= 1'b1;
          if (rq_valid_o && rq_ready_i) rq_done_q <= 1'b1;
          if (wr_ok && rq_ok) begin
            wr_done_q <= 1'b0;
            rq_done_q <= 1'b0;
            state_q   <= R_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == R_RSP) && rsp_valid_i) begin
      ctx_q <= rsp_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_in_ready, in_valid_i |-> in_ready_o, clk_i, rst_ni)
  `HRM_ASSERT(a_blocked_room, marked |-> blk_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, rsp_valid_i |-> (state_q == R_RSP), clk_i, rst_ni)
  `HRM_ASSERT(a_mark_known, look_valid_q && !fwd_valid_q |-> !$isunknown(mark_rdata), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lock, lock_valid_o, lock_take_i, conn_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rq, rq_valid_o, rq_ready_i, conn_q, clk_i, rst_ni)

endmodule
