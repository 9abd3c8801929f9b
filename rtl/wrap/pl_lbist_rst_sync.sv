// Reset synchronizer, asynchronous assertion and synchronous release
module pl_lbist_rst_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic meta_r;
  logic sync_r;

  // This is the one asynchronous reset in the block. The output is also gated with i_rst_n so
  // that it drops in the same cycle as the input, even before the first clock edge.
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      meta_r <= 1'b0;
      sync_r <= 1'b0;
    end else begin
      meta_r <= 1'b1;
      sync_r <= meta_r;
    end
  end

  assign o_rst_n = sync_r & i_rst_n;

  // Release timing
`ifndef SYNTHESIS
  // The assertion samples i_rst_n on the clock, which is not a second flop on the reset.
  /* verilator lint_off SYNCASYNCNET */
  a_release_two_edges :
  assert property (@(posedge i_clk) $rose(o_rst_n) |-> $past(i_rst_n, 1) && $past(i_rst_n, 2));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
