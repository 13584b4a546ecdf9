// =============================================================================
// hrm_ack_proc_link.sv : link port, grants and output queues of the walks
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_link
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned POOL  = 1024,
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1,
    localparam int unsigned WALKS = JOBS * NUM_WIN
) (
    input logic clk_i,
    input logic rst_ni,

    // Job entries and their held contexts
    input conn_t   [JOBS-1:0] conn_i,
    input tx_ctx_t [JOBS-1:0] ctx_i,
    input logic    [JOBS-1:0] evt_sent_i,

    // Step requests of the walks
    input logic       [WALKS-1:0] walk_req_i,
    input walk_mode_e [WALKS-1:0] walk_mode_i,
    input desc_t      [WALKS-1:0] walk_held_i,
    input logic       [WALKS-1:0] walk_ans_i,
    input desc_kind_e [WALKS-1:0] walk_kind_i,
    input logic       [WALKS-1:0] walk_step_i,
    input logic       [WALKS-1:0] walk_rd_i,
    input logic       [WALKS-1:0] walk_self_i,
    input logic       [WALKS-1:0] walk_cpl_i,
    input logic       [WALKS-1:0] walk_lost_i,
    input logic       [WALKS-1:0] walk_bit_i,
    input logic       [WALKS-1:0] walk_more_i,   // a release with more to read after its answer
    input logic       [WALKS-1:0] walk_soon_i,   // requests in the next cycle, not now

    // Grant
    output logic                   walk_go_o,
    output logic       [WALKS-1:0] walk_grant_o,
    output logic       [JOB_W-1:0] grant_entry_o,
    output win_e                   grant_win_o,
    output walk_mode_e             grant_mode_o,

    // Link reads in flight and their answers
    output logic                   rd1_valid_o,
    output logic       [JOB_W-1:0] rd1_entry_o,
    output walk_mode_e             rd1_mode_o,
    output logic                   ans_valid_o,
    output logic       [JOB_W-1:0] ans_entry_o,
    output win_e                   ans_win_o,
    output walk_mode_e             ans_mode_o,
    output logic                   ans_self_o,
    output desc_t                  ans_desc_o,
    output logic                   ans_flag_o,
    output logic                   rel_flag_o,
    output logic                   ans_pass_o,

    // Private link port of the descriptor store
    output logic       rl_rd_valid_o,
    output desc_t      rl_rd_desc_o,
    output logic       rl_rd_self_o,
    input  logic       rl_rsp_valid_i,
    input  desc_t      rl_rsp_next_i,
    input  desc_kind_e rl_rsp_kind_i,

    // Data-acknowledged marks of the descriptors
    input  logic  [POOL-1:0] acked_i,
    input  logic  [POOL-1:0] passed_i,
    output logic             mark_valid_o,
    output desc_t            mark_desc_o,

    // Released head
    output logic rel_tail_o,

    // Packets declared lost
    output logic      loss_valid_o,
    input  logic      loss_ready_i,
    output retx_req_t loss_cmd_o,
    output logic      loss_evt_o,
    output seq_t      loss_psn_o,

    // List references and completions
    output logic     [2:0] ref_count_o,
    output logic     [2:0] cpl_count_o,
    output logic           ref_valid_o,
    input  logic           ref_ready_i,
    output ref_msg_t       ref_o,
    output logic           cpl_valid_o,
    input  logic           cpl_ready_i,
    output cpl_evt_t       cpl_o
);

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;
  localparam int unsigned OUT_DEPTH = 4;

  // ===========================================================================
  // Grant
  // ===========================================================================

  // The store answers exactly two cycles after the read
  logic                   rl_v1_q;
  logic                   rl_v2_q;
  logic       [JOB_W-1:0] rl_e1_q;
  logic       [JOB_W-1:0] rl_e2_q;
  win_e                   rl_w1_q;
  win_e                   rl_w2_q;
  logic                   rl_s1_q;
  logic                   rl_s2_q;
  walk_mode_e             rl_m1_q;
  walk_mode_e             rl_m2_q;
  desc_t                  rl_d1_q;
  desc_t                  rl_d2_q;
  logic                   ans_flag;
  logic                   ans_pass;
  logic                   self_flag;
  logic                   rel_ans;

  // The walk that takes the port is chosen a cycle ahead, so that the port
  // is driven from a registered choice rather than from the requests. The
  // choice is made round robin among the walks that request now and were
  // not chosen, the walks whose link answer arrives next and step on at it,
  // and the walks that request from the next cycle on (a release that an
  // applied ACK starts, a mark step a cycle after its answer). As it is
  // taken it is checked against the request of that cycle, and a walk that
  // no longer requests leaves the port idle.
  logic [WALKS-1:0] pick_q;
  logic [WALKS-1:0] mask_q;
  logic [WALKS-1:0] answer_next;
  logic [WALKS-1:0] expected;
  logic [WALKS-1:0] above;
  logic [WALKS-1:0] pick;
  logic [JOB_W-1:0] pick_e_q;
  win_e             pick_w_q;

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        answer_next[e*NUM_WIN+w] = rl_v1_q && (rl_e1_q == JOB_W'(e)) && (rl_w1_q == win_e'(w)) &&
                                   ((rl_m1_q != M_REL) || walk_more_i[e*NUM_WIN+w]);
      end
    end
  end

  assign expected = (walk_req_i & ~pick_q) | answer_next | walk_soon_i;
  assign above    = expected & mask_q;
  assign pick     = (above != '0) ? (above & (~above + 1'b1)) : (expected & (~expected + 1'b1));

  assign walk_grant_o = walk_req_i & pick_q;
  assign walk_go_o    = (walk_grant_o != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q   <= '0;
      mask_q   <= '1;
      pick_e_q <= '0;
      pick_w_q <= WIN_DATA;
    end else begin
      pick_q <= pick;
      if (walk_go_o) mask_q <= ~((pick_q << 1) - 1'b1) & ~pick_q;
      for (int unsigned k = 0; k < WALKS; k++) begin
        if (pick[k]) begin
          pick_e_q <= JOB_W'(k / NUM_WIN);
          pick_w_q <= win_e'(k % NUM_WIN);
        end
      end
    end
  end

  // The link answer reaches the read address through the last mux only
  logic       [JOB_W-1:0] g_e;
  desc_t                  g_held;
  logic                   g_ans;
  win_e                   g_w;
  walk_mode_e             g_mode;
  desc_t                  g_desc;
  desc_kind_e             g_kind;
  logic                   g_step;
  logic                   g_rd;
  logic                   g_self;
  logic                   g_cpl;
  logic                   g_lost;
  logic                   g_ack_bit;  // the step's data-acknowledged bit
  seq_t                   g_lost_psn;

  // The choice is one-hot, so each field is an OR over the walks
  always_comb begin
    automatic logic [$bits(walk_mode_e)-1:0] mode;
    automatic logic [$bits(desc_kind_e)-1:0] kind;
    g_e        = pick_e_q;
    g_w        = pick_w_q;
    g_held     = '0;
    mode       = '0;
    kind       = '0;
    g_ans      = |(pick_q & walk_ans_i);
    g_step     = |(pick_q & walk_step_i);
    g_rd       = |(pick_q & walk_rd_i);
    g_self     = |(pick_q & walk_self_i);
    g_cpl      = |(pick_q & walk_cpl_i);
    g_lost     = |(pick_q & walk_lost_i);
    g_ack_bit  = |(pick_q & walk_bit_i);
    g_lost_psn = ctx_i[pick_e_q].win[pick_w_q].una + seq_t'(ctx_i[pick_e_q].win[pick_w_q].rack_cnt);
    for (int unsigned k = 0; k < WALKS; k++) begin
      g_held = g_held | (pick_q[k] ? walk_held_i[k] : '0);
      mode   = mode | (pick_q[k] ? walk_mode_i[k] : '0);
      kind   = kind | (pick_q[k] ? walk_kind_i[k] : '0);
    end
    g_mode = walk_mode_e'(mode);
    g_kind = desc_kind_e'(kind);
  end

  assign g_desc = g_ans ? rl_rsp_next_i : g_held;

  assign grant_entry_o = g_e;
  assign grant_win_o   = g_w;
  assign grant_mode_o  = g_mode;

  // ===========================================================================
  // Link reads
  // ===========================================================================

  assign rl_rd_valid_o = walk_go_o && g_rd;
  assign rl_rd_desc_o  = g_desc;
  assign rl_rd_self_o  = g_self;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rl_v1_q <= 1'b0;
      rl_v2_q <= 1'b0;
    end else begin
      rl_v1_q <= rl_rd_valid_o;
      rl_v2_q <= rl_v1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    rl_e1_q <= g_e;
    rl_w1_q <= g_w;
    rl_s1_q <= rl_rd_self_o;
    rl_m1_q <= g_mode;
    rl_d1_q <= g_desc;
    rl_d2_q <= rl_d1_q;
    rl_e2_q <= rl_e1_q;
    rl_w2_q <= rl_w1_q;
    rl_s2_q <= rl_s1_q;
    rl_m2_q <= rl_m1_q;
  end

  // A release reads the descriptor itself, so its mark is looked up from
  // the registered address alone, apart from the link answer
  assign self_flag = acked_i[rl_d2_q[AW-1:0]];
  assign ans_flag  = rl_s2_q ? self_flag : acked_i[rl_rsp_next_i[AW-1:0]];
  assign ans_pass = passed_i[(rl_s2_q?rl_d2_q[AW-1:0] : rl_rsp_next_i[AW-1:0])];
  assign rel_ans = rl_v2_q && (rl_m2_q == M_REL);

  assign rd1_valid_o = rl_v1_q;
  assign rd1_entry_o = rl_e1_q;
  assign rd1_mode_o = rl_m1_q;
  assign ans_valid_o = rl_v2_q;
  assign ans_entry_o = rl_e2_q;
  assign ans_win_o = rl_w2_q;
  assign ans_mode_o = rl_m2_q;
  assign ans_self_o = rl_s2_q;
  assign ans_desc_o = rl_d2_q;
  assign ans_flag_o = ans_flag;
  assign rel_flag_o = self_flag;
  assign ans_pass_o = ans_pass;

  always_comb begin
    rel_tail_o = 1'b0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (rl_w2_q == win_e'(w)) rel_tail_o = (rl_d2_q == ctx_i[rl_e2_q].win[w].out.tail);
    end
  end

  // A bitmap marks a descriptor data-acknowledged once
  assign mark_valid_o = walk_go_o && (g_mode == M_MARK) && g_step && g_ack_bit;
  assign mark_desc_o  = g_desc;

  // ===========================================================================
  // References and completions
  // ===========================================================================

  logic     ref_push;
  logic     cpl_push;
  logic     ref_in_ready;
  logic     cpl_in_ready;
  ref_msg_t ref_in;
  cpl_evt_t cpl_in;

  // A release drops the list reference and completes a push that no bitmap
  // completed
  always_comb begin
    ref_in        = '0;
    ref_in.desc   = rl_d2_q;
    ref_in.kind   = REF_LIST;
    ref_in.take   = 1'b0;
    cpl_in        = '0;
    cpl_in.desc   = rel_ans ? rl_d2_q : g_desc;
    cpl_in.conn   = conn_i[rel_ans?rl_e2_q : g_e];
    cpl_in.status = CPL_OK;
  end

  assign ref_push = rel_ans;
  assign cpl_push = (rel_ans && (rl_rsp_kind_i == DK_PUSH) && !self_flag) || (walk_go_o && g_cpl);

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(ref_msg_t))
  ) u_ref_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ref_push),
      .in_ready_o (ref_in_ready),
      .in_data_i  (ref_in),
      .out_valid_o(ref_valid_o),
      .out_ready_i(ref_ready_i),
      .out_data_o (ref_o),
      .count_o    (ref_count_o)
  );

  hrm_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(cpl_evt_t))
  ) u_cpl_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_in_ready),
      .in_data_i  (cpl_in),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_ready_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count_o)
  );

  // ===========================================================================
  // Lost packets: sent again with retx and ack_req, first one with a rate
  // event
  // ===========================================================================

  assign loss_valid_o = walk_go_o && g_lost;
  assign loss_evt_o   = !evt_sent_i[g_e];
  assign loss_psn_o   = g_lost_psn;

  always_comb begin
    loss_cmd_o            = '0;
    loss_cmd_o.desc       = g_desc;
    loss_cmd_o.conn       = conn_i[g_e];
    loss_cmd_o.remote_cid = ctx_i[g_e].remote_cid;
    loss_cmd_o.flow_label = ctx_i[g_e].flow_label;
    loss_cmd_o.window     = g_w;
    loss_cmd_o.psn        = g_lost_psn;
    loss_cmd_o.retx       = 1'b1;
    loss_cmd_o.ack_req    = 1'b1;
    loss_cmd_o.ordered    = ctx_i[g_e].ordered;
    case (g_kind)
      DK_PULL_REQ:  loss_cmd_o.pkt_type = PKT_PULL_REQ;
      DK_PULL_DATA: loss_cmd_o.pkt_type = PKT_PULL_DATA;
      default:      loss_cmd_o.pkt_type = PKT_PUSH_DATA;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_pick_onehot, $onehot0(pick_q), clk_i, rst_ni)
  `HRM_ASSERT(a_rl_answer, rl_rsp_valid_i == rl_v2_q, clk_i, rst_ni)
  `HRM_ASSERT(a_rl_range, rl_rd_valid_o |-> (32'(rl_rd_desc_o) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_release_self, rel_ans |-> rl_s2_q, clk_i, rst_ni)
  `HRM_ASSERT(a_release_listed, rel_ans |-> ctx_i[rl_e2_q].win[rl_w2_q].out.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_step_listed, walk_go_o && g_step |-> ctx_i[g_e].win[g_w].out.valid, clk_i, rst_ni)
  `HRM_ASSERT(a_one_completion, !(rel_ans && walk_go_o && g_cpl), clk_i, rst_ni)
  `HRM_ASSERT(a_ref_room, ref_push |-> ref_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_cpl_room, cpl_push |-> cpl_in_ready, clk_i, rst_ni)
  `HRM_ASSERT(a_loss_room, loss_valid_o |-> loss_ready_i, clk_i, rst_ni)

endmodule
