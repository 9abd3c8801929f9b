// Corner-case tests

// Runs the named test and sets known, or leaves known low for a name it does not know
task automatic run_corner_test(string test_name, output bit known);
  known = 1'b1;
  case (test_name)
    "corner_abort_window": corner_abort_window();
    "corner_abort_sweep": corner_abort_sweep();
    "corner_los_d1": corner_los_d1();
    "corner_stagger_disabled": corner_stagger_disabled();
    "corner_settle_bounds": corner_settle_bounds();
    "corner_overhead": corner_overhead();
    "corner_short_interval": corner_short_interval();
    "corner_reset_capture": corner_reset_capture();
    "corner_tm_exit": corner_tm_exit();
    default: known = 1'b0;
  endcase
endtask

typedef struct {
  bit [3:0]    domain_en;
  int unsigned p0;
  int unsigned p1;
  int unsigned p2;
  int unsigned p3;
  bit          stagger;
} corner_los_case_t;

typedef enum int {
  IN_SHIFT,
  IN_CAPTURE,
  IN_V1_PORT,
  IN_V1_CELLS,
  IN_ES_CAPTURE
} corner_place_e;

// Shared with the gate sampler of the reset test
bit corner_sampling = 1'b0;
int unsigned corner_glitches = 0;

// Configurations

// Random fields in one launch mode, before the test forces its own
function pl_tb_cfg corner_base(launch_mode_e mode);
  pl_tb_cfg cfg = env.new_cfg();
  cfg.allowed_modes   = 3'b001 << mode;
  cfg.max_extra_masks = 0;
  if (!cfg.randomize()) $fatal(1, "configuration randomization failed");
  cfg.compare = 1'b0;
  return cfg;
endfunction

// Redrawn until the model accepts it. A zero argument, or stagger -1, leaves the field random
function pl_tb_cfg corner_draw(launch_mode_e mode, int unsigned divider, int unsigned chain_len,
                               int unsigned patterns, int stagger, int unsigned min_domains);
  for (int tries = 0; tries < 1000; tries++) begin
    pl_tb_cfg cfg = corner_base(mode);
    if (divider != 0) cfg.divider = 4'(divider);
    else cfg.divider = 4'($urandom_range(3, 1));
    if (stagger >= 0) cfg.stagger = stagger[0];
    if (chain_len != 0) cfg.chain_len = 9'(chain_len);
    cfg.pattern_count = 24'(patterns);
    cfg.post_randomize();
    if ($countones(cfg.domain_en) < min_domains) continue;
    if (env.check_cfg(cfg) == ERR_NONE) return cfg;
  end
  $fatal(1, "no accepted %s configuration in 1000 draws", mode.name());
  return null;
endfunction

function void set_domains(pl_tb_cfg cfg, bit [3:0] domain_en, int unsigned p0, int unsigned p1,
                          int unsigned p2, int unsigned p3, bit stagger);
  cfg.domain_en = domain_en;
  cfg.spacing_m1[0] = 2'(p0 - 1);
  cfg.spacing_m1[1] = 2'(p1 - 1);
  cfg.spacing_m1[2] = 2'(p2 - 1);
  cfg.spacing_m1[3] = 2'(p3 - 1);
  cfg.stagger = stagger;
endfunction

function int unsigned spacing_of(pl_tb_cfg cfg, int d);
  return int'(cfg.spacing_m1[d]) + 1;
endfunction

function int unsigned min_spacing(pl_tb_cfg cfg);
  int unsigned smallest = 4;
  for (int d = 0; d < NUM_DOMAINS; d++)
  if (cfg.domain_en[d] && spacing_of(cfg, d) < smallest) smallest = spacing_of(cfg, d);
  return smallest;
endfunction

function int unsigned cfg_overhead(pl_tb_cfg cfg);
  pl_tb_pat_t pat = pl_tb_model_cfg::decode_pat(
      cfg.mode_word(), cfg.domain_word(), cfg.static_mask, env.mask_en
  );
  return pl_tb_model_cfg::overhead(pat);
endfunction

// Checks on the monitor record

