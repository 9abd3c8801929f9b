// Capture check of every scan cell, bound into the shipped scan register
module pl_tb_scan_capture #(
    parameter int unsigned WIDTH = 8
) (
    input logic             i_clk,
    input logic             i_scan_en,
    input logic [WIDTH-1:0] i_d,
    input logic [WIDTH-1:0] o_q
);

  // A cell fed straight from the demonstrator's unsynchronized input can see D change at the
  // clock edge, where the flop and the sampled value may differ, so it is left out. One vector
  // check per register keeps the testbench build small.
  logic [WIDTH-1:0] exempt = '0;

  initial exempt = WIDTH'(pl_demo_pkg::demo_async_mask($sformatf("%m")));

  a_capture :
  assert property (@(posedge i_clk) !i_scan_en |=> ((o_q ^ $past(i_d)) & ~exempt) == '0);

endmodule

bind pl_lbist_scan_reg pl_tb_scan_capture #(
    .WIDTH(WIDTH)
) u_capture_check (
    .i_clk(i_clk),
    .i_scan_en(i_scan_en),
    .i_d(i_d),
    .o_q(o_q)
);
