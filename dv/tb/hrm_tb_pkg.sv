// =============================================================================
// hrm_tb_pkg.sv : testbench classes
// =============================================================================

package hrm_tb_pkg;
  import hrm_tb_base_pkg::*;

  typedef class hrm_tb_txn;
  typedef class hrm_tb_pair;
  typedef class hrm_tb_model;
  typedef class hrm_tb_cov;
  typedef class hrm_tb_wire_mon;

  `include "hrm_tb_util.svh"
  `include "hrm_tb_cov.svh"
  `include "hrm_tb_mem.svh"
  `include "hrm_tb_model.svh"
  `include "hrm_tb_regs.svh"
  `include "hrm_tb_ulp.svh"
  `include "hrm_tb_net.svh"
  `include "hrm_tb_env.svh"
  `include "hrm_tb_perf.svh"
  `include "hrm_tb_recovery.svh"
  `include "hrm_tb_rules.svh"
  `include "hrm_tb_defects.svh"
  `include "hrm_tb_order.svh"
  `include "hrm_tb_timer.svh"
  `include "hrm_tb_parked.svh"
  `include "hrm_tb_fill_park.svh"
  `include "hrm_tb_wrap.svh"
  `include "hrm_tb_cases.svh"

endpackage
