// =============================================================================
// hrm_tx_sched_job.sv : per-packet descriptor work of the picks
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_job
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_PICKS = 8,
    localparam int unsigned PKW       = $clog2(NUM_PICKS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Jobs of the picks: PSN write, link read, list append, send reference.
    // A resend walk passing a packet reads the link alone, and a self read
    // asks for the RSN of a walk's cursor.
    input  logic      [NUM_PICKS-1:0] job_valid_i,
    output logic      [NUM_PICKS-1:0] job_ready_o,
    input  desc_t     [NUM_PICKS-1:0] job_desc_i,
    input  desc_psn_t [NUM_PICKS-1:0] job_psn_i,
    input  logic      [NUM_PICKS-1:0] job_psn_wr_i,
    input  logic      [NUM_PICKS-1:0] job_pop_i,
    input  logic      [NUM_PICKS-1:0] job_append_i,
    input  logic      [NUM_PICKS-1:0] job_ref_i,
    input  logic      [NUM_PICKS-1:0] job_self_i,
    input  desc_t     [NUM_PICKS-1:0] job_tail_i,
    output logic      [NUM_PICKS-1:0] job_done_o,
    output logic      [NUM_PICKS-1:0] lk_rsp_o,

    // Descriptor store
    output logic      lk_rd_valid_o,
    input  logic      lk_rd_ready_i,
    output desc_t     lk_rd_desc_o,
    output logic      lk_rd_self_o,
    input  logic      lk_rsp_valid_i,
    output logic      lk_wr_valid_o,
    input  logic      lk_wr_ready_i,
    output desc_t     lk_wr_desc_o,
    output desc_t     lk_wr_next_o,
    output logic      psn_wr_valid_o,
    output desc_t     psn_wr_desc_o,
    output desc_psn_t psn_wr_data_o,

    // Send references
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o
);

  logic [NUM_PICKS-1:0] grant;
  logic [PKW-1:0] gid, id_q;
  logic busy_q, first_q;
  logic rd_done_q, wr_done_q, ref_done_q;
  desc_t desc_q, tail_q;
  desc_psn_t psn_q;
  logic psn_wr_q, pop_q, append_q, sref_q, self_q;
  logic rd_ok, wr_ok, ref_ok, finish, take;

  hrm_rr_arb #(
      .N(NUM_PICKS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (job_valid_i),
      .advance_i(take),
      .grant_o  (grant)
  );

  always_comb begin
    gid = '0;
    for (int unsigned p = 0; p < NUM_PICKS; p++) begin
      if (grant[p]) gid = PKW'(p);
    end
  end

  assign rd_ok       = !pop_q || rd_done_q || lk_rd_ready_i;
  assign wr_ok       = !append_q || wr_done_q || lk_wr_ready_i;
  assign ref_ok      = !sref_q || ref_done_q || ref_ready_i;
  assign finish      = busy_q && rd_ok && wr_ok && ref_ok;
  assign take        = (job_valid_i != '0) && (!busy_q || finish);
  assign job_ready_o = take ? grant : '0;

  // The PSN RAM never stalls, so its write goes in the first cycle
  assign psn_wr_valid_o = busy_q && first_q && psn_wr_q;
  assign psn_wr_desc_o  = desc_q;
  assign psn_wr_data_o  = psn_q;

  assign lk_rd_valid_o  = busy_q && pop_q && !rd_done_q;
  assign lk_rd_desc_o   = desc_q;
  assign lk_rd_self_o   = self_q;
  assign lk_wr_valid_o  = busy_q && append_q && !wr_done_q;
  assign lk_wr_desc_o   = tail_q;
  assign lk_wr_next_o   = desc_q;
  assign ref_valid_o    = busy_q && sref_q && !ref_done_q;
  assign ref_o          = '{desc: desc_q, kind: REF_SEND, take: 1'b1};

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_done
    assign job_done_o[p] = finish && (id_q == PKW'(p));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      first_q    <= 1'b0;
      rd_done_q  <= 1'b0;
      wr_done_q  <= 1'b0;
      ref_done_q <= 1'b0;
      id_q       <= '0;
    end else begin
      first_q <= take;
      if (take) begin
        busy_q     <= 1'b1;
        id_q       <= gid;
        rd_done_q  <= 1'b0;
        wr_done_q  <= 1'b0;
        ref_done_q <= 1'b0;
      end else if (finish) begin
        busy_q <= 1'b0;
      end else begin
        if (lk_rd_valid_o && lk_rd_ready_i) rd_done_q <= 1'b1;
        if (lk_wr_valid_o && lk_wr_ready_i) wr_done_q <= 1'b1;
        if (ref_valid_o && ref_ready_i) ref_done_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      desc_q   <= job_desc_i[gid];
      tail_q   <= job_tail_i[gid];
      psn_q    <= job_psn_i[gid];
      psn_wr_q <= job_psn_wr_i[gid];
      pop_q    <= job_pop_i[gid];
      append_q <= job_append_i[gid];
      sref_q   <= job_ref_i[gid];
      self_q   <= job_self_i[gid];
    end
  end

  // Link responses return in request order
  logic tag_out_valid, tag_in_ready;
  logic [PKW-1:0] tag_out_id;
  logic [    2:0] tag_count;

  hrm_fifo #(
      .DEPTH(4),
      .WIDTH(PKW)
  ) u_tag (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_rd_valid_o && lk_rd_ready_i),
      .in_ready_o (tag_in_ready),
      .in_data_i  (id_q),
      .out_valid_o(tag_out_valid),
      .out_ready_i(lk_rsp_valid_i),
      .out_data_o (tag_out_id),
      .count_o    (tag_count)
  );

  for (genvar p = 0; p < NUM_PICKS; p++) begin : g_lk_rsp
    assign lk_rsp_o[p] = lk_rsp_valid_i && (tag_out_id == PKW'(p));
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_lk_rd, lk_rd_valid_o, lk_rd_ready_i, lk_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_wr, lk_wr_valid_o, lk_wr_ready_i, {lk_wr_desc_o, lk_wr_next_o}, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_tag_room, (lk_rd_valid_o && lk_rd_ready_i) |-> tag_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_tag_bound, tag_count <= 3'd1 + 3'(lk_rsp_valid_i), clk_i, rst_ni)
  `HRM_ASSERT(a_lk_rsp_tagged, lk_rsp_valid_i |-> tag_out_valid, clk_i, rst_ni)
  `HRM_ASSERT(a_self_read_only, busy_q && self_q |-> pop_q && !psn_wr_q && !append_q && !sref_q,
              clk_i, rst_ni)

endmodule
