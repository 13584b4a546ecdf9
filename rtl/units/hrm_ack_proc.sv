// =============================================================================
// hrm_ack_proc.sv : acknowledgment processor and retransmission engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc
  import hrm_pkg::*;
#(
    parameter int unsigned NUM_CONN = 1024,
    parameter int unsigned POOL     = 1024,
    parameter int unsigned DATA_WIN = 128,
    parameter int unsigned REQ_WIN  = 32
) (
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // ACK and NACK class from the parser
    input  logic     rx_valid_i,
    output logic     rx_ready_o,
    input  rx_ctrl_t rx_i,

    // Formatter reports
    input  logic     done_valid_i,
    output logic     done_ready_o,
    input  tx_done_t done_i,

    // Teardown commands from the register block
    input  logic  td_valid_i,
    output logic  td_ready_o,
    input  conn_t td_conn_i,
    output logic  td_done_o,

    // tx_ctx client
    output logic    ctx_req_valid_o,
    input  logic    ctx_req_ready_i,
    output ctx_op_e ctx_req_op_o,
    output conn_t   ctx_req_conn_o,
    output tx_ctx_t ctx_req_wdata_o,
    input  logic    ctx_rsp_valid_i,
    input  tx_ctx_t ctx_rsp_data_i,
    output logic    ctx_wr_valid_o,
    output conn_t   ctx_wr_conn_o,
    output tx_ctx_t ctx_wr_data_o,

    // Descriptor store
    output logic         st_rd_valid_o,
    input  logic         st_rd_ready_i,
    output desc_t        st_rd_desc_o,
    input  logic         st_rsp_valid_i,
    input  desc_static_t st_rsp_data_i,
    output logic         psn_rd_valid_o,
    input  logic         psn_rd_ready_i,
    output desc_t        psn_rd_desc_o,
    input  logic         psn_rsp_valid_i,
    input  desc_psn_t    psn_rsp_data_i,
    output logic         time_rd_valid_o,
    input  logic         time_rd_ready_i,
    output desc_t        time_rd_desc_o,
    input  logic         time_rsp_valid_i,
    input  desc_time_t   time_rsp_data_i,
    output logic         ack_wr_valid_o,
    output desc_t        ack_wr_desc_o,
    output desc_ack_t    ack_wr_data_o,
    output logic         ack_rd_valid_o,
    input  logic         ack_rd_ready_i,
    output desc_t        ack_rd_desc_o,
    input  logic         ack_rsp_valid_i,
    input  desc_ack_t    ack_rsp_data_i,
    output logic         lk_rd_valid_o,
    input  logic         lk_rd_ready_i,
    output desc_t        lk_rd_desc_o,
    input  logic         lk_rsp_valid_i,
    input  desc_t        lk_rsp_next_i,
    input  desc_kind_e   lk_rsp_kind_i,
    output logic         lk_wr_valid_o,
    input  logic         lk_wr_ready_i,
    output desc_t        lk_wr_desc_o,
    output desc_t        lk_wr_next_o,

    // Completions for the initiator layer
    output logic     cpl_valid_o,
    input  logic     cpl_ready_i,
    output cpl_evt_t cpl_o,

    // Retransmissions, fills and wakes for the scheduler
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output conn_t     wake_conn_o,

    // Rate-update events
    output logic     rue_valid_o,
    input  logic     rue_ready_i,
    output rue_evt_t rue_o,

    // Full RESYNC to the formatter
    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_pkt_t ctrl_o,

    // Retransmission and RNR timers
    output logic     tmr_valid_o,
    input  logic     tmr_ready_i,
    output tmr_cmd_t tmr_cmd_o,
    input  logic     exp_valid_i,
    output logic     exp_ready_o,
    input  tmr_exp_t exp_i,

    output logic     ref_valid_o,
    input  logic     ref_ready_i,
    output ref_msg_t ref_o,

    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [ST_NUM-1:0] stat_inc_o
);

  // ===========================================================================
  // Types and constants
  // ===========================================================================

  localparam int unsigned IDX_W = (NUM_CONN > 1) ? $clog2(NUM_CONN) : 1;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned HDR_W = HDR_EACK_B * 8;
  localparam int unsigned SHORT_W = HDR_SHORT_B * 8;
  localparam int unsigned BACKOFF_MAX = 15;

  typedef enum logic [2:0] {
    J_ACK  = 3'd0,
    J_NACK = 3'd1,
    J_RNR  = 3'd2,
    J_DONE = 3'd3,
    J_RTO  = 3'd4,
    J_TD   = 3'd5
  } job_e;

  typedef enum logic [4:0] {
    S_IDLE      = 5'd0,
    S_LOCK      = 5'd1,
    S_CTX       = 5'd2,
    S_DISPATCH  = 5'd3,
    S_ACK_DATA  = 5'd4,
    S_ACK_REQ   = 5'd5,
    S_ACK_FIN1  = 5'd6,
    S_ACK_FIN2  = 5'd7,
    S_DESC_RD   = 5'd8,
    S_DESC_WAIT = 5'd9,
    S_DESC_CHK  = 5'd10,
    S_SLOT      = 5'd11,
    S_CIE_CPL   = 5'd12,
    S_SEND_REF  = 5'd13,
    S_SEND_CMD  = 5'd14,
    S_WALK      = 5'd15,
    S_RTO_NEXT  = 5'd16,
    S_RTO1      = 5'd17,
    S_RTO2      = 5'd18,
    S_RTO3      = 5'd19,
    S_WB        = 5'd20,
    S_EMIT      = 5'd21,
    S_TD_NEXT   = 5'd22,
    S_RS_RD     = 5'd23,
    S_RS_NEXT   = 5'd24,
    S_RS_LINK   = 5'd25
  } state_e;

  typedef enum logic [2:0] {
    W_HEAD = 3'd0,
    W_KIND = 3'd1,
    W_STEP = 3'd2,
    W_LINK = 3'd3,
    W_DONE = 3'd4
  } walk_state_e;

  // Lists walked at teardown and at the retry limit, in order
  typedef enum logic [2:0] {
    L_PUSH  = 3'd0,
    L_PULL  = 3'd1,
    L_PDATA = 3'd2,
    L_REQ   = 3'd3,
    L_DATA  = 3'd4,
    L_END   = 3'd5
  } list_e;

  typedef struct packed {
    job_e             kind;
    conn_t            conn;
    gen_t             gen;
    desc_t            desc;
    logic             desc_ok;
    time_t            arrival;
    logic [HDR_W-1:0] hdr;
  } job_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic in_window(seq_t una, seq_t next, seq_t psn);
    return seq_le(una, psn) && seq_lt(psn, next);
  endfunction

  function automatic pkt_type_e pkt_of(desc_kind_e kind);
    case (kind)
      DK_PULL_REQ:  return PKT_PULL_REQ;
      DK_PULL_DATA: return PKT_PULL_DATA;
      DK_RESYNC:    return PKT_RESYNC;
      default:      return PKT_PUSH_DATA;
    endcase
  endfunction

  function automatic logic is_initiator(desc_kind_e kind);
    return (kind == DK_PUSH) || (kind == DK_PULL_REQ);
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  state_e    state_q;
  state_e    ret_q;
  job_t      job_q;
  tx_ctx_t   ctx_q;

  // Received header views
  hdr_ack_t  ack_hdr;
  hdr_nack_t nack_hdr;
  hdr_base_t base_hdr;

  assign ack_hdr  = hdr_ack_t'(job_q.hdr[HDR_W-1-:SHORT_W]);
  assign nack_hdr = hdr_nack_t'(job_q.hdr[HDR_W-1-:SHORT_W]);
  // A 32-byte image sits in the low bits of the header field and an EACK
  // fills it; both are kept with byte 0 at the top from here on
  logic             rx_eack;
  logic [HDR_W-1:0] rx_hdr;
  assign rx_eack  = (rx_i.hdr[HDR_W-33-:8] == PKT_EACK);
  assign rx_hdr   = rx_eack ? rx_i.hdr : {rx_i.hdr[SHORT_W-1:0], {(HDR_W - SHORT_W) {1'b0}}};

  assign base_hdr = hdr_base_t'(rx_hdr[HDR_W-1-:SHORT_W]);

  hdr_nack_t rx_nack;
  logic [31:0] rx_handle;
  assign rx_nack   = hdr_nack_t'(rx_hdr[HDR_W-1-:SHORT_W]);
  assign rx_handle = rx_nack.handle;

  // ACK bookkeeping
  seq_t                      data_adv_q;
  seq_t                      req_adv_q;
  seq_t                      echo_off_q;
  logic                      data_all_q;
  logic                      req_all_q;
  logic                      progress_q;
  logic                      sample_q;
  logic         [      16:0] rtt_low_q;
  time_t                     rtt_q;
  time_t                     fabric_q;
  logic         [      11:0] acked_q;

  // Descriptor under examination
  desc_t                     desc_q;
  desc_static_t              st_q;
  desc_psn_t                 psn_q;
  logic                      st_pend_q;
  logic                      psn_pend_q;
  logic                      st_wait_q;
  logic                      psn_wait_q;

  // One send: kind, window, PSN and whether it is a fill
  desc_kind_e                send_kind_q;
  win_e                      send_win_q;
  seq_t                      send_psn_q;
  logic                      send_fill_q;
  logic                      send_herr_q;

  // Resend walk over a window list: RTO and OOS from the heads, RNR from
  // the refused packet on
  desc_t                     rs_cur_q;
  desc_t                     rs_tail_q;
  logic                      rs_walk_q;

  // RTO bookkeeping
  logic                      rto_data_q;
  logic                      rto_req_q;
  logic         [      63:0] rto_shift_q;
  time_t                     rto_q;

  // Output registers
  logic                      cpl_valid_q;
  cpl_evt_t                  cpl_q;
  logic                      ref_valid_q;
  ref_msg_t                  ref_q;
  logic                      retx_valid_q;
  retx_req_t                 retx_q;
  logic                      wake_valid_q;
  logic                      rue_valid_q;
  rue_evt_t                  rue_q;
  logic                      tmr_valid_q;
  tmr_cmd_t                  tmr_q;
  logic                      tmr2_valid_q;
  tmr_cmd_t                  tmr2_q;
  logic                      ctx_req_q;
  logic                      wb_q;
  logic                      td_done_q;
  logic                      err_q;
  err_evt_t                  err_evt_q;
  logic         [ST_NUM-1:0] stat_q;

  // List walker
  walk_state_e               walk_q;
  list_e                     list_q;
  desc_t                     cur_q;
  desc_t                     tail_q;
  desc_kind_e                cur_kind_q;
  seq_t                      remain_q;
  logic                      count_mode_q;
  cpl_status_e               walk_status_q;
  logic                      walk_any_q;
  logic                      lk_pend_q;
  logic                      lk_wait_q;
  logic                      last_q;
  desc_t                     next_q;
  logic                      walk_last;

  time_t                     now;
  assign now = ts_i[TIME_W-1:0];

  // A counted walk ends after its count, a full walk at the tail
  assign walk_last = (count_mode_q && (remain_q == seq_t'(1))) || (cur_q == tail_q);

  // ===========================================================================
  // Formatter reports with a read error
  // ===========================================================================

  logic                                done_push;
  logic                                done_in_ready;
  logic                                done_q_valid;
  logic                                done_q_pop;
  tx_done_t                            done_head;
  logic     [$clog2(DONE_DEPTH+1)-1:0] done_count;

  assign done_push    = done_valid_i && done_i.read_err;
  assign done_ready_o = !done_i.read_err || done_in_ready;

  hrm_fifo #(
      .DEPTH(DONE_DEPTH),
      .WIDTH($bits(tx_done_t))
  ) u_done (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_push),
      .in_ready_o (done_in_ready),
      .in_data_i  (done_i),
      .out_valid_o(done_q_valid),
      .out_ready_i(done_q_pop),
      .out_data_o (done_head),
      .count_o    (done_count)
  );

  // ===========================================================================
  // RNR slot: the descriptor to resend when the RNR timer fires
  // ===========================================================================

  // The slot RAM is cleared after reset before any job is taken
  logic             sweep_q;
  logic [IDX_W-1:0] sweep_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= 1'b1;
      sweep_addr_q <= '0;
    end else if (sweep_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == IDX_W'(NUM_CONN - 1)) sweep_q <= 1'b0;
    end
  end

  // The earliest refused packet of the connection still waiting out its
  // delay; a later refusal in the same window leaves it in place
  typedef struct packed {
    logic  valid;
    win_e  window;
    seq_t  psn;
    desc_t desc;
  } slot_t;

  logic  slot_we;
  slot_t slot_wdata;
  slot_t slot_rdata;
  slot_t slot_q;
  logic  slot_re;

  hrm_ram_1r1w #(
      .DEPTH(NUM_CONN),
      .WIDTH($bits(slot_t))
  ) u_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (slot_re),
      .raddr_i(IDX_W'(job_q.conn)),
      .rdata_o(slot_rdata),
      .we_i   (slot_we || sweep_q),
      .waddr_i(sweep_q ? sweep_addr_q : IDX_W'(job_q.conn)),
      .wdata_i(sweep_q ? '0 : slot_wdata)
  );

  // ===========================================================================
  // Job intake
  // ===========================================================================

  // Priority: teardown, timer expiries, read errors, then the ACK class
  logic take_td, take_exp, take_done, take_rx;
  logic rx_useful;
  logic exp_useful;

  assign rx_useful  = (base_hdr.pkt_type == PKT_BACK) || (base_hdr.pkt_type == PKT_EACK) ||
                      (base_hdr.pkt_type == PKT_NACK);
  assign exp_useful = (exp_i.kind == TMR_RETX) || (exp_i.kind == TMR_RNR);

  logic idle;
  assign idle = (state_q == S_IDLE) && !sweep_q;

  assign take_td = idle && td_valid_i;
  assign take_exp = idle && !td_valid_i && exp_valid_i;
  assign take_done = idle && !td_valid_i && !exp_valid_i && done_q_valid;
  assign take_rx = idle && !td_valid_i && !exp_valid_i && !done_q_valid && rx_valid_i;

  assign td_ready_o = take_td;
  assign exp_ready_o = take_exp;
  assign done_q_pop = take_done;
  assign rx_ready_o = take_rx;

  // ===========================================================================
  // Control
  // ===========================================================================

  logic outputs_idle;
  assign outputs_idle = !cpl_valid_q && !ref_valid_q && !retx_valid_q && !wake_valid_q &&
                        !rue_valid_q && !tmr_valid_q && !tmr2_valid_q;

  // RTO for a backoff, computed in three registered steps
  logic [63:0] rto_shift_d;
  assign rto_shift_d = {32'd0, cfg_i.rto_min_ns} << ctx_q.rto_backoff;

  // A sample needs an echo that this ACK newly acknowledges. An ACK sent for
  // a request echoes the newest data packet, which may have arrived long
  // before, and its hold time would be read as end-host delay.
  logic echo_new;
  assign echo_new = (ack_hdr.flags.window == WIN_REQ) ? (echo_off_q < req_adv_q) :
                                                        (echo_off_q < data_adv_q);

  // Delay sample pieces. The round trip is taken in halves, the low one
  // while the lock is requested.
  logic [16:0] rtt_low_d;
  logic [15:0] rtt_high_d;
  logic        karn_block;
  assign rtt_low_d = {1'b0, job_q.arrival[15:0]} - {1'b0, ack_hdr.echo_t1[15:0]};
  assign rtt_high_d = job_q.arrival[31:16] - ack_hdr.echo_t1[31:16] - 16'(rtt_low_q[16]);
  assign karn_block = (ack_hdr.flags.window == WIN_REQ) ? (ctx_q.win[WIN_REQ].retx_valid && seq_le(
      ack_hdr.echo_psn, ctx_q.win[WIN_REQ].retx_hi
  )) : (ctx_q.win[WIN_DATA].retx_valid && seq_le(
      ack_hdr.echo_psn, ctx_q.win[WIN_DATA].retx_hi
  ));

  // Karn mark after a send of PSN send_psn_q
  function automatic tx_ctx_t mark_sent(tx_ctx_t c, win_e window, seq_t psn);
    tx_ctx_t n;
    n = c;
    if (window == WIN_REQ) begin
      if (!c.win[WIN_REQ].retx_valid || seq_lt(c.win[WIN_REQ].retx_hi, psn)) n.win[WIN_REQ].retx_hi = psn;
      n.win[WIN_REQ].retx_valid = 1'b1;
    end else begin
      if (!c.win[WIN_DATA].retx_valid || seq_lt(c.win[WIN_DATA].retx_hi, psn)) n.win[WIN_DATA].retx_hi = psn;
      n.win[WIN_DATA].retx_valid = 1'b1;
    end
    return n;
  endfunction

  // Outstanding test of the examined descriptor
  logic desc_valid_d;
  assign desc_valid_d = (st_q.conn == job_q.conn) && (st_q.gen == ctx_q.gen) &&
                        ((psn_q.window == WIN_REQ) ?
                         in_window(
      ctx_q.win[WIN_REQ].una, ctx_q.win[WIN_REQ].next, psn_q.psn
  ) : in_window(
      ctx_q.win[WIN_DATA].una, ctx_q.win[WIN_DATA].next, psn_q.psn
  ));

  logic nack_match;
  assign nack_match = (psn_q.psn == nack_hdr.psn) && (psn_q.window == nack_hdr.flags.window);

  list_t walk_list;
  always_comb begin
    case (list_q)
      L_PUSH:  walk_list = ctx_q.push_q;
      L_PULL:  walk_list = ctx_q.pull_q;
      L_PDATA: walk_list = ctx_q.pdata_q;
      L_REQ:   walk_list = ctx_q.win[WIN_REQ].out;
      default: walk_list = ctx_q.win[WIN_DATA].out;
    endcase
  end

  desc_kind_e list_head_kind;
  always_comb begin
    case (list_q)
      L_PUSH:  list_head_kind = ctx_q.push_q_head_pull ? DK_PULL_REQ : DK_PUSH;
      L_PDATA: list_head_kind = DK_PULL_DATA;
      default: list_head_kind = DK_PULL_REQ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Main sequencer
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= S_IDLE;
      ret_q         <= S_IDLE;
      walk_q        <= W_DONE;
      list_q        <= L_PUSH;
      ctx_req_q     <= 1'b0;
      wb_q          <= 1'b0;
      td_done_q     <= 1'b0;
      err_q         <= 1'b0;
      stat_q        <= '0;
      cpl_valid_q   <= 1'b0;
      ref_valid_q   <= 1'b0;
      retx_valid_q  <= 1'b0;
      wake_valid_q  <= 1'b0;
      rue_valid_q   <= 1'b0;
      tmr_valid_q   <= 1'b0;
      tmr2_valid_q  <= 1'b0;
      st_pend_q     <= 1'b0;
      psn_pend_q    <= 1'b0;
      st_wait_q     <= 1'b0;
      psn_wait_q    <= 1'b0;
      lk_pend_q     <= 1'b0;
      lk_wait_q     <= 1'b0;
      walk_any_q    <= 1'b0;
      ctx_q         <= '0;
      desc_q        <= '0;
      data_adv_q    <= '0;
      req_adv_q     <= '0;
      echo_off_q    <= '0;
      data_all_q    <= 1'b0;
      req_all_q     <= 1'b0;
      progress_q    <= 1'b0;
      sample_q      <= 1'b0;
      rtt_low_q     <= '0;
      rtt_q         <= '0;
      fabric_q      <= '0;
      acked_q       <= '0;
      send_kind_q   <= DK_PUSH;
      send_win_q    <= WIN_DATA;
      send_psn_q    <= '0;
      send_fill_q   <= 1'b0;
      send_herr_q   <= 1'b0;
      rto_data_q    <= 1'b0;
      rto_req_q     <= 1'b0;
      rs_cur_q      <= '0;
      rs_tail_q     <= '0;
      rs_walk_q     <= 1'b0;
      slot_q        <= '0;
      rto_shift_q   <= '0;
      rto_q         <= '0;
      cpl_q         <= '0;
      ref_q         <= '0;
      retx_q        <= '0;
      rue_q         <= '0;
      tmr_q         <= '0;
      tmr2_q        <= '0;
      err_evt_q     <= '0;
      cur_q         <= '0;
      tail_q        <= '0;
      cur_kind_q    <= DK_PUSH;
      remain_q      <= '0;
      count_mode_q  <= 1'b0;
      walk_status_q <= CPL_OK;
      last_q        <= 1'b0;
      next_q        <= '0;
    end else begin
      wb_q      <= 1'b0;
      td_done_q <= 1'b0;
      err_q     <= 1'b0;
      stat_q    <= '0;

      // Output handshakes
      if (cpl_valid_o && cpl_ready_i) cpl_valid_q <= 1'b0;
      if (ref_valid_o && ref_ready_i) ref_valid_q <= 1'b0;
      if (retx_valid_o && retx_ready_i) retx_valid_q <= 1'b0;
      if (wake_valid_o && wake_ready_i) wake_valid_q <= 1'b0;
      if (rue_valid_o && rue_ready_i) rue_valid_q <= 1'b0;
      if (tmr_valid_o && tmr_ready_i) begin
        tmr_valid_q  <= tmr2_valid_q;
        tmr2_valid_q <= 1'b0;
        tmr_q        <= tmr2_q;
      end
      if (ctx_req_valid_o && ctx_req_ready_i) ctx_req_q <= 1'b0;
      if (st_rd_valid_o && st_rd_ready_i) st_pend_q <= 1'b0;
      if (psn_rd_valid_o && psn_rd_ready_i) psn_pend_q <= 1'b0;
      if (st_rsp_valid_i) st_wait_q <= 1'b0;
      if (psn_rsp_valid_i) psn_wait_q <= 1'b0;
      if (lk_rd_valid_o && lk_rd_ready_i) lk_pend_q <= 1'b0;
      if (lk_rsp_valid_i) lk_wait_q <= 1'b0;

      case (state_q)
        // -------------------------------------------------------------------
        S_IDLE: begin
          if (take_td || take_exp || take_done || take_rx) begin
            state_q   <= S_LOCK;
            ctx_req_q <= 1'b1;
          end
          if (take_exp && !exp_useful) begin
            state_q   <= S_IDLE;
            ctx_req_q <= 1'b0;
          end
          if (take_rx && !rx_useful) begin
            state_q   <= S_IDLE;
            ctx_req_q <= 1'b0;
          end
          if (take_rx) stat_q[ST_NACK_RX] <= (base_hdr.pkt_type == PKT_NACK);
        end

        S_LOCK: begin
          rtt_low_q <= rtt_low_d;
          if (ctx_req_valid_o && ctx_req_ready_i) state_q <= S_CTX;
        end

        S_CTX: begin
          if (ctx_rsp_valid_i) begin
            ctx_q   <= ctx_rsp_data_i;
            state_q <= S_DISPATCH;
          end
        end

        // -------------------------------------------------------------------
        S_DISPATCH: begin
          case (job_q.kind)
            J_ACK: begin
              if (ctx_q.state != CONN_OPEN) begin
                state_q <= S_WB;
              end else begin
                // Releases beyond the sent PSNs are ignored
                data_adv_q <= (seq_off(
                    ack_hdr.data_cum, ctx_q.win[WIN_DATA].una
                ) <= seq_off(
                    ctx_q.win[WIN_DATA].next, ctx_q.win[WIN_DATA].una
                )) ? seq_off(
                    ack_hdr.data_cum, ctx_q.win[WIN_DATA].una
                ) : '0;
                req_adv_q <= (seq_off(
                    ack_hdr.req_cum, ctx_q.win[WIN_REQ].una
                ) <= seq_off(
                    ctx_q.win[WIN_REQ].next, ctx_q.win[WIN_REQ].una
                )) ? seq_off(
                    ack_hdr.req_cum, ctx_q.win[WIN_REQ].una
                ) : '0;
                echo_off_q <= seq_off(
                    ack_hdr.echo_psn,
                    (ack_hdr.flags.window == WIN_REQ) ? ctx_q.win[WIN_REQ].una : ctx_q.win[WIN_DATA].una
                );
                state_q <= S_ACK_DATA;
              end
            end
            J_NACK, J_DONE: begin
              desc_q <= job_q.desc;
              if (ctx_q.state != CONN_OPEN) begin
                state_q <= S_WB;
              end else if ((job_q.kind == J_NACK) && (nack_hdr.kind == NACK_OOS)) begin
                // Every outstanding packet goes again, the receiver drops
                // what it has; its NACK rate limit paces repeats
                rto_data_q <= (ctx_q.win[WIN_DATA].una != ctx_q.win[WIN_DATA].next);
                rto_req_q  <= (ctx_q.win[WIN_REQ].una != ctx_q.win[WIN_REQ].next);
                state_q    <= S_RTO_NEXT;
              end else if (!job_q.desc_ok) begin
                state_q <= S_WB;
              end else begin
                state_q <= S_DESC_RD;
              end
            end
            J_RNR: begin
              if ((ctx_q.state != CONN_OPEN) || (ctx_q.gen != job_q.gen)) begin
                state_q <= S_WB;
              end else begin
                state_q <= S_SLOT;
              end
            end
            J_RTO: begin
              if ((ctx_q.state != CONN_OPEN) || (ctx_q.gen != job_q.gen) ||
                  ((ctx_q.win[WIN_DATA].una == ctx_q.win[WIN_DATA].next) && (ctx_q.win[WIN_REQ].una == ctx_q.win[WIN_REQ].next))) begin
                state_q <= S_WB;
              end else if (ctx_q.retries >= cfg_i.retry_limit) begin
                // Retry limit: every open transaction completes in error
                ctx_q.state   <= CONN_ERROR;
                err_q         <= 1'b1;
                err_evt_q     <= '{kind: EVT_RETRY_LIMIT, conn: job_q.conn, info: '0};
                walk_status_q <= CPL_RETRY_EXC;
                list_q        <= L_PUSH;
                state_q       <= S_TD_NEXT;
              end else begin
                ctx_q.retries  <= ctx_q.retries + 8'd1;
                rto_data_q     <= (ctx_q.win[WIN_DATA].una != ctx_q.win[WIN_DATA].next);
                rto_req_q      <= (ctx_q.win[WIN_REQ].una != ctx_q.win[WIN_REQ].next);
                stat_q[ST_RTO] <= 1'b1;
                state_q        <= S_RTO_NEXT;
              end
            end
            default: begin
              walk_status_q <= CPL_CLOSED;
              list_q        <= L_PUSH;
              state_q       <= S_TD_NEXT;
            end
          endcase
        end

        // -------------------------------------------------------------------
        // Cumulative release, data window then request window
        S_ACK_DATA: begin
          if (walk_q == W_DONE) begin
            if (walk_any_q) begin
              walk_any_q <= 1'b0;
              state_q    <= S_ACK_REQ;
              if (data_all_q) begin
                ctx_q.win[WIN_DATA].out.valid <= 1'b0;
              end else begin
                ctx_q.win[WIN_DATA].out.head <= next_q;
              end
            end else if (data_adv_q != '0) begin
              walk_any_q    <= 1'b1;
              walk_q        <= W_HEAD;
              cur_q         <= ctx_q.win[WIN_DATA].out.head;
              tail_q        <= ctx_q.win[WIN_DATA].out.tail;
              remain_q      <= data_adv_q;
              count_mode_q  <= 1'b1;
              walk_status_q <= CPL_OK;
              data_all_q    <= (data_adv_q == seq_off(ctx_q.win[WIN_DATA].next, ctx_q.win[WIN_DATA].una));
            end else begin
              state_q <= S_ACK_REQ;
            end
          end
        end

        S_ACK_REQ: begin
          if (walk_q == W_DONE) begin
            if (walk_any_q) begin
              walk_any_q <= 1'b0;
              state_q    <= S_ACK_FIN1;
              if (req_all_q) begin
                ctx_q.win[WIN_REQ].out.valid <= 1'b0;
              end else begin
                ctx_q.win[WIN_REQ].out.head <= next_q;
              end
            end else if (req_adv_q != '0) begin
              walk_any_q    <= 1'b1;
              walk_q        <= W_STEP;
              cur_q         <= ctx_q.win[WIN_REQ].out.head;
              cur_kind_q    <= DK_PULL_REQ;
              tail_q        <= ctx_q.win[WIN_REQ].out.tail;
              remain_q      <= req_adv_q;
              count_mode_q  <= 1'b1;
              walk_status_q <= CPL_OK;
              req_all_q     <= (req_adv_q == seq_off(ctx_q.win[WIN_REQ].next, ctx_q.win[WIN_REQ].una));
            end else begin
              state_q <= S_ACK_FIN1;
            end
          end
        end

        // Delay sample, Karn's rule, new bases
        S_ACK_FIN1: begin
          progress_q     <= (data_adv_q != '0) || (req_adv_q != '0);
          sample_q       <= ((data_adv_q != '0) || (req_adv_q != '0)) && !karn_block && echo_new;
          rtt_q          <= {rtt_high_d, rtt_low_q[15:0]};
          acked_q        <= (data_adv_q[SEQ_W-1:12] != '0) ? 12'hFFF : data_adv_q[11:0];
          ctx_q.win[WIN_DATA].una <= ctx_q.win[WIN_DATA].una + data_adv_q;
          ctx_q.win[WIN_REQ].una  <= ctx_q.win[WIN_REQ].una + req_adv_q;
          state_q        <= S_ACK_FIN2;
        end

        S_ACK_FIN2: begin
          fabric_q <= (rtt_q > ack_hdr.hold_ns) ? (rtt_q - ack_hdr.hold_ns) : '0;
          if (ctx_q.win[WIN_DATA].retx_valid && seq_lt(ctx_q.win[WIN_DATA].retx_hi, ctx_q.win[WIN_DATA].una)) begin
            ctx_q.win[WIN_DATA].retx_valid <= 1'b0;
          end
          if (ctx_q.win[WIN_REQ].retx_valid && seq_lt(ctx_q.win[WIN_REQ].retx_hi, ctx_q.win[WIN_REQ].una)) begin
            ctx_q.win[WIN_REQ].retx_valid <= 1'b0;
          end
          if (progress_q) begin
            ctx_q.rto_backoff <= '0;
            ctx_q.retries     <= '0;
            if (ctx_q.sched == SCH_BLOCKED) begin
              ctx_q.sched  <= SCH_RING;
              wake_valid_q <= 1'b1;
            end
            ret_q   <= S_WB;
            state_q <= S_RTO1;
          end else begin
            state_q <= S_WB;
          end
        end

        // -------------------------------------------------------------------
        // Descriptor named by a NACK handle, a report or the RNR slot
        S_SLOT: begin
          slot_q  <= slot_rdata;
          desc_q  <= slot_rdata.desc;
          state_q <= slot_rdata.valid ? S_DESC_RD : S_WB;
        end

        S_DESC_RD: begin
          if ((job_q.kind == J_NACK) && !rs_walk_q) slot_q <= slot_rdata;
          st_pend_q  <= 1'b1;
          psn_pend_q <= 1'b1;
          st_wait_q  <= 1'b1;
          psn_wait_q <= 1'b1;
          state_q    <= S_DESC_WAIT;
        end

        S_DESC_WAIT: begin
          if ((!st_wait_q || st_rsp_valid_i) && (!psn_wait_q || psn_rsp_valid_i)) begin
            state_q <= S_DESC_CHK;
          end
        end

        S_DESC_CHK: begin
          send_kind_q <= st_q.kind;
          send_win_q  <= psn_q.window;
          send_psn_q  <= psn_q.psn;
          state_q     <= S_WB;
          // Every packet of a resend walk goes as an RTO resend
          case (rs_walk_q ? J_RTO : job_q.kind)
            J_NACK: begin
              if (desc_valid_d && nack_match) begin
                case (nack_hdr.kind)
                  NACK_RNR, NACK_RESOURCE: begin
                    tmr_valid_q <= 1'b1;
                    tmr_q <= '{
                        op: TMR_ARM,
                        kind: TMR_RNR,
                        index: CONN_W'(job_q.conn),
                        gen: ctx_q.gen,
                        expiry: now + nack_hdr.retry_ns
                    };
                    rue_valid_q <= 1'b1;
                    rue_q <= '{
                        conn: job_q.conn,
                        kind: RUE_NACK,
                        sample_valid: 1'b0,
                        fabric_ns: '0,
                        host_ns: '0,
                        acked: '0,
                        now: now
                    };
                  end
                  NACK_CIE: begin
                    state_q <= S_CIE_CPL;
                  end
                  default: ;
                endcase
              end
            end
            // The formatter queues the error event itself. A timed-out
            // pull comes here too and fills its PULL_REQ while unacknowledged.
            J_DONE: begin
              if (desc_valid_d) state_q <= S_CIE_CPL;
            end
            J_RTO: begin
              send_fill_q <= 1'b0;
              ret_q       <= S_RS_NEXT;
              state_q     <= S_SEND_REF;
            end
            default: begin
              // RNR expiry: the refused packet and every later one of its
              // window go again, in PSN order
              send_fill_q <= 1'b0;
              if (desc_valid_d && (psn_q.psn == slot_q.psn) &&
                           (psn_q.window == slot_q.window)) begin
                rs_walk_q <= 1'b1;
                rs_cur_q  <= desc_q;
                rs_tail_q <= (psn_q.window == WIN_REQ) ? ctx_q.win[WIN_REQ].out.tail : ctx_q.win[WIN_DATA].out.tail;
                ret_q     <= S_RS_NEXT;
                state_q   <= S_SEND_REF;
              end
            end
          endcase
        end

        // Error completion, then a filling RESYNC for the PSN. A pull
        // response that failed its read goes again as an error PULL_DATA.
        S_CIE_CPL: begin
          if (st_q.kind == DK_PUSH) begin
            cpl_valid_q <= 1'b1;
            cpl_q <= '{
                desc: job_q.desc,
                conn: job_q.conn,
                status: (job_q.kind == J_NACK) ? CPL_CIE : CPL_HOST_ERR,
                code: (job_q.kind == J_NACK) ? nack_hdr.code : 8'd0
            };
          end
          send_fill_q <= !((job_q.kind == J_DONE) && (st_q.kind == DK_PULL_DATA));
          send_herr_q <= (job_q.kind == J_DONE) && (st_q.kind == DK_PULL_DATA);
          ret_q       <= S_WB;
          state_q     <= S_SEND_REF;
        end

        // -------------------------------------------------------------------
        // One send: the send reference is accepted before the command leaves
        S_SEND_REF: begin
          if (!ref_valid_q) begin
            ref_valid_q <= 1'b1;
            ref_q       <= '{desc: desc_q, kind: REF_SEND, take: 1'b1};
            state_q     <= S_SEND_CMD;
          end
        end

        S_SEND_CMD: begin
          if (!ref_valid_q && !retx_valid_q) begin
            retx_valid_q <= 1'b1;
            retx_q <= '{
                desc: desc_q,
                conn: job_q.conn,
                remote_cid: ctx_q.remote_cid,
                flow_label: ctx_q.flow_label,
                pkt_type: send_fill_q ? PKT_RESYNC : pkt_of(send_kind_q),
                window: send_win_q,
                psn: send_psn_q,
                retx: 1'b1,
                ack_req: 1'b1,
                ordered: ctx_q.ordered,
                host_err: send_herr_q
            };
            send_herr_q <= 1'b0;
            ctx_q <= mark_sent(ctx_q, send_win_q, send_psn_q);
            state_q <= ret_q;
          end
        end

        // -------------------------------------------------------------------
        // Retransmission timeout: resend the oldest packet of each window
        S_RTO_NEXT: begin
          if (rto_data_q) begin
            rto_data_q <= 1'b0;
            rs_walk_q  <= 1'b1;
            rs_cur_q   <= ctx_q.win[WIN_DATA].out.head;
            rs_tail_q  <= ctx_q.win[WIN_DATA].out.tail;
            state_q    <= S_RS_RD;
          end else if (rto_req_q) begin
            rto_req_q <= 1'b0;
            rs_walk_q <= 1'b1;
            rs_cur_q  <= ctx_q.win[WIN_REQ].out.head;
            rs_tail_q <= ctx_q.win[WIN_REQ].out.tail;
            state_q   <= S_RS_RD;
          end else if (job_q.kind != J_RTO) begin
            state_q <= S_WB;
          end else begin
            ctx_q.rto_backoff <= (ctx_q.rto_backoff == 4'(BACKOFF_MAX)) ?
                ctx_q.rto_backoff : ctx_q.rto_backoff + 4'd1;
            rue_valid_q <= 1'b1;
            rue_q <= '{
                conn: job_q.conn,
                kind: RUE_TIMEOUT,
                sample_valid: 1'b0,
                fabric_ns: '0,
                host_ns: '0,
                acked: '0,
                now: now
            };
            ret_q <= S_WB;
            state_q <= S_RTO1;
          end
        end

        // Timer arm: shift, cap, add
        S_RTO1: begin
          rto_shift_q <= rto_shift_d;
          state_q     <= S_RTO2;
        end

        S_RTO2: begin
          rto_q   <= ((rto_shift_q[63:32] != '0) || (rto_shift_q[31:0] > cfg_i.rto_max_ns)) ?
              cfg_i.rto_max_ns : rto_shift_q[31:0];
          state_q <= S_RTO3;
        end

        S_RTO3: begin
          tmr_valid_q <= 1'b1;
          if ((ctx_q.win[WIN_DATA].una == ctx_q.win[WIN_DATA].next) && (ctx_q.win[WIN_REQ].una == ctx_q.win[WIN_REQ].next)) begin
            tmr_q <= '{
                op: TMR_CANCEL,
                kind: TMR_RETX,
                index: CONN_W'(job_q.conn),
                gen: ctx_q.gen,
                expiry: '0
            };
          end else begin
            tmr_q <= '{
                op: TMR_ARM,
                kind: TMR_RETX,
                index: CONN_W'(job_q.conn),
                gen: ctx_q.gen,
                expiry: now + rto_q
            };
          end
          if (job_q.kind == J_ACK) begin
            rue_valid_q <= 1'b1;
            rue_q <= '{
                conn: job_q.conn,
                kind: RUE_ACK,
                sample_valid: sample_q,
                fabric_ns: fabric_q,
                host_ns: ack_hdr.hold_ns,
                acked: acked_q,
                now: now
            };
          end
          state_q <= ret_q;
        end

        // -------------------------------------------------------------------
        // Teardown and retry limit: walk every list of the connection
        S_TD_NEXT: begin
          if (walk_q == W_DONE) begin
            if (list_q == L_END) begin
              ctx_q.push_q.valid   <= 1'b0;
              ctx_q.pull_q.valid   <= 1'b0;
              ctx_q.pdata_q.valid  <= 1'b0;
              ctx_q.win[WIN_REQ].out.valid  <= 1'b0;
              ctx_q.win[WIN_DATA].out.valid <= 1'b0;
              ctx_q.pulls_held     <= '0;
              if (walk_status_q == CPL_CLOSED) begin
                ctx_q.state <= CONN_CLOSED;
                ctx_q.gen   <= ctx_q.gen + 1'b1;
              end
              tmr_valid_q <= 1'b1;
              tmr2_valid_q <= 1'b1;
              tmr_q <= '{
                  op: TMR_CANCEL,
                  kind: TMR_RETX,
                  index: CONN_W'(job_q.conn),
                  gen: ctx_q.gen,
                  expiry: '0
              };
              tmr2_q <= '{
                  op: TMR_CANCEL,
                  kind: TMR_RNR,
                  index: CONN_W'(job_q.conn),
                  gen: ctx_q.gen,
                  expiry: '0
              };
              state_q <= S_WB;
            end else begin
              list_q <= list_e'(3'(list_q) + 3'd1);
              if (walk_list.valid) begin
                walk_q       <= (list_q == L_DATA) ? W_HEAD : W_STEP;
                cur_q        <= walk_list.head;
                cur_kind_q   <= list_head_kind;
                tail_q       <= walk_list.tail;
                count_mode_q <= 1'b0;
              end
            end
          end
        end

        // -------------------------------------------------------------------
        // Resend walk: static and PSN of each packet, the send, then the link
        S_RS_RD: begin
          desc_q  <= rs_cur_q;
          state_q <= S_DESC_RD;
        end

        S_RS_NEXT: begin
          if (rs_cur_q == rs_tail_q) begin
            rs_walk_q <= 1'b0;
            state_q   <= (job_q.kind == J_RNR) ? S_WB : S_RTO_NEXT;
          end else begin
            desc_q    <= rs_cur_q;
            lk_pend_q <= 1'b1;
            lk_wait_q <= 1'b1;
            state_q   <= S_RS_LINK;
          end
        end

        S_RS_LINK: begin
          if (lk_rsp_valid_i) begin
            rs_cur_q <= lk_rsp_next_i;
            state_q  <= S_RS_RD;
          end
        end

        // -------------------------------------------------------------------
        S_WB: begin
          wb_q    <= 1'b1;
          state_q <= S_EMIT;
        end

        S_EMIT: begin
          if (outputs_idle) begin
            td_done_q <= (job_q.kind == J_TD);
            state_q   <= S_IDLE;
          end
        end

        default: state_q <= S_IDLE;
      endcase

      // -----------------------------------------------------------------------
      // List walker: each step drops the list reference, completes when the
      // kind asks for it, and reads the link unless the step is the tail
      case (walk_q)
        W_HEAD: begin
          if (!st_pend_q && !st_wait_q) begin
            desc_q    <= cur_q;
            st_pend_q <= 1'b1;
            st_wait_q <= 1'b1;
            walk_q    <= W_KIND;
          end
        end

        W_KIND: begin
          if (st_rsp_valid_i) begin
            cur_kind_q <= st_rsp_data_i.kind;
            walk_q     <= W_STEP;
          end
        end

        W_STEP: begin
          if (!ref_valid_q && !cpl_valid_q) begin
            ref_valid_q <= 1'b1;
            ref_q       <= '{desc: cur_q, kind: REF_LIST, take: 1'b0};
            // Teardown leaves the CPL_CLOSED records to the initiator layer,
            // which emits them in RSN order
            if ((walk_status_q == CPL_OK) ? (cur_kind_q == DK_PUSH) :
                ((walk_status_q != CPL_CLOSED) && is_initiator(
                    cur_kind_q
                ))) begin
              cpl_valid_q <= 1'b1;
              cpl_q       <= '{desc: cur_q, conn: job_q.conn, status: walk_status_q, code: 8'd0};
            end
            remain_q <= remain_q - 1'b1;
            last_q   <= walk_last;
            desc_q   <= cur_q;
            if (cur_q == tail_q) begin
              walk_q <= W_DONE;
            end else begin
              lk_pend_q <= 1'b1;
              lk_wait_q <= 1'b1;
              walk_q    <= W_LINK;
            end
          end
        end

        W_LINK: begin
          if (lk_rsp_valid_i) begin
            cur_q      <= lk_rsp_next_i;
            cur_kind_q <= lk_rsp_kind_i;
            walk_q     <= last_q ? W_DONE : W_STEP;
          end
        end

        default: ;
      endcase

      // Last link of a walk names the new head
      if (lk_rsp_valid_i) next_q <= lk_rsp_next_i;
    end
  end

  // Payload registers without reset
  always_ff @(posedge clk_i) begin
    if (take_td) begin
      job_q      <= '0;
      job_q.kind <= J_TD;
      job_q.conn <= td_conn_i;
    end else if (take_exp) begin
      job_q      <= '0;
      job_q.kind <= (exp_i.kind == TMR_RETX) ? J_RTO : J_RNR;
      job_q.conn <= conn_t'(exp_i.index);
      job_q.gen  <= exp_i.gen;
    end else if (take_done) begin
      job_q         <= '0;
      job_q.kind    <= J_DONE;
      job_q.conn    <= done_head.conn;
      job_q.desc    <= done_head.desc;
      job_q.desc_ok <= 1'b1;
    end else if (take_rx) begin
      job_q         <= '0;
      job_q.kind    <= (base_hdr.pkt_type == PKT_NACK) ? J_NACK : J_ACK;
      job_q.conn    <= rx_i.conn;
      job_q.arrival <= rx_i.arrival;
      job_q.hdr     <= rx_hdr;
      job_q.desc    <= desc_t'(rx_handle);
      job_q.desc_ok <= (rx_handle < POOL);
    end
    if ((state_q == S_DESC_WAIT) && st_rsp_valid_i) st_q <= st_rsp_data_i;
    if ((state_q == S_DESC_WAIT) && psn_rsp_valid_i) psn_q <= psn_rsp_data_i;
  end

  // Inputs of features not built here
  logic unused_inputs;
  assign unused_inputs = ^{time_rd_ready_i, time_rsp_valid_i, time_rsp_data_i, ack_rd_ready_i,
                           ack_rsp_valid_i, ack_rsp_data_i, lk_wr_ready_i, ctrl_ready_i};

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // A NACK reads the slot to compare, an expiry to use it
  logic slot_keep;
  seq_t slot_una;

  assign slot_re = (state_q == S_DISPATCH) && ((job_q.kind == J_RNR) || (job_q.kind == J_NACK));
  assign slot_una = (slot_q.window == WIN_REQ) ? ctx_q.win[WIN_REQ].una : ctx_q.win[WIN_DATA].una;
  assign slot_keep = slot_q.valid && (slot_q.window == psn_q.window) && seq_le(
      slot_una, slot_q.psn
  ) && seq_lt(
      slot_q.psn, psn_q.psn
  );

  always_comb begin
    slot_we    = 1'b0;
    slot_wdata = '{valid: 1'b1, window: psn_q.window, psn: psn_q.psn, desc: desc_q};
    if ((state_q == S_DESC_CHK) && (job_q.kind == J_NACK) && desc_valid_d && nack_match &&
        ((nack_hdr.kind == NACK_RNR) || (nack_hdr.kind == NACK_RESOURCE))) begin
      slot_we = !slot_keep;
    end else if (((state_q == S_DESC_CHK) && (job_q.kind == J_RNR) && !rs_walk_q) ||
                 ((state_q == S_TD_NEXT) && (walk_q == W_DONE) && (list_q == L_END))) begin
      slot_we          = 1'b1;
      slot_wdata.valid = 1'b0;
    end
  end

  assign ctx_req_valid_o = ctx_req_q;
  assign ctx_req_op_o = CTX_LOCK;
  assign ctx_req_conn_o = job_q.conn;
  assign ctx_req_wdata_o = '0;
  assign ctx_wr_valid_o = wb_q;
  assign ctx_wr_conn_o = job_q.conn;
  assign ctx_wr_data_o = ctx_q;

  assign st_rd_valid_o = st_pend_q;
  assign st_rd_desc_o = desc_q;
  assign psn_rd_valid_o = psn_pend_q;
  assign psn_rd_desc_o = desc_q;
  assign lk_rd_valid_o = lk_pend_q;
  assign lk_rd_desc_o = desc_q;

  assign time_rd_valid_o = 1'b0;
  assign time_rd_desc_o = '0;
  assign ack_wr_valid_o = 1'b0;
  assign ack_wr_desc_o = '0;
  assign ack_wr_data_o = '0;
  assign ack_rd_valid_o = 1'b0;
  assign ack_rd_desc_o = '0;
  assign lk_wr_valid_o = 1'b0;
  assign lk_wr_desc_o = '0;
  assign lk_wr_next_o = '0;
  assign ctrl_valid_o = 1'b0;
  assign ctrl_o = '0;

  assign cpl_valid_o = cpl_valid_q;
  assign cpl_o = cpl_q;
  assign ref_valid_o = ref_valid_q;
  assign ref_o = ref_q;
  assign retx_valid_o = retx_valid_q;
  assign retx_o = retx_q;
  assign wake_valid_o = wake_valid_q;
  assign wake_conn_o = job_q.conn;
  assign rue_valid_o = rue_valid_q;
  assign rue_o = rue_q;
  assign tmr_valid_o = tmr_valid_q;
  assign tmr_cmd_o = tmr_q;
  assign td_done_o = td_done_q;
  assign err_valid_o = err_q;
  assign err_o = err_evt_q;
  assign stat_inc_o = stat_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_retx, retx_valid_o, retx_ready_i, retx_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_conn_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rue, rue_valid_o, rue_ready_i, rue_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_cmd_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctx_req, ctx_req_valid_o, ctx_req_ready_i, {ctx_req_op_o, ctx_req_conn_o
                        }, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_st_rd, st_rd_valid_o, st_rd_ready_i, st_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_psn_rd, psn_rd_valid_o, psn_rd_ready_i, psn_rd_desc_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_lk_rd, lk_rd_valid_o, lk_rd_ready_i, lk_rd_desc_o, clk_i, rst_ni)

  `HRM_ASSERT(a_ctx_rsp_expected, ctx_rsp_valid_i |-> (state_q == S_CTX), clk_i, rst_ni)
  `HRM_ASSERT(a_st_rsp_expected, st_rsp_valid_i |-> st_wait_q && !st_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_psn_rsp_expected, psn_rsp_valid_i |-> psn_wait_q && !psn_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_lk_rsp_expected, lk_rsp_valid_i |-> lk_wait_q && !lk_pend_q, clk_i, rst_ni)
  `HRM_ASSERT(a_done_queue, done_count <= ($clog2(DONE_DEPTH + 1))'(DONE_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_desc_range,
              st_rd_valid_o || psn_rd_valid_o || lk_rd_valid_o |-> (32'(desc_q) < POOL), clk_i,
              rst_ni)
  `HRM_ASSERT(a_ref_range, ref_valid_o |-> (32'(ref_o.desc) < POOL), clk_i, rst_ni)
  `HRM_ASSERT(a_conn_range, ctx_req_valid_o |-> (32'(ctx_req_conn_o) < NUM_CONN), clk_i, rst_ni)

  // The outstanding lists match the sequence numbers
  `HRM_ASSERT(a_data_window, (state_q == S_DISPATCH) && (ctx_q.state == CONN_OPEN) |-> (32'(seq_off(
                             ctx_q.win[WIN_DATA].next, ctx_q.win[WIN_DATA].una)) <= DATA_WIN), clk_i, rst_ni)
  `HRM_ASSERT(a_req_window, (state_q == S_DISPATCH) && (ctx_q.state == CONN_OPEN) |-> (32'(seq_off(
                            ctx_q.win[WIN_REQ].next, ctx_q.win[WIN_REQ].una)) <= REQ_WIN), clk_i, rst_ni)
  `HRM_ASSERT(a_count_walk_tail,
              (walk_q == W_STEP) && count_mode_q && (cur_q == tail_q) |-> (remain_q == seq_t'(1)),
              clk_i, rst_ni)
  `HRM_ASSERT(a_count_walk_left, (walk_q == W_STEP) && count_mode_q |-> (remain_q != '0), clk_i,
              rst_ni)
  `HRM_ASSERT(a_send_ref_first, $rose(retx_valid_o) |-> !ref_valid_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rtt_halves,
              (state_q == S_ACK_FIN2) |-> (rtt_q == (job_q.arrival - ack_hdr.echo_t1[31:0])),
              clk_i, rst_ni)

endmodule
