// Testbench environment: drivers, monitor, scoreboard and the common run steps

// A read through the TDR, with the i_clk cycle of its take
typedef struct {
  longint unsigned take;
  bit [11:0]       addr;
  bit [31:0]       data;
} pl_tb_tdr_read_t;

typedef struct {
  longint unsigned cycle;
  bit [31:0]       cfg_mode;
  bit [31:0]       cfg_domain;
  bit [255:0]      static_mask;
  bit              stage;
} pl_tb_apply_req_t;

class pl_tb_env;

  // Build of the block under test
  bit hold_latch_en;
  bit decomp_en;
  bit mask_en;
  int unsigned se_pipe_stages;
  int unsigned hu_pipe_stages;
  bit demo_masked = 1'b0;

  virtual pl_tb_probe_if probe;
  pl_tb_apb_driver apb;
  pl_tb_chan_random chan_source;
  pl_tb_chan_driver chan;
  pl_tb_tap tap;
  pl_tb_monitor monitor;
  pl_tb_scoreboard scoreboard;

  // What the testbench knows of the block's state
  bit test_mode = 1'b0;
  int unsigned active_settle = 0;
  bit [31:0] irq_enable = '0;
  bit [63:0] last_sig = '0;
  bit [4:0] last_interval = '0;
  bit [31:0] last_status = '0;
  bit [31:0] last_pattern = '0;
  pl_tb_tdr_read_t tdr_reads[$];
  bit [63:0] checkpoint[CHECKPOINT_DEPTH];
  bit checkpoint_written[CHECKPOINT_DEPTH];

  localparam longint unsigned RUN_TAIL = 16;

  function new(virtual pl_tb_probe_if probe, virtual pl_tb_apb_if apb_vif,
               virtual pl_tb_chan_if chan_vif, virtual pl_tb_tdr_if tdr_vif, bit hold_latch_en,
               bit decomp_en, bit mask_en, int unsigned se_pipe_stages,
               int unsigned hu_pipe_stages);
    this.probe = probe;
    this.hold_latch_en = hold_latch_en;
    this.decomp_en = decomp_en;
    this.mask_en = mask_en;
    this.se_pipe_stages = se_pipe_stages;
    this.hu_pipe_stages = hu_pipe_stages;
    apb = new(apb_vif, probe);
    chan_source = new($urandom);
    chan = new(chan_vif, probe, chan_source);
    tap = new(tdr_vif, probe);
    monitor = new(probe, chan_vif);
    scoreboard = new();
    foreach (checkpoint_written[k]) checkpoint_written[k] = 1'b0;
  endfunction

  function int unsigned pipe_depth();
    return (se_pipe_stages > hu_pipe_stages) ? se_pipe_stages : hu_pipe_stages;
  endfunction

  function pl_tb_cfg new_cfg();
    pl_tb_cfg cfg = new();
    cfg.hold_latch_en = hold_latch_en;
    cfg.decomp_en = decomp_en;
    cfg.mask_en = mask_en;
    cfg.mask_demo = demo_masked;
    return cfg;
  endfunction

  // Draw until the model's own check accepts the configuration
  function void randomize_valid(pl_tb_cfg cfg, bit ignore_build = 1'b0);
    for (int tries = 0; tries < 200; tries++) begin
      if (!cfg.randomize()) $fatal(1, "configuration randomization failed");
      if (check_cfg(cfg, ignore_build) == ERR_NONE) return;
    end
    $fatal(1, "no accepted configuration in 200 draws");
  endfunction

  // Ignoring the build lets a launch mode through that this build refuses
  function err_code_e check_cfg(pl_tb_cfg cfg, bit ignore_build = 1'b0);
    pl_tb_run_t run = pl_tb_model_cfg::decode_run(
        cfg.mode_word(),
        32'(cfg.chain_len),
        32'(cfg.pattern_count),
        32'(cfg.interval_len),
        cfg.seed[31:0],
        cfg.seed[63:32]
    );
    pl_tb_pat_t pat = pl_tb_model_cfg::decode_pat(
        cfg.mode_word(), cfg.domain_word(), cfg.static_mask, mask_en
    );
    if (ignore_build) return pl_tb_model_cfg::check(run, pat, 1'b1, decomp_en, mask_en, 1'b0);
    return pl_tb_model_cfg::check(run, pat, hold_latch_en, decomp_en, mask_en, 1'b0);
  endfunction

  task automatic next_cycle();
    @(posedge probe.clk);
    #(DRIVE_DELAY);
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (probe.cycle < cycle) next_cycle();
  endtask

  function void set_deadline(longint unsigned cycles_from_now);
    probe.deadline = probe.cycle + cycles_from_now;
  endfunction

  // Reset with its port checks; the first access lands in the first cycle PREADY allows
  task automatic reset(int unsigned cycles, bit check_ports = 1'b1);
    longint unsigned release_cycle;
    bit [31:0] id;
    bit slverr;
    longint unsigned access = 0;

    next_cycle();
    probe.rst_n = 1'b0;
    release_cycle = probe.cycle + cycles;
    test_mode = 1'b0;
    active_settle = 0;
    last_sig = '0;
    last_interval = '0;
    last_status = '0;
    last_pattern = '0;
    probe.tm_on = 1'b0;
    probe.abort_seen = 1'b1;

    while (probe.cycle < release_cycle + 1) begin
      next_cycle();
      if (probe.cycle == release_cycle) probe.rst_n = 1'b1;
      probe.tm_functional = 1'b1;
      @(negedge probe.clk);
      if (!check_ports) continue;
      pl_tb_report::check(
          !apb.vif.pready, $sformatf(
          "PREADY high in cycle %0d, reset released in cycle %0d", probe.cycle, release_cycle));
      if (probe.cycle <= release_cycle) check_reset_outputs(probe.cycle);
    end

    if (check_ports) begin
      fork
        begin
          @(negedge probe.clk);
          pl_tb_report::check(
              !apb.vif.pready, $sformatf(
              "PREADY high in cycle %0d, reset released in cycle %0d", probe.cycle, release_cycle));
        end
      join_none
      apb.transfer(1'b0, REG_ID, '0, id, slverr, access, release_cycle + 3);
      pl_tb_report::check(
          access == release_cycle + 3, $sformatf(
          "first access after reset in cycle %0d, expected %0d", access, release_cycle + 3));
      pl_tb_report::check(id == BLOCK_ID && !slverr, $sformatf(
                          "ID read in the first cycle after reset gave %h slverr %0d", id, slverr));
    end else begin
      repeat (3) next_cycle();
    end
  endtask

  // Called at a falling edge inside a reset cycle
  function void check_reset_outputs(longint unsigned cycle);
    bit ok = probe.gate_en == 4'hf && probe.scan_en == 4'h0 && probe.hold_update == 4'hf
        && probe.se_cell == 4'h0 && probe.hu_cell == 4'hf && probe.chain_si == '0
        && !probe.done && !probe.pass && !probe.fail && !probe.irq && !probe.sig_valid
        && probe.sig_index == '0 && probe.sig_value == '0 && monitor.chan.chan_out == '0
        && !monitor.chan.out_valid && !monitor.chan.in_strobe;
    pl_tb_report::check(ok, $sformatf(
                        "reset values in cycle %0d: gate %b se %b hu %b cells %b/%b done %b pass %b fail %b irq %b sig_valid %b",
                        cycle,
                        probe.gate_en,
                        probe.scan_en,
                        probe.hold_update,
                        probe.se_cell,
                        probe.hu_cell,
                        probe.done,
                        probe.pass,
                        probe.fail,
                        probe.irq,
                        probe.sig_valid
                        ));
  endfunction

  // Test-mode switch while idle, with the entry and exit timing checked
  task automatic set_test_mode(bit on);
    bit [31:0] status;
    bit slverr;
    longint unsigned a;
    longint unsigned ready;
    longint unsigned unused;

    apb.write(REG_TEST_MODE, 32'(on), slverr, a);
    pl_tb_report::check(!slverr, "TEST_MODE write got PSLVERR");
    ready = a + 2 + pipe_depth() + active_settle;
    if (on) begin
      wait_until(a + 2);
      probe.tm_functional = 1'b0;
      probe.tm_on = 1'b1;
      if ($urandom_range(1, 0) == 1 && ready - 1 >= probe.cycle + 2) begin
        apb.read(REG_STATUS, status, slverr, unused, ready - 1);
        pl_tb_report::check(!status[STAT_TM_READY] && status[STAT_TM_ACTIVE], $sformatf(
                            "STATUS %h in cycle %0d, one before TM_READY is due", status, ready - 1
                            ));
        do
        apb.read_ok(REG_STATUS, status);
        while (!status[STAT_TM_READY] && probe.cycle < ready + 50);
      end else if (ready >= probe.cycle + 2) begin
        apb.read(REG_STATUS, status, slverr, unused, ready);
      end else begin
        do
        apb.read_ok(REG_STATUS, status);
        while (!status[STAT_TM_READY] && probe.cycle < ready + 50);
      end
      pl_tb_report::check(status[STAT_TM_READY] && status[STAT_TM_ACTIVE], $sformatf(
                          "STATUS %h at or after cycle %0d, TM_READY due", status, ready));
    end else begin
      probe.tm_on = 1'b0;
      fork
        begin
          wait_until(ready);
          probe.tm_functional = 1'b1;
        end
      join_none
      wait_until(ready - 1);
      @(negedge probe.clk);
      pl_tb_report::check(
          probe.gate_en == 4'h0, $sformatf(
          "gate enables %b in cycle %0d, the last cycle of the exit", probe.gate_en, probe.cycle));
      apb.read(REG_STATUS, status, slverr, unused, ready + 1);
      pl_tb_report::check(monitor_gate_at(ready) == 4'hf, $sformatf(
                          "gate enables not high in cycle %0d after the exit", ready));
      pl_tb_report::check(!status[STAT_TM_READY] && !status[STAT_TM_ACTIVE], $sformatf(
                          "STATUS %h after the exit", status));
    end
    test_mode = on;
  endtask

  // The gate enables of one recent cycle, sampled by a side thread
  bit [3:0] gate_history[longint unsigned];

  task automatic watch_gates();
    forever begin
      @(negedge probe.clk);
      gate_history[probe.cycle] = probe.gate_en;
      if (gate_history.exists(probe.cycle - 64)) gate_history.delete(probe.cycle - 64);
    end
  endtask

  function bit [3:0] monitor_gate_at(longint unsigned cycle);
    return gate_history.exists(cycle) ? gate_history[cycle] : 4'bx;
  endfunction

  // Staged registers in random order
  task automatic write_config(pl_tb_cfg cfg);
    bit [11:0] addr[$];
    bit [31:0] data[$];
    addr = {
      REG_CFG_MODE,
      REG_CFG_DOMAIN,
      REG_CFG_CHAIN,
      REG_CFG_PATTERNS,
      REG_CFG_INTERVAL,
      REG_CFG_SEED_LO,
      REG_CFG_SEED_HI
    };
    data = {
      cfg.mode_word(),
      cfg.domain_word(),
      32'(cfg.chain_len),
      32'(cfg.pattern_count),
      32'(cfg.interval_len),
      cfg.seed[31:0],
      cfg.seed[63:32]
    };
    for (int w = 0; w < STATIC_MASK_WORDS; w++) begin
      addr.push_back(REG_STATIC_MASK0 + 12'(4 * w));
      data.push_back(cfg.static_mask[32*w+:32]);
    end
    for (int i = addr.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i, 0);
      bit [11:0] a = addr[i];
      bit [31:0] d = data[i];
      addr[i] = addr[j];
      data[i] = data[j];
      addr[j] = a;
      data[j] = d;
    end
    foreach (addr[i]) apb.write_ok(addr[i], data[i]);
  endtask

  task automatic write_checkpoints(bit [63:0] values[$]);
    pl_tb_report::check(values.size() <= CHECKPOINT_DEPTH, "too many checkpoints");
    foreach (values[k]) begin
      apb.write_ok(REG_CHECKPOINT0 + 12'(8 * k), values[k][31:0]);
      apb.write_ok(REG_CHECKPOINT0 + 12'(8 * k + 4), values[k][63:32]);
      checkpoint[k] = values[k];
      checkpoint_written[k] = 1'b1;
    end
  endtask

  task automatic clear_irqs();
    apb.write_ok(REG_IRQ_STATUS, 32'hf);
    irq_enable = 32'($urandom_range(15, 0));
    apb.write_ok(REG_IRQ_ENABLE, irq_enable);
  endtask

  function pl_tb_model new_model(pl_tb_cfg cfg);
    pl_tb_model model = new(hold_latch_en, decomp_en, mask_en, se_pipe_stages, hu_pipe_stages);
    model.cfg_mode = cfg.mode_word();
    model.cfg_domain = cfg.domain_word();
    model.cfg_chain = 32'(cfg.chain_len);
    model.cfg_patterns = 32'(cfg.pattern_count);
    model.cfg_interval = 32'(cfg.interval_len);
    model.cfg_seed_lo = cfg.seed[31:0];
    model.cfg_seed_hi = cfg.seed[63:32];
    model.static_mask = cfg.static_mask;
    foreach (checkpoint[k]) model.checkpoint[k] = checkpoint[k];
    model.tm_ready = test_mode;
    model.tm_settle = active_settle;
    model.prev_known = 1'b1;
    model.prev_status = last_status;
    model.prev_pattern = last_pattern;
    model.prev_sig = last_sig;
    model.chan = chan_source;
    model.demo_mode = demo_masked ? DEMO_UNKNOWN : DEMO_ORACLE;
    return model;
  endfunction

  // A model for the timeline only; the demonstrator is left unknown so the oracle is not run
  function pl_tb_model timing_model(pl_tb_cfg cfg, longint unsigned start_cycle);
    pl_tb_model model = new_model(cfg);
    model.demo_mode = DEMO_UNKNOWN;
    model.allow_unmasked_x = 1'b1;
    model.tm_ready = 1'b1;
    model.start_cycle = start_cycle;
    model.predict();
    return model;
  endfunction

  // Signatures of a configuration, for the checkpoint table
  bit [63:0] sig_values[$];

  function void expected_sigs(pl_tb_cfg cfg);
    pl_tb_model model = new_model(cfg);
    model.tm_ready = 1'b1;
    model.start_cycle = probe.cycle + 100;
    model.predict();
    sig_values.delete();
    foreach (model.sigs[i]) sig_values.push_back(model.sigs[i].value);
    if (model.start_error == ERR_NONE && sig_values.size() == 0)
      pl_tb_report::error("the model gives no signature for the checkpoint table");
  endfunction

  // START in a planned cycle, with any APPLY and ABORT the test placed; returns when the run
  // has ended and everything the model predicts has been compared
  task automatic run(pl_tb_model model, pl_tb_cfg cfg, pl_tb_apply_req_t applies[$] = {},
                     longint unsigned aborts[$] = {}, int skip_sig = -1, bit mid_run_reads = 1'b1,
                     bit x_run = 1'b0, longint unsigned busy_starts[$] = {},
                     pl_tb_apb_access_t plan[$] = {});
    longint unsigned a = model.start_cycle;
    longint unsigned last;
    bit slverr;
    longint unsigned access;
    bit [31:0] word;

    foreach (applies[i])
      model.add_apply(applies[i].cycle, applies[i].cfg_mode, applies[i].cfg_domain,
                      applies[i].static_mask);
    foreach (aborts[i]) model.add_abort(aborts[i]);
    foreach (busy_starts[i]) model.add_start(busy_starts[i]);
    model.predict();

    // The checkers follow the staged fields even when a START should be refused
    probe.mode = launch_mode_e'(cfg.mode);
    probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
    probe.se_settle = cfg.se_settle;
    probe.hu_settle = cfg.hu_settle;
    probe.abort_seen = 1'b0;

    if (model.start_error != ERR_NONE) begin
      set_deadline(a - probe.cycle + 200);
      check_refused_start(model, a);
      return;
    end

    last = model.end_cycle + RUN_TAIL;
    set_deadline(last - probe.cycle + 200);
    monitor.start(a + 1);

    apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, a);
    pl_tb_report::check(!slverr && access == a, $sformatf("START access in cycle %0d", access));

    // Requests inside the run, in cycle order
    fork
      begin
        foreach (applies[i]) begin
          if (applies[i].stage) stage_apply(applies[i]);
          apb.write(REG_CTRL, 32'h1 << CTRL_APPLY, slverr, access, applies[i].cycle);
        end
      end
      begin
        foreach (aborts[i]) begin
          wait_until(aborts[i] - 2);
          apb.write(REG_CTRL, 32'h1 << CTRL_ABORT, slverr, access, aborts[i]);
          probe.abort_seen = 1'b1;
        end
      end
      begin
        foreach (busy_starts[i]) begin
          apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, busy_starts[i]);
          pl_tb_report::check(!slverr, "START while busy got PSLVERR");
        end
      end
      apb.burst(plan);
    join_none

    if (mid_run_reads && applies.size() == 0 && aborts.size() == 0 && busy_starts.size() == 0 &&
        plan.size() == 0) begin
      longint unsigned when = a + 8 + $urandom_range(int'(model.end_cycle - a - 20), 0);
      if (when + 4 < model.end_cycle) begin
        bit [31:0] hi;
        apb.read(REG_CYCLES_LO, word, slverr, access, when);
        apb.read(REG_CYCLES_HI, hi, slverr, access);
        pl_tb_report::check(
            {hi, word} == 64'(when - a - 1), $sformatf(
            "CYCLES read in cycle %0d gave %0d, run cycle %0d", when, {hi, word}, when - a - 1));
        apb.read(REG_STATUS, word, slverr, access);
        if (access < model.end_cycle)
          pl_tb_report::check(word[STAT_BUSY] && !word[STAT_DONE], $sformatf(
                              "STATUS %h in cycle %0d of a run", word, access));
      end
    end

    wait_until(last + 1);
    monitor.stop();
    if (model.applies.size() != 0) active_settle = settle_of(model.applies[$].cfg_mode);
    else active_settle = (cfg.se_settle > cfg.hu_settle) ? cfg.se_settle : cfg.hu_settle;

    scoreboard.compare_cycles(model, monitor, a + 1, last);
    scoreboard.compare_channels(model, monitor, a + 1, last);
    scoreboard.compare_strobes(model, monitor, last);
    scoreboard.compare_sigs(model, monitor, skip_sig);
    scoreboard.compare_status(model, monitor, last, x_run);
    check_reads('{model}, a + 1, last);
    if (!x_run) check_end_registers(model);
  endtask

  // Cycles in which a TDR request taken in this cycle can be served: two from the synchronizer,
  // one later for a checkpoint read, and each one later again where APB has an access phase
  function void tdr_serve(longint unsigned take, bit [11:0] addr, ref longint unsigned cycles[$]);
    longint unsigned first = take + 3 + ((addr >= REG_CHECKPOINT0) ? 1 : 0);
    cycles.delete();
    for (longint unsigned s = first; s <= first + 1; s++) begin
      longint unsigned served = apb.access_at(s) ? s + 1 : s;
      if (cycles.size() == 0 || cycles[cycles.size()-1] != served) cycles.push_back(served);
    end
  endfunction

  // A STATUS or PATTERN read against the model in one of the given cycles
  function bit read_fits(pl_tb_model model, bit [11:0] addr, longint unsigned cycles[$],
                         bit [31:0] value, output string expected);
    expected = "";
    foreach (cycles[i]) begin
      string one;
      bit ok;
      if (addr == REG_STATUS) begin
        bit [31:0] want = model.status_at(cycles[i]);
        bit [31:0] care = model.status_care(cycles[i]);
        ok  = ((value ^ want) & care) == 0;
        one = (care == '1) ? $sformatf("%h", want) : $sformatf("%h (bits %h)", want, care);
      end else begin
        ok = model.pattern_fits(cycles[i], value, one);
      end
      if (ok) return 1'b1;
      expected = {expected, (i == 0) ? "" : " or ", one, $sformatf(" in cycle %0d", cycles[i])};
    end
    return 1'b0;
  endfunction

  // Every STATUS and PATTERN read through either port in cycles first to last
  function int unsigned read_misses(pl_tb_model model, longint unsigned first,
                                    longint unsigned last, bit report);
    int unsigned misses = 0;
    foreach (apb.log[i]) begin
      pl_tb_apb_access_t access = apb.log[i];
      longint unsigned cycles[$];
      string expected;
      if (access.write || access.slverr || access.cycle < first || access.cycle > last) continue;
      if (access.addr != REG_STATUS && access.addr != REG_PATTERN) continue;
      cycles = '{access.cycle};
      if (report) pl_tb_report::checks++;
      if (read_fits(model, access.addr, cycles, access.data, expected)) continue;
      misses++;
      if (report)
        scoreboard.mismatch("mid-run read", $sformatf(
                            "APB read of %h in cycle %0d gave %h, expected %s",
                            access.addr,
                            access.cycle,
                            access.data,
                            expected
                            ));
    end
    foreach (tdr_reads[i]) begin
      longint unsigned cycles[$];
      string expected;
      if (tdr_reads[i].addr != REG_STATUS && tdr_reads[i].addr != REG_PATTERN) continue;
      tdr_serve(tdr_reads[i].take, tdr_reads[i].addr, cycles);
      if (cycles[0] < first || cycles[cycles.size()-1] > last) continue;
      if (report) pl_tb_report::checks++;
      if (read_fits(model, tdr_reads[i].addr, cycles, tdr_reads[i].data, expected)) continue;
      misses++;
      if (report)
        scoreboard.mismatch("mid-run read", $sformatf(
                            "TDR read of %h taken in cycle %0d gave %h, expected %s",
                            tdr_reads[i].addr,
                            tdr_reads[i].take,
                            tdr_reads[i].data,
                            expected
                            ));
    end
    return misses;
  endfunction

  // The reads are checked against the model that fits best, where a TDR request left the
  // cycle of a request open between several models
  function void check_reads(pl_tb_model models[$], longint unsigned first, longint unsigned last);
    int best = 0;
    int unsigned fewest = 0;
    foreach (models[m]) begin
      int unsigned misses = read_misses(models[m], first, last, 1'b0);
      if (m == 0 || misses < fewest) begin
        fewest = misses;
        best   = m;
      end
    end
    void'(read_misses(models[best], first, last, 1'b1));
  endfunction

  function int unsigned settle_of(bit [31:0] mode_word);
    int unsigned se = mode_word[SE_SETTLE_LSB+:3];
    int unsigned hu = mode_word[HU_SETTLE_LSB+:3];
    return (se > hu) ? se : hu;
  endfunction

  task automatic stage_apply(pl_tb_apply_req_t request);
    wait_until(request.cycle - 150);
    apb.write_ok(REG_CFG_MODE, request.cfg_mode);
    apb.write_ok(REG_CFG_DOMAIN, request.cfg_domain);
    for (int w = 0; w < STATIC_MASK_WORDS; w++)
      apb.write_ok(REG_STATIC_MASK0 + 12'(4 * w), request.static_mask[32*w+:32]);
  endtask

  // SIG and the last interval index of RESULT carry over from the previous run until this run
  // gives a signature, which the model cannot know
  task automatic check_end_registers(pl_tb_model model);
    bit [31:0] word;
    bit [63:0] wide;
    bit slverr;
    longint unsigned access;
    err_code_e code;
    bit irq;
    bit [31:0] result_end = model.result_end;
    bit [63:0] sig_end = model.sig_end;
    if (!model.sig_end_valid) begin
      result_end[RES_INTERVAL_LSB+:5] = last_interval;
      sig_end = last_sig;
    end
    last_interval = result_end[RES_INTERVAL_LSB+:5];
    last_sig = sig_end;
    last_status = model.status_end;
    last_pattern = model.pattern_end;
    apb.read_ok(REG_STATUS, word);
    pl_tb_report::check(word == model.status_end, $sformatf(
                        "STATUS expected %h seen %h", model.status_end, word));
    apb.read_ok(REG_RESULT, word);
    pl_tb_report::check(word == result_end, $sformatf("RESULT expected %h seen %h", result_end, word
                        ));
    apb.read_ok(REG_PATTERN, word);
    pl_tb_report::check(word == model.pattern_end, $sformatf(
                        "PATTERN expected %0d seen %0d", model.pattern_end, word));
    apb.read64(REG_CYCLES_LO, wide);
    pl_tb_report::check(wide == model.run_cycles, $sformatf(
                        "CYCLES expected %0d seen %0d", model.run_cycles, wide));
    apb.read64(REG_SIG_LO, wide);
    pl_tb_report::check(wide == sig_end, $sformatf("SIG expected %h seen %h", sig_end, wide));
    apb.read64(REG_MISR_LO, wide);
    pl_tb_report::check(wide == model.misr_end, $sformatf(
                        "MISR expected %h seen %h", model.misr_end, wide));
    apb.read(REG_ERROR, word, slverr, access);
    model.error_at(access, code, irq);
    pl_tb_report::check(word == 32'(code), $sformatf("ERROR expected %h seen %h", code, word));
    apb.read(REG_IRQ_STATUS, word, slverr, access);
    model.error_at(access, code, irq);
    pl_tb_report::check(
        word == (32'(model.irq_status_end) & ~(32'h1 << IRQ_ERROR) | 32'(irq) << IRQ_ERROR),
        $sformatf("IRQ_STATUS expected %h with ERROR %0d, seen %h", model.irq_status_end, irq, word
        ));
    @(negedge probe.clk);
    pl_tb_report::check(
        probe.irq == ((word & irq_enable) != 0), $sformatf(
        "o_irq %0d with IRQ_STATUS %h and IRQ_ENABLE %h", probe.irq, word, irq_enable));
  endtask

  // A refused START: error code by a + 5, no run, counters untouched
  task automatic check_refused_start(pl_tb_model model, longint unsigned a);
    bit [31:0] word;
    bit [63:0] cycles_before;
    bit [63:0] cycles_after;
    bit slverr;
    longint unsigned access;
    apb.read64(REG_CYCLES_LO, cycles_before);
    if (probe.cycle + 2 > a) $fatal(1, "START planned for cycle %0d is too close", a);
    apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, a);
    apb.read(REG_STATUS, word, slverr, access, a + 3);
    pl_tb_report::check(word[STAT_CHECKING] && !word[STAT_BUSY], $sformatf(
                        "STATUS %h in run cycle 2 of a refused START", word));
    apb.read(REG_IRQ_STATUS, word, slverr, access, a + 6);
    pl_tb_report::check(word[IRQ_ERROR], $sformatf("IRQ_STATUS %h after a refused START", word));
    apb.read_ok(REG_ERROR, word);
    pl_tb_report::check(word == 32'(model.start_error), $sformatf(
                        "ERROR expected %h seen %h", model.start_error, word));
    apb.read_ok(REG_STATUS, word);
    pl_tb_report::check(!word[STAT_BUSY] && !word[STAT_CHECKING], $sformatf(
                        "STATUS %h after a refused START", word));
    apb.read64(REG_CYCLES_LO, cycles_after);
    pl_tb_report::check(cycles_after == cycles_before, "CYCLES changed by a refused START");
  endtask

endclass
