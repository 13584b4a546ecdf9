// =============================================================================
// hrm_tx_sched_rue.sv : wake of connections blocked on cwnd
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_rue
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    parameter  int unsigned DEPTH    = 4,
    // READs in flight, so results are taken at the store's rate
    parameter  int unsigned READS    = 4,
    localparam int unsigned CIW      = $clog2(NUM_CONN)
) (
    input logic clk_i,
    input logic rst_ni,

    // Connections of the rate-update results
    input  logic           in_valid_i,
    output logic           in_ready_o,
    input  logic [CIW-1:0] in_conn_i,

    // tx_ctx READ, then LOCK of a blocked connection
    output logic              lock_valid_o,
    output logic              lock_read_o,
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

  localparam int unsigned RCNT_W = $clog2(READS + 1);

  typedef enum logic [1:0] {
    R_IDLE,
    R_LOCK,
    R_RSP,
    R_WB
  } rue_state_e;

  rue_state_e           state_q;
  logic       [CIW-1:0] conn_q;
  tx_ctx_t              ctx_q;
  logic                 wake;
  logic wr_done_q, rq_done_q;
  logic out_valid, out_ready;
  logic [CIW-1:0] out_conn;
  logic [$clog2(DEPTH+1)-1:0] count;

  hrm_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(CIW)
  ) u_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_conn_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_conn),
      .count_o    (count)
  );

  // ===========================================================================
  // READs in flight and the blocked connections they find
  // ===========================================================================

  logic rd_push, rd_pop, rd_valid, rd_in_ready;
  logic [CIW-1:0] rd_conn;
  logic [RCNT_W-1:0] rd_count;
  logic blk_push, blk_pop, blk_valid, blk_in_ready;
  logic [CIW-1:0] blk_conn;
  logic [RCNT_W-1:0] blk_count;
  logic read_mode, read_room, rd_rsp, rd_pres_q;

  hrm_fifo #(
      .DEPTH(READS),
      .WIDTH(CIW)
  ) u_reads (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_push),
      .in_ready_o (rd_in_ready),
      .in_data_i  (out_conn),
      .out_valid_o(rd_valid),
      .out_ready_i(rd_pop),
      .out_data_o (rd_conn),
      .count_o    (rd_count)
  );

  hrm_fifo #(
      .DEPTH(READS),
      .WIDTH(CIW)
  ) u_blocked (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (blk_push),
      .in_ready_o (blk_in_ready),
      .in_data_i  (rd_conn),
      .out_valid_o(blk_valid),
      .out_ready_i(blk_pop),
      .out_data_o (blk_conn),
      .count_o    (blk_count)
  );

  // Every READ in flight keeps a place for the blocked connection it may
  // find. READs stop while one waits, so its LOCK answer comes alone, but a
  // READ already presented stays until it is taken.
  assign read_mode = (state_q == R_IDLE) && (!blk_valid || rd_pres_q);
  assign read_room = ((RCNT_W + 1)'(rd_count) + (RCNT_W + 1)'(blk_count)) < (RCNT_W + 1)'(READS);
  assign rd_push = read_mode && out_valid && read_room && lock_take_i;
  assign out_ready = rd_push;
  assign rd_rsp = rsp_valid_i && rd_valid;
  assign rd_pop = rd_rsp;
  assign blk_push = rd_rsp && (rsp_data_i.sched == SCH_BLOCKED) && (rsp_data_i.state == CONN_OPEN);
  assign blk_pop = (state_q == R_IDLE) && blk_valid && !rd_valid && !rd_pres_q;

  // ===========================================================================
  // LOCK, check and wake of one blocked connection
  // ===========================================================================

  assign lock_valid_o = read_mode ? (out_valid && read_room) : (state_q == R_LOCK);
  assign lock_read_o = read_mode;
  assign conn_o = read_mode ? out_conn : conn_q;
  assign wake = (ctx_q.sched == SCH_BLOCKED) && (ctx_q.state == CONN_OPEN);
  assign wr_valid_o = (state_q == R_WB) && !wr_done_q;
  assign rq_valid_o = (state_q == R_WB) && wake && !rq_done_q;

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
      rd_pres_q <= 1'b0;
    end else begin
      rd_pres_q <= lock_valid_o && lock_read_o && !lock_take_i;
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

  `HRM_ASSERT(a_bound, count <= $bits(count)'(DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_rsp_expected, rsp_valid_i |-> rd_valid || (state_q == R_RSP), clk_i, rst_ni)
  `HRM_ASSERT(a_lock_alone, (state_q != R_IDLE) |-> !rd_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_read_room, rd_push |-> rd_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_blocked_room, blk_push |-> blk_in_ready, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rq, rq_valid_o, rq_ready_i, conn_q, clk_i, rst_ni)

endmodule
