// Scan-enable and hold-update distribution pipeline
module pl_lbist_dist_pipe #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  if (STAGES < 1 || STAGES > 4) begin : g_bad_stages
    $error("pl_lbist_dist_pipe: STAGES must be 1 to 4");
  end

  logic [STAGES-1:0] stage_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= {STAGES{RESET_VALUE}};
    end else begin
      stage_r[0] <= i_d;
      for (int unsigned i = 1; i < STAGES; i++) begin
        stage_r[i] <= stage_r[i-1];
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // Delay and reset value
`ifndef SYNTHESIS
  a_delay :
  assert property (@(posedge i_clk) i_rst_n [* STAGES] |=> o_q == $past(i_d, STAGES));
  a_reset_value :
  assert property (@(posedge i_clk) !i_rst_n |=> o_q == RESET_VALUE);
`endif

endmodule