function pl_tb_cycle_t seen_at(longint cycle);
  pl_tb_cycle_t none = '0;
  if (!env.monitor.has(longint'(cycle))) begin
    pl_tb_report::error($sformatf("monitor has no record of cycle %0d", cycle));
    return none;
  end
  return env.monitor.at(longint'(cycle));
endfunction

function bit scan_rose(longint cycle, int d);
  pl_tb_cycle_t now = seen_at(cycle);
  pl_tb_cycle_t earlier = seen_at(cycle - 1);
  return now.se_cell[d] && !earlier.se_cell[d];
endfunction

function bit hu_rose(longint cycle, int d);
  pl_tb_cycle_t now = seen_at(cycle);
  pl_tb_cycle_t earlier = seen_at(cycle - 1);
  return now.hu_cell[d] && !earlier.hu_cell[d];
endfunction

// Launch and capture of one event, counted per domain over the window
function void count_event(pl_tb_event_t window, longint first, longint window_end);
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    int unsigned functional = 0;
    int unsigned shifted = 0;
    int unsigned hu_rises = 0;
    int unsigned want_functional;
    int unsigned want_shift;
    int unsigned want_hu;
    bit enabled = window.domain_en[d];
    for (longint c = first; c < window_end; c++) begin
      pl_tb_cycle_t now = seen_at(c);
      if (now.gate_en[d] && !now.se_cell[d]) functional++;
      if (now.gate_en[d] && now.se_cell[d]) shifted++;
    end
    for (longint c = first; c < window_end; c++) if (hu_rose(c, d)) hu_rises++;
    case (window.mode)
      MODE_LOS: begin
        want_functional = enabled ? 1 : 0;
        want_shift = 1;
        want_hu = 0;
      end
      MODE_ES: begin
        want_functional = enabled ? 1 : 0;
        want_shift = 0;
        want_hu = enabled ? 1 : 0;
      end
      default: begin
        want_functional = enabled ? 2 : 0;
        want_shift = 0;
        want_hu = 0;
      end
    endcase
    pl_tb_report::check(
        functional == want_functional && shifted == want_shift && hu_rises == want_hu, $sformatf(
        "pattern %0d domain %0d (%s) in window %0d..%0d: %0d functional, %0d shift pulses, %0d hold-update rises, expected %0d, %0d, %0d",
        window.pattern,
        d,
        enabled ? "enabled" : "disabled",
        first,
        window_end - 1,
        functional,
        shifted,
        hu_rises,
        want_functional,
        want_shift,
        want_hu
        ));
  end
endfunction

// Every capture event whole, and nothing after an abort but what the commit point allows
function void check_events(pl_tb_model model, longint abort_at = -1, longint quiet_until = -1);
  longint quiet_from = -1;
  if (quiet_until < 0) quiet_until = longint'(env.monitor.last_cycle());
  if (!model.aborted) abort_at = -1;
  for (int e = 0; e < model.events.size(); e++) begin
    pl_tb_event_t window = model.events[e];
    longint first = model.abs_cycle(window.window_start);
    longint window_end = first + longint'(window.window);
    longint commit = (window.mode == MODE_ES) ? first + 1 - longint'(env.hu_pipe_stages) :
          first - 1;
    pl_tb_report::check(model.abs_cycle(window.commit) == commit, $sformatf(
                        "pattern %0d: model commit cycle %0d, the window start gives %0d",
                        window.pattern,
                        model.abs_cycle(
                            window.commit
                        ),
                        commit
                        ));
    if (abort_at >= 0 && abort_at < commit) begin
      quiet_from = abort_at + 1;
      break;
    end
    count_event(window, first, window_end);
    if (abort_at >= 0 && abort_at < window_end) begin
      quiet_from = window_end;
      break;
    end
  end
  if (abort_at >= 0 && quiet_from < 0) quiet_from = abort_at + 1;
  if (quiet_from < 0) return;
  for (longint c = quiet_from; c <= quiet_until; c++) begin
    pl_tb_cycle_t now = seen_at(c);
    pl_tb_report::check(
        now.gate_en == 4'h0, $sformatf(
        "gate enables %b in cycle %0d, after an ABORT acting in cycle %0d", now.gate_en, c, abort_at
        ));
  end
endfunction

// First shift pulse of every load, from the shift pulses of each domain
longint load_start[$];

function void load_starts(pl_tb_model model, pl_tb_cfg cfg);
  int unsigned per_pattern = (cfg.mode == MODE_ES) ? 2 : 1;
  int unsigned loads = per_pattern * int'(cfg.pattern_count) + 1;
  load_start.delete();
  for (int d = 0; d < NUM_DOMAINS; d++) begin
    longint pulses[$];
    for (longint c = model.abs_cycle(0); c <= model.end_cycle; c++) begin
      pl_tb_cycle_t now = seen_at(c);
      if (now.gate_en[d] && now.se_cell[d]) pulses.push_back(c);
    end
    pl_tb_report::check(pulses.size() == int'(loads * cfg.chain_len), $sformatf(
                        "domain %0d has %0d shift pulses, expected %0d loads of %0d",
                        d,
                        pulses.size(),
                        loads,
                        cfg.chain_len
                        ));
    if (pulses.size() != int'(loads * cfg.chain_len)) continue;
    for (int p = 0; p < int'(loads); p++) begin
      int index = p * int'(cfg.chain_len);
      longint first = pulses[index];
      if (d == 0) load_start.push_back(first);
      else
        pl_tb_report::check(load_start[p] == first, $sformatf(
                            "load %0d starts in cycle %0d for domain 0 and %0d for domain %0d",
                            p,
                            load_start[p],
                            first,
                            d
                            ));
    end
  end
endfunction

// Pattern length less its shift cycles, measured at the cells
function void check_overhead(pl_tb_model model, pl_tb_cfg cfg, int unsigned expected);
  int unsigned per_pattern = (cfg.mode == MODE_ES) ? 2 : 1;
  longint shift_cycles = longint'(per_pattern * cfg.chain_len * cfg.divider);
  load_starts(model, cfg);
  if (load_start.size() == 0) return;
  for (int n = 0; n < int'(cfg.pattern_count); n++) begin
    longint measured = load_start[(n+1)*per_pattern] - load_start[n*per_pattern] - shift_cycles;
    pl_tb_report::check(
        measured == longint'(expected), $sformatf(
        "pattern %0d has an overhead of %0d cycles, expected %0d", n, measured, expected));
  end
endfunction

// Launch slot of every enabled domain and the window length, from hand placement
function void check_slots(pl_tb_model model, int unsigned offsets[NUM_DOMAINS],
                          int unsigned window);
  for (int e = 0; e < model.events.size(); e++) begin
    pl_tb_event_t event_info = model.events[e];
    longint first = model.abs_cycle(event_info.window_start);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      longint launch = -1;
      if (!event_info.domain_en[d]) continue;
      for (longint c = first; c < first + longint'(window) && launch < 0; c++) begin
        pl_tb_cycle_t now = seen_at(c);
        case (event_info.mode)
          MODE_LOS: if (now.gate_en[d] && now.se_cell[d]) launch = c;
          MODE_ES:  if (hu_rose(c, d)) launch = c - 1;
          default:  if (now.gate_en[d] && !now.se_cell[d]) launch = c;
        endcase
      end
      pl_tb_report::check(launch == first + longint'(offsets[d]), $sformatf(
                          "pattern %0d domain %0d launches in slot %0d, expected %0d",
                          e,
                          d,
                          launch - first,
                          offsets[d]
                          ));
      pl_tb_report::check(scan_rose(first + longint'(window), d), $sformatf(
                          "pattern %0d domain %0d: scan enable does not rise at the cells at the window end %0d",
                          e,
                          d,
                          window
                          ));
    end
  end
endfunction

// Tests

// ABORT between the launch and the capture of the first and of the last slot
task automatic corner_abort_window();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build, no abort window in it", modes[i].name()
                         ));
      continue;
    end
    for (int round = 0; round < 2; round++) begin
      pl_tb_cfg cfg;
      pl_tb_model model;
      pl_tb_event_t window;
      longint unsigned aborts[$];
      int target = -1;
      int unsigned min_spacing_es = (modes[i] == MODE_ES) ? 2 : 1;
      longint launch;
      longint capture;
      longint acts;

      // An ES launch comes one edge after its slot, so its domain needs a spacing of 2
      do begin
        cfg = corner_draw(modes[i], 0, 0, 3, 1, 2);
        target = -1;
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (!cfg.domain_en[d] || spacing_of(cfg, d) < min_spacing_es) continue;
          if (target < 0) target = d;
        end
      end while (target < 0);

      pl_tb_report::info({"run: ", cfg.describe()});
      env.write_config(cfg);
      env.clear_irqs();
      enter_test_mode();
      model  = env.timing_model(cfg, env.probe.cycle + 100);
      window = model.events[1];
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (!cfg.domain_en[d] || spacing_of(cfg, d) < min_spacing_es) continue;
        if (round == 0 ? window.offset[d] < window.offset[target] :
              window.offset[d] > window.offset[target])
          target = d;
      end
      launch = longint'(window.window_start + int'(window.offset[target]));
      if (modes[i] == MODE_ES) launch++;
      capture =
          longint'(window.window_start + int'(window.offset[target] + spacing_of(cfg, target)));
      acts = launch + longint'($urandom_range(int'(capture - launch) - 1, 0));

      model = env.new_model(cfg);
      model.start_cycle = env.probe.cycle + 24;
      aborts.push_back(model.start_cycle + 1 + acts - 2);
      pl_tb_report::info($sformatf(
                         "ABORT acting in run cycle %0d, domain %0d launches in %0d and captures in %0d",
                         acts,
                         target,
                         launch,
                         capture
                         ));
      env.run(model, cfg, .aborts(aborts));
      pl_tb_report::check(model.aborted && model.abort_case == 2, $sformatf(
                          "the model should finish the window: aborted %0d case %0d",
                          model.aborted,
                          model.abort_case
                          ));
      check_events(model, model.start_cycle + 1 + acts);
    end
  end
