// Classes of the top-level testbench
`timescale 1ps / 1ps

package abt_tb_pkg;
  import abt_pkg::*;

  `include "abt_tb_util.svh"
  `include "abt_tb_regs.svh"
  `include "abt_tb_bfm.svh"
  `include "abt_tb_model.svh"
  `include "abt_tb_gates.svh"
  `include "abt_tb_board.svh"
  `include "abt_tb_env.svh"
  `include "abt_tb_tests.svh"
  `include "abt_tb_tests_closure.svh"
  `include "abt_tb_tests_audit.svh"
  `include "abt_tb_tests_steps.svh"
  `include "abt_tb_tests_seq.svh"
  `include "abt_tb_tests_reserve.svh"
  `include "abt_tb_tests_moved_random.svh"
  `include "abt_tb_tests_moved.svh"
  `include "abt_tb_tests_list_off.svh"
  `include "abt_tb_tests_small.svh"
  `include "abt_tb_tests_powerup.svh"
  `include "abt_tb_tests_before_switch.svh"
  `include "abt_tb_tests_first_request.svh"
  `include "abt_tb_tests_first_guard.svh"
  `include "abt_tb_tests_first_changes.svh"
endpackage
