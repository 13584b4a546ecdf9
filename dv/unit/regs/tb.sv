// =============================================================================
// tb.sv : register block unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 64;
  localparam int unsigned POOL = 256;
  localparam int unsigned DATA_WIN = 64;
  localparam int unsigned REQ_WIN = 32;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned MTU = 9216;
  localparam int unsigned STAT_SRCS = 8;
  localparam int unsigned ERR_SRCS = 5;
  localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN);
  localparam int unsigned BITMAP_W = REQ_WIN + 3 * DATA_WIN;
  localparam int unsigned MAX_CYCLES = 400000;
  // Event sources: the error inputs, refusals at the write, refusals of a
  // setup that found a connection not closed
  localparam int unsigned MODEL_SRCS = ERR_SRCS + 2;
  localparam int unsigned SRC_WRITE = ERR_SRCS;
  localparam int unsigned SRC_STATE = ERR_SRCS + 1;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic awvalid, awready, wvalid, wready, bvalid, bready;
  logic [15:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic arvalid, arready, rvalid, rready;
  logic irq;
  cfg_t cfg;
  logic tx_init, rx_init, tmr_init, rue_init;
  logic [DESC_W:0] free_count;

  logic tctx_req_valid, tctx_req_ready, tctx_rsp_valid, tctx_wr_valid;
  ctx_op_e tctx_req_op;
  conn_t tctx_req_conn, tctx_wr_conn;
  tx_ctx_t tctx_req_wdata, tctx_rsp_data, tctx_wr_data;
  logic rctx_req_valid, rctx_req_ready, rctx_rsp_valid, rctx_wr_valid;
  ctx_op_e rctx_req_op;
  conn_t rctx_req_conn, rctx_wr_conn;
  logic [RX_CTX_W-1:0] rctx_req_wdata, rctx_rsp_data, rctx_wr_data;

  logic sched_valid, sched_ready, rue_valid, rue_ready;
  rue_result_t sched_res, rue_res;
  logic td_valid, td_ready, td_done;
  conn_t       td_conn;
  logic  [7:0] send_queued;
  logic send_take, send_sent;

  logic     [ ERR_SRCS-1:0]             err_valid;
  err_evt_t [ ERR_SRCS-1:0]             err_evt;
  logic     [STAT_SRCS-1:0][ST_NUM-1:0] stat_inc;

  hrm_regs #(
      .NUM_CONN (NUM_CONN),
      .POOL     (POOL),
      .DATA_WIN (DATA_WIN),
      .REQ_WIN  (REQ_WIN),
      .DATA_W   (DATA_W),
      .MTU      (MTU),
      .STAT_SRCS(STAT_SRCS),
      .ERR_SRCS (ERR_SRCS)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (bready),
      .s_axil_bresp_o     (bresp),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_araddr_i    (araddr),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (rready),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .irq_o              (irq),
      .cfg_o              (cfg),
      .tx_init_done_i     (tx_init),
      .rx_init_done_i     (rx_init),
      .tmr_init_done_i    (tmr_init),
      .rue_init_done_i    (rue_init),
      .free_count_i       (free_count),
      .res_i              ('0),
      .tctx_req_valid_o   (tctx_req_valid),
      .tctx_req_ready_i   (tctx_req_ready),
      .tctx_req_op_o      (tctx_req_op),
      .tctx_req_conn_o    (tctx_req_conn),
      .tctx_req_wdata_o   (tctx_req_wdata),
      .tctx_rsp_valid_i   (tctx_rsp_valid),
      .tctx_rsp_data_i    (tctx_rsp_data),
      .tctx_wr_valid_o    (tctx_wr_valid),
      .tctx_wr_conn_o     (tctx_wr_conn),
      .tctx_wr_data_o     (tctx_wr_data),
      .rctx_req_valid_o   (rctx_req_valid),
      .rctx_req_ready_i   (rctx_req_ready),
      .rctx_req_op_o      (rctx_req_op),
      .rctx_req_conn_o    (rctx_req_conn),
      .rctx_req_wdata_o   (rctx_req_wdata),
      .rctx_rsp_valid_i   (rctx_rsp_valid),
      .rctx_rsp_data_i    (rctx_rsp_data),
      .rctx_wr_valid_o    (rctx_wr_valid),
      .rctx_wr_conn_o     (rctx_wr_conn),
      .rctx_wr_data_o     (rctx_wr_data),
      .sched_setup_valid_o(sched_valid),
      .sched_setup_ready_i(sched_ready),
      .sched_setup_o      (sched_res),
      .rue_setup_valid_o  (rue_valid),
      .rue_setup_ready_i  (rue_ready),
      .rue_setup_o        (rue_res),
      .td_valid_o         (td_valid),
      .td_ready_i         (td_ready),
      .td_conn_o          (td_conn),
      .td_done_i          (td_done),
      .send_queued_i      (send_queued),
      .send_take_i        (send_take),
      .send_sent_i        (send_sent),
      .ctrl_built_i       (2'b00),
      .ctrl_waiting_i     (2'b00),
      .ctrl_sent_i        (2'b00),
      .err_valid_i        (err_valid),
      .err_i              (err_evt),
      .stat_inc_i         (stat_inc)
  );

  logic [$bits(tx_ctx_t)-1:0] tctx_rsp_bits;
  logic                       tctx_model_ready;
  logic                       rctx_model_ready;
  assign tctx_rsp_data = tx_ctx_t'(tctx_rsp_bits);

  // The register block issues no store request before the init sweep has
  // ended, so the models need no sweep of their own
  tb_ctx_store_model #(
      .NUM_CONN(NUM_CONN),
      .WIDTH   ($bits(tx_ctx_t)),
      .CLIENTS (1),
      .LAT_MIN (2),
      .LAT_MAX (4)
  ) u_tctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(tctx_req_valid),
      .req_ready_o(tctx_req_ready),
      .req_op_i   (tctx_req_op),
      .req_conn_i (tctx_req_conn),
      .req_wdata_i(tctx_req_wdata),
      .rsp_valid_o(tctx_rsp_valid),
      .rsp_data_o (tctx_rsp_bits),
      .wr_valid_i (tctx_wr_valid),
      .wr_conn_i  (tctx_wr_conn),
      .wr_data_i  (tctx_wr_data),
      .init_done_o(tctx_model_ready)
  );

  tb_ctx_store_model #(
      .NUM_CONN(NUM_CONN),
      .WIDTH   (RX_CTX_W),
      .CLIENTS (1),
      .LAT_MIN (2),
      .LAT_MAX (4)
  ) u_rctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(rctx_req_valid),
      .req_ready_o(rctx_req_ready),
      .req_op_i   (rctx_req_op),
      .req_conn_i (rctx_req_conn),
      .req_wdata_i(rctx_req_wdata),
      .rsp_valid_o(rctx_rsp_valid),
      .rsp_data_o (rctx_rsp_data),
      .wr_valid_i (rctx_wr_valid),
      .wr_conn_i  (rctx_wr_conn),
      .wr_data_i  (rctx_wr_data),
      .init_done_o(rctx_model_ready)
  );

  // ===========================================================================
  // Checker state
  // ===========================================================================

  longint cycle;
  bit     failed;
  bit     no_delay;
  int     bp_pct;
  int     checks;

  task automatic fail(string why);
    if (!failed) begin
      failed = 1;
      $display("TEST FAILED: %s", why);
      $error("%s", why);
      $finish;
    end
  endtask

  task automatic check(bit ok, string why);
    checks++;
    if (!ok) fail(why);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) fail("watchdog");
    if ((u_tctx.errors != 0) || (u_rctx.errors != 0)) fail("context store protocol");
    // The first edge only applies the reset, so its sample is skipped
    if (!rst_n && (cycle > 0) && (awready || wready || arready || bvalid || rvalid || irq)) begin
      fail("register port active in reset");
    end
  end

  // ===========================================================================
  // AXI4-Lite master
  // ===========================================================================

  always @(posedge clk) begin
    bready <= ($urandom_range(0, 99) >= bp_pct);
    rready <= ($urandom_range(0, 99) >= bp_pct);
  end

  task automatic axi_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp);
    fork
      begin
        if (!no_delay) repeat ($urandom_range(0, 3)) @(posedge clk);
        awvalid <= 1'b1;
        awaddr  <= addr;
        @(posedge clk);
        while (!awready) @(posedge clk);
        awvalid <= 1'b0;
        awaddr  <= 16'hDEAD;
      end
      begin
        if (!no_delay) repeat ($urandom_range(0, 3)) @(posedge clk);
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strb;
        @(posedge clk);
        while (!wready) @(posedge clk);
        wvalid <= 1'b0;
        wdata  <= 32'hBAD0_BAD0;
      end
    join
    while (!(bvalid && bready)) @(posedge clk);
    resp = bresp;
  endtask

  task automatic axi_read(logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    repeat ($urandom_range(0, 2)) @(posedge clk);
    arvalid <= 1'b1;
    araddr  <= addr;
    @(posedge clk);
    while (!arready) @(posedge clk);
    arvalid <= 1'b0;
    araddr  <= 16'hDEAD;
    while (!(rvalid && rready)) @(posedge clk);
    data = rdata;
    resp = rresp;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    check(resp == 2'b00, $sformatf("write %h answered %0d", addr, resp));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check(resp == 2'b00, $sformatf("read %h answered %0d", addr, resp));
  endtask

  // ===========================================================================
  // Register model
  // ===========================================================================

  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } reg_desc_t;

  reg_desc_t   regs   [$];
  logic [31:0] shadow [logic [15:0]];

  task automatic add_reg(logic [15:0] addr, logic [31:0] mask, logic [31:0] value);
    reg_desc_t d;
    d.addr  = addr;
    d.mask  = mask;
    d.reset = value & mask;
    regs.push_back(d);
  endtask

  task automatic build_reg_table();
    regs.delete();
    add_reg(REG_CTRL, 32'h1, 32'h1);
    add_reg(REG_TIMER, 32'h1F, 32'd6);
    add_reg(REG_ACK_THR, 32'hFF, 32'd8);
    add_reg(REG_ACK_DELAY, '1, 32'd2000);
    add_reg(REG_OOS_IVL, '1, 32'd8000);
    add_reg(REG_NACK_IVL, '1, 32'd2000);
    add_reg(REG_RNR_MIN, '1, 32'd1000);
    add_reg(REG_RTO_MIN, '1, 32'd20000);
    add_reg(REG_RTO_MAX, '1, 32'd1000000);
    add_reg(REG_TLP, '1, 32'd10000);
    add_reg(REG_REORDER, '1, 32'd2000);
    add_reg(REG_TXN_TIMEOUT, '1, 32'd1000000);
    add_reg(REG_TGT_TIMEOUT, '1, 32'd1000000);
    add_reg(REG_RETRY_LIMIT, 32'hFF, 32'd8);
    add_reg(REG_RESERVE, 32'h1FFF, 32'(POOL / 8));
    add_reg(REG_PULL_CAP, 32'h1FFF, 32'(POOL / 2));
    add_reg(REG_RUE_FABRIC, '1, 32'd5000);
    add_reg(REG_RUE_HOST, '1, 32'd2000);
    add_reg(REG_RUE_AI, 32'hFFFF, 32'h0100);
    add_reg(REG_RUE_BETA, 32'hFFFF, 32'h0010);
    add_reg(REG_RUE_MD_MAX, 32'hFFFF, 32'h8000);
    add_reg(REG_RUE_CWND_MIN, 32'h3F_FFFF, 32'h10);
    add_reg(REG_RUE_CWND_MAX, 32'h3F_FFFF, 32'h100000);
    add_reg(REG_RUE_REPATH, 32'hFF, 32'd4);
    add_reg(REG_IRQ_ENABLE, 32'h7, 32'h0);
    add_reg(REG_CMD_ARG0, 32'h03FF_3FFF, '0);
    add_reg(REG_CMD_ARG1, '1, '0);
    add_reg(REG_CMD_ARG2, 32'h0F0F_FFFF, '0);
    add_reg(REG_CMD_ARG3, 32'h01FF_07FF, '0);
    for (int i = 4; i < 12; i++) add_reg(REG_CMD_ARG0 + 16'(4 * i), 32'h00FF_FFFF, '0);
  endtask

  task automatic shadow_reset();
    shadow.delete();
    foreach (regs[i]) shadow[regs[i].addr] = regs[i].reset;
  endtask

  // cfg_o seen through the register view
  function automatic logic [31:0] cfg_view(logic [15:0] addr);
    case (addr)
      REG_CTRL:         return 32'(cfg.enable);
      REG_TIMER:        return 32'(cfg.tick_shift);
      REG_ACK_THR:      return 32'(cfg.ack_count_thr);
      REG_ACK_DELAY:    return cfg.ack_delay_ns;
      REG_OOS_IVL:      return cfg.oos_interval_ns;
      REG_NACK_IVL:     return cfg.nack_interval_ns;
      REG_RNR_MIN:      return cfg.rnr_min_ns;
      REG_RTO_MIN:      return cfg.rto_min_ns;
      REG_RTO_MAX:      return cfg.rto_max_ns;
      REG_TLP:          return cfg.tlp_ns;
      REG_REORDER:      return cfg.reorder_ns;
      REG_TXN_TIMEOUT:  return cfg.txn_timeout_ns;
      REG_TGT_TIMEOUT:  return cfg.tgt_timeout_ns;
      REG_RETRY_LIMIT:  return 32'(cfg.retry_limit);
      REG_RESERVE:      return 32'(cfg.tgt_reserve);
      REG_PULL_CAP:     return 32'(cfg.pull_cap);
      REG_RUE_FABRIC:   return cfg.fabric_target_ns;
      REG_RUE_HOST:     return cfg.host_target_ns;
      REG_RUE_AI:       return 32'(cfg.ai_step);
      REG_RUE_BETA:     return 32'(cfg.md_beta);
      REG_RUE_MD_MAX:   return 32'(cfg.md_max);
      REG_RUE_CWND_MIN: return 32'(cfg.cwnd_min);
      REG_RUE_CWND_MAX: return 32'(cfg.cwnd_max);
      REG_RUE_REPATH:   return 32'(cfg.repath_rounds);
      default:          return 32'hFFFF_FFFF;
    endcase
  endfunction

  task automatic check_all_regs();
    logic [31:0] value;
    foreach (regs[i]) begin
      rd(regs[i].addr, value);
      check(value == shadow[regs[i].addr], $sformatf(
            "reg %h read %h expected %h", regs[i].addr, value, shadow[regs[i].addr]));
      if (cfg_view(regs[i].addr) != 32'hFFFF_FFFF) begin
        check(cfg_view(regs[i].addr) == shadow[regs[i].addr], $sformatf(
              "cfg view of %h is %h expected %h",
              regs[i].addr,
              cfg_view(
                  regs[i].addr
              ),
              shadow[regs[i].addr]
              ));
      end
    end
  endtask

  task automatic random_reg_writes(int count);
    logic [31:0] data, mask, value;
    logic [3:0] strb;
    logic [1:0] resp;
    logic [15:0] addr;
    int pick;
    for (int n = 0; n < count; n++) begin
      pick = $urandom_range(0, regs.size() - 1);
      addr = regs[pick].addr;
      data = $urandom();
      strb = 4'($urandom_range(0, 15));
      axi_write(addr, data, strb, resp);
      check(resp == 2'b00, $sformatf("write %h answered %0d", addr, resp));
      mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}} & regs[pick].mask;
      shadow[addr] = (shadow[addr] & ~mask) | (data & mask);
      // A zero reserve or pull cap selects the build value, which reads back
      if ((addr == REG_RESERVE) && (shadow[addr] == 0)) shadow[addr] = 32'(POOL / 8);
      if ((addr == REG_PULL_CAP) && (shadow[addr] == 0)) shadow[addr] = 32'(POOL / 2);
      if ($urandom_range(0, 1) == 0) begin
        rd(addr, value);
        check(value == shadow[addr], $sformatf(
              "reg %h read %h expected %h", addr, value, shadow[addr]));
      end
    end
  endtask

  // Read-only registers after reset read their reset value, and a write to
  // one is answered OKAY and changes nothing. The event and command fields
  // hold what the refused command of the first cycle left, if any.
  task automatic check_readonly_regs(bit refused);
    logic [31:0] value;
    logic [ 1:0] resp;
    logic [15:0] addr  [$];
    logic [31:0] want  [$];
    addr = '{
        16'h000,
        16'h004,
        16'h00C,
        16'h010,
        16'h140,
        16'h144,
        16'h150,
        16'h154,
        16'h158,
        16'h15C,
        16'h160,
        16'h200
    };
    want = '{
        32'h4852_4D01,
        {14'(MTU), 2'd0, 4'd5, 4'd6, 4'd8, 4'd6},
        32'h00C8_0001,
        refused ? 32'h5 : 32'h0,
        32'h0,
        refused ? 32'h14 : 32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        32'h0,
        refused ? 32'h1 : 32'h0
    };
    for (int i = 0; i < ST_NUM * 2; i++) begin
      addr.push_back(16'h400 + 16'(4 * i));
      want.push_back(32'h0);
    end
    foreach (addr[i]) begin
      rd(addr[i], value);
      check(value == want[i], $sformatf(
            "reset value of %h is %h, expected %h", addr[i], value, want[i]));
      if ((addr[i] == 16'h010) || (addr[i] == 16'h140)) continue;
      axi_write(addr[i], 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == 2'b00, $sformatf("write of read-only %h answered %0d", addr[i], resp));
      rd(addr[i], value);
      check(value == want[i], $sformatf("write changed read-only %h to %h", addr[i], value));
    end
  endtask

  // ===========================================================================
  // Setup, teardown and query models
  // ===========================================================================

  typedef struct {
    int          conn;
    logic [7:0]  gen;
    bit          ordered;
    bit          unsync;
    logic [31:0] remote;
    logic [19:0] label;
    logic [3:0]  weight;
    logic [10:0] data_win;
    logic [8:0]  req_win;
    logic [23:0] seq[8];
  } conn_args_t;

  int          td_seen;
  int          td_closed_seen;
  int          td_delay;
  conn_t       td_last;
  rue_result_t sched_seen     [$];
  rue_result_t rue_seen       [$];

  always @(posedge clk) begin
    sched_ready <= ($urandom_range(0, 99) >= bp_pct);
    rue_ready   <= ($urandom_range(0, 99) >= bp_pct);
    if (rst_n && sched_valid && sched_ready) sched_seen.push_back(sched_res);
    if (rst_n && rue_valid && rue_ready) rue_seen.push_back(rue_res);
  end

  // Teardown walker stand-in
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      td_ready <= 1'b0;
      td_done  <= 1'b0;
      td_delay = -1;
    end else begin
      td_done  <= 1'b0;
      td_ready <= (td_delay < 0) && ($urandom_range(0, 99) >= bp_pct);
      if (td_valid && td_ready) begin
        td_seen++;
        td_last  = td_conn;
        td_delay = $urandom_range(3, 40);
      end else if (td_delay > 0) begin
        td_delay--;
      end else if (td_delay == 0) begin
        tx_ctx_t t;
        td_done <= 1'b1;
        td_delay                   = -1;
        // The list walker closes the send side and keeps the scheduler state
        t                          = tx_ctx_t'(u_tctx.mem[int'(td_last)]);
        t.state                    = CONN_CLOSED;
        t.gen                      = t.gen + 8'd1;
        t.push_q.valid             = 1'b0;
        t.pull_q.valid             = 1'b0;
        t.pdata_q.valid            = 1'b0;
        t.win[WIN_REQ].out.valid   = 1'b0;
        t.win[WIN_DATA].out.valid  = 1'b0;
        t.win[WIN_PDATA].out.valid = 1'b0;
        u_tctx.mem[int'(td_last)]  = t;
      end
    end
  end

  // Send path stand-in: a scheduler queue feeding a formatter, both in
  // order. A teardown may finish only once every packet queued at the end
  // of its walk has left.
  int send_sched;
  int send_fmt;
  int fence_left;
  int fence_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_sched = 0;
      send_fmt   = 0;
      fence_left = -1;
      send_queued <= '0;
      send_take   <= 1'b0;
      send_sent   <= 1'b0;
    end else begin
      if (td_done) begin
        fence_left = send_fmt + send_sched - int'(send_sent);
        fence_seen++;
      end else if (send_sent && (fence_left > 0)) begin
        fence_left--;
      end
      if ((fence_left > 0) && (dut.u_cmd.cmd_state_q == 0))
        fail("teardown ended before the send fence");
      if (fence_left == 0) fence_left = -1;
      send_sched = send_sched - int'(send_take);
      send_fmt   = send_fmt + int'(send_take) - int'(send_sent);
      if ((send_sched < 12) && ($urandom_range(0, 99) < 30)) send_sched++;
      send_queued <= 8'(send_sched);
      send_take   <= (send_sched > 0) && ($urandom_range(0, 99) < 40);
      send_sent   <= (send_fmt > 0) && ($urandom_range(0, 99) < 35);
    end
  end

  function automatic conn_args_t random_args(int conn);
    conn_args_t a;
    a.conn    = conn;
    a.gen     = 8'($urandom());
    a.ordered = 1'($urandom());
    a.unsync  = ($urandom_range(0, 3) == 0);
    a.remote  = $urandom();
    a.label   = 20'($urandom());
    a.weight  = 4'($urandom());
    case ($urandom_range(
        0, 3
    ))
      0: a.data_win = 11'(DATA_WIN);
      1: a.data_win = 11'd1;
      default: a.data_win = 11'($urandom_range(1, DATA_WIN));
    endcase
    case ($urandom_range(
        0, 3
    ))
      0: a.req_win = 9'(REQ_WIN);
      1: a.req_win = 9'd1;
      default: a.req_win = 9'($urandom_range(1, REQ_WIN));
    endcase
    for (int i = 0; i < 8; i++)
    a.seq[i] = 24'(($urandom_range(0, 1) != 0) ? $urandom() : 24'hFFFFF0);
    return a;
  endfunction

  task automatic write_args(conn_args_t a);
    wr(REG_CMD_ARG0, {6'd0, a.unsync, a.ordered, a.gen, 2'd0, 14'(a.conn)});
    wr(REG_CMD_ARG1, a.remote);
    wr(REG_CMD_ARG2, {4'd0, a.weight, 4'd0, a.label});
    wr(REG_CMD_ARG3, {7'd0, a.req_win, 5'd0, a.data_win});
    for (int i = 0; i < 8; i++) wr(REG_CMD_ARG4 + 16'(4 * i), {8'd0, a.seq[i]});
  endtask

  task automatic wait_cmd(output logic [31:0] status);
    int polls;
    polls = 0;
    do begin
      rd(REG_CMD_STATUS, status);
      polls++;
      check(polls < 200, "command never finished");
    end while (status[0]);
  endtask

  function automatic tx_ctx_t expected_tx(conn_args_t a, sched_state_e sched);
    tx_ctx_t t;
    t                     = '0;
    t.state               = CONN_OPEN;
    t.gen                 = a.gen;
    t.ordered             = a.ordered;
    t.remote_cid          = a.remote;
    t.flow_label          = a.label;
    t.weight              = a.weight;
    t.req_win             = a.req_win;
    t.data_win            = a.data_win;
    t.next_rsn            = a.seq[0];
    t.win[WIN_REQ].next   = a.seq[1];
    t.win[WIN_REQ].una    = a.seq[1];
    t.win[WIN_DATA].next  = a.seq[2];
    t.win[WIN_DATA].una   = a.seq[2];
    t.win[WIN_PDATA].next = a.seq[6];
    t.win[WIN_PDATA].una  = a.seq[6];
    t.sched               = sched;
    t.oldest_unacked_rsn  = a.seq[0];
    return t;
  endfunction

  function automatic rx_ctx_t expected_rx(conn_args_t a);
    rx_ctx_t r;
    r            = '0;
    r.state      = a.unsync ? CONN_UNSYNC : CONN_OPEN;
    r.gen        = a.gen;
    r.ordered    = a.ordered;
    r.remote_cid = a.remote;
    r.req_win    = a.req_win;
    r.data_win   = a.data_win;
    r.data_base  = a.seq[5];
    r.req_base   = a.seq[4];
    r.exp_rsn    = a.seq[3];
    r.ans_v      = 1;
    r.ans_next   = a.seq[3];
    r.pdata_base = a.seq[7];
    r.echo_psn   = a.seq[5] - 1;
    r.echo_win   = WIN_DATA;
    return r;
  endfunction

  // Scheduler state left by a previous use, which setup keeps
  task automatic scramble_sched(int conn);
    tx_ctx_t t;
    t = tx_ctx_t'(u_tctx.mem[conn]);
    t.sched = sched_state_e'($urandom_range(0, 4));
    u_tctx.mem[conn] = t;
  endtask

  // Lists and bitmaps of a connection in use, as a query finds them
  task automatic scramble_busy(int conn);
    tx_ctx_t t;
    rx_ctx_t r;
    t                          = tx_ctx_t'(u_tctx.mem[conn]);
    t.push_q.valid             = ($urandom_range(0, 7) == 0);
    t.pull_q.valid             = ($urandom_range(0, 7) == 0);
    t.pdata_q.valid            = ($urandom_range(0, 7) == 0);
    t.win[WIN_REQ].out.valid   = ($urandom_range(0, 7) == 0);
    t.win[WIN_DATA].out.valid  = ($urandom_range(0, 7) == 0);
    t.win[WIN_PDATA].out.valid = ($urandom_range(0, 7) == 0);
    t.sched                    = sched_state_e'($urandom_range(0, 4));
    u_tctx.mem[conn]           = t;
    if ($urandom_range(0, 1) == 0) begin
      u_rctx.mem[conn][BITMAP_W-1:0] = '0;
    end else begin
      u_rctx.mem[conn][$urandom_range(0, BITMAP_W-1)] = 1'b1;
    end
    r                                             = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
    r.rnr_block                                   = r.ordered && ($urandom_range(0, 3) == 0);
    u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)] = r;
  endtask

  task automatic do_setup(conn_args_t a);
    logic [31:0] status;
    rue_result_t exp;
    tx_ctx_t t;
    rx_ctx_t r;
    sched_state_e sched;
    sched_seen.delete();
    rue_seen.delete();
    t = tx_ctx_t'(u_tctx.mem[a.conn]);
    sched = t.sched;
    write_args(a);
    wr(REG_CMD, 32'(CMD_SETUP));
    wait_cmd(status);
    check(status[2:0] == 3'b010 && status[9:8] == 2'(CMD_SETUP), $sformatf("setup status %h", status
          ));
    t = tx_ctx_t'(u_tctx.mem[a.conn]);
    check(t == expected_tx(a, sched), "setup tx context");
    r = rx_ctx_t'(u_rctx.mem[a.conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
    check(r == expected_rx(a), "setup rx context");
    check(u_rctx.mem[a.conn][BITMAP_W-1:0] == '0, "setup rx bitmaps");
    exp            = '0;
    exp.conn       = conn_t'(a.conn);
    exp.cwnd       = 22'(a.data_win) << 10;
    if (exp.cwnd > shadow[REG_RUE_CWND_MAX][21:0]) exp.cwnd = shadow[REG_RUE_CWND_MAX][21:0];
    else if (exp.cwnd < shadow[REG_RUE_CWND_MIN][21:0]) exp.cwnd = shadow[REG_RUE_CWND_MIN][21:0];
    exp.flow_label = a.label;
    check((sched_seen.size() == 1) && (sched_seen[0] == exp), "scheduler setup");
    check((rue_seen.size() == 1) && (rue_seen[0] == exp), "rate-update setup");
  endtask

  // A setup of a connection that is not closed on both sides changes nothing
  task automatic do_setup_refused(conn_args_t a);
    logic [31:0] status;
    logic [$bits(tx_ctx_t)-1:0] tx_old;
    logic [RX_CTX_W-1:0] rx_old;
    sched_seen.delete();
    rue_seen.delete();
    tx_old = u_tctx.mem[a.conn];
    rx_old = u_rctx.mem[a.conn];
    write_args(a);
    wr(REG_CMD, 32'(CMD_SETUP));
    expect_cmd_error(a.conn, int'(CMD_SETUP), 3, 1);
    wait_cmd(status);
    check(status[2:0] == 3'b110 && status[7:4] == 4'd3 && status[9:8] == 2'(CMD_SETUP), $sformatf(
          "wrong-state setup status %h", status));
    check(u_tctx.mem[a.conn] == tx_old, "refused setup changed the tx context");
    check(u_rctx.mem[a.conn] == rx_old, "refused setup changed the rx context");
    check((sched_seen.size() == 0) && (rue_seen.size() == 0),
          "refused setup reached the scheduler or the rate-update engine");
  endtask

  // Expected query words, from the context words as stored
  task automatic do_query(int conn);
    logic [31:0] status, q0, q1, q2, q3, q4, want0;
    tx_ctx_t t;
    rx_ctx_t r;
    bit tx_idle, rx_idle;
    wr(REG_CMD_ARG0, 32'(conn));
    wr(REG_CMD, 32'(CMD_QUERY));
    wait_cmd(status);
    check(status[2:0] == 3'b010 && status[9:8] == 2'(CMD_QUERY), $sformatf("query status %h", status
          ));
    rd(REG_QUERY0, q0);
    rd(REG_QUERY1, q1);
    rd(REG_QUERY2, q2);
    rd(REG_QUERY3, q3);
    rd(REG_QUERY4, q4);
    t = tx_ctx_t'(u_tctx.mem[conn]);
    r = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
    tx_idle = !t.push_q.valid && !t.pull_q.valid && !t.pdata_q.valid && !t.win[WIN_REQ].out.valid &&
        !t.win[WIN_DATA].out.valid && !t.win[WIN_PDATA].out.valid;
    rx_idle = 1;
    for (int b = 0; b < BITMAP_W; b++) if (u_rctx.mem[conn][b]) rx_idle = 0;
    if (r.rnr_block) rx_idle = 0;
    want0 = '0;
    want0[1:0] = t.state;
    want0[3:2] = r.state;
    want0[4] = t.ordered;
    want0[5] = rx_idle;
    want0[6] = tx_idle;
    want0[10:8] = t.sched;
    want0[23:16] = t.gen;
    want0[31:24] = r.gen;
    check(q0 == want0, $sformatf("query0 %h expected %h", q0, want0));
    check(q1 == {8'd0, r.exp_rsn}, "query1");
    check(q2 == {8'd0, r.req_base}, "query2");
    check(q3 == {8'd0, r.data_base}, "query3");
    check(q4 == {8'd0, r.pdata_base}, "query4");
  endtask

  // A connection closed on both sides only moves to the next generation.
  // Any other one is walked and closed.
  task automatic do_teardown(int conn);
    logic [31:0] status;
    logic [RX_CTX_W-1:0] old_word;
    tx_ctx_t t;
    rx_ctx_t r;
    bit closed;
    int seen;
    old_word = u_rctx.mem[conn];
    t = tx_ctx_t'(u_tctx.mem[conn]);
    r = rx_ctx_t'(old_word[RX_CTX_W-1-:$bits(rx_ctx_t)]);
    closed = (t.state == CONN_CLOSED) && (r.state == CONN_CLOSED);
    seen = td_seen;
    wr(REG_CMD_ARG0, 32'(conn));
    wr(REG_CMD, 32'(CMD_TEARDOWN));
    wait_cmd(status);
    check(status[2:1] == 2'b01 && status[9:8] == 2'(CMD_TEARDOWN), $sformatf(
          "teardown status %h", status));
    r.state     = CONN_CLOSED;
    r.gen       = r.gen + 1;
    r.rnr_block = 0;
    check(u_rctx.mem[conn] == {r, old_word[BITMAP_W-1:0]}, "teardown rx context");
    if (closed) begin
      t.gen = t.gen + 1;
      check(td_seen == seen, "teardown of a closed connection walked its lists");
      check(tx_ctx_t'(u_tctx.mem[conn]) == t, "teardown of a closed connection, tx context");
      td_closed_seen++;
    end else begin
      check((td_seen == seen + 1) && (int'(td_last) == conn), "teardown walk request");
    end
  endtask

  // ===========================================================================
  // Events and statistics
  // ===========================================================================

  err_evt_t evt_model [MODEL_SRCS] [$];
  bit       evt_on;
  int       evt_pct;
  longint   stat_model[    ST_NUM];
  bit       stat_on;

  always @(posedge clk) begin
    for (int s = 0; s < ERR_SRCS; s++) begin
      if (evt_on && ($urandom_range(0, 999) < evt_pct)) begin
        err_valid[s] <= 1'b1;
        err_evt[s]   <= err_evt_t'($urandom());
      end else begin
        err_valid[s] <= 1'b0;
      end
    end
    stat_inc <= stat_on ? {$urandom(), $urandom(), $urandom(), $urandom()} : '0;
    if (rst_n) begin
      for (int s = 0; s < ERR_SRCS; s++) begin
        if (err_valid[s]) evt_model[s].push_back(err_evt[s]);
      end
      for (int i = 0; i < ST_NUM; i++) begin
        for (int s = 0; s < STAT_SRCS; s++) stat_model[i] += longint'(stat_inc[s][i]);
      end
    end
  end

  // Command refusals join the model as the register block's own sources;
  // the info field holds the command and the reason
  task automatic expect_cmd_error(int conn, int op, int code, bit late = 0);
    err_evt_t e;
    e.kind = EVT_CMD_ERR;
    e.conn = conn_t'(conn);
    e.info = {8'd0, 4'(code), 2'(op)};
    evt_model[late?SRC_STATE : SRC_WRITE].push_back(e);
  endtask

  // An event must be the oldest of one source; with drops allowed, any
  // younger event of that source may match, and older ones are discarded
  task automatic match_event(err_evt_t e, bit allow_drop);
    bit found;
    found = 0;
    for (int s = 0; s < MODEL_SRCS && !found; s++) begin
      if (allow_drop) begin
        for (int k = 0; k < evt_model[s].size(); k++) begin
          if (!found && (evt_model[s][k] == e)) begin
            for (int j = 0; j <= k; j++) void'(evt_model[s].pop_front());
            found = 1;
          end
        end
      end else if ((evt_model[s].size() != 0) && (evt_model[s][0] == e)) begin
        void'(evt_model[s].pop_front());
        found = 1;
      end
    end
    check(found, $sformatf("event %h not expected", e));
  endtask

  task automatic drain_events(bit allow_drop);
    logic [31:0] count, data;
    int rounds;
    rounds = 0;
    rd(REG_EVT_COUNT, count);
    while (count[6:0] != 0) begin
      for (int n = 0; n < int'(count[6:0]); n++) begin
        rd(REG_EVT_DATA, data);
        match_event(err_evt_t'(data), allow_drop);
      end
      rounds++;
      check(rounds < 4, "event queue keeps refilling");
      rd(REG_EVT_COUNT, count);
    end
    rd(REG_EVT_DATA, data);
    check(data == 0, "empty event queue read");
    if (allow_drop) begin
      for (int s = 0; s < MODEL_SRCS; s++) evt_model[s].delete();
    end
    for (int s = 0; s < MODEL_SRCS; s++) begin
      check(evt_model[s].size() == 0, $sformatf("source %0d events lost", s));
    end
  endtask

  task automatic check_stats();
    logic [31:0] lo, hi;
    repeat (4) @(posedge clk);
    for (int i = 0; i < ST_NUM; i++) begin
      rd(REG_STAT_BASE + 16'(8 * i), lo);
      rd(REG_STAT_BASE + 16'(8 * i + 4), hi);
      check({hi, lo} == 64'(stat_model[i]), $sformatf(
            "stat %0d read %h%h expected %h", i, hi, lo, stat_model[i]));
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic init_inputs();
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    bready = 1;
    rready = 1;
    tx_init = 0;
    rx_init = 0;
    tmr_init = 0;
    rue_init = 0;
    err_valid = '0;
    err_evt = '0;
    stat_inc = '0;
  endtask

  task automatic reset_models();
    for (int s = 0; s < MODEL_SRCS; s++) evt_model[s].delete();
    for (int i = 0; i < ST_NUM; i++) stat_model[i] = 0;
  endtask

  task automatic release_init();
    fork
      begin
        repeat ($urandom_range(5, 60)) @(posedge clk);
        tx_init <= 1;
      end
      begin
        repeat ($urandom_range(5, 60)) @(posedge clk);
        rx_init <= 1;
      end
      begin
        repeat ($urandom_range(5, 60)) @(posedge clk);
        tmr_init <= 1;
      end
      begin
        repeat ($urandom_range(5, 60)) @(posedge clk);
        rue_init <= 1;
      end
    join
  endtask

  initial begin
    logic [31:0] value, status;
    logic       [1:0] resp;
    conn_args_t       args  [NUM_CONN];
    bit               is_set[NUM_CONN];
    failed   = 0;
    no_delay = 0;
    cycle    = 0;
    checks   = 0;
    bp_pct   = 0;
    td_seen  = 0;
    td_closed_seen = 0;
    evt_on   = 0;
    evt_pct  = 0;
    stat_on  = 0;
    free_count = 13'd200;
    init_inputs();
    reset_models();
    build_reg_table();
    shadow_reset();
    for (int c = 0; c < NUM_CONN; c++) is_set[c] = 0;

    // Reset; a command in the first cycle after it is refused while the
    // stores initialize
    rst_n = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n    = 1;
    no_delay = 1;
    wr(REG_CMD, 32'(CMD_SETUP));
    no_delay = 0;
    expect_cmd_error(0, int'(CMD_SETUP), 1);
    rd(REG_CMD_STATUS, status);
    check(status[2:0] == 3'b100 && status[7:4] == 4'd1, $sformatf("init refusal %h", status));
    rd(REG_STATUS, value);
    check(value[0] == 1 && value[28:16] == 13'd200, $sformatf("status %h", value));
    check_readonly_regs(1);

    // Identification and defaults
    rd(REG_ID, value);
    check(value == HRM_ID_VALUE, "id");
    rd(REG_BUILD, value);
    check(value == {14'(MTU), 2'd0, 4'd5, 4'd6, 4'd8, 4'd6}, $sformatf("build %h", value));
    check_all_regs();

    // Unmapped addresses, 0x054 among them
    axi_read(16'h0060, value, resp);
    check(resp == 2'b10, "unmapped read");
    axi_read(16'h0054, value, resp);
    check(resp == 2'b10 && value == 0, "read of 0x054");
    axi_write(16'h0054, 32'h1234, 4'hF, resp);
    check(resp == 2'b10, "write of 0x054");
    axi_read(16'h0164, value, resp);
    check(resp == 2'b10, "read past REG_QUERY4");
    axi_write(16'h0130, 32'h1234, 4'hF, resp);
    check(resp == 2'b10, "write past REG_CMD_ARG11");
    axi_write(16'h0600, 32'h1234, 4'hF, resp);
    check(resp == 2'b10, "unmapped write");
    axi_read(REG_STAT_BASE + 16'(8 * ST_NUM), value, resp);
    check(resp == 2'b10, "read past the statistics");
    axi_write(REG_ID, 32'h1234, 4'hF, resp);
    check(resp == 2'b00, "read-only write");
    rd(REG_ID, value);
    check(value == HRM_ID_VALUE, "id after write");

    // Random register traffic with backpressure
    bp_pct = 30;
    random_reg_writes(1000);
    check_all_regs();

    // Partial strobes keep the bytes not written
    wr(REG_IRQ_ENABLE, 32'h7);
    axi_write(REG_IRQ_ENABLE, 32'h0, 4'b1110, resp);
    check(resp == 2'b00, $sformatf("partial write of REG_IRQ_ENABLE answered %0d", resp));
    rd(REG_IRQ_ENABLE, value);
    check(value == 32'h7, $sformatf("REG_IRQ_ENABLE %h after a write without byte 0", value));
    axi_write(REG_IRQ_ENABLE, 32'hFFFF_FF02, 4'b0001, resp);
    rd(REG_IRQ_ENABLE, value);
    check(value == 32'h2, $sformatf("REG_IRQ_ENABLE %h after a write of byte 0 alone", value));
    wr(REG_ACK_DELAY, 32'h1234_5678);
    axi_write(REG_ACK_DELAY, 32'hAABB_CCDD, 4'b1010, resp);
    rd(REG_ACK_DELAY, value);
    check(value == 32'hAA34_CC78, $sformatf("REG_ACK_DELAY %h after a write of bytes 1 and 3",
                                            value));
    wr(REG_CMD_ARG1, 32'h1122_3344);
    axi_write(REG_CMD_ARG1, 32'h5566_7788, 4'b0110, resp);
    rd(REG_CMD_ARG1, value);
    check(value == 32'h1166_7744, $sformatf("REG_CMD_ARG1 %h after a write of bytes 1 and 2",
                                            value));
    shadow[REG_IRQ_ENABLE] = 32'h2;
    shadow[REG_ACK_DELAY]  = 32'hAA34_CC78;
    shadow[REG_CMD_ARG1]   = 32'h1166_7744;
    check_all_regs();

    // A zero reserve or pull cap reads back as the build value
    wr(REG_RESERVE, 32'h0);
    wr(REG_PULL_CAP, 32'h0);
    shadow[REG_RESERVE]  = 32'(POOL / 8);
    shadow[REG_PULL_CAP] = 32'(POOL / 2);
    check_all_regs();
    release_init();
    rd(REG_STATUS, value);
    check(value[4:0] == 5'b11110, $sformatf("status after init %h", value));

    // Setup, query and teardown; a setup of a connection in use is refused
    for (int n = 0; n < 48; n++) begin
      int conn;
      conn = $urandom_range(0, NUM_CONN - 1);
      if ((n % 6) == 5) begin
        for (int c = 0; c < NUM_CONN; c++) if (is_set[c]) conn = c;
      end
      case ($urandom_range(
          0, 3
      ))
        0, 1: begin
          if (is_set[conn]) begin
            do_setup_refused(random_args(conn));
          end else begin
            args[conn] = random_args(conn);
            scramble_sched(conn);
            do_setup(args[conn]);
            is_set[conn] = 1;
          end
        end
        2: begin
          if (is_set[conn]) scramble_busy(conn);
          do_query(conn);
        end
        default: begin
          if (is_set[conn]) begin
            do_teardown(conn);
            do_query(conn);
            is_set[conn] = 0;
          end
        end
      endcase
    end

    // Each side in every state other than closed makes a setup fail
    for (int k = 0; k < 6; k++) begin
      int conn;
      tx_ctx_t t;
      rx_ctx_t r;
      conn = NUM_CONN - 1 - k;
      if (is_set[conn]) begin
        do_teardown(conn);
        is_set[conn] = 0;
      end
      t = tx_ctx_t'(u_tctx.mem[conn]);
      r = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
      case (k)
        0: t.state = CONN_OPEN;
        1: t.state = CONN_ERROR;
        2: t.state = CONN_UNSYNC;
        3: r.state = CONN_OPEN;
        4: r.state = CONN_UNSYNC;
        default: r.state = CONN_ERROR;
      endcase
      u_tctx.mem[conn] = t;
      u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)] = r;
      scramble_busy(conn);
      do_setup_refused(random_args(conn));
      do_query(conn);
      t = tx_ctx_t'(u_tctx.mem[conn]);
      r = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
      t.state = CONN_CLOSED;
      r.state = CONN_CLOSED;
      u_tctx.mem[conn] = t;
      u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)] = r;
      args[conn] = random_args(conn);
      do_setup(args[conn]);
      is_set[conn] = 1;
    end

    // Teardown of a closed connection, twice, and of one closed on one side
    for (int k = 0; k < 8; k++) begin
      int conn;
      tx_ctx_t t;
      rx_ctx_t r;
      conn = $urandom_range(0, NUM_CONN - 8);
      if (is_set[conn]) begin
        do_teardown(conn);
        is_set[conn] = 0;
      end
      scramble_busy(conn);
      do_teardown(conn);
      do_teardown(conn);
      if (k >= 4) begin
        t = tx_ctx_t'(u_tctx.mem[conn]);
        r = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
        if (k[0]) t.state = conn_state_e'($urandom_range(1, 3));
        else r.state = conn_state_e'($urandom_range(1, 3));
        u_tctx.mem[conn] = t;
        u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)] = r;
        do_teardown(conn);
      end
      do_query(conn);
    end
    check(td_closed_seen >= 16, $sformatf("only %0d teardowns of closed connections", td_closed_seen
          ));

    // Teardown of an open ordered connection in the RNR block with its
    // bitmaps clear: the closed receive side is out of the block and reads
    // idle
    begin
      int conn;
      rx_ctx_t r;
      logic [31:0] q0;
      conn = 2;
      if (is_set[conn]) begin
        do_teardown(conn);
        is_set[conn] = 0;
      end
      args[conn] = random_args(conn);
      args[conn].ordered = 1;
      args[conn].unsync = 0;
      do_setup(args[conn]);
      r = rx_ctx_t'(u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)]);
      r.rnr_block = 1;
      r.rnr_rsn = r.exp_rsn;
      u_rctx.mem[conn][RX_CTX_W-1-:$bits(rx_ctx_t)] = r;
      do_teardown(conn);
      do_query(conn);
      rd(REG_QUERY0, q0);
      check(q0[5], $sformatf("query0 %h of a connection torn down in the RNR block", q0));
    end

    drain_events(0);

    // Refusals at the write: busy, then arguments out of range. The
    // teardown of an open connection is busy for its walk.
    args[3] = args[NUM_CONN-1];
    write_args(args[3]);
    wr(REG_CMD, 32'(CMD_TEARDOWN));
    wr(REG_CMD, 32'(CMD_QUERY));
    expect_cmd_error(NUM_CONN - 1, int'(CMD_QUERY), 2);
    rd(REG_CMD_STATUS, status);
    check(status[2] && status[7:4] == 4'd2, $sformatf("busy refusal %h", status));
    wait_cmd(status);
    is_set[NUM_CONN-1] = 0;
    check(status[9:8] == 2'(CMD_TEARDOWN), $sformatf("last accepted command %h", status));
    args[3] = random_args(3);
    write_args(args[3]);
    wr(REG_CMD, 32'd3);
    expect_cmd_error(3, 3, 4);
    rd(REG_CMD_STATUS, status);
    check(status[2:0] == 3'b110 && status[7:4] == 4'd4 && status[9:8] == 2'(CMD_TEARDOWN),
          $sformatf("opcode refusal %h", status));
    wr(REG_CMD_ARG0, 32'(NUM_CONN + 5));
    for (int op = 0; op < 3; op++) begin
      wr(REG_CMD, 32'(op));
      expect_cmd_error(NUM_CONN + 5, op, 4);
      rd(REG_CMD_STATUS, status);
      check(status[2:0] == 3'b110 && status[7:4] == 4'd4, $sformatf("range refusal %h", status));
    end
    begin
      logic [31:0] bad_win[5];
      logic [$bits(tx_ctx_t)-1:0] tx_old;
      logic [RX_CTX_W-1:0] rx_old;
      bad_win[0] = {7'd0, 9'd1, 5'd0, 11'd0};
      bad_win[1] = {7'd0, 9'd1, 5'd0, 11'(DATA_WIN + 1)};
      bad_win[2] = {7'd0, 9'd0, 5'd0, 11'd1};
      bad_win[3] = {7'd0, 9'(REQ_WIN + 1), 5'd0, 11'd1};
      bad_win[4] = 32'hFFFF_FFFF;
      args[3] = random_args(3);
      write_args(args[3]);
      tx_old = u_tctx.mem[3];
      rx_old = u_rctx.mem[3];
      foreach (bad_win[k]) begin
        wr(REG_CMD_ARG3, bad_win[k]);
        wr(REG_CMD, 32'(CMD_SETUP));
        expect_cmd_error(3, int'(CMD_SETUP), 4);
        rd(REG_CMD_STATUS, status);
        check(status[2:0] == 3'b110 && status[7:4] == 4'd4, $sformatf(
              "window refusal %h for %h", status, bad_win[k]));
      end
      check((u_tctx.mem[3] == tx_old) && (u_rctx.mem[3] == rx_old), "refused setup wrote");
      // Windows matter to a setup only
      wr(REG_CMD_ARG3, 32'd0);
      do_query(3);
    end

    drain_events(0);

    // A command written while a refused setup runs is refused as busy, or
    // runs after it
    for (int k = 0; k < 12; k++) begin
      conn_args_t a;
      int conn;
      conn = 0;
      for (int c = 0; c < NUM_CONN; c++) if (is_set[c]) conn = c;
      a = random_args(conn);
      write_args(a);
      wr(REG_CMD, 32'(CMD_SETUP));
      expect_cmd_error(conn, int'(CMD_SETUP), 3, 1);
      no_delay = 1;
      repeat (k) @(posedge clk);
      wr(REG_CMD, 32'(CMD_QUERY));
      no_delay = 0;
      wait_cmd(status);
      if (status[9:8] == 2'(CMD_QUERY)) begin
        check(status[2:0] == 3'b010, $sformatf("query after refused setup %h", status));
      end else begin
        expect_cmd_error(conn, int'(CMD_QUERY), 2);
        check(status[2:1] == 2'b11 && (status[7:4] == 4'd2 || status[7:4] == 4'd3), $sformatf(
              "busy refusal during a refused setup %h", status));
      end
    end

    // Event queue and interrupt; the random writes may have left enables set
    wr(REG_IRQ_ENABLE, 32'h0);
    rd(REG_IRQ_STATUS, value);
    check(value[2:0] == 3'b101, $sformatf("irq status %h", value));
    check(!irq, "irq while disabled");
    wr(REG_IRQ_ENABLE, 32'h1);
    repeat (3) @(posedge clk);
    check(irq, "event irq");
    drain_events(0);
    wr(REG_IRQ_STATUS, 32'h7);
    repeat (3) @(posedge clk);
    check(!irq, "irq after clear");
    evt_pct = 20;
    evt_on  = 1;
    repeat (400) @(posedge clk);
    evt_on = 0;
    repeat (20) @(posedge clk);
    check(irq, "irq after events");
    rd(REG_EVT_COUNT, value);
    check(value[31] == 0, "overflow without a burst");

    // The event bit is a level: a write of one leaves it, draining clears it
    wr(REG_IRQ_STATUS, 32'h1);
    rd(REG_IRQ_STATUS, value);
    check(value[0], "event bit cleared by a write while events are queued");
    drain_events(0);
    rd(REG_IRQ_STATUS, value);
    check(!value[0], "event bit set with the queue empty");
    repeat (3) @(posedge clk);
    check(!irq, "event irq with the queue empty");

    // The 65th event finds the queue full, is dropped at once and flags
    // the overflow
    wr(REG_IRQ_STATUS, 32'h7);
    for (int k = 0; k < 65; k++) begin
      wr(REG_CMD_ARG0, 32'(k));
      wr(REG_CMD, 32'd3);
      if (k < 64) expect_cmd_error(k, 3, 4);
    end
    repeat (5) @(posedge clk);
    rd(REG_EVT_COUNT, value);
    check(value == 32'h8000_0040, $sformatf("event count %h after 65 refusals", value));
    rd(REG_IRQ_STATUS, value);
    check(value[2:0] == 3'b111, $sformatf("irq status %h with the queue overflowed", value));
    drain_events(0);
    repeat (20) @(posedge clk);
    rd(REG_EVT_COUNT, value);
    check(value == 32'h8000_0000, $sformatf("event count %h after the drain", value));
    wr(REG_IRQ_STATUS, 32'h2);
    rd(REG_EVT_COUNT, value);
    check(value == 0, $sformatf("event count %h after the overflow clear", value));

    // Overflow with bursts on every source
    evt_pct = 1000;
    evt_on  = 1;
    repeat (200) @(posedge clk);
    evt_on = 0;
    repeat (20) @(posedge clk);
    rd(REG_EVT_COUNT, value);
    check(value[31] && value[6:0] == 7'd64, $sformatf("overflow count %h", value));
    drain_events(1);
    wr(REG_IRQ_ENABLE, 32'h2);
    wr(REG_IRQ_STATUS, 32'h1);
    repeat (3) @(posedge clk);
    check(irq, "overflow irq");
    wr(REG_IRQ_STATUS, 32'h2);
    repeat (3) @(posedge clk);
    check(!irq, "overflow irq after clear");

    // Statistics
    for (int n = 0; n < 4; n++) begin
      stat_on = 1;
      repeat ($urandom_range(50, 400)) @(posedge clk);
      stat_on = 0;
      check_stats();
    end
`ifndef VERILATOR
    // Carry into the high word
    for (int i = 0; i < ST_NUM; i++) begin
      dut.u_stat.lo_q[i] = 32'hFFFF_FF00;
      stat_model[i] = (stat_model[i] & 64'hFFFF_FFFF_0000_0000) | 64'hFFFF_FF00;
    end
    stat_on = 1;
    repeat (100) @(posedge clk);
    stat_on = 0;
    check_stats();
`endif

    // Reset in mid-command, then a write in the first cycle after it
    args[7] = random_args(7);
    write_args(args[7]);
    fork
      wr(REG_CMD, 32'(CMD_TEARDOWN));
    join_none
    repeat (12) @(posedge clk);
    #1 rst_n = 0;
    disable fork;
    // The stores' init sweep closes every connection
    for (int c = 0; c < NUM_CONN; c++) begin
      u_tctx.mem[c] = '0;
      u_rctx.mem[c] = '0;
    end
    init_inputs();
    reset_models();
    shadow_reset();
    for (int c = 0; c < NUM_CONN; c++) is_set[c] = 0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n    = 1;
    no_delay = 1;
    wr(REG_RTO_MIN, 32'd777);
    no_delay = 0;
    shadow[REG_RTO_MIN] = 32'd777;
    rd(REG_CMD_STATUS, status);
    check(status == 0, $sformatf("command status after reset %h", status));
    check_all_regs();
    check_readonly_regs(0);
    release_init();
    args[9] = random_args(9);
    do_setup(args[9]);
    is_set[9] = 1;
    do_query(9);
    do_setup_refused(random_args(9));
    drain_events(0);

    // Teardowns behind a busy send path. Connection 9 is still open, so a
    // pick of it is torn down without a setup.
    for (int k = 0; k < 8; k++) begin
      int conn;
      conn = $urandom_range(0, NUM_CONN - 1);
      if ((k != 0) && !is_set[conn]) begin
        args[conn] = random_args(conn);
        do_setup(args[conn]);
      end
      do_teardown(conn);
      is_set[conn] = 0;
    end
    check(fence_seen > 10, $sformatf("only %0d teardown fences", fence_seen));

    $display("%0d checks, %0d teardown fences", checks, fence_seen);
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
