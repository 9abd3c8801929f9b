// Unit test of the test clock cell
`timescale 1ps / 1ps
module tb_clock_cell;

  localparam realtime CLK_HALF = 1250.0;
  localparam int unsigned PHASES = 24;
  localparam int unsigned PHASE_CYCLES = 600;

  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $realtime, what);
    end
  endtask

  // Clocks. Each generator notes the time of its rise before the edge, so that the checks below
  // see it in the same time step.
  logic clk = 1'b0;
  logic func_clk = 1'b0;
  realtime func_half = 1562.0;
  realtime clk_rise_at = -1.0;
  realtime func_rise_at = -1.0;
  bit func_run = 1'b0;

  initial begin
    forever begin
      #(CLK_HALF);
      clk_rise_at = $realtime;
      clk = 1'b1;
      #(CLK_HALF);
      clk = 1'b0;
    end
  end

  initial begin
    wait (func_run);
    forever begin
      #(func_half);
      func_rise_at = $realtime;
      func_clk = 1'b1;
      #(func_half);
      func_clk = 1'b0;
    end
  end

  // Device
  logic rst_n;
  logic sel_func;
  logic clk_en;
  logic core_clk;

  psn_test_clock_cell u_dut (
      .i_clk     (clk),
      .i_func_clk(func_clk),
      .i_rst_n   (rst_n),
      .i_sel_func(sel_func),
      .i_clk_en  (clk_en),
      .o_core_clk(core_clk)
  );

  // Select and enable are driven from i_clk flops, as the scan node drives them, with a small
  // clock-to-output delay. Every functional edge falls on an even picosecond and the delay is
  // odd, so an enable change never meets a functional edge in one time step, where the gate
  // latch would race.
  localparam realtime DRIVE_DELAY = 101.0;

  logic    sel_func_nxt;
  logic    clk_en_nxt;
  logic    rst_n_nxt;
  logic    en_prev;
  realtime en_changed_at = -1.0;

  // Effective select (reset selects the functional clock) and the time it last changed
  logic    sel_effective;
  realtime sel_changed_at = 0.0;

  always @(posedge clk) begin
    #(DRIVE_DELAY);
    rst_n = rst_n_nxt;
    sel_func = sel_func_nxt;
    if (clk_en_nxt !== clk_en) begin
      en_prev = clk_en;
      en_changed_at = $realtime;
      clk_en = clk_en_nxt;
    end
  end

  always @(sel_func or rst_n) begin
    if ((sel_func | ~rst_n) !== sel_effective) begin
      sel_effective  = sel_func | ~rst_n;
      sel_changed_at = $realtime;
    end
  end

  function automatic logic enable_at_edge();
    return (en_changed_at == $realtime) ? en_prev : clk_en;
  endfunction

  // A select that toggles back can find a grant in flight, which must go round the handshake
  // twice before the cell settles: at most four functional and seven i_clk periods after the
  // last change. We wait five and nine.
  function automatic bit settled();
    realtime settle_time;
    settle_time = 5.0 * (2.0 * CLK_HALF + 2.0 * func_half) + 8.0 * CLK_HALF;
    return func_run && $realtime - sel_changed_at >= settle_time;
  endfunction

  // Pulse counts
  int unsigned core_pulses = 0;
  int unsigned clk_pulses = 0;
  int unsigned func_pulses = 0;
  int unsigned expected_settled = 0;
  int unsigned seen_settled = 0;
  int unsigned short_phases = 0;
  realtime core_edge_at = -1.0;

  // Every core edge, and the phase that it ends
  always @(core_clk) begin
    realtime least;
    least = (func_half < CLK_HALF) ? func_half : CLK_HALF;
    if (core_edge_at >= 0.0 && $realtime - core_edge_at < least) begin
      short_phases++;
      check(1'b0, $sformatf(
            "core clock %s phase of %0t", core_clk ? "low" : "high", $realtime - core_edge_at));
    end
    core_edge_at = $realtime;
  end

  // Every core pulse comes from an enabled rising edge of one of the two clocks, and from the
  // selected one once the select has settled
  realtime core_rise_at = -1.0;

  always @(posedge core_clk) begin
    bit from_clk;
    bit from_func;
    core_pulses++;
    core_rise_at = $realtime;
    from_clk = clk_rise_at == $realtime;
    from_func = func_rise_at == $realtime;
    check(from_clk || from_func, "core pulse without a clock edge");
    check(enable_at_edge() === 1'b1, "core pulse with the gate closed");
    if (from_clk && !from_func) clk_pulses++;
    if (from_func && !from_clk) func_pulses++;
    if (settled()) begin
      seen_settled++;
      if (sel_effective) check(from_func, "settled on the functional clock, pulse from i_clk");
      else check(from_clk, "settled on i_clk, pulse from the functional clock");
    end
  end

  // Enabled edges of the selected clock once settled, each of which must give a pulse in the
  // same time step
  task automatic expect_pulse();
    realtime edge_at;
    expected_settled++;
    edge_at = $realtime;
    fork
      begin
        #1;
        check(core_rise_at == edge_at, "enabled edge of the selected clock without a core pulse");
      end
    join_none
  endtask

  always @(posedge clk) begin
    if (settled() && !sel_effective && enable_at_edge() === 1'b1) expect_pulse();
  end

  always @(posedge func_clk) begin
    if (settled() && sel_effective && enable_at_edge() === 1'b1) expect_pulse();
  end

  // Stimulus
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_settled();
    do @(posedge clk); while (!settled());
  endtask

  task automatic set_func_period(input realtime half);
    func_half = half;
    $display("functional clock period %0t", 2.0 * half);
  endtask

  // Test-mode entry and exit as the scan node orders them: gate closed, select, four cycles,
  // gate open. In test mode the gate gives shift pulses at random.
  task automatic test_mode_round(input int unsigned length);
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b0;
    cycles(1 + 4);
    for (int unsigned i = 0; i < length; i++) begin
      clk_en_nxt = 1'($urandom_range(1));
      cycles(1);
    end

    // Handshake capture on the functional clock
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b1;
    cycles(4);
    clk_en_nxt = 1'b1;
    cycles($urandom_range(2, 20));
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b0;
    cycles(4);
    for (int unsigned i = 0; i < length / 4; i++) begin
      clk_en_nxt = 1'($urandom_range(1));
      cycles(1);
    end

    // Exit
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b1;
    cycles(4);
    clk_en_nxt = 1'b1;
    cycles(length / 2);
  endtask

  // Select and enable changed at random, with the gate open across the hand-over
  task automatic random_round(input int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      if ($urandom_range(15) == 0) sel_func_nxt = ~sel_func_nxt;
      if ($urandom_range(3) == 0) clk_en_nxt = ~clk_en_nxt;
      cycles(1);
    end
  endtask

  // Reset in the middle of test mode selects the functional clock
  task automatic reset_round();
    int unsigned func_before;
    sel_func_nxt = 1'b0;
    clk_en_nxt   = 1'b1;
    wait_settled();
    rst_n_nxt = 1'b0;
    cycles(2);
    wait_settled();
    func_before = func_pulses;
    cycles(20);
    check(func_pulses > func_before, "no functional pulses in reset");
    rst_n_nxt = 1'b1;
    cycles(2);
    wait_settled();
    cycles(20);
  endtask

  int unsigned settled_before;

  initial begin
    rst_n = 1'b0;
    rst_n_nxt = 1'b0;
    sel_func = 1'b1;
    sel_func_nxt = 1'b1;
    clk_en = 1'b1;
    clk_en_nxt = 1'b1;
    en_prev = 1'b1;
    sel_effective = 1'b1;

    // Functional clock starts at a random phase
    #(2 * $urandom_range(1500));
    func_run = 1'b1;
    cycles(20);
    rst_n_nxt = 1'b1;
    wait_settled();
    cycles(20);

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      // Change the functional period only while i_clk drives the core
      clk_en_nxt = 1'b0;
      cycles(1);
      sel_func_nxt = 1'b0;
      wait_settled();
      case (phase)
        0: set_func_period(1562.0);
        1: set_func_period(CLK_HALF);
        2: set_func_period(5000.0);
        3: set_func_period(800.0);
        default: set_func_period(real'(2 * $urandom_range(200, 3000)));
      endcase
      cycles(4);
      sel_func_nxt = 1'b1;
      clk_en_nxt   = 1'b1;
      wait_settled();

      settled_before = seen_settled;
      test_mode_round(PHASE_CYCLES);
      random_round(PHASE_CYCLES);
      if (phase % 4 == 0) reset_round();
      check(seen_settled > settled_before, "no settled pulses in a phase");
    end

    #(CLK_HALF / 2.0);
    check(expected_settled > 10000, "too few settled edges");
    check(clk_pulses > 1000 && func_pulses > 1000, "too few pulses of one clock");
    $display("%0d core pulses, %0d from i_clk, %0d from the functional clock, %0d settled",
             core_pulses, clk_pulses, func_pulses, seen_settled);
    $display("%0d enabled edges after settling, each checked for its pulse", expected_settled);

    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