endtask

// ABORT acting in every cycle of pattern 1 at L 8. The demonstrator chains are masked, or
// without a mask unit left unknown, so the sweep checks timing and the model chains only.
task automatic corner_abort_sweep();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  bit demo_saved = env.demo_masked;
  int unsigned chain_len = 8;
  int unsigned runs = 0;
  int unsigned gap_saved = env.apb.max_gap;
  env.demo_masked = env.mask_en;
  env.apb.max_gap = 0;
  if (env.mask_en) pl_tb_report::info("demonstrator chains masked");
  else pl_tb_report::info("no mask unit: demonstrator responses unknown, signatures not checked");

  foreach (modes[i]) begin
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build, no sweep in it", modes[i].name()));
      continue;
    end
    for (int divider = 1; divider <= 2; divider++) begin
      pl_tb_cfg cfg = corner_draw(modes[i], divider, chain_len, 2, 1, 2);
      pl_tb_model model;
      longint first;
      longint last;

      pl_tb_report::info({"sweep: ", cfg.describe()});
      env.write_config(cfg);
      enter_test_mode();
      model = env.timing_model(cfg, env.probe.cycle + 100);
      first = longint'(model.events[0].next_load);
      last  = longint'(model.events[1].next_load);

      for (longint acts = first; acts <= last; acts++) begin
        longint unsigned aborts[$];
        env.clear_irqs();
        model = env.new_model(cfg);
        model.start_cycle = env.probe.cycle + 24;
        if (!env.mask_en) begin
          model.demo_mode = DEMO_UNKNOWN;
          model.allow_unmasked_x = 1'b1;
        end
        aborts.push_back(model.start_cycle + 1 + acts - 2);
        env.run(model, cfg, .aborts(aborts), .x_run(!env.mask_en));
        pl_tb_report::check(model.aborted, $sformatf(
                            "the model did not take an ABORT acting in run cycle %0d", acts));
        check_events(model, model.start_cycle + 1 + acts);
        if (!env.mask_en) check_abort_registers(model);
        runs++;
      end
    end
  end
  pl_tb_report::info($sformatf("%0d aborted runs", runs));
  env.demo_masked = demo_saved;
  env.apb.max_gap = gap_saved;
