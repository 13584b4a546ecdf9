// =============================================================================
// hrm_ack_proc_walk.sv : release, mark and loss walks of the job entries
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_walk
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter  int unsigned POOL  = 1024,
    parameter  int unsigned JOBS  = 8,
    localparam int unsigned JOB_W = (JOBS > 1) ? $clog2(JOBS) : 1,
    localparam int unsigned WALKS = JOBS * NUM_WIN,
    localparam int unsigned REM_W = DWIN_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Job entries and their held contexts
    input logic    [JOBS-1:0]              held_i,
    input logic    [JOBS-1:0]              load_i,
    input logic    [JOBS-1:0]              app_hold_i,
    input conn_t   [JOBS-1:0]              conn_i,
    input tx_ctx_t [JOBS-1:0]              ctx_i,
    input kept_t   [JOBS-1:0][NUM_WIN-1:0] kept_i,

    // Applied ACK
    input logic                              p_valid_i,
    input logic    [  JOB_W-1:0]             p_idx_i,
    input logic    [NUM_WIN-1:0]             p_ok_i,
    input logic    [NUM_WIN-1:0]             p_kept_hit_i,
    input logic    [NUM_WIN-1:0][DWIN_W-1:0] p_mark_tgt_i,
    input logic    [NUM_WIN-1:0][DWIN_W-1:0] p_loss_tgt_i,
    input logic    [NUM_WIN-1:0][DWIN_W-1:0] p_behind_i,
    input ack_bm_t                           p_bm_i,
    input logic                              p_base_rx_i,
    input logic                              q_valid_i,
    input logic    [  JOB_W-1:0]             q_idx_i,
    input seq_t    [NUM_WIN-1:0]             q_adv_i,

    // Reorder timer arms
    input logic [WALKS-1:0] loss_stop_i,
    input logic [ JOBS-1:0] rearm_i,

    // Steps granted, for the held contexts
    output logic                   walk_go_o,
    output logic       [WALKS-1:0] walk_grant_o,
    output logic       [WALKS-1:0] walk_step_o,   // marks or passes a descriptor
    output walk_mode_e [WALKS-1:0] walk_mode_o,
    output desc_t      [WALKS-1:0] walk_desc_o,
    output logic       [WALKS-1:0] walk_flag_o,
    output logic       [WALKS-1:0] walk_lost_o,
    output logic       [WALKS-1:0] head_pass_o,   // a scan passes the head, which no bit reports
    output logic       [WALKS-1:0] rewind_o,      // the mark walk starts again from the head
    output logic       [WALKS-1:0] stop_want_o,   // the search stops at a packet not yet lost
    output logic       [WALKS-1:0] stop_wait_o,   // and waits for the reorder window
    output logic       [WALKS-1:0] rel_step_o,
    output desc_t                  rel_next_o,
    output logic                   rel_tail_o,
    output logic                   rel_flag_o,
    output seq_t                   loss_psn_o,

    // Entry status
    output logic [JOBS-1:0]              scan_flight_o,  // a scan read of the entry is in flight
    output logic [JOBS-1:0]              scans_idle_o,
    output logic [JOBS-1:0]              walks_done_o,
    output logic [JOBS-1:0][NUM_WIN-1:0] resend_o,
    output logic [JOBS-1:0][NUM_WIN-1:0] cursor_o,

    // Data-acknowledged marks of the descriptors
    input  logic  [POOL-1:0] acked_i,
    input  logic  [POOL-1:0] passed_i,
    output logic             mark_valid_o,
    output desc_t            mark_desc_o,

    // Send times of the descriptors
    output logic       time_rd_valid_o,
    input  logic       time_rd_ready_i,
    output desc_t      time_rd_desc_o,
    input  logic       time_rsp_valid_i,
    input  desc_time_t time_rsp_data_i,

    // Packets declared lost
    output logic      loss_valid_o,
    input  logic      loss_ready_i,
    output retx_req_t loss_cmd_o,
    output logic      loss_evt_o,

    // Private link port of the descriptor store
    output logic       rl_rd_valid_o,
    output desc_t      rl_rd_desc_o,
    output logic       rl_rd_self_o,
    input  logic       rl_rsp_valid_i,
    input  desc_t      rl_rsp_next_i,
    input  desc_kind_e rl_rsp_kind_i,

    // List references and completions
    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o
);

  // ===========================================================================
  // Walk state
  // ===========================================================================

  logic [NUM_WIN-1:0][REM_W-1:0] remain_q[JOBS];
  logic [NUM_WIN-1:0] busy_q[JOBS];
  logic [NUM_WIN-1:0] resend_q[JOBS];
  logic [NUM_WIN-1:0] cursor_q[JOBS];  // walk passed the resend cursor
  logic [JOBS-1:0] tm_flight;
  logic [2:0] ref_count;
  logic [2:0] cpl_count;
  logic [WALKS-1:0] tm_take;  // send time read taken
  logic [WALKS-1:0] tm_done;  // send time and loss test ready
  time_t [WALKS-1:0] tm_sent;
  logic [WALKS-1:0] tm_late;
  desc_t [WALKS-1:0] tm_desc;
  time_t [WALKS-1:0] tm_rack;

  // Bitmaps and reach of the last ACK applied, per entry
  ack_bm_t [JOBS-1:0] bm_q;
  logic [JOBS-1:0] base_rx_q;
  logic [NUM_WIN-1:0][DWIN_W-1:0] mtgt_q[JOBS];
  logic [NUM_WIN-1:0][DWIN_W-1:0] ltgt_q[JOBS];
  logic [NUM_WIN-1:0] lstop_q[JOBS];  // loss search stopped
  logic [NUM_WIN-1:0][DWIN_W-1:0] behind_q[JOBS];
  logic [NUM_WIN-1:0] rewind_ok_q[JOBS];  // compare behind_q once
  logic [JOBS-1:0] evt_sent_q;  // a lost packet had its event

  // Marks of the scan candidates, taken with their link answers. Only the
  // walk of a window marks its descriptors, and never the head, so a mark
  // taken this way stays current until the step.
  logic [NUM_WIN-1:0] mk_flag_q[JOBS];
  logic [NUM_WIN-1:0] ls_flag_q[JOBS];
  logic ans_flag;
  logic ans_pass;

  // Next descriptor of a scan, read and waiting for its step
  logic [NUM_WIN-1:0] mk_ok_q[JOBS];
  desc_t [NUM_WIN-1:0] mk_desc_q[JOBS];
  desc_kind_e [NUM_WIN-1:0] mk_kind_q[JOBS];
  logic [NUM_WIN-1:0] ls_ok_q[JOBS];
  desc_t [NUM_WIN-1:0] ls_desc_q[JOBS];
  desc_kind_e [NUM_WIN-1:0] ls_kind_q[JOBS];
  logic [NUM_WIN-1:0] ls_tm_q[JOBS];  // send time read in flight
  logic [NUM_WIN-1:0] ls_sent_ok_q[JOBS];

  // Link reads in flight and their answers, two cycles after the read
  logic rd1_valid;
  logic [JOB_W-1:0] rd1_entry;
  walk_mode_e rd1_mode;
  logic ans_valid;
  logic [JOB_W-1:0] ans_entry;
  win_e ans_win;
  walk_mode_e ans_mode;
  logic ans_self;
  desc_t ans_desc;

  // Grant
  logic [JOB_W-1:0] g_e;
  win_e g_w;
  walk_mode_e g_mode;

  logic [WALKS-1:0] walk_req;
  logic [WALKS-1:0] walk_rd;  // reads a link
  logic [WALKS-1:0] walk_self;  // reads the kind of the descriptor itself
  desc_kind_e [WALKS-1:0] walk_kind;
  logic [WALKS-1:0] walk_cpl;
  logic [WALKS-1:0] walk_bit;  // data-acknowledged bit of the mark step
  desc_t [WALKS-1:0] walk_held;  // the step's descriptor unless it is the link answer
  logic [WALKS-1:0] walk_ans;  // the step's descriptor is the link answer
  logic [WALKS-1:0] tm_req;
  logic [WALKS-1:0] scan_left;  // bitmaps to apply or packets to examine
  logic [WALKS-1:0] scan_on_k;
  logic [WALKS-1:0] walk_more;  // a release that reads on at its next answer
  logic [WALKS-1:0] walk_soon;  // requests in the next cycle, not now

  // A release answer pushes its reference and completion without a grant,
  // so a release read is granted only with room kept for both, and a mark
  // completion waits for a cycle without a release answer
  localparam int unsigned OUT_DEPTH = 4;

  logic       rel_ans;
  logic [3:0] rel_flight;
  logic       rel_room;
  logic       mark_room;

  assign rel_ans = ans_valid && (ans_mode == M_REL);
  assign rel_flight = 4'(rd1_valid && (rd1_mode == M_REL)) + 4'(rel_ans);
  assign rel_room   = ({1'b0, ref_count} + rel_flight < 4'(OUT_DEPTH)) &&
                      ({1'b0, cpl_count} + rel_flight < 4'(OUT_DEPTH));
  assign mark_room = !rel_ans && ({1'b0, cpl_count} + rel_flight < 4'(OUT_DEPTH));

  function automatic logic bit_at(logic [EACK_DATA_BM-1:0] bits, logic [DWIN_W-1:0] count);
    // Bit of the packet count places after the base, which is bit count - 1
    automatic logic [DWIN_W-1:0] i;
    i = count - 1'b1;
    return (count != '0) && (i < DWIN_W'(EACK_DATA_BM)) && bits[i[BM_IDX_W-1:0]];
  endfunction

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        automatic tx_win_t win;
        automatic logic answer, ans_rel, ans_mark, ans_loss;
        automatic logic held, scan_on, free_port, exempt;
        automatic logic rel_on, rel_more;
        automatic desc_t rel_head;
        automatic logic mark_on, mark_have, mark_bit, mark_cpl_d, mark_flag;
        automatic desc_t mark_desc;
        automatic desc_kind_e mark_kind;
        automatic logic loss_on, loss_have, loss_bit, loss_seen, loss_lost, loss_flag;
        automatic desc_t loss_desc;
        automatic desc_kind_e loss_kind;
        automatic logic [DWIN_W-1:0] mtgt;
        automatic logic [DWIN_W-1:0] ltgt;

        win = ctx_i[e].win[w];
        mtgt = mtgt_q[e][w];
        ltgt = ltgt_q[e][w];
        // The store answers exactly two cycles after the read, so the
        // registered read valid stands for the answer valid
        answer = ans_valid && (ans_entry == JOB_W'(e)) && (ans_win == win_e'(w));
        ans_rel = answer && (ans_mode == M_REL);
        ans_mark = answer && (ans_mode == M_MARK);
        ans_loss = answer && (ans_mode == M_LOSS);
        held = held_i[e];
        free_port = answer || !busy_q[e][w];

        // Release
        rel_on = held && (remain_q[e][w] != '0);
        rel_head = ans_rel ? rl_rsp_next_i : win.out.head;
        rel_more = !ans_rel || (remain_q[e][w] != REM_W'(1));
        rel_step_o[k] = ans_rel;
        walk_more[k] = (remain_q[e][w] > REM_W'(1)) || (q_valid_i && (q_idx_i == JOB_W'(e)));
        walk_soon[k] = q_valid_i && (q_idx_i == JOB_W'(e)) && (q_adv_i[w] != '0);

        // Scans wait for the release and for the application of an ACK
        scan_on = held && !rel_on && !app_hold_i[e];
        scan_on_k[k] = scan_on;
        exempt = win.refused || win.resend || resend_q[e][w] ||
            (kept_i[e][w].waiting && seq_le(win.una, kept_i[e][w].psn) &&
             seq_lt(kept_i[e][w].psn, win.next));

        mark_on = scan_on && !rewind_ok_q[e][w] && (win.mark_cnt < mtgt);
        rewind_o[k] = scan_on && rewind_ok_q[e][w] && !busy_q[e][w] &&
                    (behind_q[e][w] > win.mark_acked);
        // A link answer steps on at once only past a packet whose bit is
        // clear, where its mark decides nothing, and otherwise a cycle
        // later with the mark taken, so that no step waits for the lookup
        // of the answer's mark
        mark_bit = bit_at(bm_bits(bm_q[e], win_e'(w), 1'b0), win.mark_cnt);
        mark_have = (ans_mark && !mark_bit) || mk_ok_q[e][w];
        mark_desc = ans_mark ? rl_rsp_next_i : mk_desc_q[e][w];
        mark_kind = ans_mark ? rl_rsp_kind_i : mk_kind_q[e][w];
        mark_flag = !ans_mark && mk_flag_q[e][w];
        mark_cpl_d = mark_bit && !mark_flag;
        walk_soon[k] = walk_soon[k] || (mark_on && ans_mark && mark_bit);

        loss_on   = scan_on && !mark_on && !rewind_ok_q[e][w] && !exempt && !lstop_q[e][w] && (win.rack_cnt < ltgt);
        // A link answer steps on at once only past a packet the bitmaps
        // report, and otherwise waits a cycle, so that no request depends on
        // the answer's mark
        loss_bit = bit_at(bm_bits(bm_q[e], win_e'(w), 1'b1), win.rack_cnt);
        loss_have = (ans_loss && loss_bit) || ls_ok_q[e][w];
        loss_desc = ans_loss ? (ans_self ? win.out.head : rl_rsp_next_i) : ls_desc_q[e][w];
        loss_kind = ans_loss ? rl_rsp_kind_i : ls_kind_q[e][w];
        loss_flag = ans_loss ? ans_pass : ls_flag_q[e][w];
        loss_seen = loss_bit || (ls_ok_q[e][w] && ls_flag_q[e][w]) ||
            ((win_e'(w) == WIN_DATA) && (win.rack_cnt == '0) && base_rx_q[e]);
        loss_lost = ls_sent_ok_q[e][w] && win.rack_valid && tm_late[k];

        walk_mode_o[k] = M_REL;
        walk_req[k] = 1'b0;
        walk_step_o[k] = 1'b0;
        walk_rd[k] = 1'b0;
        walk_self[k] = 1'b0;
        walk_desc_o[k] = rel_head;
        walk_kind[k] = DK_PUSH;
        walk_cpl[k] = 1'b0;
        walk_bit[k] = mark_bit;
        walk_held[k] = win.out.head;
        walk_ans[k] = ans_rel;
        walk_lost_o[k] = 1'b0;
        walk_flag_o[k] = 1'b0;
        head_pass_o[k] = 1'b0;
        stop_want_o[k] = 1'b0;
        stop_wait_o[k] = 1'b0;
        tm_req[k] = 1'b0;
        scan_left[k] = (win.mark_cnt < mtgt) || rewind_ok_q[e][w] ||
                       (!exempt && !lstop_q[e][w] && (win.rack_cnt < ltgt));

        if (rel_on) begin
          // The release reads the head itself, and its answer releases it
          walk_rd[k]   = 1'b1;
          walk_self[k] = 1'b1;
          walk_req[k]  = free_port && rel_more && rel_room;
        end else if (mark_on) begin
          walk_mode_o[k] = M_MARK;
          if (win.mark_cnt == '0) begin
            head_pass_o[k] = !busy_q[e][w];
          end else if (mark_have) begin
            walk_step_o[k] = 1'b1;
            walk_flag_o[k] = mark_flag;
            walk_desc_o[k] = mark_desc;
            walk_held[k] = mk_desc_q[e][w];
            walk_ans[k] = ans_mark;
            walk_kind[k] = mark_kind;
            walk_cpl[k] = mark_cpl_d && (mark_kind == DK_PUSH);
            walk_rd[k] = (win.mark_cnt + 1'b1) < mtgt;
            // Room for a completion whenever the bit is set, so that the
            // request does not wait for the answer's mark and kind
            walk_req[k] = !mark_bit || mark_room;
          end else begin
            walk_desc_o[k] = win.mark_desc;
            walk_held[k] = win.mark_desc;
            walk_ans[k] = 1'b0;
            walk_rd[k] = 1'b1;
            walk_req[k] = !busy_q[e][w];
          end
        end else if (loss_on) begin
          walk_mode_o[k] = M_LOSS;
          if (loss_have) begin
            walk_flag_o[k] = loss_flag;
            walk_desc_o[k] = loss_desc;
            walk_held[k] = ans_loss ? win.out.head : ls_desc_q[e][w];
            walk_ans[k] = ans_loss && !ans_self;
            walk_kind[k]   = loss_kind;
            if (loss_seen || loss_lost) begin
              walk_step_o[k] = 1'b1;
              walk_lost_o[k] = !loss_seen;
              walk_rd[k] = (win.rack_cnt + 1'b1) < ltgt;
              walk_req[k] = loss_seen || loss_ready_i;
            end else if (ls_sent_ok_q[e][w]) begin
              stop_want_o[k] = 1'b1;
              // The reorder window runs only once a packet sent after the
              // last send of this one is reported received
              stop_wait_o[k] = win.rack_valid && !time_le(win.rack_sent, tm_sent[k]);
            end else begin
              tm_req[k] = !ls_tm_q[e][w];
            end
          end else begin
            walk_desc_o[k] = (win.rack_cnt == '0) ? win.out.head : win.rack_desc;
            walk_held[k] = walk_desc_o[k];
            walk_ans[k] = 1'b0;
            walk_self[k] = (win.rack_cnt == '0);
            walk_rd[k] = 1'b1;
            walk_req[k] = !busy_q[e][w];
          end
        end
      end
    end
  end

  // Scan reads in flight hold back the next ACK of their entry
  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      tm_flight[e] = (ls_tm_q[e] != '0);
      scan_flight_o[e] = tm_flight[e] || rearm_i[e] ||
                       (rd1_valid && (rd1_entry == JOB_W'(e)) && (rd1_mode != M_REL)) ||
                       (ans_valid && (ans_entry == JOB_W'(e)) && (ans_mode != M_REL));
    end
  end

  hrm_ack_proc_link #(
      .POOL(POOL),
      .JOBS(JOBS)
  ) u_link (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .conn_i        (conn_i),
      .ctx_i         (ctx_i),
      .evt_sent_i    (evt_sent_q),
      .walk_req_i    (walk_req),
      .walk_mode_i   (walk_mode_o),
      .walk_held_i   (walk_held),
      .walk_ans_i    (walk_ans),
      .walk_kind_i   (walk_kind),
      .walk_step_i   (walk_step_o),
      .walk_rd_i     (walk_rd),
      .walk_self_i   (walk_self),
      .walk_cpl_i    (walk_cpl),
      .walk_lost_i   (walk_lost_o),
      .walk_bit_i    (walk_bit),
      .walk_more_i   (walk_more),
      .walk_soon_i   (walk_soon),
      .walk_go_o     (walk_go_o),
      .walk_grant_o  (walk_grant_o),
      .grant_entry_o (g_e),
      .grant_win_o   (g_w),
      .grant_mode_o  (g_mode),
      .rd1_valid_o   (rd1_valid),
      .rd1_entry_o   (rd1_entry),
      .rd1_mode_o    (rd1_mode),
      .ans_valid_o   (ans_valid),
      .ans_entry_o   (ans_entry),
      .ans_win_o     (ans_win),
      .ans_mode_o    (ans_mode),
      .ans_self_o    (ans_self),
      .ans_desc_o    (ans_desc),
      .ans_flag_o    (ans_flag),
      .rel_flag_o    (rel_flag_o),
      .ans_pass_o    (ans_pass),
      .rl_rd_valid_o (rl_rd_valid_o),
      .rl_rd_desc_o  (rl_rd_desc_o),
      .rl_rd_self_o  (rl_rd_self_o),
      .rl_rsp_valid_i(rl_rsp_valid_i),
      .rl_rsp_next_i (rl_rsp_next_i),
      .rl_rsp_kind_i (rl_rsp_kind_i),
      .acked_i       (acked_i),
      .passed_i      (passed_i),
      .mark_valid_o  (mark_valid_o),
      .mark_desc_o   (mark_desc_o),
      .rel_tail_o    (rel_tail_o),
      .loss_valid_o  (loss_valid_o),
      .loss_ready_i  (loss_ready_i),
      .loss_cmd_o    (loss_cmd_o),
      .loss_evt_o    (loss_evt_o),
      .loss_psn_o    (loss_psn_o),
      .ref_count_o   (ref_count),
      .cpl_count_o   (cpl_count),
      .ref_valid_o   (ref_valid_o),
      .ref_ready_i   (ref_ready_i),
      .ref_o         (ref_o),
      .cpl_valid_o   (cpl_valid_o),
      .cpl_ready_i   (cpl_ready_i),
      .cpl_o         (cpl_o)
  );

  // ===========================================================================
  // Send times for the loss search
  // ===========================================================================

  always_comb begin
    for (int unsigned k = 0; k < WALKS; k++) begin
      tm_desc[k] = ls_desc_q[k/NUM_WIN][k%NUM_WIN];
      tm_rack[k] = ctx_i[k/NUM_WIN].win[k%NUM_WIN].rack_sent;
    end
  end

  hrm_ack_proc_times #(
      .WALKS(WALKS)
  ) u_times (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg_i),
      .req_i      (tm_req),
      .desc_i     (tm_desc),
      .rack_sent_i(tm_rack),
      .take_o     (tm_take),
      .done_o     (tm_done),
      .sent_o     (tm_sent),
      .late_o     (tm_late),
      .rd_valid_o (time_rd_valid_o),
      .rd_ready_i (time_rd_ready_i),
      .rd_desc_o  (time_rd_desc_o),
      .rsp_valid_i(time_rsp_valid_i),
      .rsp_data_i (time_rsp_data_i)
  );

  // ===========================================================================
  // Entry status
  // ===========================================================================

  always_comb begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      scans_idle_o[e] = !tm_flight[e];
      walks_done_o[e] = !tm_flight[e] && !rearm_i[e];
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        automatic int unsigned k = e * NUM_WIN + w;
        if (busy_q[e][w] || scan_left[k]) scans_idle_o[e] = 1'b0;
        if ((remain_q[e][w] != '0) || busy_q[e][w] || scan_left[k]) walks_done_o[e] = 1'b0;
      end
      resend_o[e] = resend_q[e];
      cursor_o[e] = cursor_q[e];
    end
  end

  assign rel_next_o = rl_rsp_next_i;

  // ===========================================================================
  // Walk registers
  // ===========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        remain_q[e]     <= '0;
        busy_q[e]       <= '0;
        resend_q[e]     <= '0;
        cursor_q[e]     <= '0;
        mtgt_q[e]       <= '0;
        ltgt_q[e]       <= '0;
        lstop_q[e]      <= '0;
        rewind_ok_q[e]  <= '0;
        evt_sent_q[e]   <= 1'b0;
        mk_ok_q[e]      <= '0;
        ls_ok_q[e]      <= '0;
        ls_tm_q[e]      <= '0;
        ls_sent_ok_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < JOBS; e++) begin
        if (load_i[e]) begin
          remain_q[e]     <= '0;
          busy_q[e]       <= '0;
          resend_q[e]     <= '0;
          cursor_q[e]     <= '0;
          mtgt_q[e]       <= '0;
          ltgt_q[e]       <= '0;
          lstop_q[e]      <= '0;
          rewind_ok_q[e]  <= '0;
          mk_ok_q[e]      <= '0;
          ls_ok_q[e]      <= '0;
          ls_sent_ok_q[e] <= '0;
        end
      end

      // Applied ACK: new reach, and the scans start again from their cursors
      if (p_valid_i) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          if (p_kept_hit_i[w]) resend_q[p_idx_i][w] <= 1'b1;
          if (p_ok_i[w]) begin
            mtgt_q[p_idx_i][w]      <= p_mark_tgt_i[w];
            ltgt_q[p_idx_i][w]      <= p_loss_tgt_i[w];
            rewind_ok_q[p_idx_i][w] <= (p_behind_i[w] != '0);
          end
        end
        lstop_q[p_idx_i]      <= '0;
        evt_sent_q[p_idx_i]   <= 1'b0;
        mk_ok_q[p_idx_i]      <= '0;
        ls_ok_q[p_idx_i]      <= '0;
        ls_sent_ok_q[p_idx_i] <= '0;
      end
      if (loss_valid_o) evt_sent_q[g_e] <= 1'b1;

      // Link answers, steps and send times
      for (int unsigned e = 0; e < JOBS; e++) begin
        for (int unsigned w = 0; w < NUM_WIN; w++) begin
          automatic int unsigned k = e * NUM_WIN + w;
          automatic logic [REM_W-1:0] left;
          automatic logic answer;
          left   = remain_q[e][w];
          answer = rl_rsp_valid_i && (ans_entry == JOB_W'(e)) && (ans_win == win_e'(w));
          if (answer) begin
            busy_q[e][w] <= 1'b0;
            case (ans_mode)
              M_MARK: mk_ok_q[e][w] <= 1'b1;
              M_LOSS: ls_ok_q[e][w] <= 1'b1;
              default: begin
                left = left - 1'b1;
                if (ctx_i[e].win[w].resend && (ans_desc == ctx_i[e].win[w].resend_desc)) begin
                  cursor_q[e][w] <= 1'b1;
                end
              end
            endcase
          end
          if (walk_go_o && walk_grant_o[k]) begin
            if (walk_step_o[k]) begin
              case (walk_mode_o[k])
                M_MARK:  mk_ok_q[e][w] <= 1'b0;
                M_LOSS: begin
                  ls_ok_q[e][w]      <= 1'b0;
                  ls_sent_ok_q[e][w] <= 1'b0;
                end
                default: ;
              endcase
            end
            busy_q[e][w] <= walk_rd[k];
          end
          if (scan_on_k[k] && rewind_ok_q[e][w] && !busy_q[e][w]) rewind_ok_q[e][w] <= 1'b0;
          if (loss_stop_i[k]) begin
            lstop_q[e][w]      <= 1'b1;
            ls_ok_q[e][w]      <= 1'b0;
            ls_sent_ok_q[e][w] <= 1'b0;
          end
          if (tm_take[k]) ls_tm_q[e][w] <= 1'b1;
          if (tm_done[k]) begin
            ls_tm_q[e][w]      <= 1'b0;
            ls_sent_ok_q[e][w] <= 1'b1;
          end
          if (q_valid_i && (q_idx_i == JOB_W'(e))) left = left + REM_W'(q_adv_i[w]);
          remain_q[e][w] <= left;
        end
      end
    end
  end

  // Scan candidates and bitmaps, without reset
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < JOBS; e++) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (rl_rsp_valid_i && (ans_entry == JOB_W'(e)) && (ans_win == win_e'(w))) begin
          case (ans_mode)
            M_MARK: begin
              mk_desc_q[e][w] <= rl_rsp_next_i;
              mk_kind_q[e][w] <= rl_rsp_kind_i;
              mk_flag_q[e][w] <= ans_flag;
            end
            M_LOSS: begin
              ls_desc_q[e][w] <= ans_self ? ctx_i[e].win[w].out.head : rl_rsp_next_i;
              ls_kind_q[e][w] <= rl_rsp_kind_i;
              ls_flag_q[e][w] <= ans_pass;
            end
            default: ;
          endcase
        end
      end
    end
    if (p_valid_i) begin
      for (int unsigned w = 0; w < NUM_WIN; w++) begin
        if (p_ok_i[w]) begin
          behind_q[p_idx_i][w] <= p_behind_i[w];
          if (win_e'(w) == WIN_REQ) begin
            bm_q[p_idx_i].req_rx  <= p_bm_i.req_rx;
            bm_q[p_idx_i].req_ack <= p_bm_i.req_ack;
          end else if (win_e'(w) == WIN_PDATA) begin
            bm_q[p_idx_i].pdata_ack <= p_bm_i.pdata_ack;
          end else begin
            bm_q[p_idx_i].data_ack <= p_bm_i.data_ack;
            bm_q[p_idx_i].data_rx  <= p_bm_i.data_rx;
            base_rx_q[p_idx_i]     <= p_base_rx_i;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_tail_last, rel_ans && rel_tail_o |-> (remain_q[ans_entry][ans_win] == REM_W'(1)),
              clk_i, rst_ni)
  `HRM_ASSERT(a_release_counted, rel_ans |-> (remain_q[ans_entry][ans_win] != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_scan_after_release, walk_go_o && (g_mode != M_REL) |-> (remain_q[g_e][g_w] == '0),
              clk_i, rst_ni)

  for (genvar e = 0; e < JOBS; e++) begin : g_entry_checks
    for (genvar w = 0; w < NUM_WIN; w++) begin : g_win
      `HRM_ASSERT(a_time_read_held, tm_take[e*NUM_WIN+w] |-> ls_ok_q[e][w], clk_i, rst_ni)
      `HRM_ASSERT(a_rack_held, ls_sent_ok_q[e][w] |-> $stable(ctx_i[e].win[w].rack_sent), clk_i,
                  rst_ni)
    end
  end

endmodule
