// Host-side testbench classes: agents, reference model, scoreboard and tests.
package fy_tb_pkg;
  timeunit 1ps; timeprecision 100fs;
  import fy_pkg::*;
  import fy_dev_pkg::*;

  `include "fy_tb_util.svh"
  `include "fy_axi_txn.svh"
  `include "fy_ref_model.svh"
  `include "fy_scoreboard.svh"
  `include "fy_axi_master.svh"
  `include "fy_apb_master.svh"
  `include "fy_tb_env.svh"
  `include "fy_tests.svh"
  `include "fy_tests_perf.svh"
  `include "fy_tests_switch.svh"
  `include "fy_tests_reset.svh"
  `include "fy_tests_feature.svh"
  `include "fy_tests_p3rt.svh"
  `include "fy_tests_share.svh"
  `include "fy_tests_drain.svh"
  `include "fy_tests_reset_edge.svh"
  `include "fy_tests_switch_bound.svh"
  `include "fy_tests_stress.svh"
  `include "fy_tests_refresh.svh"
  `include "fy_tests_regs.svh"
  `include "fy_tests_map.svh"
  `include "fy_tests_spec.svh"
  `include "fy_tests_isolation.svh"
  `include "fy_tests_spec2.svh"
  `include "fy_tests_sr_wake.svh"
  `include "fy_tests_reserve.svh"
endpackage
