// Unit test of the test clock cell
`timescale 1ps / 1ps
module tb_clock_cell;

  localparam realtime CLK_HALF = 1250.0;
  localparam realtime CLK_PERIOD = 2.0 * CLK_HALF;
  localparam int unsigned PHASES = 24;
  localparam int unsigned PHASE_CYCLES = 400;

  int errors = 0;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR at %0t: %s", $realtime, what);
    end
  endtask

  // Clocks. Each generator notes the time of its rise before the edge, so that the checks below
  // see it in the same time step. The functional clock runs freely from a random phase.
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
  logic clk_en;
  logic func_en;
  logic sel_func;
  logic core_clk;

  psn_test_clock_cell u_dut (
      .i_clk     (clk),
      .i_clk_en  (clk_en),
      .i_func_clk(func_clk),
      .i_func_en (func_en),
      .i_sel_func(sel_func),
      .i_rst_n   (rst_n),
      .o_core_clk(core_clk)
  );

  // Every clock edge falls on an even picosecond and both drive delays are odd, so an enable
  // never changes in the time step of an edge, where the gate latch would race.
  localparam realtime NODE_DELAY = 101.0;
  localparam realtime CORE_DELAY = 51.0;

  // Scan node side: select, gate enable, capture request and reset from i_clk flops
  logic rst_n_nxt;
  logic sel_func_nxt;
  logic clk_en_nxt;
  logic cap_req_nxt;
  logic test_mode_nxt;
  logic cap_req;
  logic test_mode;

  // Core clock controller in the functional domain
  typedef enum int {
    CORE_IDLE,
    CORE_PULSE,
    CORE_ACK
  } core_state_e;

  core_state_e core_state = CORE_IDLE;
  logic [1:0] req_sync = '0;
  logic cap_ack = 1'b0;
  int unsigned pulses_left = 0;
  int unsigned pulses_chosen = 0;
  bit core_gating = 1'b0;
  bit func_en_held = 1'b0;

  // Effective select (reset selects the functional clock) and the time from which the selected
  // side must carry every enabled edge
  logic sel_effective;
  realtime settle_at = 0.0;
  bit random_mode = 1'b0;
  int unsigned mux_settle = 6;

  // A select that toggles back can find a grant in flight, which must go round the handshake
  // twice: at most four functional and seven i_clk periods. We wait five and nine.
  function automatic realtime long_settle();
    return 5.0 * (CLK_PERIOD + 2.0 * func_half) + 9.0 * CLK_PERIOD;
  endfunction

  always @(posedge clk) begin
    realtime edge_at;
    logic sel_new;
    bit reset_changed;
    edge_at = $realtime;
    #(NODE_DELAY);
    reset_changed = rst_n !== rst_n_nxt;
    rst_n = rst_n_nxt;
    sel_func = sel_func_nxt;
    clk_en = clk_en_nxt;
    cap_req = cap_req_nxt;
    test_mode = test_mode_nxt;
    sel_new = sel_func | ~rst_n;
    if (sel_new !== sel_effective) begin
      // The node holds its select for MUX_SETTLE cycles and pulses from the cycle after
      if (random_mode || reset_changed || $realtime < settle_at)
        settle_at = edge_at + long_settle();
      else settle_at = edge_at + real'(mux_settle + 1) * CLK_PERIOD;
      sel_effective = sel_new;
    end
  end

  // The controller gates its own clock at random outside test mode, unless func_en_held keeps the
  // gate open. In test mode it keeps the gate closed but for the capture pulses, which it gives
  // after it has seen the request and before it raises the acknowledge.
  always @(posedge func_clk) begin
    bit req_seen;
    req_seen = req_sync[1];
    req_sync = {req_sync[0], cap_req};
    #(CORE_DELAY);
    if (!test_mode || core_gating) begin
      func_en = func_en_held ? 1'b1 : 1'($urandom_range(3) != 0);
      cap_ack = 1'b0;
      core_state = CORE_IDLE;
    end else begin
      unique case (core_state)
        CORE_IDLE: begin
          func_en = 1'b0;
          cap_ack = 1'b0;
          if (req_seen) begin
            pulses_left = $urandom_range(1, 3);
            pulses_chosen = pulses_left;
            func_en = 1'b1;
            core_state = CORE_PULSE;
          end
        end
        CORE_PULSE: begin
          pulses_left--;
          if (pulses_left == 0) begin
            func_en = 1'b0;
            cap_ack = 1'b1;
            core_state = CORE_ACK;
          end
        end
        default: begin
          if (!req_seen) begin
            cap_ack = 1'b0;
            core_state = CORE_IDLE;
          end
        end
      endcase
    end
  end

  function automatic bit settled();
    return func_run && $realtime >= settle_at;
  endfunction

  // Pulse counts
  int unsigned core_pulses = 0;
  int unsigned clk_pulses = 0;
  int unsigned func_pulses = 0;
  int unsigned expected_settled = 0;
  int unsigned seen_settled = 0;
  int unsigned phases_checked = 0;
  int unsigned least_phases = 0;
  int unsigned func_pulses_clk_en_low = 0;
  int unsigned clk_pulses_func_en_high = 0;
  realtime core_edge_at = -1.0;

  // Every core phase lasts at least the shorter high phase of the two clocks
  always @(core_clk) begin
    realtime least;
    least = (func_half < CLK_HALF) ? func_half : CLK_HALF;
    if (core_edge_at >= 0.0) begin
      phases_checked++;
      if ($realtime - core_edge_at == least) least_phases++;
      check($realtime - core_edge_at >= least, $sformatf(
            "core clock %s phase of %0t", core_clk ? "low" : "high", $realtime - core_edge_at));
    end
    core_edge_at = $realtime;
  end

  // Every core pulse comes from a rising edge of a clock whose own enable is high, and from the
  // selected clock once the select has settled
  realtime core_rise_at = -1.0;

  always @(posedge core_clk) begin
    bit from_clk;
    bit from_func;
    core_pulses++;
    core_rise_at = $realtime;
    from_clk = clk_rise_at == $realtime;
    from_func = func_rise_at == $realtime;
    check(from_clk || from_func, "core pulse without a clock edge");
    if (from_clk && !from_func) begin
      clk_pulses++;
      check(clk_en === 1'b1, "i_clk pulse with i_clk_en low");
      if (func_en === 1'b1) clk_pulses_func_en_high++;
    end else if (from_func && !from_clk) begin
      func_pulses++;
      check(func_en === 1'b1, "functional pulse with i_func_en low");
      if (clk_en === 1'b0) func_pulses_clk_en_low++;
    end else begin
      check(clk_en === 1'b1 || func_en === 1'b1, "pulse on a common edge with both gates closed");
    end
    if (settled()) begin
      seen_settled++;
      if (sel_effective) check(from_func, "settled on the functional clock, pulse from i_clk");
      else check(from_clk, "settled on i_clk, pulse from the functional clock");
    end
  end

  // Each enabled edge of the selected clock must give a pulse in the same time step once the
  // select has settled, whatever the other side's enable does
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
    if (settled() && !sel_effective && clk_en === 1'b1) expect_pulse();
  end

  always @(posedge func_clk) begin
    if (settled() && sel_effective && func_en === 1'b1) expect_pulse();
  end

  // Stimulus
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_settled();
    do @(posedge clk); while (!settled());
  endtask

  // The node's least MUX_SETTLE for the functional clock: 4 + 2 ceil(T_func / T_clk)
  task automatic set_func_period(input realtime half);
    int unsigned ratio;
    func_half = half;
    ratio = int'($ceil(2.0 * half / CLK_PERIOD));
    mux_settle = 4 + 2 * ratio;
    $display("functional clock period %0t, MUX_SETTLE %0d", 2.0 * half, mux_settle);
  endtask

  // Shift pulses from the node's gate enable
  task automatic shift(input int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      clk_en_nxt = 1'($urandom_range(1));
      cycles(1);
    end
    clk_en_nxt = 1'b0;
    cycles(1);
  endtask

  // Test-mode entry and exit in the node's order: the gate closes in w + 1, the select changes in
  // w + 2, and on exit the gate opens again in w + 2 + MUX_SETTLE
  task automatic enter_test_mode();
    test_mode_nxt = 1'b1;
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b0;
    cycles(1 + mux_settle);
  endtask

  task automatic exit_test_mode();
    test_mode_nxt = 1'b0;
    clk_en_nxt = 1'b0;
    cycles(1);
    sel_func_nxt = 1'b1;
    cycles(mux_settle);
    clk_en_nxt = 1'b1;
  endtask

  // Handshake capture on the functional clock. The gate enable stays low throughout, and the
  // controller's pulses must all reach the core.
  int unsigned captures = 0;

  task automatic handshake_capture();
    int unsigned settle;
    int unsigned pulses_before;
    int unsigned given;
    logic [1:0] ack_sync;
    settle = $urandom_range(0, 7);

    cycles(1 + settle);
    sel_func_nxt = 1'b1;
    cycles(mux_settle);
    pulses_before = func_pulses;
    given = 0;
    ack_sync = '0;

    // Request until the acknowledge is seen, then wait for it to drop
    cap_req_nxt = 1'b1;
    do begin
      cycles(1);
      ack_sync = {ack_sync[0], cap_ack};
    end while (!ack_sync[1]);
    cap_req_nxt = 1'b0;
    do begin
      cycles(1);
      ack_sync = {ack_sync[0], cap_ack};
    end while (ack_sync[1]);
    given = func_pulses - pulses_before;
    check(given == pulses_chosen, $sformatf(
          "%0d capture pulses, the controller gave %0d", given, pulses_chosen));
    captures++;

    sel_func_nxt = 1'b0;
    cycles(1 + mux_settle + settle);
  endtask

  // Functional mode with the node's gate enable toggled at i_clk timing. It must never touch
  // the functional pulses.
  task automatic functional(input int unsigned length);
    for (int unsigned i = 0; i < length; i++) begin
      if ($urandom_range(3) == 0) clk_en_nxt = ~clk_en_nxt;
      cycles(1);
    end
    clk_en_nxt = 1'b1;
  endtask

  // Steady functional mode with both gates held open. With a functional clock faster than i_clk
  // every core phase then lasts exactly the least phase, which the cell must accept.
  task automatic steady_functional(input int unsigned length);
    int unsigned least_before;
    least_before = least_phases;
    func_en_held = 1'b1;
    clk_en_nxt   = 1'b1;
    cycles(length);
    func_en_held = 1'b0;
    check(least_phases - least_before >= 2 * length, $sformatf(
          "only %0d core phases at the least length", least_phases - least_before));
  endtask

  // Select and both enables changed at random, also in the middle of a switch
  task automatic random_round(input int unsigned length);
    random_mode = 1'b1;
    core_gating = 1'b1;
    for (int unsigned i = 0; i < length; i++) begin
      if ($urandom_range(15) == 0) sel_func_nxt = ~sel_func_nxt;
      if ($urandom_range(3) == 0) clk_en_nxt = ~clk_en_nxt;
      cycles(1);
    end
    sel_func_nxt = 1'b0;
    clk_en_nxt   = 1'b0;
    wait_settled();
    core_gating = 1'b0;
    random_mode = 1'b0;
  endtask

  // Reset in the middle of test mode selects the functional clock, which then follows its own
  // enable alone
  task automatic reset_round();
    int unsigned func_before;
    rst_n_nxt   = 1'b0;
    core_gating = 1'b1;
    cycles(2);
    wait_settled();
    func_before = func_pulses;
    cycles(20 + 4 * mux_settle);
    check(func_pulses > func_before, "no functional pulses in reset");
    rst_n_nxt = 1'b1;
    cycles(2);
    wait_settled();
    core_gating = 1'b0;
    cycles(4);
  endtask

  int unsigned settled_before;
  int unsigned capture_count;

  initial begin
    rst_n = 1'b0;
    rst_n_nxt = 1'b0;
    sel_func = 1'b1;
    sel_func_nxt = 1'b1;
    clk_en = 1'b1;
    clk_en_nxt = 1'b1;
    func_en = 1'b0;
    cap_req = 1'b0;
    cap_req_nxt = 1'b0;
    test_mode = 1'b0;
    test_mode_nxt = 1'b0;
    sel_effective = 1'b1;
    set_func_period(1562.0);

    // Functional clock from a random phase, reset over several of its periods
    #(2 * $urandom_range(1500));
    func_run = 1'b1;
    cycles(20);
    rst_n_nxt = 1'b1;
    settle_at = $realtime + long_settle();
    wait_settled();
    functional(PHASE_CYCLES / 4);

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      settled_before = seen_settled;

      // Test mode, where the functional period changes while i_clk drives the core
      enter_test_mode();
      shift(PHASE_CYCLES / 2);
      case (phase)
        0: set_func_period(1562.0);
        1: set_func_period(CLK_HALF);
        2: set_func_period(5000.0);
        3: set_func_period(400.0);
        default: set_func_period(real'(2 * $urandom_range(200, 3000)));
      endcase
      cycles(mux_settle);
      shift(PHASE_CYCLES / 4);
      capture_count = $urandom_range(1, 3);
      repeat (capture_count) begin
        handshake_capture();
        shift($urandom_range(PHASE_CYCLES / 8));
      end
      exit_test_mode();
      functional(PHASE_CYCLES);

      if (phase % 2 == 1) begin
        enter_test_mode();
        random_round(PHASE_CYCLES);
        exit_test_mode();
      end
      if (phase % 4 == 0) begin
        enter_test_mode();
        shift(PHASE_CYCLES / 8);
        reset_round();
        test_mode_nxt = 1'b0;
        sel_func_nxt = 1'b1;
        clk_en_nxt = 1'b1;
        cycles(2);
        wait_settled();
      end
      check(seen_settled > settled_before, "no settled pulses in a phase");
    end

    // Functional clock faster than i_clk. We keep its half period off whole nanoseconds, because
    // this late in the run, edges that share one fraction of a nanosecond carry the same rounding
    // error at a 1 ns unit, and their differences come out exact.
    enter_test_mode();
    set_func_period(900.0);
    cycles(mux_settle);
    exit_test_mode();
    steady_functional(PHASE_CYCLES / 4);

    #(CLK_HALF / 2.0);
    check(expected_settled > 10000, "too few settled edges");
    check(clk_pulses > 2000 && func_pulses > 2000, "too few pulses of one clock");
    check(captures >= PHASES, "too few handshake captures");
    check(func_pulses_clk_en_low > 100, "too few functional pulses with i_clk_en low");
    check(clk_pulses_func_en_high > 100, "too few i_clk pulses with i_func_en high");
    check(phases_checked + 1 >= 2 * core_pulses, "core phases not all measured");
    $display("%0d core pulses, %0d from i_clk, %0d from the functional clock, %0d settled",
             core_pulses, clk_pulses, func_pulses, seen_settled);
    $display("%0d enabled edges after settling, each checked for its pulse", expected_settled);
    $display("%0d handshake captures, %0d core phases measured, %0d of them at the least length",
             captures, phases_checked, least_phases);
    $display("%0d functional pulses with i_clk_en low, %0d i_clk pulses with i_func_en high",
             func_pulses_clk_en_low, clk_pulses_func_en_high);

    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd4_000_000_000);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
