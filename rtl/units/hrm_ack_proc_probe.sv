// =============================================================================
// hrm_ack_proc_probe.sv : probe gate of the serial engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_ack_proc_probe
  import hrm_pkg::*;
  import hrm_ack_proc_pkg::*;
#(
    parameter int unsigned POOL = 1024
) (
    input logic  clk_i,
    input logic  rst_ni,
    input cfg_t  cfg_i,
    input time_t now_i,

    // A new job clears the verdict, a start reads the windows given
    input  logic                clear_i,
    input  logic                start_i,
    input  logic  [NUM_WIN-1:0] set_i,
    input  tx_ctx_t             ctx_i,
    output logic                active_o,
    output logic                done_o,

    // Send time of each window's newest packet
    output desc_t           desc_o,
    output logic            time_rd_o,
    input  logic            tm_rsp_valid_i,
    input  time_t           tm_sent_i,
    input  logic [POOL-1:0] unsent_i,

    // Put off: the timer is armed again for REG_TLP after the newest send
    output logic  defer_o,
    output time_t defer_at_o
);

  localparam int unsigned AW = (POOL > 1) ? $clog2(POOL) : 1;

  typedef enum logic [1:0] {
    G_IDLE,
    G_NEXT,
    G_RD,
    G_WAIT
  } gate_state_e;

  gate_state_e        state_q;
  logic [NUM_WIN-1:0] set_q;
  logic               any_q;
  logic               unsent_q;
  time_t              sent_q;
  logic               done_q;
  logic               defer_q;
  time_t              defer_at_q;
  desc_t              desc_q;

  // Lowest window left, and its list tail
  logic [NUM_WIN-1:0] first;
  desc_t              tail;

  assign first = set_q & (~set_q + 1'b1);

  always_comb begin
    tail = '0;
    for (int unsigned w = 0; w < NUM_WIN; w++) begin
      if (first[w]) tail = ctx_i.win[w].out.tail;
    end
  end

  // A packet picked for its first send that has not left waits a full
  // REG_TLP from now
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= G_IDLE;
      set_q      <= '0;
      any_q      <= 1'b0;
      unsent_q   <= 1'b0;
      sent_q     <= '0;
      done_q     <= 1'b0;
      defer_q    <= 1'b0;
      defer_at_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (clear_i) defer_q <= 1'b0;
      case (state_q)
        G_IDLE: begin
          if (start_i) begin
            set_q    <= set_i;
            any_q    <= 1'b0;
            unsent_q <= 1'b0;
            state_q  <= G_NEXT;
          end
        end

        G_NEXT: begin
          if (set_q != '0) begin
            set_q   <= set_q & ~first;
            state_q <= G_RD;
          end else begin
            defer_q    <= unsent_q || (time_sub(now_i, sent_q) < cfg_i.tlp_ns);
            defer_at_q <= time_add(unsent_q ? now_i : sent_q, cfg_i.tlp_ns);
            done_q     <= 1'b1;
            state_q    <= G_IDLE;
          end
        end

        G_RD: state_q <= G_WAIT;

        G_WAIT: begin
          if (tm_rsp_valid_i) begin
            if (!any_q || time_le(sent_q, tm_sent_i)) sent_q <= tm_sent_i;
            any_q <= 1'b1;
            if (unsent_i[desc_q[AW-1:0]]) unsent_q <= 1'b1;
            state_q <= G_NEXT;
          end
        end

        default: state_q <= G_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if ((state_q == G_NEXT) && (set_q != '0)) desc_q <= tail;
  end

  assign active_o   = (state_q != G_IDLE);
  assign done_o     = done_q;
  assign desc_o     = desc_q;
  assign time_rd_o  = (state_q == G_RD);
  assign defer_o    = defer_q;
  assign defer_at_o = defer_at_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  `HRM_ASSERT(a_start_idle, start_i |-> (state_q == G_IDLE), clk_i, rst_ni)
  `HRM_ASSERT(a_tm_rsp_expected, tm_rsp_valid_i |-> (state_q == G_WAIT), clk_i, rst_ni)
  `HRM_ASSERT(a_some_window, start_i |-> (set_i != '0), clk_i, rst_ni)

endmodule
