// =============================================================================
// tb.sv : two instances back to back through a network model
// =============================================================================

module tb;
  import hrm_pkg::*;
  import hrm_tb_base_pkg::*;
  import hrm_tb_pkg::*;

  // ===========================================================================
  // Clock, cycle count and time
  // ===========================================================================

  logic            clk;
  longint unsigned cycle = 0;
  longint unsigned ts_offset[2];
  longint unsigned max_cycles;
  bit              closed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) cycle <= cycle + 1;
  always @(posedge clk) hrm_tb_log::now = cycle;

  initial begin
    ts_offset[0] = hrm_tb_knob::get64("TS_OFFSET_A", 64'd1_000_000_000);
    ts_offset[1] = hrm_tb_knob::get64("TS_OFFSET_B", 64'd7_000_123_457);
    max_cycles   = hrm_tb_knob::get64("MAX_CYCLES", 400000);
  end

  // ===========================================================================
  // Instances
  // ===========================================================================

  hrm_tb_if ends[2] (.clk(clk));

  for (genvar e = 0; e < 2; e++) begin : g_end
    assign ends[e].cycle = cycle;

    always_ff @(posedge clk) ends[e].ts <= ts_offset[e] + hrm_tb_ts::ahead[e] + cycle * CLK_PS / 1000;
    always @(posedge clk) hrm_tb_ts::ahead[e] += hrm_tb_ts::step[e];

    // A synthesized netlist has its parameters built in and no unit
    // hierarchy, so HRM_GATE leaves out the overrides and the probes
`ifdef HRM_GATE
    hrm_top u_dut (
`else
    hrm_top #(
      .NUM_CONN      (NUM_CONN),
      .POOL          (POOL),
      .DATA_WIN      (DATA_WIN),
      .REQ_WIN       (REQ_WIN),
      .DATA_W        (DATA_W),
      .MTU           (MTU),
      .READ_CREDIT_B (READ_CREDIT_B),
      .READ_BURSTS   (READ_BURSTS),
      .TGT_SLOTS     (TGT_SLOTS)
    ) u_dut (
`endif
      .clk_i             (clk),
      .rst_ni            (ends[e].rst_n),
      .ts_i              (ends[e].ts),
      .ini_push_valid_i  (ends[e].ini_push_valid),
      .ini_push_ready_o  (ends[e].ini_push_ready),
      .ini_push_i        (ends[e].ini_push),
      .ini_pull_valid_i  (ends[e].ini_pull_valid),
      .ini_pull_ready_o  (ends[e].ini_pull_ready),
      .ini_pull_i        (ends[e].ini_pull),
      .ini_cpl_valid_o   (ends[e].ini_cpl_valid),
      .ini_cpl_ready_i   (ends[e].ini_cpl_ready),
      .ini_cpl_o         (ends[e].ini_cpl),
      .ini_pdata_valid_o (ends[e].ini_pdata_valid),
      .ini_pdata_ready_i (ends[e].ini_pdata_ready),
      .ini_pdata_data_o  (ends[e].ini_pdata_data),
      .ini_pdata_keep_o  (ends[e].ini_pdata_keep),
      .ini_pdata_last_o  (ends[e].ini_pdata_last),
      .ini_pdata_meta_o  (ends[e].ini_pdata_meta),
      .tgt_req_valid_o   (ends[e].tgt_req_valid),
      .tgt_req_ready_i   (ends[e].tgt_req_ready),
      .tgt_req_data_o    (ends[e].tgt_req_data),
      .tgt_req_keep_o    (ends[e].tgt_req_keep),
      .tgt_req_last_o    (ends[e].tgt_req_last),
      .tgt_req_meta_o    (ends[e].tgt_req_meta),
      .tgt_rsp_valid_i   (ends[e].tgt_rsp_valid),
      .tgt_rsp_ready_o   (ends[e].tgt_rsp_ready),
      .tgt_rsp_i         (ends[e].tgt_rsp),
      .tgt_rel_valid_o   (ends[e].tgt_rel_valid),
      .tgt_rel_ready_i   (ends[e].tgt_rel_ready),
      .tgt_rel_o         (ends[e].tgt_rel),
      .m_axi_arvalid_o   (ends[e].m_axi_arvalid),
      .m_axi_arready_i   (ends[e].m_axi_arready),
      .m_axi_arid_o      (ends[e].m_axi_arid),
      .m_axi_araddr_o    (ends[e].m_axi_araddr),
      .m_axi_arlen_o     (ends[e].m_axi_arlen),
      .m_axi_arsize_o    (ends[e].m_axi_arsize),
      .m_axi_arburst_o   (ends[e].m_axi_arburst),
      .m_axi_rvalid_i    (ends[e].m_axi_rvalid),
      .m_axi_rready_o    (ends[e].m_axi_rready),
      .m_axi_rid_i       (ends[e].m_axi_rid),
      .m_axi_rdata_i     (ends[e].m_axi_rdata),
      .m_axi_rresp_i     (ends[e].m_axi_rresp),
      .m_axi_rlast_i     (ends[e].m_axi_rlast),
      .tx_tvalid_o       (ends[e].tx_tvalid),
      .tx_tready_i       (ends[e].tx_tready),
      .tx_tdata_o        (ends[e].tx_tdata),
      .tx_tkeep_o        (ends[e].tx_tkeep),
      .tx_tlast_o        (ends[e].tx_tlast),
      .tx_tuser_o        (ends[e].tx_tuser),
      .rx_tvalid_i       (ends[e].rx_tvalid),
      .rx_tready_o       (ends[e].rx_tready),
      .rx_tdata_i        (ends[e].rx_tdata),
      .rx_tkeep_i        (ends[e].rx_tkeep),
      .rx_tlast_i        (ends[e].rx_tlast),
      .rx_tuser_i        (ends[e].rx_tuser),
      .s_axil_awvalid_i  (ends[e].s_axil_awvalid),
      .s_axil_awready_o  (ends[e].s_axil_awready),
      .s_axil_awaddr_i   (ends[e].s_axil_awaddr),
      .s_axil_wvalid_i   (ends[e].s_axil_wvalid),
      .s_axil_wready_o   (ends[e].s_axil_wready),
      .s_axil_wdata_i    (ends[e].s_axil_wdata),
      .s_axil_wstrb_i    (ends[e].s_axil_wstrb),
      .s_axil_bvalid_o   (ends[e].s_axil_bvalid),
      .s_axil_bready_i   (ends[e].s_axil_bready),
      .s_axil_bresp_o    (ends[e].s_axil_bresp),
      .s_axil_arvalid_i  (ends[e].s_axil_arvalid),
      .s_axil_arready_o  (ends[e].s_axil_arready),
      .s_axil_araddr_i   (ends[e].s_axil_araddr),
      .s_axil_rvalid_o   (ends[e].s_axil_rvalid),
      .s_axil_rready_i   (ends[e].s_axil_rready),
      .s_axil_rdata_o    (ends[e].s_axil_rdata),
      .s_axil_rresp_o    (ends[e].s_axil_rresp),
      .irq_o             (ends[e].irq)
    );

`ifndef HRM_GATE
    // Parameter-RAM writes of the scheduler, which perf_rue times
    always @(posedge clk) begin
      if (ends[e].rst_n && u_dut.u_tx_sched.u_prm.we_i) begin
        hrm_tb_probe::prm_write(e, cycle, int'(u_dut.u_tx_sched.u_prm.waddr_i));
      end
    end

    // Wait cycles of the transmit path, which the perf cases report
    hrm_tb_tx_probe #(
      .END (e)
    ) u_tx_probe (
      .clk_i  (clk),
      .rst_ni (ends[e].rst_n)
    );

    // Steps over recorded fills, at admission and at a re-delivery check
    always @(posedge clk) begin
      if (ends[e].rst_n && u_dut.u_rx_parse.u_admit.s0_valid && u_dut.u_rx_parse.u_admit.wr &&
          u_dut.u_rx_parse.u_admit.ord_chk && u_dut.u_rx_parse.u_admit.fill_step &&
          (u_dut.u_rx_parse.u_admit.nw.c.exp_rsn == u_dut.u_rx_parse.u_admit.w.c.fill_end)) begin
        hrm_tb_probe::fill_steps[e]++;
      end
      if (ends[e].rst_n && u_dut.u_tgt_tl.u_ctx.ctx_rsp_valid_i &&
          (u_dut.u_tgt_tl.u_ctx.op_q.op == hrm_tgt_tl_pkg::TOP_REDLV) && u_dut.u_tgt_tl.u_ctx.res_go &&
          u_dut.u_tgt_tl.u_ctx.ordered && u_dut.u_tgt_tl.u_ctx.fill_step) begin
        hrm_tb_probe::fill_steps[e]++;
      end
    end

    // NACK_UNSYNC resends that meet a walk past the base of its window
    always @(posedge clk) begin
      if (ends[e].rst_n && u_dut.u_ack_proc.u_serial.u_seq.us_job &&
          (u_dut.u_ack_proc.u_serial.u_seq.state_q.name() == "S_CURSOR")) begin
        for (int unsigned w = 0; w < 3; w++) begin
          if (u_dut.u_ack_proc.u_serial.u_seq.chk_i.win_resend[w] &&
              u_dut.u_ack_proc.u_serial.u_seq.chk_i.win_need[w] &&
              (u_dut.u_ack_proc.u_serial.u_seq.ctx_q.win[w].resend_psn !=
               u_dut.u_ack_proc.u_serial.u_seq.ctx_q.win[w].una)) begin
            hrm_tb_probe::unsync_walks[e]++;
          end
        end
      end
    end
`endif
  end

  // ===========================================================================
  // Closing line
  // ===========================================================================

  function automatic void close_test(string reason);
    if (closed) return;
    closed = 1'b1;
    if (reason == "" && hrm_tb_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      if (reason == "") reason = hrm_tb_log::first_error;
      hrm_tb_log::summary();
      $display("TEST FAILED: %s", reason);
      $fatal(1, "%0d errors", hrm_tb_log::errors);
    end
  endfunction

  // ===========================================================================
  // Run and watchdog
  // ===========================================================================

  hrm_tb_cases env;

  // A case may fix its own seed, so that cases of one flow differ
  initial begin
    int unsigned seed;
    if ($value$plusargs("RAND_SEED=%d", seed)) process::self().srandom(seed);
    env = new(ends[0], ends[1]);
    env.run();
    close_test("");
  end

  initial begin
    wait (cycle >= max_cycles && max_cycles != 0);
    env.model.dump_open(6, env.mon);
    env.tgt[0].dump(4);
    env.tgt[1].dump(4);
    for (int e = 0; e < 2; e++) begin
      $display("%s", $sformatf({"end %0d valid/ready: push %0d%0d pull %0d%0d cpl %0d%0d pdata %0d%0d ",
                                "tgt_req %0d%0d tgt_rsp %0d%0d rel %0d%0d ar %0d%0d r %0d%0d tx %0d%0d rx %0d%0d"}, e,
               env.vif[e].ini_push_valid, env.vif[e].ini_push_ready, env.vif[e].ini_pull_valid,
               env.vif[e].ini_pull_ready, env.vif[e].ini_cpl_valid, env.vif[e].ini_cpl_ready,
               env.vif[e].ini_pdata_valid, env.vif[e].ini_pdata_ready, env.vif[e].tgt_req_valid,
               env.vif[e].tgt_req_ready, env.vif[e].tgt_rsp_valid, env.vif[e].tgt_rsp_ready,
               env.vif[e].tgt_rel_valid, env.vif[e].tgt_rel_ready, env.vif[e].m_axi_arvalid,
               env.vif[e].m_axi_arready, env.vif[e].m_axi_rvalid, env.vif[e].m_axi_rready,
               env.vif[e].tx_tvalid, env.vif[e].tx_tready, env.vif[e].rx_tvalid, env.vif[e].rx_tready));
    end
    for (int e = 0; e < 2; e++) begin
      $display("link %0d: %0d packets in flight, rx_tready %0d at the receiver, last packet delivered at cycle %0d",
               e, env.net[e].in_flight(), (e == 0) ? ends[1].rx_tready : ends[0].rx_tready,
               env.net[e].rx_first_beats.size() > 0 ? env.net[e].rx_first_beats[$] : 0);
      if (env.net[e].out != null) begin
        $display("link %0d: presenting beat %0d of %s", e, env.net[e].out_beat, env.net[e].out.describe());
      end
    end
    close_test($sformatf({"watchdog at cycle %0d: %0d transactions open, %0d releases awaited, ",
                          "%0d/%0d completions, %0d/%0d deliveries"}, cycle,
                         env.model.outstanding, env.model.awaiting_release,
                         env.model.cpl_count[0], env.model.cpl_count[1],
                         env.model.delivered[0], env.model.delivered[1]));
  end

endmodule
