// LBIST top-level testbench
module tb_top
  import pl_lbist_pkg::*;
  import pl_tb_model_pkg::*;
  import pl_tb_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter bit DECOMP_EN = 1'b1,
    parameter bit MASK_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
);

  // 320 MHz and 40 MHz, in ps; the TCK phase drifts against i_clk
  localparam int unsigned CLK_HALF = CLK_PERIOD / 2;
  localparam int unsigned TCK_HALF = 12507;

  // The TDR tests can stop i_clk low to hold a request in flight
  logic clk = 1'b0;
  always #(CLK_HALF) if (!probe.clk_stop || clk) clk = !clk;

  pl_tb_apb_if apb (.clk(clk));
  pl_tb_tdr_if tdr ();
  pl_tb_chan_if chan (.clk(clk));
  pl_tb_probe_if probe (.clk(clk));

  initial tdr.tck = 1'b0;
  always #(TCK_HALF) tdr.tck = !tdr.tck;

  initial probe.clk_stop = 1'b0;
  initial probe.cycle = 0;
  always @(posedge clk) probe.cycle <= probe.cycle + 1;

  // Unsynchronized input of the demonstrator, toggling at random times
  initial probe.async_in = 1'b0;
  always begin
    #($urandom_range(4 * CLK_HALF, 100));
    probe.async_in = 1'($urandom);
  end

  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;
  logic [NUM_CHAINS-1:0] model_so;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] hold_update;
  logic [NUM_DOMAINS-1:0] clk_gate_en;
  logic [15:0] demo_so;
  beat_kind_e chan_in_kind;

  pl_lbist_top #(
      .HOLD_LATCH_EN(HOLD_LATCH_EN),
      .DECOMP_EN(DECOMP_EN),
      .MASK_EN(MASK_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_dut (
      .i_clk(clk),
      .i_rst_n(probe.rst_n),
      .i_psel(apb.psel),
      .i_penable(apb.penable),
      .i_pwrite(apb.pwrite),
      .i_paddr(apb.paddr),
      .i_pwdata(apb.pwdata),
      .i_pstrb(apb.pstrb),
      .i_pprot(apb.pprot),
      .o_pready(apb.pready),
      .o_prdata(apb.prdata),
      .o_pslverr(apb.pslverr),
      .i_tck(tdr.tck),
      .i_trst_n(tdr.trst_n),
      .i_tdr_select(tdr.select),
      .i_tdr_capture(tdr.capture),
      .i_tdr_shift(tdr.shift),
      .i_tdr_update(tdr.update),
      .i_tdi(tdr.tdi),
      .o_tdo(tdr.tdo),
      .i_chan_in(chan.chan_in),
      .o_chan_in_strobe(chan.in_strobe),
      .o_chan_in_kind(chan_in_kind),
      .o_chan_out(chan.chan_out),
      .o_chan_out_valid(chan.out_valid),
      .o_chain_si(chain_si),
      .i_chain_so(chain_so),
      .o_scan_en(scan_en),
      .o_hold_update(hold_update),
      .o_clk_gate_en(clk_gate_en),
      .o_done(probe.done),
      .o_pass(probe.pass),
      .o_fail(probe.fail),
      .o_irq(probe.irq),
      .o_sig_valid(probe.sig_valid),
      .o_sig_index(probe.sig_index),
      .o_sig_value(probe.sig_value)
  );

  assign chan.in_kind = chan_in_kind;

  // Demonstrator on chains 0 to 15; its functional reset is the block reset
  pl_demo_partition #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_demo (
      .i_clk(clk),
      .i_rst_n(probe.rst_n),
      .i_clk_gate_en(clk_gate_en),
      .i_scan_en(scan_en),
      .i_hold_update(hold_update),
      .i_chain_si(chain_si[15:0]),
      .o_chain_so(demo_so),
      .i_async_in(probe.async_in),
      .o_se_cell(probe.demo_se_cell),
      .o_hu_cell(probe.demo_hu_cell),
      .o_dram_cmd()
  );

  pl_tb_model_chains #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_model_chains (
      .i_clk(clk),
      .i_rst_n(probe.rst_n),
      .i_clk_gate_en(clk_gate_en),
      .i_scan_en(scan_en),
      .i_hold_update(hold_update),
      .i_chain_si(chain_si),
      .o_chain_so(model_so),
      .o_se_cell(probe.se_cell),
      .o_hu_cell(probe.hu_cell),
      .i_flip_armed(probe.flip_armed),
      .i_flip_chain(probe.flip_chain),
      .i_flip_cell(probe.flip_cell),
      .i_flip_pulse(probe.flip_pulse),
      .o_flip_done(probe.flip_done)
  );

  assign chain_so = {model_so[NUM_CHAINS-1:16], demo_so};
  assign probe.chain_si = chain_si;
  assign probe.chain_so = chain_so;
  assign probe.gate_en = clk_gate_en;
  assign probe.scan_en = scan_en;
  assign probe.hold_update = hold_update;

  pl_tb_cell_checkers #(
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_checkers (
      .i_clk(clk),
      .i_rst_n(probe.rst_n),
      .i_gate_en(clk_gate_en),
      .i_scan_en(scan_en),
      .i_hold_update(hold_update),
      .i_se_cell(probe.se_cell),
      .i_hu_cell(probe.hu_cell),
      .i_demo_se_cell(probe.demo_se_cell),
      .i_demo_hu_cell(probe.demo_hu_cell),
      .i_tm_functional(probe.tm_functional),
      .i_tm_on(probe.tm_on),
      .i_abort_seen(probe.abort_seen),
      .i_mode(probe.mode),
      .i_spacing_m1(probe.spacing_m1),
      .i_se_settle(probe.se_settle),
      .i_hu_settle(probe.hu_settle)
  );

  // Watchdog
  always @(posedge clk) begin
    if (probe.deadline != 0 && probe.cycle > probe.deadline) begin
      $display("ERROR watchdog: cycle %0d passed the deadline", probe.cycle);
      $display("TEST FAILED");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    string test_name = "loc_smoke";
    int unsigned seed = 1;
    pl_tb_env env;
    pl_tb_tests tests;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));

    // Idle inputs and reset from the first edge
    probe.rst_n = 1'b0;
    probe.tm_functional = 1'b1;
    probe.tm_on = 1'b0;
    probe.abort_seen = 1'b1;
    probe.mode = MODE_LOC;
    probe.spacing_m1 = '0;
    probe.se_settle = '0;
    probe.hu_settle = '0;
    probe.flip_armed = 1'b0;
    probe.flip_chain = '0;
    probe.flip_cell = '0;
    probe.flip_pulse = 0;
    probe.deadline = 4000;
    chan.chan_in = '0;

    env = new(probe, apb, chan, tdr, HOLD_LATCH_EN, DECOMP_EN, MASK_EN, SE_PIPE_STAGES,
              HU_PIPE_STAGES);
    env.demo_masked = $test$plusargs("DEMO_MASKED") && MASK_EN;
    env.apb.idle_bus();
    env.tap.idle();
    fork
      env.tap.run();
      env.tap.tap_reset();
      env.monitor.run();
      env.chan.run();
      env.watch_gates();
    join_none

    $display("test %s seed %0d build %0d%0d%0d pipes %0d/%0d", test_name, seed, HOLD_LATCH_EN,
             DECOMP_EN, MASK_EN, SE_PIPE_STAGES, HU_PIPE_STAGES);
    env.reset(4);
    tests = new(env, test_name);
    tests.run_test();
    env.scoreboard.summary();
    pl_tb_report::finish(test_name);
  end

endmodule
