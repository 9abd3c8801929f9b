// Demonstrator partition with its test inputs at the functional values
module pl_equiv_gate
  import pl_demo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_async_in,
    input  logic   [DEMO_NUM_CHAINS-1:0] i_chain_si,
    output issue_t                       o_dram_cmd
);

  logic [ DEMO_NUM_CHAINS-1:0] chain_so;
  logic [DEMO_NUM_DOMAINS-1:0] se_cell;
  logic [DEMO_NUM_DOMAINS-1:0] hu_cell;

  pl_demo_partition u_partition (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clk_gate_en({DEMO_NUM_DOMAINS{1'b1}}),
      .i_scan_en    ({DEMO_NUM_DOMAINS{1'b0}}),
      .i_hold_update({DEMO_NUM_DOMAINS{1'b1}}),
      .i_chain_si   (i_chain_si),
      .o_chain_so   (chain_so),
      .i_async_in   (i_async_in),
      .o_se_cell    (se_cell),
      .o_hu_cell    (hu_cell),
      .o_dram_cmd   (o_dram_cmd)
  );

  logic unused_outputs;
  assign unused_outputs = ^{chain_so, se_cell, hu_cell};

endmodule
