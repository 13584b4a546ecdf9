// =============================================================================
// hrm_ack_proc_out.sv : output merges of the acknowledgment processor
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_out
  import hrm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Serial engine
    input  logic      s_ref_valid_i,
    output logic      s_ref_ready_o,
    input  ref_msg_t  s_ref_i,
    input  logic      s_cpl_valid_i,
    output logic      s_cpl_ready_o,
    input  cpl_evt_t  s_cpl_i,
    input  logic      s_rue_valid_i,
    output logic      s_rue_ready_o,
    input  rue_evt_t  s_rue_i,
    input  logic      s_retx_valid_i,
    output logic      s_retx_ready_o,
    input  retx_req_t s_retx_i,
    input  logic      s_tmr_valid_i,
    output logic      s_tmr_ready_o,
    input  tmr_cmd_t  s_tmr_i,
    input  logic      s_wake_valid_i,
    output logic      s_wake_ready_o,
    input  conn_t     s_wake_i,

    // Release path
    input  logic     r_ref_valid_i,
    output logic     r_ref_ready_o,
    input  ref_msg_t r_ref_i,
    input  logic     r_cpl_valid_i,
    output logic     r_cpl_ready_o,
    input  cpl_evt_t r_cpl_i,
    input  logic     r_rue_valid_i,
    output logic     r_rue_ready_o,
    input  rue_evt_t r_rue_i,
    input  logic     r_tmr_valid_i,
    output logic     r_tmr_ready_o,
    input  tmr_cmd_t r_tmr_i,
    input  logic     r_wake_valid_i,
    output logic     r_wake_ready_o,
    input  conn_t    r_wake_i,

    // Loss queue
    input  logic      l_ref_valid_i,
    output logic      l_ref_ready_o,
    input  ref_msg_t  l_ref_i,
    input  logic      l_rue_valid_i,
    output logic      l_rue_ready_o,
    input  rue_evt_t  l_rue_i,
    input  logic      l_retx_valid_i,
    output logic      l_retx_ready_o,
    input  retx_req_t l_retx_i,

    // Release walk of closed connections, behind every other source
    input  logic     d_ref_valid_i,
    output logic     d_ref_ready_o,
    input  ref_msg_t d_ref_i,
    input  logic     d_cpl_valid_i,
    output logic     d_cpl_ready_o,
    input  cpl_evt_t d_cpl_i,

    // Outputs
    output logic      ref_valid_o,
    input  logic      ref_ready_i,
    output ref_msg_t  ref_o,
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output cpl_evt_t  cpl_o,
    output logic      rue_valid_o,
    input  logic      rue_ready_i,
    output rue_evt_t  rue_o,
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      tmr_valid_o,
    input  logic      tmr_ready_i,
    output tmr_cmd_t  tmr_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output conn_t     wake_o
);

  // ===========================================================================
  // References: release and loss first, then the serial engine
  // ===========================================================================

  logic rl_ref_valid, rl_ref_ready, rl_ref_sel, ref_sel;
  ref_msg_t rl_ref;
  logic m_ref_valid, m_ref_ready, m_cpl_valid, m_cpl_ready;
  ref_msg_t m_ref;
  cpl_evt_t m_cpl;

  hrm_ack_proc_merge #(
      .WIDTH($bits(ref_msg_t))
  ) u_ref_merge_rel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(r_ref_valid_i),
      .a_ready_o(r_ref_ready_o),
      .a_data_i (r_ref_i),
      .b_valid_i(l_ref_valid_i),
      .b_ready_o(l_ref_ready_o),
      .b_data_i (l_ref_i),
      .valid_o  (rl_ref_valid),
      .ready_i  (rl_ref_ready),
      .sel_o    (rl_ref_sel),
      .data_o   (rl_ref)
  );

  hrm_ack_proc_merge #(
      .WIDTH($bits(ref_msg_t))
  ) u_ref_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_ref_valid_i),
      .a_ready_o(s_ref_ready_o),
      .a_data_i (s_ref_i),
      .b_valid_i(rl_ref_valid),
      .b_ready_o(rl_ref_ready),
      .b_data_i (rl_ref),
      .valid_o  (m_ref_valid),
      .ready_i  (m_ref_ready),
      .sel_o    (ref_sel),
      .data_o   (m_ref)
  );

  // ===========================================================================
  // Completions
  // ===========================================================================

  logic cpl_sel;

  hrm_ack_proc_merge #(
      .WIDTH($bits(cpl_evt_t))
  ) u_cpl_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_cpl_valid_i),
      .a_ready_o(s_cpl_ready_o),
      .a_data_i (s_cpl_i),
      .b_valid_i(r_cpl_valid_i),
      .b_ready_o(r_cpl_ready_o),
      .b_data_i (r_cpl_i),
      .valid_o  (m_cpl_valid),
      .ready_i  (m_cpl_ready),
      .sel_o    (cpl_sel),
      .data_o   (m_cpl)
  );

  // ===========================================================================
  // Rate-update events
  // ===========================================================================

  logic rl_rue_valid, rl_rue_ready, rl_rue_sel, rue_sel;
  rue_evt_t rl_rue;

  hrm_ack_proc_merge #(
      .WIDTH($bits(rue_evt_t))
  ) u_rue_merge_rel (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(r_rue_valid_i),
      .a_ready_o(r_rue_ready_o),
      .a_data_i (r_rue_i),
      .b_valid_i(l_rue_valid_i),
      .b_ready_o(l_rue_ready_o),
      .b_data_i (l_rue_i),
      .valid_o  (rl_rue_valid),
      .ready_i  (rl_rue_ready),
      .sel_o    (rl_rue_sel),
      .data_o   (rl_rue)
  );

  hrm_ack_proc_merge #(
      .WIDTH($bits(rue_evt_t))
  ) u_rue_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_rue_valid_i),
      .a_ready_o(s_rue_ready_o),
      .a_data_i (s_rue_i),
      .b_valid_i(rl_rue_valid),
      .b_ready_o(rl_rue_ready),
      .b_data_i (rl_rue),
      .valid_o  (rue_valid_o),
      .ready_i  (rue_ready_i),
      .sel_o    (rue_sel),
      .data_o   (rue_o)
  );

  // ===========================================================================
  // Retransmissions, timers and wakes
  // ===========================================================================

  logic retx_sel, tmr_sel, wake_sel;

  hrm_ack_proc_merge #(
      .WIDTH($bits(retx_req_t))
  ) u_retx_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_retx_valid_i),
      .a_ready_o(s_retx_ready_o),
      .a_data_i (s_retx_i),
      .b_valid_i(l_retx_valid_i),
      .b_ready_o(l_retx_ready_o),
      .b_data_i (l_retx_i),
      .valid_o  (retx_valid_o),
      .ready_i  (retx_ready_i),
      .sel_o    (retx_sel),
      .data_o   (retx_o)
  );

  hrm_ack_proc_merge #(
      .WIDTH($bits(tmr_cmd_t))
  ) u_tmr_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_tmr_valid_i),
      .a_ready_o(s_tmr_ready_o),
      .a_data_i (s_tmr_i),
      .b_valid_i(r_tmr_valid_i),
      .b_ready_o(r_tmr_ready_o),
      .b_data_i (r_tmr_i),
      .valid_o  (tmr_valid_o),
      .ready_i  (tmr_ready_i),
      .sel_o    (tmr_sel),
      .data_o   (tmr_o)
  );

  hrm_ack_proc_merge #(
      .WIDTH($bits(conn_t))
  ) u_wake_merge (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .a_valid_i(s_wake_valid_i),
      .a_ready_o(s_wake_ready_o),
      .a_data_i (s_wake_i),
      .b_valid_i(r_wake_valid_i),
      .b_ready_o(r_wake_ready_o),
      .b_data_i (r_wake_i),
      .valid_o  (wake_valid_o),
      .ready_i  (wake_ready_i),
      .sel_o    (wake_sel),
      .data_o   (wake_o)
  );

  // ===========================================================================
  // Release walk of closed connections
  // ===========================================================================

  // The release walk takes the reference and completion ports only when
  // every other source leaves them idle. A walk output that has been
  // presented keeps the port until it is taken.
  logic d_ref_hold_q, d_cpl_hold_q, d_ref_sel, d_cpl_sel;

  assign d_ref_sel     = d_ref_hold_q || (!m_ref_valid && d_ref_valid_i);
  assign ref_valid_o   = d_ref_sel ? d_ref_valid_i : m_ref_valid;
  assign ref_o         = d_ref_sel ? d_ref_i : m_ref;
  assign m_ref_ready   = ref_ready_i && !d_ref_sel;
  assign d_ref_ready_o = ref_ready_i && d_ref_sel;

  assign d_cpl_sel     = d_cpl_hold_q || (!m_cpl_valid && d_cpl_valid_i);
  assign cpl_valid_o   = d_cpl_sel ? d_cpl_valid_i : m_cpl_valid;
  assign cpl_o         = d_cpl_sel ? d_cpl_i : m_cpl;
  assign m_cpl_ready   = cpl_ready_i && !d_cpl_sel;
  assign d_cpl_ready_o = cpl_ready_i && d_cpl_sel;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_ref_hold_q <= 1'b0;
      d_cpl_hold_q <= 1'b0;
    end else begin
      d_ref_hold_q <= d_ref_sel && d_ref_valid_i && !ref_ready_i;
      d_cpl_hold_q <= d_cpl_sel && d_cpl_valid_i && !cpl_ready_i;
    end
  end

  logic unused_sel;
  assign unused_sel = ^{rl_ref_sel, ref_sel, cpl_sel, rl_rue_sel, rue_sel, retx_sel, tmr_sel,
                        wake_sel};

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_ref_source, m_ref_valid |-> s_ref_valid_i || r_ref_valid_i || l_ref_valid_i, clk_i,
              rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_walk_ref, d_ref_valid_i, d_ref_ready_o, d_ref_i, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_walk_cpl, d_cpl_valid_i, d_cpl_ready_o, d_cpl_i, clk_i, rst_ni)
  `HRM_ASSERT(a_retx_source, retx_valid_o |-> s_retx_valid_i || l_retx_valid_i, clk_i, rst_ni)

endmodule
