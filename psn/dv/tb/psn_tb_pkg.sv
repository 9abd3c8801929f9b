// Classes of the scan network ring testbench
package psn_tb_pkg;

  import psn_pkg::*;
  import psn_model_pkg::*;

  // Times in ps; inputs change this long after a rising edge
  localparam int unsigned CLK_PERIOD = 2500;
  localparam int unsigned DRIVE_DELAY = 200;

  `include "psn_tb_report.svh"
  `include "psn_tb_core.svh"
  `include "psn_tb_drivers.svh"
  `include "psn_tb_scoreboard.svh"
  `include "psn_tb_program.svh"
  `include "psn_tb_env.svh"
  `include "psn_tb_tests.svh"
  `include "psn_tb_tests_errors.svh"
  `include "psn_tb_tests_host.svh"
  `include "psn_tb_tests_list.svh"

endpackage
