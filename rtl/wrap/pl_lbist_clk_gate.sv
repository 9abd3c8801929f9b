// Latch-based clock gate
module pl_lbist_clk_gate (
    input  logic i_clk,
    input  logic i_en,
    output logic o_gclk
);

  logic en_latched;

  always_latch begin
    if (!i_clk) begin
      en_latched = i_en;
    end
  end

  assign o_gclk = i_clk & en_latched;

  // Enable latch opaque while the clock is high
`ifndef SYNTHESIS
  logic en_at_rise_r;

  // The check waits for the first rising edge. Its flag is simulation-only and takes a
  // declaration value, because the gate has no reset.
  /* verilator lint_off PROCASSINIT */
  bit   rise_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    en_at_rise_r <= i_en;
    rise_seen <= 1'b1;
  end

  a_latch_closed_in_high_phase :
  assert property (@(negedge i_clk) rise_seen |-> en_latched == en_at_rise_r);
`endif

endmodule