endtask

// End registers of an aborted run whose signatures carry unknown bits
task automatic check_abort_registers(pl_tb_model model);
  bit [31:0] word;
  bit [63:0] wide;
  env.apb.read_ok(REG_STATUS, word);
  pl_tb_report::check(word == model.status_end, $sformatf(
                      "STATUS expected %h seen %h", model.status_end, word));
  env.apb.read_ok(REG_PATTERN, word);
  pl_tb_report::check(word == model.pattern_end, $sformatf(
                      "PATTERN expected %0d seen %0d", model.pattern_end, word));
  env.apb.read64(REG_CYCLES_LO, wide);
  pl_tb_report::check(wide == model.run_cycles, $sformatf(
                      "CYCLES expected %0d seen %0d", model.run_cycles, wide));
  env.apb.read_ok(REG_IRQ_STATUS, word);
  pl_tb_report::check(word == 32'(model.irq_status_end), $sformatf(
                      "IRQ_STATUS expected %h seen %h", model.irq_status_end, word));
endtask

// Launch-on-shift at divider 1, stagger off and on, equal and unequal spacings
task automatic corner_los_d1();
  corner_los_case_t cases[$];

  // Spacings 1, 3, 2 staggered give slots 10, 0, 6, and the 4, 4 pair gives overhead 12
  cases = '{
      '{4'b0011, 2, 2, 1, 1, 1'b0},
      '{4'b0011, 2, 2, 1, 1, 1'b1},
      '{4'b0111, 1, 3, 2, 1, 1'b0},
      '{4'b0111, 1, 3, 2, 1, 1'b1},
      '{4'b1111, 1, 1, 1, 1, 1'b1},
      '{4'b1111, 2, 1, 1, 1, 1'b1},
      '{4'b1111, 2, 2, 1, 1, 1'b0},
      '{4'b0110, 1, 4, 4, 1, 1'b1}
  };

  foreach (cases[i]) begin
    pl_tb_cfg   cfg = corner_base(MODE_LOS);
    pl_tb_model model;
    err_code_e  code;
    if (!env.mask_en && cases[i].domain_en[3]) continue;
    set_domains(cfg, cases[i].domain_en, cases[i].p0, cases[i].p1, cases[i].p2, cases[i].p3,
                cases[i].stagger);
    cfg.divider = 1;
    cfg.pattern_count = 3;
    cfg.interval_len = 2;
    cfg.compare = 1;
    cfg.se_settle = 3'($urandom_range(min_spacing(cfg) - 1, 0));
    cfg.post_randomize();
    while (cfg.se_settle != 0 && env.check_cfg(cfg) != ERR_NONE) cfg.se_settle--;
    code = env.check_cfg(cfg);
    pl_tb_report::check(code == ERR_NONE, $sformatf(
                        "LOS case %0d refused by the model with %s", i, code.name()));
    checked_run(cfg, model);
    pl_tb_report::check(model.start_error == ERR_NONE && model.pass_end, $sformatf(
                        "LOS case %0d should run and pass", i));
    check_events(model);
    check_overhead(model, cfg, cfg_overhead(cfg));
  end
endtask

