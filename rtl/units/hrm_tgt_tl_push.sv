// =============================================================================
// hrm_tgt_tl_push.sv : target push slots, answers and CIE records
// =============================================================================

`include "hrm_assert.svh"

module hrm_tgt_tl_push
  import hrm_pkg::*;
  import hrm_tgt_tl_pkg::*;
#(
    parameter  int unsigned TGT_SLOTS = 64,
    localparam int unsigned SW        = $clog2(TGT_SLOTS)
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Head of the class stream
    input  rx_pkt_meta_t          rx_meta_i,
    input  logic                  rx_ack_req_i,
    input  logic                  probe_take_i,
    output logic                  probe_ready_o,
    input  logic                  slot_alloc_i,
    output logic         [SW-1:0] new_slot_o,
    output logic                  slot_ret_o,

    // ULP answers to pushes
    input  logic     ans_valid_i,
    output logic     ans_ready_o,
    input  tgt_rsp_t ans_i,

    // Teardown of a connection
    input logic  td_done_i,
    input conn_t td_conn_i,

    // Receive context updates and their results
    output logic           ans_op_valid_o,
    input  logic           ans_op_ready_i,
    output tctx_op_t       ans_op_o,
    output logic           lk_op_valid_o,
    input  logic           lk_op_ready_i,
    output tctx_op_t       lk_op_o,
    input  logic           cie_valid_i,
    input  logic           cie_stale_i,
    input  logic     [7:0] cie_slot_i,
    input  logic           close_valid_i,
    input  conn_t          close_conn_i,
    input  logic           close_open_i,
    input  gen_t           close_gen_i,

    output logic dup_drop_o,

    // Free slots and slots held as CIE records
    output logic [7:0] free_slots_o,
    output logic [7:0] records_o
);

  localparam int unsigned P1_DEPTH = 3;

  // ===========================================================================
  // Slot pool
  // ===========================================================================

  // Free slots: never used ones from a counter, then returned ones
  logic [SW:0] fresh_q;
  logic fl_valid, fl_in_valid, fl_in_ready;
  logic [SW-1:0] fl_head, fl_in;
  logic [$clog2(TGT_SLOTS+1)-1:0] unused_fl_level;
  logic [TGT_SLOTS-1:0] live_q;

  assign new_slot_o = (fresh_q < (SW + 1)'(TGT_SLOTS)) ? SW'(fresh_q) : fl_head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (slot_alloc_i && (fresh_q < (SW + 1)'(TGT_SLOTS))) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  hrm_fifo #(
      .DEPTH(TGT_SLOTS),
      .WIDTH(SW)
  ) u_free_slots (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fl_in_valid),
      .in_ready_o (fl_in_ready),
      .in_data_i  (fl_in),
      .out_valid_o(fl_valid),
      .out_ready_i(slot_alloc_i && (fresh_q == (SW + 1)'(TGT_SLOTS))),
      .out_data_o (fl_head),
      .count_o    (unused_fl_level)
  );

  // Pushes held by the ULP
  slot_t slot_wdata, slot_rdata;

  always_comb begin
    slot_wdata         = '0;
    slot_wdata.conn    = rx_meta_i.conn;
    slot_wdata.gen     = rx_meta_i.gen;
    slot_wdata.ordered = rx_meta_i.ordered;
    slot_wdata.psn     = rx_meta_i.psn;
    slot_wdata.rsn     = rx_meta_i.rsn;
    slot_wdata.handle  = rx_meta_i.src_handle;
    slot_wdata.t1      = rx_meta_i.t1;
    slot_wdata.arrival = rx_meta_i.arrival;
    slot_wdata.ack_req = rx_ack_req_i;
  end

  hrm_ram_1r1w #(
      .DEPTH(TGT_SLOTS),
      .WIDTH($bits(slot_t))
  ) u_slots (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (ans_ready_o),
      .raddr_i(SW'(ans_i.handle.index)),
      .rdata_o(slot_rdata),
      .we_i   (slot_alloc_i),
      .waddr_i(new_slot_o),
      .wdata_i(slot_wdata)
  );

  // ===========================================================================
  // ULP answers through the slot table
  // ===========================================================================

  logic rd_pend_q, p1_valid, p1_fire, p1_in_ready, slot_live;
  tgt_rsp_t rd_rsp_q, p1_rsp;
  slot_t p1_slot;
  logic [$clog2(P1_DEPTH+1)-1:0] p1_count;

  // One answer a cycle: the queue has room for the slot read in flight
  assign ans_ready_o = ans_valid_i && ((32'(p1_count) + 32'(rd_pend_q)) < P1_DEPTH);
  assign slot_live = live_q[SW'(rd_rsp_q.handle.index)];
  assign p1_fire = p1_valid && ans_op_ready_i;

  // An answer for a slot not held is dropped
  hrm_fifo #(
      .DEPTH(P1_DEPTH),
      .WIDTH($bits(tgt_rsp_t) + $bits(slot_t))
  ) u_push_ans (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_pend_q && slot_live),
      .in_ready_o (p1_in_ready),
      .in_data_i  ({rd_rsp_q, slot_rdata}),
      .out_valid_o(p1_valid),
      .out_ready_i(p1_fire),
      .out_data_o ({p1_rsp, p1_slot}),
      .count_o    (p1_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      rd_rsp_q  <= '0;
      live_q    <= '0;
    end else begin
      rd_pend_q <= ans_ready_o;
      if (ans_ready_o) rd_rsp_q <= ans_i;
      if (slot_alloc_i) live_q[new_slot_o] <= 1'b1;
      if (rd_pend_q && slot_live) live_q[SW'(rd_rsp_q.handle.index)] <= 1'b0;
    end
  end

  always_comb begin
    ans_op_o = '0;
    ans_op_o.conn = p1_slot.conn;
    ans_op_o.gen = p1_slot.gen;
    ans_op_o.psn = p1_slot.psn;
    ans_op_o.rsn = p1_slot.rsn;
    ans_op_o.handle = p1_slot.handle;
    ans_op_o.t1 = p1_slot.t1;
    ans_op_o.arrival = p1_slot.arrival;
    ans_op_o.code = p1_rsp.code;
    ans_op_o.ack_req = p1_slot.ack_req;
    ans_op_o.slot = 8'(p1_rsp.handle.index[SW-1:0]);
    ans_op_o.retry_ns = rnr_retry_ns(p1_rsp.delay_us, cfg_i.rnr_min_ns);
    unique case (p1_rsp.status)
      TRSP_ACCEPT: ans_op_o.op = TOP_PUSH_ACC;
      TRSP_RNR:    ans_op_o.op = TOP_PUSH_RNR;
      default:     ans_op_o.op = TOP_PUSH_CIE;
    endcase
  end

  assign ans_op_valid_o = p1_valid;

  // ===========================================================================
  // Close of a torn-down connection
  // ===========================================================================

  // The register block closes the receive side only after the teardown
  // walk, so a TRSP_CIE answer in between passes its generation check. The
  // receive state is read again until it is closed or of another
  // generation, and the records it rules out are then freed.
  typedef enum logic {
    CL_IDLE,
    CL_POLL
  } close_e;

  close_e close_q;
  conn_t  close_conn_q;
  gen_t   close_gen_q;
  logic close_out_q, close_seen_q, close_go, close_res, close_done, lk_ready;
  tctx_op_t close_op;

  assign close_go = (close_q == CL_POLL) && !close_out_q && lk_ready;
  assign close_res = close_valid_i && (close_q == CL_POLL) && (close_conn_i == close_conn_q);
  assign close_done = close_res && (!close_open_i ||
                                    (close_seen_q && (close_gen_i != close_gen_q)));

  always_comb begin
    close_op      = '0;
    close_op.op   = TOP_CLOSE;
    close_op.conn = close_conn_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_q      <= CL_IDLE;
      close_conn_q <= '0;
      close_gen_q  <= '0;
      close_out_q  <= 1'b0;
      close_seen_q <= 1'b0;
    end else begin
      if (close_valid_i) close_out_q <= 1'b0;
      if (close_go) close_out_q <= 1'b1;
      if (td_done_i) begin
        close_q      <= CL_POLL;
        close_conn_q <= td_conn_i;
        close_seen_q <= 1'b0;
      end else if (close_done) begin
        close_q <= CL_IDLE;
      end else if (close_res && !close_seen_q) begin
        close_seen_q <= 1'b1;
        close_gen_q  <= close_gen_i;
      end
    end
  end

  // ===========================================================================
  // CIE records
  // ===========================================================================

  // A push answered TRSP_CIE keeps its slot as the record. The record is
  // looked up by a push sent again or a fill, both of which the parser
  // passes on as a probe without payload, in class order.
  cie_rec_t [TGT_SLOTS-1:0] rec_q, rec_c;
  logic [TGT_SLOTS-1:0] rec_valid_q, rec_valid_c, rec_wait_q, dead_q;
  logic [TGT_SLOTS-1:0] hit, kill, td_hit, stale_hit, close_hit, drainable, drain_pick;
  logic [SW-1:0] ans_slot, drain_slot;
  logic cie_new, ans_ret, drain_any, lk_fill, lk_hit;
  logic [7:0] lk_code;

  assign ans_slot = SW'(rd_rsp_q.handle.index);
  assign cie_new  = rd_pend_q && slot_live && (rd_rsp_q.status == TRSP_CIE);
  assign ans_ret  = rd_pend_q && slot_live && (rd_rsp_q.status != TRSP_CIE);

  always_comb begin
    rec_c       = rec_q;
    rec_valid_c = rec_valid_q;
    if (cie_new) begin
      rec_c[ans_slot].conn  = slot_rdata.conn;
      rec_c[ans_slot].gen   = slot_rdata.gen;
      rec_c[ans_slot].psn   = slot_rdata.psn;
      rec_c[ans_slot].code  = rd_rsp_q.code;
      rec_valid_c[ans_slot] = 1'b1;
    end
  end

  // Lookup
  always_comb begin
    lk_code = '0;
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      hit[i] = rec_valid_q[i] && (rec_q[i].conn == rx_meta_i.conn) &&
               (rec_q[i].gen == rx_meta_i.gen) && (rec_q[i].psn == rx_meta_i.psn);
      if (hit[i]) lk_code = lk_code | rec_q[i].code;
    end
  end

  assign lk_hit  = (hit != '0);
  assign lk_fill = (rx_meta_i.pkt_type == PKT_RESYNC);

  // Frees: a fill, a teardown, or an answer whose connection has gone
  always_comb begin
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      td_hit[i] = td_done_i && rec_valid_c[i] && (rec_c[i].conn == td_conn_i);
      stale_hit[i] = cie_valid_i && cie_stale_i && (cie_slot_i == 8'(i)) && rec_valid_c[i];
      close_hit[i] = close_done && rec_valid_c[i] && (rec_c[i].conn == close_conn_q) &&
                     !(close_open_i && (rec_c[i].gen == close_gen_i));
    end
  end

  assign kill = td_hit | stale_hit | close_hit | ((probe_take_i && lk_fill) ? hit : '0);

  // A record whose generation check is still out keeps its slot, so the
  // check never lands on a reused slot
  assign drainable = dead_q & ~rec_wait_q;
  assign drain_pick = drainable & (~drainable + 1'b1);
  assign drain_any = !ans_ret && (drainable != '0);

  always_comb begin
    drain_slot = '0;
    for (int unsigned i = 0; i < TGT_SLOTS; i++) begin
      if (drain_pick[i]) drain_slot = SW'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_wait_q  <= '0;
      dead_q      <= '0;
    end else begin
      rec_valid_q <= rec_valid_c & ~kill;
      dead_q      <= (dead_q & ~(drain_any ? drain_pick : '0)) | kill;
      if (cie_valid_i) rec_wait_q[SW'(cie_slot_i)] <= 1'b0;
      if (cie_new) rec_wait_q[ans_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    rec_q <= rec_c;
  end

  assign fl_in_valid = ans_ret || drain_any;
  assign fl_in       = ans_ret ? ans_slot : drain_slot;
  assign slot_ret_o  = fl_in_valid;

  // ===========================================================================
  // Lookup results for the receive context
  // ===========================================================================

  logic lk_in_valid;
  tctx_op_t lk_in;
  logic [1:0] unused_lk_level;

  always_comb begin
    lk_in         = '0;
    lk_in.conn    = rx_meta_i.conn;
    lk_in.gen     = rx_meta_i.gen;
    lk_in.psn     = rx_meta_i.psn;
    lk_in.rsn     = rx_meta_i.rsn;
    lk_in.handle  = rx_meta_i.src_handle;
    lk_in.t1      = rx_meta_i.t1;
    lk_in.arrival = rx_meta_i.arrival;
    lk_in.code    = lk_code;
    lk_in.ack_req = rx_ack_req_i;
    if (!lk_fill) begin
      lk_in.op = TOP_CIE_AGAIN;
    end else begin
      lk_in.op = lk_hit ? TOP_FILL : TOP_FILL_DUP;
    end
  end

  // A push sent again with no record was counted by the parser
  assign lk_in_valid = probe_take_i && (lk_fill || lk_hit);

  hrm_fifo #(
      .DEPTH(2),
      .WIDTH($bits(tctx_op_t))
  ) u_lookup (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_in_valid || close_go),
      .in_ready_o (lk_ready),
      .in_data_i  (close_go ? close_op : lk_in),
      .out_valid_o(lk_op_valid_o),
      .out_ready_i(lk_op_ready_i),
      .out_data_o (lk_op_o),
      .count_o    (unused_lk_level)
  );

  assign probe_ready_o = lk_ready && !close_go;
  assign dup_drop_o    = probe_take_i && lk_fill && !lk_hit;

  // ===========================================================================
  // Levels
  // ===========================================================================

  // Records are counted in two stages of eight-bit groups
  localparam int unsigned GROUPS = (TGT_SLOTS + 7) / 8;

  logic [TGT_SLOTS-1:0] held_rec;
  logic [GROUPS*8-1:0] held_pad;
  logic [GROUPS-1:0][3:0] group_q;
  logic [7:0] free_q, records_q, records_sum;

  assign held_rec = rec_valid_q | dead_q;
  assign held_pad = (GROUPS * 8)'(held_rec);

  always_comb begin
    records_sum = '0;
    for (int unsigned g = 0; g < GROUPS; g++) records_sum = records_sum + 8'(group_q[g]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q   <= '0;
      free_q    <= 8'(TGT_SLOTS);
      records_q <= '0;
    end else begin
      for (int unsigned g = 0; g < GROUPS; g++) group_q[g] <= 4'($countones(held_pad[g*8+:8]));
      free_q <= 8'(TGT_SLOTS - 32'(fresh_q)) + 8'(unused_fl_level);
      records_q <= records_sum;
    end
  end

  assign free_slots_o = free_q;
  assign records_o    = records_q;

  // ===========================================================================
  // Checks
  // ===========================================================================

  `HRM_ASSERT(a_slot_free, slot_alloc_i |-> ((fresh_q < (SW + 1)'(TGT_SLOTS)) || fl_valid), clk_i,
              rst_ni)
  `HRM_ASSERT(a_slot_list_room, fl_in_valid |-> fl_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_record_unique, $onehot0(hit), clk_i, rst_ni)
  `HRM_ASSERT(a_record_slot_held, cie_new |-> !rec_valid_q[ans_slot] && !dead_q[ans_slot], clk_i,
              rst_ni)
  `HRM_ASSERT(a_record_check_owed, cie_valid_i |-> rec_wait_q[SW'(cie_slot_i)], clk_i, rst_ni)
  `HRM_ASSERT(a_close_one_out, close_valid_i |-> close_out_q, clk_i, rst_ni)
  `HRM_ASSERT(a_close_lookup_alone, close_go |-> !lk_in_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_push_ans_room, (rd_pend_q && slot_live) |-> p1_in_ready, clk_i, rst_ni)

endmodule
