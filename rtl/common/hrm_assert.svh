// =============================================================================
// hrm_assert.svh : concurrent assertion macros
// =============================================================================

`ifndef HRM_ASSERT_SVH
`define HRM_ASSERT_SVH

// Synthesis skips every assertion
`ifndef SYNTHESIS
`define HRM_ASSERTIONS
`endif

`ifdef HRM_ASSERTIONS

`define HRM_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

`define HRM_ASSUME(name, prop, clk, rst_n) \
  name: assume property (@(posedge clk) disable iff (!(rst_n)) (prop));

`define HRM_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

// Valid held with stable payload until ready
`define HRM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name``_hold: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> (valid)) else $error("%m: %s", `"name``_hold`"); \
  name``_stable: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> $stable(payload)) else $error("%m: %s", `"name``_stable`");

`define HRM_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`else

`define HRM_ASSERT(name, prop, clk, rst_n)
`define HRM_ASSUME(name, prop, clk, rst_n)
`define HRM_COVER(name, prop, clk, rst_n)
`define HRM_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define HRM_ASSERT_KNOWN(name, sig, clk, rst_n)

`endif

`endif