// A disabled domain between enabled ones takes no slot and still shifts
task automatic corner_stagger_disabled();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build", modes[i].name()));
      continue;
    end
    for (int round = 0; round < 2; round++) begin
      pl_tb_cfg cfg = corner_base(modes[i]);
      pl_tb_model model;
      int unsigned offsets[NUM_DOMAINS];
      bit [3:0] domain_en;
      int hu_rises[NUM_DOMAINS];

      // Domain 2 off in the first, domain 1 (the widest) off in the second
      if (round == 0) begin
        domain_en = 4'b1011;
        set_domains(cfg, domain_en, 2, 1, 1, 1, 1'b1);
        offsets = '{0, 4, 0, 6};
      end else begin
        domain_en = 4'b1101;
        set_domains(cfg, domain_en, 1, 3, 2, 1, 1'b1);
        offsets = '{4, 0, 0, 6};
      end
      // Without a mask unit domain 3 and its X chains stay off, which moves the slots:
      // spacings 2 and 1 need edges 2 apart, so the second domain launches in slot 4
      if (!env.mask_en) begin
        pl_tb_report::info("no mask unit, so domain 3 stays off");
        cfg.domain_en[3] = 1'b0;
        offsets = (round == 0) ? '{0, 4, 0, 0} : '{4, 0, 0, 0};
      end
      cfg.divider = 4'($urandom_range(3, 1));
      cfg.se_settle = 0;
      cfg.hu_settle = 0;
      cfg.pattern_count = 2;
      cfg.interval_len = 1;
      cfg.compare = 1;
      cfg.post_randomize();
      checked_run(cfg, model);
      pl_tb_report::check(model.start_error == ERR_NONE && model.pass_end, $sformatf(
                          "%s with domains %b should run and pass", modes[i].name(), domain_en));
      check_events(model);
      check_overhead(model, cfg, cfg_overhead(cfg));
      check_slots(model, offsets, env.mask_en ? 8 : 6);

      // Hold update rises once per V1 update and at the end, and once more per launch
      if (modes[i] != MODE_ES) continue;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        hu_rises[d] = 0;
        for (longint c = model.abs_cycle(1); c <= model.end_cycle; c++)
        if (hu_rose(c, d)) hu_rises[d]++;
        pl_tb_report::check(hu_rises[d] == int'(cfg.pattern_count) * (cfg.domain_en[d] ? 2 : 1) + 1,
                            $sformatf(
                            "domain %0d has %0d hold-update rises at the cells", d, hu_rises[d]));
      end
    end
  end
endtask

// Settle one below the smallest enabled spacing runs, equal to it is refused
task automatic corner_settle_bounds();
  launch_mode_e modes[2] = '{MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    err_code_e code = (modes[i] == MODE_LOS) ? ERR_SE_SETTLE : ERR_HU_SETTLE;
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build", modes[i].name()));
      continue;
    end
    for (int smallest = 1; smallest <= 4; smallest++) begin
      for (int settle = smallest - 1; settle <= smallest; settle++) begin
        pl_tb_cfg cfg = corner_base(modes[i]);
        pl_tb_model model;
        int usable = env.mask_en ? NUM_DOMAINS : NUM_DOMAINS - 1;
        int low = $urandom_range(usable - 1, 0);
        int off = (low + 1 + $urandom_range(usable - 2, 0)) % usable;
        env.set_deadline(20000);

        // One enabled domain at the smallest spacing, one disabled domain at spacing 1
        for (int d = 0; d < NUM_DOMAINS; d++)
        cfg.spacing_m1[d] = 2'($urandom_range(3, smallest - 1));
        cfg.spacing_m1[low] = 2'(smallest - 1);
        cfg.domain_en = env.mask_en ? 4'hf : 4'h7;
        if (smallest > 1) begin
          cfg.domain_en[off]  = 1'b0;
          cfg.spacing_m1[off] = 0;
        end
        cfg.stagger = 1'b0;
        cfg.divider = 4'($urandom_range(3, 2));
        cfg.se_settle = (modes[i] == MODE_LOS) ? 3'(settle) : 3'($urandom_range(1, 0));
        cfg.hu_settle = (modes[i] == MODE_ES) ? 3'(settle) : 3'($urandom_range(7, 0));
        cfg.pattern_count = 2;
        cfg.interval_len = 2;
        cfg.compare = 1;
        cfg.post_randomize();
        if (modes[i] == MODE_ES && settle < smallest) begin
          while (env.check_cfg(cfg) == ERR_OVERHEAD && cfg.divider < 8) cfg.divider++;
        end

        pl_tb_report::info(
            $sformatf(
            "%s settle %0d, smallest enabled spacing %0d", modes[i].name(), settle, smallest));
        if (settle < smallest) begin
          checked_run(cfg, model);
          pl_tb_report::check(model.start_error == ERR_NONE && model.pass_end, $sformatf(
                              "settle %0d below spacing %0d should run, model code %h",
                              settle,
                              smallest,
                              model.start_error
                              ));
          check_events(model);
        end else begin
          env.write_config(cfg);
          env.clear_irqs();
          enter_test_mode();
          model = env.new_model(cfg);
          model.start_cycle = env.probe.cycle + 40;
          env.run(model, cfg);
          pl_tb_report::check(model.start_error == code, $sformatf(
                              "settle %0d at spacing %0d: model code %h, expected %h",
                              settle,
                              smallest,
                              model.start_error,
                              code
                              ));
        end
      end
    end
  end
endtask

// Overhead of exactly 12 runs with the model's cycle count, and 13 is refused
task automatic corner_overhead();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build", modes[i].name()));
      continue;
    end
    for (int unsigned target = 12; target <= 13; target++) begin
      pl_tb_cfg cfg;
      pl_tb_model model;
      err_code_e want = (target == 12) ? ERR_NONE : ERR_OVERHEAD;
      bit found = 1'b0;
      env.set_deadline(20000);

      cfg = corner_base(modes[i]);
      cfg.pattern_count = 2;
      cfg.interval_len = 1;
      cfg.post_randomize();
      for (int tries = 0; tries < 50000 && !found; tries++) begin
        cfg.domain_en = 4'($urandom_range(env.mask_en ? 15 : 7, 1));
        foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 2'($urandom_range(3, 0));
        cfg.stagger = 1'($urandom_range(1, 0));
        cfg.divider = 4'($urandom_range(3, 1));
        cfg.se_settle = 3'($urandom_range(7, 0));
        cfg.hu_settle = 3'($urandom_range(7, 0));
        found = cfg_overhead(cfg) == target && env.check_cfg(cfg) == want;
      end
      if (!found) begin
        pl_tb_report::error(
            $sformatf("no %s configuration with overhead %0d found", modes[i].name(), target));
        continue;
      end

      pl_tb_report::info($sformatf("%s with overhead %0d", modes[i].name(), target));
      if (target == 12) begin
        checked_run(cfg, model);
        pl_tb_report::check(model.start_error == ERR_NONE, "overhead 12 must be accepted");
        check_events(model);
        check_overhead(model, cfg, 12);
      end else begin
        env.write_config(cfg);
        env.clear_irqs();
        enter_test_mode();
        model = env.new_model(cfg);
        model.start_cycle = env.probe.cycle + 40;
        env.run(model, cfg);
        pl_tb_report::check(model.start_error == ERR_OVERHEAD, $sformatf(
                            "overhead 13: model code %h", model.start_error));
      end
    end
  end
endtask

// A short last interval closed by the final unload, with a wrong checkpoint
task automatic corner_short_interval();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    pl_tb_cfg cfg;
    pl_tb_model model;
    bit [63:0] values[$];
    bit [31:0] word;
    int unsigned patterns = (i == 0) ? 7 : 5;
    int unsigned interval = (i == 0) ? 3 : 4;
    int unsigned last = (patterns + interval - 1) / interval - 1;
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build", modes[i].name()));
      continue;
    end

    cfg = corner_draw(modes[i], $urandom_range(2, 1), 0, patterns, -1, 1);
    cfg.interval_len = 16'(interval);
    cfg.compare = 1;
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    env.expected_sigs(cfg);
    values = env.sig_values;
    pl_tb_report::check(
        values.size() == int'(last) + 1, $sformatf(
        "the model gives %0d signatures for N %0d and IL %0d", values.size(), patterns, interval));
    values[last] ^= 64'h1 << $urandom_range(63, 0);
    env.write_checkpoints(values);
    enter_test_mode();

    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    env.run(model, cfg);

    // Expected from the planted checkpoint alone
    pl_tb_report::check(model.fail_end && !model.pass_end, "the model should end with FAIL");
    pl_tb_report::check(
        env.probe.fail && !env.probe.pass && env.probe.done, $sformatf(
        "o_done %0d o_pass %0d o_fail %0d", env.probe.done, env.probe.pass, env.probe.fail));
    env.apb.read_ok(REG_RESULT, word);
    pl_tb_report::check(
        word[RES_FAIL_COUNT_LSB+:6] == 1 && word[RES_FIRST_FAIL_VALID] &&
          word[RES_FIRST_FAIL_LSB+:5] == 5'(last) && word[RES_INTERVAL_LSB+:5] == 5'(last),
        $sformatf("RESULT %h, expected interval %0d as the only failing and the last", word, last));
    env.apb.read_ok(REG_STATUS, word);
    pl_tb_report::check(word[STAT_DONE] && word[STAT_FAIL] && !word[STAT_PASS], $sformatf(
                        "STATUS %h after a failing run", word));
  end
endtask

// Reset asserted between a launch and its capture
task automatic corner_reset_capture();
  launch_mode_e modes[3] = '{MODE_LOC, MODE_LOS, MODE_ES};
  foreach (modes[i]) begin
    pl_tb_cfg cfg;
    pl_tb_model model;
    pl_tb_event_t window;
    longint reset_cycle;
    int target = -1;
    bit [31:0] word;
    bit slverr;
    longint unsigned access;
    int unsigned cycles = $urandom_range(3, 1);
    if (!mode_built(modes[i])) begin
      pl_tb_report::info($sformatf("%s is not in this build", modes[i].name()));
      continue;
    end

    cfg = corner_draw(modes[i], 0, 0, 3, 1, 2);
    env.write_config(cfg);
    env.clear_irqs();
    enter_test_mode();
    model  = env.timing_model(cfg, env.probe.cycle + 24);
    window = model.events[1];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cfg.domain_en[d] && (target < 0 || spacing_of(cfg, d) > spacing_of(cfg, target)))
        target = d;
    end

    // First reset cycle after the launch slot, no later than the capture
    reset_cycle = model.abs_cycle(
        window.window_start + int'(window.offset[target]) + 1 + $urandom_range(
            spacing_of(cfg, target) - 1, 0)
    );
    pl_tb_report::info($sformatf(
                       "reset from cycle %0d, domain %0d launches in %0d: %s",
                       reset_cycle,
                       target,
                       model.abs_cycle(
                           window.window_start + int'(window.offset[target])
                       ),
                       cfg.describe()
                       ));

    env.set_deadline(reset_cycle - longint'(env.probe.cycle) + 400);
    env.probe.mode = launch_mode_e'(cfg.mode);
    env.probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
    env.probe.se_settle = cfg.se_settle;
    env.probe.hu_settle = cfg.hu_settle;
    env.probe.abort_seen = 1'b0;
    env.monitor.start(model.start_cycle + 1);
    env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, model.start_cycle);

    // Sample the gate enables three times a cycle, because a change between edges would cut a pulse
    corner_sampling = 1'b1;
    corner_glitches = 0;
    fork
      begin
        while (corner_sampling) begin
          bit [3:0] early;
          bit [3:0] middle;
          @(posedge env.probe.clk);
          #(DRIVE_DELAY);
          early = env.probe.gate_en;
          @(negedge env.probe.clk);
          middle = env.probe.gate_en;
          #(CLK_PERIOD / 2 - DRIVE_DELAY);
          if (early != middle || middle != env.probe.gate_en) corner_glitches++;
        end
      end
    join_none

    env.wait_until(reset_cycle - 2);
    env.reset(cycles);
    corner_sampling = 1'b0;
    env.monitor.stop();
    pl_tb_report::check(
        corner_glitches == 0, $sformatf(
        "gate enables changed between clock edges %0d times in the run and reset", corner_glitches
        ));
    env.scoreboard.compare_cycles(model, env.monitor, model.start_cycle + 1, reset_cycle - 1);
    begin
      pl_tb_cycle_t first = seen_at(reset_cycle);
      pl_tb_report::check(first.gate_en == 4'hf && first.se_cell == 4'h0 && first.hu_cell == 4'hf,
                          $sformatf(
                          "first reset cycle %0d: gate %b se_cell %b hu_cell %b",
                          reset_cycle,
                          first.gate_en,
                          first.se_cell,
                          first.hu_cell
                          ));
    end

    env.apb.read_ok(REG_STATUS, word);
    pl_tb_report::check(word == 0, $sformatf("STATUS %h after a reset", word));
    env.apb.read_ok(REG_TEST_MODE, word);
    pl_tb_report::check(word == 0, $sformatf("TEST_MODE %h after a reset", word));

    cfg = corner_draw(modes[i], 0, 0, 1, -1, 1);
    cfg.compare = 1;
    checked_run(cfg, model);
  end
