// =============================================================================
// hrm_timer_mgr_free.sv : descriptor free list with the target reserve
// =============================================================================

`include "hrm_assert.svh"

module hrm_timer_mgr_free
  import hrm_pkg::*;
#(
    parameter int unsigned POOL   = 1024,
    parameter int unsigned PIDX_W = $clog2(POOL)
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic            enable_i,
    input logic [DESC_W:0] reserve_i,

    // Descriptors held by admission for pull requests, still free
    input logic [DESC_W:0] tgt_spare_i,

    // Admission's descriptors given back on request
    output logic              ret_req_o,
    input  logic              ret_valid_i,
    input  logic [PIDX_W-1:0] ret_desc_i,

    // Freed descriptors, at most one per cycle
    input logic              push_valid_i,
    input logic [PIDX_W-1:0] push_desc_i,

    output logic              ini_valid_o,
    input  logic              ini_ready_i,
    output logic [PIDX_W-1:0] ini_desc_o,

    output logic              tgt_valid_o,
    input  logic              tgt_ready_i,
    output logic [PIDX_W-1:0] tgt_desc_o,

    output logic [DESC_W:0] free_count_o,
    output logic [     1:0] ini_held_o
);

  localparam int unsigned CNT_W = PIDX_W + 1;
  localparam int unsigned INI_DEPTH = 2;
  localparam int unsigned TGT_DEPTH = 2;

  // Never-used indices, then the recycle queue
  logic [ CNT_W-1:0] next_new_q;
  logic [ CNT_W-1:0] queued_q;
  logic [PIDX_W-1:0] wr_ptr_q;
  logic [PIDX_W-1:0] rd_ptr_q;
  logic [PIDX_W-1:0] queue_rdata;
  logic              new_left;
  logic              supply;

  // Fetch stage
  logic              ini_room;
  logic              tgt_room;
  logic              ini_want;
  logic              tgt_want;
  logic              fetch;
  logic              fetch_tgt;
  logic              turn_q;
  logic              got_valid_q;
  logic              got_tgt_q;
  logic              got_ram_q;
  logic [PIDX_W-1:0] got_desc_q;
  logic [PIDX_W-1:0] got_desc;

  // Offers and counts
  logic              ini_push_ready;
  logic              tgt_push_ready;
  logic [       1:0] ini_count;
  logic              got_ini;
  logic [       1:0] tgt_count;
  logic [  DESC_W:0] free_q;
  logic              tgt_take;

  assign new_left  = (32'(next_new_q) < POOL);
  assign supply    = new_left || (queued_q != '0);

  // ===========================================================================
  // Fetch
  // ===========================================================================

  // Initiator offers are fetched only above the reserve and leave the free
  // count at once, so the reserve stays exact for the target side. The
  // descriptors that admission holds count as free, as they do in
  // REG_STATUS. A fetch may replace an offer taken in the same cycle, so the
  // initiator can take one every cycle.
  //
  // Target offers and admission's descriptors are kept within the reserve.
  // More would stay out of the initiator's reach once the free list runs
  // dry, and the initiator would stall above the reserve. Offers fetched
  // under a larger reserve are taken back for the initiator in that case,
  // and then admission's descriptors above the reserve, one request at a
  // time. An answer comes in the next cycle, when nothing else can enter the
  // initiator FIFO.
  logic [DESC_W+1:0] free_total;
  logic [DESC_W+1:0] tgt_held;
  logic              ini_need;
  logic              take_back;
  logic              tgt_head_valid;
  logic              ret_pend_q;

  assign free_total = (DESC_W + 2)'(free_q) + (DESC_W + 2)'(tgt_spare_i);
  assign tgt_held   = (DESC_W + 2)'(tgt_count) + (DESC_W + 2)'(got_valid_q && got_tgt_q) +
                      (DESC_W + 2)'(tgt_spare_i);

  assign got_ini   = got_valid_q && !got_tgt_q;
  assign ini_room  = ((3'(ini_count) + 3'(got_ini) + 3'(ret_valid_i)) < 3'(INI_DEPTH)) ||
                     (ini_valid_o && ini_ready_i);
  assign tgt_room  = (tgt_count + 2'(got_valid_q && got_tgt_q)) < 2'(TGT_DEPTH);
  assign ini_need  = enable_i && ini_room && (32'(free_total) > 32'(reserve_i));
  assign ini_want  = ini_need && supply;
  assign tgt_want  = enable_i && supply && tgt_room && (32'(tgt_held) < 32'(reserve_i));
  // The offer goes straight into the initiator FIFO, so it needs a free
  // entry there rather than one freed by a take in the same cycle
  assign take_back = ini_need && ini_push_ready && !supply && !got_ini && tgt_head_valid &&
                     !tgt_ready_i && (32'(tgt_held) > 32'(reserve_i));
  assign ret_req_o = ini_need && ini_push_ready && !supply && !got_valid_q && !tgt_head_valid &&
                        !ret_pend_q && (32'(tgt_spare_i) > 32'(reserve_i));
  assign fetch_tgt = tgt_want && (!ini_want || turn_q);
  assign fetch     = ini_want || tgt_want;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_new_q  <= '0;
      queued_q    <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      turn_q      <= 1'b0;
      got_valid_q <= 1'b0;
      got_tgt_q   <= 1'b0;
      got_ram_q   <= 1'b0;
      ret_pend_q  <= 1'b0;
    end else begin
      ret_pend_q  <= ret_req_o;
      got_valid_q <= fetch;
      got_tgt_q   <= fetch_tgt;
      got_ram_q   <= !new_left;
      if (ini_want && tgt_want) begin
        turn_q <= !turn_q;
      end
      if (fetch && new_left) begin
        next_new_q <= next_new_q + 1'b1;
      end
      if (fetch && !new_left) begin
        rd_ptr_q <= (32'(rd_ptr_q) == POOL - 1) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push_valid_i) begin
        wr_ptr_q <= (32'(wr_ptr_q) == POOL - 1) ? '0 : wr_ptr_q + 1'b1;
      end
      queued_q <= queued_q + CNT_W'(push_valid_i) - CNT_W'(fetch && !new_left);
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch) begin
      got_desc_q <= next_new_q[PIDX_W-1:0];
    end
  end

  hrm_ram_1r1w #(
      .DEPTH (POOL),
      .WIDTH (PIDX_W),
      .ADDR_W(PIDX_W)
  ) u_queue_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (fetch && !new_left),
      .raddr_i(rd_ptr_q),
      .rdata_o(queue_rdata),
      .we_i   (push_valid_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_desc_i)
  );

  assign got_desc = got_ram_q ? queue_rdata : got_desc_q;

  // ===========================================================================
  // Offers
  // ===========================================================================

  hrm_fifo #(
      .DEPTH(INI_DEPTH),
      .WIDTH(PIDX_W)
  ) u_ini_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (got_ini || take_back || ret_valid_i),
      .in_ready_o (ini_push_ready),
      .in_data_i  (take_back ? tgt_desc_o : ret_valid_i ? ret_desc_i : got_desc),
      .out_valid_o(ini_valid_o),
      .out_ready_i(ini_ready_i),
      .out_data_o (ini_desc_o),
      .count_o    (ini_count)
  );

  hrm_fifo #(
      .DEPTH(TGT_DEPTH),
      .WIDTH(PIDX_W)
  ) u_tgt_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (got_valid_q && got_tgt_q),
      .in_ready_o (tgt_push_ready),
      .in_data_i  (got_desc),
      .out_valid_o(tgt_head_valid),
      .out_ready_i(tgt_ready_i || take_back),
      .out_data_o (tgt_desc_o),
      .count_o    (tgt_count)
  );

  // A target offer is shown only while admission can take it, so an offer
  // taken back has never been presented
  assign tgt_valid_o = tgt_head_valid && tgt_ready_i;
  assign tgt_take    = tgt_valid_o;

  // Free count: down at an initiator fetch, a take-back or a target take,
  // up at a free
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= (DESC_W + 1)'(POOL);
    end else begin
      free_q <= free_q + (DESC_W + 1)'(push_valid_i) - (DESC_W + 1)'(fetch && !fetch_tgt) -
                (DESC_W + 1)'(take_back) - (DESC_W + 1)'(tgt_take);
    end
  end

  assign free_count_o = free_q;
  assign ini_held_o   = ini_count + 2'(got_ini);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [CNT_W+1:0] held;
  assign held = (CNT_W + 2)'(POOL - 32'(next_new_q)) + (CNT_W + 2)'(queued_q) +
                (CNT_W + 2)'(tgt_count) + (CNT_W + 2)'(got_valid_q && got_tgt_q);

  `HRM_ASSERT(a_free_count, 32'(free_q) == 32'(held), clk_i, rst_ni)
  `HRM_ASSERT(a_queue_room, push_valid_i |-> ((32'(free_q) + 32'(ini_held_o)) < POOL), clk_i,
              rst_ni)
  `HRM_ASSERT(a_ini_room, got_ini |-> ini_push_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_room, (got_valid_q && got_tgt_q) |-> tgt_push_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_ini_reserve, (fetch && !fetch_tgt) |-> (32'(free_total) > 32'(reserve_i)), clk_i,
              rst_ni)
  `HRM_ASSERT(a_fetch_supply, fetch |-> supply, clk_i, rst_ni)
  `HRM_ASSERT(a_tgt_reserve, fetch_tgt |-> (32'(tgt_held) < 32'(reserve_i)), clk_i, rst_ni)
  `HRM_ASSERT(a_take_back_room, take_back |-> ini_push_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_take_back_alone, take_back |-> !(fetch || got_ini || tgt_take), clk_i, rst_ni)
  `HRM_ASSERT(a_return_asked, ret_valid_i |-> ret_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_return_alone, ret_valid_i |-> ini_push_ready && !got_ini && !take_back, clk_i,
              rst_ni)
  `HRM_ASSERT(a_push_range, push_valid_i |-> (32'(push_desc_i) < POOL), clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ini, ini_valid_o, ini_ready_i, ini_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tgt, tgt_valid_o, tgt_ready_i, tgt_desc_o, clk_i, rst_ni)

endmodule
