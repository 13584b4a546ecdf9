// =============================================================================
// hrm_regs.sv : AXI4-Lite registers, connection commands and events
// =============================================================================

`include "hrm_assert.svh"

module hrm_regs
  import hrm_pkg::*;
#(
    parameter  int unsigned NUM_CONN  = 1024,
    parameter  int unsigned POOL      = 1024,
    parameter  int unsigned DATA_WIN  = 128,
    parameter  int unsigned REQ_WIN   = 32,
    parameter  int unsigned DATA_W    = 256,
    parameter  int unsigned MTU       = 9216,
    parameter  int unsigned STAT_SRCS = 8,
    parameter  int unsigned ERR_SRCS  = 5,
    localparam int unsigned RX_CTX_W  = rx_word_bits(REQ_WIN, DATA_WIN)
) (
    input logic clk_i,
    input logic rst_ni,

    // AXI4-Lite slave
    input  logic        s_axil_awvalid_i,
    output logic        s_axil_awready_o,
    input  logic [15:0] s_axil_awaddr_i,
    input  logic        s_axil_wvalid_i,
    output logic        s_axil_wready_o,
    input  logic [31:0] s_axil_wdata_i,
    input  logic [ 3:0] s_axil_wstrb_i,
    output logic        s_axil_bvalid_o,
    input  logic        s_axil_bready_i,
    output logic [ 1:0] s_axil_bresp_o,
    input  logic        s_axil_arvalid_i,
    output logic        s_axil_arready_o,
    input  logic [15:0] s_axil_araddr_i,
    output logic        s_axil_rvalid_o,
    input  logic        s_axil_rready_i,
    output logic [31:0] s_axil_rdata_o,
    output logic [ 1:0] s_axil_rresp_o,
    output logic        irq_o,

    output cfg_t cfg_o,

    // Initialization of the stores and the free list
    input logic            tx_init_done_i,
    input logic            rx_init_done_i,
    input logic            tmr_init_done_i,
    input logic            rue_init_done_i,
    input logic [DESC_W:0] free_count_i,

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

    // Error events and statistics
    input logic     [ ERR_SRCS-1:0]             err_valid_i,
    input err_evt_t [ ERR_SRCS-1:0]             err_i,
    input logic     [STAT_SRCS-1:0][ST_NUM-1:0] stat_inc_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned RX_BITMAP_W = REQ_WIN + 3 * DATA_WIN;
  localparam int unsigned EVT_DEPTH = 64;
  localparam int unsigned EVT_CNT_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned SRC_DEPTH = 2;
  localparam int unsigned EVT_SRCS = ERR_SRCS + 2;
  localparam int unsigned INC_W = $clog2(STAT_SRCS + 1);
  localparam int unsigned FENCE_W = 12;
  localparam int unsigned ARG_NUM = 12;
  localparam int unsigned QUERY_NUM = 5;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Build defaults
  localparam logic [DESC_W:0] RESERVE_DEFAULT =
      (CFG_DEFAULT.tgt_reserve != '0) ? CFG_DEFAULT.tgt_reserve : (DESC_W + 1)'(POOL / 8);
  localparam logic [DESC_W:0] PULL_CAP_DEFAULT =
      (CFG_DEFAULT.pull_cap != '0) ? CFG_DEFAULT.pull_cap : (DESC_W + 1)'(POOL / 2);

  localparam logic [1:0] DATA_W_CODE = (DATA_W >= 1024) ? 2'd2 : (DATA_W >= 512) ? 2'd1 : 2'd0;
  localparam logic [31:0] BUILD_VALUE = {
    14'(MTU),
    DATA_W_CODE,
    4'($clog2(REQ_WIN)),
    4'($clog2(DATA_WIN)),
    4'($clog2(POOL)),
    4'($clog2(NUM_CONN))
  };

  // Register word layouts
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_TX_DONE = 1;
  localparam int unsigned STATUS_RX_DONE = 2;
  localparam int unsigned STATUS_TMR_DONE = 3;
  localparam int unsigned STATUS_RUE_DONE = 4;
  localparam int unsigned STATUS_FREE_LSB = 16;
  localparam int unsigned IRQ_EVT = 0;
  localparam int unsigned IRQ_OVERFLOW = 1;
  localparam int unsigned IRQ_CMD = 2;
  localparam int unsigned IRQ_W = 3;
  localparam int unsigned CST_BUSY = 0;
  localparam int unsigned CST_DONE = 1;
  localparam int unsigned CST_ERROR = 2;
  localparam int unsigned CST_CODE_LSB = 4;
  localparam int unsigned CST_OP_LSB = 8;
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
  localparam int unsigned EVT_OVERFLOW_BIT = 31;

  // Command error codes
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
  // Register storage
  // ===========================================================================

  cfg_t                              cfg_q;
  logic       [           IRQ_W-1:0] irq_status;
  logic       [           IRQ_W-1:0] irq_enable_q;
  logic                              irq_q;
  logic       [                31:0] arg_q        [  ARG_NUM];
  logic       [                31:0] query_q      [QUERY_NUM];
  cmd_state_e                        cmd_state_q;
  logic                              cmd_done_q;
  logic                              cmd_error_q;
  logic       [                 3:0] cmd_code_q;
  conn_cmd_e                         cmd_op_q;

  logic                              init_busy;

  // Sticky interrupt causes
  logic       [IRQ_W-1:IRQ_OVERFLOW] irq_sticky_q;

  always_comb begin
    cfg_o     = cfg_q;
    init_busy = !(tx_init_done_i && rx_init_done_i && tmr_init_done_i && rue_init_done_i);
  end

  // ===========================================================================
  // AXI4-Lite write channel
  // ===========================================================================

  logic        aw_held_q;
  logic [15:0] aw_addr_q;
  logic        w_held_q;
  logic [31:0] w_data_q;
  logic [ 3:0] w_strb_q;
  logic        b_valid_q;
  logic [ 1:0] b_resp_q;
  logic        wr_fire;
  logic [31:0] wr_mask;
  logic [31:0] wr_old;
  logic [31:0] wr_word;
  logic        wr_mapped;

  // No transfer is taken while the block is in reset
  logic        running_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign s_axil_awready_o = running_q && !aw_held_q && !b_valid_q;
  assign s_axil_wready_o  = running_q && !w_held_q && !b_valid_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;
  assign wr_fire          = aw_held_q && w_held_q && !b_valid_q;

  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign wr_mask[8*b+:8] = {8{w_strb_q[b]}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) aw_held_q <= 1'b1;
      if (s_axil_wvalid_i && s_axil_wready_o) w_held_q <= 1'b1;
      if (wr_fire) begin
        aw_held_q <= 1'b0;
        w_held_q  <= 1'b0;
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_axil_awvalid_i && s_axil_awready_o) aw_addr_q <= s_axil_awaddr_i;
    if (s_axil_wvalid_i && s_axil_wready_o) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  // ===========================================================================
  // Register images
  // ===========================================================================

  function automatic logic cfg_mapped(logic [15:0] addr);
    case (addr)
      REG_CTRL, REG_TIMER, REG_ACK_THR, REG_ACK_DELAY, REG_OOS_IVL, REG_NACK_IVL, REG_RNR_MIN,
      REG_RTO_MIN, REG_RTO_MAX, REG_TLP, REG_REORDER, REG_TXN_TIMEOUT, REG_TGT_TIMEOUT,
      REG_RETRY_LIMIT, REG_RESERVE, REG_PULL_CAP, REG_RUE_FABRIC, REG_RUE_HOST, REG_RUE_AI,
      REG_RUE_BETA, REG_RUE_MD_MAX, REG_RUE_CWND_MIN, REG_RUE_CWND_MAX, REG_RUE_REPATH:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Configuration word at an address
  function automatic logic [31:0] cfg_word(logic [15:0] addr);
    logic [31:0] word;
    word = '0;
    case (addr)
      REG_CTRL:         word[CTRL_ENABLE] = cfg_q.enable;
      REG_TIMER:        word[4:0] = cfg_q.tick_shift;
      REG_ACK_THR:      word[7:0] = cfg_q.ack_count_thr;
      REG_ACK_DELAY:    word = cfg_q.ack_delay_ns;
      REG_OOS_IVL:      word = cfg_q.oos_interval_ns;
      REG_NACK_IVL:     word = cfg_q.nack_interval_ns;
      REG_RNR_MIN:      word = cfg_q.rnr_min_ns;
      REG_RTO_MIN:      word = cfg_q.rto_min_ns;
      REG_RTO_MAX:      word = cfg_q.rto_max_ns;
      REG_TLP:          word = cfg_q.tlp_ns;
      REG_REORDER:      word = cfg_q.reorder_ns;
      REG_TXN_TIMEOUT:  word = cfg_q.txn_timeout_ns;
      REG_TGT_TIMEOUT:  word = cfg_q.tgt_timeout_ns;
      REG_RETRY_LIMIT:  word[7:0] = cfg_q.retry_limit;
      REG_RESERVE:      word[DESC_W:0] = cfg_q.tgt_reserve;
      REG_PULL_CAP:     word[DESC_W:0] = cfg_q.pull_cap;
      REG_RUE_FABRIC:   word = cfg_q.fabric_target_ns;
      REG_RUE_HOST:     word = cfg_q.host_target_ns;
      REG_RUE_AI:       word[15:0] = cfg_q.ai_step;
      REG_RUE_BETA:     word[15:0] = cfg_q.md_beta;
      REG_RUE_MD_MAX:   word[15:0] = cfg_q.md_max;
      REG_RUE_CWND_MIN: word[21:0] = cfg_q.cwnd_min;
      REG_RUE_CWND_MAX: word[21:0] = cfg_q.cwnd_max;
      REG_RUE_REPATH:   word[7:0] = cfg_q.repath_rounds;
      default:          word = '0;
    endcase
    return word;
  endfunction

  function automatic cfg_t cfg_update(cfg_t c, logic [15:0] addr, logic [31:0] word);
    cfg_t n;
    n = c;
    case (addr)
      REG_CTRL:         n.enable = word[CTRL_ENABLE];
      REG_TIMER:        n.tick_shift = word[4:0];
      REG_ACK_THR:      n.ack_count_thr = word[7:0];
      REG_ACK_DELAY:    n.ack_delay_ns = word;
      REG_OOS_IVL:      n.oos_interval_ns = word;
      REG_NACK_IVL:     n.nack_interval_ns = word;
      REG_RNR_MIN:      n.rnr_min_ns = word;
      REG_RTO_MIN:      n.rto_min_ns = word;
      REG_RTO_MAX:      n.rto_max_ns = word;
      REG_TLP:          n.tlp_ns = word;
      REG_REORDER:      n.reorder_ns = word;
      REG_TXN_TIMEOUT:  n.txn_timeout_ns = word;
      REG_TGT_TIMEOUT:  n.tgt_timeout_ns = word;
      REG_RETRY_LIMIT:  n.retry_limit = word[7:0];
      REG_RESERVE:      n.tgt_reserve = (word[DESC_W:0] == '0) ? RESERVE_DEFAULT : word[DESC_W:0];
      REG_PULL_CAP:     n.pull_cap = (word[DESC_W:0] == '0) ? PULL_CAP_DEFAULT : word[DESC_W:0];
      REG_RUE_FABRIC:   n.fabric_target_ns = word;
      REG_RUE_HOST:     n.host_target_ns = word;
      REG_RUE_AI:       n.ai_step = word[15:0];
      REG_RUE_BETA:     n.md_beta = word[15:0];
      REG_RUE_MD_MAX:   n.md_max = word[15:0];
      REG_RUE_CWND_MIN: n.cwnd_min = word[21:0];
      REG_RUE_CWND_MAX: n.cwnd_max = word[21:0];
      REG_RUE_REPATH:   n.repath_rounds = word[7:0];
      default:          n = c;
    endcase
    return n;
  endfunction

  // Index of an argument register, or ARG_NUM for any other address
  function automatic int unsigned arg_index(logic [15:0] addr);
    if ((addr >= REG_CMD_ARG0) && (addr <= REG_CMD_ARG11)) begin
      logic [15:0] offset;
      offset = addr - REG_CMD_ARG0;
      return int'(32'(offset) >> 2);
    end
    return ARG_NUM;
  endfunction

  // ===========================================================================
  // Write decode
  // ===========================================================================

  logic        cfg_hit;
  logic [31:0] cfg_old;
  logic        cmd_write;
  logic        irq_clear_write;
  logic        irq_enable_write;
  logic [15:0] wr_addr;

  assign wr_addr = {aw_addr_q[15:2], 2'b00};
  assign cfg_hit = cfg_mapped(wr_addr);
  assign cfg_old = cfg_word(wr_addr);

  always_comb begin
    wr_old = '0;
    if (cfg_hit) wr_old = cfg_old;
    else if (wr_addr == REG_IRQ_ENABLE) wr_old = 32'(irq_enable_q);
    else if (arg_index(wr_addr) < ARG_NUM) wr_old = arg_q[arg_index(wr_addr)];
  end

  assign wr_word = (wr_old & ~wr_mask) | (w_data_q & wr_mask);

  // Read-only registers accept a write and ignore it
  always_comb begin
    wr_mapped = cfg_hit || (arg_index(wr_addr) < ARG_NUM);
    case (wr_addr)
      REG_ID, REG_BUILD, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_CMD, REG_CMD_STATUS,
      REG_QUERY0, REG_QUERY1, REG_QUERY2, REG_QUERY3, REG_QUERY4, REG_EVT_COUNT, REG_EVT_DATA:
      wr_mapped = 1'b1;
      default: ;
    endcase
    if ((wr_addr >= REG_STAT_BASE) && (wr_addr < REG_STAT_BASE + 16'(8 * ST_NUM))) begin
      wr_mapped = 1'b1;
    end
  end

  assign cmd_write        = wr_fire && (wr_addr == REG_CMD) && w_strb_q[0];
  assign irq_clear_write  = wr_fire && (wr_addr == REG_IRQ_STATUS);
  assign irq_enable_write = wr_fire && (wr_addr == REG_IRQ_ENABLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q             <= CFG_DEFAULT;
      cfg_q.tgt_reserve <= RESERVE_DEFAULT;
      cfg_q.pull_cap    <= PULL_CAP_DEFAULT;
      irq_enable_q      <= '0;
    end else if (wr_fire) begin
      if (cfg_hit) cfg_q <= cfg_update(cfg_q, wr_addr, wr_word);
      if (irq_enable_write) irq_enable_q <= wr_word[IRQ_W-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < ARG_NUM; i++) arg_q[i] <= '0;
    end else if (wr_fire && (arg_index(wr_addr) < ARG_NUM)) begin
      arg_q[arg_index(wr_addr)] <= wr_word;
    end
  end

  // ===========================================================================
  // Error-event queue
  // ===========================================================================

  logic     [ EVT_SRCS-1:0]                          src_valid;
  err_evt_t [ EVT_SRCS-1:0]                          src_evt;
  logic     [ EVT_SRCS-1:0]                          src_ready;
  logic     [ EVT_SRCS-1:0]                          src_take;
  logic     [ EVT_SRCS-1:0]                          src_out_valid;
  err_evt_t [ EVT_SRCS-1:0]                          src_out;
  logic     [ EVT_SRCS-1:0]                          src_grant;
  logic     [ EVT_SRCS-1:0]                          src_dropped;
  logic     [ EVT_SRCS-1:0][$clog2(SRC_DEPTH+1)-1:0] src_count;
  logic                                              cmd_evt_valid;
  err_evt_t                                          cmd_evt;
  logic                                              state_evt_valid;
  err_evt_t                                          state_evt;
  logic                                              evt_in_valid;
  logic                                              evt_in_ready;
  err_evt_t                                          evt_in;
  logic                                              evt_out_valid;
  logic                                              evt_pop;
  err_evt_t                                          evt_out;
  logic     [EVT_CNT_W-1:0]                          evt_count;
  logic     [EVT_CNT_W-1:0]                          evt_held_q;
  logic     [EVT_CNT_W-1:0]                          evt_taken;
  logic     [EVT_CNT_W-1:0]                          evt_staged;
  logic                                              evt_overflow;

  // Refusals at the write and wrong-state refusals of a running setup
  // have sources of their own, since both can happen in one cycle
  assign src_valid = {state_evt_valid, cmd_evt_valid, err_valid_i};
  assign src_evt   = {state_evt, cmd_evt, err_i};

  // Events still staged count against the queue, so an event that finds
  // the queue full is dropped at once and never enters it later
  always_comb begin
    evt_taken = '0;
    for (int s = 0; s < EVT_SRCS; s++) begin
      src_take[s] = src_valid[s] && src_ready[s] &&
          (evt_held_q + evt_taken < EVT_CNT_W'(EVT_DEPTH));
      evt_taken = evt_taken + EVT_CNT_W'(src_take[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_held_q <= '0;
    end else begin
      evt_held_q <= evt_held_q + evt_taken - EVT_CNT_W'(evt_pop);
    end
  end

  for (genvar s = 0; s < EVT_SRCS; s++) begin : g_src
    hrm_fifo #(
        .DEPTH(SRC_DEPTH),
        .WIDTH($bits(err_evt_t))
    ) u_src (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (src_take[s]),
        .in_ready_o (src_ready[s]),
        .in_data_i  (src_evt[s]),
        .out_valid_o(src_out_valid[s]),
        .out_ready_i(src_grant[s] && evt_in_ready),
        .out_data_o (src_out[s]),
        .count_o    (src_count[s])
    );
    assign src_dropped[s] = src_valid[s] && !src_take[s];
    `HRM_ASSERT(a_src_count, src_count[s] <= ($clog2(SRC_DEPTH + 1))'(SRC_DEPTH), clk_i, rst_ni)
  end

  hrm_rr_arb #(
      .N(EVT_SRCS)
  ) u_evt_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (src_out_valid),
      .advance_i(evt_in_ready),
      .grant_o  (src_grant)
  );

  always_comb begin
    evt_in = '0;
    for (int s = 0; s < EVT_SRCS; s++) begin
      if (src_grant[s]) evt_in = src_out[s];
    end
  end

  always_comb begin
    evt_staged = evt_count;
    for (int s = 0; s < EVT_SRCS; s++) evt_staged = evt_staged + EVT_CNT_W'(src_count[s]);
  end

  assign evt_in_valid = |src_out_valid;
  assign evt_overflow = |src_dropped;

  hrm_fifo #(
      .DEPTH(EVT_DEPTH),
      .WIDTH($bits(err_evt_t))
  ) u_evt (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (evt_in_valid),
      .in_ready_o (evt_in_ready),
      .in_data_i  (evt_in),
      .out_valid_o(evt_out_valid),
      .out_ready_i(evt_pop),
      .out_data_o (evt_out),
      .count_o    (evt_count)
  );

  // ===========================================================================
  // Interrupt
  // ===========================================================================

  logic cmd_finish;

  // The event bit follows the queue level, the others are sticky
  always_comb begin
    irq_status                       = '0;
    irq_status[IRQ_EVT]              = evt_out_valid;
    irq_status[IRQ_W-1:IRQ_OVERFLOW] = irq_sticky_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_sticky_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      for (int i = IRQ_OVERFLOW; i < IRQ_W; i++) begin
        if (irq_clear_write && w_strb_q[0] && w_data_q[i]) irq_sticky_q[i] <= 1'b0;
      end
      if (evt_overflow) irq_sticky_q[IRQ_OVERFLOW] <= 1'b1;
      if (cmd_finish || cmd_evt_valid || state_evt_valid) irq_sticky_q[IRQ_CMD] <= 1'b1;
      irq_q <= |(irq_status & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  logic [ST_NUM-1:0][INC_W-1:0] stat_add_q;
  logic [ST_NUM-1:0][     31:0] stat_lo_q;
  logic [ST_NUM-1:0][     31:0] stat_hi_q;
  logic [ST_NUM-1:0]            stat_carry_q;
  logic [      31:0]            stat_latch_hi_q;
  logic                         stat_latch_carry_q;
  logic [      31:0]            stat_latch_q;

  // Count, then add to the low word, then carry into the high word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_add_q   <= '0;
      stat_lo_q    <= '0;
      stat_hi_q    <= '0;
      stat_carry_q <= '0;
    end else begin
      for (int i = 0; i < ST_NUM; i++) begin
        logic [INC_W-1:0] count;
        logic [32:0] sum;
        count = '0;
        for (int s = 0; s < STAT_SRCS; s++) count = count + INC_W'(stat_inc_i[s][i]);
        stat_add_q[i] <= count;
        sum = {1'b0, stat_lo_q[i]} + 33'(stat_add_q[i]);
        stat_lo_q[i]    <= sum[31:0];
        stat_carry_q[i] <= sum[32];
        stat_hi_q[i]    <= stat_hi_q[i] + 32'(stat_carry_q[i]);
      end
    end
  end

  // ===========================================================================
  // AXI4-Lite read channel
  // ===========================================================================

  logic                      r_valid_q;
  logic [              31:0] r_data_q;
  logic [               1:0] r_resp_q;
  logic                      rd_fire;
  logic [              15:0] rd_addr;
  logic [              31:0] rd_word;
  logic                      rd_mapped;
  logic                      rd_cfg_hit;
  logic [              31:0] rd_cfg;
  logic                      rd_stat;
  logic                      rd_stat_low;
  logic [$clog2(ST_NUM)-1:0] rd_stat_index;

  assign s_axil_arready_o = running_q && !r_valid_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;
  assign rd_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign rd_addr = {s_axil_araddr_i[15:2], 2'b00};
  assign rd_cfg_hit = cfg_mapped(rd_addr);
  assign rd_cfg = cfg_word(rd_addr);
  assign rd_stat = (rd_addr >= REG_STAT_BASE) && (rd_addr < REG_STAT_BASE + 16'(8 * ST_NUM));
  assign rd_stat_low = !rd_addr[2];
  assign rd_stat_index = rd_addr[3+:$clog2(ST_NUM)];
  assign evt_pop = rd_fire && (rd_addr == REG_EVT_DATA) && evt_out_valid;

  always_comb begin
    rd_word   = '0;
    rd_mapped = 1'b1;
    if (rd_cfg_hit) begin
      rd_word = rd_cfg;
    end else if (arg_index(rd_addr) < ARG_NUM) begin
      rd_word = arg_q[arg_index(rd_addr)];
    end else if (rd_stat) begin
      rd_word = rd_stat_low ? stat_lo_q[rd_stat_index] : stat_latch_q;
    end else begin
      case (rd_addr)
        REG_ID:         rd_word = HRM_ID_VALUE;
        REG_BUILD:      rd_word = BUILD_VALUE;
        REG_STATUS: begin
          rd_word[STATUS_BUSY]               = init_busy;
          rd_word[STATUS_TX_DONE]            = tx_init_done_i;
          rd_word[STATUS_RX_DONE]            = rx_init_done_i;
          rd_word[STATUS_TMR_DONE]           = tmr_init_done_i;
          rd_word[STATUS_RUE_DONE]           = rue_init_done_i;
          rd_word[STATUS_FREE_LSB+:DESC_W+1] = free_count_i;
        end
        REG_IRQ_STATUS: rd_word[IRQ_W-1:0] = irq_status;
        REG_IRQ_ENABLE: rd_word[IRQ_W-1:0] = irq_enable_q;
        REG_CMD:        rd_word = '0;
        REG_CMD_STATUS: begin
          rd_word[CST_BUSY]        = (cmd_state_q != CS_IDLE);
          rd_word[CST_DONE]        = cmd_done_q;
          rd_word[CST_ERROR]       = cmd_error_q;
          rd_word[CST_CODE_LSB+:4] = cmd_code_q;
          rd_word[CST_OP_LSB+:2]   = cmd_op_q;
        end
        REG_QUERY0:     rd_word = query_q[0];
        REG_QUERY1:     rd_word = query_q[1];
        REG_QUERY2:     rd_word = query_q[2];
        REG_QUERY3:     rd_word = query_q[3];
        REG_QUERY4:     rd_word = query_q[4];
        REG_EVT_COUNT: begin
          rd_word[EVT_CNT_W-1:0]    = evt_count;
          rd_word[EVT_OVERFLOW_BIT] = irq_sticky_q[IRQ_OVERFLOW];
        end
        REG_EVT_DATA:   rd_word = evt_out_valid ? 32'(evt_out) : '0;
        default:        rd_mapped = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
    end else if (rd_fire) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
    end else if (s_axil_rready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_fire) r_data_q <= rd_word;
  end

  // Reading a low word latches the high word; the pending carry is added
  // in the next cycle, before any further read can arrive
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stat_latch_hi_q    <= '0;
      stat_latch_carry_q <= 1'b0;
      stat_latch_q       <= '0;
    end else begin
      if (rd_fire && rd_stat && rd_stat_low) begin
        stat_latch_hi_q    <= stat_hi_q[rd_stat_index];
        stat_latch_carry_q <= stat_carry_q[rd_stat_index];
      end
      stat_latch_q <= stat_latch_hi_q + 32'(stat_latch_carry_q);
    end
  end

  // ===========================================================================
  // Connection commands
  // ===========================================================================

  conn_setup_t                   arg_setup;
  conn_setup_t                   setup;
  logic        [            1:0] cmd_opcode;
  logic                          arg_bad;
  logic        [            3:0] cmd_reject;
  logic                          cmd_start;
  logic                          tx_pend_q;
  logic                          rx_pend_q;
  logic                          tx_rsp_pend_q;
  logic                          rx_rsp_pend_q;
  logic                          rsp_wait;
  logic                          sched_pend_q;
  logic                          rue_pend_q;
  logic                          param_done;
  logic                          td_pend_q;
  logic        [    FENCE_W-1:0] fmt_pend_q;
  logic        [    FENCE_W-1:0] fence_q;
  tx_ctx_t                       tx_lock_q;
  rx_ctx_t                       rx_lock_q;
  logic        [RX_BITMAP_W-1:0] rx_bitmap_q;
  logic                          setup_ok;
  tx_ctx_t                       tx_setup;
  rx_ctx_t                       rx_setup;
  rue_result_t                   param_setup;
  rx_ctx_t                       rx_rsp;
  rx_ctx_t                       rx_closed;
  rx_ctx_t                       rx_bumped;
  logic                          td_closed;
  logic                          tx_rsp_idle;
  logic                          rx_rsp_idle;

  // Argument words
  always_comb begin
    arg_setup              = '0;
    arg_setup.conn         = arg_q[0][CONN_W-1:0];
    arg_setup.gen          = arg_q[0][23:16];
    arg_setup.ordered      = arg_q[0][24];
    arg_setup.unsync       = arg_q[0][25];
    arg_setup.remote_cid   = arg_q[1];
    arg_setup.flow_label   = arg_q[2][FLOW_LABEL_W-1:0];
    arg_setup.weight       = arg_q[2][27:24];
    arg_setup.data_win     = arg_q[3][DWIN_W-1:0];
    arg_setup.req_win      = arg_q[3][16+:RWIN_W];
    arg_setup.tx_rsn       = arg_q[4][SEQ_W-1:0];
    arg_setup.tx_req_psn   = arg_q[5][SEQ_W-1:0];
    arg_setup.tx_data_psn  = arg_q[6][SEQ_W-1:0];
    arg_setup.rx_rsn       = arg_q[7][SEQ_W-1:0];
    arg_setup.rx_req_psn   = arg_q[8][SEQ_W-1:0];
    arg_setup.rx_data_psn  = arg_q[9][SEQ_W-1:0];
    arg_setup.tx_pdata_psn = arg_q[10][SEQ_W-1:0];
    arg_setup.rx_pdata_psn = arg_q[11][SEQ_W-1:0];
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
    rx_setup.echo_psn            = setup.rx_data_psn - 1'b1;
    rx_setup.echo_win            = WIN_DATA;

    param_setup                  = '0;
    param_setup.conn             = setup.conn;
    param_setup.cwnd             = 22'(setup.data_win) << 10;
    param_setup.flow_label       = setup.flow_label;

    rx_rsp                       = rx_ctx_t'(rctx_rsp_data_i[RX_CTX_W-1-:$bits(rx_ctx_t)]);
    rx_closed                    = rx_lock_q;
    rx_closed.state              = CONN_CLOSED;
    rx_closed.gen                = rx_lock_q.gen + 1'b1;
    rx_bumped                    = rx_lock_q;
    rx_bumped.gen                = rx_lock_q.gen + 1'b1;
  end

  // Idle flags of a query
  assign tx_rsp_idle = !(tctx_rsp_data_i.push_q.valid || tctx_rsp_data_i.pull_q.valid ||
                         tctx_rsp_data_i.pdata_q.valid || tctx_rsp_data_i.win[WIN_REQ].out.valid ||
                         tctx_rsp_data_i.win[WIN_DATA].out.valid ||
                         tctx_rsp_data_i.win[WIN_PDATA].out.valid);
  assign rx_rsp_idle = (rctx_rsp_data_i[RX_BITMAP_W-1:0] == '0);

  // Acceptance checks; the windows matter to a setup only
  assign cmd_opcode = w_data_q[1:0];

  always_comb begin
    arg_bad = (32'(arg_setup.conn) >= NUM_CONN) || (cmd_opcode > 2'(CMD_QUERY));
    if (cmd_opcode == 2'(CMD_SETUP)) begin
      if ((arg_setup.data_win == '0) || (32'(arg_setup.data_win) > DATA_WIN)) arg_bad = 1'b1;
      if ((arg_setup.req_win == '0) || (32'(arg_setup.req_win) > REQ_WIN)) arg_bad = 1'b1;
    end
  end

  always_comb begin
    cmd_reject = CERR_NONE;
    if (init_busy) cmd_reject = CERR_INIT;
    else if (cmd_state_q != CS_IDLE) cmd_reject = CERR_BUSY;
    else if (arg_bad) cmd_reject = CERR_ARG;
  end

  assign cmd_start       = cmd_write && (cmd_reject == CERR_NONE);
  assign cmd_evt_valid   = cmd_write && (cmd_reject != CERR_NONE);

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
      for (int i = 0; i < QUERY_NUM; i++) query_q[i] <= '0;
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
          if (fence_q == '0) begin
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

  // Arguments are held for the whole command, so software may write the
  // next command's arguments while this one is busy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup <= '0;
    end else if (cmd_start) begin
      setup <= arg_setup;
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
                      ((cmd_state_q == CS_TD_FENCE) && (fence_q == '0)) ||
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
  assign sched_setup_o = param_setup;
  assign rue_setup_valid_o = rue_pend_q && (cmd_state_q == CS_SETUP_PARAM);
  assign rue_setup_o = param_setup;
  assign td_valid_o = td_pend_q && (cmd_state_q == CS_TD_SEND);
  assign td_conn_o = setup.conn;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o},
                        clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tctx, tctx_req_valid_o, tctx_req_ready_i, {
                        tctx_req_op_o, tctx_req_conn_o, tctx_req_wdata_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rctx, rctx_req_valid_o, rctx_req_ready_i, {
                        rctx_req_op_o, rctx_req_conn_o, rctx_req_wdata_o}, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_sched, sched_setup_valid_o, sched_setup_ready_i, sched_setup_o, clk_i,
                        rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rue, rue_setup_valid_o, rue_setup_ready_i, rue_setup_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_td, td_valid_o, td_ready_i, td_conn_o, clk_i, rst_ni)
  `HRM_ASSERT(a_no_cmd_in_init, init_busy |-> !cmd_start, clk_i, rst_ni)
  `HRM_ASSERT(a_quiet_until_running,
              !running_q |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o), clk_i,
              rst_ni)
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
  `HRM_ASSERT(a_setup_windows,
              (cmd_state_q == CS_SETUP_PARAM) |-> (setup.data_win != '0) && (setup.req_win != '0),
              clk_i, rst_ni)
  `HRM_ASSERT(a_td_done_expected, td_done_i |-> (cmd_state_q == CS_TD_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_one_write, wr_fire |-> !b_valid_q, clk_i, rst_ni)
  `HRM_ASSERT(a_free_range, 32'(free_count_i) <= POOL, clk_i, rst_ni)
  `HRM_ASSERT(a_fence_sent, send_sent_i |-> (fmt_pend_q != '0), clk_i, rst_ni)
  `HRM_ASSERT(a_fence_bound,
              (cmd_state_q == CS_TD_FENCE) |-> (fence_q <= fmt_pend_q + FENCE_W'(send_queued_i)),
              clk_i, rst_ni)
  `HRM_ASSERT(a_evt_no_overflow,
              evt_in_valid && evt_in_ready |-> evt_count < EVT_CNT_W'(EVT_DEPTH), clk_i, rst_ni)
  `HRM_ASSERT(a_evt_held, evt_held_q == evt_staged, clk_i, rst_ni)

endmodule
