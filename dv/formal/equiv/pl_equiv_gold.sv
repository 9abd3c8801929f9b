// Functional partition with the scan-in ports of the wrapped one, left unused
module pl_equiv_gold
  import pl_demo_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_async_in,
    input  logic   [DEMO_NUM_CHAINS-1:0] i_chain_si,
    output issue_t                       o_dram_cmd
);

  pl_demo_partition_func u_partition (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_async_in(i_async_in),
      .o_dram_cmd(o_dram_cmd)
  );

  logic unused_chain_si;
  assign unused_chain_si = ^i_chain_si;

endmodule
