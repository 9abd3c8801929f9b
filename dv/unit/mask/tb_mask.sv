// Mask unit test: static and per-pattern masks taken at the capture boundary, in every build
module tb_mask;
  import pl_lbist_pkg::*;

  localparam int unsigned BUILDS = 4;

  logic                           clk = 1'b0;
  logic                           rst_n;
  pat_cfg_t                       active_pat;
  logic                           run_start;
  logic                           cap_start;
  logic                           beat_valid;
  logic        [  CKPT_IDX_W-1:0] beat_index;
  logic        [NUM_CHANNELS-1:0] beat_data;
  logic        [  NUM_CHAINS-1:0] chain_mask   [BUILDS];

  // Model state per build: the beats written so far and the mask in force
  logic        [  NUM_CHAINS-1:0] model_buffer;
  logic        [  NUM_CHAINS-1:0] model_mask   [BUILDS];
  int unsigned                    checks;
  int unsigned                    boundaries;

  always #5 clk = ~clk;

  // Builds: both options, mask unit only, channels only, neither
  for (genvar b = 0; b < int'(BUILDS); b++) begin : g_dut
    pl_lbist_mask #(
        .MASK_EN  (b == 0 || b == 1),
        .DECOMP_EN(b == 0 || b == 2)
    ) u_dut (
        .i_clk            (clk),
        .i_rst_n          (rst_n),
        .i_active_pat     (active_pat),
        .i_run_start      (run_start),
        .i_cap_start      (cap_start),
        .i_mask_beat_valid(beat_valid && (b == 0)),
        .i_mask_beat_index(beat_index),
        .i_mask_beat_data (beat_data),
        .o_chain_mask     (chain_mask[b])
    );
  end

  function automatic void fail(input string what);
    $display("TEST FAILED: %s (time %0t)", what, $time);
    $fatal(1, what);
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_vector();
    logic [NUM_CHAINS-1:0] bits;
    for (int w = 0; w < int'(NUM_CHAINS) / 32; w++) bits[32*w+:32] = $urandom;
    return bits & random_sparse();
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_sparse();
    logic [NUM_CHAINS-1:0] bits;
    for (int w = 0; w < int'(NUM_CHAINS) / 32; w++) bits[32*w+:32] = $urandom | $urandom;
    return bits;
  endfunction

  task automatic step_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic check(input string where);
    for (int b = 0; b < int'(BUILDS); b++) begin
      if (chain_mask[b] !== model_mask[b]) begin
        fail($sformatf("%s build %0d: got %064x, want %064x", where, b, chain_mask[b], model_mask[b]
             ));
      end
    end
    checks++;
  endtask

  // One pattern: 32 mask beats in random order and gaps, then the capture boundary, at which an
  // APPLY may change the fields for the next cycle
  task automatic pattern(input bit ppm, input bit apply);
    int unsigned order[MASK_BEATS];
    logic [NUM_CHAINS-1:0] static_before;
    bit ppm_before;

    for (int b = 0; b < int'(MASK_BEATS); b++) order[b] = b;
    order.shuffle();
    for (int b = 0; b < int'(MASK_BEATS); b++) begin
      beat_valid = ppm;
      beat_index = CKPT_IDX_W'(order[b]);
      beat_data  = NUM_CHANNELS'($urandom);
      if (ppm) model_buffer[8*order[b]+:8] = beat_data;
      step_cycle();
      beat_valid = 1'b0;
      check("beat");
      repeat ($urandom % 3) begin
        step_cycle();
        check("gap");
      end
    end

    // Capture boundary
    cap_start = 1'b1;
    static_before = active_pat.static_mask;
    ppm_before = active_pat.ppm_en;
    step_cycle();
    cap_start = 1'b0;
    if (apply) begin
      active_pat.static_mask = random_vector();
      active_pat.ppm_en = 1'($urandom);
    end
    model_mask[0] = static_before | (ppm_before ? model_buffer : '0);
    model_mask[1] = static_before;
    model_mask[2] = '0;
    model_mask[3] = '0;
    check("boundary");
    boundaries++;
    repeat (2 + $urandom % 4) begin
      step_cycle();
      check("after boundary");
    end
  endtask

  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("SEED=%d", seed_arg)) seed_arg = 1;
    void'($urandom(seed_arg));
    checks = 0;
    boundaries = 0;
    active_pat = '0;
    run_start = 1'b0;
    cap_start = 1'b0;
    beat_valid = 1'b0;
    beat_index = '0;
    beat_data = '0;
    rst_n = 1'b0;
    repeat (3) step_cycle();
    for (int b = 0; b < int'(BUILDS); b++) model_mask[b] = '0;
    check("reset");
    rst_n = 1'b1;

    for (int run = 0; run < 12; run++) begin
      run_start = 1'b1;
      step_cycle();
      run_start = 1'b0;
      model_buffer = '0;
      for (int b = 0; b < int'(BUILDS); b++) model_mask[b] = '0;
      check("run start");
      active_pat.static_mask = random_vector();
      active_pat.ppm_en = 1'($urandom);
      repeat (2 + $urandom % 6) pattern(active_pat.ppm_en, 1'($urandom));
    end

    // Reset in mid-pattern
    beat_valid = 1'b1;
    beat_index = 5'd3;
    beat_data = 8'hff;
    rst_n = 1'b0;
    step_cycle();
    beat_valid = 1'b0;
    for (int b = 0; b < int'(BUILDS); b++) model_mask[b] = '0;
    check("reset in mid-pattern");
    rst_n = 1'b1;
    model_buffer = '0;
    active_pat.ppm_en = 1'b1;
    active_pat.static_mask = '0;
    cap_start = 1'b1;
    step_cycle();
    cap_start = 1'b0;
    check("boundary after reset");

    $display("mask: %0d checks, %0d boundaries", checks, boundaries);
    if (boundaries == 0) fail("no capture boundary was checked");
    $display("TEST PASSED");
    $finish;
  end

endmodule
