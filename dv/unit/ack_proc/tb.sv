// =============================================================================
// tb.sv : acknowledgment processor unit testbench
// =============================================================================

module tb;
  import hrm_pkg::*;

  localparam int unsigned NUM_CONN = 16;
  localparam int unsigned POOL = 1024;
  localparam int unsigned DATA_WIN = 128;
  localparam int unsigned REQ_WIN = 32;
  localparam int unsigned JOBS = 16;
  localparam int unsigned MAX_CYCLES = 3000000;
  localparam int unsigned HDR_W = HDR_EACK_B * 8;
  localparam int unsigned NUM_LISTS = 6;

  // ===========================================================================
  // Clock, reset and DUT
  // ===========================================================================

  logic clk;
  logic rst_n;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  cfg_t            cfg;
  logic [TS_W-1:0] ts;
  logic rx_valid, rx_ready;
  rx_ctrl_t rx;
  logic done_valid, done_ready;
  tx_done_t done;
  logic td_valid, td_ready, td_done;
  conn_t td_conn;
  logic ctx_req_valid, ctx_req_ready, ctx_rsp_valid, ctx_wr_valid;
  ctx_op_e ctx_req_op;
  conn_t ctx_req_conn, ctx_wr_conn;
  tx_ctx_t ctx_req_wdata, ctx_rsp_data, ctx_wr_data;
  logic [$bits(tx_ctx_t)-1:0] ctx_rsp_bits;
  logic st_rd_valid, st_rd_ready, st_rsp_valid;
  desc_t                            st_rd_desc;
  logic  [$bits(desc_static_t)-1:0] st_rsp_bits;
  logic psn_rd_valid, psn_rd_ready, psn_rsp_valid;
  desc_t                         psn_rd_desc;
  logic  [$bits(desc_psn_t)-1:0] psn_rsp_bits;
  logic lk_rd_valid, lk_rd_ready, lk_rsp_valid;
  desc_t              lk_rd_desc;
  logic  [DESC_W+1:0] lk_rsp_bits;
  logic rl_rd_valid, rl_rd_self, rl_rsp_valid;
  desc_t rl_rd_desc, rl_rsp_next;
  desc_kind_e rl_rsp_kind;
  logic time_rd_valid, time_rd_ready, time_rsp_valid;
  logic [$bits(desc_time_t)-1:0] time_rsp_bits;
  desc_t time_rd_desc;
  logic pick_valid, sent_valid;
  desc_t pick_desc, sent_desc;
  logic cpl_valid, cpl_ready;
  cpl_evt_t cpl;
  logic retx_valid, retx_ready;
  retx_req_t retx;
  logic conv_valid;
  desc_t conv_desc;
  desc_conv_t conv;
  logic wake_valid, wake_ready;
  logic rs_wake_valid;
  conn_t rs_wake_conn;
  conn_t wake_conn;
  logic rue_valid, rue_ready;
  rue_evt_t rue;
  logic ctrl_valid, ctrl_ready;
  ctrl_pkt_t ctrl;
  logic tmr_valid, tmr_ready;
  tmr_cmd_t tmr;
  logic exp_valid, exp_ready;
  tmr_exp_t exp_evt;
  logic ref_valid, ref_ready;
  ref_msg_t              ref_msg;
  logic                  err_valid;
  err_evt_t              err;
  logic     [ST_NUM-1:0] stat_inc;
  logic                  ack_err_valid;
  err_evt_t              ack_err;
  logic     [ST_NUM-1:0] ack_stat_inc;

  // rx_ctx of a retry limit: every lock answers with an open receive side
  // of the model's generation, and the write must close it in error
  localparam int unsigned RX_CTX_W = rx_word_bits(REQ_WIN, DATA_WIN);
  logic                rctx_req_valid;
  ctx_op_e             rctx_req_op;
  conn_t               rctx_req_conn;
  logic [RX_CTX_W-1:0] rctx_req_wdata;
  logic                rctx_rsp_valid;
  logic [RX_CTX_W-1:0] rctx_rsp_data;
  logic                rctx_wr_valid;
  conn_t               rctx_wr_conn;
  logic [RX_CTX_W-1:0] rctx_wr_data;

  assign ctx_rsp_data = tx_ctx_t'(ctx_rsp_bits);

  hrm_ack_proc #(
      .NUM_CONN(NUM_CONN),
      .POOL    (POOL),
      .DATA_WIN(DATA_WIN),
      .REQ_WIN (REQ_WIN),
      .JOBS    (JOBS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .ts_i            (ts),
      .rx_valid_i      (rx_valid),
      .rx_ready_o      (rx_ready),
      .rx_i            (rx),
      .done_valid_i    (done_valid),
      .done_ready_o    (done_ready),
      .done_i          (done),
      .td_valid_i      (td_valid),
      .td_ready_o      (td_ready),
      .td_conn_i       (td_conn),
      .td_done_o       (td_done),
      .ctx_req_valid_o (ctx_req_valid),
      .ctx_req_ready_i (ctx_req_ready),
      .ctx_req_op_o    (ctx_req_op),
      .ctx_req_conn_o  (ctx_req_conn),
      .ctx_req_wdata_o (ctx_req_wdata),
      .ctx_rsp_valid_i (ctx_rsp_valid),
      .ctx_rsp_data_i  (ctx_rsp_data),
      .ctx_wr_valid_o  (ctx_wr_valid),
      .ctx_wr_conn_o   (ctx_wr_conn),
      .ctx_wr_data_o   (ctx_wr_data),
      .rctx_req_valid_o(rctx_req_valid),
      .rctx_req_ready_i(1'b1),
      .rctx_req_op_o   (rctx_req_op),
      .rctx_req_conn_o (rctx_req_conn),
      .rctx_req_wdata_o(rctx_req_wdata),
      .rctx_rsp_valid_i(rctx_rsp_valid),
      .rctx_rsp_data_i (rctx_rsp_data),
      .rctx_wr_valid_o (rctx_wr_valid),
      .rctx_wr_conn_o  (rctx_wr_conn),
      .rctx_wr_data_o  (rctx_wr_data),
      .st_rd_valid_o   (st_rd_valid),
      .st_rd_ready_i   (st_rd_ready),
      .st_rd_desc_o    (st_rd_desc),
      .st_rsp_valid_i  (st_rsp_valid),
      .st_rsp_data_i   (desc_static_t'(st_rsp_bits)),
      .conv_valid_o    (conv_valid),
      .conv_desc_o     (conv_desc),
      .conv_o          (conv),
      .psn_rd_valid_o  (psn_rd_valid),
      .psn_rd_ready_i  (psn_rd_ready),
      .psn_rd_desc_o   (psn_rd_desc),
      .psn_rsp_valid_i (psn_rsp_valid),
      .psn_rsp_data_i  (desc_psn_t'(psn_rsp_bits)),
      .time_rd_valid_o (time_rd_valid),
      .time_rd_ready_i (time_rd_ready),
      .time_rd_desc_o  (time_rd_desc),
      .time_rsp_valid_i(time_rsp_valid),
      .time_rsp_data_i (desc_time_t'(time_rsp_bits)),
      .pick_valid_i    (pick_valid),
      .pick_desc_i     (pick_desc),
      .sent_valid_i    (sent_valid),
      .sent_desc_i     (sent_desc),
      .lk_rd_valid_o   (lk_rd_valid),
      .lk_rd_ready_i   (lk_rd_ready),
      .lk_rd_desc_o    (lk_rd_desc),
      .lk_rsp_valid_i  (lk_rsp_valid),
      .lk_rsp_next_i   (lk_rsp_bits[DESC_W-1:0]),
      .lk_rsp_kind_i   (desc_kind_e'(lk_rsp_bits[DESC_W+:2])),
      .rl_rd_valid_o   (rl_rd_valid),
      .rl_rd_desc_o    (rl_rd_desc),
      .rl_rd_self_o    (rl_rd_self),
      .rl_rsp_valid_i  (rl_rsp_valid),
      .rl_rsp_next_i   (rl_rsp_next),
      .rl_rsp_kind_i   (rl_rsp_kind),
      .cpl_valid_o     (cpl_valid),
      .cpl_ready_i     (cpl_ready),
      .cpl_o           (cpl),
      .retx_valid_o    (retx_valid),
      .retx_ready_i    (retx_ready),
      .retx_o          (retx),
      .wake_valid_o    (wake_valid),
      .wake_ready_i    (wake_ready),
      .wake_conn_o     (wake_conn),
      .rs_wake_valid_o (rs_wake_valid),
      .rs_wake_ready_i (1'b1),
      .rs_wake_conn_o  (rs_wake_conn),
      .filled_i        ('0),
      .acked_o         (),
      .rue_valid_o     (rue_valid),
      .rue_ready_i     (rue_ready),
      .rue_o           (rue),
      .ctrl_valid_o    (ctrl_valid),
      .ctrl_ready_i    (ctrl_ready),
      .ctrl_o          (ctrl),
      .tmr_valid_o     (tmr_valid),
      .tmr_ready_i     (tmr_ready),
      .tmr_cmd_o       (tmr),
      .exp_valid_i     (exp_valid),
      .exp_ready_o     (exp_ready),
      .exp_i           (exp_evt),
      .ref_valid_o     (ref_valid),
      .ref_ready_i     (ref_ready),
      .ref_o           (ref_msg),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .stat_inc_o      (stat_inc),
      .ack_err_valid_o (ack_err_valid),
      .ack_err_o       (ack_err),
      .ack_stat_inc_o  (ack_stat_inc)
  );

  // Two stores, one per timing: the DUT works on the one selected, and a
  // switch copies every context across while nothing is locked
  localparam int unsigned CTX_W = $bits(tx_ctx_t);

  bit                    fast;
  logic [1:0]            store_req_ready;
  logic [1:0]            store_rsp_valid;
  logic [1:0][CTX_W-1:0] store_rsp_bits;

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (CTX_W),
      .CLIENTS    (1),
      .LAT_MIN    (2),
      .LAT_MAX    (4),
      .READY_PCT  (70),
      .STALL_PCT  (0),
      .INIT_CYCLES(0)
  ) u_ctx (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(ctx_req_valid && !fast),
      .req_ready_o(store_req_ready[0]),
      .req_op_i   (ctx_req_op),
      .req_conn_i (ctx_req_conn),
      .req_wdata_i('0),
      .rsp_valid_o(store_rsp_valid[0]),
      .rsp_data_o (store_rsp_bits[0]),
      .wr_valid_i (ctx_wr_valid && !fast),
      .wr_conn_i  (ctx_wr_conn),
      .wr_data_i  (ctx_wr_data),
      .init_done_o()
  );

  tb_ctx_store_model #(
      .NUM_CONN   (NUM_CONN),
      .WIDTH      (CTX_W),
      .CLIENTS    (1),
      .LAT_MIN    (4),
      .LAT_MAX    (4),
      .READY_PCT  (100),
      .STALL_PCT  (0),
      .INIT_CYCLES(0)
  ) u_ctx_fast (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(ctx_req_valid && fast),
      .req_ready_o(store_req_ready[1]),
      .req_op_i   (ctx_req_op),
      .req_conn_i (ctx_req_conn),
      .req_wdata_i('0),
      .rsp_valid_o(store_rsp_valid[1]),
      .rsp_data_o (store_rsp_bits[1]),
      .wr_valid_i (ctx_wr_valid && fast),
      .wr_conn_i  (ctx_wr_conn),
      .wr_data_i  (ctx_wr_data),
      .init_done_o()
  );

  assign ctx_req_ready = store_req_ready[fast];
  assign ctx_rsp_valid = store_rsp_valid[fast];
  assign ctx_rsp_bits  = store_rsp_bits[fast];

  function automatic tx_ctx_t ctx_get(int c);
    return fast ? tx_ctx_t'(u_ctx_fast.bd_read(c)) : tx_ctx_t'(u_ctx.bd_read(c));
  endfunction

  function automatic void ctx_put(int c, tx_ctx_t value);
    if (fast) u_ctx_fast.bd_write(c, value);
    else u_ctx.bd_write(c, value);
  endfunction

  function automatic bit ctx_locked(int c);
    return fast ? u_ctx_fast.is_locked(c) : u_ctx.is_locked(c);
  endfunction

  // Most connections locked at once, counted between edges
  int max_locks;

  always @(negedge clk) begin
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) n += int'(ctx_locked(c));
    if (n > max_locks) max_locks = n;
  end

  tb_desc_model #(
      .WIDTH($bits(desc_static_t))
  ) u_static (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (st_rd_valid),
      .rd_ready_o (st_rd_ready),
      .rd_desc_i  (st_rd_desc),
      .rsp_valid_o(st_rsp_valid),
      .rsp_data_o (st_rsp_bits)
  );

  tb_desc_model #(
      .WIDTH($bits(desc_psn_t))
  ) u_psn (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (psn_rd_valid),
      .rd_ready_o (psn_rd_ready),
      .rd_desc_i  (psn_rd_desc),
      .rsp_valid_o(psn_rsp_valid),
      .rsp_data_o (psn_rsp_bits)
  );

  tb_desc_model #(
      .WIDTH(DESC_W + 2)
  ) u_link (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .rd_valid_i (lk_rd_valid),
      .rd_ready_o (lk_rd_ready),
      .rd_desc_i  (lk_rd_desc),
      .rsp_valid_o(lk_rsp_valid),
      .rsp_data_o (lk_rsp_bits)
  );

  // Send times: the port of the store is always ready and answers in the
  // next cycle
  logic [31:0] sent_mem[POOL];
  bit          unsent  [POOL];

  assign time_rd_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_rsp_valid <= 1'b0;
    end else begin
      time_rsp_valid <= time_rd_valid;
      time_rsp_bits  <= sent_mem[time_rd_desc];
    end
  end

  // Private link copy: always ready, answer two cycles after the read
  desc_kind_e kind_mem[POOL];
  logic rl_v1, rl_s1;
  desc_t rl_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_v1        <= 1'b0;
      rl_rsp_valid <= 1'b0;
    end else begin
      rl_v1        <= rl_rd_valid;
      rl_s1        <= rl_rd_self;
      rl_d1        <= rl_rd_desc;
      rl_rsp_valid <= rl_v1;
      rl_rsp_next  <= u_link.mem[rl_d1][DESC_W-1:0];
      rl_rsp_kind  <= rl_s1 ? kind_mem[rl_d1] : desc_kind_e'(u_link.mem[rl_d1][DESC_W+:2]);
    end
  end

  // ===========================================================================
  // Checker basics
  // ===========================================================================

  longint cycle;
  bit     failed;
  int     bp_pct;
  bit     ref_hold;
  bit     retx_hold;
  int     ops;
  int     op_count[string];

  task automatic fail(string why);
    if (!failed) begin
      failed = 1;
      $display("TEST FAILED: %s", why);
      $error("%s", why);
      $finish;
    end
  endtask

  // Timer entries of an old generation, counted by the DUT and the model
  int stale_got;
  int stale_exp;

  always @(posedge clk) begin
    if (rst_n && stat_inc[ST_TMR_STALE]) stale_got <= stale_got + 1;
  end

  task automatic check_stale(string where);
    if (stale_got != stale_exp) begin
      fail($sformatf("%s: ST_TMR_STALE strobed %0d times, expected %0d", where, stale_got, stale_exp
           ));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(MAX_CYCLES)) fail("watchdog");
    if ((u_ctx.errors != 0) || (u_ctx_fast.errors != 0)) fail("context store protocol");
    if (rst_n && ctx_req_valid && (ctx_req_op != CTX_LOCK))
      fail("context request other than CTX_LOCK");
  end

  // ===========================================================================
  // Output sinks, kept per connection or per descriptor: outputs of
  // different connections may interleave in any order
  // ===========================================================================

  cpl_evt_t  got_cpl       [int] [$];
  desc_conv_t got_conv     [int] [$];
  ref_msg_t  got_ref       [int] [$];
  retx_req_t got_retx      [int] [$];
  int        got_wake      [int];
  int        got_rs_wake   [int];
  rue_evt_t  got_rue       [int] [$];
  tmr_cmd_t  got_tmr       [int] [$];
  err_evt_t  got_err       [int] [$];
  int        got_rx_error  [int];
  int        exp_rx_error  [int];
  ctrl_pkt_t got_ctrl      [int] [$];
  int        got_td_done;
  int        retx_evt_got  [int];
  int        send_refs     [int];

  // Cycle stamps for the rate checks
  longint    acc_cycle     [$];
  longint    drop_cycle    [int] [$];
  longint    rue_cycle     [int] [$];
  longint    acc_conn_cycle[int] [$];
  longint    lock_cycle    [$];
  longint    wr_cycle      [int] [$];
  longint    exp_cycle;
  longint    td_cycle;
  longint    td_done_cycle;
  longint    serial_free_cycle;
  longint    serial_ans_cycle;
  longint    serial_wb_cycle;
  longint    retx_cycle;
  longint    rs_wake_cycle;

  always @(posedge clk) begin
    cpl_ready  <= ($urandom_range(0, 99) >= bp_pct);
    ref_ready  <= !ref_hold && ($urandom_range(0, 99) >= bp_pct);
    retx_ready <= !retx_hold && ($urandom_range(0, 99) >= bp_pct);
    wake_ready <= ($urandom_range(0, 99) >= bp_pct);
    rue_ready  <= ($urandom_range(0, 99) >= bp_pct);
    tmr_ready  <= ($urandom_range(0, 99) >= bp_pct);
    ctrl_ready <= ($urandom_range(0, 99) >= bp_pct);
    if (rst_n) begin
      if (rx_valid && rx_ready) begin
        acc_cycle.push_back(cycle);
        acc_conn_cycle[int'(rx.conn)].push_back(cycle);
      end
      if (ctx_req_valid && ctx_req_ready) lock_cycle.push_back(cycle);
      if (ctx_wr_valid) wr_cycle[int'(ctx_wr_conn)].push_back(cycle);
      if (exp_valid && exp_ready) exp_cycle = cycle;
      if (td_valid && td_ready) td_cycle = cycle;
      if (td_done) td_done_cycle = cycle;
      if (!dut.u_serial.act_o && $past(dut.u_serial.act_o)) serial_free_cycle = cycle;
      if (dut.u_serial.ctx_rsp_valid_i) serial_ans_cycle = cycle;
      if (dut.u_serial.ctx_wr_valid_o) serial_wb_cycle = cycle;
      if (retx_valid && retx_ready) retx_cycle = cycle;
      if (cpl_valid && cpl_ready) got_cpl[int'(cpl.desc)].push_back(cpl);
      if (conv_valid) got_conv[int'(conv_desc)].push_back(conv);
      if (ref_valid && ref_ready) begin
        got_ref[int'(ref_msg.desc)].push_back(ref_msg);
        if ((ref_msg.kind == REF_SEND) && ref_msg.take) send_refs[int'(ref_msg.desc)]++;
        if (ref_msg.kind == REF_LIST) drop_cycle[drop_conn(ref_msg.desc)].push_back(cycle);
      end
      if (retx_valid && retx_ready) begin
        got_retx[int'(retx.conn)].push_back(retx);
        // The send reference must already be taken
        if (send_refs[int'(retx.desc)] == 0) begin
          fail($sformatf("retransmission %p before its send reference", retx));
        end else begin
          send_refs[int'(retx.desc)]--;
        end
      end
      if (wake_valid && wake_ready) got_wake[int'(wake_conn)]++;
      if (rs_wake_valid) begin
        got_rs_wake[int'(rs_wake_conn)]++;
        rs_wake_cycle = cycle;
      end
      if (rue_valid && rue_ready) begin
        // Retransmission events may pass the ACK events of later ACKs
        if (rue.kind == RUE_RETX) begin
          retx_evt_got[int'(rue.conn)]++;
        end else begin
          got_rue[int'(rue.conn)].push_back(rue);
          rue_cycle[int'(rue.conn)].push_back(cycle);
        end
      end
      if (tmr_valid && tmr_ready) got_tmr[int'(tmr.index)].push_back(tmr);
      if (err_valid) got_err[int'(err.conn)].push_back(err);
      if (ack_err_valid) got_err[int'(ack_err.conn)].push_back(ack_err);
      if (rctx_wr_valid) begin
        rx_ctx_t written;
        written = rx_ctx_t'(rctx_wr_data[RX_CTX_W-1-:$bits(rx_ctx_t)]);
        if (written.state == CONN_ERROR) got_rx_error[int'(rctx_wr_conn)]++;
        else fail($sformatf("receive side of %0d written in state %0d", rctx_wr_conn, written.state));
      end
      if (ctrl_valid && ctrl_ready) got_ctrl[int'(ctrl.conn)].push_back(ctrl);
      if (td_done) got_td_done++;
    end
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    desc_kind_e kind;
    int         conn;
    gen_t       gen;
    win_e       win;
    seq_t       psn;
    seq_t       rsn;
    bit         queued;  // on a pending queue, no PSN assigned
  } dinfo_t;

  // Pending queues, then the outstanding list of each window
  localparam int L_PUSH = 0;
  localparam int L_PULL = 1;
  localparam int L_PDATA = 2;
  localparam int L_REQ = 3;
  localparam int L_DATA = 4;
  localparam int L_PDW = 5;

  typedef enum int {
    K_EMPTY,
    K_REFUSED,
    K_WAITING,
    K_PASSED
  } kept_e;

  dinfo_t    dinfo       [    POOL];
  int        free_q      [       $];
  tx_ctx_t   mctx        [NUM_CONN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rctx_rsp_valid <= 1'b0;
      rctx_rsp_data  <= '0;
    end else begin
      rx_ctx_t answer;
      answer         = '0;
      answer.state   = CONN_OPEN;
      answer.gen     = mctx[int'(rctx_req_conn)].gen;
      rctx_rsp_valid <= rctx_req_valid;
      rctx_rsp_data  <= {answer, {(RX_CTX_W - $bits(rx_ctx_t)) {1'b0}}};
    end
  end
  int        lists       [NUM_CONN] [NUM_LISTS] [$];
  kept_e     s_state     [NUM_CONN] [  NUM_WIN];
  seq_t      s_psn       [NUM_CONN] [  NUM_WIN];
  int        s_desc      [NUM_CONN] [  NUM_WIN];
  time_t     s_exp       [NUM_CONN] [  NUM_WIN];
  bit        us_seen     [NUM_CONN];
  time_t     us_last     [NUM_CONN];

  // Data-acknowledged marks of the sender, and what the receiver has seen:
  // its marks only grow until its base passes them
  bit        flag        [    POOL];
  bit        rcv_rx      [NUM_CONN] [  NUM_WIN] [int];
  bit        rcv_ack     [NUM_CONN] [  NUM_WIN] [int];
  bit        eack_ok;
  int        retx_evt_exp[int];

  cpl_evt_t  exp_cpl     [int]      [        $];
  desc_conv_t exp_conv   [int]      [        $];
  ref_msg_t  exp_ref     [int]      [        $];
  retx_req_t exp_retx    [int]      [        $];
  int        exp_wake    [int];
  int        exp_rs_wake [int];
  rue_evt_t  exp_rue     [int]      [        $];
  tmr_cmd_t  exp_tmr     [int]      [        $];
  err_evt_t  exp_err     [int]      [        $];
  ctrl_pkt_t exp_ctrl    [int]      [        $];
  int        exp_td_done;

  function automatic int drop_conn(desc_t d);
    return dinfo[d].conn;
  endfunction

  function automatic time_t now32();
    return ts[31:0];
  endfunction

  function automatic bit in_win(seq_t una, seq_t next, seq_t psn);
    return seq_le(una, psn) && seq_lt(psn, next);
  endfunction

  function automatic bit t_le(time_t a, time_t b);
    time_t diff;
    diff = b - a;
    return !diff[31];
  endfunction

  function automatic int list_of(win_e w);
    case (w)
      WIN_REQ:   return L_REQ;
      WIN_PDATA: return L_PDW;
      default:   return L_DATA;
    endcase
  endfunction

  function automatic pkt_type_e pkt_for(desc_kind_e kind);
    case (kind)
      DK_PULL_REQ:  return PKT_PULL_REQ;
      DK_PULL_DATA: return PKT_PULL_DATA;
      default:      return PKT_PUSH_DATA;
    endcase
  endfunction

  function automatic time_t rto_for(logic [3:0] backoff);
    longint value;
    value = longint'(cfg.rto_min_ns) << backoff;
    if (value > longint'(cfg.rto_max_ns)) value = longint'(cfg.rto_max_ns);
    return time_t'(value);
  endfunction

  function automatic bit wait_other(int c, int w);
    for (int v = 0; v < NUM_WIN; v++) if ((v != w) && mctx[c].win[v].rack_wait) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit wait_any(int c);
    for (int w = 0; w < NUM_WIN; w++) if (mctx[c].win[w].rack_wait) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit busy_win(int c, int w);
    return mctx[c].win[w].una != mctx[c].win[w].next;
  endfunction

  function automatic bit stalled_any(int c);
    for (int w = 0; w < NUM_WIN; w++) if (mctx[c].win[w].stalled) return 1'b1;
    return 1'b0;
  endfunction

  // Windows the probe gate times: the stalled ones among the live windows,
  // or every live window when none of them is stalled
  function automatic bit gate_win(int c, int w);
    bit some;
    some = 0;
    for (int v = 0; v < NUM_WIN; v++) begin
      if (busy_win(c, v) && !mctx[c].win[v].refused && mctx[c].win[v].stalled) some = 1;
    end
    return busy_win(c, w) && !mctx[c].win[w].refused && (!some || mctx[c].win[w].stalled);
  endfunction

  // Windows whose newest send times the probe: a kept packet at the tail of
  // its window leaves again after each refusal delay and is not timed
  function automatic bit gate_timed(int c, int w);
    return gate_win(c, w) &&
           !(((s_state[c][w] == K_REFUSED) || (s_state[c][w] == K_WAITING)) &&
             (s_psn[c][w] == mctx[c].win[w].next - seq_t'(1)));
  endfunction

  // A timer arm that a stalled window outside served holds no later than
  // its expiry
  function automatic time_t stall_cap(int c, time_t at, bit [NUM_WIN-1:0] served);
    bit others;
    others = 0;
    for (int w = 0; w < NUM_WIN; w++) if (mctx[c].win[w].stalled && !served[w]) others = 1;
    if (others && t_le(mctx[c].retx_at, at)) return mctx[c].retx_at;
    return at;
  endfunction

  task automatic arm_retx(int c, time_t at);
    mctx[c].retx_at = at;
    exp_tmr[c].push_back('{op: TMR_ARM, kind: TMR_RETX, index: CONN_W'(c), gen: mctx[c].gen,
                         expiry: at});
  endtask

  // Mirror list queues into the model context
  task automatic sync_lists(int c);
    list_t l;
    for (int k = 0; k < NUM_LISTS; k++) begin
      l = '0;
      if (lists[c][k].size() != 0) begin
        l.valid = 1'b1;
        l.head  = desc_t'(lists[c][k][0]);
        l.tail  = desc_t'(lists[c][k][$]);
      end else begin
        // An emptied list keeps its last pointers
        case (k)
          L_PUSH:  l = mctx[c].push_q;
          L_PULL:  l = mctx[c].pull_q;
          L_PDATA: l = mctx[c].pdata_q;
          L_REQ:   l = mctx[c].win[WIN_REQ].out;
          L_DATA:  l = mctx[c].win[WIN_DATA].out;
          default: l = mctx[c].win[WIN_PDATA].out;
        endcase
        l.valid = 1'b0;
      end
      case (k)
        L_PUSH:  mctx[c].push_q = l;
        L_PULL:  mctx[c].pull_q = l;
        L_PDATA: mctx[c].pdata_q = l;
        L_REQ:   mctx[c].win[WIN_REQ].out = l;
        L_DATA:  mctx[c].win[WIN_DATA].out = l;
        default: mctx[c].win[WIN_PDATA].out = l;
      endcase
    end
    if (lists[c][L_PUSH].size() != 0) begin
      mctx[c].push_q_head_pull = (dinfo[lists[c][L_PUSH][0]].kind == DK_PULL_REQ);
    end
  endtask

  task automatic backdoor_store(int c);
    ctx_put(c, mctx[c]);
  endtask

  // The store clears itself in reset, so the model's contexts go in after it
  task automatic store_all();
    for (int c = 0; c < NUM_CONN; c++) backdoor_store(c);
  endtask

  // Scheduler and intake stand-in: place a descriptor on a list
  task automatic append(int c, int k, desc_kind_e kind);
    int d, prev;
    win_e w;
    desc_static_t st;
    desc_psn_t ps;
    if (free_q.size() == 0) return;
    w = (k == L_REQ) ? WIN_REQ : ((k == L_PDW) ? WIN_PDATA : WIN_DATA);
    d = free_q.pop_front();
    dinfo[d].kind = kind;
    dinfo[d].conn = c;
    dinfo[d].gen = mctx[c].gen;
    dinfo[d].win = w;
    dinfo[d].psn = '0;
    kind_mem[d] = kind;
    if ((k == L_DATA) || (k == L_REQ) || (k == L_PDW)) begin
      dinfo[d].psn = mctx[c].win[w].next;
      mctx[c].win[w].next++;
    end
    st              = '0;
    st.kind         = kind;
    st.conn         = conn_t'(c);
    st.gen          = mctx[c].gen;
    st.rsn          = seq_t'($urandom());
    dinfo[d].rsn    = st.rsn;
    u_static.mem[d] = st;
    ps.window       = w;
    ps.psn          = dinfo[d].psn;
    // A descriptor the scheduler has not taken answers as the store does
    dinfo[d].queued = (k == L_PUSH) || (k == L_PULL) || (k == L_PDATA);
    if (dinfo[d].queued) begin
      ps.window = WIN_UNSENT;
      ps.psn    = seq_t'($urandom());
    end
    u_psn.mem[d]    = ps;
    if (lists[c][k].size() != 0) begin
      prev = lists[c][k][$];
      u_link.mem[prev] = {2'(kind), desc_t'(d)};
    end
    u_link.mem[d] = {2'($urandom()), desc_t'($urandom_range(0, POOL - 1))};
    sent_mem[d]   = now32() - 32'($urandom_range(0, 3000));
    flag[d]       = 1'b0;
    lists[c][k].push_back(d);
    sync_lists(c);
  endtask

  task automatic setup_conn(int c);
    tx_ctx_t t;
    for (int k = 0; k < NUM_LISTS; k++) begin
      for (int i = 0; i < lists[c][k].size(); i++) free_q.push_back(lists[c][k][i]);
      lists[c][k].delete();
    end
    t            = '0;
    t.state      = CONN_OPEN;
    t.gen        = gen_t'($urandom());
    t.ordered    = 1'($urandom());
    t.remote_cid = $urandom();
    t.flow_label = flow_label_t'($urandom());
    t.req_win    = RWIN_W'(REQ_WIN);
    t.data_win   = DWIN_W'(DATA_WIN);
    t.next_rsn   = seq_t'($urandom());
    for (int w = 0; w < NUM_WIN; w++) begin
      t.win[w].next = ($urandom_range(0, 1) != 0) ? seq_t'($urandom()) : 24'hFFFFF0 + 24'(w);
      t.win[w].una  = t.win[w].next;
    end
    case ($urandom_range(
        0, 2
    ))
      0: t.sched = SCH_IDLE;
      1: t.sched = SCH_BLOCKED;
      default: t.sched = SCH_RING;
    endcase
    mctx[c] = t;
    for (int w = 0; w < NUM_WIN; w++) begin
      rcv_rx[c][w].delete();
      rcv_ack[c][w].delete();
    end
    sync_lists(c);
    backdoor_store(c);
  endtask

  // Send side: fill the windows up to a random count
  task automatic send_some(int c, int most = 6);
    int n;
    if (mctx[c].state != CONN_OPEN) return;
    n = $urandom_range(0, most);
    for (int i = 0; i < n; i++) begin
      case ($urandom_range(
          0, 5
      ))
        0, 1, 2: begin
          if (lists[c][L_DATA].size() < int'(DATA_WIN)) begin
            // Pull responses still travel in the push-data window at times
            append(c, L_DATA, ($urandom_range(0, 5) == 0) ? DK_PULL_DATA : DK_PUSH);
          end
        end
        3: if (lists[c][L_PDW].size() < int'(DATA_WIN)) append(c, L_PDW, DK_PULL_DATA);
        default: if (lists[c][L_REQ].size() < int'(REQ_WIN)) append(c, L_REQ, DK_PULL_REQ);
      endcase
    end
    if ($urandom_range(0, 3) == 0)
      append(c, L_PUSH, ($urandom_range(0, 1) != 0) ? DK_PUSH : DK_PULL_REQ);
    if ($urandom_range(0, 5) == 0) append(c, L_PULL, DK_PULL_REQ);
    if ($urandom_range(0, 5) == 0) append(c, L_PDATA, DK_PULL_DATA);
    if ($urandom_range(0, 4) == 0) mctx[c].sched = SCH_BLOCKED;
    backdoor_store(c);
  endtask

  // Expected effect of one send of descriptor d, and its Karn mark
  task automatic expect_send(int c, int d, bit fill, bit herr = 1'b0);
    retx_req_t r;
    win_e w;
    w = dinfo[d].win;
    exp_ref[d].push_back('{desc: desc_t'(d), kind: REF_SEND, take: 1'b1});
    r            = '0;
    r.desc       = desc_t'(d);
    r.conn       = conn_t'(c);
    r.remote_cid = mctx[c].remote_cid;
    r.flow_label = mctx[c].flow_label;
    r.pkt_type   = fill ? PKT_RESYNC : pkt_for(dinfo[d].kind);
    r.window     = w;
    r.psn        = dinfo[d].psn;
    r.retx       = 1'b1;
    r.ack_req    = 1'b1;
    r.ordered    = mctx[c].ordered;
    r.host_err   = herr;
    exp_retx[c].push_back(r);
    if (!mctx[c].win[w].retx_valid || seq_lt(mctx[c].win[w].retx_hi, dinfo[d].psn)) begin
      mctx[c].win[w].retx_hi = dinfo[d].psn;
    end
    mctx[c].win[w].retx_valid = 1'b1;
  endtask

  // On an ordered connection a kept packet or a fill of a push or pull
  // request in the push-data or request window goes with the walks while
  // one is under way or the other window is refused. The walk of its window
  // sends it unless its cursor has passed it, a walk cut below it is
  // extended past it, and otherwise it takes a walk of one packet. A fill
  // never goes with a walk of a window that is still refused. Returns 1
  // when the packet was handed to a walk.
  function automatic bit hand_to_walk(int c, int d, bit fill);
    win_e w;
    seq_t psn, cursor;
    bit   ahead, covered, refused, keep, extend, fresh;
    w = dinfo[d].win;
    if (!mctx[c].ordered || (w == WIN_PDATA) || (dinfo[d].kind == DK_PULL_DATA)) return 0;
    psn     = dinfo[d].psn;
    cursor  = (mctx[c].win[w].resend_desc == mctx[c].win[w].out.head) ? mctx[c].win[w].una :
                                                                       mctx[c].win[w].resend_psn;
    ahead   = !seq_lt(psn, cursor);
    covered = !mctx[c].win[w].resend_cut || seq_lt(psn, mctx[c].win[w].resend_end);
    refused = fill && mctx[c].win[w].refused;
    keep    = mctx[c].win[w].resend && ahead && covered;
    extend  = mctx[c].win[w].resend && ahead && !covered && !refused;
    fresh   = !mctx[c].win[w].resend && (mctx[c].win[1-w].resend || mctx[c].win[1-w].refused) &&
              !refused;
    if (!(keep || extend || fresh)) return 0;
    if (fresh) begin
      mctx[c].win[w].resend        = 1'b1;
      mctx[c].win[w].resend_fill   = 1'b0;
      mctx[c].win[w].resend_desc   = desc_t'(d);
      mctx[c].win[w].resend_psn    = psn;
      mctx[c].win[w].resend_rsn    = dinfo[d].rsn;
      mctx[c].win[w].resend_rsn_ok = 1'b1;
      mctx[c].win[w].resend_cut    = 1'b1;
      mctx[c].win[w].resend_end    = psn + seq_t'(1);
      op_count["packet handed to a walk of its own"]++;
    end else if (extend) begin
      mctx[c].win[w].resend_end = psn + seq_t'(1);
      op_count["packet handed to a walk extended past it"]++;
    end else begin
      op_count["packet handed to the walk of its window"]++;
    end
    if (!mctx[c].win[w].retx_valid || seq_lt(mctx[c].win[w].retx_hi, psn)) begin
      mctx[c].win[w].retx_hi = psn;
    end
    mctx[c].win[w].retx_valid = 1'b1;
    if (!keep && !mctx[c].rs_ring) begin
      mctx[c].rs_ring = 1'b1;
      exp_rs_wake[c]++;
    end
    return 1;
  endfunction

  function automatic bit desc_live(int c, int d);
    win_e w;
    if ((d < 0) || (d >= int'(POOL))) return 0;
    if ((dinfo[d].conn != c) || (dinfo[d].gen != mctx[c].gen) || dinfo[d].queued) return 0;
    w = dinfo[d].win;
    return in_win(mctx[c].win[w].una, mctx[c].win[w].next, dinfo[d].psn);
  endfunction

  // The loss search resumes after the last outstanding packet once a walk
  // to the tail ends, and passes nothing while the walk runs
  task automatic skip_loss_search(int c, int w);
    int l;
    l = list_of(win_e'(w));
    mctx[c].win[w].rack_cnt  = DWIN_W'(mctx[c].win[w].next - mctx[c].win[w].una);
    mctx[c].win[w].rack_desc = desc_t'(lists[c][l][lists[c][l].size()-1]);
    mctx[c].win[w].rack_wait = 1'b0;
  endtask

  // The pick sends the rest of window w again from its head. The serial
  // engine also writes the cursor PSN and clears the cut.
  task automatic start_resend(int c, int w, bit serial = 1'b0);
    mctx[c].win[w].resend      = 1'b1;
    mctx[c].win[w].resend_fill = 1'b0;
    mctx[c].win[w].resend_desc = desc_t'(lists[c][list_of(win_e'(w))][0]);
    mctx[c].win[w].resend_rsn_ok = 1'b0;
    mctx[c].win[w].retx_valid  = 1'b1;
    mctx[c].win[w].retx_hi     = mctx[c].win[w].next - 1;
    skip_loss_search(c, w);
    if (serial) begin
      mctx[c].win[w].resend_psn = mctx[c].win[w].una;
      mctx[c].win[w].resend_cut = 1'b0;
    end
  endtask

  // Windows with packets for a whole-window resend: a refused window has
  // those below its kept packet
  function automatic bit resend_need(int c, int w);
    bit busy, below;
    busy  = (mctx[c].win[w].una != mctx[c].win[w].next) && (lists[c][list_of(win_e'(w))].size() != 0);
    below = (s_state[c][w] == K_REFUSED) && seq_lt(mctx[c].win[w].una, s_psn[c][w]) &&
            seq_lt(s_psn[c][w], mctx[c].win[w].next);
    return busy && (!mctx[c].win[w].refused || below);
  endfunction

  function automatic bit resend_any(int c);
    for (int w = 0; w < NUM_WIN; w++) if (mctx[c].win[w].resend) return 1'b1;
    return 1'b0;
  endfunction

  // Cursors of a whole-window resend, for the windows of mask that need one
  // and have no walk under way, or with restart (NACK_UNSYNC) a walk under
  // way too, which starts again at the base. The first puts the connection
  // on the resend ring.
  function automatic bit [NUM_WIN-1:0] cursor_set(int c, bit [NUM_WIN-1:0] mask, bit restart = 1'b0);
    for (int w = 0; w < NUM_WIN; w++) begin
      cursor_set[w] = mask[w] && resend_need(c, w) && (restart || !mctx[c].win[w].resend);
    end
  endfunction

  // After NACK_UNSYNC (fill set) the walks send acknowledged packets as
  // fills, a walk under way without a new cursor included
  task automatic set_cursors(int c, bit [NUM_WIN-1:0] set, bit fill = 1'b0);
    for (int w = 0; w < NUM_WIN; w++) begin
      if (set[w]) mctx[c].win[w].resend_fill = fill;
      else if (fill && mctx[c].win[w].resend) mctx[c].win[w].resend_fill = 1'b1;
      if (set[w]) begin
        seq_t last;
        last = mctx[c].win[w].refused ? s_psn[c][w] : mctx[c].win[w].next;
        mctx[c].win[w].resend      = 1'b1;
        mctx[c].win[w].resend_desc = desc_t'(lists[c][list_of(win_e'(w))][0]);
        mctx[c].win[w].resend_rsn_ok = 1'b0;
        mctx[c].win[w].resend_psn  = mctx[c].win[w].una;
        mctx[c].win[w].resend_cut  = mctx[c].win[w].refused;
        mctx[c].win[w].resend_end  = last;
        mctx[c].win[w].retx_valid  = 1'b1;
        mctx[c].win[w].retx_hi     = last - 1;
        if (mctx[c].win[w].refused) begin
          op_count["resend cursor cut at a kept packet"]++;
        end else begin
          skip_loss_search(c, w);
          // A walk to the tail sends the rest after a kept packet that waits,
          // and the slot keeps the packet for a later refusal
          if (s_state[c][w] == K_WAITING) begin
            s_state[c][w] = K_PASSED;
            op_count["walk to the tail ends the wait for a kept packet"]++;
          end
        end
      end
    end
    if ((set != '0) && !mctx[c].rs_ring) begin
      mctx[c].rs_ring = 1'b1;
      exp_rs_wake[c]++;
    end
    if (set != '0) op_count["resend cursors"]++;
  endtask

  task automatic wake_rule(int c);
    if ((mctx[c].sched == SCH_IDLE) || (mctx[c].sched == SCH_BLOCKED)) begin
      mctx[c].sched = SCH_RING;
      exp_wake[c]++;
    end
  endtask

  // On an ordered connection the kept packet with the later RSN of the
  // push-data and request windows waits while the other window is refused
  function automatic bit rnr_deferred(int c, int w);
    return mctx[c].ordered && (w != WIN_PDATA) && (s_state[c][w] == K_REFUSED) &&
           (s_state[c][1-w] == K_REFUSED) && seq_lt(mctx[c].kept_rsn[1-w], mctx[c].kept_rsn[w]);
  endfunction

  task automatic expect_rnr_arm(int c);
    bit any;
    time_t t;
    any = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      if ((s_state[c][w] == K_REFUSED) && !rnr_deferred(c, w)) begin
        if (!any || !t_le(t, s_exp[c][w])) t = s_exp[c][w];
        any = 1;
      end
    end
    if (any) begin
      exp_tmr[c].push_back('{op: TMR_ARM, kind: TMR_RNR, index: CONN_W'(c), gen: mctx[c].gen,
                           expiry: t});
    end
  endtask

  task automatic expect_walk(int c, cpl_status_e status);
    int order[NUM_LISTS] = '{L_PUSH, L_PULL, L_PDATA, L_REQ, L_DATA, L_PDW};
    for (int i = 0; i < NUM_LISTS; i++) begin
      for (int j = 0; j < lists[c][order[i]].size(); j++) begin
        int d;
        d = lists[c][order[i]][j];
        exp_ref[d].push_back('{desc: desc_t'(d), kind: REF_LIST, take: 1'b0});
        flag[d] = 1'b0;
        // Teardown closes transactions in the initiator layer, not here
        if (((dinfo[d].kind == DK_PUSH) || (dinfo[d].kind == DK_PULL_REQ)) &&
            (status != CPL_CLOSED)) begin
          exp_cpl[d].push_back('{desc: desc_t'(d), conn: conn_t'(c), status: status, code: 8'd0
                               });
        end
      end
    end
    for (int k = 0; k < NUM_LISTS; k++) begin
      for (int i = 0; i < lists[c][k].size(); i++) free_q.push_back(lists[c][k][i]);
      lists[c][k].delete();
    end
    sync_lists(c);
    for (int w = 0; w < NUM_WIN; w++) begin
      mctx[c].win[w].refused = 1'b0;
      mctx[c].win[w].resend  = 1'b0;
      s_state[c][w]          = K_EMPTY;
    end
    mctx[c].pulls_held = '0;
    us_seen[c]         = 1'b0;
    exp_tmr[c].push_back('{op: TMR_CANCEL, kind: TMR_RETX, index: CONN_W'(c), gen: mctx[c].gen,
                         expiry: '0});
    exp_tmr[c].push_back('{op: TMR_CANCEL, kind: TMR_RNR, index: CONN_W'(c), gen: mctx[c].gen,
                         expiry: '0});
  endtask

  // ---------------------------------------------------------------------------
  // ACK processing as the interface specification describes it
  // ---------------------------------------------------------------------------

  // Bits of window w in an EACK, bit i for PSN base + 1 + i. A request of
  // an unordered connection is acknowledged once received.
  function automatic bit bm_bit(hdr_eack_t e, int w, int i, bit want_ack, bit ordered);
    case (w)
      WIN_REQ:   return (i < int'(EACK_REQ_BM)) && (!want_ack || !ordered) && e.req_rx[i];
      WIN_PDATA: return e.pdata_ack[i];
      default:   return want_ack ? e.data_ack[i] : (e.data_rx[i] || e.data_ack[i]);
    endcase
  endfunction

  task automatic model_ack(int c, hdr_eack_t e, bit is_eack, time_t arrival);
    hdr_ack_t h;
    seq_t     adv       [NUM_WIN];
    seq_t     una_old   [NUM_WIN];
    bit       ok        [NUM_WIN];
    bit       kept_hit  [NUM_WIN];
    bit       cur_rel   [NUM_WIN];
    int       mcut      [NUM_WIN];
    int       rcut      [NUM_WIN];
    bit       progress;
    bit       capped;
    bit       all_empty;
    bit       sample;
    bit       evt;
    bit       wait_ended;
    bit [NUM_WIN-1:0] ended_win;
    int       ew;
    int       acked;
    time_t rtt, fabric;
    h = e.ack;
    if (mctx[c].state != CONN_OPEN) return;
    progress = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      seq_t cum;
      cum         = (w == WIN_REQ) ? h.req_cum : ((w == WIN_PDATA) ? h.pdata_cum : h.data_cum);
      una_old[w]  = mctx[c].win[w].una;
      adv[w]      = cum - una_old[w];
      kept_hit[w] = 0;
      cur_rel[w]  = 0;
      ok[w]       = (adv[w] <= (mctx[c].win[w].next - una_old[w]));
      if (!ok[w]) adv[w] = 0;
      if (adv[w] != 0) progress = 1;
    end
    ew = (h.flags.window == WIN_REQ) ? WIN_REQ : ((h.flags.window == WIN_PDATA) ? WIN_PDATA :
                                                                                  WIN_DATA);
    sample = (seq_t'(h.echo_psn - una_old[ew]) < seq_t'(mctx[c].win[ew].next - una_old[ew])) &&
             !(mctx[c].win[ew].retx_valid && seq_le(h.echo_psn, mctx[c].win[ew].retx_hi));
    acked = int'(adv[WIN_DATA]) + int'(adv[WIN_PDATA]);
    rtt = arrival - h.echo_t1[31:0];
    fabric = (rtt > h.hold_ns) ? rtt - h.hold_ns : 0;

    // Newest send time reported received, from the echo
    if (ok[ew] && (!mctx[c].win[ew].rack_valid || !t_le(
            h.echo_t1[31:0], mctx[c].win[ew].rack_sent
        ))) begin
      mctx[c].win[ew].rack_valid = 1'b1;
      mctx[c].win[ew].rack_sent  = h.echo_t1[31:0];
    end

    // Cursors count from the base
    for (int w = 0; w < NUM_WIN; w++) begin
      mcut[w] = int'(mctx[c].win[w].mark_cnt);
      rcut[w] = int'(mctx[c].win[w].rack_cnt);
      mcut[w] = (int'(adv[w]) >= mcut[w]) ? 0 : mcut[w] - int'(adv[w]);
      rcut[w] = (int'(adv[w]) >= rcut[w]) ? 0 : rcut[w] - int'(adv[w]);
    end

    // Cumulative release: a push completes unless a bitmap completed it
    all_empty = 1;
    for (int w = 0; w < NUM_WIN; w++) begin
      int l;
      l = list_of(win_e'(w));
      if ((s_state[c][w] == K_WAITING) && (seq_t'(s_psn[c][w] - una_old[w]) < adv[w])) begin
        kept_hit[w] = 1;
      end
      for (int i = 0; i < int'(adv[w]); i++) begin
        int d;
        d = lists[c][l].pop_front();
        exp_ref[d].push_back('{desc: desc_t'(d), kind: REF_LIST, take: 1'b0});
        if ((dinfo[d].kind == DK_PUSH) && !flag[d]) begin
          exp_cpl[d].push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_OK, code: 8'd0
                               });
        end
        if (flag[d] && (mctx[c].win[w].mark_acked != 0)) mctx[c].win[w].mark_acked--;
        flag[d] = 1'b0;
        if (mctx[c].win[w].resend && (mctx[c].win[w].resend_desc == desc_t'(d))) cur_rel[w] = 1;
        free_q.push_back(d);
      end
      mctx[c].win[w].una = una_old[w] + adv[w];
      if (ok[w]) begin
        mctx[c].win[w].mark_cnt = DWIN_W'(mcut[w]);
        mctx[c].win[w].rack_cnt = DWIN_W'(rcut[w]);
      end
      if (mctx[c].win[w].retx_valid && seq_lt(mctx[c].win[w].retx_hi, mctx[c].win[w].una)) begin
        mctx[c].win[w].retx_valid = 1'b0;
      end
      if (mctx[c].win[w].una != mctx[c].win[w].next) all_empty = 0;
    end
    sync_lists(c);

    // A walk that empties a list leaves its head at the tail
    for (int w = 0; w < NUM_WIN; w++) begin
      if ((adv[w] != 0) && (lists[c][list_of(win_e'(w))].size() == 0)) begin
        mctx[c].win[w].out.head = mctx[c].win[w].out.tail;
      end
    end

    // Every ACK is a rate event; one that advances a base moves the timer
    exp_rue[c].push_back('{conn: conn_t'(c), kind: RUE_ACK, sample_valid: sample,
                         fabric_ns: fabric, host_ns: h.hold_ns,
                         acked: (acked > 4095) ? 12'hFFF : 12'(acked), now: now32()});
    // A window outstanding at the last re-arm by an ACK whose base has not
    // moved since is stalled, and holds the timer at its expiry. Only a
    // window neither refused nor resending starts to stall, and a refusal
    // or a walk since does not end the stall.
    begin
      bit    held [NUM_WIN];
      bit    left [NUM_WIN];
      bit    stuck[NUM_WIN];
      bit    stuck_any;
      bit    tlp;
      time_t at;
      stuck_any = 0;
      for (int w = 0; w < NUM_WIN; w++) begin
        held[w]  = busy_win(c, w) && !((w == WIN_DATA) && ok[w] && h.flags.base_rx);
        left[w]  = held[w] && !mctx[c].win[w].refused && !mctx[c].win[w].resend;
        stuck[w] = mctx[c].win[w].stalled && held[w] && (adv[w] == 0);
        if (stuck[w]) stuck_any = 1;
        if (stuck[w] && !left[w]) op_count["stall kept through a refusal or walk"]++;
      end
      tlp = (cfg.tlp_ns != 0) && (cfg.tlp_ns < rto_for(0));
      at  = now32() + (tlp ? cfg.tlp_ns : rto_for(0));
      // A stalled window's RTO is never turned back into a probe
      capped = stuck_any && (t_le(mctx[c].retx_at, at) || (tlp && !mctx[c].tlp_armed));
      for (int w = 0; w < NUM_WIN; w++) begin
        mctx[c].win[w].stalled = (progress && !capped) ? (left[w] || stuck[w]) : stuck[w];
      end
      if (progress) begin
        mctx[c].rto_backoff   = '0;
        mctx[c].retries       = '0;
        mctx[c].rs_last_valid = 1'b0;
        for (int w = 0; w < NUM_WIN; w++) mctx[c].win[w].rack_wait = 1'b0;
        if (mctx[c].sched == SCH_BLOCKED) begin
          mctx[c].sched = SCH_RING;
          exp_wake[c]++;
        end
        // The probe timer goes first when REG_TLP is shorter than the RTO
        if (capped) at = mctx[c].retx_at;
        else mctx[c].tlp_armed = tlp && !all_empty;
        mctx[c].retx_at = at;
        if (all_empty) begin
          exp_tmr[c].push_back('{op: TMR_CANCEL, kind: TMR_RETX, index: CONN_W'(c),
                               gen: mctx[c].gen, expiry: '0});
        end else begin
          arm_retx(c, at);
        end
      end
    end

    // Bitmaps: every data-acknowledged packet is marked, and a push completes,
    // once. Then packets are examined in PSN order for loss, each once.
    evt = 0;
    wait_ended = 0;
    ended_win  = '0;
    for (int w = 0; w < NUM_WIN; w++) begin
      int l, out, mtgt, ltgt, hi_ack, hi_rx, behind, m, r;
      bit exempt;
      if (!ok[w]) continue;
      l      = list_of(win_e'(w));
      out    = lists[c][l].size();
      hi_ack = -1;
      hi_rx  = -1;
      behind = 0;
      for (int i = 0; i < int'(EACK_DATA_BM); i++) begin
        if (is_eack && bm_bit(e, w, i, 1'b1, mctx[c].ordered)) begin
          hi_ack = i;
          if (i + 1 < mcut[w]) behind++;
        end
        if (is_eack && bm_bit(e, w, i, 1'b0, mctx[c].ordered)) hi_rx = i;
      end
      mtgt = (hi_ack < 0) ? 0 : ((hi_ack + 2 < out) ? hi_ack + 2 : out);
      ltgt = (hi_rx < 0) ? 0 : ((hi_rx + 2 < out) ? hi_rx + 2 : out);
      m = (behind > int'(mctx[c].win[w].mark_acked)) ? 0 : mcut[w];
      for (int o = m; o < mtgt; o++) begin
        int d;
        d = lists[c][l][o];
        if ((o > 0) && bm_bit(e, w, o - 1, 1'b1, mctx[c].ordered) && !flag[d]) begin
          flag[d] = 1'b1;
          mctx[c].win[w].mark_acked++;
          mctx[c].rto_backoff = '0;
          mctx[c].retries     = '0;
          if (dinfo[d].kind == DK_PUSH) begin
            exp_cpl[d].push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_OK,
                                 code: 8'd0});
            op_count["bitmap completion"]++;
          end
        end
      end
      if (mtgt > m) m = mtgt;
      mctx[c].win[w].mark_cnt = DWIN_W'(m);
      if (m > 0) mctx[c].win[w].mark_desc = desc_t'(lists[c][l][m-1]);

      // A refused window waits out its refusal and resend. A cut walk whose
      // end this ACK's base reaches is over, so its window is searched now.
      exempt = mctx[c].win[w].refused || kept_hit[w] ||
               (mctx[c].win[w].resend && !(mctx[c].win[w].resend_cut &&
                                           !seq_lt(mctx[c].win[w].una, mctx[c].win[w].resend_end))) ||
               ((s_state[c][w] == K_WAITING) &&
                in_win(mctx[c].win[w].una, mctx[c].win[w].next, s_psn[c][w]));
      r = rcut[w];
      if (!exempt) begin
        while (r < ltgt) begin
          int d;
          bit seen, lost;
          d = lists[c][l][r];
          // base_rx reports the push at the push-data base received
          seen = ((r > 0) && bm_bit(e, w, r - 1, 1'b0, mctx[c].ordered)) || flag[d] ||
              ((w == WIN_DATA) && (r == 0) && h.flags.base_rx);
          if ((w == WIN_DATA) && (r == 0) && h.flags.base_rx && !flag[d]) begin
            op_count["base_rx pass"]++;
          end
          lost = mctx[c].win[w].rack_valid &&
              t_le(sent_mem[d] + cfg.reorder_ns, mctx[c].win[w].rack_sent);
          if (!seen && !lost) begin
            // The reorder window runs once a packet sent after it is reported
            if (mctx[c].win[w].rack_valid && !t_le(mctx[c].win[w].rack_sent, sent_mem[d])) begin
              if (!wait_any(c)) begin
                exp_tmr[c].push_back('{op: TMR_ARM, kind: TMR_RETX, index: CONN_W'(c),
                                     gen: mctx[c].gen, expiry: now32() + cfg.reorder_ns});
              end
              mctx[c].win[w].rack_wait = 1'b1;
            end
            break;
          end
          if (seen && !flag[d]) begin
            mctx[c].rto_backoff = '0;
            mctx[c].retries     = '0;
          end
          if (!seen) begin
            expect_send(c, d, 1'b0);
            op_count["loss"]++;
            if (!evt) retx_evt_exp[c]++;
            evt = 1;
          end
          mctx[c].win[w].rack_desc = desc_t'(d);
          if (mctx[c].win[w].rack_wait && !wait_other(c, w)) begin
            wait_ended = 1;
            ended_win  = '0;
            ended_win[w] = 1'b1;
          end
          mctx[c].win[w].rack_wait = 1'b0;
          r++;
        end
      end
      mctx[c].win[w].rack_cnt = DWIN_W'(r);
    end

    // A search that passed the packet it waited at puts the timer back to
    // the probe or the RTO, unless the reorder timer was armed again
    if (wait_ended && !wait_any(c)) begin
      time_t t;
      t = rto_for(mctx[c].rto_backoff);
      if (mctx[c].tlp_armed && (cfg.tlp_ns < t)) t = cfg.tlp_ns;
      arm_retx(c, stall_cap(c, now32() + t, ended_win));
      op_count["reorder wait ended by a search"]++;
    end

    // Kept packet acknowledged: the rest of its window goes again, unless a
    // walk to the list tail is under way and sends it
    for (int w = 0; w < NUM_WIN; w++) begin
      int l;
      bit tail_walk;
      l = list_of(win_e'(w));
      tail_walk = mctx[c].win[w].resend && !mctx[c].win[w].resend_cut;
      if (kept_hit[w] && tail_walk) op_count["kept packet acknowledged during a walk"]++;
      if (kept_hit[w] && (lists[c][l].size() != 0) && !tail_walk) begin
        start_resend(c, w);
        mctx[c].win[w].resend_cut = 1'b0;
        wake_rule(c);
      end else begin
        if (cur_rel[w]) begin
          if (lists[c][l].size() != 0) begin
            mctx[c].win[w].resend_desc   = desc_t'(lists[c][l][0]);
            mctx[c].win[w].resend_rsn_ok = 1'b0;
          end else begin
            mctx[c].win[w].resend = 1'b0;
          end
        end
        // A cut walk whose end the base has reached is over
        if (mctx[c].win[w].resend_cut && !seq_lt(mctx[c].win[w].una, mctx[c].win[w].resend_end)) begin
          mctx[c].win[w].resend     = 1'b0;
          mctx[c].win[w].resend_cut = 1'b0;
        end
      end
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  // The ACK class is fed from a queue, so ACKs can follow back to back
  rx_ctrl_t rx_q[$];

  always @(posedge clk) begin
    if (rx_valid && rx_ready) void'(rx_q.pop_front());
    if (!rx_valid || rx_ready) begin
      if (rx_q.size() != 0) begin
        rx_valid <= 1'b1;
        rx       <= rx_q[0];
      end else begin
        rx_valid <= 1'b0;
      end
    end
  end

  task automatic send_rx(int c, logic [HDR_W-1:0] hdr);
    rx_ctrl_t r;
    r.conn    = conn_t'(c);
    r.arrival = now32();
    r.hdr     = hdr;
    rx_q.push_back(r);
  endtask

  task automatic drive_exp(tmr_kind_e kind, int c, gen_t gen);
    exp_valid     <= 1'b1;
    exp_evt.kind  <= kind;
    exp_evt.index <= CONN_W'(c);
    exp_evt.gen   <= gen;
    @(posedge clk);
    while (!exp_ready) @(posedge clk);
    exp_valid <= 1'b0;
  endtask

  task automatic drive_done(int c, int d, bit read_err);
    done_valid    <= 1'b1;
    done.conn     <= conn_t'(c);
    done.desc     <= desc_t'(d);
    done.read_err <= read_err;
    @(posedge clk);
    while (!done_ready) @(posedge clk);
    done_valid <= 1'b0;
  endtask

  task automatic drive_td(int c);
    td_valid <= 1'b1;
    td_conn  <= conn_t'(c);
    @(posedge clk);
    while (!td_ready) @(posedge clk);
    td_valid <= 1'b0;
  endtask

  // Quiet: both engines idle, locks released, no output pending
  task automatic wait_quiet();
    int quiet, spins;
    quiet = 0;
    spins = 0;
    while (quiet < 6) begin
      @(posedge clk);
      spins++;
      if (spins > 40000) fail("operation never finished");
      if (dut.u_rel.idle_o && dut.u_serial.idle_o && !cpl_valid && !ref_valid && !retx_valid &&
          !wake_valid && !rue_valid && !tmr_valid && !ctx_req_valid && !rx_valid &&
          (rx_q.size() == 0) && !exp_valid && !td_valid && !done_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic compare(string what);
    tx_ctx_t stored;
    // Missing keys read as empty queues
    foreach (exp_cpl[k]) if (!got_cpl.exists(k)) got_cpl[k] = {};
    foreach (got_cpl[k]) if (!exp_cpl.exists(k)) exp_cpl[k] = {};
    foreach (exp_conv[k]) if (!got_conv.exists(k)) got_conv[k] = {};
    foreach (got_conv[k]) if (!exp_conv.exists(k)) exp_conv[k] = {};
    foreach (exp_conv[k])
      if (got_conv[k] != exp_conv[k])
        fail($sformatf("%s: conversions of %0d %p expected %p", what, k, got_conv[k], exp_conv[k]));
    foreach (exp_ref[k]) if (!got_ref.exists(k)) got_ref[k] = {};
    foreach (got_ref[k]) if (!exp_ref.exists(k)) exp_ref[k] = {};
    for (int c = 0; c < NUM_CONN; c++) begin
      if (!got_retx.exists(c)) got_retx[c] = {};
      if (!exp_retx.exists(c)) exp_retx[c] = {};
      if (!got_wake.exists(c)) got_wake[c] = 0;
      if (!exp_wake.exists(c)) exp_wake[c] = 0;
      if (!got_rs_wake.exists(c)) got_rs_wake[c] = 0;
      if (!exp_rs_wake.exists(c)) exp_rs_wake[c] = 0;
      if (!got_rue.exists(c)) got_rue[c] = {};
      if (!exp_rue.exists(c)) exp_rue[c] = {};
      if (!got_tmr.exists(c)) got_tmr[c] = {};
      if (!exp_tmr.exists(c)) exp_tmr[c] = {};
      if (!got_err.exists(c)) got_err[c] = {};
      if (!got_ctrl.exists(c)) got_ctrl[c] = {};
      if (!exp_ctrl.exists(c)) exp_ctrl[c] = {};
      if (!exp_err.exists(c)) exp_err[c] = {};
      if (!got_rx_error.exists(c)) got_rx_error[c] = 0;
      if (!exp_rx_error.exists(c)) exp_rx_error[c] = 0;
    end
    foreach (exp_cpl[k])
      if (got_cpl[k] != exp_cpl[k])
        fail($sformatf("%s: completions of %0d %p expected %p", what, k, got_cpl[k], exp_cpl[k]));
    foreach (exp_ref[k])
      if (got_ref[k] != exp_ref[k])
        fail($sformatf("%s: references of %0d %p expected %p", what, k, got_ref[k], exp_ref[k]));
    for (int c = 0; c < NUM_CONN; c++) begin
      // Windows search for losses side by side, so sends compare as sets
      got_retx[c].sort(r) with ({r.window, r.psn, r.desc, r.pkt_type});
      exp_retx[c].sort(r) with ({r.window, r.psn, r.desc, r.pkt_type});
      if (!retx_evt_got.exists(c)) retx_evt_got[c] = 0;
      if (!retx_evt_exp.exists(c)) retx_evt_exp[c] = 0;
      if (retx_evt_got[c] != retx_evt_exp[c])
        fail($sformatf(
             "%s: %0d retransmission events of %0d, expected %0d",
             what,
             retx_evt_got[c],
             c,
             retx_evt_exp[c]
             ));
      if (got_retx[c] != exp_retx[c])
        fail($sformatf("%s: sends of %0d %p expected %p", what, c, got_retx[c], exp_retx[c]));
      if (got_wake[c] != exp_wake[c])
        fail($sformatf("%s: %0d wakes of %0d, expected %0d", what, got_wake[c], c, exp_wake[c]));
      if (got_rs_wake[c] != exp_rs_wake[c])
        fail($sformatf("%s: %0d resend-ring entries of %0d, expected %0d", what, got_rs_wake[c], c,
                       exp_rs_wake[c]));
      if (got_rue[c] != exp_rue[c])
        fail($sformatf("%s: rate events of %0d %p expected %p", what, c, got_rue[c], exp_rue[c]));
      if (got_tmr[c] != exp_tmr[c])
        fail($sformatf("%s: timers of %0d %p expected %p", what, c, got_tmr[c], exp_tmr[c]));
      if (got_ctrl[c] != exp_ctrl[c])
        fail($sformatf(
             "%s: control packets of %0d %p expected %p", what, c, got_ctrl[c], exp_ctrl[c]));
      if (got_err[c] != exp_err[c])
        fail($sformatf("%s: error events of %0d %p expected %p", what, c, got_err[c], exp_err[c]));
      if (got_rx_error[c] != exp_rx_error[c])
        fail($sformatf("%s: receive side of %0d closed in error %0d times, expected %0d", what, c,
                       got_rx_error[c], exp_rx_error[c]));
      if (ctx_locked(c)) fail($sformatf("%s: connection %0d still locked", what, c));
      // The resend cursor and the mark mean nothing while they are not set
      stored = ctx_get(c);
      for (int w = 0; w < NUM_WIN; w++) begin
        if (!mctx[c].win[w].resend && !stored.win[w].resend) begin
          mctx[c].win[w].resend_desc = stored.win[w].resend_desc;
          mctx[c].win[w].resend_psn  = stored.win[w].resend_psn;
          mctx[c].win[w].resend_cut  = stored.win[w].resend_cut;
          mctx[c].win[w].resend_end  = stored.win[w].resend_end;
          mctx[c].win[w].resend_fill = stored.win[w].resend_fill;
          mctx[c].win[w].resend_rsn    = stored.win[w].resend_rsn;
          mctx[c].win[w].resend_rsn_ok = stored.win[w].resend_rsn_ok;
        end
        // A cursor at the list head has PSN una, whatever the field holds,
        // and the end means nothing without the cut
        if (mctx[c].win[w].resend && stored.win[w].resend &&
            (lists[c][list_of(win_e'(w))].size() != 0) &&
            (int'(mctx[c].win[w].resend_desc) == lists[c][list_of(win_e'(w))][0])) begin
          mctx[c].win[w].resend_psn = stored.win[w].resend_psn;
        end
        if (!mctx[c].win[w].resend_cut && !stored.win[w].resend_cut) begin
          mctx[c].win[w].resend_end = stored.win[w].resend_end;
        end
        if (!mctx[c].win[w].retx_valid && !stored.win[w].retx_valid) begin
          mctx[c].win[w].retx_hi = stored.win[w].retx_hi;
        end
        if ((mctx[c].win[w].mark_cnt == '0) && (stored.win[w].mark_cnt == '0)) begin
          mctx[c].win[w].mark_desc = stored.win[w].mark_desc;
        end
        if ((mctx[c].win[w].rack_cnt == '0) && (stored.win[w].rack_cnt == '0)) begin
          mctx[c].win[w].rack_desc = stored.win[w].rack_desc;
        end
      end
      if (ctx_get(c) != mctx[c]) begin
        tx_ctx_t g;
        g = ctx_get(c);
        for (int w = 0; w < NUM_WIN; w++) begin
          if (g.win[w] != mctx[c].win[w]) begin
            $display("window %0d is %p expected %p", w, g.win[w], mctx[c].win[w]);
          end
        end
        g.win = mctx[c].win;
        fail($sformatf("%s: context %0d is %p expected %p", what, c, g, mctx[c]));
      end
    end
    if (got_td_done != exp_td_done) fail($sformatf("%s: teardown done count", what));
    clear_outputs();
    ops++;
    op_count[what]++;
  endtask

  task automatic clear_outputs();
    got_cpl.delete();
    got_conv.delete();
    got_ref.delete();
    got_retx.delete();
    got_wake.delete();
    got_rs_wake.delete();
    got_rue.delete();
    got_tmr.delete();
    got_err.delete();
    got_rx_error.delete();
    exp_rx_error.delete();
    got_ctrl.delete();
    exp_ctrl.delete();
    retx_evt_got.delete();
    retx_evt_exp.delete();
    exp_cpl.delete();
    exp_conv.delete();
    exp_ref.delete();
    exp_retx.delete();
    exp_wake.delete();
    exp_rs_wake.delete();
    exp_rue.delete();
    exp_tmr.delete();
    exp_err.delete();
    got_td_done = 0;
    exp_td_done = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  // A random base for window w: mostly inside the sent range
  function automatic seq_t pick_cum(int c, int w);
    int out;
    out = int'(mctx[c].win[w].next - mctx[c].win[w].una);
    case ($urandom_range(
        0, 9
    ))
      0:       return mctx[c].win[w].una - seq_t'($urandom_range(1, 5));
      1:       return mctx[c].win[w].next + seq_t'($urandom_range(1, 5));
      2, 3:    return mctx[c].win[w].una;
      default: return mctx[c].win[w].una + seq_t'($urandom_range(0, out));
    endcase
  endfunction

  // One ACK of connection c, applied to the model and queued for the DUT
  task automatic queue_ack(int c, int release_data = -1);
    hdr_ack_t h;
    hdr_eack_t e;
    int ew;
    h           = '0;
    h.dst_cid   = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type  = (eack_ok && ($urandom_range(0, 2) != 0)) ? PKT_EACK : PKT_BACK;
    h.data_cum  = pick_cum(c, WIN_DATA);
    h.req_cum   = pick_cum(c, WIN_REQ);
    h.pdata_cum = pick_cum(c, WIN_PDATA);
    if (release_data >= 0) begin
      h.data_cum  = mctx[c].win[WIN_DATA].una + seq_t'(release_data);
      h.req_cum   = mctx[c].win[WIN_REQ].una;
      h.pdata_cum = mctx[c].win[WIN_PDATA].una;
    end
    ew             = $urandom_range(0, 2);
    h.flags.window = win_e'(ew);
    h.echo_psn     = mctx[c].win[ew].una + seq_t'($urandom_range(0, 8)) - 2;
    h.echo_t1      = {32'($urandom()), now32() - 32'($urandom_range(0, 40000))};
    // At times the echo follows a packet of its window closely, which puts
    // that packet inside the reorder window
    if (($urandom_range(0, 1) == 0) && (lists[c][list_of(win_e'(ew))].size() != 0)) begin
      int l;
      l = list_of(win_e'(ew));
      h.echo_t1[31:0] = sent_mem[lists[c][l][$urandom_range(0, lists[c][l].size()-1)]] +
          32'($urandom_range(0, 2500));
    end
    h.hold_ns = ($urandom_range(0, 3) == 0) ? 32'($urandom()) : 32'($urandom_range(0, 9000));
    h.flags.base_rx = rcv_rx[c][WIN_DATA].exists(int'(h.data_cum)) &&
        !rcv_ack[c][WIN_DATA].exists(int'(h.data_cum));
    e         = '0;
    e.ack     = h;
    if (h.pkt_type == PKT_EACK) begin
      // The receiver sees more packets, and accepts some of those it saw
      for (int w = 0; w < NUM_WIN; w++) begin
        seq_t cum;
        int   l;
        l   = list_of(win_e'(w));
        cum = (w == WIN_REQ) ? h.req_cum : ((w == WIN_PDATA) ? h.pdata_cum : h.data_cum);
        for (int j = 0; j < lists[c][l].size(); j++) begin
          int p;
          p = int'(dinfo[lists[c][l][j]].psn);
          if (!rcv_rx[c][w].exists(p) && ($urandom_range(0, 2) == 0)) rcv_rx[c][w][p] = 1'b1;
          if ((w != WIN_REQ) && rcv_rx[c][w].exists(
                  p
              ) && !rcv_ack[c][w].exists(
                  p
              ) && ((w == WIN_PDATA) || ($urandom_range(
                  0, 1
              ) == 0))) begin
            rcv_ack[c][w][p] = 1'b1;
          end
        end
        for (int i = 0; i < int'(EACK_DATA_BM); i++) begin
          int p;
          p = int'(seq_t'(cum + 1 + i));
          if (!in_win(mctx[c].win[w].una, mctx[c].win[w].next, seq_t'(p))) continue;
          case (w)
            WIN_REQ:   if ((i < int'(EACK_REQ_BM)) && rcv_rx[c][w].exists(p)) e.req_rx[i] = 1'b1;
            WIN_PDATA: if (rcv_ack[c][w].exists(p)) e.pdata_ack[i] = 1'b1;
            default: begin
              if (rcv_rx[c][w].exists(p)) e.data_rx[i] = 1'b1;
              if (rcv_ack[c][w].exists(p)) e.data_ack[i] = 1'b1;
            end
          endcase
        end
      end
    end
    model_ack(c, e, (h.pkt_type == PKT_EACK), now32());
    send_rx(c, (h.pkt_type == PKT_EACK) ? HDR_W'(e) : HDR_W'(h));
  endtask

  task automatic op_ack(int c);
    queue_ack(c);
    wait_quiet();
    compare("ack");
  endtask

  // Full RESYNC from the oldest outstanding request, else the oldest queued
  // one, then every outstanding packet again
  task automatic expect_unsync(int c);
    hdr_resync_t r;
    ctrl_pkt_t   k;
    bit          have;
    bit          found;
    seq_t        rsn;
    int          pend_lists[2] = '{L_PUSH, L_PULL};
    have = 0;
    rsn  = mctx[c].next_rsn;
    if (lists[c][L_REQ].size() != 0) begin
      have = 1;
      rsn  = dinfo[lists[c][L_REQ][0]].rsn;
    end
    foreach (lists[c][L_DATA][j]) begin
      int d;
      d = lists[c][L_DATA][j];
      if (dinfo[d].kind != DK_PULL_DATA) begin
        if (!have || seq_lt(dinfo[d].rsn, rsn)) rsn = dinfo[d].rsn;
        have = 1;
        break;
      end
    end
    found = have;
    foreach (pend_lists[i]) begin
      int d;
      if (!found && (lists[c][pend_lists[i]].size() != 0)) begin
        d = lists[c][pend_lists[i]][0];
        if (!have || seq_lt(dinfo[d].rsn, rsn)) rsn = dinfo[d].rsn;
        have = 1;
      end
    end
    r                   = '0;
    r.dst_cid           = mctx[c].remote_cid;
    r.pkt_type          = PKT_RESYNC;
    r.flags.full_resync = 1'b1;
    r.pdata_psn         = mctx[c].win[WIN_PDATA].una;
    r.psn               = mctx[c].win[WIN_DATA].una;
    r.rsn               = rsn;
    r.req_psn           = mctx[c].win[WIN_REQ].una;
    k                   = '0;
    k.conn              = conn_t'(c);
    k.flow_label        = mctx[c].flow_label;
    k.pkt_type          = PKT_RESYNC;
    k.hdr               = HDR_W'(r);
    exp_ctrl[c].push_back(k);
    // Packets go again at most once per REG_OOS_IVL
    if (!us_seen[c] || (time_t'(now32() - us_last[c]) >= cfg.oos_interval_ns)) begin
      us_seen[c] = 1'b1;
      us_last[c] = now32();
      set_cursors(c, cursor_set(c, '1, 1'b1), 1'b1);
    end
  endtask

  // A NACK naming a descriptor of c, sometimes stale
  task automatic queue_nack(int c, nack_kind_e kind);
    hdr_nack_t h;
    int d, pick;
    bit valid;
    int lsel;
    lsel = $urandom_range(0, 2);
    lsel = (lsel == 0) ? L_DATA : ((lsel == 1) ? L_REQ : L_PDW);
    if (lists[c][lsel].size() != 0) begin
      d = lists[c][lsel][$urandom_range(0, lists[c][lsel].size()-1)];
    end else begin
      d = $urandom_range(0, POOL - 1);
    end
    h              = '0;
    h.dst_cid      = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type     = PKT_NACK;
    h.kind         = kind;
    h.code         = 8'($urandom());
    h.psn          = dinfo[d].psn;
    h.rsn          = dinfo[d].rsn;
    h.flags.window = dinfo[d].win;
    h.retry_ns     = 32'($urandom_range(100, 50000));
    h.handle       = 32'(d);
    pick           = $urandom_range(0, 11);
    if (pick == 0) h.psn = h.psn + 1;
    if (pick == 1) h.handle = 32'(POOL + 3);
    if (pick == 2) h.flags.window = (h.flags.window == WIN_REQ) ? WIN_PDATA : WIN_REQ;
    if (pick == 3) h.rsn = h.rsn ^ seq_t'($urandom_range(1, 255));
    valid = (mctx[c].state == CONN_OPEN) && (pick > 3) && desc_live(c, d);
    if ((kind == NACK_OOS) && (mctx[c].state == CONN_OPEN)) begin
      // The push-data and request windows go again, below a kept packet
      set_cursors(c, cursor_set(c, 3'b011));
    end
    if ((kind == NACK_UNSYNC) && (mctx[c].state == CONN_OPEN)) expect_unsync(c);
    if (valid) begin
      case (kind)
        NACK_RNR, NACK_RESOURCE: begin
          int w;
          w = dinfo[d].win;
          // A kept packet acknowledged during its delay stays kept
          if ((s_state[c][w] == K_REFUSED) && !seq_le(mctx[c].win[w].una, s_psn[c][w])) begin
            op_count["refusal after the kept packet's ACK"]++;
          end
          if ((s_state[c][w] == K_PASSED) && seq_le(mctx[c].win[w].una, s_psn[c][w]) &&
              seq_lt(s_psn[c][w], dinfo[d].psn)) begin
            op_count["refusal keeps a kept packet that a walk passed"]++;
          end
          if (!((s_state[c][w] != K_EMPTY) && (seq_le(mctx[c].win[w].una, s_psn[c][w]) ?
                                                seq_lt(s_psn[c][w], dinfo[d].psn) :
                                                (s_state[c][w] == K_REFUSED)))) begin
            s_psn[c][w]  = dinfo[d].psn;
            s_desc[c][w] = d;
            if (w != WIN_PDATA) mctx[c].kept_rsn[w] = dinfo[d].rsn;
          end
          s_state[c][w]          = K_REFUSED;
          s_exp[c][w]            = now32() + h.retry_ns;
          // Sends of a refused packet no longer put off the RTO
          if (mctx[c].rs_last_desc == desc_t'(d)) mctx[c].rs_last_valid = 1'b0;
          mctx[c].win[w].refused = 1'b1;
          // A walk under way stops short of the kept packet
          if (!mctx[c].win[w].resend) begin
            mctx[c].win[w].resend_cut = 1'b0;
          end else if (!mctx[c].win[w].resend_cut || seq_lt(s_psn[c][w], mctx[c].win[w].resend_end)) begin
            mctx[c].win[w].resend_cut = 1'b1;
            mctx[c].win[w].resend_end = s_psn[c][w];
            op_count["walk cut by a refusal"]++;
          end
          expect_rnr_arm(c);
        end
        NACK_CIE: begin
          if (dinfo[d].kind == DK_PUSH) begin
            exp_cpl[d].push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_CIE,
                                 code: h.code});
          end
          exp_conv[d].push_back('{fill: 1'b1, host_err: 1'b0});
          op_count["descriptor turned into a fill"]++;
          if (!hand_to_walk(c, d, 1'b1)) expect_send(c, d, 1'b1);
        end
        default: ;
      endcase
    end
    send_rx(c, HDR_W'(h));
  endtask

  task automatic op_nack(int c, nack_kind_e kind);
    queue_nack(c, kind);
    wait_quiet();
    compare("nack");
  endtask

  task automatic op_rnr_expiry(int c, bit stale_ok = 1'b1);
    gen_t gen;
    gen = (stale_ok && ($urandom_range(0, 7) == 0)) ? mctx[c].gen + 1 : mctx[c].gen;
    if (gen != mctx[c].gen) stale_exp++;
    if ((mctx[c].state == CONN_OPEN) && (gen == mctx[c].gen)) begin
      for (int w = 0; w < NUM_WIN; w++) begin
        int d;
        if ((s_state[c][w] != K_REFUSED) || !t_le(s_exp[c][w], now32()) || rnr_deferred(c, w)) continue;
        d = s_desc[c][w];
        mctx[c].win[w].refused = 1'b0;
        if (desc_live(c, d) && (dinfo[d].psn == s_psn[c][w]) && (dinfo[d].win == win_e'(w))) begin
          // Only the kept packet goes again
          if (!hand_to_walk(c, d, 1'b0)) expect_send(c, d, 1'b0);
          s_state[c][w] = K_WAITING;
        end else begin
          s_state[c][w] = K_EMPTY;
          if (lists[c][list_of(win_e'(w))].size() != 0) begin
            start_resend(c, w, 1'b1);
            wake_rule(c);
          end
        end
        // A walk of the other window may wait for the kept packet
        if (mctx[c].ordered && (w != WIN_PDATA) && mctx[c].win[1-w].resend) wake_rule(c);
      end
      expect_rnr_arm(c);
    end
    drive_exp(TMR_RNR, c, gen);
    wait_quiet();
    compare("rnr expiry");
    check_stale("rnr expiry");
  endtask

  task automatic op_read_error(int c);
    int d, l;
    l = ($urandom_range(0, 1) != 0) ? L_DATA : L_PDW;
    if (lists[c][l].size() == 0) begin
      drive_done(c, 0, 1'b0);
      wait_quiet();
      compare("clean report");
      return;
    end
    d = lists[c][l][$urandom_range(0, lists[c][l].size()-1)];
    if ((mctx[c].state == CONN_OPEN) && desc_live(c, d)) begin
      // A pull response goes again as an error PULL_DATA, a push is filled
      if (dinfo[d].kind == DK_PUSH) begin
        exp_cpl[d].push_back('{desc: desc_t'(d), conn: conn_t'(c), status: CPL_HOST_ERR,
                             code: '0});
      end
      exp_conv[d].push_back('{fill: dinfo[d].kind != DK_PULL_DATA,
                              host_err: dinfo[d].kind == DK_PULL_DATA});
      if (dinfo[d].kind == DK_PULL_DATA) begin
        op_count["pull response turned into an error response"]++;
        expect_send(c, d, 1'b0, 1'b1);
      end else if (!hand_to_walk(c, d, 1'b1)) begin
        expect_send(c, d, 1'b1);
      end
    end
    drive_done(c, d, 1'b1);
    wait_quiet();
    compare("read error");
  endtask

  // The initiator layer reports a timed-out pull as a read error of its
  // PULL_REQ. An outstanding PULL_REQ is filled and sent as the fill. One the
  // scheduler has not taken is only marked, and its first send is the fill.
  task automatic op_pull_timeout(int c);
    int l, d;
    int pulls[$];
    case ($urandom_range(0, 2))
      0:       l = L_REQ;
      1:       l = L_PULL;
      default: l = L_PUSH;
    endcase
    foreach (lists[c][l][j]) begin
      if (dinfo[lists[c][l][j]].kind == DK_PULL_REQ) pulls.push_back(lists[c][l][j]);
    end
    if (pulls.size() == 0) return;
    d = pulls[$urandom_range(0, pulls.size() - 1)];
    if ((mctx[c].state == CONN_OPEN) && (dinfo[d].conn == c) && (dinfo[d].gen == mctx[c].gen)) begin
      if (l != L_REQ) begin
        exp_conv[d].push_back('{fill: 1'b1, host_err: 1'b0});
        op_count["pull marked as a fill before its first send"]++;
      end else if (desc_live(c, d)) begin
        exp_conv[d].push_back('{fill: 1'b1, host_err: 1'b0});
        op_count["outstanding pull request filled at its timeout"]++;
        if (!hand_to_walk(c, d, 1'b1)) expect_send(c, d, 1'b1);
      end
    end
    drive_done(c, d, 1'b1);
    wait_quiet();
    compare("pull timeout");
  endtask

  // Pick of a descriptor for its first send, and its departure
  task automatic drive_pick(int d);
    pick_valid <= 1'b1;
    pick_desc  <= desc_t'(d);
    @(posedge clk);
    pick_valid <= 1'b0;
    unsent[d] = 1'b1;
  endtask

  task automatic drive_sent(int d);
    sent_valid <= 1'b1;
    sent_desc  <= desc_t'(d);
    @(posedge clk);
    sent_valid <= 1'b0;
    unsent[d] = 1'b0;
  endtask

  // Mode of the last resend of ended walks: chosen at random, or forced to
  // 0 just left, 1 left long ago, 2 not left or 3 acknowledged
  task automatic op_rto(int c, bit stale_ok = 1'b1, int last_mode = -1);
    gen_t gen;
    int   held;
    int   mode;
    held = -1;
    gen  = (stale_ok && ($urandom_range(0, 9) == 0)) ? mctx[c].gen - 1 : mctx[c].gen;
    if (gen != mctx[c].gen) stale_exp++;

    // Now and then the newest data packet has not left yet
    if ((lists[c][L_DATA].size() != 0) && ($urandom_range(0, 3) == 0)) begin
      held = lists[c][L_DATA][$];
      drive_pick(held);
    end

    // Now and then resend walks have ended, and their last packet left just
    // now, long ago or not yet, or has been acknowledged since
    if (!resend_any(c) && ((last_mode >= 0) || ($urandom_range(0, 1) == 0))) begin
      int w, l, d;
      w = (last_mode >= 0) ? WIN_DATA : $urandom_range(0, NUM_WIN - 1);
      l = list_of(win_e'(w));
      mode = (last_mode >= 0) ? last_mode : ($urandom_range(0, 3) == 0) ? 3 : $urandom_range(0, 2);
      if (lists[c][l].size() != 0) begin
        d = lists[c][l][$urandom_range(0, lists[c][l].size() - 1)];
        mctx[c].rs_last_valid = 1'b1;
        mctx[c].rs_last_desc  = desc_t'(d);
        mctx[c].rs_last_win   = win_e'(w);
        mctx[c].rs_last_psn   = (mode == 3) ? mctx[c].win[w].una - seq_t'(1) : dinfo[d].psn;
        // The store holds the send time of the last copy that left, and a
        // resend that waits leaves an older one there
        case (mode)
          0: sent_mem[d] = now32() - 32'($urandom_range(0, 2000));
          1, 3: sent_mem[d] = now32() - rto_for(mctx[c].rto_backoff) - 32'd5000;
          default: sent_mem[d] = now32() - 32'($urandom_range(0, 40000)) - 32'd3000;
        endcase
        mctx[c].rs_last_at = (mode == 2) ? sent_mem[d] + 32'd2000 : sent_mem[d] - 32'd1000;
        backdoor_store(c);
      end
    end

    model_rto(c, gen);
    drive_exp(TMR_RETX, c, gen);
    wait_quiet();
    compare("rto");
    check_stale("rto");
    if (held >= 0) drive_sent(held);
  endtask

  // The probe waits until every packet it would send has been out for
  // REG_TLP, which is the same as the newest of them
  function automatic bit probe_early(int c);
    for (int w = 0; w < NUM_WIN; w++) begin
      int d;
      if (gate_timed(c, w)) begin
        d = lists[c][list_of(win_e'(w))][$];
        if (unsent[d] || (time_t'(now32() - sent_mem[d]) < cfg.tlp_ns)) return 1;
      end
    end
    return 0;
  endfunction

  // A kept packet at a window's tail, sent within REG_TLP, that the gate
  // passes over
  function automatic bit kept_tail_fresh(int c);
    for (int w = 0; w < NUM_WIN; w++) begin
      int d;
      if (gate_win(c, w) && !gate_timed(c, w)) begin
        d = lists[c][list_of(win_e'(w))][$];
        if (unsent[d] || (time_t'(now32() - sent_mem[d]) < cfg.tlp_ns)) return 1;
      end
    end
    return 0;
  endfunction

  // A head sent again before, with no later packet of its window sent
  // again, and a packet sent after its latest copy reported received
  function automatic bit head_lost(int c, int w);
    int l, d;
    l = list_of(win_e'(w));
    if (!gate_win(c, w) || !mctx[c].win[w].rack_valid || (lists[c][l].size() < 2)) return 0;
    d = lists[c][l][0];
    return mctx[c].win[w].retx_valid && (mctx[c].win[w].retx_hi == dinfo[d].psn) && !unsent[d] &&
           !t_le(mctx[c].win[w].rack_sent, sent_mem[d]);
  endfunction

  // Every expiry armed for the probe sends the heads lost again, put off or not
  task automatic send_lost_heads(int c, bit [NUM_WIN-1:0] lost, string kind);
    for (int w = 0; w < NUM_WIN; w++) begin
      if (lost[w]) begin
        expect_send(c, lists[c][list_of(win_e'(w))][0], 1'b0);
        op_count[kind]++;
      end
    end
  endtask

  task automatic model_rto(int c, gen_t gen);
    bit any, live;
    bit [NUM_WIN-1:0] lost;
    any  = 0;
    live = 0;
    for (int w = 0; w < NUM_WIN; w++) begin
      if (busy_win(c, w)) any = 1;
      if (busy_win(c, w) && !mctx[c].win[w].refused) live = 1;
    end
    if ((mctx[c].state == CONN_OPEN) && (gen == mctx[c].gen) && any && wait_any(c)) begin
      // Reorder window over: the packet each stopped search waits at is lost
      bit sent_any;
      bit [NUM_WIN-1:0] waited;
      time_t t;
      sent_any = 0;
      for (int w = 0; w < NUM_WIN; w++) waited[w] = mctx[c].win[w].rack_wait;
      for (int w = 0; w < NUM_WIN; w++) begin
        int l, r;
        bit waiting;
        l                        = list_of(win_e'(w));
        r                        = int'(mctx[c].win[w].rack_cnt);
        waiting                  = mctx[c].win[w].rack_wait;
        mctx[c].win[w].rack_wait = 1'b0;
        if (waiting && (r < lists[c][l].size()) && !mctx[c].win[w].refused && !mctx[c].win[w].resend &&
            !(((s_state[c][w] == K_REFUSED) || (s_state[c][w] == K_WAITING)) &&
              in_win(
                mctx[c].win[w].una, mctx[c].win[w].next, s_psn[c][w]
            )) && ((w != WIN_DATA) || (r != 0) || (mctx[c].win[w].mark_acked != 0)) &&
                !flag[lists[c][l][r]]) begin
          expect_send(c, lists[c][l][r], 1'b0);
          mctx[c].win[w].rack_desc = desc_t'(lists[c][l][r]);
          mctx[c].win[w].rack_cnt++;
          sent_any = 1;
        end
      end
      if (sent_any) retx_evt_exp[c]++;
      t = rto_for(mctx[c].rto_backoff);
      if (mctx[c].tlp_armed && (cfg.tlp_ns < t)) t = cfg.tlp_ns;
      arm_retx(c, stall_cap(c, now32() + t, waited));
      op_count["reorder expiry"]++;
    end else if ((mctx[c].state == CONN_OPEN) && (gen == mctx[c].gen) && any) begin
      // After resend walks the RTO runs from the departure of their last
      // packet while that packet is outstanding
      bit last_put_off;
      last_put_off = 0;
      if (!resend_any(c) && !(mctx[c].tlp_armed && live) && mctx[c].rs_last_valid) begin
        int   d;
        win_e lw;
        time_t rto;
        bit   waiting;
        d   = int'(mctx[c].rs_last_desc);
        lw  = mctx[c].rs_last_win;
        rto = rto_for(mctx[c].rto_backoff);
        waiting = !t_le(mctx[c].rs_last_at, sent_mem[d]);
        if (in_win(mctx[c].win[lw].una, mctx[c].win[lw].next, mctx[c].rs_last_psn) &&
            (waiting || (time_t'(now32() - sent_mem[d]) < rto))) begin
          last_put_off = 1;
          op_count[waiting ? "RTO put off, last resend not left" : "RTO put off after a walk"]++;
          arm_retx(c, (waiting ? now32() : sent_mem[d]) + rto);
        end else begin
          mctx[c].rs_last_valid = 1'b0;
          op_count["RTO after a walk"]++;
        end
      end
      if (last_put_off) begin
      end else if (resend_any(c) || (!(mctx[c].tlp_armed && live) && (cursor_set(c, '1) == '0))) begin
        // A walk under way, or only refused windows with nothing below
        // their kept packets: re-arm, no retry
        mctx[c].tlp_armed = 1'b0;
        arm_retx(c, now32() + rto_for(mctx[c].rto_backoff));
        op_count[resend_any(c) ? "RTO during a walk" : "RTO with refused windows"]++;
      end else if (mctx[c].tlp_armed && live && probe_early(c)) begin
        // Probe gate: REG_TLP from the newest send, or from now for a packet
        // that has not left
        time_t newest;
        bit    found;
        bit    held;
        newest = '0;
        found  = 0;
        held   = 0;
        for (int w = 0; w < NUM_WIN; w++) begin
          int d;
          if (gate_timed(c, w)) begin
            d = lists[c][list_of(win_e'(w))][$];
            if (unsent[d]) held = 1;
            if (!found || t_le(newest, sent_mem[d])) newest = sent_mem[d];
            found = 1;
          end
        end
        for (int w = 0; w < NUM_WIN; w++) lost[w] = head_lost(c, w);
        send_lost_heads(c, lost, "put-off expiry with a lost head");
        op_count[held ? "probe put off, not left" : "probe put off"]++;
        arm_retx(c, (held ? now32() : newest) + cfg.tlp_ns);
      end else if (mctx[c].tlp_armed && live) begin
        // Tail-loss probe: the newest packet of each live window, then a
        // second probe, unless each of them had been sent again, then the RTO
        bit again;
        time_t t;
        if (kept_tail_fresh(c)) op_count["probe past a fresh kept packet"]++;
        again = 1;
        for (int w = 0; w < NUM_WIN; w++) begin
          int d;
          if (gate_win(c, w)) begin
            d = lists[c][list_of(win_e'(w))][$];
            if (!mctx[c].win[w].retx_valid || (mctx[c].win[w].retx_hi != dinfo[d].psn)) again = 0;
          end
        end
        for (int w = 0; w < NUM_WIN; w++) lost[w] = head_lost(c, w);
        for (int w = 0; w < NUM_WIN; w++) begin
          int l;
          l = list_of(win_e'(w));
          if (busy_win(c, w) && !mctx[c].win[w].refused) expect_send(c, lists[c][l][$], 1'b0);
        end
        send_lost_heads(c, lost, "probe with a lost head");
        mctx[c].tlp_armed = !again;
        op_count[again ? "second probe" : "probe"]++;
        t = rto_for(mctx[c].rto_backoff);
        if (mctx[c].tlp_armed && (cfg.tlp_ns < t)) t = cfg.tlp_ns;
        arm_retx(c, now32() + t);
      end else if (mctx[c].retries >= cfg.retry_limit) begin
        exp_err[c].push_back('{kind: EVT_RETRY_LIMIT, conn: conn_t'(c), info: '0});
        exp_rx_error[c]++;
        op_count["retry limit"]++;
        mctx[c].state = CONN_ERROR;
        expect_walk(c, CPL_RETRY_EXC);
      end else begin
        mctx[c].retries++;
        set_cursors(c, cursor_set(c, '1));
        if (mctx[c].rto_backoff != 4'd15) mctx[c].rto_backoff++;
        exp_rue[c].push_back('{conn: conn_t'(c), kind: RUE_TIMEOUT, sample_valid: 1'b0,
                             fabric_ns: '0, host_ns: '0, acked: '0, now: now32()});
        arm_retx(c, now32() + rto_for(mctx[c].rto_backoff));
      end
    end
  endtask

  task automatic op_teardown(int c);
    expect_walk(c, CPL_CLOSED);
    mctx[c].state = CONN_CLOSED;
    mctx[c].gen   = mctx[c].gen + 1;
    exp_td_done++;
    drive_td(c);
    wait_quiet();
    compare("teardown");
  endtask

  // ACKs and NACKs of several connections, back to back
  task automatic op_burst(int count, int hot);
    int c;
    // ACKs of one lock apply side by side with the searches of the ones
    // before, so the bitmaps are checked one ACK at a time
    eack_ok = 0;
    for (int n = 0; n < count; n++) begin
      c = (hot > 0) ? $urandom_range(0, hot - 1) : $urandom_range(0, NUM_CONN - 1);
      case ($urandom_range(
          0, 11
      ))
        0:       queue_nack(c, NACK_RNR);
        1:       queue_nack(c, NACK_CIE);
        2: begin
          case ($urandom_range(
              0, 2
          ))
            0:       queue_nack(c, NACK_RESOURCE);
            1:       queue_nack(c, NACK_OOS);
            default: queue_nack(c, NACK_UNSYNC);
          endcase
        end
        default: queue_ack(c);
      endcase
    end
    wait_quiet();
    compare("burst");
    eack_ok = 1;
  endtask

  // ===========================================================================
  // Rate checks
  // ===========================================================================

  task automatic use_store(bit to_fast);
    tx_ctx_t keep[NUM_CONN];
    for (int c = 0; c < NUM_CONN; c++) keep[c] = ctx_get(c);
    fast = to_fast;
    for (int c = 0; c < NUM_CONN; c++) ctx_put(c, keep[c]);
  endtask

  task automatic fast_timing();
    bp_pct  = 0;
    eack_ok = 0;
    use_store(1'b1);
    repeat (4) @(posedge clk);
  endtask

  task automatic slow_timing();
    use_store(1'b0);
    eack_ok = 1;
  endtask

  task automatic fill_data(int c, int count);
    for (int i = 0; i < count; i++) begin
      if (lists[c][L_DATA].size() < int'(DATA_WIN)) append(c, L_DATA, DK_PUSH);
    end
    backdoor_store(c);
  endtask

  // One ACK per connection, each releasing one descriptor
  task automatic rate_other_conns();
    longint span;
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) fill_data(c, 3);
    acc_cycle.delete();
    for (int r = 0; r < 2; r++) begin
      for (int c = 0; c < NUM_CONN; c++) begin
        if (mctx[c].state != CONN_OPEN) continue;
        queue_ack(c, 1);
        n++;
      end
    end
    wait_quiet();
    compare("rate, other connections");
    span = acc_cycle[$] - acc_cycle[0];
    $display("MEASURED %0d ACKs of different connections accepted in %0d cycles", n, span + 1);
    if (span > 2 * longint'(n - 1) + 2)
      fail("ACKs of different connections slower than one per two cycles");
  endtask

  // ACKs of one connection back to back, and one ACK that releases many
  task automatic rate_one_conn(int c, int acks, int step, int long_release);
    longint span, rue_delay;
    int drops;
    setup_conn(c);
    fill_data(c, acks * step + 2);
    acc_cycle.delete();
    drop_cycle.delete();
    rue_cycle.delete();
    for (int i = 0; i < acks; i++) queue_ack(c, step);
    wait_quiet();
    compare("rate, one connection");
    // The lock is taken once, while the first ACKs wait
    span  = acc_cycle[$] - acc_cycle[3];
    drops = drop_cycle[c].size();
    $display("MEASURED %0d ACKs of one connection accepted in %0d cycles after the first three",
             acks - 3, span + 1);
    if (span > 2 * longint'(acks - 4) + 2)
      fail("ACKs of one connection slower than one per two cycles");
    span = drop_cycle[c][$] - drop_cycle[c][0];
    $display("MEASURED %0d descriptors of one connection released in %0d cycles", drops, span + 1);
    if (span > 2 * longint'(drops - 1) + 2) fail("releases slower than one per two cycles");

    acc_cycle.delete();
    drop_cycle.delete();
    rue_cycle.delete();
    fill_data(c, long_release);
    queue_ack(c, long_release);
    wait_quiet();
    compare("rate, long release");
    rue_delay = rue_cycle[c][0] - acc_cycle[0];
    span      = drop_cycle[c][$] - drop_cycle[c][0];
    drops     = drop_cycle[c].size();
    $display("MEASURED rate-update event %0d cycles after an ACK that releases %0d descriptors",
             rue_delay, drops);
    $display("MEASURED %0d descriptors released by one ACK in %0d cycles", drops, span + 1);
    if (drops < long_release) fail("long release incomplete");
    if (rue_delay > 21) fail("rate-update event waits for the release walk");
    if (span > 2 * longint'(drops - 1) + 2) fail("long release slower than one per two cycles");
  endtask

  // A burst of ACKs of different connections, one for each job entry, is
  // taken at one a cycle, and so are their lock requests
  task automatic rate_back_to_back();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) fill_data(c, 2);
    acc_cycle.delete();
    acc_conn_cycle.delete();
    lock_cycle.delete();
    wr_cycle.delete();
    for (int c = 0; (c < NUM_CONN) && (n < int'(JOBS)); c++) begin
      if (mctx[c].state != CONN_OPEN) continue;
      queue_ack(c, 1);
      n++;
    end
    wait_quiet();
    compare("rate, back to back");
    begin
      longint life, most;
      most = 0;
      life = 0;
      foreach (acc_conn_cycle[c]) begin
        if (!wr_cycle.exists(c)) begin
          fail($sformatf("no write-back of connection %0d", c));
          continue;
        end
        life += wr_cycle[c][0] - acc_conn_cycle[c][0] + 1;
        if (wr_cycle[c][0] - acc_conn_cycle[c][0] + 1 > most) most = wr_cycle[c][0] - acc_conn_cycle[c][0] + 1;
      end
      $display("MEASURED job entry life from intake to write-back %0.1f cycles on average, %0d at most, over %0d back-to-back ACKs",
               real'(life) / real'(n), most, n);
    end
    $display("MEASURED %0d ACKs of different connections back to back accepted in %0d cycles, %0d locks requested in %0d cycles",
             n, acc_cycle[$] - acc_cycle[0] + 1, lock_cycle.size(), lock_cycle[$] - lock_cycle[0] + 1);
    if (acc_cycle.size() != n) fail("back-to-back ACKs not all taken");
    if (acc_cycle[$] - acc_cycle[0] != longint'(n - 1)) fail("back-to-back ACKs slower than one a cycle");
    if (lock_cycle[$] - lock_cycle[0] != longint'(lock_cycle.size() - 1)) begin
      fail("lock requests of back-to-back ACKs slower than one a cycle");
    end
  endtask

  // The store loses one grant cycle in four, as bank conflicts do, and the
  // ACK rate of one every two cycles still holds over four rounds
  task automatic rate_bank_conflicts();
    longint span;
    int n;
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) fill_data(c, 5);
    acc_cycle.delete();
    u_ctx_fast.stall_pct = 25;
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < NUM_CONN; c++) begin
        if (mctx[c].state != CONN_OPEN) continue;
        queue_ack(c, 1);
        n++;
      end
    end
    wait_quiet();
    u_ctx_fast.stall_pct = 0;
    compare("rate, bank conflicts");
    span = acc_cycle[$] - acc_cycle[0];
    $display("MEASURED %0d ACKs with one store grant in four lost accepted in %0d cycles", n, span + 1);
    if (span > 2 * longint'(n - 1)) fail("lost store cycles not made up");
  endtask

  // A long release of one connection while ACKs of the others pass it: the
  // others are applied and written back before the long walk ends
  task automatic long_release_passed(int a);
    int n;
    setup_conn(a);
    fill_data(a, 120);
    for (int c = 0; c < NUM_CONN; c++) if (c != a) fill_data(c, 2);
    acc_cycle.delete();
    drop_cycle.delete();
    rue_cycle.delete();
    queue_ack(a, 110);
    n = 0;
    for (int c = 0; c < NUM_CONN; c++) begin
      if ((c == a) || (mctx[c].state != CONN_OPEN)) continue;
      queue_ack(c, 1);
      n++;
    end
    wait_quiet();
    compare("long release passed");
    if (drop_cycle[a].size() < 110) fail("long release incomplete");
    foreach (rue_cycle[c]) begin
      if (c == a) continue;
      if (!drop_cycle.exists(c) || (drop_cycle[c][$] >= drop_cycle[a][$])) begin
        fail($sformatf("ACK of connection %0d held behind a long release", c));
      end
    end
    $display("MEASURED %0d ACKs of other connections released while one ACK released %0d descriptors in %0d cycles",
             n, drop_cycle[a].size(), drop_cycle[a][$] - drop_cycle[a][0] + 1);
  endtask

  // ===========================================================================
  // Serial engine bounds
  // ===========================================================================

  // An RTO of connection a with many packets holds up an ACK of connection
  // b only while two ACKs of a wait in front of it, and by at most the job,
  // which sets the resend cursors and ends in a bound of its own. The RTO
  // and the teardown each take at most JOB_BOUND cycles from the serial
  // engine's context answer to its write-back (interface section 6.4).
  localparam int JOB_BOUND = 16;

  task automatic serial_bounds(int a, int b);
    int     sent;
    int     walked;
    longint job;
    longint held;
    longint span;
    setup_conn(a);
    fill_data(a, 48);
    for (int i = 0; i < 12; i++) append(a, L_REQ, DK_PULL_REQ);
    backdoor_store(a);
    fill_data(b, 2);
    sent = lists[a][L_DATA].size() + lists[a][L_REQ].size();
    acc_conn_cycle.delete();
    model_rto(a, mctx[a].gen);
    fork
      drive_exp(TMR_RETX, a, mctx[a].gen);
    join_none
    @(posedge clk);
    queue_ack(a, 1);
    queue_ack(a, 1);
    queue_ack(b, 1);
    wait_quiet();
    compare("serial bound, rto");
    job  = rs_wake_cycle - exp_cycle;
    held = acc_conn_cycle[b][0] - exp_cycle;
    span = serial_wb_cycle - serial_ans_cycle;
    $display("MEASURED RTO of %0d packets in %0d cycles (job %0d), another ACK held %0d cycles",
             sent, job + 1, span, held);
    if ((job < 0) || (job > 21 + JOB_BOUND)) fail("RTO slower than its stated bound");
    if ((span <= 0) || (span > JOB_BOUND)) fail("RTO job past its bound");
    if (held > 41 + JOB_BOUND) fail("ACK of another connection held past the bound");

    walked = 0;
    for (int k = 0; k < NUM_LISTS; k++) walked += lists[a][k].size();
    expect_walk(a, CPL_CLOSED);
    mctx[a].state = CONN_CLOSED;
    mctx[a].gen   = mctx[a].gen + 1;
    exp_td_done++;
    drive_td(a);
    wait_quiet();
    compare("serial bound, teardown");
    job = td_done_cycle - td_cycle;
    held = serial_free_cycle - td_cycle;
    span = serial_wb_cycle - serial_ans_cycle;
    $display("MEASURED teardown of %0d descriptors in %0d cycles (job %0d), serial engine held %0d",
             walked, job + 1, span, held);
    if (job > 21 + 6 * longint'(walked)) fail("teardown slower than its stated bound");
    if (walked < 40) fail("teardown bound measured on too few descriptors");
    if ((span <= 0) || (span > JOB_BOUND)) fail("teardown job past its bound");
    if (held > 20) fail("teardown held the ACK class past its bound");
    setup_conn(a);
  endtask

  // Waits until the serial engine has no job in progress or waiting
  task automatic wait_serial();
    int quiet, spins;
    quiet = 0;
    spins = 0;
    while (quiet < 6) begin
      @(posedge clk);
      spins++;
      if (spins > 4000) fail("serial job never finished");
      quiet = (!dut.u_serial.act_o && !dut.job_valid && !exp_valid) ? quiet + 1 : 0;
    end
  endtask

  // Seven retry limits whose walks stall on the reference port leave one
  // entry of the walk queue free, which is kept for a teardown. An eighth
  // retry limit then re-arms the timer for the current RTO with no retry,
  // and keeps its connection open.
  task automatic walk_queue_full(int first);
    int c;
    // A teardown drops the list references first, which clears the marks
    // of descriptors that earlier cases left on these connections
    for (int k = 0; k < 8; k++) op_teardown(first + k);
    ref_hold = 1'b1;
    for (int k = 0; k < 8; k++) begin
      c = first + k;
      setup_conn(c);
      fill_data(c, 4);
      mctx[c].retries   = cfg.retry_limit;
      mctx[c].tlp_armed = 1'b0;
      backdoor_store(c);
    end
    for (int k = 0; k < 8; k++) begin
      c = first + k;
      if (k < 7) begin
        model_rto(c, mctx[c].gen);
      end else begin
        arm_retx(c, now32() + rto_for(mctx[c].rto_backoff));
      end
      drive_exp(TMR_RETX, c, mctx[c].gen);
      wait_serial();
    end
    if (dut.u_serial.u_drain.level_o != 7) begin
      fail($sformatf("walk queue holds %0d connections, expected 7",
                     dut.u_serial.u_drain.level_o));
    end
    ref_hold = 1'b0;
    wait_quiet();
    compare("walk queue full");
    if (mctx[first+7].state != CONN_OPEN) fail("deferred retry limit closed its connection");
    op_count["retry limit deferred"]++;
    op_teardown(first + 7);
    for (int k = 0; k < 8; k++) setup_conn(first + k);
  endtask

  // Read-error reports of one connection wait while the fill of the first
  // is stopped at the retransmission port. A NACK_OOS of another connection
  // that arrives then is taken ahead of the waiting reports, and before the
  // port is released 200 cycles later.
  task automatic nack_beside_reports(int a, int b);
    int d[$];
    int spins;
    int passed;
    setup_conn(a);
    fill_data(a, 6);
    setup_conn(b);
    fill_data(b, 4);
    for (int k = 0; k < 4; k++) begin
      int x;
      x = lists[a][L_DATA][k];
      exp_cpl[x].push_back('{desc: desc_t'(x), conn: conn_t'(a), status: CPL_HOST_ERR,
                           code: '0});
      exp_conv[x].push_back('{fill: 1'b1, host_err: 1'b0});
      if (!hand_to_walk(a, x, 1'b1)) expect_send(a, x, 1'b1);
      d.push_back(x);
    end
    retx_hold = 1'b1;
    fork
      foreach (d[k]) drive_done(a, d[k], 1'b1);
    join_none
    spins = 0;
    while (!(dut.u_serial.retx_valid_o && (dut.u_intake.done_count == 3))) begin
      @(posedge clk);
      if (++spins > 2000) fail("reports never queued behind a held fill");
    end
    queue_nack(b, NACK_OOS);
    passed = 0;
    spins  = 0;
    while (!(dut.u_intake.job_take && (dut.u_intake.job.kind == hrm_ack_proc_pkg::J_NACK))) begin
      if (dut.u_intake.done_q_pop) passed++;
      @(posedge clk);
      spins++;
      if (spins == 200) retx_hold = 1'b0;
      if (spins > 4000) fail("NACK never taken");
    end
    retx_hold = 1'b0;
    $display("MEASURED NACK beside read-error reports taken %0d cycles after it was sent, %0d reports ahead of it",
             spins, passed);
    if (passed != 0) fail("a waiting NACK was taken behind queued read-error reports");
    if (spins >= 200) fail("a NACK waited for the retransmission port of another connection");
    wait_quiet();
    compare("nack beside reports");
    op_count["nack beside reports"]++;
  endtask

  // ===========================================================================
  // Directed refusal sequence
  // ===========================================================================

  // A refused push is kept; after the delay only it goes again, and its
  // acknowledgment starts the resend of the rest of the window
  task automatic refusal_sequence(int c);
    hdr_nack_t h;
    tx_ctx_t stored;
    int d;
    setup_conn(c);
    mctx[c].sched = SCH_IDLE;
    fill_data(c, 6);
    for (int i = 0; i < 3; i++) append(c, L_PDW, DK_PULL_DATA);
    backdoor_store(c);
    d                             = lists[c][L_DATA][2];
    h                             = '0;
    h.dst_cid                     = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type                    = PKT_NACK;
    h.kind                        = NACK_RNR;
    h.psn                         = dinfo[d].psn;
    h.rsn                         = dinfo[d].rsn;
    h.flags.window                = WIN_DATA;
    h.retry_ns                    = 32'd3000;
    h.handle                      = 32'(d);
    s_state[c][WIN_DATA]          = K_REFUSED;
    s_psn[c][WIN_DATA]            = dinfo[d].psn;
    s_desc[c][WIN_DATA]           = d;
    s_exp[c][WIN_DATA]            = now32() + 32'd3000;
    mctx[c].kept_rsn[WIN_DATA]    = dinfo[d].rsn;
    mctx[c].win[WIN_DATA].refused = 1'b1;
    expect_rnr_arm(c);
    send_rx(c, HDR_W'(h));
    wait_quiet();
    compare("refusal");
    stored = ctx_get(c);
    if (!stored.win[WIN_DATA].refused) fail("refused flag not set");

    // RTO leaves the refused window alone and resends the pull-data window
    op_rto(c, 1'b0);

    // Delay over: the kept packet alone
    ts = ts + 64'd3000;
    op_rnr_expiry(c, 1'b0);
    stored = ctx_get(c);
    if (stored.win[WIN_DATA].refused) fail("refused flag not cleared");

    // Its acknowledgment wakes the connection for the rest of the window
    queue_ack(c, 3);
    wait_quiet();
    compare("kept packet acknowledged");
    stored = ctx_get(c);
    if (!stored.win[WIN_DATA].resend) fail("resend not set");
  endtask

  // A search waits at the base, and a later ACK with a newer echo declares
  // the packet lost, which puts the timer back to the probe or the RTO
  task automatic reorder_sequence(int c);
    hdr_ack_t h;
    hdr_eack_t e;
    setup_conn(c);
    mctx[c].sched = SCH_IDLE;
    fill_data(c, 4);
    sent_mem[lists[c][L_DATA][0]] = now32() - 32'd9000;
    sent_mem[lists[c][L_DATA][1]] = now32() - 32'd8500;
    sent_mem[lists[c][L_DATA][2]] = now32() - 32'd9000;
    sent_mem[lists[c][L_DATA][3]] = now32() - 32'd1000;
    h                = '0;
    h.dst_cid        = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type       = PKT_EACK;
    h.data_cum       = mctx[c].win[WIN_DATA].una;
    h.req_cum        = mctx[c].win[WIN_REQ].una;
    h.pdata_cum      = mctx[c].win[WIN_PDATA].una;
    h.flags.window   = WIN_DATA;
    h.echo_psn       = dinfo[lists[c][L_DATA][1]].psn;
    h.echo_t1        = {32'd0, sent_mem[lists[c][L_DATA][1]]};
    e                = '0;
    e.ack            = h;
    e.data_rx[0]     = 1'b1;
    model_ack(c, e, 1'b1, now32());
    send_rx(c, HDR_W'(e));
    wait_quiet();
    compare("reorder wait");
    if (!mctx[c].win[WIN_DATA].rack_wait) fail("the search did not wait");

    h.echo_psn   = dinfo[lists[c][L_DATA][3]].psn;
    h.echo_t1    = {32'd0, sent_mem[lists[c][L_DATA][3]]};
    e.ack        = h;
    e.data_rx[2] = 1'b1;
    model_ack(c, e, 1'b1, now32());
    send_rx(c, HDR_W'(e));
    wait_quiet();
    compare("reorder wait ended by a search");
  endtask

  // A search waits at the base, and the reorder expiry declares the packet
  // lost
  task automatic reorder_expiry_sequence(int c);
    hdr_ack_t h;
    hdr_eack_t e;
    setup_conn(c);
    mctx[c].sched = SCH_IDLE;
    fill_data(c, 3);
    sent_mem[lists[c][L_DATA][0]] = now32() - 32'd9000;
    sent_mem[lists[c][L_DATA][1]] = now32() - 32'd8500;
    sent_mem[lists[c][L_DATA][2]] = now32() - 32'd1000;
    h                = '0;
    h.dst_cid        = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type       = PKT_EACK;
    h.data_cum       = mctx[c].win[WIN_DATA].una;
    h.req_cum        = mctx[c].win[WIN_REQ].una;
    h.pdata_cum      = mctx[c].win[WIN_PDATA].una;
    h.flags.window   = WIN_DATA;
    h.echo_psn       = dinfo[lists[c][L_DATA][1]].psn;
    h.echo_t1        = {32'd0, sent_mem[lists[c][L_DATA][1]]};
    e                = '0;
    e.ack            = h;
    e.data_rx[0]     = 1'b1;
    model_ack(c, e, 1'b1, now32());
    send_rx(c, HDR_W'(e));
    wait_quiet();
    compare("reorder wait");
    if (!mctx[c].win[WIN_DATA].rack_wait) fail("the search did not wait");
    op_rto(c, 1'b0);
  endtask

  // After resend walks the RTO waits for their last packet to have been out
  // for the RTO, and is taken at once when it was acknowledged
  task automatic last_resend_sequence(int c);
    setup_conn(c);
    mctx[c].sched = SCH_IDLE;
    fill_data(c, 4);
    backdoor_store(c);
    for (int mode = 0; mode < 4; mode++) begin
      op_rto(c, 1'b0, mode);
      if (mctx[c].win[WIN_DATA].resend) begin
        for (int w = 0; w < NUM_WIN; w++) mctx[c].win[w].resend = 1'b0;
        mctx[c].rs_ring = 1'b0;
        backdoor_store(c);
      end
    end
  endtask

  // A head sent again once and lost again goes out behind the probe of the
  // tail, and at an expiry that the gate puts off. Modes: a packet sent
  // REG_REORDER after the copy reported, one sent just after it, and the
  // first again with a tail that left less than REG_TLP ago.
  task automatic lost_head_sequence(int c);
    string kinds[3] = '{"probe with a lost head", "probe with a lost head",
                        "put-off expiry with a lost head"};
    for (int mode = 0; mode < 3; mode++) begin
      int    head;
      int    seen;
      time_t later;
      later = (mode == 1) ? 32'd1 : cfg.reorder_ns + 32'd1000;
      setup_conn(c);
      mctx[c].sched     = SCH_IDLE;
      mctx[c].tlp_armed = 1'b1;
      fill_data(c, 3);
      head = lists[c][L_DATA][0];
      for (int i = 1; i < 3; i++) sent_mem[lists[c][L_DATA][i]] = now32() - cfg.tlp_ns - 32'd4000;
      if (mode == 2) sent_mem[lists[c][L_DATA][2]] = now32() - cfg.tlp_ns / 2;
      sent_mem[head]                   = now32() - cfg.tlp_ns - cfg.reorder_ns - 32'd6000;
      mctx[c].win[WIN_DATA].retx_valid = 1'b1;
      mctx[c].win[WIN_DATA].retx_hi    = dinfo[head].psn;
      mctx[c].win[WIN_DATA].rack_valid = 1'b1;
      mctx[c].win[WIN_DATA].rack_sent  = sent_mem[head] + later;
      mctx[c].win[WIN_DATA].rack_cnt   = 1;
      mctx[c].win[WIN_DATA].rack_desc  = desc_t'(head);
      backdoor_store(c);
      seen = op_count.exists(kinds[mode]) ? op_count[kinds[mode]] : 0;
      model_rto(c, mctx[c].gen);
      drive_exp(TMR_RETX, c, mctx[c].gen);
      wait_quiet();
      compare(kinds[mode]);
      if (!op_count.exists(kinds[mode]) || (op_count[kinds[mode]] == seen)) begin
        fail($sformatf("mode %0d: the model saw no lost head", mode));
      end
    end
  endtask

  // The tail of the push-data window is refused and sent again after its
  // delay. An expiry armed for the probe just after that send probes at
  // once, since the kept packet's own send time does not put the probe off.
  task automatic kept_tail_sequence(int c);
    hdr_nack_t h;
    int        d;
    int        seen;
    setup_conn(c);
    mctx[c].sched   = SCH_IDLE;
    mctx[c].ordered = 1'b0;
    fill_data(c, 3);
    for (int i = 0; i < 3; i++) sent_mem[lists[c][L_DATA][i]] = now32() - cfg.tlp_ns - 32'd4000;
    d                             = lists[c][L_DATA][2];
    h                             = '0;
    h.dst_cid                     = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type                    = PKT_NACK;
    h.kind                        = NACK_RNR;
    h.psn                         = dinfo[d].psn;
    h.rsn                         = dinfo[d].rsn;
    h.flags.window                = WIN_DATA;
    h.retry_ns                    = 32'd3000;
    h.handle                      = 32'(d);
    s_state[c][WIN_DATA]          = K_REFUSED;
    s_psn[c][WIN_DATA]            = dinfo[d].psn;
    s_desc[c][WIN_DATA]           = d;
    s_exp[c][WIN_DATA]            = now32() + 32'd3000;
    mctx[c].kept_rsn[WIN_DATA]    = dinfo[d].rsn;
    mctx[c].win[WIN_DATA].refused = 1'b1;
    expect_rnr_arm(c);
    send_rx(c, HDR_W'(h));
    wait_quiet();
    compare("refusal of the tail");

    // Delay over: the kept packet leaves again, just before the expiry
    ts = ts + 64'd3000;
    op_rnr_expiry(c, 1'b0);
    sent_mem[d]       = now32() - 32'd500;
    mctx[c].tlp_armed = 1'b1;
    backdoor_store(c);
    if (!kept_tail_fresh(c) || probe_early(c)) fail("kept packet at the tail not set up");
    seen = op_count.exists("probe past a fresh kept packet") ?
        op_count["probe past a fresh kept packet"] : 0;
    model_rto(c, mctx[c].gen);
    drive_exp(TMR_RETX, c, mctx[c].gen);
    wait_quiet();
    compare("probe past a fresh kept packet");
    if (op_count["probe past a fresh kept packet"] == seen) fail("the model sent no probe");
  endtask

  // A push held at the base is reported by base_rx, and the search passes it
  task automatic base_rx_sequence(int c);
    hdr_ack_t h;
    hdr_eack_t e;
    setup_conn(c);
    mctx[c].sched = SCH_IDLE;
    fill_data(c, 3);
    sent_mem[lists[c][L_DATA][0]] = now32() - 32'd9000;
    h                = '0;
    h.dst_cid        = '{gen: mctx[c].gen, index: 24'(c)};
    h.pkt_type       = PKT_EACK;
    h.data_cum       = mctx[c].win[WIN_DATA].una;
    h.req_cum        = mctx[c].win[WIN_REQ].una;
    h.pdata_cum      = mctx[c].win[WIN_PDATA].una;
    h.flags.window   = WIN_DATA;
    h.flags.base_rx  = 1'b1;
    h.echo_psn       = dinfo[lists[c][L_DATA][2]].psn;
    h.echo_t1        = {32'd0, now32()};
    e                = '0;
    e.ack            = h;
    e.data_rx[1]     = 1'b1;
    e.data_ack[1]    = 1'b1;
    model_ack(c, e, 1'b1, now32());
    send_rx(c, HDR_W'(e));
    wait_quiet();
    compare("base_rx");
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic idle_inputs();
    rx_q.delete();
    rx_valid   = 0;
    rx         = '0;
    done_valid = 0;
    done       = '0;
    td_valid   = 0;
    td_conn    = '0;
    exp_valid  = 0;
    exp_evt    = '0;
    pick_valid = 0;
    pick_desc  = '0;
    sent_valid = 0;
    sent_desc  = '0;
  endtask

  task automatic reset_model();
    free_q.delete();
    for (int c = 0; c < NUM_CONN; c++) begin
      for (int w = 0; w < NUM_WIN; w++) s_state[c][w] = K_EMPTY;
      us_seen[c] = 1'b0;
    end
    for (int d = 0; d < POOL; d++) begin
      free_q.push_back(d);
      dinfo[d] = '{kind: DK_PUSH, conn: -1, gen: '0, win: WIN_DATA, psn: '0, rsn: '0, queued: 1'b0};
    end
    for (int c = 0; c < NUM_CONN; c++) begin
      for (int k = 0; k < NUM_LISTS; k++) lists[c][k].delete();
      setup_conn(c);
    end
    clear_outputs();
    send_refs.delete();
  endtask

  task automatic random_ops(int count, int hot);
    int c;
    for (int n = 0; n < count; n++) begin
      c  = (hot > 0) ? $urandom_range(0, hot - 1) : $urandom_range(0, NUM_CONN - 1);
      ts = ts + 64'($urandom_range(0, 5000));
      case ($urandom_range(
          0, 22
      ))
        0, 1, 2, 3, 4: send_some(c);
        5, 6, 7, 8: begin
          op_ack(c);
          // A window that waits for the reorder window: let it expire
          if (wait_any(c) && ($urandom_range(0, 1) == 0)) op_rto(c, 1'b0);
        end
        9:             op_nack(c, NACK_RNR);
        10:            op_nack(c, NACK_RESOURCE);
        11:            op_nack(c, NACK_CIE);
        12:            op_nack(c, ($urandom_range(0, 1) != 0) ? NACK_OOS : NACK_UNSYNC);
        13, 14:        op_rnr_expiry(c);
        15:            op_read_error(c);
        22:            op_pull_timeout(c);
        16, 17:        op_rto(c);
        18, 19: begin
          for (int k = 0; k < 6; k++) send_some($urandom_range(0, NUM_CONN - 1));
          op_burst($urandom_range(2, 24), hot);
        end
        default: begin
          if ($urandom_range(0, 3) == 0) begin
            op_teardown(c);
            setup_conn(c);
          end else begin
            send_some(c);
          end
        end
      endcase
    end
  endtask

  initial begin
    failed          = 0;
    cycle           = 0;
    ops             = 0;
    bp_pct          = 0;
    ref_hold        = 1'b0;
    retx_hold       = 1'b0;
    ts              = 64'h0000_0001_FFFF_0000;
    cfg             = CFG_DEFAULT;
    cfg.retry_limit = 8'd3;
    cfg.rto_min_ns  = 32'd20000;
    cfg.rto_max_ns  = 32'd200000;
    eack_ok         = 1;
    idle_inputs();
    rst_n = 0;

    #1 reset_model();
    repeat (4) @(posedge clk);
    #1 rst_n = 1;
    store_all();

    // The slot sweep holds every input for NUM_CONN cycles
    send_some(0);
    send_some(0);
    op_ack(0);

    // Directed: refusal and resend, then the rates with a ready environment
    refusal_sequence(3);
    reorder_sequence(7);
    reorder_expiry_sequence(12);
    base_rx_sequence(8);
    lost_head_sequence(10);
    kept_tail_sequence(2);
    last_resend_sequence(11);
    fast_timing();
    rate_other_conns();
    rate_back_to_back();
    rate_bank_conflicts();
    long_release_passed(9);
    rate_one_conn(1, 24, 2, 110);
    rate_one_conn(4, 30, 1, 120);
    serial_bounds(5, 6);
    walk_queue_full(8);
    nack_beside_reports(13, 14);
    slow_timing();

    // Random, without and with backpressure
    random_ops(1500, 0);
    bp_pct = 40;
    cfg.rto_max_ns = 32'hFFFF_FFFF;
    random_ops(1500, 3);
    bp_pct = 0;
    random_ops(800, 2);

    // Reset in mid-operation, then traffic right after it
    for (int i = 0; i < 6; i++) send_some(2);
    fork
      drive_td(2);
    join_none
    repeat (6) @(posedge clk);
    #1 rst_n = 0;
    disable fork;
    idle_inputs();
    repeat (3) @(posedge clk);
    reset_model();
    @(negedge clk);
    rst_n = 1;
    store_all();
    send_some(2);
    op_ack(2);
    random_ops(800, 0);

    $display("%0d operations checked, at most %0d locks held at once", ops, max_locks);
    foreach (op_count[k]) $display("  %s: %0d", k, op_count[k]);
    if (op_count["rnr expiry"] == 0 || op_count["teardown"] == 0 || op_count["rto"] == 0 ||
        op_count["burst"] == 0 || op_count["probe"] == 0 || op_count["second probe"] == 0 ||
        op_count["probe with a lost head"] == 0 || op_count["put-off expiry with a lost head"] == 0 ||
        op_count["loss"] == 0 ||
        op_count["probe put off"] == 0 || op_count["probe put off, not left"] == 0 ||
        op_count["probe past a fresh kept packet"] == 0 ||
        op_count["stall kept through a refusal or walk"] == 0 ||
        op_count["refusal keeps a kept packet that a walk passed"] == 0 ||
        op_count["RTO put off after a walk"] == 0 || op_count["RTO after a walk"] == 0 ||
        op_count["RTO put off, last resend not left"] == 0 ||
        op_count["reorder expiry"] == 0 || op_count["bitmap completion"] == 0 ||
        op_count["reorder wait ended by a search"] == 0 ||
        op_count["walk to the tail ends the wait for a kept packet"] == 0 ||
        op_count["packet handed to the walk of its window"] == 0 ||
        op_count["packet handed to a walk extended past it"] == 0 ||
        op_count["packet handed to a walk of its own"] == 0 ||
        op_count["base_rx pass"] == 0 ||
        op_count["descriptor turned into a fill"] == 0 ||
        op_count["pull response turned into an error response"] == 0 ||
        op_count["pull marked as a fill before its first send"] == 0 ||
        op_count["outstanding pull request filled at its timeout"] == 0) begin
      fail("an operation kind was never exercised");
    end
    if (max_locks < 3) fail("never more than two connections locked at once");
    $display("%0d timer entries of an old generation dropped", stale_got);
    if (stale_exp == 0) fail("no timer entry of an old generation was driven");
    if (!failed) $display("TEST PASSED");
    $finish;
  end

endmodule
