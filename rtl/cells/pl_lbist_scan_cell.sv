// Mux-D scan flop with optional hold latch
module pl_lbist_scan_cell #(
    parameter bit HOLD_LATCH_EN = 1'b1
) (
    input  logic i_clk,
    input  logic i_scan_en,
    input  logic i_hold_update,
    input  logic i_d,
    input  logic i_si,
    output logic o_q,
    output logic o_func
);

  logic q_r;

  // Scan flop, reset comes in through i_d
  always_ff @(posedge i_clk) begin
    q_r <= i_scan_en ? i_si : i_d;
  end

  assign o_q = q_r;

  if (HOLD_LATCH_EN) begin : g_hold_latch
    logic hold_latched;

    always_latch begin
      if (i_hold_update) begin
        hold_latched = q_r;
      end
    end

    assign o_func = hold_latched;

`ifndef SYNTHESIS
    // Hold update can rise and fall between two pulses of a gated clock (the ES V1 update has no
    // pulse), so opacity is checked from the rising edge to the falling edge of one pulse. A pulse
    // in the cycle in which hold update falls leaves the latch unspecified and is not checked.
    logic func_at_rise_r;
    logic update_at_rise_r;
    /* verilator lint_off PROCASSINIT */
    bit   rise_seen = 1'b0;
    /* verilator lint_on PROCASSINIT */

    always_ff @(posedge i_clk) begin
      func_at_rise_r <= o_func;
      update_at_rise_r <= i_hold_update;
      rise_seen <= 1'b1;
    end

    // Latch transparent while hold update is high
    a_latch_follows :
    assert property (@(negedge i_clk) i_hold_update |-> o_func == q_r);

    // Latch opaque through a pulse with hold update low
    a_latch_holds :
    assert property (@(negedge i_clk)
        rise_seen && !update_at_rise_r && !i_hold_update |-> o_func == func_at_rise_r);
`endif
  end else begin : g_no_hold_latch
    logic unused_hold_update;

    assign unused_hold_update = i_hold_update;
    assign o_func = q_r;
  end

  // Only the shift is checked. A cell behind an unsynchronized input can see D change at the
  // clock edge, where the flop and a sampled check may take different values.
`ifndef SYNTHESIS
  a_shift :
  assert property (@(posedge i_clk) i_scan_en |=> o_q == $past(i_si));
`endif

endmodule
