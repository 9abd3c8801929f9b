// Channel tests: top-up, per-pattern masks and channel scan-out

typedef struct {
  int unsigned load;
  int unsigned chain;
  int unsigned cell_index;
  bit          value;
} care_bit_t;

// Runs the named test and sets known, or leaves known low for a name it does not know
task automatic run_channel_test(string test_name, output bit known);
  known = 1'b1;
  env.scoreboard.check_idle_kind = 1'b1;
  case (test_name)
    "chan_topup": chan_topup();
    "chan_topup_cube": chan_topup_cube();
    "chan_masks": chan_masks();
    "chan_scanout": chan_scanout();
    "chan_refused": chan_refused();
    "chan_abort": chan_abort();
    "chan_prologue_abort": chan_prologue_abort();
    default: begin
      known = 1'b0;
      env.scoreboard.check_idle_kind = 1'b0;
    end
  endcase
endtask

function bit refused_by_build(err_code_e code);
  return code inside {ERR_NO_HOLD_LATCH, ERR_NO_DECOMP, ERR_NO_MASK};
endfunction

// Draw until the checks accept the configuration or refuse it only because of the build
task automatic draw_channel_cfg(pl_tb_cfg cfg, bit topup, bit ppm, bit scanout);
  for (int tries = 0; tries < 100; tries++) begin
    err_code_e code;
    cfg.topup   = 1'b0;
    cfg.ppm     = 1'b0;
    cfg.scanout = 1'b0;
    env.randomize_valid(cfg, 1'b1);
    cfg.topup   = topup;
    cfg.ppm     = ppm;
    cfg.scanout = scanout;
    cfg.fit_channels();
    code = env.check_cfg(cfg, 1'b1);
    if (code == ERR_NONE || refused_by_build(code)) return;
  end
  $fatal(1, "no channel configuration accepted in 100 draws");
endtask

task automatic prepare(pl_tb_cfg cfg);
  env.set_deadline(2000);
  pl_tb_report::info({"run: ", cfg.describe()});
  env.write_config(cfg);
  env.clear_irqs();
  enter_test_mode();
endtask

// Checkpoints and the run both see the scripted channel values, so the START cycle is fixed
// before either is computed
task automatic channel_run(pl_tb_cfg cfg, pl_tb_chan_script script, longint unsigned start,
                           output pl_tb_model model, input bit allow_x = 1'b0,
                           input bit demo_unknown = 1'b0, input pl_tb_apply_req_t applies[$] = {});
  bit [63:0] values[$];
  if (cfg.compare) begin
    pl_tb_model expected = env.new_model(cfg);
    expected.chan = script;
    expected.start_cycle = start;
    expected.allow_unmasked_x = allow_x;
    if (demo_unknown) expected.demo_mode = DEMO_UNKNOWN;
    foreach (applies[i])
    expected.add_apply(applies[i].cycle, applies[i].cfg_mode, applies[i].cfg_domain,
                       applies[i].static_mask);
    expected.predict();
    if (expected.start_error == ERR_NONE) begin
      foreach (expected.sigs[i])
      values.push_back(expected.sigs[i].value & ~expected.sigs[i].value_x);
      env.write_checkpoints(values);
    end
  end
  model = env.new_model(cfg);
  model.chan = script;
  model.start_cycle = start;
  model.allow_unmasked_x = allow_x;
  if (demo_unknown) model.demo_mode = DEMO_UNKNOWN;
  env.chan.source = script;
  env.run(model, cfg, applies, .x_run(allow_x));
  env.chan.source = env.chan_source;
endtask

function int unsigned chan_out_beats(longint unsigned first, longint unsigned last);
  int unsigned beats = 0;
  for (longint unsigned c = first; c <= last; c++) begin
    if (env.monitor.has(c) && env.monitor.at(c).chan_out_valid) beats++;
  end
  return beats;
endfunction

function int unsigned compacted_strobes(pl_tb_model model);
  int unsigned count = 0;
  foreach (model.strobes[j]) if (model.strobes[j].compact) count++;
  return count;
endfunction

// Top-up in each launch mode with random channel data
task automatic chan_topup();
  launch_mode_e modes[$] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model model;
    longint unsigned start;
    cfg.allowed_modes = 3'b001 << modes[i];
    cfg.min_patterns  = 2;
    cfg.max_patterns  = 3;
    draw_channel_cfg(cfg, 1'b1, 1'($urandom) & env.mask_en, 1'($urandom));
    prepare(cfg);
    start = env.probe.cycle + 120;
    channel_run(cfg, script, start, model);
    if (model.start_error != ERR_NONE) begin
      pl_tb_report::info($sformatf(
                         "%s top-up refused with code %h", modes[i].name(), model.start_error));
      continue;
    end
    pl_tb_report::check(chan_out_beats(start + 1, model.end_cycle + 8
                        ) == (cfg.scanout ? 2 * compacted_strobes(model) : 0),
                        "channel scan-out beat count differs from the compacted strobes");
  end
endtask

// Recorded streams of the encoder, with every care bit checked at the chain scan-ins
task automatic chan_topup_cube();
  string root = ".";
  string only = "";
  string names[$] = '{"loc_l64", "loc_l64_masks", "los_l8", "es_l40_masks"};
  void'($value$plusargs("ROOT=%s", root));
  void'($value$plusargs("CUBE=%s", only));
  foreach (names[i]) begin
    if (only != "" && only != names[i]) continue;
    cube_run(names[i], {root, "/dv/tests/cases/topup/", names[i]});
  end
endtask

task automatic cube_run(string name, string path);
  int fd;
  string line;
  int length;
  int patterns;
  int mode;
  int masks;
  bit [63:0] seed;
  int kinds[$];
  bit [7:0] beats[$];
  care_bit_t cares[$];
  pl_tb_cfg cfg = env.new_cfg();
  pl_tb_chan_script script = new(env.chan_source);
  pl_tb_model timing;
  pl_tb_model model;
  longint unsigned start;
  longint unsigned sampled[$];
  bit short_chains;
  int unsigned checked = 0;

  // Beat stream
  fd = $fopen({path, ".beats"}, "r");
  if (fd == 0) begin
    pl_tb_report::error({"cannot read ", path, ".beats"});
    return;
  end
  void'($fgets(line, fd));
  if ($fscanf(fd, "%d %d %d %d %h", length, patterns, mode, masks, seed) != 5) begin
    pl_tb_report::error({"bad header in ", path, ".beats"});
    $fclose(fd);
    return;
  end
  forever begin
    int kind;
    bit [7:0] beat;
    if ($fscanf(fd, "%d %h", kind, beat) != 2) break;
    kinds.push_back(kind);
    beats.push_back(beat);
  end
  $fclose(fd);

  // Care bits
  fd = $fopen({path, ".cube"}, "r");
  if (fd == 0) begin
    pl_tb_report::error({"cannot read ", path, ".cube"});
    return;
  end
  void'($fgets(line, fd));
  forever begin
    care_bit_t care;
    int value;
    if ($fscanf(fd, "%d %d %d %d", care.load, care.chain, care.cell_index, value) != 4) break;
    care.value = value[0];
    cares.push_back(care);
  end
  $fclose(fd);
  pl_tb_report::check(beats.size() != 0 && cares.size() != 0, {
                      "stream ", name, " has no beats or no care bits"});
  pl_tb_report::info($sformatf(
                     "stream %s: L %0d N %0d mode %0d masks %0d, %0d beats, %0d care bits",
                     name,
                     length,
                     patterns,
                     mode,
                     masks,
                     beats.size(),
                     cares.size()
                     ));

  // Chains longer than L start unknown and stay so for several unloads, so they are masked
  short_chains = length < int'(NUM_CHAINS - 7);
  cfg.max_extra_masks = 0;
  cfg.mask_demo = length < int'(DEMO_CHAIN_LEN);
  cfg.allowed_modes = 3'b001 << mode;
  for (int tries = 0; tries < 100; tries++) begin
    err_code_e code;
    draw_channel_cfg(cfg, 1'b1, 1'(masks), 1'($urandom));
    cfg.chain_len = 9'(length);
    cfg.pattern_count = 24'(patterns);
    cfg.interval_len = 16'($urandom_range(patterns, 1));
    cfg.seed = seed;
    cfg.compare = 1'b0;
    cfg.post_randomize();
    code = env.check_cfg(cfg, 1'b1);
    if (code == ERR_NONE || refused_by_build(code)) break;
  end

  prepare(cfg);
  start  = env.probe.cycle + 120;
  timing = env.timing_model(cfg, start);
  if (timing.start_error == ERR_NONE) begin
    for (longint unsigned c = start + 1; c <= timing.end_cycle; c++) begin
      if (timing.chan_in_kind(c) != BEAT_NONE) sampled.push_back(c);
    end
    pl_tb_report::check(
        sampled.size() == beats.size(), $sformatf(
        "stream %s has %0d beats, the model samples %0d", name, beats.size(), sampled.size()));
    foreach (sampled[i]) begin
      if (i >= beats.size()) break;
      pl_tb_report::check(int'(timing.chan_in_kind(sampled[i])) == kinds[i], $sformatf(
                          "stream %s beat %0d: kind %0d in the file, %0d in the model",
                          name,
                          i,
                          kinds[i],
                          timing.chan_in_kind(
                              sampled[i]
                          )
                          ));
      script.force_beat(longint'(sampled[i]), beats[i]);
    end
  end

  channel_run(cfg, script, start, model, !env.mask_en && short_chains, short_chains);
  if (model.start_error != ERR_NONE) begin
    pl_tb_report::info($sformatf("stream %s refused with code %h", name, model.start_error));
    return;
  end

  // Every care bit in the model's slice and on o_chain_si
  begin
    int strobe_of[longint];
    foreach (model.strobes[j])
    strobe_of[longint'(model.strobes[j].load)*1024+longint'(model.strobes[j].shift)] = j;
    foreach (cares[i]) begin
      longint key = longint'(cares[i].load) * 1024 + longint'(length - 1 - int'(cares[i].cell_index));
      pl_tb_strobe_t strobe;
      bit [NUM_CHAINS-1:0] si_seen;
      int offset;
      bit seen;
      if (!strobe_of.exists(key)) begin
        pl_tb_report::error($sformatf(
                            "stream %s: care bit of load %0d cell %0d has no strobe",
                            name,
                            cares[i].load,
                            cares[i].cell_index
                            ));
        continue;
      end
      strobe = model.strobes[strobe_of[key]];
      offset = int'(strobe.cycle - longint'(env.monitor.base));
      si_seen = env.monitor.chain_si[offset];
      seen = si_seen[cares[i].chain];
      pl_tb_report::check(strobe.slice[cares[i].chain] == cares[i].value, $sformatf(
                          "stream %s: model slice of load %0d chain %0d cell %0d is %0d, cube %0d",
                          name,
                          cares[i].load,
                          cares[i].chain,
                          cares[i].cell_index,
                          strobe.slice[cares[i].chain],
                          cares[i].value
                          ));
      pl_tb_report::check(seen == cares[i].value, $sformatf(
                          "stream %s: o_chain_si[%0d] in cycle %0d (load %0d cell %0d) is %0d, cube %0d",
                          name,
                          cares[i].chain,
                          strobe.cycle,
                          cares[i].load,
                          cares[i].cell_index,
                          seen,
                          cares[i].value
                          ));
      checked++;
    end
  end
  pl_tb_report::info($sformatf("stream %s: %0d care bits checked", name, checked));
endtask

// Mask beat 1 carries chains 8 to 15, so bits 6 and 7 are the X chains 14 and 15
function void plant_x_masks(pl_tb_model timing, pl_tb_chan_script script, bit open[int]);
  foreach (timing.loads[p]) begin
    pl_tb_load_t load = timing.loads[p];
    longint cycle;
    bit [7:0] beat;
    if (!load.mask_beats) continue;
    cycle = timing.mask_beat_cycle(p, 1);
    beat  = env.chan_source.value(cycle);
    if (open.exists(load.pattern)) beat &= 8'h3f;
    else beat |= 8'hc0;
    script.force_beat(cycle, beat);
  end
endfunction

function void chan_masks_cfg(pl_tb_cfg cfg, launch_mode_e mode);
  cfg.unmask_x_chains = 1'b1;
  cfg.allowed_modes = 3'b001 << mode;
  cfg.min_patterns = 3;
  cfg.max_patterns = 4;
endfunction

task automatic draw_x_domain(pl_tb_cfg cfg);
  for (int tries = 0; tries < 100; tries++) begin
    err_code_e code;
    draw_channel_cfg(cfg, 1'($urandom), 1'b1, 1'($urandom));
    cfg.domain_en[3] = 1'b1;
    code = env.check_cfg(cfg, 1'b1);
    if (code == ERR_NONE || refused_by_build(code)) return;
  end
  $fatal(1, "no masked configuration with domain 3 in 100 draws");
endtask

// The X chains are masked only by the per-pattern masks, then left open in some patterns
task automatic chan_masks();
  int unsigned x_under_mask = 0;
  bit ran = 1'b0;

  for (int round = 0; round < 2; round++) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model timing;
    pl_tb_model model;
    longint unsigned start;
    bit open[int];
    chan_masks_cfg(cfg, (round == 0) ? MODE_LOC : MODE_ES);
    draw_x_domain(cfg);
    cfg.compare = 1'b1;
    prepare(cfg);
    start  = env.probe.cycle + 120;
    timing = env.timing_model(cfg, start);
    plant_x_masks(timing, script, open);
    channel_run(cfg, script, start, model);
    if (model.start_error != ERR_NONE) continue;
    ran = 1'b1;
    foreach (model.strobes[j]) begin
      if (model.strobes[j].compact && model.strobes[j].so_x[15:14] != 0 &&
            model.strobes[j].mask[15:14] == 2'b11)
        x_under_mask++;
    end
  end
  if (ran)
    pl_tb_report::check(x_under_mask != 0,
                        "no X reached chains 14 and 15 while the per-pattern masks held them");

  // The same X sources with the masks opened in some patterns must fail those intervals
  begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model timing;
    pl_tb_model model;
    longint unsigned start;
    bit open[int];
    int first_x = -1;
    int x_count = 0;
    bit [31:0] result;
    chan_masks_cfg(cfg, launch_mode_e'($urandom_range(2, 0)));
    draw_x_domain(cfg);
    cfg.compare = 1'b1;
    cfg.interval_len = 1;
    for (int n = 0; n < int'(cfg.pattern_count); n++) if ($urandom_range(1, 0) == 1) open[n] = 1'b1;
    if (open.size() == 0) begin
      int n = $urandom_range(int'(cfg.pattern_count) - 1, 0);
      open[n] = 1'b1;
    end
    foreach (open[n]) pl_tb_report::info($sformatf("X chains open in pattern %0d", n));
    prepare(cfg);
    start  = env.probe.cycle + 120;
    timing = env.timing_model(cfg, start);
    plant_x_masks(timing, script, open);
    channel_run(cfg, script, start, model, 1'b1);
    if (model.start_error != ERR_NONE) return;
    foreach (model.sigs[i]) begin
      if (model.sigs[i].value_x == 0) continue;
      x_count++;
      if (first_x < 0) first_x = model.sigs[i].index;
    end
    pl_tb_report::check(x_count != 0, "the model sees no X in the opened patterns");
    env.apb.read_ok(REG_RESULT, result);
    pl_tb_report::check(
        result[RES_FIRST_FAIL_VALID] && result[RES_FIRST_FAIL_LSB+:5] == first_x &&
                          result[RES_FAIL_COUNT_LSB+:6] == x_count,
        $sformatf(
        "RESULT %h, expected %0d failing intervals from interval %0d", result, x_count, first_x));
    pl_tb_report::check(env.probe.fail && !env.probe.pass,
                        "the run with opened X chains did not fail");
  end

  chan_masks_apply();
endtask

// APPLY that switches the per-pattern masks between two patterns
task automatic chan_masks_apply();
  pl_tb_cfg cfg = env.new_cfg();
  pl_tb_chan_script script = new(env.chan_source);
  pl_tb_model timing;
  pl_tb_model model;
  pl_tb_apply_req_t applies[$];
  longint unsigned start;
  longint unsigned low;
  longint unsigned high;
  bit [31:0] mode_word;
  cfg.allowed_modes = built_modes();
  cfg.min_patterns  = 3;
  cfg.max_patterns  = 3;
  draw_channel_cfg(cfg, 1'($urandom), 1'($urandom), 1'($urandom));
  if (cfg.divider == 1) cfg.divider = 2;
  cfg.compare = 1'b1;
  prepare(cfg);
  start  = env.probe.cycle + 120;
  timing = env.timing_model(cfg, start);
  if (timing.start_error != ERR_NONE) begin
    channel_run(cfg, script, start, model);
    return;
  end

  // Copied at the boundary of pattern 1, so pattern 0 keeps the old masks
  low = timing.abs_cycle(timing.events[0].boundary + 1);
  high = timing.abs_cycle(timing.events[1].boundary - 3);
  mode_word = cfg.mode_word() ^ (32'h1 << PPM_BIT);
  applies.push_back('{low + $urandom_range(int'(high - low), 160), mode_word, cfg.domain_word(),
                    cfg.static_mask, 1'b1});
  pl_tb_report::info($sformatf(
                     "APPLY in cycle %0d turns per-pattern masks %s",
                     applies[0].cycle,
                     mode_word[PPM_BIT] ? "on" : "off"
                     ));
  channel_run(cfg, script, start, model, .applies(applies));
  pl_tb_report::check(
      model.applies.size() == 1 && model.applies[0].error == ERR_NONE &&
                      model.applies[0].copy_cycle >= 0,
      "the model did not take the APPLY");
endtask

// Compactor outputs on the channels beat by beat, with the X chains masked statically
task automatic chan_scanout();
  for (int round = 0; round < 2; round++) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model model;
    longint unsigned start;
    cfg.allowed_modes = built_modes();
    cfg.min_patterns  = 2;
    cfg.max_patterns  = 3;
    draw_channel_cfg(cfg, 1'($urandom), 1'($urandom) & env.mask_en, 1'b1);
    prepare(cfg);
    start = env.probe.cycle + 120;
    channel_run(cfg, script, start, model);
    if (model.start_error != ERR_NONE) continue;
    pl_tb_report::check(chan_out_beats(start + 1, model.end_cycle + 8) == 2 * compacted_strobes(
                        model), $sformatf(
                        "%0d channel scan-out beats, %0d compacted strobes",
                        chan_out_beats(
                            start + 1, model.end_cycle + 8
                        ),
                        compacted_strobes(
                            model
                        )
                        ));
  end
endtask

// Each channel feature alone, refused with its code where the build lacks its unit
task automatic chan_refused();
  bit [31:0] word;
  string features[$] = '{"top-up", "per-pattern masks", "channel scan-out"};

  env.apb.read_ok(REG_CAPABILITY, word);
  pl_tb_report::check(
      word[CAP_DECOMP] == env.decomp_en && word[CAP_MASK] == env.mask_en, $sformatf(
      "CAPABILITY %h in build %0d%0d%0d", word, env.hold_latch_en, env.decomp_en, env.mask_en));

  foreach (features[i]) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model model;
    longint unsigned start;
    err_code_e expected = ERR_NONE;
    bit topup = i == 0;
    bit ppm = i == 1;
    bit scanout = i == 2;
    cfg.min_patterns = 1;
    cfg.max_patterns = 2;
    draw_channel_cfg(cfg, topup, ppm, scanout);
    if (!env.decomp_en) expected = ERR_NO_DECOMP;
    else if (ppm && !env.mask_en) expected = ERR_NO_MASK;
    pl_tb_report::info($sformatf("%s alone, expecting code %h", features[i], expected));
    prepare(cfg);
    start = env.probe.cycle + 120;
    channel_run(cfg, script, start, model);
    pl_tb_report::check(model.start_error == expected, $sformatf(
                        "%s: the model gives code %h, the specification %h",
                        features[i],
                        model.start_error,
                        expected
                        ));
  end

  // Without channels a plain run leaves every channel output at 0 while the inputs toggle
  if (!env.decomp_en) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_chan_script script = new(env.chan_source);
    pl_tb_model model;
    cfg.max_patterns = 2;
    env.randomize_valid(cfg);
    prepare(cfg);
    channel_run(cfg, script, env.probe.cycle + 120, model);
    pl_tb_report::check(chan_out_beats(model.start_cycle + 1, model.end_cycle + 8) == 0,
                        "channel scan-out beats without channels");
  end

  // Without a mask unit the static mask reads 0
  if (!env.mask_en) begin
    env.apb.write_ok(REG_STATIC_MASK0 + 12'(4 * $urandom_range(STATIC_MASK_WORDS - 1, 0)),
                     $urandom | 32'h1);
    for (int w = 0; w < STATIC_MASK_WORDS; w++) begin
      env.apb.read_ok(REG_STATIC_MASK0 + 12'(4 * w), word);
      pl_tb_report::check(word == 0, $sformatf(
                          "STATIC_MASK%0d reads %h without a mask unit", w, word));
    end
  end
endtask

// ABORT around a strobe of a top-up load. The data beat of the last strobe before the abort is
// still sampled, in the cycle after that strobe, and no mask or seed beat follows it.
task automatic chan_abort();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  bit demo_saved = env.demo_masked;
  int unsigned gap_saved = env.apb.max_gap;
  int unsigned runs = 0;
  env.demo_masked = env.mask_en;
  env.apb.max_gap = 0;

  foreach (modes[i]) begin
    pl_tb_cfg cfg = env.new_cfg();
    pl_tb_model timing;
    pl_tb_load_t load;
    int strobe;
    int unsigned last_shift;
    bit short_chains;
    if (!mode_built(modes[i])) continue;

    // Short loads with the long chains masked, so every run stays quick
    cfg.allowed_modes = 3'b001 << modes[i];
    cfg.max_extra_masks = 0;
    cfg.min_patterns = 2;
    cfg.max_patterns = 2;
    for (int tries = 0; tries < 100; tries++) begin
      draw_channel_cfg(cfg, 1'b1, 1'($urandom) & env.mask_en, 1'($urandom));
      cfg.chain_len = 9'(cfg.ppm ? $urandom_range(64, MIN_LEN_PPM) : $urandom_range(48, 8));
      cfg.compare   = 1'b0;
      cfg.post_randomize();
      if (env.check_cfg(cfg) == ERR_NONE) break;
    end
    short_chains = cfg.chain_len < 9'(NUM_CHAINS - 7);
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    enter_test_mode();

    // A strobe among the mask and seed beats of the second load
    timing = env.timing_model(cfg, env.probe.cycle + 100);
    if (timing.start_error != ERR_NONE) begin
      pl_tb_report::error($sformatf(
                          "%s top-up refused with code %h", modes[i].name(), timing.start_error));
      continue;
    end
    load = timing.loads[1];
    last_shift = load.seed_first + SEED_BEATS - 1;
    if (last_shift > cfg.chain_len - 2) last_shift = cfg.chain_len - 2;
    strobe = load.start + int'(load.divider) * $urandom_range(last_shift, 0);

    // ABORT acting one cycle before the strobe, in it, and one cycle after it
    for (int acts = strobe - 1; acts <= strobe + 1; acts++) begin
      pl_tb_model model;
      longint unsigned aborts[$];
      env.clear_irqs();
      model = env.new_model(cfg);
      model.start_cycle = env.probe.cycle + 24;
      model.allow_unmasked_x = !env.mask_en && short_chains;
      if (short_chains) model.demo_mode = DEMO_UNKNOWN;
      aborts.push_back(model.start_cycle + 1 + longint'(acts) - 2);
      pl_tb_report::info($sformatf("ABORT acting in run cycle %0d, strobe in %0d", acts, strobe));
      env.run(model, cfg, .aborts(aborts), .x_run(model.allow_unmasked_x));
      pl_tb_report::check(
          model.aborted && model.abort_case == 1, $sformatf(
          "the model should stop in the load: aborted %0d case %0d", model.aborted, model.abort_case
          ));
      runs++;
    end
  end
  pl_tb_report::info($sformatf("%0d aborted top-up runs", runs));
  env.demo_masked = demo_saved;
  env.apb.max_gap = gap_saved;
endtask

// ABORT acting in each of run cycles 3 to 12 of a top-up run, around the prologue seed beats.
// One written in the START check (acting in 3 or 4) has no effect, and the run goes on. STATUS
// is read in the last BUSY cycle or in the first cycle after it.
task automatic chan_prologue_abort();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  bit demo_saved = env.demo_masked;
  int unsigned gap_saved = env.apb.max_gap;
  int unsigned runs = 0;
  env.demo_masked = env.mask_en;
  env.apb.max_gap = 0;

  foreach (modes[i]) begin
    pl_tb_cfg cfg = env.new_cfg();
    bit short_chains;
    if (!mode_built(modes[i])) continue;

    // Short loads with the long chains masked, as in chan_abort
    cfg.allowed_modes = 3'b001 << modes[i];
    cfg.max_extra_masks = 0;
    cfg.min_patterns = 2;
    cfg.max_patterns = 2;
    for (int tries = 0; tries < 100; tries++) begin
      draw_channel_cfg(cfg, 1'b1, 1'($urandom) & env.mask_en, 1'($urandom));
      cfg.chain_len = 9'(cfg.ppm ? $urandom_range(64, MIN_LEN_PPM) : $urandom_range(48, 8));
      cfg.compare   = 1'b0;
      cfg.post_randomize();
      if (env.check_cfg(cfg) == ERR_NONE) break;
    end
    if (env.check_cfg(cfg) != ERR_NONE) begin
      pl_tb_report::error($sformatf("no %s top-up configuration accepted", modes[i].name()));
      continue;
    end
    short_chains = cfg.chain_len < 9'(NUM_CHAINS - 7);
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    enter_test_mode();

    for (int acts = 3; acts <= 12; acts++) begin
      pl_tb_model model;
      pl_tb_model plan;
      longint unsigned aborts[$];
      longint unsigned start;
      longint unsigned status_cycle;
      bit [31:0] status;
      int unsigned seed_beats = 0;
      int unsigned expected_beats = (acts >= 5 && acts < 11) ? acts - 3 : 8;

      env.clear_irqs();
      start = env.probe.cycle + 24;
      model = env.new_model(cfg);
      model.start_cycle = start;
      model.allow_unmasked_x = !env.mask_en && short_chains;
      if (short_chains) model.demo_mode = DEMO_UNKNOWN;
      aborts.push_back(start + 1 + longint'(acts) - 2);

      plan = env.timing_model(cfg, start);
      plan.add_abort(aborts[0]);
      plan.predict();
      if (plan.aborted) status_cycle = ((acts + i) % 2 == 0) ? plan.end_cycle - 1 : plan.end_cycle;
      else status_cycle = plan.abs_cycle(13);
      pl_tb_report::info($sformatf(
                         "ABORT acting in run cycle %0d, STATUS read in run cycle %0d",
                         acts,
                         plan.run_cycle(
                             status_cycle
                         )
                         ));

      fork
        env.run(model, cfg, .aborts(aborts), .x_run(model.allow_unmasked_x));
        begin
          bit slverr;
          longint unsigned access;
          env.apb.read(REG_STATUS, status, slverr, access, status_cycle);
        end
      join

      // The specification's rule, then the block against the model
      pl_tb_report::check(model.aborted == (acts >= 5) && (!model.aborted || model.abort_case == 1),
                          $sformatf(
                          "ABORT acting in run cycle %0d: the model gives aborted %0d case %0d",
                          acts,
                          model.aborted,
                          model.abort_case
                          ));
      for (int r = 0; r < 16; r++)
      if (model.chan_in_kind(model.abs_cycle(r)) == BEAT_SEED) seed_beats++;
      pl_tb_report::check(seed_beats == expected_beats, $sformatf(
                          "ABORT acting in run cycle %0d: the model samples %0d prologue seed beats, expected %0d",
                          acts,
                          seed_beats,
                          expected_beats
                          ));
      pl_tb_report::check(status == model.status_at(status_cycle), $sformatf(
                          "STATUS in cycle %0d (run cycle %0d): expected %h seen %h",
                          status_cycle,
                          model.run_cycle(
                              status_cycle
                          ),
                          model.status_at(
                              status_cycle
                          ),
                          status
                          ));
      runs++;
    end
  end
  pl_tb_report::info($sformatf("%0d top-up runs with an ABORT around the prologue", runs));
  env.demo_masked = demo_saved;
  env.apb.max_gap = gap_saved;
endtask
