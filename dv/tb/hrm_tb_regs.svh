// =============================================================================
// hrm_tb_regs.svh : AXI4-Lite driver and register helpers
// =============================================================================

class hrm_tb_regs;
  localparam int unsigned TIMEOUT = 20000;

  virtual hrm_tb_if vif;
  int unsigned      end_id;
  bit               busy;
  hrm_tb_ready_gen  resp_gen;

  // Generation each end's connection holds since its last SETUP or TEARDOWN,
  // and the connections whose generation a reset has made unknown until
  // their next SETUP ends
  static bit [7:0]  ctx_gen[2][int unsigned];
  static bit        gen_unknown[2][int unsigned];

  function new(virtual hrm_tb_if vif, int unsigned end_id);
    this.vif    = vif;
    this.end_id = end_id;
    resp_gen    = new(hrm_tb_knob::get("AXIL_READY_PCT", 100), 4);
  endfunction

  static function void on_reset(int unsigned e);
    bit [7:0] gens[int unsigned] = ctx_gen[e];
    foreach (gens[conn]) gen_unknown[e][conn] = 1'b1;
  endfunction

  function void idle_signals();
    vif.s_axil_awvalid <= 1'b0;
    vif.s_axil_awaddr  <= '0;
    vif.s_axil_wvalid  <= 1'b0;
    vif.s_axil_wdata   <= '0;
    vif.s_axil_wstrb   <= '0;
    vif.s_axil_bready  <= 1'b0;
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_araddr  <= '0;
    vif.s_axil_rready  <= 1'b0;
  endfunction

  task lock();
    while (busy) @(posedge vif.clk);
    busy = 1'b1;
  endtask

  // ===========================================================================
  // Transfers
  // ===========================================================================

  task write(bit [15:0] addr, bit [31:0] data, bit expect_err = 1'b0, bit [3:0] strb = 4'hF);
    bit aw_done, w_done;
    int unsigned n;
    lock();
    vif.s_axil_awvalid <= 1'b1;
    vif.s_axil_awaddr  <= addr;
    vif.s_axil_wvalid  <= 1'b1;
    vif.s_axil_wdata   <= data;
    vif.s_axil_wstrb   <= strb;
    aw_done = 1'b0;
    w_done  = 1'b0;
    n = 0;
    while (!(aw_done && w_done) && n < TIMEOUT) begin
      @(posedge vif.clk);
      n++;
      if (vif.s_axil_awvalid && vif.s_axil_awready) begin
        aw_done = 1'b1;
        vif.s_axil_awvalid <= 1'b0;
      end
      if (vif.s_axil_wvalid && vif.s_axil_wready) begin
        w_done = 1'b1;
        vif.s_axil_wvalid <= 1'b0;
      end
    end
    vif.s_axil_bready <= resp_gen.next();
    while (n < TIMEOUT) begin
      @(posedge vif.clk);
      n++;
      if (vif.s_axil_bvalid && vif.s_axil_bready) break;
      vif.s_axil_bready <= resp_gen.next();
    end
    vif.s_axil_bready <= 1'b0;
    if (n >= TIMEOUT) begin
      hrm_tb_log::error($sformatf("end %0d: register write %h timed out", end_id, addr));
    end else if ((vif.s_axil_bresp == 2'b10) != expect_err || vif.s_axil_bresp inside {2'b01, 2'b11}) begin
      hrm_tb_log::error($sformatf("end %0d: write %h answered %0d", end_id, addr, vif.s_axil_bresp));
    end
    busy = 1'b0;
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, input bit expect_err = 1'b0);
    int unsigned n;
    lock();
    vif.s_axil_arvalid <= 1'b1;
    vif.s_axil_araddr  <= addr;
    n = 0;
    while (n < TIMEOUT) begin
      @(posedge vif.clk);
      n++;
      if (vif.s_axil_arvalid && vif.s_axil_arready) break;
    end
    vif.s_axil_arvalid <= 1'b0;
    vif.s_axil_rready  <= resp_gen.next();
    while (n < TIMEOUT) begin
      @(posedge vif.clk);
      n++;
      if (vif.s_axil_rvalid && vif.s_axil_rready) break;
      vif.s_axil_rready <= resp_gen.next();
    end
    vif.s_axil_rready <= 1'b0;
    data = vif.s_axil_rdata;
    if (n >= TIMEOUT) begin
      hrm_tb_log::error($sformatf("end %0d: register read %h timed out", end_id, addr));
      data = '0;
    end else if ((vif.s_axil_rresp == 2'b10) != expect_err || vif.s_axil_rresp inside {2'b01, 2'b11}) begin
      hrm_tb_log::error($sformatf("end %0d: read %h answered %0d", end_id, addr, vif.s_axil_rresp));
    end
    busy = 1'b0;
  endtask

  task expect_read(bit [15:0] addr, bit [31:0] want, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (want & mask)) begin
      hrm_tb_log::error($sformatf("end %0d: register %h reads %h, expected %h (mask %h)", end_id,
                                  addr, data, want, mask));
    end
  endtask

  task read_stat(int unsigned n, output longint unsigned value);
    bit [31:0] lo, hi;
    read(hrm_pkg::REG_STAT_BASE + 16'(8 * n), lo);
    read(hrm_pkg::REG_STAT_BASE + 16'(8 * n + 4), hi);
    value = {hi, lo};
  endtask

  // ===========================================================================
  // Connection commands
  // ===========================================================================

  // REG_CMD_STATUS fields
  localparam int unsigned CS_BUSY  = 0;
  localparam int unsigned CS_DONE  = 1;
  localparam int unsigned CS_ERROR = 2;

  // Returns REG_CMD_STATUS once busy has cleared. A command that is not
  // refused at its write must end with done set and its opcode in op.
  task command(bit [1:0] cmd, output bit [31:0] status, input int unsigned max_polls = 4000);
    int unsigned n;
    write(hrm_pkg::REG_CMD, {30'b0, cmd});
    n = 0;
    do begin
      read(hrm_pkg::REG_CMD_STATUS, status);
      n++;
    end while (status[CS_BUSY] && n < max_polls);
    if (status[CS_BUSY]) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d still busy", end_id, cmd));
    end else if (!status[CS_ERROR] && (!status[CS_DONE] || status[9:8] != cmd)) begin
      hrm_tb_log::error($sformatf("end %0d: command %0d ended with status %h", end_id, cmd,
                                  status));
    end
  endtask

  task setup(hrm_tb_pair p, int unsigned e, bit unsync = 1'b0, bit expect_reject = 1'b0);
    bit [31:0] status;
    int unsigned peer = 1 - e;
    write(hrm_pkg::REG_CMD_ARG0, {6'b0, unsync, p.ordered, 8'(p.gen[e]), 2'b0, 14'(p.conn[e])});
    write(hrm_pkg::REG_CMD_ARG1, {8'(p.gen[peer]), 24'(p.conn[peer])});
    write(hrm_pkg::REG_CMD_ARG2, {4'b0, 4'(p.weight[e]), 4'b0, 20'(p.flow_label[e])});
    write(hrm_pkg::REG_CMD_ARG3, {7'b0, 9'(p.req_win), 5'b0, 11'(p.data_win)});
    write(hrm_pkg::REG_CMD_ARG4, {8'b0, 24'(p.tx_rsn[e])});
    write(hrm_pkg::REG_CMD_ARG5, {8'b0, 24'(p.tx_req_psn[e])});
    write(hrm_pkg::REG_CMD_ARG6, {8'b0, 24'(p.tx_data_psn[e])});
    write(hrm_pkg::REG_CMD_ARG7, {8'b0, 24'(p.tx_rsn[peer] ^ (unsync ? $urandom : 0))});
    write(hrm_pkg::REG_CMD_ARG8, {8'b0, 24'(p.tx_req_psn[peer] ^ (unsync ? $urandom : 0))});
    write(hrm_pkg::REG_CMD_ARG9, {8'b0, 24'(p.tx_data_psn[peer] ^ (unsync ? $urandom : 0))});
    write(hrm_pkg::REG_CMD_ARG10, {8'b0, 24'(p.tx_pdata_psn[e])});
    write(hrm_pkg::REG_CMD_ARG11, {8'b0, 24'(p.tx_pdata_psn[peer] ^ (unsync ? $urandom : 0))});
    if (!expect_reject) ctx_gen[end_id][p.conn[e]] = 8'(p.gen[e]);
    command(hrm_pkg::CMD_SETUP, status);
    if (!expect_reject) gen_unknown[end_id].delete(p.conn[e]);
    if (status[CS_ERROR] != expect_reject) begin
      hrm_tb_log::error($sformatf("end %0d: SETUP of conn %0d %s (status %h)", end_id, p.conn[e],
                                  status[1] ? "rejected" : "accepted", status));
    end
  endtask

  task teardown(int unsigned conn, int unsigned max_polls = 4000);
    bit [31:0] status;
    write(hrm_pkg::REG_CMD_ARG0, {18'b0, 14'(conn)});
    if (ctx_gen[end_id].exists(conn)) ctx_gen[end_id][conn] = ctx_gen[end_id][conn] + 8'd1;
    command(hrm_pkg::CMD_TEARDOWN, status, max_polls);
    if (status[CS_ERROR]) begin
      hrm_tb_log::error($sformatf("end %0d: TEARDOWN of conn %0d rejected (status %h)", end_id,
                                  conn, status));
    end
  endtask

  task query(int unsigned conn, output bit [31:0] q[5]);
    bit [31:0] status;
    write(hrm_pkg::REG_CMD_ARG0, {18'b0, 14'(conn)});
    command(hrm_pkg::CMD_QUERY, status);
    if (status[CS_ERROR]) begin
      hrm_tb_log::error($sformatf("end %0d: QUERY of conn %0d rejected", end_id, conn));
    end
    read(hrm_pkg::REG_QUERY0, q[0]);
    read(hrm_pkg::REG_QUERY1, q[1]);
    read(hrm_pkg::REG_QUERY2, q[2]);
    read(hrm_pkg::REG_QUERY3, q[3]);
    read(hrm_pkg::REG_QUERY4, q[4]);
  endtask
endclass
