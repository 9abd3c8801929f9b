// Top-level tests, selected by +TEST

class pl_tb_tests;

  pl_tb_env env;
  string name;

  function new(pl_tb_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  function bit mode_built(launch_mode_e mode);
    case (mode)
      MODE_ES: return env.hold_latch_en;
      default: return 1'b1;
    endcase
  endfunction

  function bit [2:0] built_modes();
    return {mode_built(MODE_ES), mode_built(MODE_LOS), 1'b1};
  endfunction

  task automatic enter_test_mode();
    if (!env.test_mode) env.set_test_mode(1'b1);
  endtask

  // Staged writes, checkpoints from the model when compare is on, then the checked run
  task automatic checked_run(pl_tb_cfg cfg, output pl_tb_model model, input int skip_sig = -1);
    bit [63:0] values[$];
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    if (cfg.compare) begin
      env.expected_sigs(cfg);
      env.write_checkpoints(env.sig_values);
    end
    enter_test_mode();
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    env.run(model, cfg, .skip_sig(skip_sig));
  endtask

  task automatic run_test();
    case (name)
      "loc_smoke": loc_smoke();
      "loc_random": loc_random();
      "mode_random": mode_random();
      "rand_init": rand_init();
      "accept_all": accept_all();
      "errors": errors();
      "busy_requests": busy_requests();
      "errors_meet": errors_meet();
      "reset_traffic": reset_traffic();
      "r1_interval": r1_interval();
      "r1_apply_x": r1_apply_x();
      "r9_loc": r9(MODE_LOC);
      "r9_los": r9(MODE_LOS);
      "r9_es": r9(MODE_ES);
      "x_unmasked": x_unmasked();
      "mask_none": mask_none();
      "abort": abort();
      "checker_selftest": checker_selftest();
      default: begin
        // Each group runs a name it knows and leaves known low otherwise
        bit known;
        run_corner_test(name, known);
        if (!known) run_channel_test(name, known);
        if (!known) run_tdr_test(name, known);
        if (!known) run_irq_test(name, known);
        if (!known) run_tm_test(name, known);
        if (!known) pl_tb_report::error({"unknown test ", name});
      end
    endcase
  endtask

  `include "pl_tb_tests_corner.svh"
  `include "pl_tb_tests_channel.svh"
  `include "pl_tb_tests_tdr.svh"
  `include "pl_tb_tests_errors.svh"
  `include "pl_tb_tests_irq.svh"
  `include "pl_tb_tests_tm.svh"

  task automatic loc_smoke();
    pl_tb_cfg   cfg = env.new_cfg();
    pl_tb_model model;
    cfg.max_extra_masks = 0;
    env.randomize_valid(cfg);
    cfg.mode = MODE_LOC;
    cfg.divider = 2;
    cfg.domain_en = env.mask_en ? 4'hf : 4'h7;
    foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 0;
    cfg.stagger = 0;
    cfg.se_settle = 0;
    cfg.hu_settle = 0;
    cfg.chain_len = 256;
    cfg.pattern_count = 3;
    cfg.interval_len = 2;
    cfg.compare = 1;
    cfg.post_randomize();
    checked_run(cfg, model);
    pl_tb_report::check(model.pass_end && !model.fail_end && model.done_end, $sformatf(
                        "the smoke run should pass its own checkpoints: done %0d pass %0d fail %0d result %h",
                        model.done_end,
                        model.pass_end,
                        model.fail_end,
                        model.result_end
                        ));
    env.set_test_mode(1'b0);
  endtask

  task automatic loc_random();
    int unsigned runs = 2;
    void'($value$plusargs("RUNS=%d", runs));
    for (int i = 0; i < runs; i++) begin
      pl_tb_cfg   cfg = env.new_cfg();
      pl_tb_model model;
      cfg.max_patterns = 4;
      env.randomize_valid(cfg);
      checked_run(cfg, model);
      if ($urandom_range(2, 0) == 0) env.set_test_mode(1'b0);
    end
  endtask

  // Random configurations over every launch mode the build has
  task automatic mode_random();
    int unsigned runs = 3;
    void'($value$plusargs("RUNS=%d", runs));
    for (int i = 0; i < runs; i++) begin
      pl_tb_cfg   cfg = env.new_cfg();
      pl_tb_model model;
      cfg.allowed_modes = built_modes();
      cfg.max_patterns  = 4;
      env.randomize_valid(cfg);
      checked_run(cfg, model);
    end
  endtask

  // First run straight after power-on, in any mode the build has
  task automatic rand_init();
    pl_tb_cfg   cfg = env.new_cfg();
    pl_tb_model model;
    cfg.allowed_modes = built_modes();
    cfg.max_patterns  = 3;
    env.randomize_valid(cfg);
    checked_run(cfg, model);
  endtask

  // One short run per launch mode and per option, accepted where the build has its unit and
  // refused with the build-option code where it does not
  task automatic accept_all();
    launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
    string features[3] = '{"top-up", "per-pattern masks", "channel scan-out"};
    int unsigned accepted = 0;
    int unsigned refused = 0;

    // Launch modes
    foreach (modes[i]) begin
      pl_tb_cfg   cfg = env.new_cfg();
      pl_tb_model model;
      err_code_e  expected = ERR_NONE;
      if (modes[i] == MODE_ES && !env.hold_latch_en) expected = ERR_NO_HOLD_LATCH;
      cfg.allowed_modes = 3'b001 << modes[i];
      cfg.max_patterns  = 2;
      env.randomize_valid(cfg, 1'b1);
      cfg.compare = expected == ERR_NONE;
      accept_check_code(modes[i].name(), cfg, expected);
      checked_run(cfg, model);
      accept_check_outcome(modes[i].name(), model, expected, accepted, refused);
    end

    // Staggered capture over two or more domains
    begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_model model;
      bit found = 1'b0;
      cfg.allowed_modes = built_modes();
      cfg.max_patterns  = 2;
      for (int tries = 0; tries < 200 && !found; tries++) begin
        env.randomize_valid(cfg);
        found = cfg.stagger && $countones(cfg.domain_en) >= 2;
      end
      if (!found) begin
        pl_tb_report::error("no staggered configuration with two domains in 200 draws");
      end else begin
        cfg.compare = 1'b1;
        accept_check_code("stagger", cfg, ERR_NONE);
        checked_run(cfg, model);
        accept_check_outcome("stagger", model, ERR_NONE, accepted, refused);
      end
    end

    // Channel features, one at a time
    foreach (features[i]) begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_chan_script script = new(env.chan_source);
      pl_tb_model model;
      longint unsigned start;
      err_code_e expected = ERR_NONE;
      if (!env.decomp_en) expected = ERR_NO_DECOMP;
      else if (i == 1 && !env.mask_en) expected = ERR_NO_MASK;
      cfg.allowed_modes = built_modes();
      cfg.min_patterns  = 1;
      cfg.max_patterns  = 2;
      draw_channel_cfg(cfg, i == 0, i == 1, i == 2);
      cfg.compare = expected == ERR_NONE;
      accept_check_code(features[i], cfg, expected);
      prepare(cfg);
      start = env.probe.cycle + 120;
      channel_run(cfg, script, start, model);
      accept_check_outcome(features[i], model, expected, accepted, refused);
      if (i == 2 && model.start_error == ERR_NONE) begin
        int unsigned beats = chan_out_beats(start + 1, model.end_cycle + 8);
        pl_tb_report::check(
            beats == 2 * compacted_strobes(model), $sformatf(
            "%0d channel scan-out beats, %0d compacted strobes", beats, compacted_strobes(model)));
      end
    end

    // Static masks on model chains, ignored and read as 0 without a mask unit
    begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_model model;
      bit [NUM_CHAINS-1:0] written;
      bit [31:0] word;
      cfg.allowed_modes = built_modes();
      cfg.max_patterns  = 2;
      env.randomize_valid(cfg);
      written = cfg.static_mask;
      for (int c = 16; c < NUM_CHAINS; c += 5) written[c] = 1'b1;
      cfg.static_mask = written;
      cfg.compare = 1'b1;
      accept_check_code("static masks", cfg, ERR_NONE);
      checked_run(cfg, model);
      accept_check_outcome("static masks", model, ERR_NONE, accepted, refused);
      for (int w = 0; w < STATIC_MASK_WORDS; w++) begin
        bit [31:0] want = env.mask_en ? written[32*w+:32] : 32'h0;
        env.apb.read_ok(REG_STATIC_MASK0 + 12'(4 * w), word);
        pl_tb_report::check(word == want, $sformatf(
                            "STATIC_MASK%0d expected %h seen %h", w, want, word));
      end
    end

    pl_tb_report::info($sformatf("%0d runs accepted, %0d refused by the build", accepted, refused));
    pl_tb_report::check(accepted + refused == 8, $sformatf("%0d of 8 cases ran", accepted + refused
                        ));
    env.set_test_mode(1'b0);
  endtask

  // The build decides the code, and the model's check must agree before the run
  function void accept_check_code(string what, pl_tb_cfg cfg, err_code_e expected);
    err_code_e code = env.check_cfg(cfg);
    pl_tb_report::check(
        code == expected, $sformatf(
        "%s: the model's check gives %h, the build calls for %h", what, code, expected));
  endfunction

  function void accept_check_outcome(string what, pl_tb_model model, err_code_e expected,
                                     inout int unsigned accepted, inout int unsigned refused);
    pl_tb_report::check(
        model.start_error == expected, $sformatf(
        "%s: START gave code %h, the build calls for %h", what, model.start_error, expected));
    if (expected != ERR_NONE) begin
      refused++;
      return;
    end
    accepted++;
    pl_tb_report::check(model.done_end && model.pass_end && !model.fail_end, $sformatf(
                        "%s: done %0d pass %0d fail %0d after an accepted run",
                        what,
                        model.done_end,
                        model.pass_end,
                        model.fail_end
                        ));
  endfunction

  // Refused STARTs, one field wrong at a time
  task automatic errors();
    typedef struct {
      string     what;
      err_code_e code;
    } case_t;
    case_t cases[$];
    cases = '{
        '{"no test mode", ERR_START_NO_TM},
        '{"launch mode 3", ERR_MODE_INVALID},
        '{"divider 0", ERR_DIVIDER},
        '{"divider 9", ERR_DIVIDER},
        '{"chain length 0", ERR_CHAIN_LEN},
        '{"chain length 257", ERR_CHAIN_LEN},
        '{"chain length 4", ERR_CHAIN_LEN},
        '{"pattern count 0", ERR_PATTERN_COUNT},
        '{"interval length 0", ERR_INTERVAL_LEN},
        '{"33 intervals", ERR_INTERVAL_COUNT},
        '{"no domain", ERR_DOMAIN_EMPTY},
        '{"overhead 14", ERR_OVERHEAD},
        '{"LOS chain length 1", ERR_CHAIN_LEN},
        '{"LOS SE_SETTLE equal to a spacing", ERR_SE_SETTLE},
        '{"ES HU_SETTLE equal to a spacing", ERR_HU_SETTLE},
        '{"top-up at divider 1", ERR_CHAN_DIVIDER},
        '{"per-pattern masks at L 39", ERR_LEN_CHANNEL},
        '{"ES without hold latches", ERR_NO_HOLD_LATCH},
        '{"per-pattern masks without a mask unit", ERR_NO_MASK},
        '{"top-up without channels", ERR_NO_DECOMP}
    };

    foreach (cases[i]) begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_model model;
      bit [31:0] mode_extra = 0;
      err_code_e expected = cases[i].code;
      cfg.max_extra_masks = 0;
      env.randomize_valid(cfg);
      cfg.mode = MODE_LOC;
      cfg.divider = 2;
      cfg.domain_en = 4'h7;
      foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 1;
      cfg.stagger = 0;
      cfg.se_settle = 0;
      cfg.hu_settle = 0;
      cfg.chain_len = 256;
      cfg.pattern_count = 2;
      cfg.interval_len = 1;
      cfg.compare = 0;
      cfg.post_randomize();

      case (cases[i].what)
        "launch mode 3": cfg.mode = 3;
        "divider 0": cfg.divider = 0;
        "divider 9": cfg.divider = 9;
        "chain length 0": cfg.chain_len = 0;
        "chain length 257": cfg.chain_len = 257;
        "chain length 4": cfg.chain_len = 4;
        "pattern count 0": cfg.pattern_count = 0;
        "interval length 0": cfg.interval_len = 0;
        "33 intervals": cfg.pattern_count = 33;
        "no domain": cfg.domain_en = 0;
        "overhead 14": begin
          cfg.divider   = 1;
          cfg.domain_en = 4'hf;
          foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 0;
          cfg.stagger   = 1;
          cfg.se_settle = 3;
        end
        "LOS chain length 1": begin
          cfg.mode = MODE_LOS;
          cfg.chain_len = 1;
        end
        "LOS SE_SETTLE equal to a spacing": begin
          cfg.mode = MODE_LOS;
          cfg.se_settle = 2;
        end
        "ES HU_SETTLE equal to a spacing": begin
          cfg.mode = MODE_ES;
          cfg.hu_settle = 2;
        end
        "top-up at divider 1": begin
          cfg.divider = 1;
          mode_extra  = 32'h1 << TOPUP_BIT;
        end
        "per-pattern masks at L 39": begin
          cfg.chain_len = 39;
          mode_extra = 32'h1 << PPM_BIT;
        end
        "ES without hold latches": begin
          if (env.hold_latch_en) continue;
          cfg.mode = MODE_ES;
        end
        "per-pattern masks without a mask unit": begin
          if (env.mask_en || !env.decomp_en) continue;
          mode_extra = 32'h1 << PPM_BIT;
        end
        "top-up without channels": begin
          if (env.decomp_en) continue;
          mode_extra = 32'h1 << TOPUP_BIT;
        end
        default: ;
      endcase

      // A build option the case needs and the build lacks is refused first
      if (expected != ERR_START_NO_TM && expected != ERR_MODE_INVALID &&
          expected != ERR_NO_HOLD_LATCH && expected != ERR_NO_DECOMP && expected != ERR_NO_MASK) begin
        if (cfg.mode == MODE_ES && !env.hold_latch_en) expected = ERR_NO_HOLD_LATCH;
        if (mode_extra != 0 && !env.decomp_en) expected = ERR_NO_DECOMP;
        if (mode_extra[PPM_BIT] && !env.mask_en && env.decomp_en) expected = ERR_NO_MASK;
      end

      pl_tb_report::info($sformatf("refused START: %s, expecting code %h", cases[i].what, expected
                         ));
      env.write_config(cfg);
      if (mode_extra != 0) env.apb.write_ok(REG_CFG_MODE, cfg.mode_word() | mode_extra);
      env.clear_irqs();
      if (expected == ERR_START_NO_TM) begin
        if (env.test_mode) env.set_test_mode(1'b0);
      end else begin
        enter_test_mode();
      end
      model = env.new_model(cfg);
      model.cfg_mode = cfg.mode_word() | mode_extra;
      model.start_cycle = env.probe.cycle + 40;
      env.run(model, cfg);
      pl_tb_report::check(model.start_error == expected, $sformatf(
                          "%s: the model gives code %h, the specification %h",
                          cases[i].what,
                          model.start_error,
                          expected
                          ));
    end

    // ABORT in the same write as START wins, and an idle ABORT does nothing
    begin
      bit [31:0] word;
      bit [31:0] error_before;
      bit slverr;
      longint unsigned a;
      enter_test_mode();
      env.apb.read_ok(REG_ERROR, error_before);
      env.apb.write(REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_ABORT), slverr, a);
      env.apb.read(REG_STATUS, word, slverr, a, a + 3);
      pl_tb_report::check(!word[STAT_CHECKING] && !word[STAT_BUSY] && !word[STAT_ABORTED],
                          $sformatf("STATUS %h after START with ABORT", word));
      env.apb.read(REG_STATUS, word, slverr, a, a + 6);
      pl_tb_report::check(!word[STAT_BUSY] && !word[STAT_ABORTED], $sformatf(
                          "STATUS %h after START with ABORT", word));
      env.apb.read_ok(REG_ERROR, word);
      pl_tb_report::check(word == error_before, $sformatf(
                          "ERROR %h after START with ABORT, was %h", word, error_before));
    end

    // The accepted neighbour of the overhead case runs
    begin
      pl_tb_cfg   cfg = env.new_cfg();
      pl_tb_model model;
      cfg.max_extra_masks = 0;
      env.randomize_valid(cfg);
      cfg.mode = MODE_LOC;
      cfg.divider = 1;
      cfg.domain_en = env.mask_en ? 4'hf : 4'h7;
      foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 0;
      cfg.stagger = 1;
      cfg.se_settle = 2;
      cfg.hu_settle = 0;
      cfg.chain_len = 256;
      cfg.pattern_count = 2;
      cfg.interval_len = 1;
      cfg.compare = 0;
      cfg.post_randomize();
      checked_run(cfg, model);
      pl_tb_report::check(model.start_error == ERR_NONE, "overhead 12 at D 1 must be accepted");
    end
  endtask

  // START while busy, a locked staged write and two APPLYs in a row
  task automatic busy_requests();
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_model model;
    longint unsigned starts[$];
    bit [31:0] word;
    bit slverr;
    longint unsigned access;

    cfg.max_patterns = 3;
    cfg.min_patterns = 3;
    env.randomize_valid(cfg);
    cfg.compare = 0;
    env.write_config(cfg);
    env.clear_irqs();
    enter_test_mode();
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    starts.push_back(model.start_cycle + 40);

    // The locked write falls in run cycle 2
    fork
      begin
        env.wait_until(model.start_cycle + 1);
        env.apb.write(REG_CFG_CHAIN, 32'd17, slverr, access, model.start_cycle + 3);
        pl_tb_report::check(
            slverr, $sformatf(
            "staged write in run cycle %0d without PSLVERR", access - model.start_cycle - 1));
      end
    join_none
    model.add_staged_write(model.start_cycle + 3);
    env.run(model, cfg, .busy_starts(starts), .mid_run_reads(1'b0));
    env.apb.read_ok(REG_ERROR, word);
    pl_tb_report::check(word == ERR_START_BUSY, $sformatf("ERROR %h after START while busy", word));
    env.apb.read_ok(REG_CFG_CHAIN, word);
    pl_tb_report::check(word == 32'(cfg.chain_len), $sformatf(
                        "CFG_CHAIN %0d after a locked write, expected %0d", word, cfg.chain_len));

    // A second APPLY while the first is pending
    begin
      pl_tb_apply_req_t applies[$];
      bit [31:0] domain_word = cfg.domain_word();
      longint unsigned offset;
      env.clear_irqs();
      model  = env.timing_model(cfg, env.probe.cycle + 100);
      offset = model.events[0].boundary - 30;
      if (offset < 200) offset = 200;
      domain_word[3:0] = cfg.domain_en;
      model = env.new_model(cfg);
      model.start_cycle = env.probe.cycle + 24;
      applies.push_back('{model.start_cycle + 1 + offset, cfg.mode_word(), domain_word,
                        cfg.static_mask, 1'b1});
      applies.push_back('{applies[0].cycle + 3, cfg.mode_word(), domain_word, cfg.static_mask, 1'b0
                        });
      env.run(model, cfg, applies);
      pl_tb_report::check(model.applies.size() == 2 && model.applies[1].error == ERR_APPLY_PENDING,
                          "the model should refuse the second APPLY");
      env.apb.read_ok(REG_ERROR, word);
      pl_tb_report::check(word == ERR_APPLY_PENDING, $sformatf(
                          "ERROR %h after APPLY while pending", word));
    end
  endtask

  // Reset inside a capture window, then inside a shift, each followed by a clean run
  task automatic reset_traffic();
    for (int round = 0; round < 2; round++) begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_model model;
      longint unsigned reset_cycle;
      bit [31:0] word;
      bit slverr;
      longint unsigned access;

      cfg.max_patterns = 3;
      cfg.min_patterns = 2;
      env.randomize_valid(cfg);
      cfg.compare = 0;
      env.write_config(cfg);
      env.clear_irqs();
      enter_test_mode();
      model = env.timing_model(cfg, env.probe.cycle + 24);
      if (round == 0)
        reset_cycle = model.start_cycle + 1 + model.events[0].window_start + $urandom_range(1, 0);
      else reset_cycle = model.strobes[model.strobes.size()/2].cycle;
      pl_tb_report::info($sformatf("reset in cycle %0d of a run: %s", reset_cycle, cfg.describe()));

      env.set_deadline(reset_cycle - env.probe.cycle + 400);
      env.probe.mode = launch_mode_e'(cfg.mode);
      env.probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
      env.probe.se_settle = cfg.se_settle;
      env.probe.hu_settle = cfg.hu_settle;
      env.probe.abort_seen = 1'b0;
      env.monitor.start(model.start_cycle + 1);
      env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, model.start_cycle);
      env.wait_until(reset_cycle - 2);
      env.monitor.stop();
      env.scoreboard.compare_cycles(model, env.monitor, model.start_cycle + 1, reset_cycle - 3);
      env.reset($urandom_range(3, 1));

      // After the reset the block is idle with test mode off
      env.apb.read_ok(REG_STATUS, word);
      pl_tb_report::check(word == 0, $sformatf("STATUS %h after a reset", word));
      env.apb.read_ok(REG_TEST_MODE, word);
      pl_tb_report::check(word == 0, $sformatf("TEST_MODE %h after a reset", word));

      cfg = env.new_cfg();
      cfg.max_patterns = 2;
      env.randomize_valid(cfg);
      checked_run(cfg, model);
    end
  endtask

  // A wrong captured bit in the last pattern of an interval is reported in that interval
  task automatic r1_interval();
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_model model;
    int unsigned interval;
    int unsigned pattern;
    int unsigned chain;
    int unsigned per_pattern;
    int unsigned intervals;
    bit [63:0] values[$];

    cfg.allowed_modes = built_modes();
    cfg.min_patterns  = 6;
    cfg.max_patterns  = 6;
    env.randomize_valid(cfg);
    cfg.interval_len = 2;
    cfg.compare = 1;
    intervals = 3;
    interval = $urandom_range(intervals - 2, 0);
    pattern = interval * cfg.interval_len + cfg.interval_len - 1;
    do
      chain = $urandom_range(NUM_CHAINS - 1, 16);
    while (cfg.static_mask[chain] || !cfg.domain_en[chain%4]);
    per_pattern = (cfg.mode == MODE_LOC) ? 2 : 1;

    pl_tb_report::info(
        $sformatf(
        "flip chain %0d in the capture of pattern %0d, interval %0d", chain, pattern, interval));
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    env.expected_sigs(cfg);
    values = env.sig_values;
    env.write_checkpoints(values);
    enter_test_mode();

    // Functional pulses are counted from here, so arm only in test mode
    env.probe.flip_chain = 8'(chain);
    env.probe.flip_cell = 8'($urandom_range(NUM_CHAINS - (chain % 8) - 1, 0));
    env.probe.flip_pulse = pattern * per_pattern + per_pattern - 1;
    env.probe.flip_armed = 1'b1;
    env.scoreboard.ignore_so_chain = chain;
    model = env.new_model(cfg);
    model.checkpoint[interval] ^= 64'h1;
    model.start_cycle = env.probe.cycle + 24;
    env.run(model, cfg, .skip_sig(interval));

    pl_tb_report::check(env.probe.flip_done, "the planted flip never happened");
    pl_tb_report::check(model.fail_end && model.result_end[RES_FIRST_FAIL_LSB+:5] == interval,
                        "the model should expect interval failing");
    foreach (env.monitor.sigs[i]) begin
      if (env.monitor.sigs[i].index == interval) begin
        pl_tb_report::check(env.monitor.sigs[i].value != values[interval], $sformatf(
                            "interval %0d signature did not change with the flip", interval));
      end
    end
    env.probe.flip_armed = 1'b0;
    env.scoreboard.ignore_so_chain = -1;
  endtask

  // APPLY that unmasks the X chains and turns their domain off, with the X sources live
  task automatic r1_apply_x();
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_model model;
    pl_tb_apply_req_t applies[$];
    bit [31:0] domain_word;
    bit [255:0] mask;
    longint unsigned lo;
    longint unsigned hi;

    if (!env.mask_en) begin
      pl_tb_report::info("no mask unit in this build, nothing to unmask");
    end
    cfg.min_patterns = 6;
    cfg.max_patterns = 6;
    env.randomize_valid(cfg);
    cfg.domain_en = env.mask_en ? 4'hf : 4'h7;
    cfg.interval_len = 2;
    cfg.compare = 1;
    cfg.post_randomize();
    if (env.check_cfg(cfg) != ERR_NONE) begin
      cfg.stagger   = 0;
      cfg.se_settle = 0;
      cfg.hu_settle = 0;
    end
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    begin
      bit [63:0] values[$];
      env.expected_sigs(cfg);
      env.write_checkpoints(env.sig_values);
    end
    enter_test_mode();
    model = env.timing_model(cfg, env.probe.cycle + 100);

    // Between the boundaries of patterns 1 and 2, so the copy lands at pattern 2's
    lo = model.events[1].boundary + 1;
    hi = model.events[2].boundary - 3;
    domain_word = cfg.domain_word();
    domain_word[3] = 1'b0;
    mask = cfg.static_mask;
    if (env.mask_en) begin
      mask[14] = 1'b0;
      mask[15] = 1'b0;
      for (int i = 0; i < 6; i++) begin
        int unsigned c = $urandom_range(NUM_CHAINS - 1, 16);
        if (NUM_CHAINS - (c % 8) <= int'(cfg.chain_len)) mask[c] = !mask[c];
      end
    end
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    applies.push_back('{model.start_cycle + 1 + lo + $urandom_range(int'(hi - lo), 0),
                      cfg.mode_word(), domain_word, mask, 1'b1});
    pl_tb_report::info(
        $sformatf(
        "APPLY in cycle %0d: domains %b, X chains unmasked", applies[0].cycle, domain_word[3:0]));
    env.run(model, cfg, applies);
    pl_tb_report::check(
        model.applies.size() == 1 && model.applies[0].error == ERR_NONE &&
                        model.applies[0].copy_cycle >= 0,
        "the model did not take the APPLY");
  endtask

  // Short runs against the model in one launch mode
  task automatic r9(launch_mode_e mode);
    pl_tb_cfg   cfg = env.new_cfg();
    pl_tb_model model;
    cfg.allowed_modes = 3'b001 << mode;
    cfg.min_patterns  = 10;
    cfg.max_patterns  = 10;
    env.randomize_valid(cfg, 1'b1);
    cfg.chain_len = 256;
    cfg.interval_len = 5;
    cfg.compare = 1;
    cfg.post_randomize();
    checked_run(cfg, model);
    if (model.start_error != ERR_NONE) begin
      pl_tb_report::info($sformatf(
                         "%s refused at START with code %h as this build states; no %s run was checked",
                         mode.name(),
                         model.start_error,
                         mode.name()
                         ));
    end
  endtask

  // ABORT acting just before the commit point, at it, and between a launch and its capture
  task automatic abort();
    for (int round = 0; round < 3; round++) begin
      pl_tb_cfg cfg = env.new_cfg();
      pl_tb_model model;
      longint unsigned aborts[$];
      longint unsigned acts;
      pl_tb_event_t event_info;

      cfg.allowed_modes = built_modes();
      cfg.min_patterns  = 3;
      cfg.max_patterns  = 3;
      env.randomize_valid(cfg);
      cfg.compare = 0;
      pl_tb_report::info({"run: ", cfg.describe()});
      env.write_config(cfg);
      env.clear_irqs();
      enter_test_mode();
      model = env.timing_model(cfg, env.probe.cycle + 100);
      event_info = model.events[1];
      case (round)
        0: acts = event_info.commit - 1;
        1: acts = event_info.commit;
        default: acts = event_info.window_start + 1;
      endcase

      model = env.new_model(cfg);
      model.start_cycle = env.probe.cycle + 24;
      aborts.push_back(model.start_cycle + 1 + acts - 2);
      pl_tb_report::info($sformatf(
                         "ABORT acting in run cycle %0d, commit point %0d, window %0d",
                         acts,
                         event_info.commit,
                         event_info.window_start
                         ));
      env.run(model, cfg, .aborts(aborts));
      pl_tb_report::check(model.aborted, "the model did not take the ABORT");
    end
  endtask

  // The cell checkers must fire when their settle windows and spacings are told wrong
  task automatic checker_selftest();
    pl_tb_cfg   cfg = env.new_cfg();
    pl_tb_model model;
    cfg.min_patterns = 2;
    cfg.max_patterns = 2;
    env.randomize_valid(cfg);
    cfg.divider   = 1;
    cfg.se_settle = 0;
    cfg.hu_settle = 0;
    cfg.compare   = 0;
    foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 1;
    cfg.post_randomize();
    env.write_config(cfg);
    env.clear_irqs();
    enter_test_mode();
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    pl_tb_report::info({"run: ", cfg.describe()});

    // At D 1 and SE 0 the launch falls in the cycle scan enable drops, so a window of 7 is hit
    fork
      begin
        env.wait_until(model.start_cycle + 2);
        env.probe.se_settle = 7;
        env.probe.spacing_m1 = '0;
        pl_tb_report::collecting = 1'b1;
        env.wait_until(model.end_cycle);
        pl_tb_report::collecting = 1'b0;
      end
    join_none
    env.run(model, cfg);
    pl_tb_report::check(pl_tb_report::collected >= 2, $sformatf(
                        "the cell checkers reported %0d provoked errors", pl_tb_report::collected));
  endtask

  // Every static mask bit clear, with the X chains' domain off, so nothing is masked and every
  // signature must match the model's
  task automatic mask_none();
    for (int i = 0; i < 2; i++) begin
      pl_tb_cfg   cfg = env.new_cfg();
      pl_tb_model model;
      cfg.allowed_modes = built_modes();
      cfg.unmask_x_chains = 1'b1;
      cfg.max_extra_masks = 0;
      cfg.max_patterns = 4;
      do begin
        env.randomize_valid(cfg);
        cfg.domain_en[3] = 1'b0;
        if (cfg.domain_en == 0) cfg.domain_en = 4'(1 << $urandom_range(2, 0));
        cfg.chain_len = 256;
        cfg.compare   = 1'b1;
        cfg.post_randomize();
      end while (env.check_cfg(
          cfg
      ) != ERR_NONE);
      pl_tb_report::check(cfg.static_mask == 0, $sformatf(
                          "%0d static mask bits set", $countones(cfg.static_mask)));
      checked_run(cfg, model);
      pl_tb_report::check(
          model.pass_end && !model.fail_end && model.done_end, $sformatf(
          "a run without masks should pass its own checkpoints: result %h", model.result_end));
    end
    env.set_test_mode(1'b0);
  endtask

  // Chains 14 and 15 unmasked with their domain on: the X must show as a failing interval
  task automatic x_unmasked();
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_model model;
    bit [63:0] values[$];
    bit [31:0] result;
    int first_x = -1;
    int x_count = 0;

    cfg.unmask_x_chains = 1;
    cfg.min_patterns = 4;
    cfg.max_patterns = 4;
    env.randomize_valid(cfg);
    cfg.domain_en[3] = 1'b1;
    cfg.interval_len = 2;
    cfg.compare = 1;
    cfg.post_randomize();
    if (env.check_cfg(cfg) != ERR_NONE) begin
      cfg.stagger   = 0;
      cfg.se_settle = 0;
      cfg.hu_settle = 0;
    end
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();

    model = env.new_model(cfg);
    model.allow_unmasked_x = 1;
    model.tm_ready = 1'b1;
    model.start_cycle = env.probe.cycle + 100;
    model.predict();
    foreach (model.sigs[i]) values.push_back(model.sigs[i].value & ~model.sigs[i].value_x);

    // Intervals whose compacted unloads carry an unmasked X, from the model's strobes
    begin
      bit x_interval[int];
      foreach (model.strobes[j]) begin
        if (model.strobes[j].compact && (model.strobes[j].so_x & ~model.strobes[j].mask) != 0)
          x_interval[int'(model.strobes[j].interval)] = 1'b1;
      end
      foreach (x_interval[k]) begin
        x_count++;
        if (first_x < 0 || k < first_x) first_x = k;
      end
      foreach (model.sigs[i]) begin
        pl_tb_report::check((model.sigs[i].value_x != 0) == x_interval.exists(
                            int'(model.sigs[i].index)), $sformatf(
                            "model signature %0d: X bits %h, unmasked X in its unloads %0d",
                            model.sigs[i].index,
                            model.sigs[i].value_x,
                            x_interval.exists(
                                int'(model.sigs[i].index)
                            )
                            ));
      end
    end
    pl_tb_report::check(x_count != 0, "the model sees no unmasked X in any compacted unload");
    env.write_checkpoints(values);
    enter_test_mode();

    model = env.new_model(cfg);
    model.allow_unmasked_x = 1;
    model.start_cycle = env.probe.cycle + 24;
    env.run(model, cfg, .x_run(1'b1));
    env.apb.read_ok(REG_RESULT, result);
    pl_tb_report::check(
        result[RES_FIRST_FAIL_VALID] && result[RES_FIRST_FAIL_LSB+:5] == first_x &&
                        result[RES_FAIL_COUNT_LSB+:6] == x_count,
        $sformatf(
        "RESULT %h, expected %0d failing intervals from interval %0d", result, x_count, first_x));
    pl_tb_report::check(env.probe.fail && !env.probe.pass,
                        "the run with an unmasked X did not fail");
  endtask

endclass
