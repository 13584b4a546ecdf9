// =============================================================================
// hrm_tx_sched_pick_cand.sv : next packet of a pick and its command
// =============================================================================

`include "hrm_assert.svh"

module hrm_tx_sched_pick_cand
  import hrm_pkg::*;
  import hrm_tx_sched_pkg::*;
#(
    parameter  int unsigned NUM_CONN = 1024,
    localparam int unsigned CIW      = $clog2(NUM_CONN),
    localparam int unsigned ROOM_W   = DWIN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Connection state held by the pick
    input logic        [    CIW-1:0]             conn_i,
    input tx_ctx_t                               ctx_i,
    input flow_label_t                           flow_label_i,
    input logic        [NUM_WIN-1:0][ROOM_W-1:0] room_i,
    input logic        [NUM_WIN-1:0]             room_ok_i,
    input logic                                  open_i,
    input logic                                  budget_i,
    input logic                                  slot_i,
    input logic                                  pace_wait_i,
    input logic                                  paced_i,
    input logic                                  sent_data_i,

    // Resend walk
    input logic                rs_pick_i,
    input logic                rs_act_i,
    input logic                walk_room_i,
    input win_e                walk_win_i,
    input seq_t                walk_psn_i,
    input logic  [NUM_WIN-1:0] walk_hold_i,
    input desc_t               walk_cursor_i,
    input logic                walk_skip_i,
    input logic                walk_last_i,

    // Choice
    output logic                   any_cand_o,
    output logic                   want_o,
    output logic                   skip_o,
    output logic                   go_o,
    output logic                   go_skip_o,
    output logic                   data_held_o,
    output pick_src_e              src_o,
    output win_e                   win_o,
    output list_t                  list_o,
    output list_t                  out_o,
    output logic      [ROOM_W-1:0] room_o,
    output desc_t                  desc_o,
    output logic                   tail_o,
    output tx_cmd_t                cmd_o
);

  // ===========================================================================
  // Window fields of the candidates
  // ===========================================================================

  logic head_pull;
  win_e push_win;
  seq_t pick_next;

  assign head_pull = ctx_i.push_q_head_pull;
  assign push_win  = head_pull ? WIN_REQ : WIN_DATA;

  always_comb begin
    out_o     = '0;
    pick_next = '0;
    room_o    = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (win_o == win_e'(w)) begin
        out_o     = ctx_i.win[w].out;
        pick_next = ctx_i.win[w].next;
        room_o    = room_i[w];
      end
    end
  end

  // ===========================================================================
  // Candidate choice: resends, target responses, pushes, then pulls
  // ===========================================================================

  // Pacing spaces every data packet; pull requests are never held by it
  logic data_ok, rs_data;
  logic e_rs, e_pdata, e_push, e_pull;
  logic c_rs, c_pdata, c_push, c_pull;

  assign data_ok = !pace_wait_i && !(paced_i && sent_data_i);
  assign rs_data = (walk_win_i != WIN_REQ);

  // Eligible by window, cwnd and state; pacing is applied after. New
  // packets of a window wait while it has a resend walk, and a pick taken
  // from the resend ring sends resends alone.
  logic new_ok;

  assign new_ok = !rs_pick_i;
  assign e_rs = rs_act_i;
  assign e_pdata = new_ok && ctx_i.pdata_q.valid && room_ok_i[WIN_PDATA] &&
                   !walk_hold_i[WIN_PDATA];
  assign e_push = new_ok && ctx_i.push_q.valid &&
                  (head_pull ? room_ok_i[WIN_REQ] : room_ok_i[WIN_DATA]) &&
                  !(head_pull ? walk_hold_i[WIN_REQ] : walk_hold_i[WIN_DATA]);
  assign e_pull = new_ok && ctx_i.pull_q.valid && room_ok_i[WIN_REQ] && !walk_hold_i[WIN_REQ];

  assign c_rs = e_rs && (walk_skip_i || !rs_data || data_ok);
  assign c_pdata = e_pdata && data_ok;
  assign c_push = e_push && (head_pull || data_ok);
  assign c_pull = e_pull;
  assign any_cand_o = c_rs || c_pdata || c_push || c_pull;
  assign want_o = open_i && budget_i && walk_room_i && any_cand_o;
  assign data_held_o = !data_ok &&
                       ((e_rs && rs_data && !walk_skip_i) || e_pdata || (e_push && !head_pull));

  // A passed packet needs no command slot and sends nothing
  assign skip_o = c_rs && walk_skip_i;
  assign go_o = want_o && !skip_o && slot_i;
  assign go_skip_o = want_o && skip_o;

  always_comb begin
    if (c_rs) begin
      src_o  = Q_RESEND;
      list_o = '0;
      win_o  = walk_win_i;
    end else if (c_pdata) begin
      src_o  = Q_PDATA;
      list_o = ctx_i.pdata_q;
      win_o  = WIN_PDATA;
    end else if (c_push) begin
      src_o  = Q_PUSH;
      list_o = ctx_i.push_q;
      win_o  = push_win;
    end else begin
      src_o  = Q_PULL;
      list_o = ctx_i.pull_q;
      win_o  = WIN_REQ;
    end
    desc_o = (src_o == Q_RESEND) ? walk_cursor_i : list_o.head;
    tail_o = (src_o == Q_RESEND) ? walk_last_i : (list_o.head == list_o.tail);
  end

  // ===========================================================================
  // Command of the chosen packet
  // ===========================================================================

  always_comb begin
    cmd_o            = '0;
    cmd_o.desc       = desc_o;
    cmd_o.conn       = conn_t'(conn_i);
    cmd_o.remote_cid = ctx_i.remote_cid;
    cmd_o.flow_label = flow_label_i;
    cmd_o.window     = win_o;
    cmd_o.ordered    = ctx_i.ordered;
    if (src_o == Q_RESEND) begin
      cmd_o.pkt_type = resend_type(walk_win_i);
      cmd_o.psn      = walk_psn_i;
      cmd_o.retx     = 1'b1;
      cmd_o.ack_req  = 1'b1;
    end else begin
      case (win_o)
        WIN_DATA: cmd_o.pkt_type = PKT_PUSH_DATA;
        WIN_REQ:  cmd_o.pkt_type = PKT_PULL_REQ;
        default:  cmd_o.pkt_type = PKT_PULL_DATA;
      endcase
      cmd_o.psn     = pick_next;
      // The packet that takes the last place of its window asks for an
      // immediate acknowledgment, since nothing more leaves until one comes
      cmd_o.ack_req = (room_o == ROOM_W'(1));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Pacing holds every data packet, and a resend-ring pick offers resends
  // alone
  `HRM_ASSERT(a_data_paced, go_o && (win_o != WIN_REQ) |-> data_ok, clk_i, rst_ni)
  `HRM_ASSERT(a_rs_pick_resends, want_o && rs_pick_i |-> (src_o == Q_RESEND), clk_i, rst_ni)
  `HRM_ASSERT(a_new_has_room, want_o && (src_o != Q_RESEND) |-> (room_o != '0), clk_i, rst_ni)

endmodule
