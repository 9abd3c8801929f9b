// Classes of the repair testbench
package psn_rtb_pkg;

  import psn_pkg::*;

  localparam int unsigned CLK_PERIOD = 2500;
  localparam int unsigned DRIVE_DELAY = 100;
  localparam int unsigned MAX_CELLS = 256;

  `include "psn_rtb_report.svh"
  `include "psn_rtb_model.svh"
  `include "psn_rtb_apb.svh"
  `include "psn_rtb_fuse.svh"
  `include "psn_rtb_monitor.svh"
  `include "psn_rtb_env.svh"
  `include "psn_rtb_tests.svh"

endpackage
