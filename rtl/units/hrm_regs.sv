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
    parameter  int unsigned STAT_SRCS = 7,
    parameter  int unsigned ERR_SRCS  = 3,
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

    // Resource levels of the units
    input res_level_t res_i,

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
    input logic [1:0] ctrl_sent_i,

    // Error events and statistics
    input logic     [ ERR_SRCS-1:0]             err_valid_i,
    input err_evt_t [ ERR_SRCS-1:0]             err_i,
    input logic     [STAT_SRCS-1:0][ST_NUM-1:0] stat_inc_i
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned EVT_DEPTH = 64;
  localparam int unsigned EVT_CNT_W = $clog2(EVT_DEPTH + 1);
  localparam int unsigned EVT_SRCS = ERR_SRCS + 2;
  localparam int unsigned ARG_NUM = (32'(REG_CMD_ARG11) - 32'(REG_CMD_ARG0)) / 4 + 1;
  localparam int unsigned QUERY_NUM = (32'(REG_QUERY4) - 32'(REG_QUERY0)) / 4 + 1;
  localparam int unsigned STAT_INDEX_W = $clog2(ST_NUM);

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
  localparam int unsigned EVT_OVERFLOW_BIT = 31;

  // ===========================================================================
  // Register storage
  // ===========================================================================

  cfg_t                                   cfg_q;
  logic      [           IRQ_W-1:0]       irq_status;
  logic      [           IRQ_W-1:0]       irq_enable_q;
  logic                                   irq_q;
  logic      [         ARG_NUM-1:0][31:0] arg_q;
  logic      [                 1:0][15:0] cfg_addr;
  logic      [                 1:0][31:0] cfg_view;
  logic                                   init_busy;

  // Sticky interrupt causes
  logic      [IRQ_W-1:IRQ_OVERFLOW]       irq_sticky_q;

  // Command status, query words and refusals
  logic                                   cmd_busy;
  logic                                   cmd_done;
  logic                                   cmd_error;
  logic      [                 3:0]       cmd_code;
  conn_cmd_e                              cmd_op;
  logic      [       QUERY_NUM-1:0][31:0] query;
  logic                                   cmd_finish;
  logic                                   cmd_evt_valid;
  err_evt_t                               cmd_evt;
  logic                                   state_evt_valid;
  err_evt_t                               state_evt;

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

  // Defined bits of each argument register, the rest read as zero
  localparam logic [ARG_NUM-1:0][31:0] ARG_MASK = {
    {(ARG_NUM - 4) {32'h00FF_FFFF}},
    32'h01FF_07FF,
    32'h0F0F_FFFF,
    32'hFFFF_FFFF,
    32'h03FF_3FFF
  };

  // Selected by constant compares, so no read passes the table end
  function automatic logic [31:0] arg_mask(logic [15:0] addr);
    arg_mask = '0;
    for (int unsigned i = 0; i < ARG_NUM; i++) begin
      if (arg_index(addr) == i) arg_mask = ARG_MASK[i];
    end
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
  assign cfg_old = cfg_view[0];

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
      REG_QUERY0, REG_QUERY1, REG_QUERY2, REG_QUERY3, REG_QUERY4, REG_EVT_COUNT, REG_EVT_DATA,
      REG_RES_TIMER, REG_RES_RNR, REG_RES_TGT, REG_RES_TGT_BUF, REG_RES_PD_BUF:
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
      arg_q <= '0;
    end else if (wr_fire && (arg_index(wr_addr) < ARG_NUM)) begin
      arg_q[arg_index(wr_addr)] <= wr_word & arg_mask(wr_addr);
    end
  end

  // ===========================================================================
  // Error-event queue
  // ===========================================================================

  logic                     evt_out_valid;
  logic                     evt_pop;
  err_evt_t                 evt_out;
  logic     [EVT_CNT_W-1:0] evt_count;
  logic                     evt_overflow;

  // Refusals at the write and wrong-state refusals of a running setup
  // have sources of their own, since both can happen in one cycle
  hrm_regs_evt #(
      .SRCS (EVT_SRCS),
      .DEPTH(EVT_DEPTH)
  ) u_evt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_valid_i ({state_evt_valid, cmd_evt_valid, err_valid_i}),
      .src_evt_i   ({state_evt, cmd_evt, err_i}),
      .head_valid_o(evt_out_valid),
      .head_o      (evt_out),
      .pop_i       (evt_pop),
      .count_o     (evt_count),
      .drop_o      (evt_overflow)
  );

  // ===========================================================================
  // Interrupt
  // ===========================================================================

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

  logic                    stat_latch;
  logic [STAT_INDEX_W-1:0] stat_index;
  logic [            31:0] stat_low;
  logic [            31:0] stat_high;

  hrm_regs_stat #(
      .SRCS(STAT_SRCS)
  ) u_stat (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (stat_inc_i),
      .index_i(stat_index),
      .latch_i(stat_latch),
      .low_o  (stat_low),
      .high_o (stat_high)
  );

  // ===========================================================================
  // AXI4-Lite read channel
  // ===========================================================================

  logic        r_valid_q;
  logic [31:0] r_data_q;
  logic [ 1:0] r_resp_q;
  logic        rd_fire;
  logic [15:0] rd_addr;
  logic [31:0] rd_word;
  logic        rd_mapped;
  logic        rd_cfg_hit;
  logic [31:0] rd_cfg;
  logic        rd_stat;
  logic        rd_stat_low;

  // Levels come from far across the block, so they are registered here
  res_level_t res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_q <= '0;
    end else begin
      res_q <= res_i;
    end
  end

  assign s_axil_arready_o = running_q && !r_valid_q;
  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;
  assign rd_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign rd_addr = {s_axil_araddr_i[15:2], 2'b00};
  assign rd_cfg_hit = cfg_mapped(rd_addr);
  assign rd_cfg = cfg_view[1];
  assign rd_stat = (rd_addr >= REG_STAT_BASE) && (rd_addr < REG_STAT_BASE + 16'(8 * ST_NUM));
  assign rd_stat_low = !rd_addr[2];
  assign stat_index = rd_addr[3+:STAT_INDEX_W];
  assign stat_latch = rd_fire && rd_stat && rd_stat_low;
  assign evt_pop = rd_fire && (rd_addr == REG_EVT_DATA) && evt_out_valid;

  always_comb begin
    rd_word   = '0;
    rd_mapped = 1'b1;
    if (rd_cfg_hit) begin
      rd_word = rd_cfg;
    end else if (arg_index(rd_addr) < ARG_NUM) begin
      rd_word = arg_q[arg_index(rd_addr)];
    end else if (rd_stat) begin
      rd_word = rd_stat_low ? stat_low : stat_high;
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
          rd_word[CST_BUSY]        = cmd_busy;
          rd_word[CST_DONE]        = cmd_done;
          rd_word[CST_ERROR]       = cmd_error;
          rd_word[CST_CODE_LSB+:4] = cmd_code;
          rd_word[CST_OP_LSB+:2]   = cmd_op;
        end
        REG_QUERY0:     rd_word = query[0];
        REG_QUERY1:     rd_word = query[1];
        REG_QUERY2:     rd_word = query[2];
        REG_QUERY3:     rd_word = query[3];
        REG_QUERY4:     rd_word = query[4];
        REG_EVT_COUNT: begin
          rd_word[EVT_CNT_W-1:0]    = evt_count;
          rd_word[EVT_OVERFLOW_BIT] = irq_sticky_q[IRQ_OVERFLOW];
        end
        REG_EVT_DATA:   rd_word = evt_out_valid ? 32'(evt_out) : '0;
        REG_RES_TIMER:  rd_word = 32'(res_q.tmr_armed);
        REG_RES_RNR:    rd_word = 32'(res_q.rnr_used);
        REG_RES_TGT: begin
          rd_word[7:0]   = res_q.tgt_slots;
          rd_word[15:8]  = res_q.tgt_cie;
          rd_word[23:16] = res_q.tgt_credits;
        end
        REG_RES_TGT_BUF: begin
          rd_word[10:0]  = res_q.tgt_beats;
          rd_word[21:16] = res_q.tgt_pkts;
        end
        REG_RES_PD_BUF: begin
          rd_word[10:0]  = res_q.pd_beats;
          rd_word[21:16] = res_q.pd_pkts;
        end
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

  // Configuration words at the write and the read address, ports 0 and 1
  always_comb begin
    cfg_addr = {rd_addr, wr_addr};
    for (int p = 0; p < 2; p++) begin
      cfg_view[p] = '0;
      case (cfg_addr[p])
        REG_CTRL:         cfg_view[p][CTRL_ENABLE] = cfg_q.enable;
        REG_TIMER:        cfg_view[p][4:0] = cfg_q.tick_shift;
        REG_ACK_THR:      cfg_view[p][7:0] = cfg_q.ack_count_thr;
        REG_ACK_DELAY:    cfg_view[p] = cfg_q.ack_delay_ns;
        REG_OOS_IVL:      cfg_view[p] = cfg_q.oos_interval_ns;
        REG_NACK_IVL:     cfg_view[p] = cfg_q.nack_interval_ns;
        REG_RNR_MIN:      cfg_view[p] = cfg_q.rnr_min_ns;
        REG_RTO_MIN:      cfg_view[p] = cfg_q.rto_min_ns;
        REG_RTO_MAX:      cfg_view[p] = cfg_q.rto_max_ns;
        REG_TLP:          cfg_view[p] = cfg_q.tlp_ns;
        REG_REORDER:      cfg_view[p] = cfg_q.reorder_ns;
        REG_TXN_TIMEOUT:  cfg_view[p] = cfg_q.txn_timeout_ns;
        REG_TGT_TIMEOUT:  cfg_view[p] = cfg_q.tgt_timeout_ns;
        REG_RETRY_LIMIT:  cfg_view[p][7:0] = cfg_q.retry_limit;
        REG_RESERVE:      cfg_view[p][DESC_W:0] = cfg_q.tgt_reserve;
        REG_PULL_CAP:     cfg_view[p][DESC_W:0] = cfg_q.pull_cap;
        REG_RUE_FABRIC:   cfg_view[p] = cfg_q.fabric_target_ns;
        REG_RUE_HOST:     cfg_view[p] = cfg_q.host_target_ns;
        REG_RUE_AI:       cfg_view[p][15:0] = cfg_q.ai_step;
        REG_RUE_BETA:     cfg_view[p][15:0] = cfg_q.md_beta;
        REG_RUE_MD_MAX:   cfg_view[p][15:0] = cfg_q.md_max;
        REG_RUE_CWND_MIN: cfg_view[p][21:0] = cfg_q.cwnd_min;
        REG_RUE_CWND_MAX: cfg_view[p][21:0] = cfg_q.cwnd_max;
        REG_RUE_REPATH:   cfg_view[p][7:0] = cfg_q.repath_rounds;
        default:          ;
      endcase
    end
  end


  // ===========================================================================
  // Connection commands
  // ===========================================================================

  hrm_regs_cmd #(
      .NUM_CONN(NUM_CONN),
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN)
  ) u_cmd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .cfg_i              (cfg_q),
      .init_busy_i        (init_busy),
      .args_i             (arg_q),
      .write_i            (cmd_write),
      .opcode_i           (w_data_q[1:0]),
      .busy_o             (cmd_busy),
      .done_o             (cmd_done),
      .error_o            (cmd_error),
      .code_o             (cmd_code),
      .op_o               (cmd_op),
      .query_o            (query),
      .finish_o           (cmd_finish),
      .write_evt_valid_o  (cmd_evt_valid),
      .write_evt_o        (cmd_evt),
      .state_evt_valid_o  (state_evt_valid),
      .state_evt_o        (state_evt),
      .tctx_req_valid_o   (tctx_req_valid_o),
      .tctx_req_ready_i   (tctx_req_ready_i),
      .tctx_req_op_o      (tctx_req_op_o),
      .tctx_req_conn_o    (tctx_req_conn_o),
      .tctx_req_wdata_o   (tctx_req_wdata_o),
      .tctx_rsp_valid_i   (tctx_rsp_valid_i),
      .tctx_rsp_data_i    (tctx_rsp_data_i),
      .tctx_wr_valid_o    (tctx_wr_valid_o),
      .tctx_wr_conn_o     (tctx_wr_conn_o),
      .tctx_wr_data_o     (tctx_wr_data_o),
      .rctx_req_valid_o   (rctx_req_valid_o),
      .rctx_req_ready_i   (rctx_req_ready_i),
      .rctx_req_op_o      (rctx_req_op_o),
      .rctx_req_conn_o    (rctx_req_conn_o),
      .rctx_req_wdata_o   (rctx_req_wdata_o),
      .rctx_rsp_valid_i   (rctx_rsp_valid_i),
      .rctx_rsp_data_i    (rctx_rsp_data_i),
      .rctx_wr_valid_o    (rctx_wr_valid_o),
      .rctx_wr_conn_o     (rctx_wr_conn_o),
      .rctx_wr_data_o     (rctx_wr_data_o),
      .sched_setup_valid_o(sched_setup_valid_o),
      .sched_setup_ready_i(sched_setup_ready_i),
      .sched_setup_o      (sched_setup_o),
      .rue_setup_valid_o  (rue_setup_valid_o),
      .rue_setup_ready_i  (rue_setup_ready_i),
      .rue_setup_o        (rue_setup_o),
      .td_valid_o         (td_valid_o),
      .td_ready_i         (td_ready_i),
      .td_conn_o          (td_conn_o),
      .td_done_i          (td_done_i),
      .send_queued_i      (send_queued_i),
      .send_take_i        (send_take_i),
      .send_sent_i        (send_sent_i),
      .ctrl_built_i       (ctrl_built_i),
      .ctrl_waiting_i     (ctrl_waiting_i),
      .ctrl_sent_i        (ctrl_sent_i)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_b, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_r, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o},
                        clk_i, rst_ni)
  `HRM_ASSERT(a_quiet_until_running,
              !running_q |-> !(s_axil_awready_o || s_axil_wready_o || s_axil_arready_o), clk_i,
              rst_ni)
  `HRM_ASSERT(a_one_write, wr_fire |-> !b_valid_q, clk_i, rst_ni)
  `HRM_ASSERT(a_free_range, 32'(free_count_i) <= POOL, clk_i, rst_ni)
  `HRM_ASSERT(a_cmd_strobe, cmd_write |-> wr_fire && w_strb_q[0], clk_i, rst_ni)

endmodule
