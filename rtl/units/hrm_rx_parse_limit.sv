// =============================================================================
// hrm_rx_parse_limit.sv : rate limits of OOS and NACK answers
// =============================================================================

`include "hrm_assert.svh"

module hrm_rx_parse_limit
  import hrm_pkg::*;
  import hrm_rx_parse_pkg::*;
(
    input logic            clk_i,
    input logic            rst_ni,
    input cfg_t            cfg_i,
    input logic [TS_W-1:0] ts_i,

    // Stamps of the last answers of the connection
    input logic                last_oos_v_i,
    input time_t               last_oos_i,
    input logic  [NUM_WIN-1:0] last_nack_v_i,
    input time_t [NUM_WIN-1:0] last_nack_i,
    input win_e                win_i,

    output logic oos_due_o,
    output logic nack_due_o
);

  // Rate-limit prefilters; the generator keeps the authoritative stamps.
  // Each bound is subtracted in two cycles, the lower half with its borrow
  // first, because a 32-bit subtract after the ports does not fit one
  // cycle. The time is therefore two cycles old.
  localparam int unsigned HALF_W = TIME_W / 2;

  time_t now_q, oos_lo_q, nack_lo_q;
  time_t now_half_q;
  logic [HALF_W-1:0] oos_ivl_high_q, nack_ivl_high_q, oos_high, nack_high;
  logic [HALF_W:0] oos_low_q, nack_low_q;

  assign oos_high  = now_half_q[TIME_W-1:HALF_W] - oos_ivl_high_q - HALF_W'(oos_low_q[HALF_W]);
  assign nack_high = now_half_q[TIME_W-1:HALF_W] - nack_ivl_high_q - HALF_W'(nack_low_q[HALF_W]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_half_q      <= '0;
      oos_ivl_high_q  <= '0;
      nack_ivl_high_q <= '0;
      oos_low_q       <= '0;
      nack_low_q      <= '0;
      now_q           <= '0;
      oos_lo_q        <= '0;
      nack_lo_q       <= '0;
    end else begin
      now_half_q      <= ts_i[TIME_W-1:0];
      oos_ivl_high_q  <= cfg_i.oos_interval_ns[TIME_W-1:HALF_W];
      nack_ivl_high_q <= cfg_i.nack_interval_ns[TIME_W-1:HALF_W];
      oos_low_q       <= {1'b0, ts_i[HALF_W-1:0]} - {1'b0, cfg_i.oos_interval_ns[HALF_W-1:0]};
      nack_low_q      <= {1'b0, ts_i[HALF_W-1:0]} - {1'b0, cfg_i.nack_interval_ns[HALF_W-1:0]};
      now_q           <= now_half_q;
      oos_lo_q        <= {oos_high, oos_low_q[HALF_W-1:0]};
      nack_lo_q       <= {nack_high, nack_low_q[HALF_W-1:0]};
    end
  end

  assign oos_due_o = !stamp_recent(last_oos_v_i, last_oos_i, oos_lo_q, now_q);
  assign nack_due_o = !stamp_recent(
      nack_stamp_v(last_nack_v_i, win_i), nack_stamp(last_nack_i, win_i), nack_lo_q, now_q
  );

endmodule
