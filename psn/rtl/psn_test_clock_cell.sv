// Test clock cell at a scanned core's clock root. Each clock is gated in its own domain, i_clk
// by the scan node's enable and the functional clock by the core's own controller, and a
// glitch-free mux then picks one of the two gated clocks. The i_clk side runs the hand-over: it
// grants the functional side through two flops on the functional clock's falling edge and waits
// for that side's enable to come back through two flops of its own before it enables i_clk, so at
// most one side is ever on, however fast the select toggles.
module psn_test_clock_cell (
    input  logic i_clk,
    input  logic i_clk_en,
    input  logic i_func_clk,
    input  logic i_func_en,
    input  logic i_sel_func,
    input  logic i_rst_n,
    output logic o_core_clk
);

  // Every flop of the cell runs on the falling edge of its free-running clock, so a side enable
  // only changes while its own clock is low and the mux cannot cut a high phase.
  logic clk_inv;
  logic func_clk_inv;

  assign clk_inv = ~i_clk;
  assign func_clk_inv = ~i_func_clk;

  // Reset, released on the falling edge of i_clk
  logic rst_n;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (clk_inv),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  logic want_func;

  assign want_func = i_sel_func | ~rst_n;

  // Hand-over control on the i_clk side. The grant to the functional side is a four-phase
  // handshake with its enable: it rises only while the i_clk side is off and the enable is seen
  // low, and it falls only once the enable is seen high, so a select that toggles back in the
  // middle of a switch never leaves an enable in flight.
  logic grant_r;
  logic grant_nxt;
  logic clk_side_en_r;
  logic clk_side_en_nxt;
  logic func_side_en;
  logic func_side_seen;

  always_comb begin
    if (grant_r) grant_nxt = want_func | ~func_side_seen;
    else grant_nxt = want_func & ~clk_side_en_r & ~func_side_seen;
    clk_side_en_nxt = ~want_func & ~grant_r & ~func_side_seen;
  end

  // Reset grants the functional side and turns the i_clk side off at the same edge, which is safe
  // because the functional enable follows the grant two functional edges later at the earliest.
  always_ff @(posedge clk_inv) begin
    if (!rst_n) begin
      grant_r <= 1'b1;
      clk_side_en_r <= 1'b0;
    end else begin
      grant_r <= grant_nxt;
      clk_side_en_r <= clk_side_en_nxt;
    end
  end

  pl_lbist_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_func_side_seen (
      .i_clk  (clk_inv),
      .i_rst_n(rst_n),
      .i_d    (func_side_en),
      .o_q    (func_side_seen)
  );

  // Functional side. It takes no reset of its own, because a reset to 0 would stop the core clock
  // in reset and a reset to 1 could meet the i_clk side still on. It follows the grant, which
  // reset sets, so the reset must last two falling edges of the functional clock.
  pl_lbist_sync2 #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_func_side (
      .i_clk  (func_clk_inv),
      .i_rst_n(1'b1),
      .i_d    (grant_r),
      .o_q    (func_side_en)
  );

  // Gates, each in the domain of its own enable. The i_clk enable must never gate a running
  // functional clock, because it changes at a random phase of that clock and would cut a runt.
  logic clk_gated;
  logic func_clk_gated;

  pl_lbist_clk_gate u_clk_gate (
      .i_clk (i_clk),
      .i_en  (i_clk_en),
      .o_gclk(clk_gated)
  );

  pl_lbist_clk_gate u_func_clk_gate (
      .i_clk (i_func_clk),
      .i_en  (i_func_en),
      .o_gclk(func_clk_gated)
  );

  // Mux. The side enables change on the falling edges of the free-running clocks, while the
  // gated clock of the same side is low.
  assign o_core_clk = (clk_gated & clk_side_en_r) | (func_clk_gated & func_side_en);

`ifndef SYNTHESIS
  // Never both sides on, once the first falling edge in reset has cleared the i_clk side
  a_one_side_at_clk :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(clk_side_en_r && func_side_en));

  a_one_side_at_func_clk :
  assert property (@(posedge i_func_clk) disable iff (!rst_n) !(clk_side_en_r && func_side_en));

  // Four-phase grant
  a_grant_rise :
  assert property (@(posedge clk_inv) disable iff (!rst_n) $rose(
      grant_r
  ) |-> $past(
      !func_side_seen && !clk_side_en_r
  ));

  a_grant_fall :
  assert property (@(posedge clk_inv) disable iff (!rst_n) $fell(
      grant_r
  ) |-> $past(
      func_side_seen
  ));

  a_clk_side_rise :
  assert property (@(posedge clk_inv) disable iff (!rst_n) $rose(
      clk_side_en_r
  ) |-> $past(
      !func_side_seen && !grant_r
  ));

  // Least high and low phase of the core clock. The high phases of both clocks are measured as
  // they run, and the check starts once one of them has been seen. Times are taken in whole
  // femtoseconds, because the cell runs in the time unit of its compile, and differences of
  // $realtime in a coarse unit carry rounding errors that make equal phases compare unequal.
  function automatic longint now_fs();
    return longint'($realtime * (1.0e15 / 1s));
  endfunction

  longint clk_rise_time;
  longint func_rise_time;
  longint clk_high;
  longint func_high;
  longint core_edge_time;
  longint least_phase;
  longint core_phase;
  bit clk_rise_seen;
  bit func_rise_seen;
  bit clk_high_seen;
  bit func_high_seen;
  bit core_edge_seen;

  initial begin
    clk_rise_seen = 1'b0;
    func_rise_seen = 1'b0;
    clk_high_seen = 1'b0;
    func_high_seen = 1'b0;
    core_edge_seen = 1'b0;
    clk_rise_time = 0;
    func_rise_time = 0;
    clk_high = 0;
    func_high = 0;
    core_edge_time = 0;
  end

  always @(posedge i_clk) begin
    clk_rise_time <= now_fs();
    clk_rise_seen <= 1'b1;
  end

  always @(negedge i_clk) begin
    if (clk_rise_seen) begin
      clk_high <= now_fs() - clk_rise_time;
      clk_high_seen <= 1'b1;
    end
  end

  always @(posedge i_func_clk) begin
    func_rise_time <= now_fs();
    func_rise_seen <= 1'b1;
  end

  always @(negedge i_func_clk) begin
    if (func_rise_seen) begin
      func_high <= now_fs() - func_rise_time;
      func_high_seen <= 1'b1;
    end
  end

  always_comb begin
    if (clk_high_seen && func_high_seen)
      least_phase = (clk_high < func_high) ? clk_high : func_high;
    else if (clk_high_seen) least_phase = clk_high;
    else least_phase = func_high;
  end

  always @(o_core_clk) begin
    core_phase = now_fs() - core_edge_time;
    if (core_edge_seen && (clk_high_seen || func_high_seen)) begin
      a_no_short_phase :
      assert (core_phase >= least_phase)
      else
        $error(
            "core clock %s phase of %0d fs is shorter than %0d fs",
            o_core_clk ? "low" : "high",
            core_phase,
            least_phase
        );
    end
    core_edge_time <= now_fs();
    core_edge_seen <= 1'b1;
  end
`endif

endmodule
