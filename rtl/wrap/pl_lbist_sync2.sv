// Two-flop synchronizer
module pl_lbist_sync2 #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] meta_r;
  logic [WIDTH-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      meta_r <= i_d;
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

`ifndef SYNTHESIS
  // verilog_format: off

  // Stable input reaches the output two edges later
  a_stable_input_crosses :
  assert property (@(posedge i_clk)
      i_rst_n ##1 i_rst_n && $stable(i_d) ##1 $stable(i_d) |-> o_q == i_d);

  // The output never runs ahead of the two flops
  a_no_early_output :
  assert property (@(posedge i_clk)
      i_rst_n ##1 i_rst_n ##1 $changed(o_q) |-> o_q == $past(i_d, 2));

  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_q == RESET_VALUE);

  // verilog_format: on
`endif

endmodule
