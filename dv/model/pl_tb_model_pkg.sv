// Reference model of the LBIST block for the testbench scoreboard
package pl_tb_model_pkg;

  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
  import pl_lbist_tables_pkg::*;

  `include "pl_tb_model_types.svh"
  `include "pl_tb_model_datapath.svh"
  `include "pl_tb_model_cfg.svh"
  `include "pl_tb_model_errors.svh"
  `include "pl_tb_model_tm.svh"
  `include "pl_tb_model.svh"

endpackage
