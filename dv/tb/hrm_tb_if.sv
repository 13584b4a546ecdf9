// =============================================================================
// hrm_tb_if.sv : port bundle and port checks of one instance
// =============================================================================

interface hrm_tb_if
  import hrm_pkg::*;
  import hrm_tb_base_pkg::*;
(
  input logic clk
);

  // ===========================================================================
  // Global
  // ===========================================================================

  logic                  rst_n = 1'b1;  // a falling edge at time 0 resets every start state
  logic [TS_W-1:0]       ts;
  longint unsigned       cycle;
  int unsigned           rst_edges;
  logic                  in_reset;
  logic                  drv_ok;

  // ===========================================================================
  // Ports
  // ===========================================================================

  logic                  ini_push_valid;
  logic                  ini_push_ready;
  ini_req_t              ini_push;
  logic                  ini_pull_valid;
  logic                  ini_pull_ready;
  ini_req_t              ini_pull;
  logic                  ini_cpl_valid;
  logic                  ini_cpl_ready;
  ini_cpl_t              ini_cpl;
  logic                  ini_pdata_valid;
  logic                  ini_pdata_ready;
  logic [DATA_W-1:0]     ini_pdata_data;
  logic [BEAT_B-1:0]     ini_pdata_keep;
  logic                  ini_pdata_last;
  ini_pdata_meta_t       ini_pdata_meta;

  logic                  tgt_req_valid;
  logic                  tgt_req_ready;
  logic [DATA_W-1:0]     tgt_req_data;
  logic [BEAT_B-1:0]     tgt_req_keep;
  logic                  tgt_req_last;
  tgt_req_meta_t         tgt_req_meta;
  logic                  tgt_rsp_valid;
  logic                  tgt_rsp_ready;
  tgt_rsp_t              tgt_rsp;
  logic                  tgt_rel_valid;
  logic                  tgt_rel_ready;
  tgt_rel_t              tgt_rel;

  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic                  m_axi_arid;
  logic [ADDR_W-1:0]     m_axi_araddr;
  logic [7:0]            m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;
  logic                  m_axi_rid;
  logic [DATA_W-1:0]     m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;

  logic                  tx_tvalid;
  logic                  tx_tready;
  logic [DATA_W-1:0]     tx_tdata;
  logic [BEAT_B-1:0]     tx_tkeep;
  logic                  tx_tlast;
  tx_tuser_t             tx_tuser;
  logic                  rx_tvalid;
  logic                  rx_tready;
  logic [DATA_W-1:0]     rx_tdata;
  logic [BEAT_B-1:0]     rx_tkeep;
  logic                  rx_tlast;
  rx_tuser_t             rx_tuser;

  logic                  s_axil_awvalid;
  logic                  s_axil_awready;
  logic [15:0]           s_axil_awaddr;
  logic                  s_axil_wvalid;
  logic                  s_axil_wready;
  logic [31:0]           s_axil_wdata;
  logic [3:0]            s_axil_wstrb;
  logic                  s_axil_bvalid;
  logic                  s_axil_bready;
  logic [1:0]            s_axil_bresp;
  logic                  s_axil_arvalid;
  logic                  s_axil_arready;
  logic [15:0]           s_axil_araddr;
  logic                  s_axil_rvalid;
  logic                  s_axil_rready;
  logic [31:0]           s_axil_rdata;
  logic [1:0]            s_axil_rresp;
  logic                  irq;

  // ===========================================================================
  // Internal reset as seen from outside
  // ===========================================================================

  // The block leaves reset at the second rising edge after rst_n rises, so
  // a sample taken at that edge still sees reset outputs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_edges <= 0;
    end else if (rst_edges < 2) begin
      rst_edges <= rst_edges + 1;
    end
  end

  assign in_reset = !rst_n || (rst_edges < 2);

  // Drivers may present a transfer from the first cycle after rst_n rises
  assign drv_ok = rst_n;

  // ===========================================================================
  // Reset outputs
  // ===========================================================================

  // Bit order, high to low: ini_push_ready, ini_pull_ready, ini_cpl_valid,
  // ini_pdata_valid, tgt_req_valid, tgt_rsp_ready, tgt_rel_valid, m_axi_arvalid,
  // m_axi_rready, tx_tvalid, rx_tready, s_axil_awready, s_axil_wready,
  // s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq
  logic [16:0] reset_outputs;
  logic        any_out_high;

  assign reset_outputs = {ini_push_ready, ini_pull_ready, ini_cpl_valid, ini_pdata_valid,
                          tgt_req_valid, tgt_rsp_ready, tgt_rel_valid, m_axi_arvalid,
                          m_axi_rready, tx_tvalid, rx_tready, s_axil_awready, s_axil_wready,
                          s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq};
  assign any_out_high  = |reset_outputs;

  // The first edge only applies the reset, so its sample is skipped
  a_reset_quiet: assert property (@(posedge clk) in_reset && cycle > 0 |-> !any_out_high)
    else hrm_tb_log::error($sformatf("output high during reset: %b", $sampled(reset_outputs)));

  // ===========================================================================
  // Known values out of reset
  // ===========================================================================

  a_known_ctrl: assert property (@(posedge clk) disable iff (in_reset)
      !$isunknown({ini_push_ready, ini_pull_ready, ini_cpl_valid, ini_pdata_valid,
                   tgt_req_valid, tgt_rsp_ready, tgt_rel_valid, m_axi_arvalid,
                   m_axi_rready, tx_tvalid, rx_tready, s_axil_awready, s_axil_wready,
                   s_axil_bvalid, s_axil_arready, s_axil_rvalid, irq}))
    else hrm_tb_log::error("unknown valid, ready or irq output");

  a_known_cpl: assert property (@(posedge clk) disable iff (in_reset)
      ini_cpl_valid |-> !$isunknown(ini_cpl))
    else hrm_tb_log::error("unknown completion record");

  a_known_pdata: assert property (@(posedge clk) disable iff (in_reset)
      ini_pdata_valid |-> !$isunknown({ini_pdata_keep, ini_pdata_last, ini_pdata_meta}))
    else hrm_tb_log::error("unknown pull payload sideband");

  a_known_tgt: assert property (@(posedge clk) disable iff (in_reset)
      tgt_req_valid |-> !$isunknown({tgt_req_keep, tgt_req_last, tgt_req_meta}))
    else hrm_tb_log::error("unknown target request sideband");

  a_known_rel: assert property (@(posedge clk) disable iff (in_reset)
      tgt_rel_valid |-> !$isunknown(tgt_rel))
    else hrm_tb_log::error("unknown release");

  a_known_ar: assert property (@(posedge clk) disable iff (in_reset)
      m_axi_arvalid |-> !$isunknown({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst,
                                     m_axi_arid}))
    else hrm_tb_log::error("unknown read address");

  function automatic logic [DATA_W-1:0] kept(logic [DATA_W-1:0] data, logic [BEAT_B-1:0] keep);
    logic [DATA_W-1:0] out;
    for (int unsigned k = 0; k < BEAT_B; k++) out[8*k +: 8] = keep[k] ? data[8*k +: 8] : 8'h00;
    return out;
  endfunction

  a_known_tx: assert property (@(posedge clk) disable iff (in_reset)
      tx_tvalid |-> !$isunknown({tx_tkeep, tx_tlast, tx_tuser}) &&
                    !$isunknown(kept(tx_tdata, tx_tkeep)))
    else hrm_tb_log::error("unknown transmit beat");

  a_known_axil: assert property (@(posedge clk) disable iff (in_reset)
      (s_axil_rvalid |-> !$isunknown({s_axil_rdata, s_axil_rresp})) and
      (s_axil_bvalid |-> !$isunknown(s_axil_bresp)))
    else hrm_tb_log::error("unknown register response");

  // ===========================================================================
  // Stable payload until taken, block outputs
  // ===========================================================================

  a_cpl_stable: assert property (@(posedge clk) disable iff (in_reset)
      ini_cpl_valid && !ini_cpl_ready |=> ini_cpl_valid && $stable(ini_cpl))
    else hrm_tb_log::error("completion record changed before it was taken");

  a_pdata_stable: assert property (@(posedge clk) disable iff (in_reset)
      ini_pdata_valid && !ini_pdata_ready |=> ini_pdata_valid &&
        $stable({ini_pdata_data, ini_pdata_keep, ini_pdata_last, ini_pdata_meta}))
    else hrm_tb_log::error("pull payload beat changed before it was taken");

  a_tgt_req_stable: assert property (@(posedge clk) disable iff (in_reset)
      tgt_req_valid && !tgt_req_ready |=> tgt_req_valid &&
        $stable({tgt_req_data, tgt_req_keep, tgt_req_last, tgt_req_meta}))
    else hrm_tb_log::error("target request beat changed before it was taken");

  a_rel_stable: assert property (@(posedge clk) disable iff (in_reset)
      tgt_rel_valid && !tgt_rel_ready |=> tgt_rel_valid && $stable(tgt_rel))
    else hrm_tb_log::error("release changed before it was taken");

  a_ar_stable: assert property (@(posedge clk) disable iff (in_reset)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
        $stable({m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arid}))
    else hrm_tb_log::error("read address changed before it was taken");

  a_tx_stable: assert property (@(posedge clk) disable iff (in_reset)
      tx_tvalid && !tx_tready |=> tx_tvalid && $stable({tx_tdata, tx_tkeep, tx_tlast, tx_tuser}))
    else hrm_tb_log::error("transmit beat changed before it was taken");

  a_b_stable: assert property (@(posedge clk) disable iff (in_reset)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
    else hrm_tb_log::error("write response changed before it was taken");

  a_r_stable: assert property (@(posedge clk) disable iff (in_reset)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable({s_axil_rdata, s_axil_rresp}))
    else hrm_tb_log::error("read response changed before it was taken");

  // ===========================================================================
  // Stable payload until taken, testbench drivers
  // ===========================================================================

  a_push_stable: assert property (@(posedge clk) disable iff (in_reset)
      ini_push_valid && !ini_push_ready |=> ini_push_valid && $stable(ini_push))
    else hrm_tb_log::error("testbench push request changed before it was taken");

  a_pull_stable: assert property (@(posedge clk) disable iff (in_reset)
      ini_pull_valid && !ini_pull_ready |=> ini_pull_valid && $stable(ini_pull))
    else hrm_tb_log::error("testbench pull request changed before it was taken");

  a_rsp_stable: assert property (@(posedge clk) disable iff (in_reset)
      tgt_rsp_valid && !tgt_rsp_ready |=> tgt_rsp_valid && $stable(tgt_rsp))
    else hrm_tb_log::error("testbench target response changed before it was taken");

  a_rx_stable: assert property (@(posedge clk) disable iff (in_reset)
      rx_tvalid && !rx_tready |=> rx_tvalid && $stable({rx_tdata, rx_tkeep, rx_tlast, rx_tuser}))
    else hrm_tb_log::error("testbench receive beat changed before it was taken");

  a_rdata_stable: assert property (@(posedge clk) disable iff (in_reset)
      m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid &&
        $stable({m_axi_rdata, m_axi_rresp, m_axi_rlast}))
    else hrm_tb_log::error("testbench read data changed before it was taken");

  // ===========================================================================
  // Request streams and framing
  // ===========================================================================

  a_one_request: assert property (@(posedge clk) disable iff (in_reset)
      !(ini_push_valid && ini_push_ready && ini_pull_valid && ini_pull_ready))
    else hrm_tb_log::error("push and pull accepted in one cycle");

  function automatic logic keep_ok(logic [BEAT_B-1:0] keep, logic last, logic allow_empty);
    if (!last) return &keep;
    if (keep == '0) return allow_empty;
    return ((keep & (keep + 1'b1)) == '0);
  endfunction

  a_tx_keep: assert property (@(posedge clk) disable iff (in_reset)
      tx_tvalid |-> keep_ok(tx_tkeep, tx_tlast, 1'b0))
    else hrm_tb_log::error($sformatf("transmit keep %h with last %0d", $sampled(tx_tkeep),
                                     $sampled(tx_tlast)));

  a_pdata_keep: assert property (@(posedge clk) disable iff (in_reset)
      ini_pdata_valid |-> keep_ok(ini_pdata_keep, ini_pdata_last, 1'b0))
    else hrm_tb_log::error($sformatf("pull payload keep %h with last %0d",
                                     $sampled(ini_pdata_keep), $sampled(ini_pdata_last)));

  a_tgt_keep: assert property (@(posedge clk) disable iff (in_reset)
      tgt_req_valid |-> keep_ok(tgt_req_keep, tgt_req_last, 1'b1))
    else hrm_tb_log::error($sformatf("target request keep %h with last %0d",
                                     $sampled(tgt_req_keep), $sampled(tgt_req_last)));

  // ===========================================================================
  // AXI4 read address
  // ===========================================================================

  localparam logic [2:0] AR_SIZE = $clog2(BEAT_B);

  a_ar_fields: assert property (@(posedge clk) disable iff (in_reset)
      m_axi_arvalid |-> (m_axi_arid == 1'b0) && (m_axi_arburst == 2'b01) &&
                        (m_axi_arsize == AR_SIZE) && (m_axi_araddr % BEAT_B == 0))
    else hrm_tb_log::error("read address with wrong ID, burst, size or alignment");

  a_ar_4k: assert property (@(posedge clk) disable iff (in_reset)
      m_axi_arvalid |-> (m_axi_araddr[11:0] + (m_axi_arlen + 1) * BEAT_B) <= 4096)
    else hrm_tb_log::error("read burst crosses a 4 KB boundary");

endinterface
