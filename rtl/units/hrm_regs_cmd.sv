// =============================================================================
// hrm_regs_cmd.sv : connection commands of the register block
// =============================================================================

`include "hrm_assert.svh"

module hrm_regs_cmd
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN),
    localparam int unsigned ARG_NUM   = (32'(REG_CMD_ARG11) - 32'(REG_CMD_ARG0)) / 4 + 1,
    localparam int unsigned QUERY_NUM = (32'(REG_QUERY4) - 32'(REG_QUERY0)) / 4 + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,

    // Arguments and the write of REG_CMD
    input logic                     init_busy_i,
    input logic [ARG_NUM-1:0][31:0] args_i,
    input logic                     write_i,
    input logic [        1:0]       opcode_i,

    // REG_CMD_STATUS and the query words
    output logic                            busy_o,
    output logic                            done_o,
    output logic                            error_o,
    output logic      [          3:0]       code_o,
    output conn_cmd_e                       op_o,
    output logic      [QUERY_NUM-1:0][31:0] query_o,
    output logic                            finish_o,

    // Refusals at the write, and of a setup for the state it found
    output logic     write_evt_valid_o,
    output err_evt_t write_evt_o,
    output logic     state_evt_valid_o,
    output err_evt_t state_evt_o,

    // tx_ctx client
    output logic    tctx_req_valid_o,
    input  logic    tctx_req_ready_i,
    output ctx_op_e tctx_req_op_o,
    output conn_t   tctx_req_conn_o,
    output tx_ctx_t tctx_req_wdata_o,
    input  logic    tctx_rsp_valid_i,
    input  tx_ctx_t tctx_rsp_data_i,
    output logic    tctx_wr_valid_o,
    output conn_t   tctx_wr_conn_o,
    output tx_ctx_t tctx_wr_data_o,

    // rx_ctx client
    output logic                   rctx_req_valid_o,
    input  logic                   rctx_req_ready_i,
    output ctx_op_e                rctx_req_op_o,
    output conn_t                  rctx_req_conn_o,
    output logic    [RX_CTX_W-1:0] rctx_req_wdata_o,
    input  logic                   rctx_rsp_valid_i,
    input  logic    [RX_CTX_W-1:0] rctx_rsp_data_i,
    output logic                   rctx_wr_valid_o,
    output conn_t                  rctx_wr_conn_o,
    output logic    [RX_CTX_W-1:0] rctx_wr_data_o,

    // Setup of the scheduler's parameters and the rate-update state
    output logic        sched_setup_valid_o,
    input  logic        sched_setup_ready_i,
    output rue_result_t sched_setup_o,
    output logic        rue_setup_valid_o,
    input  logic        rue_setup_ready_i,
    output rue_result_t rue_setup_o,

    // Teardown through the acknowledgment processor's list walker
    output logic  td_valid_o,
    input  logic  td_ready_i,
    output conn_t td_conn_o,
    input  logic  td_done_i,

    // Commands on their way to the wire, for the teardown fence
    input logic [7:0] send_queued_i,
    input logic       send_take_i,
    input logic       send_sent_i,

    // Control packets on their way to the wire, per formatter port
    input logic [1:0] ctrl_built_i,
    input logic [1:0] ctrl_waiting_i,
    input logic [1:0] ctrl_sent_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RX_BITMAP_W = REQ_WIN + 3 * DATA_WIN;
  localparam int unsigned FENCE_W = 12;
  localparam int unsigned CTRL_W = 5;

  // Query word layout
  localparam int unsigned Q0_TX_STATE_LSB = 0;
  localparam int unsigned Q0_RX_STATE_LSB = 2;
  localparam int unsigned Q0_ORDERED = 4;
  localparam int unsigned Q0_RX_IDLE = 5;
  localparam int unsigned Q0_TX_IDLE = 6;
  localparam int unsigned Q0_SCHED_LSB = 8;
  localparam int unsigned Q0_TX_GEN_LSB = 16;
  localparam int unsigned Q0_RX_GEN_LSB = 24;
  localparam int unsigned EVT_INFO_OP_LSB = 0;
  localparam int unsigned EVT_INFO_CODE_LSB = 2;

  // Refusal reasons
  localparam logic [3:0] CERR_NONE = 4'd0;
  localparam logic [3:0] CERR_INIT = 4'd1;
  localparam logic [3:0] CERR_BUSY = 4'd2;
  localparam logic [3:0] CERR_STATE = 4'd3;
  localparam logic [3:0] CERR_ARG = 4'd4;

  typedef enum logic [3:0] {
    CS_IDLE        = 4'd0,
    CS_SETUP_LOCK  = 4'd1,
    CS_SETUP_WRITE = 4'd2,
    CS_SETUP_PARAM = 4'd3,
    CS_TD_SEND     = 4'd4,
    CS_TD_WAIT     = 4'd5,
    CS_TD_LOCK     = 4'd6,
    CS_TD_WRITE    = 4'd7,
    CS_QUERY       = 4'd8,
    CS_TD_FENCE    = 4'd9,
    CS_TD_PEEK     = 4'd10,
    CS_TD_DECIDE   = 4'd11
  } cmd_state_e;

  // ===========================================================================
  // State
  // ===========================================================================

  cmd_state_e                          cmd_state_q;
  logic                                cmd_done_q;
  logic                                cmd_error_q;
  logic        [            3:0]       cmd_code_q;
  conn_cmd_e                           cmd_op_q;
  logic        [  QUERY_NUM-1:0][31:0] query_q;
  logic                                cmd_finish;
  logic                                cmd_evt_valid;
  err_evt_t                            cmd_evt;
  logic                                state_evt_valid;
  err_evt_t                            state_evt;

  conn_setup_t                         arg_setup;
  conn_setup_t                         setup;
  logic        [            1:0]       cmd_opcode;
  logic                                arg_bad;
  logic        [            3:0]       cmd_reject;
  logic                                cmd_start;
  logic                                tx_pend_q;
  logic                                rx_pend_q;
  logic                                tx_rsp_pend_q;
  logic                                rx_rsp_pend_q;
  logic                                rsp_wait;
  logic                                sched_pend_q;
  logic                                rue_pend_q;
  logic                                param_done;
  logic                                td_pend_q;
  logic        [    FENCE_W-1:0]       fmt_pend_q;
  logic        [    FENCE_W-1:0]       fence_q;
  logic        [            1:0][CTRL_W-1:0] ctrl_pend_q;
  logic        [            1:0][CTRL_W-1:0] ctrl_fence_q;
  logic                                fence_clear;
  tx_ctx_t                             tx_lock_q;
  rx_ctx_t                             rx_lock_q;
  logic        [RX_BITMAP_W-1:0]       rx_bitmap_q;
  logic                                setup_ok;
  tx_ctx_t                             tx_setup;
  rx_ctx_t                             rx_setup;
  rue_result_t                         param_setup;
  logic        [           21:0]       setup_win;
  logic        [           21:0]       setup_cwnd_q;
  rx_ctx_t                             rx_rsp;
  rx_ctx_t                             rx_closed;
  rx_ctx_t                             rx_bumped;
  logic                                td_closed;
  logic                                tx_rsp_idle;
  logic                                rx_rsp_idle;

  // Argument words
  always_comb begin
    arg_setup              = '0;
    arg_setup.conn         = args_i[0][CONN_W-1:0];
    arg_setup.gen          = args_i[0][23:16];
    arg_setup.ordered      = args_i[0][24];
    arg_setup.unsync       = args_i[0][25];
    arg_setup.remote_cid   = args_i[1];
    arg_setup.flow_label   = args_i[2][FLOW_LABEL_W-1:0];
    arg_setup.weight       = args_i[2][27:24];
    arg_setup.data_win     = args_i[3][DWIN_W-1:0];
    arg_setup.req_win      = args_i[3][16+:RWIN_W];
    arg_setup.tx_rsn       = args_i[4][SEQ_W-1:0];
    arg_setup.tx_req_psn   = args_i[5][SEQ_W-1:0];
    arg_setup.tx_data_psn  = args_i[6][SEQ_W-1:0];
    arg_setup.rx_rsn       = args_i[7][SEQ_W-1:0];
    arg_setup.rx_req_psn   = args_i[8][SEQ_W-1:0];
    arg_setup.rx_data_psn  = args_i[9][SEQ_W-1:0];
    arg_setup.tx_pdata_psn = args_i[10][SEQ_W-1:0];
    arg_setup.rx_pdata_psn = args_i[11][SEQ_W-1:0];
  end

  // Initial contexts
  always_comb begin
    tx_setup                     = '0;
    tx_setup.state               = CONN_OPEN;
    tx_setup.gen                 = setup.gen;
    tx_setup.ordered             = setup.ordered;
    tx_setup.remote_cid          = setup.remote_cid;
    tx_setup.flow_label          = setup.flow_label;
    tx_setup.weight              = setup.weight;
    tx_setup.req_win             = setup.req_win;
    tx_setup.data_win            = setup.data_win;
    tx_setup.next_rsn            = setup.tx_rsn;
    tx_setup.win[WIN_REQ].next   = setup.tx_req_psn;
    tx_setup.win[WIN_REQ].una    = setup.tx_req_psn;
    tx_setup.win[WIN_DATA].next  = setup.tx_data_psn;
    tx_setup.win[WIN_DATA].una   = setup.tx_data_psn;
    tx_setup.win[WIN_PDATA].next = setup.tx_pdata_psn;
    tx_setup.win[WIN_PDATA].una  = setup.tx_pdata_psn;
    tx_setup.sched               = tx_lock_q.sched;
    tx_setup.rs_ring             = tx_lock_q.rs_ring;
    tx_setup.oldest_unacked_rsn  = setup.tx_rsn;

    rx_setup                     = '0;
    rx_setup.state               = setup.unsync ? CONN_UNSYNC : CONN_OPEN;
    rx_setup.gen                 = setup.gen;
    rx_setup.ordered             = setup.ordered;
    rx_setup.remote_cid          = setup.remote_cid;
    rx_setup.req_win             = setup.req_win;
    rx_setup.data_win            = setup.data_win;
    rx_setup.data_base           = setup.rx_data_psn;
    rx_setup.req_base            = setup.rx_req_psn;
    rx_setup.pdata_base          = setup.rx_pdata_psn;
    rx_setup.exp_rsn             = setup.rx_rsn;
    rx_setup.ans_v               = 1'b1;
    rx_setup.ans_next            = setup.rx_rsn;
    rx_setup.echo_psn            = setup.rx_data_psn - 1'b1;
    rx_setup.echo_win            = WIN_DATA;

    param_setup                  = '0;
    param_setup.conn             = setup.conn;
    param_setup.cwnd             = setup_cwnd_q;
    param_setup.flow_label       = setup.flow_label;

    rx_rsp                       = rx_ctx_t'(rctx_rsp_data_i[RX_CTX_W-1-:$bits(rx_ctx_t)]);
    rx_closed                    = rx_lock_q;
    rx_closed.state              = CONN_CLOSED;
    rx_closed.gen                = rx_lock_q.gen + 1'b1;
    rx_closed.rnr_block          = 1'b0;
    rx_bumped                    = rx_lock_q;
    rx_bumped.gen                = rx_lock_q.gen + 1'b1;
    rx_bumped.rnr_block          = 1'b0;
  end

  // Idle flags of a query
  assign tx_rsp_idle = !(tctx_rsp_data_i.push_q.valid || tctx_rsp_data_i.pull_q.valid ||
                         tctx_rsp_data_i.pdata_q.valid || tctx_rsp_data_i.win[WIN_REQ].out.valid ||
                         tctx_rsp_data_i.win[WIN_DATA].out.valid ||
                         tctx_rsp_data_i.win[WIN_PDATA].out.valid);
  assign rx_rsp_idle = (rctx_rsp_data_i[RX_BITMAP_W-1:0] == '0) && !rx_rsp.rnr_block;

  // Acceptance checks, the windows for a setup only
  assign cmd_opcode = opcode_i;

  always_comb begin
    arg_bad = (32'(arg_setup.conn) >= NUM_CONN) || (cmd_opcode > 2'(CMD_QUERY));
    if (cmd_opcode == 2'(CMD_SETUP)) begin
      if ((arg_setup.data_win == '0) || (32'(arg_setup.data_win) > DATA_WIN)) arg_bad = 1'b1;
      if ((arg_setup.req_win == '0) || (32'(arg_setup.req_win) > REQ_WIN)) arg_bad = 1'b1;
    end
  end

  always_comb begin
    cmd_reject = CERR_NONE;
    if (init_busy_i) cmd_reject = CERR_INIT;
    else if (cmd_state_q != CS_IDLE) cmd_reject = CERR_BUSY;
    else if (arg_bad) cmd_reject = CERR_ARG;
  end

  assign cmd_start       = write_i && (cmd_reject == CERR_NONE);
  assign cmd_evt_valid   = write_i && (cmd_reject != CERR_NONE);

  // A setup goes ahead only when both sides were closed
  assign setup_ok        = (tx_lock_q.state == CONN_CLOSED) && (rx_lock_q.state == CONN_CLOSED);
  assign td_closed       = setup_ok;
  assign state_evt_valid = (cmd_state_q == CS_SETUP_WRITE) && !setup_ok;

  always_comb begin
    cmd_evt                              = '0;
    cmd_evt.kind                         = EVT_CMD_ERR;
    cmd_evt.conn                         = arg_setup.conn;
    cmd_evt.info[EVT_INFO_OP_LSB+:2]     = cmd_opcode;
    cmd_evt.info[EVT_INFO_CODE_LSB+:4]   = cmd_reject;

    state_evt                            = '0;
    state_evt.kind                       = EVT_CMD_ERR;
    state_evt.conn                       = setup.conn;
    state_evt.info[EVT_INFO_OP_LSB+:2]   = CMD_SETUP;
    state_evt.info[EVT_INFO_CODE_LSB+:4] = CERR_STATE;
  end

  // Store responses still owed, counting those arriving now
  assign rsp_wait   = (tx_rsp_pend_q && !tctx_rsp_valid_i) || (rx_rsp_pend_q && !rctx_rsp_valid_i);
  assign param_done = (!sched_pend_q || sched_setup_ready_i) && (!rue_pend_q || rue_setup_ready_i);

  // Sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_state_q   <= CS_IDLE;
      cmd_done_q    <= 1'b0;
      cmd_error_q   <= 1'b0;
      cmd_code_q    <= CERR_NONE;
      cmd_op_q      <= CMD_SETUP;
      tx_pend_q     <= 1'b0;
      rx_pend_q     <= 1'b0;
      tx_rsp_pend_q <= 1'b0;
      rx_rsp_pend_q <= 1'b0;
      sched_pend_q  <= 1'b0;
      rue_pend_q    <= 1'b0;
      td_pend_q     <= 1'b0;
      query_q       <= '0;
    end else begin
      if (tctx_req_valid_o && tctx_req_ready_i) tx_pend_q <= 1'b0;
      if (rctx_req_valid_o && rctx_req_ready_i) rx_pend_q <= 1'b0;
      if (tctx_rsp_valid_i) tx_rsp_pend_q <= 1'b0;
      if (rctx_rsp_valid_i) rx_rsp_pend_q <= 1'b0;
      if (sched_setup_valid_o && sched_setup_ready_i) sched_pend_q <= 1'b0;
      if (rue_setup_valid_o && rue_setup_ready_i) rue_pend_q <= 1'b0;
      if (td_valid_o && td_ready_i) td_pend_q <= 1'b0;

      case (cmd_state_q)
        CS_IDLE: begin
          if (cmd_start) begin
            cmd_op_q    <= conn_cmd_e'(cmd_opcode);
            cmd_done_q  <= 1'b0;
            cmd_error_q <= 1'b0;
            cmd_code_q  <= CERR_NONE;
            case (conn_cmd_e'(cmd_opcode))
              CMD_SETUP: begin
                cmd_state_q   <= CS_SETUP_LOCK;
                tx_pend_q     <= 1'b1;
                rx_pend_q     <= 1'b1;
                tx_rsp_pend_q <= 1'b1;
                rx_rsp_pend_q <= 1'b1;
              end
              CMD_TEARDOWN: begin
                cmd_state_q   <= CS_TD_PEEK;
                tx_pend_q     <= 1'b1;
                rx_pend_q     <= 1'b1;
                tx_rsp_pend_q <= 1'b1;
                rx_rsp_pend_q <= 1'b1;
              end
              default: begin
                cmd_state_q   <= CS_QUERY;
                tx_pend_q     <= 1'b1;
                rx_pend_q     <= 1'b1;
                tx_rsp_pend_q <= 1'b1;
                rx_rsp_pend_q <= 1'b1;
              end
            endcase
          end
        end

        // Both sides stay locked until the decision is written back. The
        // scheduler's state survives setup, so a connection still on the
        // ring or in a pacer slot is not woken a second time.
        CS_SETUP_LOCK: begin
          if (!rsp_wait) cmd_state_q <= CS_SETUP_WRITE;
        end

        CS_SETUP_WRITE: begin
          if (setup_ok) begin
            cmd_state_q  <= CS_SETUP_PARAM;
            sched_pend_q <= 1'b1;
            rue_pend_q   <= 1'b1;
          end else begin
            cmd_state_q <= CS_IDLE;
            cmd_done_q  <= 1'b1;
            cmd_error_q <= 1'b1;
            cmd_code_q  <= CERR_STATE;
          end
        end

        CS_SETUP_PARAM: begin
          if (param_done) begin
            cmd_state_q <= CS_IDLE;
            cmd_done_q  <= 1'b1;
          end
        end

        // A connection closed on both sides only moves to the next
        // generation. Any other one is unlocked and walked.
        CS_TD_PEEK: begin
          if (!rsp_wait) cmd_state_q <= CS_TD_DECIDE;
        end

        CS_TD_DECIDE: begin
          if (td_closed) begin
            cmd_state_q <= CS_IDLE;
            cmd_done_q  <= 1'b1;
          end else begin
            cmd_state_q <= CS_TD_SEND;
            td_pend_q   <= 1'b1;
          end
        end

        CS_TD_SEND: begin
          if (td_valid_o && td_ready_i) cmd_state_q <= CS_TD_WAIT;
        end

        // The receive side closes only after the walk has finished
        CS_TD_WAIT: begin
          if (td_done_i) begin
            cmd_state_q   <= CS_TD_LOCK;
            rx_pend_q     <= 1'b1;
            rx_rsp_pend_q <= 1'b1;
          end
        end

        CS_TD_LOCK: begin
          if (rctx_rsp_valid_i) cmd_state_q <= CS_TD_WRITE;
        end

        CS_TD_WRITE: begin
          cmd_state_q <= CS_TD_FENCE;
        end

        CS_TD_FENCE: begin
          if (fence_clear) begin
            cmd_state_q <= CS_IDLE;
            cmd_done_q  <= 1'b1;
          end
        end

        CS_QUERY: begin
          if (tctx_rsp_valid_i) begin
            query_q[0][Q0_TX_STATE_LSB+:2] <= tctx_rsp_data_i.state;
            query_q[0][Q0_ORDERED]         <= tctx_rsp_data_i.ordered;
            query_q[0][Q0_TX_IDLE]         <= tx_rsp_idle;
            query_q[0][Q0_SCHED_LSB+:3]    <= tctx_rsp_data_i.sched;
            query_q[0][Q0_TX_GEN_LSB+:8]   <= tctx_rsp_data_i.gen;
          end
          if (rctx_rsp_valid_i) begin
            query_q[0][Q0_RX_STATE_LSB+:2] <= rx_rsp.state;
            query_q[0][Q0_RX_IDLE]         <= rx_rsp_idle;
            query_q[0][Q0_RX_GEN_LSB+:8]   <= rx_rsp.gen;
            query_q[1]                     <= 32'(rx_rsp.exp_rsn);
            query_q[2]                     <= 32'(rx_rsp.req_base);
            query_q[3]                     <= 32'(rx_rsp.data_base);
            query_q[4]                     <= 32'(rx_rsp.pdata_base);
          end
          if (!rsp_wait) begin
            cmd_state_q <= CS_IDLE;
            cmd_done_q  <= 1'b1;
          end
        end

        default: cmd_state_q <= CS_IDLE;
      endcase

      // A refusal at the write describes the newest command
      if (cmd_evt_valid) begin
        cmd_error_q <= 1'b1;
        cmd_code_q  <= cmd_reject;
      end
    end
  end

  // Teardown fence. Commands reach the wire in the order they entered the
  // scheduler's queues, so the packets ahead of the walk's end are the next
  // fence_q command packets to leave. The teardown finishes only after them,
  // and no packet of the old generation follows its completion.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_pend_q <= '0;
      fence_q    <= '0;
    end else begin
      fmt_pend_q <= fmt_pend_q + FENCE_W'(send_take_i) - FENCE_W'(send_sent_i);
      if ((cmd_state_q == CS_TD_WAIT) && td_done_i) begin
        fence_q <= fmt_pend_q + FENCE_W'(send_queued_i) - FENCE_W'(send_sent_i);
      end else if (send_sent_i && (fence_q != '0)) begin
        fence_q <= fence_q - 1'b1;
      end
    end
  end

  // Control packet fence. A BACK, EACK or NACK built while the receive side
  // still read open, or a full RESYNC built before the send side closed,
  // can still wait in its source's queue or in the formatter. Each port
  // sends in the order it takes, so the count taken when the receive side
  // is written closed is the number of that port's next packets to wait for.
  for (genvar i = 0; i < 2; i++) begin : g_ctrl_fence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctrl_pend_q[i]  <= '0;
        ctrl_fence_q[i] <= '0;
      end else begin
        ctrl_pend_q[i] <= ctrl_pend_q[i] + CTRL_W'(ctrl_built_i[i]) - CTRL_W'(ctrl_sent_i[i]);
        if (cmd_state_q == CS_TD_WRITE) begin
          ctrl_fence_q[i] <= ctrl_pend_q[i] + CTRL_W'(ctrl_built_i[i] || ctrl_waiting_i[i])
                           - CTRL_W'(ctrl_sent_i[i]);
        end else if (ctrl_sent_i[i] && (ctrl_fence_q[i] != '0)) begin
          ctrl_fence_q[i] <= ctrl_fence_q[i] - 1'b1;
        end
      end
    end
  end

  assign fence_clear = (fence_q == '0) && (ctrl_fence_q == '0);

  // The starting window is data_win clamped to the rate-update limits, and
  // it is taken at the start so that a later limit write cannot change a
  // setup that is waiting
  assign setup_win = 22'(arg_setup.data_win) << 10;

  // Arguments are held for the whole command, so software may write the
  // next command's arguments while this one is busy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup        <= '0;
      setup_cwnd_q <= '0;
    end else if (cmd_start) begin
      setup <= arg_setup;
      if (setup_win > cfg_i.cwnd_max) begin
        setup_cwnd_q <= cfg_i.cwnd_max;
      end else if (setup_win < cfg_i.cwnd_min) begin
        setup_cwnd_q <= cfg_i.cwnd_min;
      end else begin
        setup_cwnd_q <= setup_win;
      end
    end
  end

  // Locked contexts, written back unchanged on a refusal
  always_ff @(posedge clk_i) begin
    if (((cmd_state_q == CS_SETUP_LOCK) || (cmd_state_q == CS_TD_PEEK)) && tctx_rsp_valid_i) begin
      tx_lock_q <= tctx_rsp_data_i;
    end
    if (((cmd_state_q == CS_SETUP_LOCK) || (cmd_state_q == CS_TD_PEEK) ||
         (cmd_state_q == CS_TD_LOCK)) && rctx_rsp_valid_i) begin
      rx_lock_q   <= rx_rsp;
      rx_bitmap_q <= rctx_rsp_data_i[RX_BITMAP_W-1:0];
    end
  end

  assign cmd_finish = ((cmd_state_q == CS_SETUP_WRITE) && !setup_ok) ||
                      ((cmd_state_q == CS_TD_DECIDE) && td_closed) ||
                      ((cmd_state_q == CS_SETUP_PARAM) && param_done) ||
                      ((cmd_state_q == CS_TD_FENCE) && fence_clear) ||
                      ((cmd_state_q == CS_QUERY) && !rsp_wait);

  // Store requests
  assign tctx_req_valid_o = tx_pend_q && ((cmd_state_q == CS_SETUP_LOCK) ||
                                          (cmd_state_q == CS_TD_PEEK) ||
                                          (cmd_state_q == CS_QUERY));
  assign tctx_req_op_o = (cmd_state_q == CS_QUERY) ? CTX_READ : CTX_LOCK;
  assign tctx_req_conn_o = setup.conn;
  assign tctx_req_wdata_o = '0;
  assign tctx_wr_valid_o = (cmd_state_q == CS_SETUP_WRITE) || (cmd_state_q == CS_TD_DECIDE);
  assign tctx_wr_conn_o = setup.conn;

  always_comb begin
    tctx_wr_data_o = tx_lock_q;
    if (cmd_state_q == CS_TD_DECIDE) begin
      if (td_closed) tctx_wr_data_o.gen = tx_lock_q.gen + 1'b1;
    end else if (setup_ok) begin
      tctx_wr_data_o = tx_setup;
    end
  end

  assign rctx_req_valid_o = rx_pend_q && ((cmd_state_q == CS_SETUP_LOCK) ||
                                          (cmd_state_q == CS_TD_PEEK) ||
                                          (cmd_state_q == CS_QUERY) ||
                                          (cmd_state_q == CS_TD_LOCK));
  assign rctx_req_op_o = (cmd_state_q == CS_QUERY) ? CTX_READ : CTX_LOCK;
  assign rctx_req_conn_o = setup.conn;
  assign rctx_req_wdata_o = '0;
  assign rctx_wr_valid_o = (cmd_state_q == CS_SETUP_WRITE) || (cmd_state_q == CS_TD_DECIDE) ||
                           (cmd_state_q == CS_TD_WRITE);
  assign rctx_wr_conn_o = setup.conn;

  always_comb begin
    if (cmd_state_q == CS_TD_WRITE) rctx_wr_data_o = {rx_closed, rx_bitmap_q};
    else if (cmd_state_q == CS_TD_DECIDE)
      rctx_wr_data_o = {td_closed ? rx_bumped : rx_lock_q, rx_bitmap_q};
    else if (setup_ok) rctx_wr_data_o = {rx_setup, RX_BITMAP_W'(0)};
    else rctx_wr_data_o = {rx_lock_q, rx_bitmap_q};
  end

  assign sched_setup_valid_o = sched_pend_q && (cmd_state_q == CS_SETUP_PARAM);
  assign sched_setup_o       = param_setup;
  assign rue_setup_valid_o   = rue_pend_q && (cmd_state_q == CS_SETUP_PARAM);
  assign rue_setup_o         = param_setup;
  assign td_valid_o          = td_pend_q && (cmd_state_q == CS_TD_SEND);
  assign td_conn_o           = setup.conn;

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign busy_o              = (cmd_state_q != CS_IDLE);
  assign done_o              = cmd_done_q;
  assign error_o             = cmd_error_q;
  assign code_o              = cmd_code_q;
  assign op_o                = cmd_op_q;
  assign query_o             = query_q;
  assign finish_o            = cmd_finish;
  assign write_evt_valid_o   = cmd_evt_valid;
  assign write_evt_o         = cmd_evt;
  assign state_evt_valid_o   = state_evt_valid;
  assign state_evt_o         = state_evt;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_tctx, tctx_req_valid_o, tctx_req_ready_i, {
                        tctx_req_op_o, tctx_req_conn_o, tctx_req_wdata_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rctx, rctx_req_valid_o, rctx_req_ready_i, {
                        rctx_req_op_o, rctx_req_conn_o, rctx_req_wdata_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_sched, sched_setup_valid_o, sched_setup_ready_i, sched_setup_o, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rue, rue_setup_valid_o, rue_setup_ready_i, rue_setup_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_td, td_valid_o, td_ready_i, td_conn_o, clk_i, rst_ni)
  `HRM_ASSERT(a_no_cmd_in_init, init_busy_i |-> !cmd_start, clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_conn_range, (cmd_state_q != CS_IDLE) |-> (32'(setup.conn) < NUM_CONN), clk_i,
              rst_ni)
  `HRM_ASSERT(
      a_tx_rsp_expected,
      tctx_rsp_valid_i |-> tx_rsp_pend_q && ((cmd_state_q == CS_SETUP_LOCK) || (cmd_state_q == CS_TD_PEEK) || (cmd_state_q == CS_QUERY)),
      clk_i, rst_ni)
  `HRM_ASSERT(
      a_rx_rsp_expected,
      rctx_rsp_valid_i |-> rx_rsp_pend_q && ((cmd_state_q == CS_SETUP_LOCK) || (cmd_state_q == CS_TD_PEEK) || (cmd_state_q == CS_QUERY) || (cmd_state_q == CS_TD_LOCK)),
      clk_i, rst_ni)
  `HRM_ASSERT(a_setup_closed,
              tctx_wr_valid_o && (tctx_wr_data_o.state != tx_lock_q.state) |-> setup_ok, clk_i,
              rst_ni)
  `HRM_ASSERT(
      a_closed_bump_only,
      tctx_wr_valid_o && (cmd_state_q == CS_TD_DECIDE) |-> (tctx_wr_data_o.state == tx_lock_q.state),
      clk_i, rst_ni)
  `HRM_ASSERT(a_setup_windows,
              (cmd_state_q == CS_SETUP_PARAM) |-> (setup.data_win != '0) && (setup.req_win != '0),
              clk_i, rst_ni)
  `HRM_ASSERT(a_td_done_expected, td_done_i |-> (cmd_state_q == CS_TD_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_fence_sent, send_sent_i |-> (fmt_pend_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_ctrl_sent0, ctrl_sent_i[0] |-> (ctrl_pend_q[0] != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_ctrl_sent1, ctrl_sent_i[1] |-> (ctrl_pend_q[1] != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_fence_bound,
              (cmd_state_q == CS_TD_FENCE) |-> (fence_q <= fmt_pend_q + FENCE_W'(send_queued_i)),
              clk_i, rst_ni)

endmodule
