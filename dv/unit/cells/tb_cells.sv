// Unit test of the enhanced-scan cells and the wrappers
module tb_cells;

  localparam int unsigned PERIOD = 10;
  localparam int unsigned HALF = PERIOD / 2;
  localparam int unsigned REG_WIDTH = 8;
  localparam int unsigned FLAT_WIDTH = 5;
  localparam int unsigned SYNC_WIDTH = 3;
  localparam logic [SYNC_WIDTH-1:0] SYNC_RESET = 3'b101;
  localparam int unsigned MAX_STAGES = 4;
  localparam int unsigned RAM_WIDTH = 16;
  localparam int unsigned RAM_DEPTH = 12;
  localparam int unsigned RAM_ADDR_W = 4;
  localparam int unsigned SMALL_WIDTH = 64;
  localparam int unsigned SMALL_DEPTH = 32;
  localparam int unsigned SMALL_ADDR_W = 5;

  int   errors = 0;

  // Clock, rising edges at 5 mod 10
  logic clk = 1'b0;

  always #(HALF) clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at %0t: %s", $time, what);
    end
  endtask

  task automatic after_edge();
    @(posedge clk);
    #1;
  endtask

  // Scan registers
  logic                  scan_en;
  logic                  hold_update;
  logic [ REG_WIDTH-1:0] reg_d;
  logic                  reg_si;
  logic [ REG_WIDTH-1:0] reg_q;
  logic [ REG_WIDTH-1:0] reg_func;
  logic                  reg_so;
  logic [FLAT_WIDTH-1:0] flat_d;
  logic [FLAT_WIDTH-1:0] flat_q;
  logic [FLAT_WIDTH-1:0] flat_func;
  logic                  flat_so;
  logic                  one_q;
  logic                  one_func;
  logic                  one_so;

  pl_lbist_scan_reg #(
      .WIDTH        (REG_WIDTH),
      .HOLD_LATCH_EN(1'b1)
  ) u_reg (
      .i_clk        (clk),
      .i_scan_en    (scan_en),
      .i_hold_update(hold_update),
      .i_d          (reg_d),
      .i_si         (reg_si),
      .o_q          (reg_q),
      .o_func       (reg_func),
      .o_so         (reg_so)
  );

  pl_lbist_scan_reg #(
      .WIDTH        (FLAT_WIDTH),
      .HOLD_LATCH_EN(1'b0)
  ) u_flat (
      .i_clk        (clk),
      .i_scan_en    (scan_en),
      .i_hold_update(hold_update),
      .i_d          (flat_d),
      .i_si         (reg_si),
      .o_q          (flat_q),
      .o_func       (flat_func),
      .o_so         (flat_so)
  );

  pl_lbist_scan_reg #(
      .WIDTH        (1),
      .HOLD_LATCH_EN(1'b1)
  ) u_one (
      .i_clk        (clk),
      .i_scan_en    (scan_en),
      .i_hold_update(hold_update),
      .i_d          (reg_d[0]),
      .i_si         (reg_si),
      .o_q          (one_q),
      .o_func       (one_func),
      .o_so         (one_so)
  );

  // Clock gate
  logic gate_en;
  logic gclk;

  pl_lbist_clk_gate u_gate (
      .i_clk (clk),
      .i_en  (gate_en),
      .o_gclk(gclk)
  );

  // Distribution pipelines, one per length and reset value
  logic                       pipe_rst_n;
  logic                       pipe_d;
  logic [MAX_STAGES-1:0][1:0] pipe_q;

  for (genvar s = 1; s <= MAX_STAGES; s++) begin : g_pipe
    for (genvar v = 0; v < 2; v++) begin : g_value
      pl_lbist_dist_pipe #(
          .STAGES     (s),
          .RESET_VALUE(1'(v))
      ) u_pipe (
          .i_clk  (clk),
          .i_rst_n(pipe_rst_n),
          .i_d    (pipe_d),
          .o_q    (pipe_q[s-1][v])
      );
    end
  end

  // Synchronizers
  logic                  sync_rst_n;
  logic [SYNC_WIDTH-1:0] sync_d;
  logic [SYNC_WIDTH-1:0] sync_q;
  logic                  block_rst_n;
  logic                  rst_out_n;

  pl_lbist_sync2 #(
      .WIDTH      (SYNC_WIDTH),
      .RESET_VALUE(SYNC_RESET)
  ) u_sync2 (
      .i_clk  (clk),
      .i_rst_n(sync_rst_n),
      .i_d    (sync_d),
      .o_q    (sync_q)
  );

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(block_rst_n),
      .o_rst_n(rst_out_n)
  );

  // RAMs
  logic                  ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [ RAM_WIDTH-1:0] ram_wr_data;
  logic                  ram_rd_en_a;
  logic [RAM_ADDR_W-1:0] ram_rd_addr_a;
  logic [ RAM_WIDTH-1:0] ram_rd_data_a;
  logic                  ram_rd_en_b;
  logic [RAM_ADDR_W-1:0] ram_rd_addr_b;
  logic [ RAM_WIDTH-1:0] ram_rd_data_b;

  pl_lbist_ram #(
      .WIDTH (RAM_WIDTH),
      .DEPTH (RAM_DEPTH),
      .ADDR_W(RAM_ADDR_W)
  ) u_ram (
      .i_clk      (clk),
      .i_wr_en    (ram_wr_en),
      .i_wr_addr  (ram_wr_addr),
      .i_wr_data  (ram_wr_data),
      .i_rd_en_a  (ram_rd_en_a),
      .i_rd_addr_a(ram_rd_addr_a),
      .o_rd_data_a(ram_rd_data_a),
      .i_rd_en_b  (ram_rd_en_b),
      .i_rd_addr_b(ram_rd_addr_b),
      .o_rd_data_b(ram_rd_data_b)
  );

  logic                    big_wr_en;
  logic [SMALL_ADDR_W-1:0] big_wr_addr;
  logic [ SMALL_WIDTH-1:0] big_wr_data;
  logic                    big_rd_en_a;
  logic [SMALL_ADDR_W-1:0] big_rd_addr_a;
  logic [ SMALL_WIDTH-1:0] big_rd_data_a;
  logic                    big_rd_en_b;
  logic [SMALL_ADDR_W-1:0] big_rd_addr_b;
  logic [ SMALL_WIDTH-1:0] big_rd_data_b;

  pl_lbist_ram u_ram_default (
      .i_clk      (clk),
      .i_wr_en    (big_wr_en),
      .i_wr_addr  (big_wr_addr),
      .i_wr_data  (big_wr_data),
      .i_rd_en_a  (big_rd_en_a),
      .i_rd_addr_a(big_rd_addr_a),
      .o_rd_data_a(big_rd_data_a),
      .i_rd_en_b  (big_rd_en_b),
      .i_rd_addr_b(big_rd_addr_b),
      .o_rd_data_b(big_rd_data_b)
  );

  // Scan register model
  logic [REG_WIDTH-1:0] model_q;
  logic [REG_WIDTH-1:0] model_l;
  logic [FLAT_WIDTH-1:0] model_flat;
  logic model_one_q;
  logic model_one_l;

  task automatic scan_edge_model();
    if (scan_en) begin
      model_q = {model_q[REG_WIDTH-2:0], reg_si};
      model_flat = {model_flat[FLAT_WIDTH-2:0], reg_si};
      model_one_q = reg_si;
    end else begin
      model_q = reg_d;
      model_flat = flat_d;
      model_one_q = reg_d[0];
    end
  endtask

  task automatic scan_latch_model();
    if (hold_update) begin
      model_l = model_q;
      model_one_l = model_one_q;
    end
  endtask

  task automatic scan_compare(input string where);
    check(reg_q == model_q, $sformatf("%s: scan reg q %h, expected %h", where, reg_q, model_q));
    check(reg_so == model_q[REG_WIDTH-1], $sformatf("%s: scan reg so", where));
    check(reg_func == model_l, $sformatf(
          "%s: scan reg func %h, expected %h", where, reg_func, model_l));
    check(flat_q == model_flat, $sformatf(
          "%s: flat reg q %h, expected %h", where, flat_q, model_flat));
    check(flat_func == model_flat, $sformatf("%s: flat reg func", where));
    check(flat_so == model_flat[FLAT_WIDTH-1], $sformatf("%s: flat reg so", where));
    check(one_q == model_one_q && one_so == model_one_q, $sformatf("%s: one-cell reg q", where));
    check(one_func == model_one_l, $sformatf("%s: one-cell reg func", where));
  endtask

  // Clock edge, new inputs, late hold update
  task automatic scan_cycle(input logic se, input logic hu, input logic hu_late);
    @(posedge clk);
    scan_edge_model();
    scan_latch_model();
    #1;
    scan_compare("after edge");
    scan_en = se;
    hold_update = hu;
    reg_si = 1'($urandom);
    reg_d = REG_WIDTH'($urandom);
    flat_d = FLAT_WIDTH'($urandom);
    #1;
    scan_latch_model();
    scan_compare("after inputs");
    #(HALF);
    hold_update = hu_late;
    #1;
    scan_latch_model();
    scan_compare("after late hold update");
  endtask

  task automatic test_scan_reg();
    logic [REG_WIDTH-1:0] pattern;
    logic [REG_WIDTH-1:0] held;

    // Flush with zeros through open latches
    for (int i = 0; i < REG_WIDTH; i++) after_edge();
    model_q = '0;
    model_l = '0;
    model_flat = '0;
    model_one_q = 1'b0;
    model_one_l = 1'b0;
    scan_compare("after flush");

    // Directed shift of a known pattern, latches held
    pattern = 8'b1011_0010;
    for (int i = 0; i < REG_WIDTH; i++) begin
      @(negedge clk);
      scan_en = 1'b1;
      hold_update = 1'b0;
      reg_si = pattern[REG_WIDTH-1-i];
      @(posedge clk);
      scan_edge_model();
    end
    #1;
    check(reg_q == pattern, $sformatf("shift in: q %h, expected %h", reg_q, pattern));

    // Opaque while hold update is low
    held = model_l;
    for (int i = 0; i < 2 * REG_WIDTH; i++) begin
      @(negedge clk);
      reg_si = 1'($urandom);
      @(posedge clk);
      scan_edge_model();
      #1;
      check(reg_func == held, "hold latch changed while hold update low");
    end

    // Transparent while high, within the same cycle
    @(negedge clk);
    #1;
    hold_update = 1'b1;
    #1;
    check(reg_func == model_q, "hold latch not transparent");
    model_l = model_q;
    model_one_l = model_one_q;

    // Capture
    @(negedge clk);
    scan_en = 1'b0;
    reg_d   = 8'h5a;
    flat_d  = 5'h13;
    @(posedge clk);
    #1;
    check(reg_q == 8'h5a && reg_func == 8'h5a, "capture into scan reg");
    check(flat_q == 5'h13 && flat_func == 5'h13, "capture into flat reg");
    model_q = reg_d;
    model_l = reg_d;
    model_flat = flat_d;
    model_one_q = reg_d[0];
    model_one_l = reg_d[0];

    // Random cycles
    for (int n = 0; n < 2000; n++) begin
      scan_cycle(1'($urandom), 1'($urandom), 1'($urandom));
    end
  endtask

  // Gated clock made of whole pulses only
  time gate_rise_time;
  bit  gate_checking = 1'b0;
  int  gate_pulses = 0;
  int  gate_expected = 0;

  always @(posedge gclk) begin
    if (gate_checking) begin
      check(($time % time'(PERIOD)) == time'(HALF), "gated clock rose off a clock edge");
      gate_rise_time = $time;
      gate_pulses++;
    end
  end

  always @(negedge gclk) begin
    if (gate_checking) begin
      check(($time % time'(PERIOD)) == 0 && $time == gate_rise_time + time'(HALF),
            "gated clock pulse is not a whole pulse");
    end
  end

  task automatic test_clk_gate();
    logic expected;

    @(negedge clk);
    gate_en = 1'b0;
    gate_checking = 1'b1;
    for (int n = 0; n < 3000; n++) begin
      // Toggle the enable at a random point of the low or high phase, off the edges
      @(negedge clk);
      #(1 + ($urandom % (HALF - 1)));
      if ($urandom % 2 == 1) gate_en = ~gate_en;
      expected = gate_en;
      @(posedge clk);
      #(1 + ($urandom % (HALF - 1)));
      if ($urandom % 2 == 1) gate_en = ~gate_en;
      if (expected) gate_expected++;
      check(gclk == expected, $sformatf("gated clock %b in high phase, expected %b", gclk, expected
            ));
    end
    @(negedge clk);
    gate_checking = 1'b0;
    check(gate_pulses == gate_expected, $sformatf(
          "%0d gated pulses, expected %0d", gate_pulses, gate_expected));
  endtask

  // Distribution pipelines
  task automatic test_dist_pipe();
    logic [MAX_STAGES-1:0][1:0] model_out;

    for (int n = 0; n < 3000; n++) begin
      @(negedge clk);
      pipe_rst_n = (n < 3) ? 1'b0 : ($urandom % 25 != 0);
      pipe_d = 1'($urandom);
      @(posedge clk);
      #1;
      for (int s = 1; s <= MAX_STAGES; s++) begin
        for (int v = 0; v < 2; v++) begin
          model_out[s-1][v] = pipe_history(s, v);
        end
      end
      check(pipe_q == model_out, $sformatf("pipelines %h, expected %h", pipe_q, model_out));
    end
  endtask

  // Delay-line model of the pipelines
  logic pipe_d_hist  [$];
  logic pipe_rst_hist[$];

  always @(posedge clk) begin
    pipe_d_hist.push_front(pipe_d);
    pipe_rst_hist.push_front(pipe_rst_n);
    if (pipe_d_hist.size() > MAX_STAGES + 1) begin
      void'(pipe_d_hist.pop_back());
      void'(pipe_rst_hist.pop_back());
    end
  end

  function automatic logic pipe_history(int stages, int value);
    // Index 0 is the edge just taken. A reset within the last stages edges wins.
    for (int k = 0; k < stages; k++) begin
      if (!pipe_rst_hist[k]) return value[0];
      if (k == stages - 1) return pipe_d_hist[k];
    end
    return 1'bx;
  endfunction

  // Two-flop synchronizer
  task automatic test_sync2();
    logic [SYNC_WIDTH-1:0] first;
    logic [SYNC_WIDTH-1:0] second;
    logic [SYNC_WIDTH-1:0] expected;

    for (int n = 0; n < 2000; n++) begin
      @(negedge clk);
      sync_rst_n = (n < 2) ? 1'b0 : ($urandom % 30 != 0);
      sync_d = SYNC_WIDTH'($urandom);
      @(posedge clk);
      if (!sync_rst_n) begin
        first  = SYNC_RESET;
        second = SYNC_RESET;
      end else begin
        second = first;
        first  = sync_d;
      end
      expected = second;
      #1;
      check(sync_q == expected, $sformatf("sync2 %b, expected %b", sync_q, expected));
    end
  endtask

  // Reset synchronizer
  task automatic test_rst_sync();
    int high_edges;

    // Reset low from the first cycle
    check(rst_out_n == 1'b0, "reset output high while input low at start");
    repeat (3) after_edge();
    check(rst_out_n == 1'b0, "reset output high during reset");
    for (int n = 0; n < 200; n++) begin
      // Release in the low phase, count edges until the output rises
      @(negedge clk);
      #($urandom % HALF);
      block_rst_n = 1'b1;
      high_edges  = 0;
      for (int e = 0; e < 4; e++) begin
        @(posedge clk);
        high_edges++;
        #1;
        check(rst_out_n == (high_edges >= 2), $sformatf(
              "reset output %b after %0d edges with input high", rst_out_n, high_edges));
      end

      // Assert at a random point of the cycle, output follows before the next edge
      repeat ($urandom % 4) @(posedge clk);
      #(1 + $urandom % 8);
      block_rst_n = 1'b0;
      #1;
      check(rst_out_n == 1'b0, "reset output did not fall with the input");
      repeat (1 + $urandom % 3) after_edge();
      check(rst_out_n == 1'b0, "reset output high during reset");
    end
  endtask

  // RAM model
  logic [  RAM_WIDTH-1:0] ram_model          [  RAM_DEPTH];
  bit                     ram_known          [  RAM_DEPTH];
  logic [  RAM_WIDTH-1:0] ram_expected_a;
  logic [  RAM_WIDTH-1:0] ram_expected_b;
  bit                     ram_known_a = 1'b0;
  bit                     ram_known_b = 1'b0;
  logic [SMALL_WIDTH-1:0] big_model          [SMALL_DEPTH];
  bit                     big_known          [SMALL_DEPTH];
  logic [SMALL_WIDTH-1:0] big_expected_a;
  logic [SMALL_WIDTH-1:0] big_expected_b;
  bit                     big_known_a = 1'b0;
  bit                     big_known_b = 1'b0;

  task automatic test_ram();
    int collisions = 0;

    for (int n = 0; n < 4000; n++) begin
      @(negedge clk);
      ram_wr_en = 1'($urandom);
      ram_wr_addr = RAM_ADDR_W'($urandom % RAM_DEPTH);
      ram_wr_data = RAM_WIDTH'($urandom);
      ram_rd_en_a = 1'($urandom);
      ram_rd_en_b = 1'($urandom);
      ram_rd_addr_a = (n % 5 == 0) ? ram_wr_addr : RAM_ADDR_W'($urandom % RAM_DEPTH);
      ram_rd_addr_b = (n % 7 == 0) ? ram_wr_addr : RAM_ADDR_W'($urandom % RAM_DEPTH);
      big_wr_en = 1'($urandom);
      big_wr_addr = SMALL_ADDR_W'($urandom);
      big_wr_data = {$urandom, $urandom};
      big_rd_en_a = 1'($urandom);
      big_rd_en_b = 1'($urandom);
      big_rd_addr_a = (n % 3 == 0) ? big_wr_addr : SMALL_ADDR_W'($urandom);
      big_rd_addr_b = (n % 4 == 0) ? big_wr_addr : SMALL_ADDR_W'($urandom);
      if (ram_wr_en && ram_rd_en_a && ram_rd_addr_a == ram_wr_addr) collisions++;
      @(posedge clk);

      // Reads see the contents before this edge's write
      if (ram_rd_en_a) begin
        ram_expected_a = ram_model[ram_rd_addr_a];
        ram_known_a = ram_known[ram_rd_addr_a];
      end
      if (ram_rd_en_b) begin
        ram_expected_b = ram_model[ram_rd_addr_b];
        ram_known_b = ram_known[ram_rd_addr_b];
      end
      if (ram_wr_en) begin
        ram_model[ram_wr_addr] = ram_wr_data;
        ram_known[ram_wr_addr] = 1'b1;
      end
      if (big_rd_en_a) begin
        big_expected_a = big_model[big_rd_addr_a];
        big_known_a = big_known[big_rd_addr_a];
      end
      if (big_rd_en_b) begin
        big_expected_b = big_model[big_rd_addr_b];
        big_known_b = big_known[big_rd_addr_b];
      end
      if (big_wr_en) begin
        big_model[big_wr_addr] = big_wr_data;
        big_known[big_wr_addr] = 1'b1;
      end

      #1;
      if (ram_known_a) begin
        check(ram_rd_data_a == ram_expected_a, $sformatf(
              "ram port a %h, expected %h", ram_rd_data_a, ram_expected_a));
      end
      if (ram_known_b) begin
        check(ram_rd_data_b == ram_expected_b, $sformatf(
              "ram port b %h, expected %h", ram_rd_data_b, ram_expected_b));
      end
      if (big_known_a) begin
        check(big_rd_data_a == big_expected_a, $sformatf(
              "default ram port a %h, expected %h", big_rd_data_a, big_expected_a));
      end
      if (big_known_b) begin
        check(big_rd_data_b == big_expected_b, $sformatf(
              "default ram port b %h, expected %h", big_rd_data_b, big_expected_b));
      end
    end
    check(collisions > 100, "too few read and write collisions");
  endtask

  // Test sequence
  initial begin
    void'($urandom(32'd20261220));
    block_rst_n = 1'b0;
    sync_rst_n = 1'b0;
    pipe_rst_n = 1'b0;
    scan_en = 1'b1;
    hold_update = 1'b1;
    reg_si = 1'b0;
    reg_d = '0;
    flat_d = '0;
    gate_en = 1'b0;
    pipe_d = 1'b0;
    sync_d = '0;
    ram_wr_en = 1'b0;
    ram_rd_en_a = 1'b0;
    ram_rd_en_b = 1'b0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    ram_rd_addr_a = '0;
    ram_rd_addr_b = '0;
    big_wr_en = 1'b0;
    big_rd_en_a = 1'b0;
    big_rd_en_b = 1'b0;
    big_wr_addr = '0;
    big_wr_data = '0;
    big_rd_addr_a = '0;
    big_rd_addr_b = '0;
    for (int i = 0; i < RAM_DEPTH; i++) ram_known[i] = 1'b0;
    for (int i = 0; i < SMALL_DEPTH; i++) big_known[i] = 1'b0;
    #1;

    test_rst_sync();
    $display("reset synchronizer done, %0d errors", errors);

    test_scan_reg();
    $display("scan registers done, %0d errors", errors);

    test_clk_gate();
    $display("clock gate done, %0d errors", errors);

    test_dist_pipe();
    $display("distribution pipelines done, %0d errors", errors);

    test_sync2();
    $display("synchronizer done, %0d errors", errors);

    test_ram();
    $display("RAM done, %0d errors", errors);

    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(PERIOD * 200000);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
