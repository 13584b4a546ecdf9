// =============================================================================
// hrm_ack_proc_emit.sv : output registers of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_emit
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
(
    input logic  clk_i,
    input logic  rst_ni,
    input time_t now_i,

    // Held job and context
    input conn_t   conn_i,
    input tx_ctx_t ctx_i,

    // Completion of the job's descriptor
    input logic              cpl_load_i,
    input desc_t             cpl_desc_i,
    input cpl_status_e       cpl_status_i,
    input logic        [7:0] cpl_code_i,

    // One send: reference, then command
    input logic      ref_load_i,
    input logic      retx_load_i,
    input desc_t     desc_i,
    input pkt_type_e pkt_type_i,
    input win_e      window_i,
    input seq_t      psn_i,
    input logic      host_err_i,

    // Events, timer commands and the full RESYNC
    input logic          wake_load_i,
    input logic          rs_wake_load_i,
    input logic          rue_load_i,
    input rue_evt_kind_e rue_kind_i,
    input logic          tmr_arm_i,
    input tmr_kind_e     tmr_kind_i,
    input time_t         tmr_expiry_i,
    input logic          tmr_cancel_i,
    input logic          ctrl_load_i,
    input ctrl_pkt_t     ctrl_i,

    // Teardown walk, which has the reference and completion ports alone
    input logic     td_busy_i,
    input logic     td_ref_valid_i,
    input ref_msg_t td_ref_i,
    input logic     td_cpl_valid_i,
    input cpl_evt_t td_cpl_i,

    output logic ref_busy_o,
    output logic retx_busy_o,
    output logic idle_o,

    // Outputs
    output logic      cpl_valid_o,
    input  logic      cpl_ready_i,
    output cpl_evt_t  cpl_o,
    output logic      ref_valid_o,
    input  logic      ref_ready_i,
    output ref_msg_t  ref_o,
    output logic      retx_valid_o,
    input  logic      retx_ready_i,
    output retx_req_t retx_o,
    output logic      wake_valid_o,
    input  logic      wake_ready_i,
    output conn_t     wake_o,
    output logic      rs_wake_valid_o,
    input  logic      rs_wake_ready_i,
    output conn_t     rs_wake_o,
    output logic      rue_valid_o,
    input  logic      rue_ready_i,
    output rue_evt_t  rue_o,
    output logic      tmr_valid_o,
    input  logic      tmr_ready_i,
    output tmr_cmd_t  tmr_o,
    output logic      ctrl_valid_o,
    input  logic      ctrl_ready_i,
    output ctrl_pkt_t ctrl_o
);

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic      cpl_valid_q;
  cpl_evt_t  cpl_q;
  logic      ref_valid_q;
  ref_msg_t  ref_q;
  logic      retx_valid_q;
  retx_req_t retx_q;
  logic      wake_valid_q;
  logic      rs_wake_valid_q;
  logic      rue_valid_q;
  rue_evt_t  rue_q;
  logic      tmr_valid_q;
  tmr_cmd_t  tmr_q;
  logic      tmr2_valid_q;
  tmr_cmd_t  tmr2_q;
  logic      ctrl_valid_q;
  ctrl_pkt_t ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q  <= 1'b0;
      ref_valid_q  <= 1'b0;
      retx_valid_q <= 1'b0;
      wake_valid_q <= 1'b0;
      rs_wake_valid_q <= 1'b0;
      rue_valid_q  <= 1'b0;
      tmr_valid_q  <= 1'b0;
      tmr2_valid_q <= 1'b0;
      ctrl_valid_q <= 1'b0;
      cpl_q        <= '0;
      ref_q        <= '0;
      retx_q       <= '0;
      rue_q        <= '0;
      tmr_q        <= '0;
      tmr2_q       <= '0;
      ctrl_q       <= '0;
    end else begin

      // Handshakes
      if (cpl_valid_q && cpl_ready_i) cpl_valid_q <= 1'b0;
      if (ctrl_valid_q && ctrl_ready_i) ctrl_valid_q <= 1'b0;
      if (ref_valid_q && ref_ready_i) ref_valid_q <= 1'b0;
      if (retx_valid_o && retx_ready_i) retx_valid_q <= 1'b0;
      if (wake_valid_o && wake_ready_i) wake_valid_q <= 1'b0;
      if (rs_wake_valid_o && rs_wake_ready_i) rs_wake_valid_q <= 1'b0;
      if (rue_valid_o && rue_ready_i) rue_valid_q <= 1'b0;
      if (tmr_valid_o && tmr_ready_i) begin
        tmr_valid_q  <= tmr2_valid_q;
        tmr2_valid_q <= 1'b0;
        tmr_q        <= tmr2_q;
      end

      // Loads
      if (cpl_load_i) begin
        cpl_valid_q <= 1'b1;
        cpl_q <= '{desc: cpl_desc_i, conn: conn_i, status: cpl_status_i, code: cpl_code_i};
      end
      if (ref_load_i) begin
        ref_valid_q <= 1'b1;
        ref_q       <= '{desc: desc_i, kind: REF_SEND, take: 1'b1};
      end
      if (retx_load_i) begin
        retx_valid_q <= 1'b1;
        retx_q <= '{
            desc: desc_i,
            conn: conn_i,
            remote_cid: ctx_i.remote_cid,
            flow_label: ctx_i.flow_label,
            pkt_type: pkt_type_i,
            window: window_i,
            psn: psn_i,
            retx: 1'b1,
            ack_req: 1'b1,
            ordered: ctx_i.ordered,
            host_err: host_err_i
        };
      end
      if (wake_load_i) wake_valid_q <= 1'b1;
      if (rs_wake_load_i) rs_wake_valid_q <= 1'b1;
      if (rue_load_i) begin
        rue_valid_q <= 1'b1;
        rue_q <= '{
            conn: conn_i,
            kind: rue_kind_i,
            sample_valid: 1'b0,
            fabric_ns: '0,
            host_ns: '0,
            acked: '0,
            now: now_i
        };
      end
      if (tmr_arm_i) begin
        tmr_valid_q <= 1'b1;
        tmr_q <= '{
            op: TMR_ARM,
            kind: tmr_kind_i,
            index: CONN_W'(conn_i),
            gen: ctx_i.gen,
            expiry: tmr_expiry_i
        };
      end
      if (tmr_cancel_i) begin
        tmr_valid_q <= 1'b1;
        tmr2_valid_q <= 1'b1;
        tmr_q <= '{
            op: TMR_CANCEL,
            kind: TMR_RETX,
            index: CONN_W'(conn_i),
            gen: ctx_i.gen,
            expiry: '0
        };
        tmr2_q <= '{
            op: TMR_CANCEL,
            kind: TMR_RNR,
            index: CONN_W'(conn_i),
            gen: ctx_i.gen,
            expiry: '0
        };
      end
      if (ctrl_load_i) begin
        ctrl_valid_q <= 1'b1;
        ctrl_q       <= ctrl_i;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  // The retransmission command holds its own connection, so a job ends
  // without waiting for the scheduler's retransmission queue to take it.
  // The wake outputs name the held job's connection and must drain first.
  assign ref_busy_o = ref_valid_q;
  assign retx_busy_o = retx_valid_q;
  assign idle_o       = !cpl_valid_q && !ref_valid_q && !wake_valid_q && !rs_wake_valid_q &&
                        !rue_valid_q && !tmr_valid_q && !tmr2_valid_q && !ctrl_valid_q;

  assign cpl_valid_o = cpl_valid_q || td_cpl_valid_i;
  assign cpl_o = td_cpl_valid_i ? td_cpl_i : cpl_q;
  assign ref_valid_o = ref_valid_q || td_ref_valid_i;
  assign ref_o = td_ref_valid_i ? td_ref_i : ref_q;
  assign retx_valid_o = retx_valid_q;
  assign retx_o = retx_q;
  assign wake_valid_o = wake_valid_q;
  assign wake_o = conn_i;
  assign rs_wake_valid_o = rs_wake_valid_q;
  assign rs_wake_o = conn_i;
  assign rue_valid_o = rue_valid_q;
  assign rue_o = rue_q;
  assign tmr_valid_o = tmr_valid_q;
  assign tmr_o = tmr_q;
  assign ctrl_valid_o = ctrl_valid_q;
  assign ctrl_o = ctrl_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT_HANDSHAKE(a_cpl, cpl_valid_o, cpl_ready_i, cpl_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ref, ref_valid_o, ref_ready_i, ref_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_retx, retx_valid_o, retx_ready_i, retx_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_wake, wake_valid_o, wake_ready_i, wake_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rs_wake, rs_wake_valid_o, rs_wake_ready_i, rs_wake_o, clk_i, rst_ni)
  `HRM_ASSERT(a_rs_wake_free, rs_wake_load_i |-> !rs_wake_valid_q, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_rue, rue_valid_o, rue_ready_i, rue_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_tmr, tmr_valid_o, tmr_ready_i, tmr_o, clk_i, rst_ni)
  `HRM_ASSERT_HANDSHAKE(a_ctrl, ctrl_valid_o, ctrl_ready_i, ctrl_o, clk_i, rst_ni)

  `HRM_ASSERT(a_walk_alone, td_busy_i |-> !ref_valid_q && !cpl_valid_q, clk_i, rst_ni)
  `HRM_ASSERT(a_send_ref_first, $rose(retx_valid_o) |-> !ref_valid_o, clk_i, rst_ni)
  `HRM_ASSERT(a_load_free, !(ref_load_i && ref_valid_q) && !(retx_load_i && retx_valid_q), clk_i,
              rst_ni)

endmodule
