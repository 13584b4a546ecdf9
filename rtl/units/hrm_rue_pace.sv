// =============================================================================
// hrm_rue_pace.sv : pacing stages of the rate-update engine
// =============================================================================

`include "hrm_assert.svh"

module hrm_rue_pace
  import hrm_pkg::*;
  import hrm_rue_pkg::*;
#(
    parameter type work_t = logic
) (
    // L10 to L14
    input  work_t loop10_i,
    output work_t loop10_o,
    input  work_t loop11_i,
    output work_t loop11_o,
    input  work_t loop12_i,
    output work_t loop12_o,
    input  work_t loop13_i,
    output work_t loop13_o,
    input  work_t loop14_i,
    output work_t loop14_o,

    // Last stage
    input  work_t       last_i,
    output rue_result_t result_o
);

  logic [15:0] eff_recip;

  hrm_rue_recip u_eff_recip (
      .index_i(loop12_i.eff_idx),
      .value_o(eff_recip)
  );

  // L10: compare windows, find leading ones below one packet
  always_comb begin
    work_t w;
    logic [4:0] pos_fab, pos_host;
    w = loop10_i;
    pos_fab = msb32(32'(w.nst.fabric[9:0]));
    pos_host = msb32(32'(w.nst.host[9:0]));
    w.eff_fabric = (w.nst.fabric <= w.nst.host);
    w.win[W_FAB].small_msb = pos_fab[3:0];
    w.win[W_HOST].small_msb = pos_host[3:0];
    loop10_o = w;
  end

  // L11: effective window and its normalized mantissa
  always_comb begin
    work_t w;
    logic [CWND_W-1:0] floor_one;
    w           = loop11_i;
    w.eff       = w.eff_fabric ? w.nst.fabric : w.nst.host;
    w.eff_msb   = w.eff_fabric ? w.win[W_FAB].small_msb : w.win[W_HOST].small_msb;
    w.below_one = (w.eff < CWND_ONE);
    floor_one   = (w.eff == '0) ? CWND_W'(1) : w.eff;
    w.eff_idx   = norm8(32'(floor_one), {1'b0, w.eff_msb});
    loop11_o    = w;
  end

  // L12: reciprocal of the effective window
  always_comb begin
    work_t w;
    w = loop12_i;
    w.eff_recip = eff_recip;
    loop12_o = w;
  end

  // L13: pacing partial products
  always_comb begin
    work_t w;
    w = loop13_i;
    w.gap_hi = 32'(w.nst.rtt[31:16]) * 32'(w.eff_recip);
    w.gap_lo = 32'(w.nst.rtt[15:0]) * 32'(w.eff_recip);
    loop13_o = w;
  end

  // L14: pacing product
  always_comb begin
    work_t w;
    logic [32:0] upper;
    w = loop14_i;
    upper = 33'(w.gap_hi) + 33'(w.gap_lo[31:16]);
    w.gap_prod = {upper[31:0], w.gap_lo[15:0]};
    loop14_o = w;
  end

  // Result
  always_comb begin
    logic [47:0] gap;
    gap                 = last_i.gap_prod >> (6 + last_i.eff_msb);
    result_o            = '0;
    result_o.conn       = conn_t'(last_i.conn);
    result_o.flow_label = last_i.nst.flow_label;
    result_o.repath     = last_i.repath;
    if (last_i.below_one) begin
      result_o.cwnd        = CWND_ONE;
      result_o.pace_gap_ns = (gap[47:32] != '0) ? '1 : gap[31:0];
    end else begin
      result_o.cwnd        = last_i.eff;
      result_o.pace_gap_ns = '0;
    end
  end

endmodule
