// Compactor unit test against a model of the compactor, MISR, interval and scan-out rules
module tb_compactor;
  import pl_lbist_pkg::*;
  import pl_lbist_tables_pkg::*;

  localparam int unsigned MAX_CYCLES = 40_000;
  localparam int unsigned SIG_DELAY = 3;
  localparam int unsigned SCANOUT_DELAY = 3;

  typedef struct packed {
    logic                  run_start;
    logic                  strobe;
    logic                  strobe_last;
    load_tag_t             tag;
    logic [NUM_CHAINS-1:0] chain_so;
    logic [NUM_CHAINS-1:0] chain_mask;
    logic [NUM_CHAINS-1:0] error;
  } cycle_t;

  typedef struct packed {
    logic                     valid;
    logic [COMPACT_WIDTH-1:0] outputs;
  } scanout_t;

  typedef struct packed {
    logic                  valid;
    logic [CKPT_IDX_W-1:0] index;
    logic [MISR_WIDTH-1:0] value;
  } signature_t;

  logic                           clk = 1'b0;
  logic                           rst_n;
  run_cfg_t                       run_cfg;
  cycle_t                         drive;
  logic        [  NUM_CHAINS-1:0] so_masked_flip;
  logic        [  NUM_CHAINS-1:0] so_error;

  // Outputs of the main instance, the instance whose masked chains differ, the instance with
  // planted errors, and the build without channels
  logic        [NUM_CHANNELS-1:0] chan_out        [             4];
  logic                           chan_out_valid  [             4];
  logic        [  MISR_WIDTH-1:0] misr            [             4];
  logic                           sig_valid       [             4];
  logic        [  CKPT_IDX_W-1:0] sig_index       [             4];
  logic        [  MISR_WIDTH-1:0] sig_value       [             4];
  logic        [  NUM_CHAINS-1:0] chain_so_in     [             4];

  cycle_t                         plan            [    MAX_CYCLES];
  int unsigned                    plan_length;
  scanout_t                       scanout_expect  [MAX_CYCLES + 8];
  signature_t                     sig_expect      [MAX_CYCLES + 8];
  int unsigned                    checks;
  int unsigned                    signatures_seen;
  int unsigned                    scanout_beats;
  int unsigned                    detections;

  always #5 clk = ~clk;

  assign so_masked_flip = drive.chain_so ^ (drive.chain_mask & drive.error);
  assign so_error = drive.chain_so ^ (~drive.chain_mask & drive.error);
  assign chain_so_in[0] = drive.chain_so;
  assign chain_so_in[1] = so_masked_flip;
  assign chain_so_in[2] = so_error;
  assign chain_so_in[3] = drive.chain_so;

  for (genvar u = 0; u < 4; u++) begin : g_dut
    pl_lbist_compactor #(
        .DECOMP_EN(u != 3)
    ) u_dut (
        .i_clk           (clk),
        .i_rst_n         (rst_n),
        .i_active_run    (run_cfg),
        .i_run_start     (drive.run_start),
        .i_chain_so      (chain_so_in[u]),
        .i_chain_mask    (drive.chain_mask),
        .i_strobe        (drive.strobe),
        .i_strobe_last   (drive.strobe_last),
        .i_strobe_tag    (drive.tag),
        .o_chan_out      (chan_out[u]),
        .o_chan_out_valid(chan_out_valid[u]),
        .o_misr          (misr[u]),
        .o_sig_valid     (sig_valid[u]),
        .o_sig_index     (sig_index[u]),
        .o_sig_value     (sig_value[u])
    );
  end

  function automatic void fail(input string what);
    $display("TEST FAILED: %s (time %0t)", what, $time);
    $fatal(1, what);
  endfunction

  // Model: output o is the XOR of the unmasked chains whose column has bit o set
  function automatic logic [COMPACT_WIDTH-1:0] compact(input logic [NUM_CHAINS-1:0] so,
                                                       input logic [NUM_CHAINS-1:0] mask);
    logic [COMPACT_WIDTH-1:0] outputs = '0;
    for (int c = 0; c < int'(NUM_CHAINS); c++) begin
      if (so[c] && !mask[c]) outputs ^= COMPACT_COLS[c];
    end
    return outputs;
  endfunction

  // Model: M' = R_M(M) xor spread(y)
  function automatic logic [MISR_WIDTH-1:0] misr_step(input logic [MISR_WIDTH-1:0] state,
                                                      input logic [COMPACT_WIDTH-1:0] outputs);
    logic [MISR_WIDTH-1:0] next;
    next[0] = state[MISR_WIDTH-1];
    for (int i = 1; i < int'(MISR_WIDTH); i++) begin
      next[i] = state[i-1] ^ (MISR_POLY[i] & state[MISR_WIDTH-1]);
    end
    for (int o = 0; o < int'(COMPACT_WIDTH); o++) next[4*o] ^= outputs[o];
    return next;
  endfunction

  // Columns: weight 3, all distinct, 48 chains per output, so any two columns differ
  task automatic check_columns();
    int unsigned load[COMPACT_WIDTH];
    for (int o = 0; o < int'(COMPACT_WIDTH); o++) load[o] = 0;
    for (int c = 0; c < int'(NUM_CHAINS); c++) begin
      if ($countones(COMPACT_COLS[c]) != 3) fail($sformatf("column %0d weight", c));
      for (int o = 0; o < int'(COMPACT_WIDTH); o++) load[o] += COMPACT_COLS[c][o];
      for (int d = 0; d < c; d++) begin
        if (COMPACT_COLS[c] == COMPACT_COLS[d]) fail($sformatf("columns %0d and %0d", d, c));
      end
    end
    for (int o = 0; o < int'(COMPACT_WIDTH); o++) begin
      if (load[o] != 48) fail($sformatf("output %0d has %0d chains", o, load[o]));
    end
    checks++;
  endtask

  function automatic logic [NUM_CHAINS-1:0] random_vector();
    logic [NUM_CHAINS-1:0] bits;
    for (int w = 0; w < int'(NUM_CHAINS) / 32; w++) bits[32*w+:32] = $urandom;
    return bits;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_mask(input int unsigned density);
    logic [NUM_CHAINS-1:0] bits = '0;
    case (density)
      0: bits = '0;
      1: for (int n = 0; n < 4; n++) bits[$urandom%NUM_CHAINS] = 1'b1;
      2: bits = random_vector() & random_vector();
      default: bits = random_vector();
    endcase
    return bits;
  endfunction

  // Errors on 1 to 3 unmasked chains, or none
  function automatic logic [NUM_CHAINS-1:0] random_error(input logic [NUM_CHAINS-1:0] mask,
                                                         input int unsigned count);
    logic [NUM_CHAINS-1:0] bits = '0;
    int unsigned placed = 0;
    while (placed < count) begin
      int unsigned c = $urandom % NUM_CHAINS;
      if (!mask[c] && !bits[c]) begin
        bits[c] = 1'b1;
        placed++;
      end
    end
    return bits;
  endfunction

  // One run: loads of L strobes at divider D, the first not compacted, random closes
  task automatic plan_run(input int unsigned loads, input int unsigned length,
                          input int unsigned divider, input int unsigned mask_density,
                          input int unsigned error_rate);
    int unsigned cycle = 0;
    int unsigned interval = 0;
    for (int n = 0; n < 8; n++) begin
      plan[n] = '0;
      plan[n].chain_so = random_vector();
      plan[n].chain_mask = random_mask(mask_density);
    end
    plan[1].run_start = 1'b1;
    cycle = 4;
    for (int p = 0; p < int'(loads); p++) begin
      load_tag_t tag;
      tag = '0;
      tag.kind = (p == int'(loads) - 1) ? LOAD_FINAL : LOAD_PATTERN;
      tag.compact = (p != 0) && ($urandom % 6 != 0);
      tag.close = tag.compact && ((p == int'(loads) - 1) || ($urandom % 2 == 0));
      tag.interval = 5'(interval);
      if (tag.close) interval++;
      for (int k = 0; k < int'(length); k++) begin
        int unsigned step = (k == int'(length) - 1) ? 2 + $urandom % 6 : divider;
        for (int n = 0; n < int'(step); n++) begin
          plan[cycle+n] = '0;
          plan[cycle+n].chain_so = random_vector();
          plan[cycle+n].chain_mask = random_mask(mask_density);
          plan[cycle+n].tag = tag;
        end
        plan[cycle].strobe = 1'b1;
        plan[cycle].strobe_last = (k == int'(length) - 1);
        if ($urandom % 100 < error_rate) begin
          plan[cycle].error = random_error(plan[cycle].chain_mask, 1 + $urandom % 3);
        end
        plan[cycle].error |= plan[cycle].chain_mask & random_vector();
        cycle += step;
      end
    end
    for (int n = 0; n < 8; n++) plan[cycle+n] = '0;
    plan_length = cycle + 8;
    if (plan_length >= MAX_CYCLES) fail("plan too long");
  endtask

  task automatic execute(input bit scanout, input int unsigned reset_at);
    logic [MISR_WIDTH-1:0] model_misr = '0;
    logic [MISR_WIDTH-1:0] live_misr = '0;
    logic [MISR_WIDTH-1:0] live_expect[MAX_CYCLES + 8];
    bit live_known[MAX_CYCLES + 8];

    run_cfg = '0;
    run_cfg.scanout_en = scanout;
    run_cfg.topup_en = 1'($urandom);
    for (int n = 0; n < int'(plan_length) + 8; n++) begin
      scanout_expect[n] = '0;
      sig_expect[n] = '0;
      live_known[n] = 1'b0;
    end

    // Predict every compacted strobe: the MISR after it, its signature and its two beats
    for (int n = 0; n < int'(plan_length); n++) begin
      cycle_t now = plan[n];
      if (now.run_start) begin
        model_misr = '0;
        live_known[n+1] = 1'b1;
        live_expect[n+1] = '0;
      end
      if (now.strobe && now.tag.compact) begin
        logic [COMPACT_WIDTH-1:0] outputs = compact(now.chain_so, now.chain_mask);
        model_misr = misr_step(model_misr, outputs);
        live_known[n+SIG_DELAY] = 1'b1;
        live_expect[n+SIG_DELAY] = model_misr;
        if (now.strobe_last && now.tag.close) begin
          sig_expect[n+SIG_DELAY] = '{1'b1, now.tag.interval, model_misr};
          model_misr = '0;
          live_known[n+SIG_DELAY+1] = 1'b1;
          live_expect[n+SIG_DELAY+1] = '0;
        end
        if (scanout) begin
          scanout_expect[n+SCANOUT_DELAY]   = '{1'b1, outputs};
          scanout_expect[n+SCANOUT_DELAY+1] = '{1'b1, outputs >> NUM_CHANNELS};
        end
      end
    end

    for (int n = 0; n < int'(plan_length); n++) begin
      @(posedge clk);
      #1;
      drive = plan[n];
      if (n == int'(reset_at)) begin
        rst_n = 1'b0;
        return;
      end
      #1;

      // Scan-out beats
      if (chan_out_valid[0] !== scanout_expect[n].valid ||
          chan_out[0] !== (scanout_expect[n].valid ? scanout_expect[n].outputs[7:0] : 8'h00)) begin
        fail($sformatf(
             "scan-out cycle %0d: got %0b/%02x, want %0b/%02x",
             n,
             chan_out_valid[0],
             chan_out[0],
             scanout_expect[n].valid,
             scanout_expect[n].outputs[7:0]
             ));
      end
      scanout_beats += scanout_expect[n].valid;

      // Interval signatures
      if (sig_valid[0] !== sig_expect[n].valid ||
          (sig_expect[n].valid && (sig_index[0] !== sig_expect[n].index ||
                                   sig_value[0] !== sig_expect[n].value))) begin
        fail($sformatf(
             "signature cycle %0d: got %0b/%0d/%016x, want %0b/%0d/%016x",
             n,
             sig_valid[0],
             sig_index[0],
             sig_value[0],
             sig_expect[n].valid,
             sig_expect[n].index,
             sig_expect[n].value
             ));
      end
      signatures_seen += sig_expect[n].valid;

      // Live MISR
      if (live_known[n]) live_misr = live_expect[n];
      if (n > 2 && misr[0] !== live_misr) fail($sformatf("live MISR cycle %0d", n));

      // Differences on masked chains never show
      if (chan_out[1] !== chan_out[0] || chan_out_valid[1] !== chan_out_valid[0] ||
          misr[1] !== misr[0] || sig_valid[1] !== sig_valid[0] || sig_value[1] !== sig_value[0]) begin
        fail($sformatf("masked chain reached the outputs in cycle %0d", n));
      end

      // Build without channels
      if (chan_out_valid[3] !== 1'b0 || chan_out[3] !== '0 || misr[3] !== misr[0] ||
          sig_valid[3] !== sig_valid[0] || sig_value[3] !== sig_value[0] ||
          sig_index[3] !== sig_index[0]) begin
        fail($sformatf("build without channels, cycle %0d", n));
      end
      checks++;
    end
  endtask

  // Detection through the ports: the faulty instance differs in the beat pair of the strobe
  task automatic detection(input int unsigned count, input int unsigned trials);
    for (int trial = 0; trial < int'(trials); trial++) begin
      logic [NUM_CHAINS-1:0] mask = random_mask($urandom % 4);
      logic [NUM_CHAINS-1:0] error;
      logic [COMPACT_WIDTH-1:0] good;
      logic [COMPACT_WIDTH-1:0] bad;
      logic [NUM_CHAINS-1:0] so;
      if ($countones(~mask) < count) mask = '0;
      error = random_error(mask, count);
      run_cfg.scanout_en = 1'b1;
      @(posedge clk);
      #1;
      drive = '0;
      so = random_vector();
      drive.chain_so = so;
      drive.chain_mask = mask;
      drive.error = error;
      drive.strobe = 1'b1;
      drive.strobe_last = 1'b1;
      drive.tag.compact = 1'b1;
      for (int n = 1; n <= 5; n++) begin
        @(posedge clk);
        #1;
        drive.strobe = 1'b0;
        drive.chain_so = random_vector();
        drive.error = random_vector();
        drive.chain_mask = '0;
        #1;
        if (n == 3) begin
          good[7:0] = chan_out[0];
          bad[7:0]  = chan_out[2];
          if (!chan_out_valid[0] || !chan_out_valid[2]) fail("detection beat 0");
        end
        if (n == 4) begin
          good[15:8] = chan_out[0];
          bad[15:8]  = chan_out[2];
          if (!chan_out_valid[0] || !chan_out_valid[2]) fail("detection beat 1");
        end
      end
      if (good == bad) fail($sformatf("%0d wrong chains not seen: %064x", count, error));
      if (good != compact(so, mask)) fail("detection reference beats");
      detections++;
    end
  endtask

  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("SEED=%d", seed_arg)) seed_arg = 1;
    void'($urandom(seed_arg));
    checks = 0;
    signatures_seen = 0;
    scanout_beats = 0;
    detections = 0;
    drive = '0;
    run_cfg = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    for (int u = 0; u < 4; u++) begin
      if (chan_out[u] !== '0 || chan_out_valid[u] !== 1'b0 || misr[u] !== '0 ||
          sig_valid[u] !== 1'b0 || sig_value[u] !== '0)
        fail("outputs in reset");
    end
    rst_n = 1'b1;
    check_columns();

    // Pure BIST and scan-out runs
    for (int r = 0; r < 30; r++) begin
      automatic bit scanout = 1'(r % 2);
      plan_run(.loads(2 + $urandom % 10), .length(1 + $urandom % 40),
               .divider((scanout ? 2 : 1) + $urandom % 7), .mask_density(r % 4), .error_rate(30));
      execute(.scanout(scanout), .reset_at(MAX_CYCLES));
    end

    // Long loads at D = 1 and D = 2
    plan_run(.loads(6), .length(256), .divider(1), .mask_density(2), .error_rate(10));
    execute(.scanout(0), .reset_at(MAX_CYCLES));
    plan_run(.loads(6), .length(256), .divider(2), .mask_density(1), .error_rate(10));
    execute(.scanout(1), .reset_at(MAX_CYCLES));

    // Reset in mid-run, then a clean run
    plan_run(.loads(4), .length(30), .divider(2), .mask_density(2), .error_rate(0));
    execute(.scanout(1), .reset_at(70));
    @(posedge clk);
    #2;
    if (chan_out_valid[0] !== 1'b0 || misr[0] !== '0 || sig_valid[0] !== 1'b0) begin
      fail("outputs after a reset in mid-run");
    end
    rst_n = 1'b1;
    plan_run(.loads(4), .length(30), .divider(2), .mask_density(2), .error_rate(0));
    execute(.scanout(1), .reset_at(MAX_CYCLES));

    // Wrong unmasked chains in one strobe
    detection(1, 300);
    detection(2, 300);
    detection(3, 300);

    $display("compactor: %0d checks, %0d signatures, %0d scan-out beats, %0d detections", checks,
             signatures_seen, scanout_beats, detections);
    if (signatures_seen == 0 || scanout_beats == 0) fail("nothing was compared");
    $display("TEST PASSED");
    $finish;
  end

endmodule
