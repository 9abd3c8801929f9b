// Pattern source unit test against a model of the generator and channel rules
module tb_prpg;
  import pl_lbist_pkg::*;
  import pl_lbist_tables_pkg::*;

  localparam int unsigned MAX_LOADS = 64;
  localparam int unsigned MAX_CYCLES = 200_000;

  // Per-cycle stimulus of one run
  typedef struct packed {
    logic                   run_start;
    logic                   seed_load;
    logic                   gen_fill;
    logic                   prologue_beat;
    logic                   strobe;
    logic                   strobe_last;
    logic                   window_last;
    logic [CHAIN_LEN_W-1:0] strobe_index;
    logic [6:0]             load;
    load_tag_t              tag;
  } cycle_t;

  logic                           clk = 1'b0;
  logic                           rst_n;
  run_cfg_t                       run_cfg;
  cycle_t                         drive;
  cycle_t                         bist_drive;
  logic        [NUM_CHANNELS-1:0] chan_in;

  logic                           chan_in_strobe;
  beat_kind_e                     chan_in_kind;
  logic                           mask_beat_valid;
  logic        [  CKPT_IDX_W-1:0] mask_beat_index;
  logic        [NUM_CHANNELS-1:0] mask_beat_data;
  logic        [  NUM_CHAINS-1:0] chain_si;

  logic                           bist_chan_in_strobe;
  beat_kind_e                     bist_chan_in_kind;
  logic                           bist_mask_beat_valid;
  logic        [  CKPT_IDX_W-1:0] bist_mask_beat_index;
  logic        [NUM_CHANNELS-1:0] bist_mask_beat_data;
  logic        [  NUM_CHAINS-1:0] bist_chain_si;

  cycle_t                         plan                 [MAX_CYCLES];
  int unsigned                    plan_length;
  int unsigned                    checks;
  int unsigned                    strobes_total;

  always #5 clk = ~clk;

  pl_lbist_prpg #(
      .DECOMP_EN(1'b1)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_active_run     (run_cfg),
      .i_run_start      (drive.run_start),
      .i_seed_load      (drive.seed_load),
      .i_gen_fill       (drive.gen_fill),
      .i_prologue_beat  (drive.prologue_beat),
      .i_strobe         (drive.strobe),
      .i_strobe_last    (drive.strobe_last),
      .i_strobe_index   (drive.strobe_index),
      .i_strobe_tag     (drive.tag),
      .i_window_last    (drive.window_last),
      .i_chan_in        (chan_in),
      .o_chan_in_strobe (chan_in_strobe),
      .o_chan_in_kind   (chan_in_kind),
      .o_mask_beat_valid(mask_beat_valid),
      .o_mask_beat_index(mask_beat_index),
      .o_mask_beat_data (mask_beat_data),
      .o_chain_si       (chain_si)
  );

  // Build without channels, driven as the sequencer would drive it there
  pl_lbist_prpg #(
      .DECOMP_EN(1'b0)
  ) u_dut_bist (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_active_run     (run_cfg),
      .i_run_start      (bist_drive.run_start),
      .i_seed_load      (bist_drive.seed_load),
      .i_gen_fill       (bist_drive.gen_fill),
      .i_prologue_beat  (bist_drive.prologue_beat),
      .i_strobe         (bist_drive.strobe),
      .i_strobe_last    (bist_drive.strobe_last),
      .i_strobe_index   (bist_drive.strobe_index),
      .i_strobe_tag     (bist_drive.tag),
      .i_window_last    (bist_drive.window_last),
      .i_chan_in        (chan_in),
      .o_chan_in_strobe (bist_chan_in_strobe),
      .o_chan_in_kind   (bist_chan_in_kind),
      .o_mask_beat_valid(bist_mask_beat_valid),
      .o_mask_beat_index(bist_mask_beat_index),
      .o_mask_beat_data (bist_mask_beat_data),
      .o_chain_si       (bist_chain_si)
  );

  always_comb begin
    bist_drive                = drive;
    bist_drive.prologue_beat  = 1'b0;
    bist_drive.tag.mask_beats = 1'b0;
    bist_drive.tag.seed_beats = 1'b0;
  end

  // Model of the generator: R(G)[i] = G[i-1] xor FB(G)[i]
  function automatic logic [PRPG_WIDTH-1:0] ring_step(input logic [PRPG_WIDTH-1:0] state);
    logic [PRPG_WIDTH-1:0] next;
    next = {state[PRPG_WIDTH-2:0], state[PRPG_WIDTH-1]};
    for (int k = 0; k < int'(RING_FB_NUM); k++) begin
      next[RING_FB_DST[k]] = next[RING_FB_DST[k]] ^ state[RING_FB_SRC[k]];
    end
    return next;
  endfunction

  function automatic logic [PRPG_WIDTH-1:0] inject(input logic [NUM_CHANNELS-1:0] beat);
    logic [PRPG_WIDTH-1:0] bits = '0;
    for (int i = 0; i < int'(NUM_CHANNELS); i++) bits[INJECT_POS[i]] = beat[i];
    return bits;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] slice(input logic [PRPG_WIDTH-1:0] state);
    logic [NUM_CHAINS-1:0] bits;
    for (int c = 0; c < int'(NUM_CHAINS); c++) begin
      bits[c] = 1'b0;
      for (int t = 0; t < 3; t++) bits[c] ^= state[PS_TAPS[c][t]];
    end
    return bits;
  endfunction

  function automatic void fail(input string what);
    $display("TEST FAILED: %s (time %0t)", what, $time);
    $fatal(1, what);
  endfunction

  // The tables must match the ring printed in the specification
  task automatic check_tables();
    int source[5] = '{13, 22, 38, 48, 55};
    int dest[5] = '{7, 15, 33, 41, 48};
    int unsigned terms[$];
    logic [PRPG_WIDTH-1:0] taps;
    for (int k = 0; k < 5; k++) begin
      if (int'(RING_FB_SRC[k]) != source[k] || int'(RING_FB_DST[k]) != dest[k]) fail("ring table");
    end
    for (int i = 0; i < int'(NUM_CHANNELS); i++) begin
      if (INJECT_POS[i] != 6'(8 * i + 4)) fail("injector table");
      for (int k = 0; k < 5; k++) if (RING_FB_DST[k] == INJECT_POS[i]) fail("injector on feedback");
    end
    for (int c = 0; c < int'(NUM_CHAINS); c++) begin
      taps = '0;
      for (int t = 0; t < 3; t++) taps[PS_TAPS[c][t]] = 1'b1;
      if ($countones(taps) != 3) fail("phase shifter taps not distinct");
    end
    checks++;
  endtask

  // Plan one run: prologue, loads with their tags, and the final unload
  task automatic plan_run(input bit topup, input bit ppm, input bit es, input int unsigned length,
                          input int unsigned divider, input int unsigned patterns,
                          input int unsigned min_gap, input int unsigned extra_first);
    int unsigned cycle;
    int unsigned loads;
    load_kind_e kinds[MAX_LOADS];
    cycle_t idle;

    idle  = '0;
    loads = 0;
    for (int n = 0; n < int'(patterns); n++) begin
      if (es) begin
        kinds[loads++] = LOAD_V1;
        kinds[loads++] = LOAD_V2;
      end else begin
        kinds[loads++] = LOAD_PATTERN;
      end
    end
    kinds[loads++] = LOAD_FINAL;

    for (int n = 0; n < 40 + int'(extra_first); n++) plan[n] = idle;
    plan[3].run_start = 1'b1;
    plan[3].seed_load = 1'b1;
    if (topup) begin
      for (int n = 4; n < 12; n++) plan[n].prologue_beat = 1'b1;
      plan[12].gen_fill = 1'b1;
      cycle = 16 + extra_first;
    end else begin
      plan[4].gen_fill = 1'b1;
      cycle = 8 + extra_first;
    end

    for (int p = 0; p < int'(loads); p++) begin
      load_tag_t tag;
      tag.kind = kinds[p];
      tag.compact = 1'($urandom);
      tag.close = 1'($urandom);
      tag.interval = 5'($urandom);
      tag.mask_beats = ppm && (kinds[p] == LOAD_PATTERN || kinds[p] == LOAD_V2);
      tag.seed_beats = topup && (kinds[p] != LOAD_FINAL);
      tag.seed_late = ppm;
      for (int k = 0; k < int'(length); k++) begin
        for (int n = 0; n < int'(divider); n++) plan[cycle+n] = idle;
        plan[cycle].strobe = 1'b1;
        plan[cycle].strobe_last = (k == int'(length) - 1);
        plan[cycle].strobe_index = CHAIN_LEN_W'(k);
        plan[cycle].load = 7'(p);
        plan[cycle].tag = tag;
        cycle += (k == int'(length) - 1) ? 1 : divider;
      end

      // Gap to the next load, at least two cycles after the last strobe
      begin
        int unsigned gap;
        gap = min_gap + ($urandom % 12);
        for (int n = 0; n < int'(gap) + 2; n++) plan[cycle+n] = idle;
        if (kinds[p] == LOAD_PATTERN || kinds[p] == LOAD_V2) begin
          plan[cycle+($urandom%(gap-1))].window_last = 1'b1;
        end
        cycle += gap - 1;
      end
    end
    for (int n = 0; n < 4; n++) plan[cycle+n] = idle;
    plan_length = cycle + 4;
    if (plan_length >= MAX_CYCLES) fail("plan too long");
  endtask

  // Execute a plan cycle by cycle with random channel data, checking against the model
  task automatic execute(input logic [PRPG_WIDTH-1:0] seed, input bit topup, input bit ppm,
                         input int unsigned reset_at);
    logic [PRPG_WIDTH-1:0] gen;
    logic [PRPG_WIDTH-1:0] bist_gen;
    logic [PRPG_WIDTH-1:0] gen_used;
    logic [PRPG_WIDTH-1:0] channel_seed[MAX_LOADS+1];
    logic [NUM_CHANNELS-1:0] beats[$];
    logic [NUM_CHANNELS-1:0] mask_expect_data[2];
    int unsigned mask_expect_index[2];
    bit mask_expect[2];
    int unsigned prologue_count;
    int unsigned strobe_count;
    int unsigned first_seed;
    logic [NUM_CHAINS-1:0] last_slice;
    bit holding;

    run_cfg = '0;
    run_cfg.seed = seed;
    run_cfg.topup_en = topup;
    run_cfg.chain_len = 9'($urandom);
    run_cfg.scanout_en = 1'($urandom);
    prologue_count = 0;
    strobe_count = 0;
    mask_expect = '{1'b0, 1'b0};
    holding = 1'b0;
    first_seed = ppm ? MASK_BEATS : 0;
    for (int p = 0; p <= int'(MAX_LOADS); p++) channel_seed[p] = '0;

    for (int n = 0; n < int'(plan_length); n++) begin
      cycle_t now;
      cycle_t previous;
      bit expect_strobe;
      beat_kind_e expect_kind;
      int unsigned beat_index;

      @(posedge clk);
      #1;
      now = plan[n];
      previous = (n == 0) ? '0 : plan[n-1];
      drive = now;
      chan_in = NUM_CHANNELS'($urandom);
      if (n == int'(reset_at)) begin
        rst_n = 1'b0;
        return;
      end
      #1;

      // Expected beat in this cycle: mask and seed beats with their strobe, data beats one cycle
      // after it
      expect_strobe = 1'b0;
      expect_kind = BEAT_NONE;
      beat_index = 0;
      if (previous.strobe) beats.push_back(topup ? chan_in : '0);
      if (topup && previous.strobe) begin
        expect_strobe = 1'b1;
        expect_kind   = BEAT_DATA;
      end else if (now.prologue_beat) begin
        expect_strobe = 1'b1;
        expect_kind = BEAT_SEED;
        beat_index = prologue_count++;
        channel_seed[0][8*beat_index+:8] = chan_in;
      end else if (now.strobe && now.tag.mask_beats &&
                   now.strobe_index < CHAIN_LEN_W'(MASK_BEATS)) begin
        expect_strobe = 1'b1;
        expect_kind = BEAT_MASK;
        beat_index = int'(now.strobe_index);
      end else if (now.strobe && now.tag.seed_beats &&
                   now.strobe_index >= CHAIN_LEN_W'(first_seed) &&
                   now.strobe_index < CHAIN_LEN_W'(first_seed + SEED_BEATS)) begin
        expect_strobe = 1'b1;
        expect_kind = BEAT_SEED;
        beat_index = int'(now.strobe_index) - first_seed;
        channel_seed[now.load+1][8*beat_index+:8] = chan_in;
      end
      if (chan_in_strobe !== expect_strobe || chan_in_kind !== expect_kind) begin
        fail($sformatf(
             "beat marker cycle %0d: got %0b/%0d, want %0b/%0d",
             n,
             chan_in_strobe,
             chan_in_kind,
             expect_strobe,
             expect_kind
             ));
      end
      if (bist_chan_in_strobe !== 1'b0 || bist_chan_in_kind !== BEAT_DATA ||
          bist_mask_beat_valid !== 1'b0) begin
        fail("channel outputs without DECOMP_EN");
      end

      // Mask beats reach the mask unit two cycles after the sample
      if (mask_beat_valid !== mask_expect[1] ||
          (mask_expect[1] && (mask_beat_index !== CKPT_IDX_W'(mask_expect_index[1]) ||
                              mask_beat_data !== mask_expect_data[1]))) begin
        fail($sformatf("mask beat cycle %0d", n));
      end
      mask_expect[1] = mask_expect[0];
      mask_expect_index[1] = mask_expect_index[0];
      mask_expect_data[1] = mask_expect_data[0];
      mask_expect[0] = (expect_kind == BEAT_MASK) && expect_strobe;
      mask_expect_index[0] = beat_index;
      mask_expect_data[0] = chan_in;
      checks++;

      // Last slice held through the capture window
      if (holding) begin
        if (chain_si !== last_slice) fail($sformatf("last slice not held in cycle %0d", n));
        checks++;
        if (now.window_last) holding = 1'b0;
      end

      // Stimulus of strobe j, and the generator one step ahead
      if (now.strobe) begin
        if (strobe_count == 0) begin
          gen = seed ^ (topup ? channel_seed[0] : '0);
          bist_gen = seed;
        end
        gen_used = gen;
        if (topup && now.strobe_index == 0 && now.load != 0)
          gen_used = gen ^ channel_seed[now.load];
        if (chain_si !== slice(gen_used)) begin
          fail($sformatf("slice %0d (load %0d, shift %0d)", strobe_count, now.load, now.strobe_index
               ));
        end
        if (bist_chain_si !== slice(bist_gen))
          fail($sformatf("slice %0d without DECOMP_EN", strobe_count));
        gen = ring_step(gen_used) ^ inject((beats.size() >= 2) ? beats[beats.size()-2] : '0);
        bist_gen = ring_step(bist_gen);
        if (u_dut.gen_r !== gen) fail($sformatf("generator state after strobe %0d", strobe_count));
        if (u_dut_bist.gen_r !== bist_gen) fail("generator state without DECOMP_EN");
        last_slice = slice(gen_used);
        holding = now.strobe_last && (now.tag.kind == LOAD_PATTERN || now.tag.kind == LOAD_V2);
        strobe_count++;
        checks += 2;
      end
    end
    strobes_total += strobe_count;
  endtask

  task automatic check_reset_values();
    @(posedge clk);
    #2;
    if (chain_si !== '0 || chan_in_strobe !== 1'b0 || chan_in_kind !== BEAT_DATA ||
        mask_beat_valid !== 1'b0) begin
      fail("outputs in reset");
    end
    checks++;
  endtask

  initial begin
    int unsigned seed_arg;
    if (!$value$plusargs("SEED=%d", seed_arg)) seed_arg = 1;
    void'($urandom(seed_arg));

    checks = 0;
    strobes_total = 0;
    drive = '0;
    chan_in = '0;
    run_cfg = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    check_reset_values();
    #1 rst_n = 1'b1;

    check_tables();

    // Pure BIST, about 10,000 strobes per seed
    for (int r = 0; r < 4; r++) begin
      plan_run(.topup(0), .ppm(0), .es(1'(r % 2)), .length(256), .divider(1 + (r % 3)),
               .patterns(38 / (1 + r % 2)), .min_gap(2), .extra_first(r));
      execute(.seed({$urandom, $urandom} | 64'h1), .topup(0), .ppm(0), .reset_at(MAX_CYCLES));
    end

    // Short loads, L = 1 included
    for (int r = 0; r < 20; r++) begin
      plan_run(.topup(0), .ppm(0), .es(1'($urandom)), .length(1 + $urandom % 12),
               .divider(1 + $urandom % 8), .patterns(1 + $urandom % 6), .min_gap(2),
               .extra_first($urandom % 8));
      execute(.seed({$urandom, $urandom}), .topup(0), .ppm(0), .reset_at(MAX_CYCLES));
    end

    // Top-up, with the last seed beat in the cycle of the last strobe
    for (int r = 0; r < 24; r++) begin
      bit ppm;
      int unsigned length;
      ppm = 1'(r % 2);
      length = (r < 8) ? (ppm ? 40 : 8) : (ppm ? 40 : 8) + $urandom % 60;
      plan_run(.topup(1), .ppm(ppm), .es(1'(r / 2 % 2)), .length(length),
               .divider(2 + $urandom % 7), .patterns(1 + $urandom % 5), .min_gap(2),
               .extra_first($urandom % 8));
      execute(.seed({$urandom, $urandom}), .topup(1), .ppm(ppm), .reset_at(MAX_CYCLES));
    end

    // Per-pattern masks without top-up
    for (int r = 0; r < 4; r++) begin
      plan_run(.topup(0), .ppm(1), .es(1'(r % 2)), .length(40 + $urandom % 30),
               .divider(2 + $urandom % 7), .patterns(2), .min_gap(2), .extra_first(0));
      execute(.seed({$urandom, $urandom}), .topup(0), .ppm(1), .reset_at(MAX_CYCLES));
    end

    // Reset in mid-run, then a clean run
    plan_run(.topup(1), .ppm(1), .es(0), .length(48), .divider(3), .patterns(3), .min_gap(2),
             .extra_first(0));
    execute(.seed(64'h0123_4567_89ab_cdef), .topup(1), .ppm(1), .reset_at(140));
    drive = '0;
    check_reset_values();
    check_reset_values();
    #1 rst_n = 1'b1;
    plan_run(.topup(1), .ppm(0), .es(0), .length(8), .divider(2), .patterns(3), .min_gap(2),
             .extra_first(0));
    execute(.seed(64'h1), .topup(1), .ppm(0), .reset_at(MAX_CYCLES));

    // Runs cut short by an abort, before a capture window and in mid-load, then a full run
    for (int r = 0; r < 6; r++) begin
      int unsigned cut;
      plan_run(.topup(1'(r % 2)), .ppm(1'(r / 2 % 2)), .es(0), .length(48), .divider(2),
               .patterns(3), .min_gap(4), .extra_first(0));
      cut = 0;
      for (int n = 0; n < int'(plan_length); n++) begin
        if (plan[n].strobe && plan[n].strobe_last && plan[n].load == 0) cut = n + 2;
      end
      if (r >= 3) cut += 40 + $urandom % 40;
      for (int n = int'(cut); n < int'(plan_length); n++) plan[n] = '0;
      plan_length = cut + 3;
      execute(.seed({$urandom, $urandom}), .topup(1'(r % 2)), .ppm(1'(r / 2 % 2)),
              .reset_at(MAX_CYCLES));
    end
    plan_run(.topup(1), .ppm(1), .es(1), .length(40), .divider(2), .patterns(2), .min_gap(2),
             .extra_first(0));
    execute(.seed({$urandom, $urandom}), .topup(1), .ppm(1), .reset_at(MAX_CYCLES));

    $display("prpg: %0d checks, %0d strobes", checks, strobes_total);
    if (strobes_total < 40_000) fail("too few strobes compared");
    $display("TEST PASSED");
    $finish;
  end

endmodule