endtask

// Test mode cleared while BUSY, in a shift, in a capture window and in the ES V1 update
task automatic corner_tm_exit();
  corner_place_e places[5] = '{IN_SHIFT, IN_CAPTURE, IN_V1_PORT, IN_V1_CELLS, IN_ES_CAPTURE};
  if (env.se_pipe_stages != 2 || env.hu_pipe_stages != 2)
    pl_tb_report::info(
        $sformatf("pipeline depths %0d/%0d instead of 2", env.se_pipe_stages, env.hu_pipe_stages));

  foreach (places[i]) begin
    launch_mode_e mode = (places[i] == IN_SHIFT || places[i] == IN_CAPTURE) ? MODE_LOC : MODE_ES;
    pl_tb_cfg cfg = corner_base(mode);
    pl_tb_model model;
    pl_tb_model_tm tm;
    pl_tb_event_t window;
    pl_tb_load_t load;
    longint acts;
    longint exit_access;
    longint busy_end;
    longint last;
    longint unsigned access;
    int unsigned depth = env.pipe_depth();
    int unsigned settle = 3;
    bit [31:0] word;
    bit slverr;
    err_code_e code;
    if (!mode_built(mode)) begin
      pl_tb_report::info($sformatf("%s is not in this build", mode.name()));
      continue;
    end

    if (mode == MODE_LOC) begin
      set_domains(cfg, 4'hf, 1, 2, 1, 1, 1'b0);
      cfg.divider = 2;
    end else begin
      set_domains(cfg, 4'hf, 4, 4, 4, 4, 1'b0);
      cfg.divider = 3;
    end
    if (!env.mask_en) cfg.domain_en[3] = 1'b0;
    cfg.se_settle = 3'(settle);
    cfg.hu_settle = 3'(settle);
    cfg.pattern_count = 3;
    cfg.interval_len = 1;
    cfg.compare = 0;
    cfg.post_randomize();
    code = env.check_cfg(cfg);
    pl_tb_report::check(code == ERR_NONE, $sformatf(
                        "test-mode exit configuration refused by the model with %s", code.name()));
    pl_tb_report::info({"run: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    enter_test_mode();

    model  = env.timing_model(cfg, env.probe.cycle + 100);
    window = model.events[1];
    load   = model.loads[(mode==MODE_ES)?2 : 1];
    case (places[i])
      IN_SHIFT:
      acts = longint'(load.start + int'(cfg.chain_len) / 2 * int'(cfg.divider)) +
            longint'($urandom_range(1, 0));
      IN_CAPTURE, IN_ES_CAPTURE:
      acts = longint'(window.window_start + $urandom_range(int'(window.window) - 1, 0));
      IN_V1_PORT:
      acts = longint'(load.start + (int'(cfg.chain_len) - 1) * int'(cfg.divider) + 1) -
            longint'(env.hu_pipe_stages);
      default: acts = longint'(load.start + (int'(cfg.chain_len) - 1) * int'(cfg.divider) + 1);
    endcase

    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    exit_access = model.start_cycle + 1 + acts - 2;
    model.add_abort(exit_access);
    model.predict();
    busy_end = model.end_cycle;
    last = busy_end + longint'(depth + settle) + 16;
    tm = new(env.se_pipe_stages, env.hu_pipe_stages);
    tm.add(1'b1, 0, 0);
    tm.add_exit_after_run(busy_end, settle);
    pl_tb_report::info($sformatf(
                       "%s: TEST_MODE cleared in cycle %0d, acting in run cycle %0d, BUSY clears in %0d",
                       places[i].name(),
                       exit_access,
                       acts,
                       busy_end
                       ));

    env.set_deadline(last - longint'(env.probe.cycle) + 200);
    env.probe.mode = launch_mode_e'(cfg.mode);
    env.probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
    env.probe.se_settle = cfg.se_settle;
    env.probe.hu_settle = cfg.hu_settle;
    env.probe.abort_seen = 1'b0;
    env.monitor.start(model.start_cycle + 1);
    env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, model.start_cycle);

    // Checker knobs follow the exit sequence
    fork
      begin
        env.wait_until(busy_end);
        env.probe.tm_on = 1'b0;
        env.wait_until(busy_end + longint'(depth + settle));
        env.probe.tm_functional = 1'b1;
      end
    join_none

    env.apb.write(REG_TEST_MODE, 32'h0, slverr, access, exit_access);
    env.probe.abort_seen = 1'b1;
    pl_tb_report::check(!slverr, "TEST_MODE write while BUSY got PSLVERR");

    // STATUS just before BUSY clears, after it and once the gates are back
    env.apb.read(REG_STATUS, word, slverr, access, busy_end - 1);
    pl_tb_report::check(word[STAT_BUSY] && word[STAT_TM_ACTIVE] && word[STAT_TM_READY], $sformatf(
                        "STATUS %h in cycle %0d, one before BUSY clears", word, busy_end - 1));
    env.apb.read(REG_STATUS, word, slverr, access, busy_end + 2);
    pl_tb_report::check(
        !word[STAT_BUSY] && word[STAT_ABORTED] && word[STAT_TM_ACTIVE] && !word[STAT_TM_READY],
        $sformatf("STATUS %h in cycle %0d of the exit", word, busy_end + 2));
    env.apb.read(REG_STATUS, word, slverr, access, busy_end + longint'(depth + settle));
    pl_tb_report::check(
        !word[STAT_TM_ACTIVE] && !word[STAT_TM_READY], $sformatf(
        "STATUS %h in cycle %0d, when the exit ends", word, busy_end + longint'(depth + settle)));

    env.wait_until(last + 1);
    env.monitor.stop();
    env.test_mode = 1'b0;
    env.active_settle = settle;

    // Run model up to the end of BUSY, test-mode model after it
    env.scoreboard.compare_cycles(model, env.monitor, model.start_cycle + 1, busy_end - 1);
    env.scoreboard.compare_channels(model, env.monitor, model.start_cycle + 1, last);
    env.scoreboard.compare_strobes(model, env.monitor, busy_end - 1);
    env.scoreboard.compare_sigs(model, env.monitor);
    env.scoreboard.compare_status(model, env.monitor, last);
    for (longint c = busy_end; c <= last; c++) begin
      pl_tb_cycle_t now = seen_at(c);
      pl_tb_report::check(now.gate_en == tm.gate_en(c) && now.scan_en == tm.scan_en(c
                          ) && now.se_cell == tm.se_cell(c
                          ) && now.hold_update == 4'hf && now.hu_cell == 4'hf, $sformatf(
                          "cycle %0d of the exit: gate %b scan_en %b se_cell %b hold_update %b hu_cell %b, expected %b %b %b 1111 1111",
                          c,
                          now.gate_en,
                          now.scan_en,
                          now.se_cell,
                          now.hold_update,
                          now.hu_cell,
                          tm.gate_en(
                              c
                          ),
                          tm.scan_en(
                              c
                          ),
                          tm.se_cell(
                              c
                          )
                          ));
    end
    check_events(model, model.abort_act, busy_end + longint'(depth + settle) - 1);

    model.status_end[STAT_TM_ACTIVE] = 1'b0;
    model.status_end[STAT_TM_READY]  = 1'b0;
    env.check_end_registers(model);
  end
endtask
