package alk_tb_pkg;
  import alk_model_pkg::*;
  `include "alk_regs.svh"
  typedef class alk_mac_tx;
  `include "alk_mac_rx.svh"
  `include "alk_mac_tx.svh"
  `include "alk_axil_master.svh"
  `include "alk_scoreboard.svh"
  `include "alk_env.svh"
  `include "alk_sched_checks.svh"
  `include "alk_tests_sched.svh"
  `include "alk_tests.svh"
endpackage
