// Classes of the LBIST top-level testbench
package pl_tb_pkg;

  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
  import pl_tb_model_pkg::*;

  // Times in ps; inputs change this long after a rising edge
  localparam int unsigned CLK_PERIOD = 3124;
  localparam int unsigned DRIVE_DELAY = 200;
  localparam int unsigned TDR_WIDTH = 47;

  `include "pl_tb_report.svh"
  `include "pl_tb_cfg.svh"
  `include "pl_tb_apb_driver.svh"
  `include "pl_tb_chan_driver.svh"
  `include "pl_tb_tap.svh"
  `include "pl_tb_monitor.svh"
  `include "pl_tb_scoreboard.svh"
  `include "pl_tb_env.svh"
  `include "pl_tb_tests.svh"

endpackage
