// Frame-level reference model of the scan network ring
package psn_model_pkg;

  import psn_pkg::*;

  `include "psn_model_types.svh"
  `include "psn_model_frame.svh"
  `include "psn_model_node.svh"
  `include "psn_model_scan_node.svh"
  `include "psn_model_repair_node.svh"
  `include "psn_model_host.svh"
  `include "psn_model_ring.svh"

endpackage
