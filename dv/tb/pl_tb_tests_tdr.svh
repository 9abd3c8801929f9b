// Tests through the test data register

// Runs the named test and sets known, or leaves known low for a name it does not know
task automatic run_tdr_test(string test_name, output bit known);
  known = 1'b1;
  case (test_name)
    "tdr_regs": tdr_regs();
    "tdr_apply_abort": tdr_apply_abort();
    "tdr_coherent": tdr_coherent();
    "tdr_r7": tdr_r7();
    "tdr_resets": tdr_resets();
    "tdr_overrun": tdr_overrun();
    "tdr_meet": tdr_meet();
    "tdr_short_scans": tdr_short_scans();
    "tdr_hold_reset": tdr_hold_reset();
    default: known = 1'b0;
  endcase
endtask

// Answer time of the specification, from the take to the answer on the TCK side
localparam longint unsigned TDR_ANSWER_CYCLES = 6;

// Shared with the gate sampler of the reset test
bit tdr_sampling = 1'b0;
int unsigned tdr_glitches = 0;

// Accesses

function bit tdr_in(longint unsigned cycle, longint unsigned cycles[$]);
  foreach (cycles[i]) if (cycles[i] == cycle) return 1'b1;
  return 1'b0;
endfunction

function string tdr_cycles_text(longint unsigned cycles[$]);
  string text = "";
  foreach (cycles[i]) text = {text, (i == 0) ? "" : " or ", $sformatf("%0d", cycles[i])};
  return text;
endfunction

task automatic tdr_wait_ready();
  while (!env.tap.ready) env.next_cycle();
endtask

function int unsigned tdr_rti();
  return $urandom_range(3, 1);
endfunction

function bit [31:0] tdr_capability();
  return 32'(env.hold_latch_en) << CAP_HOLD_LATCH | 32'(env.decomp_en) << CAP_DECOMP
      | 32'(env.mask_en) << CAP_MASK | 32'h1 << CAP_TDR | 32'(env.se_pipe_stages) << CAP_SE_PIPE_LSB
      | 32'(env.hu_pipe_stages) << CAP_HU_PIPE_LSB | 32'(NUM_DOMAINS) << CAP_DOMAINS_LSB
      | 32'(CHECKPOINT_DEPTH) << CAP_DEPTH_LSB;
endfunction

// A random pause in one scan out of four
function void tdr_pause(output int pause_after, output int unsigned pause_cycles);
  pause_after  = -1;
  pause_cycles = 0;
  if ($urandom_range(3, 0) == 0) begin
    pause_after  = $urandom_range(TDR_WIDTH - 2, 0);
    pause_cycles = $urandom_range(5, 1);
  end
endfunction

// No-op captures until one is not busy; the first capture must already answer unless the
// request left Update-DR on the shortest path
task automatic tdr_answer(input bit shortest, output pl_tb_tdr_rsp_t answer,
                          output int unsigned captures);
  bit [TDR_WIDTH-1:0] response;
  captures = 0;
  do begin
    env.tap.scan(pl_tb_tap::word(
                 $urandom_range(1, 0) ? TDR_NOP : TDR_NOP3, 12'($urandom), $urandom, 1'($urandom)),
                 response, tdr_rti());
    answer = pl_tb_tap::decode(response);
    captures++;
    if (captures == 1 && shortest)
      pl_tb_report::check(
          answer.busy && !answer.done, $sformatf(
          "capture on the shortest path after Update-DR: %s", pl_tb_tap::show(answer)));
  end while (answer.busy && captures < 6);
  pl_tb_report::check(!answer.busy, "TDR request still busy after six captures");
  if (!shortest)
    pl_tb_report::check(captures == 1, $sformatf(
                        "TDR answer took %0d captures after Run-Test/Idle", captures));
endtask

// One read or write, its answer checked for everything but the read data
task automatic tdr_access(input bit [1:0] op, input bit [11:0] addr, input bit [31:0] data,
                          output pl_tb_tdr_rsp_t answer, input bit expect_error = 1'b0,
                          input int unsigned rti = 0, input longint unsigned release_at = 0);
  pl_tb_tdr_rsp_t previous;
  int pause_after;
  int unsigned pause_cycles;
  int unsigned captures;
  bit tag = env.tap.tag;
  int unsigned n = env.tap.takes.size();
  if (rti == 0) rti = tdr_rti();
  tdr_pause(pause_after, pause_cycles);
  if (release_at != 0) pause_after = -1;
  env.tap.request(op, addr, data, previous, rti, pause_after, pause_cycles, release_at);
  tdr_answer(1'b0, answer, captures);
  if (op == TDR_READ && answer.done && !answer.error && env.tap.takes.size() > n)
    env.tdr_reads.push_back('{env.tap.takes[n], addr, answer.rdata});
  pl_tb_report::check(
      answer.done && answer.tag == tag && answer.error == expect_error && !answer.overrun &&
          !answer.clk_reset && answer.zero == 0 && (op == TDR_READ || answer.rdata == 0),
      $sformatf(
      "TDR %s of %h: %s, expected tag %0d error %0d",
      (op == TDR_READ) ? "read" : "write",
      addr,
      pl_tb_tap::show(
          answer
      ),
      tag,
      expect_error
      ));
endtask

task automatic tdr_write(bit [11:0] addr, bit [31:0] data, bit expect_error = 1'b0);
  pl_tb_tdr_rsp_t answer;
  tdr_access(TDR_WRITE, addr, data, answer, expect_error);
endtask

task automatic tdr_read(input bit [11:0] addr, output bit [31:0] data,
                        input bit expect_error = 1'b0);
  pl_tb_tdr_rsp_t answer;
  tdr_access(TDR_READ, addr, '0, answer, expect_error);
  data = answer.rdata;
  if (expect_error)
    pl_tb_report::check(data == 0, $sformatf("refused TDR read of %h returned %h", addr, data));
endtask

task automatic tdr_expect(bit [11:0] addr, bit [31:0] expected, string what);
  bit [31:0] data;
  tdr_read(addr, data);
  pl_tb_report::check(data == expected, $sformatf(
                      "TDR read of %s (%h) expected %h seen %h", what, addr, expected, data));
endtask

// Low word then high word; the take of the low read is returned for the coherence window
task automatic tdr_read64(input bit [11:0] addr_lo, output bit [63:0] data,
                          output longint unsigned take);
  bit [31:0] lo;
  bit [31:0] hi;
  int unsigned n = env.tap.takes.size();
  tdr_read(addr_lo, lo);
  take = env.tap.takes[n];
  tdr_read(addr_lo + 12'h4, hi);
  data = {hi, lo};
endtask

// Staged registers in random order through the TDR
task automatic tdr_write_config(pl_tb_cfg cfg);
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
  foreach (addr[i]) tdr_write(addr[i], data[i]);
endtask

task automatic tdr_write_checkpoints(bit [63:0] values[$]);
  foreach (values[k]) begin
    tdr_write(REG_CHECKPOINT0 + 12'(8 * k), values[k][31:0]);
    tdr_write(REG_CHECKPOINT0 + 12'(8 * k + 4), values[k][63:32]);
    env.checkpoint[k] = values[k];
    env.checkpoint_written[k] = 1'b1;
  end
endtask

function void tdr_set_checkers(pl_tb_cfg cfg);
  env.probe.mode = launch_mode_e'(cfg.mode);
  env.probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
  env.probe.se_settle = cfg.se_settle;
  env.probe.hu_settle = cfg.hu_settle;
  env.probe.abort_seen = 1'b0;
endfunction

// Checked runs

// A configuration the model accepts, with long enough loads to place a request inside one
function pl_tb_cfg tdr_cfg(int unsigned patterns, bit [2:0] modes = 3'b001);
  pl_tb_cfg cfg = env.new_cfg();
  cfg.allowed_modes = modes;
  cfg.min_patterns  = patterns;
  cfg.max_patterns  = patterns;
  env.randomize_valid(cfg);
  return cfg;
endfunction

// Pattern-level fields for an APPLY in the same launch mode, with the run-level bits kept
function pl_tb_cfg tdr_apply_cfg(pl_tb_cfg cfg);
  for (int tries = 0; tries < 200; tries++) begin
    pl_tb_cfg next = tdr_cfg(int'(cfg.pattern_count), 3'b001 << cfg.mode);
    next.chain_len = cfg.chain_len;
    next.pattern_count = cfg.pattern_count;
    next.interval_len = cfg.interval_len;
    next.seed = cfg.seed;
    next.compare = cfg.compare;
    next.post_randomize();
    if (env.check_cfg(next) == ERR_NONE) return next;
  end
  $fatal(1, "no APPLY configuration in 200 draws");
  return null;
endfunction

// START through the TDR, optionally with an APPLY or an ABORT through it later in the run.
// The START access cycle is taken from CYCLES, which counts run cycles from that access, and
// must be one of the serve cycles of its take. An ABORT in a load is found the same way from the
// final CYCLES, which stops where BUSY clears. The APPLY is served in one of two cycles, so a
// model of each is kept for the register reads.
task automatic tdr_checked_run(input pl_tb_cfg cfg, output pl_tb_model model,
                               input int unsigned start_rti, input bit with_apply = 1'b0,
                               input bit with_abort = 1'b0, input bit config_by_tdr = 1'b1);
  pl_tb_model plan;
  pl_tb_cfg next;
  pl_tb_tdr_rsp_t answer;
  longint unsigned take;
  longint unsigned a = 0;
  longint unsigned apply_take = 0;
  longint unsigned abort_take = 0;
  longint unsigned last;
  longint unsigned serve[$];
  longint unsigned apply_cycles[$];
  pl_tb_model models[$];
  bit [31:0] word;
  bit [63:0] wide;
  bit slverr;
  longint unsigned access;
  int unsigned n;
  int unsigned captures;

  pl_tb_report::info(
      $sformatf("TDR run, START with %0d Run-Test/Idle cycles: %s", start_rti, cfg.describe()));
  if (config_by_tdr) tdr_write_config(cfg);
  else env.write_config(cfg);
  env.clear_irqs();
  if (cfg.compare) begin
    env.expected_sigs(cfg);
    tdr_write_checkpoints(env.sig_values);
  end
  enter_test_mode();
  plan = env.timing_model(cfg, env.probe.cycle + 1000);
  env.set_deadline(longint'(plan.run_cycles) + 20000);
  tdr_set_checkers(cfg);
  env.monitor.start(env.probe.cycle + 1);

  // START, its access cycle from CYCLES
  n = env.tap.takes.size();
  fork
    begin
      pl_tb_tdr_rsp_t previous;
      bit tag = env.tap.tag;
      env.tap.request(TDR_WRITE, REG_CTRL, 32'h1 << CTRL_START, previous, start_rti);
      tdr_answer(start_rti == 0, answer, captures);
      pl_tb_report::check(answer.done && !answer.error && answer.tag == tag && !answer.overrun, {
                          "TDR START: ", pl_tb_tap::show(answer)});
    end
    begin
      while (env.tap.takes.size() <= n) env.next_cycle();
      take = env.tap.takes[n];
      env.apb.read(REG_CYCLES_LO, word, slverr, access, take + 12);
      a = access - 1 - longint'(word);
      env.tdr_serve(take, REG_CTRL, serve);
      pl_tb_report::check(tdr_in(a, serve), $sformatf(
                          "TDR START taken in cycle %0d served in cycle %0d, expected %s",
                          take,
                          a,
                          tdr_cycles_text(
                              serve
                          )
                          ));
    end
  join
  pl_tb_report::info($sformatf("TDR START taken in cycle %0d, access in cycle %0d", take, a));
  plan = env.timing_model(cfg, a);

  if (with_apply) begin
    int target = -1;
    next = tdr_apply_cfg(cfg);
    for (int i = 0; i + 1 < plan.events.size() && target < 0; i++) begin
      longint unsigned here = plan.abs_cycle(plan.events[i].boundary);
      longint unsigned after = plan.abs_cycle(plan.events[i+1].boundary);
      if (here > env.probe.cycle + 900 && after > here + 80) target = i;
    end
    if (target < 0) begin
      pl_tb_report::error("no pattern boundary left for the TDR APPLY");
    end else begin
      longint unsigned release_at = plan.abs_cycle(plan.events[target].boundary) + 4;
      env.apb.write_ok(REG_CFG_MODE, next.mode_word());
      env.apb.write_ok(REG_CFG_DOMAIN, next.domain_word());
      for (int w = 0; w < STATIC_MASK_WORDS; w++)
      env.apb.write_ok(REG_STATIC_MASK0 + 12'(4 * w), next.static_mask[32*w+:32]);
      n = env.tap.takes.size();
      pl_tb_report::info($sformatf("TDR APPLY near cycle %0d: %s", release_at, next.describe()));
      tdr_access(TDR_WRITE, REG_CTRL, 32'h1 << CTRL_APPLY, answer, 1'b0, 1, release_at);
      apply_take = env.tap.takes[n];

      // The cell checkers take the new spacings and settle windows once the old pattern's
      // capture event and the gap after it are over
      fork
        begin
          env.wait_until(plan.abs_cycle(plan.events[target+1].boundary) + 64);
          env.probe.spacing_m1 = next.domain_word() [SPACING_LSB+:8];
          env.probe.se_settle  = next.se_settle;
          env.probe.hu_settle  = next.hu_settle;
        end
      join_none
      pl_tb_report::check(apply_take + TDR_ANSWER_CYCLES + 3 < plan.abs_cycle(
                          plan.events[target+1].boundary), $sformatf(
                          "TDR APPLY taken in cycle %0d, too late for its boundary", apply_take));
    end
  end

  if (with_abort) begin
    int target = -1;
    for (int i = 0; i < plan.loads.size() && target < 0; i++) begin
      if (plan.abs_cycle(plan.loads[i].start) > env.probe.cycle + 900) target = i;
    end
    if (target < 0) begin
      pl_tb_report::error("no load left for the TDR ABORT");
    end else begin
      longint unsigned release_at = plan.abs_cycle(
          plan.loads[target].start + int'(cfg.chain_len) * int'(cfg.divider) / 2
      );
      n = env.tap.takes.size();
      pl_tb_report::info($sformatf("TDR ABORT near cycle %0d", release_at));
      env.probe.abort_seen = 1'b1;
      tdr_access(TDR_WRITE, REG_CTRL, 32'h1 << CTRL_ABORT, answer, 1'b0, 1, release_at);
      abort_take = env.tap.takes[n];
    end
  end

  // Until BUSY has cleared
  do env.apb.read_ok(REG_STATUS, word); while (word[STAT_BUSY] || word[STAT_CHECKING]);

  if (with_apply && apply_take != 0) env.tdr_serve(apply_take, REG_CTRL, apply_cycles);
  else apply_cycles = '{0};
  foreach (apply_cycles[i]) begin
    pl_tb_model candidate = env.new_model(cfg);
    candidate.start_cycle = a;
    if (i > 0) begin
      candidate.demo_mode = DEMO_UNKNOWN;
      candidate.allow_unmasked_x = 1'b1;
    end
    if (apply_cycles[i] != 0)
      candidate.add_apply(apply_cycles[i], next.mode_word(), next.domain_word(), next.static_mask);
    models.push_back(candidate);
  end
  model = models[0];
  if (with_abort && abort_take != 0) begin
    longint unsigned x;
    longint unsigned abort_access;
    env.apb.read64(REG_CYCLES_LO, wide);
    x = a + 1 + wide - 1 - env.pipe_depth() - env.settle_of(cfg.mode_word());
    abort_access = x - 2;
    env.tdr_serve(abort_take, REG_CTRL, serve);
    pl_tb_report::check(tdr_in(abort_access, serve), $sformatf(
                        "TDR ABORT taken in cycle %0d acts as written in cycle %0d, expected %s",
                        abort_take,
                        abort_access,
                        tdr_cycles_text(
                            serve
                        )
                        ));
    foreach (models[i]) models[i].add_abort(abort_access);
  end
  foreach (models[i]) models[i].predict();
  if (with_abort) pl_tb_report::check(model.aborted, "the model did not take the TDR ABORT");
  if (with_apply)
    pl_tb_report::check(
        model.applies.size() == 1 && model.applies[0].error == ERR_NONE &&
            model.applies[0].copy_cycle >= 0,
        "the model did not take the TDR APPLY");

  last = model.end_cycle + pl_tb_env::RUN_TAIL;
  env.wait_until(last + 1);
  env.monitor.stop();
  if (model.applies.size() != 0) env.active_settle = env.settle_of(model.applies[$].cfg_mode);
  else env.active_settle = env.settle_of(cfg.mode_word());
  env.scoreboard.compare_cycles(model, env.monitor, a + 1, last);
  env.scoreboard.compare_channels(model, env.monitor, a + 1, last);
  env.scoreboard.compare_strobes(model, env.monitor, last);
  env.scoreboard.compare_sigs(model, env.monitor);
  env.scoreboard.compare_status(model, env.monitor, last);
  env.check_reads(models, a + 1, last);
  env.check_end_registers(model);
  tdr_check_end_registers(model);
endtask

// The same end values as the APB check, read through the TDR
task automatic tdr_check_end_registers(pl_tb_model model);
  bit [63:0] wide;
  longint unsigned take;
  bit [31:0] result_end = model.result_end;
  result_end[RES_INTERVAL_LSB+:5] = env.last_interval;
  tdr_expect(REG_STATUS, model.status_end, "STATUS");
  tdr_expect(REG_RESULT, result_end, "RESULT");
  tdr_expect(REG_PATTERN, model.pattern_end, "PATTERN");
  tdr_read64(REG_CYCLES_LO, wide, take);
  pl_tb_report::check(wide == model.run_cycles, $sformatf(
                      "TDR CYCLES expected %0d seen %0d", model.run_cycles, wide));
  tdr_read64(REG_SIG_LO, wide, take);
  pl_tb_report::check(wide == env.last_sig, $sformatf(
                      "TDR SIG expected %h seen %h", env.last_sig, wide));
  tdr_read64(REG_MISR_LO, wide, take);
  pl_tb_report::check(wide == model.misr_end, $sformatf(
                      "TDR MISR expected %h seen %h", model.misr_end, wide));
endtask

// Tests

// Register access through the TDR, then a run set up and started through it
task automatic tdr_regs();
  pl_tb_tdr_rsp_t answer;
  bit [TDR_WIDTH-1:0] response;
  bit [31:0] word;
  bit [31:0] capability;
  pl_tb_cfg cfg;
  pl_tb_model model;
  typedef struct {
    bit [11:0] addr;
    bit [31:0] bits;
  } field_t;
  field_t fields[$];

  env.set_deadline(400000);
  tdr_wait_ready();

  // The first capture after power-on reports the clock-side reset and nothing else
  env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(
      answer.clk_reset && !answer.done && !answer.busy && !answer.overrun &&
                          !answer.error && !answer.tag && answer.zero == 0 && answer.rdata == 0,
      {"first capture after power-on: ", pl_tb_tap::show(answer)});
  env.tap.scan(pl_tb_tap::word(TDR_NOP3, '0, '0, 1'b1), response, 1);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(!answer.clk_reset && !answer.done && !answer.busy && !answer.overrun, {
                      "second capture after power-on: ", pl_tb_tap::show(answer)});

  // Read-only identification
  capability = tdr_capability();
  tdr_expect(REG_ID, BLOCK_ID, "ID");
  tdr_expect(REG_CAPABILITY, capability, "CAPABILITY");
  tdr_expect(REG_STATUS, 32'h0, "STATUS");

  // Writable fields, each written through one port and read through both
  fields.push_back('{REG_IRQ_ENABLE, 32'h0000_000f});
  fields.push_back('{REG_CFG_MODE, 32'h0077_73f3});
  fields.push_back('{REG_CFG_DOMAIN, 32'h0000_ff0f});
  fields.push_back('{REG_CFG_CHAIN, 32'h0000_01ff});
  fields.push_back('{REG_CFG_PATTERNS, 32'h00ff_ffff});
  fields.push_back('{REG_CFG_INTERVAL, 32'h0000_ffff});
  fields.push_back('{REG_CFG_SEED_LO, 32'hffff_ffff});
  fields.push_back('{REG_CFG_SEED_HI, 32'hffff_ffff});
  for (int i = 0; i < 2; i++) begin
    bit [11:0] mask_addr = REG_STATIC_MASK0 + 12'(4 * $urandom_range(7, 0));
    bit [11:0] checkpoint_addr = REG_CHECKPOINT0 + 12'(4 * $urandom_range(63, 0));
    fields.push_back('{mask_addr, env.mask_en ? 32'hffff_ffff : 32'h0});
    fields.push_back('{checkpoint_addr, 32'hffff_ffff});
  end
  foreach (fields[i]) begin
    bit [31:0] value = $urandom;
    bit by_tdr = $urandom_range(1, 0);
    if (by_tdr) tdr_write(fields[i].addr, value);
    else env.apb.write_ok(fields[i].addr, value);
    tdr_expect(fields[i].addr, value & fields[i].bits, "a written register");
    env.apb.read_ok(fields[i].addr, word);
    pl_tb_report::check(word == (value & fields[i].bits), $sformatf(
                        "APB read of %h after a %s write of %h: %h",
                        fields[i].addr,
                        by_tdr ? "TDR" : "APB",
                        value,
                        word
                        ));
  end
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  env.irq_enable = 32'h0;

  // Refused accesses: PSLVERR with no effect
  tdr_write(REG_ID, $urandom, 1'b1);
  tdr_write(REG_STATUS, 32'hffff_ffff, 1'b1);
  tdr_read(12'h03c, word, 1'b1);
  tdr_read(12'h080, word, 1'b1);
  tdr_read(12'h200 + 12'(4 * $urandom_range(895, 0)), word, 1'b1);
  tdr_read(REG_ID | 12'($urandom_range(3, 1)), word, 1'b1);
  tdr_write(REG_IRQ_ENABLE | 12'($urandom_range(3, 1)), 32'hf, 1'b1);
  tdr_expect(REG_ID, BLOCK_ID, "ID after a refused write");
  tdr_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after a write to an unaligned address");

  // No-op words carry an address and data, and never reach the register file
  for (int i = 0; i < 4; i++) begin
    pl_tb_tdr_rsp_t previous;
    int unsigned captures;
    env.tap.request((i % 2 == 0) ? TDR_NOP : TDR_NOP3, REG_IRQ_ENABLE, 32'hf, previous, tdr_rti());
    env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, tdr_rti());
    answer = pl_tb_tap::decode(response);
    pl_tb_report::check(
        !answer.done && !answer.busy && !answer.overrun && !answer.error && answer.rdata == 0, {
        "capture after a no-op: ", pl_tb_tap::show(answer)});
  end
  env.apb.read_ok(REG_IRQ_ENABLE, word);
  pl_tb_report::check(word == 0, $sformatf("IRQ_ENABLE %h after no-op words", word));

  // A scan under another instruction leaves the block alone
  env.tap.load_ir(TAP_IR_BYPASS);
  env.tap.scan(pl_tb_tap::word(TDR_WRITE, REG_IRQ_ENABLE, 32'hf, 1'b0), response, 2);
  env.tap.load_ir(TAP_IR_LBIST);
  env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(!answer.done && !answer.busy && !answer.overrun, {
                      "capture after a bypassed scan: ", pl_tb_tap::show(answer)});
  env.apb.read_ok(REG_IRQ_ENABLE, word);
  pl_tb_report::check(word == 0, $sformatf("IRQ_ENABLE %h after a bypassed scan", word));

  // Test-Logic-Reset by TMS alone leaves the register and its flags as they were
  tdr_write(REG_CFG_SEED_HI, 32'h1234_5678);
  env.tap.tms_reset();
  pl_tb_report::check(env.tap.state == TAP_RESET, "five TMS ones did not reach Test-Logic-Reset");
  env.tap.load_ir(TAP_IR_LBIST);
  tdr_expect(REG_CFG_SEED_HI, 32'h1234_5678, "CFG_SEED_HI after a TMS reset");

  // A run configured, started and read out through the TDR
  cfg = tdr_cfg(3);
  tdr_checked_run(cfg, model, tdr_rti());
  env.set_test_mode(1'b0);
endtask

// APPLY and ABORT written through the TDR inside a run
task automatic tdr_apply_abort();
  pl_tb_cfg   cfg;
  pl_tb_model model;
  env.set_deadline(400000);
  tdr_wait_ready();

  cfg = tdr_cfg(4, built_modes());
  tdr_checked_run(cfg, model, tdr_rti(), 1'b1, 1'b0, 1'b0);

  // The ABORT needs a load more than 900 cycles after the START has been seen, so the run must
  // outlast a TDR scan even at D = 1
  cfg = tdr_cfg(8, built_modes());
  tdr_checked_run(cfg, model, tdr_rti(), 1'b0, 1'b1, 1'b0);
endtask

// A 64-bit SIG or live MISR read against the model in one of the given cycles
function bit tdr_wide_fits(pl_tb_model model, bit misr, longint unsigned cycles[$],
                           bit [63:0] value, output string expected);
  expected = "";
  foreach (cycles[i]) begin
    bit [63:0] want;
    bit [63:0] unknown;
    bit known = misr ? model.misr_at(
        cycles[i], want, unknown
    ) : model.sig_at(
        cycles[i], want, unknown
    );
    if (!known) begin
      expected = {expected, (i == 0) ? "" : " or ", $sformatf("unknown in cycle %0d", cycles[i])};
      continue;
    end
    if (((value ^ want) & ~unknown) == 0) return 1'b1;
    expected = {expected, (i == 0) ? "" : " or ", $sformatf("%h in cycle %0d", want, cycles[i])};
  end
  return 1'b0;
endfunction

// SIG, the live MISR, STATUS and PATTERN read through the TDR mid-run, with APB reads of the
// same registers between the low and high halves so that each port must keep its own holding
// register. An APB read is checked in its access cycle, a TDR read in its serve cycles.
task automatic tdr_coherent();
  pl_tb_cfg   cfg;
  pl_tb_model model;
  typedef struct {
    bit [11:0]       addr;
    bit              tdr;
    longint unsigned take;
    bit [63:0]       value;
  } read_t;
  read_t reads[$];

  env.set_deadline(400000);
  tdr_wait_ready();
  for (int round = 0; round < 2; round++) begin
    int unsigned status_reads = 0;

    // Slow shifts leave room for several reads
    do begin
      cfg = env.new_cfg();
      cfg.allowed_modes = built_modes();
      cfg.min_patterns = 8;
      cfg.max_patterns = 8;
      env.randomize_valid(cfg);
      cfg.interval_len = $urandom_range(2, 1);
      cfg.divider = 4'($urandom_range(MAX_DIVIDER, 4));
      cfg.compare = 1;
    end while (env.check_cfg(
        cfg
    ) != ERR_NONE);
    pl_tb_report::info({"run with TDR reads: ", cfg.describe()});
    env.write_config(cfg);
    env.clear_irqs();
    env.expected_sigs(cfg);
    env.write_checkpoints(env.sig_values);
    enter_test_mode();
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    fork
      env.run(model, cfg, .mid_run_reads(1'b0));
      begin
        env.wait_until(model.start_cycle + 40);
        while (env.probe.cycle + 2400 < model.end_cycle) begin
          bit [31:0] lo;
          bit [31:0] hi;
          bit [31:0] apb_lo;
          bit [31:0] apb_hi;
          bit slverr;
          longint unsigned access;
          longint unsigned apb_access;
          int unsigned pick = $urandom_range(3, 0);
          bit [11:0] addr;
          int unsigned n = env.tap.takes.size();
          longint unsigned take;
          case (pick)
            0: addr = REG_MISR_LO;
            1: addr = REG_SIG_LO;
            2: addr = REG_STATUS;
            default: addr = REG_PATTERN;
          endcase

          // STATUS and PATTERN are checked with every other read of the run
          if (pick >= 2) begin
            tdr_read(addr, lo);
            env.apb.read(addr, apb_lo, slverr, apb_access);
            status_reads++;
            continue;
          end
          tdr_read(addr, lo);
          take = env.tap.takes[n];
          env.apb.read(addr, apb_lo, slverr, apb_access);
          env.apb.read(addr + 12'h4, apb_hi, slverr, access);
          reads.push_back('{addr, 1'b0, apb_access, {apb_hi, apb_lo}});
          tdr_read(addr + 12'h4, hi);
          reads.push_back('{addr, 1'b1, take, {hi, lo}});
        end
      end
    join

    foreach (reads[i]) begin
      longint unsigned cycles[$];
      string expected;
      bit misr = reads[i].addr == REG_MISR_LO;
      if (reads[i].tdr) env.tdr_serve(reads[i].take, reads[i].addr, cycles);
      else cycles = '{reads[i].take};
      pl_tb_report::check(tdr_wide_fits(model, misr, cycles, reads[i].value, expected), $sformatf(
                          "%s %s read %s cycle %0d gave %h, expected %s",
                          reads[i].tdr ? "TDR" : "APB",
                          misr ? "MISR" : "SIG",
                          reads[i].tdr ? "taken in" : "in",
                          reads[i].take,
                          reads[i].value,
                          expected
                          ));
    end
    pl_tb_report::info($sformatf(
                       "%0d coherent reads and %0d STATUS and PATTERN reads checked",
                       reads.size(),
                       2 * status_reads
                       ));
    pl_tb_report::check(reads.size() >= 4, "too few reads inside the run");
    reads.delete();
  end
  env.set_test_mode(1'b0);
endtask

// Design review R7: the shortest TAP path, START exactly once, a short clock-side reset
task automatic tdr_r7();
  pl_tb_cfg cfg;
  pl_tb_model model;
  pl_tb_tdr_rsp_t answer;
  bit [31:0] word;

  env.set_deadline(600000);
  tdr_wait_ready();

  // Busy on the shortest path, then the answer on the no-op poll
  for (int i = 0; i < 4; i++) begin
    pl_tb_tdr_rsp_t previous;
    int unsigned captures;
    bit tag = env.tap.tag;
    bit [31:0] value = $urandom;
    env.apb.write_ok(REG_CFG_SEED_LO, value);
    env.tap.request(TDR_READ, (i == 0) ? REG_ID : REG_CFG_SEED_LO, '0, previous, 0);
    tdr_answer(1'b1, answer, captures);
    pl_tb_report::check(
        answer.done && answer.tag == tag && !answer.error && !answer.overrun &&
                            answer.rdata == ((i == 0) ? BLOCK_ID : value),
        {"poll after the shortest path: ", pl_tb_tap::show(answer)});
  end

  // START on the shortest path runs once: one checked run, no START_BUSY
  cfg = tdr_cfg(2);
  tdr_checked_run(cfg, model, 0, 1'b0, 1'b0, 1'b0);
  env.apb.read_ok(REG_ERROR, word);
  pl_tb_report::check(word == 0, $sformatf("ERROR %h after a START on the shortest path", word));

  // Two-cycle i_clk reset from 0 to 9 cycles after the take
  for (int offset = 0; offset < 10; offset++) begin
    bit start = offset % 2 == 0;
    bit [31:0] value = 32'($urandom_range(15, 1));
    int unsigned n;
    int reported = -1;
    bit [31:0] status;
    bit [31:0] irq_status;
    bit [31:0] irq_enable;
    bit [31:0] error;

    env.set_deadline(20000);
    if (start) begin
      cfg = tdr_cfg(2);
      cfg.compare = 0;
      env.write_config(cfg);
      enter_test_mode();
      tdr_set_checkers(cfg);
    end
    env.apb.write_ok(REG_IRQ_STATUS, 32'hf);
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
    env.irq_enable = 32'h0;
    n = env.tap.takes.size();
    pl_tb_report::info(
        $sformatf(
        "two-cycle reset %0d cycles after a TDR %s", offset, start ? "START" : "IRQ_ENABLE write"));
    fork
      begin
        pl_tb_tdr_rsp_t previous;
        env.tap.request(TDR_WRITE, start ? REG_CTRL : REG_IRQ_ENABLE,
                        start ? 32'h1 << CTRL_START : value, previous, 1);
      end
      begin
        while (env.tap.takes.size() <= n) env.next_cycle();
        while (env.probe.cycle < env.tap.takes[n] + longint'(offset)) env.next_cycle();
        env.probe.abort_seen = 1'b1;
        env.reset(2);
      end
    join

    // Every capture while the TCK side sees the clock side down reports the reset, and so does
    // the first capture after it. The captures after the first are more than eight TCK periods
    // after the reset, so only the first two may report it.
    for (int i = 0; i < 4; i++) begin
      bit [TDR_WIDTH-1:0] response;
      env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 2);
      answer = pl_tb_tap::decode(response);
      pl_tb_report::info({"capture after the reset: ", pl_tb_tap::show(answer)});
      pl_tb_report::check(!answer.overrun && !answer.error && (i == 0 || !answer.busy), {
                          "capture after a two-cycle reset: ", pl_tb_tap::show(answer)});
      if (answer.clk_reset) begin
        pl_tb_report::check(
            i <= 1 && (reported < 0 || reported == i - 1), $sformatf(
            "clock-side reset reported by capture %0d after capture %0d", i, reported));
        reported = i;
      end
    end
    pl_tb_report::check(reported >= 0, "two-cycle clock-side reset never reported");

    // The request ran before the reset or not at all
    env.apb.read_ok(REG_STATUS, status);
    env.apb.read_ok(REG_ERROR, error);
    env.apb.read_ok(REG_IRQ_STATUS, irq_status);
    env.apb.read_ok(REG_IRQ_ENABLE, irq_enable);
    pl_tb_report::check(status == 0 && error == 0 && irq_status == 0 && irq_enable == 0, $sformatf(
                        "after the reset: STATUS %h ERROR %h IRQ_STATUS %h IRQ_ENABLE %h",
                        status,
                        error,
                        irq_status,
                        irq_enable
                        ));
    tdr_expect(REG_ID, BLOCK_ID, "ID after a two-cycle reset");
  end
endtask

// Each reset alone in mid-traffic, an access right after each, and a reset in a capture
task automatic tdr_resets();
  pl_tb_cfg cfg;
  pl_tb_model model;
  pl_tb_tdr_rsp_t answer;
  bit [31:0] word;

  env.set_deadline(800000);
  tdr_wait_ready();

  // TRST alone inside an APB run with APB traffic: the run is checked in full
  for (int round = 0; round < 2; round++) begin
    bit [31:0] old_value = $urandom;
    bit [31:0] value = $urandom;
    cfg = env.new_cfg();
    cfg.allowed_modes = built_modes();
    cfg.min_patterns = 3;
    cfg.max_patterns = 4;
    env.randomize_valid(cfg);
    env.write_config(cfg);
    env.apb.write_ok(REG_CFG_SEED_LO, old_value);
    cfg.seed[31:0] = old_value;
    env.clear_irqs();
    if (cfg.compare) begin
      env.expected_sigs(cfg);
      env.write_checkpoints(env.sig_values);
    end
    enter_test_mode();
    model = env.new_model(cfg);
    model.start_cycle = env.probe.cycle + 24;
    fork
      env.run(model, cfg);
      begin
        pl_tb_tdr_rsp_t previous;
        bit [TDR_WIDTH-1:0] response;
        env.wait_until(model.start_cycle + 20);
        if (round == 0) begin
          // In flight: the write finishes on the clock side or never starts
          env.tap.request(TDR_WRITE, REG_CFG_SEED_LO, value, previous, 1);
          repeat ($urandom_range(6, 0)) env.next_cycle();
          env.tap.trst_reset();
        end else begin
          env.tap.request(TDR_WRITE, REG_CFG_SEED_LO, value, previous, 1, -1, 0, 0, $urandom_range(
                          TDR_WIDTH - 1, 0));
        end

        // First scan after TRST: nothing pending, nothing sticky but a possible reset report
        env.tap.load_ir(TAP_IR_LBIST);
        env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
        answer = pl_tb_tap::decode(response);
        pl_tb_report::info({"first capture after TRST: ", pl_tb_tap::show(answer)});
        pl_tb_report::check(
            !answer.done && !answer.busy && !answer.overrun && !answer.error &&
                                !answer.tag && answer.rdata == 0,
            {"first capture after TRST: ", pl_tb_tap::show(answer)});
        tdr_expect(REG_ID, BLOCK_ID, "ID right after TRST");
      end
    join
    env.apb.read_ok(REG_CFG_SEED_LO, word);
    if (round == 0)
      pl_tb_report::check(
          word == old_value || word == value, $sformatf(
          "CFG_SEED_LO %h after TRST in flight, written %h over %h", word, value, old_value));
    else
      pl_tb_report::check(word == old_value, $sformatf(
                          "CFG_SEED_LO %h after TRST in mid-shift, expected %h", word, old_value));
  end

  // i_rst_n alone in a run with TDR reads going on; the reset is long enough to catch an
  // Update-DR in one round
  for (int round = 0; round < 3; round++) begin
    pl_tb_model plan;
    longint unsigned reset_from;
    longint unsigned reset_to;
    int unsigned cycles = (round == 1) ? $urandom_range(120, 60) : $urandom_range(3, 1);
    bit traffic = 1'b1;
    bit [31:0] status;
    int unsigned dropped = 0;
    int unsigned reports = 0;
    bit [31:0] value = 32'($urandom_range(15, 1));
    bit slverr;
    longint unsigned access;

    cfg = env.new_cfg();
    cfg.allowed_modes = built_modes();
    cfg.min_patterns = 3;
    cfg.max_patterns = 3;
    env.randomize_valid(cfg);
    cfg.compare = 0;
    env.write_config(cfg);
    env.clear_irqs();
    enter_test_mode();
    plan = env.timing_model(cfg, env.probe.cycle + 24);
    tdr_set_checkers(cfg);
    env.set_deadline(plan.run_cycles + 40000);
    env.monitor.start(plan.start_cycle + 1);
    env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, plan.start_cycle);
    if (round == 2)
      reset_from = plan.abs_cycle(plan.events[1].window_start + int'(plan.events[1].window) / 2);
    else reset_from = plan.abs_cycle(plan.loads[1].start + $urandom_range(200, 20));
    reset_to = reset_from + cycles;
    pl_tb_report::info(
        $sformatf(
        "i_rst_n low in cycles %0d to %0d of a run with TDR reads", reset_from, reset_to - 1));

    // Gate enables sampled three times a cycle, since a change between edges would cut a pulse
    tdr_sampling = 1'b1;
    tdr_glitches = 0;
    fork
      while (tdr_sampling) begin
        bit [3:0] early;
        bit [3:0] middle;
        @(posedge env.probe.clk);
        #(DRIVE_DELAY);
        early = env.probe.gate_en;
        @(negedge env.probe.clk);
        middle = env.probe.gate_en;
        #(CLK_PERIOD / 2 - DRIVE_DELAY);
        if (early != middle || middle != env.probe.gate_en) tdr_glitches++;
      end
    join_none
    fork
      begin
        env.wait_until(reset_from - 1);
        env.monitor.stop();
        env.scoreboard.compare_cycles(plan, env.monitor, plan.start_cycle + 1, reset_from - 2);
        env.reset(cycles);
        tdr_sampling = 1'b0;
        // Long enough for two captures after the reset
        env.wait_until(reset_to + 1000);
        traffic = 1'b0;
      end
      begin
        while (traffic) begin
          pl_tb_tdr_rsp_t previous;
          int unsigned n = env.tap.takes.size();
          int unsigned rti = $urandom_range(2, 0);
          bit [TDR_WIDTH-1:0] response;
          bit tag = env.tap.tag;
          longint unsigned take;
          env.tap.request(TDR_READ, REG_ID, '0, previous, rti);
          if (previous.clk_reset) reports++;
          do begin
            env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
            answer = pl_tb_tap::decode(response);
            if (answer.clk_reset) reports++;
          end while (answer.busy);
          take = env.tap.takes[n];
          pl_tb_report::check(!answer.overrun, {
                              "overrun in reset traffic: ", pl_tb_tap::show(answer)});
          if (answer.done) begin
            pl_tb_report::check(answer.tag == tag && !answer.error && answer.rdata == BLOCK_ID, {
                                "ID read around a reset: ", pl_tb_tap::show(answer)});
          end else begin
            dropped++;
            pl_tb_report::check(take + 24 >= reset_from && take <= reset_to + 24, $sformatf(
                                "TDR read taken in cycle %0d dropped, reset in %0d to %0d",
                                take,
                                reset_from,
                                reset_to
                                ));
          end
        end
      end
    join
    pl_tb_report::info($sformatf("%0d TDR reads dropped around the reset", dropped));
    pl_tb_report::check(reports >= 1, "clock-side reset never reported");
    pl_tb_report::check(tdr_glitches == 0, $sformatf(
                        "gate enables changed between clock edges %0d times", tdr_glitches));
    env.apb.read_ok(REG_STATUS, status);
    pl_tb_report::check(status == 0, $sformatf("STATUS %h after a reset in a run", status));

    // A TDR access in the first cycle after the next reset: taken once or dropped whole
    begin
      longint unsigned release_cycle = env.probe.cycle + 700;
      bit [31:0] irq_enable;
      fork
        begin
          env.wait_until(release_cycle - 11);
          env.reset(10);
        end
        begin
          int unsigned n = env.tap.takes.size();
          pl_tb_tdr_rsp_t previous;
          bit [TDR_WIDTH-1:0] response;
          bit tag = env.tap.tag;
          env.tap.request(TDR_WRITE, REG_IRQ_ENABLE, value, previous, 1, -1, 0, release_cycle + 3);
          pl_tb_report::info(
              $sformatf(
              "TDR write taken in cycle %0d, reset released in %0d", env.tap.takes[n], release_cycle
              ));
          do begin
            env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
            answer = pl_tb_tap::decode(response);
          end while (answer.busy);
          pl_tb_report::info(
              {"answer of the first TDR access after a reset: ", pl_tb_tap::show(answer)});
          pl_tb_report::check(
              !answer.overrun && !answer.error && (!answer.done || answer.tag == tag), {
              "first TDR access after a reset: ", pl_tb_tap::show(answer)});
          env.apb.read_ok(REG_IRQ_ENABLE, irq_enable);
          pl_tb_report::check(irq_enable == (answer.done ? value : 32'h0), $sformatf(
                              "IRQ_ENABLE %h after the first TDR write after a reset, done %0d",
                              irq_enable,
                              answer.done
                              ));
        end
      join
      env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
      env.irq_enable = 32'h0;
    end
  end

  // After all of it a checked run through the TDR
  cfg = tdr_cfg(2);
  tdr_checked_run(cfg, model, tdr_rti(), 1'b0, 1'b0, 1'b0);
endtask

// Overrun: with i_clk stopped the request stays in flight, and a second Update-DR is dropped
task automatic tdr_overrun();
  pl_tb_tdr_rsp_t answer;
  bit [TDR_WIDTH-1:0] response;
  bit [31:0] word;
  bit [31:0] first_value = 32'h5;
  bit [31:0] second_value = 32'ha;
  bit first_tag;
  int unsigned n;

  env.set_deadline(400000);
  tdr_wait_ready();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  tdr_expect(REG_ID, BLOCK_ID, "ID");

  // Stop the clock as the first write is taken, before its request can cross
  n = env.tap.takes.size();
  first_tag = env.tap.tag;
  fork
    begin
      pl_tb_tdr_rsp_t previous;
      env.tap.request(TDR_WRITE, REG_IRQ_ENABLE, first_value, previous, 1);
    end
    begin
      while (env.tap.takes.size() <= n) #(CLK_PERIOD / 8);
      env.probe.clk_stop = 1'b1;
    end
  join

  // A no-op in flight is harmless, a write is dropped with overrun
  env.tap.scan(pl_tb_tap::word(TDR_NOP3, REG_IRQ_ENABLE, 32'hf, 1'b0), response, 2);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(answer.busy && !answer.done && !answer.overrun, {
                      "capture with i_clk stopped: ", pl_tb_tap::show(answer)});
  env.tap.scan(pl_tb_tap::word(TDR_WRITE, REG_IRQ_ENABLE, second_value, !first_tag), response, 2);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(answer.busy && !answer.done && !answer.overrun, {
                      "capture after a no-op in flight: ", pl_tb_tap::show(answer)});
  env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 2);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(answer.busy && !answer.done && answer.overrun, {
                      "capture after an Update-DR in flight: ", pl_tb_tap::show(answer)});
  env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 2);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(
      answer.busy && !answer.overrun, {
      "overrun not cleared by the capture that reported it: ", pl_tb_tap::show(answer)});

  // With the clock back the first write finishes alone
  env.probe.clk_stop = 1'b0;
  repeat (40) env.next_cycle();
  env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 2);
  answer = pl_tb_tap::decode(response);
  pl_tb_report::check(
      answer.done && !answer.busy && !answer.overrun && answer.tag == first_tag && !answer.error, {
      "answer after the clock restarts: ", pl_tb_tap::show(answer)});
  env.apb.read_ok(REG_IRQ_ENABLE, word);
  pl_tb_report::check(
      word == first_value, $sformatf(
      "IRQ_ENABLE %h, the first write %h, the dropped one %h", word, first_value, second_value));
  tdr_expect(REG_ID, BLOCK_ID, "ID after the overrun");

  // An Update-DR while the clock side is in reset is dropped without overrun
  fork
    env.reset(700);
    begin
      pl_tb_tdr_rsp_t previous;
      env.next_cycle();
      env.tap.request(TDR_WRITE, REG_IRQ_ENABLE, 32'hf, previous, 1);
      env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
      answer = pl_tb_tap::decode(response);
      pl_tb_report::check(!answer.done && !answer.busy && !answer.overrun && answer.clk_reset, {
                          "capture after an Update-DR in reset: ", pl_tb_tap::show(answer)});
    end
  join
  env.apb.read_ok(REG_IRQ_ENABLE, word);
  pl_tb_report::check(word == 0, $sformatf("IRQ_ENABLE %h after a write in reset", word));
  env.irq_enable = 32'h0;
  tdr_expect(REG_ID, BLOCK_ID, "ID after the reset");
endtask

// APB and TDR on one register in one cycle: APB first, the TDR access in the next free cycle.
// Each round measures the TDR access cycle from o_irq, then aims an APB write at it.
task automatic tdr_meet();
  env.set_deadline(600000);
  tdr_wait_ready();
  env.apb.write_ok(REG_IRQ_ENABLE, 32'hf);
  env.irq_enable = 32'hf;

  for (int round = 0; round < 12; round++) begin
    longint unsigned take;
    longint unsigned tdr_cycle = 0;
    longint unsigned apb_cycle;
    longint unsigned serve[$];
    int delay;
    bit [31:0] word;
    bit slverr;
    longint unsigned access;
    int unsigned n;
    pl_tb_tdr_rsp_t answer;
    bit tdr_reads = round % 3 == 2;

    // An error with no test mode sets IRQ_STATUS.ERROR, which the TDR clears
    env.apb.write_ok(REG_CTRL, 32'h1 << CTRL_START);
    repeat (8) env.next_cycle();
    @(negedge env.probe.clk);
    pl_tb_report::check(env.probe.irq, "o_irq low with IRQ_STATUS.ERROR set");
    n = env.tap.takes.size();
    fork
      tdr_write(REG_IRQ_STATUS, 32'h1 << IRQ_ERROR);
      begin
        bit [31:0] irq_status;
        bit irq_seen[longint unsigned];
        do begin
          @(negedge env.probe.clk);
          irq_seen[env.probe.cycle] = env.probe.irq;
          env.next_cycle();
        end while (env.tap.takes.size() <= n || env.probe.cycle < env.tap.takes[n] + 12);
        take = env.tap.takes[n];
        foreach (irq_seen[c]) begin
          if (tdr_cycle == 0 && irq_seen.exists(c - 1) && irq_seen[c-1] && !irq_seen[c])
            tdr_cycle = c - 2;
        end
        env.apb.read_ok(REG_IRQ_STATUS, irq_status);
        pl_tb_report::check(!irq_status[IRQ_ERROR], $sformatf(
                            "IRQ_STATUS %h after the TDR write of 1 to ERROR", irq_status));
      end
    join
    delay = int'(tdr_cycle - take);
    pl_tb_report::info(
        $sformatf(
        "TDR write of IRQ_STATUS taken in cycle %0d, o_irq falls in %0d", take, tdr_cycle + 2));
    env.tdr_serve(take, REG_IRQ_STATUS, serve);
    pl_tb_report::check(tdr_in(tdr_cycle, serve), $sformatf(
                        "TDR write of IRQ_STATUS taken in cycle %0d served in cycle %0d, expected %s",
                        take,
                        tdr_cycle,
                        tdr_cycles_text(
                            serve
                        )
                        ));
    if (!tdr_in(tdr_cycle, serve)) continue;

    // APB writes IRQ_ENABLE in the cycle the TDR access should take
    env.apb.write_ok(REG_IRQ_ENABLE, 32'hf);
    n = env.tap.takes.size();
    fork
      if (tdr_reads) tdr_expect(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE behind an APB write");
      else tdr_write(REG_IRQ_ENABLE, 32'h5);
      begin
        while (env.tap.takes.size() <= n) env.next_cycle();
        take = env.tap.takes[n];
        apb_cycle = take + longint'(delay);
        if (apb_cycle < env.probe.cycle + 2) begin
          pl_tb_report::error(
              $sformatf("TDR access %0d cycles after its take is too early to aim APB at it", delay
              ));
          apb_cycle = env.probe.cycle + 2;
        end
        env.apb.write(REG_IRQ_ENABLE, 32'h0, slverr, access, apb_cycle);
        env.apb.read(REG_IRQ_ENABLE, word, slverr, access);
      end
    join
    if (!tdr_reads) begin
      pl_tb_report::check(word == 32'h5, $sformatf(
                          "IRQ_ENABLE %h after an APB write of 0 that met a TDR write of 5", word));
      env.apb.read_ok(REG_IRQ_ENABLE, word);
      pl_tb_report::check(word == 32'h5, $sformatf("IRQ_ENABLE %h after the meeting", word));
    end
    env.apb.write_ok(REG_IRQ_ENABLE, 32'hf);
  end
  env.apb.write_ok(REG_IRQ_STATUS, 32'hf);
endtask

// TCK side predicted edge by edge from the request and answer edges of the specification. The
// answered fields are what a capture reports, and the request fields belong to the request in
// flight until its answer is taken.
typedef struct {
  bit        in_flight;
  longint    answer;
  longint    last_answer;
  bit        answered;
  bit        tag;
  bit        error;
  bit [31:0] rdata;
  bit        request_tag;
  bit        request_error;
  bit [31:0] request_rdata;
  bit        overrun;
  bit [31:0] seed_lo;
} tdr_edge_model_t;

tdr_edge_model_t edge_model;
longint tck_edge;
bit chain_at_update;
bit [TDR_WIDTH-1:0] chain_word;
bit [TDR_WIDTH-1:0] chain_last;
int unsigned chain_requests;
int unsigned chain_drops;
int unsigned chain_overruns_seen;
int unsigned chain_both_seen;

function void edge_restart();
  edge_model.in_flight = 1'b0;
  edge_model.answer = 0;
  edge_model.last_answer = -1000;
  edge_model.answered = 1'b0;
  edge_model.tag = 1'b0;
  edge_model.error = 1'b0;
  edge_model.rdata = '0;
  edge_model.request_tag = 1'b0;
  edge_model.request_error = 1'b0;
  edge_model.request_rdata = '0;
  edge_model.overrun = 1'b0;
  tck_edge = 0;
  chain_at_update = 1'b0;
endfunction

// An answer taken at or before edge e
function void edge_settle(longint e);
  if (edge_model.in_flight && edge_model.answer <= e) begin
    edge_model.in_flight = 1'b0;
    edge_model.answered = 1'b1;
    edge_model.last_answer = edge_model.answer;
    edge_model.tag = edge_model.request_tag;
    edge_model.error = edge_model.request_error;
    edge_model.rdata = edge_model.request_rdata;
  end
endfunction

// The registers a chained scan can reach. A short scan turns the response into the next word,
// so its address is made of response bits and lands on ID, CAPABILITY or an unmapped address.
function void edge_access(bit [TDR_WIDTH-1:0] word);
  bit write = word[1:0] == TDR_WRITE;
  bit [11:0] addr = word[14:3];
  bit [31:0] data = word[46:15];
  bit unmapped = addr[1:0] != 0 || addr >= REG_CHECKPOINT0 + 12'(8 * CHECKPOINT_DEPTH);
  edge_model.request_error = 1'b0;
  edge_model.request_rdata = '0;
  if (unmapped) edge_model.request_error = 1'b1;
  else if ((addr == REG_ID || addr == REG_CAPABILITY) && write) edge_model.request_error = 1'b1;
  else if (addr == REG_ID) edge_model.request_rdata = BLOCK_ID;
  else if (addr == REG_CAPABILITY) edge_model.request_rdata = tdr_capability();
  else if (addr == REG_CFG_SEED_LO && write) edge_model.seed_lo = data;
  else if (addr == REG_CFG_SEED_LO) edge_model.request_rdata = edge_model.seed_lo;
  else
    pl_tb_report::error($sformatf("a chained scan reached address %h, which is not predicted", addr
                        ));
endfunction

// Update-DR left at edge e. A request is in flight up to and including its answer edge, and its
// level rises no earlier than three edges after the previous answer. An answer that no capture
// has taken yet stays done beside the new request.
function void edge_update(longint e, bit [TDR_WIDTH-1:0] word);
  if (word[1:0] == TDR_NOP || word[1:0] == TDR_NOP3) return;
  edge_settle(e - 1);
  if (edge_model.in_flight) begin
    edge_model.overrun = 1'b1;
    chain_drops++;
    return;
  end
  edge_model.in_flight = 1'b1;
  edge_model.answer = ((e > edge_model.last_answer + 3) ? e : edge_model.last_answer + 3) + 3;
  edge_model.request_tag = word[2];
  edge_access(word);
  chain_requests++;
endfunction

// Capture-DR left at edge c
function bit [TDR_WIDTH-1:0] edge_capture(longint c);
  bit [TDR_WIDTH-1:0] response = '0;
  edge_settle(c);
  response[0] = edge_model.answered;
  response[2] = edge_model.in_flight;
  response[3] = edge_model.overrun;
  if (edge_model.answered) begin
    response[1] = edge_model.error;
    response[5] = edge_model.tag;
    response[46:15] = edge_model.rdata;
  end
  edge_model.answered = 1'b0;
  edge_model.overrun  = 1'b0;
  return response;
endfunction

// One DR scan of the given number of shifts, from Run-Test/Idle or straight from the Update-DR
// of the previous scan, stopping in Update-DR. A scan of no shifts goes from Capture-DR through
// Exit1-DR, so Update-DR takes the captured response itself. Every TCK edge is counted, so
// nothing may wait between two scans. The shifted-out bits are checked against the prediction.
task automatic chain_scan(int unsigned bits, bit [TDR_WIDTH-1:0] tdi, string what);
  bit unused;
  bit [TDR_WIDTH-1:0] seen = '0;
  bit [TDR_WIDTH-1:0] known = {TDR_WIDTH{1'b1}} >> (TDR_WIDTH - bits);
  longint capture_edge;

  env.tap.step(1'b1, 1'b0, unused);
  tck_edge++;
  if (chain_at_update) edge_update(tck_edge, chain_word);
  env.tap.step(1'b0, 1'b0, unused);
  tck_edge++;
  env.tap.step(bits == 0, 1'b0, unused);
  tck_edge++;
  capture_edge = tck_edge;
  chain_last   = edge_capture(capture_edge);
  for (int i = 0; i < int'(bits); i++) begin
    bit out;
    env.tap.step(i == int'(bits) - 1, tdi[i], out);
    tck_edge++;
    seen[i] = out;
  end
  env.tap.step(1'b1, 1'b0, unused);
  tck_edge++;
  chain_at_update = 1'b1;
  if (bits == TDR_WIDTH) chain_word = tdi;
  else if (bits == 0) chain_word = chain_last;
  else chain_word = (chain_last >> bits) | (tdi << (TDR_WIDTH - bits));

  if (bits == TDR_WIDTH && seen[3]) chain_overruns_seen++;
  if (bits == TDR_WIDTH && seen[0] && seen[2]) chain_both_seen++;
  pl_tb_report::check(((seen ^ chain_last) & known) == 0, $sformatf(
                      "%s, capture at edge %0d: expected %h seen %h (%0d bits shifted out)",
                      what,
                      capture_edge,
                      chain_last & known,
                      seen & known,
                      bits
                      ));
endtask

task automatic chain_idle(int unsigned count);
  bit unused;
  for (int i = 0; i < int'(count); i++) begin
    env.tap.step(1'b0, 1'b0, unused);
    tck_edge++;
    if (i == 0 && chain_at_update) edge_update(tck_edge, chain_word);
  end
  chain_at_update = 1'b0;
endtask

function bit [TDR_WIDTH-1:0] chain_request();
  case ($urandom_range(
      2, 0
  ))
    0: return pl_tb_tap::word(TDR_READ, REG_ID, $urandom, 1'($urandom));
    1: return pl_tb_tap::word(TDR_READ, REG_CFG_SEED_LO, $urandom, 1'($urandom));
    default: return pl_tb_tap::word(TDR_WRITE, REG_CFG_SEED_LO, $urandom, 1'($urandom));
  endcase
endfunction

// A whole-word request, then scans of the given numbers of shifts straight after it, then
// whole-word no-op scans until the prediction shows nothing left in flight
task automatic chain_trial(int unsigned lengths[$]);
  bit [TDR_WIDTH-1:0] response;
  int unsigned polls = 0;
  string text = "";

  // Nothing pending or sticky when the chain starts
  do begin
    env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 2);
    polls++;
  end while (response[3:0] != 0 && polls < 6);
  pl_tb_report::check(response[4:0] == 0, $sformatf("TDR not idle before a chain: %h", response));
  edge_restart();
  chain_requests = 0;
  chain_drops = 0;

  foreach (lengths[k]) text = {text, (k == 0) ? "" : " ", $sformatf("%0d", lengths[k])};
  if (lengths.size() == 0) text = "of no scans";
  chain_scan(TDR_WIDTH, chain_request(), "whole-word request");
  foreach (lengths[k]) begin
    bit [TDR_WIDTH-1:0] tdi = TDR_WIDTH'({$urandom, $urandom});
    if (lengths[k] == TDR_WIDTH) tdi = chain_request();
    chain_scan(lengths[k], tdi, $sformatf(
               "%0d-bit scan %0d of the chain %s", lengths[k], k + 1, text));
  end
  chain_scan(TDR_WIDTH, pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), {
             "whole-word no-op after the chain ", text});
  polls = 0;
  do begin
    chain_idle(2);
    chain_scan(TDR_WIDTH, pl_tb_tap::word(TDR_NOP3, '0, '0, 1'b0), "no-op poll after the chain");
    polls++;
  end while ((chain_last[0] || chain_last[2]) && polls < 4);
  chain_idle(1);
  pl_tb_report::info($sformatf(
                     "chain %s after a whole word: %0d requests, %0d dropped as predicted",
                     text,
                     chain_requests,
                     chain_drops
                     ));
endtask

function automatic void chain_lengths(output int unsigned lengths[$], input int unsigned bits,
                                      input int unsigned count);
  lengths.delete();
  repeat (count) lengths.push_back(bits);
endfunction

// Chained DR scans of at most one bit, whose words are made of the captured responses, and
// chains of two or more bits, which are never dropped
task automatic tdr_short_scans();
  bit [31:0] word;
  int unsigned lengths[$];
  int unsigned one_bit_requests = 0;
  int unsigned one_bit_drops = 0;
  int unsigned one_bit_overruns = 0;
  int unsigned mixed_drops = 0;
  int unsigned longer_drops = 0;

  env.set_deadline(1200000);
  tdr_wait_ready();
  edge_model.seed_lo = $urandom;
  env.apb.write_ok(REG_CFG_SEED_LO, edge_model.seed_lo);
  tdr_expect(REG_ID, BLOCK_ID, "ID");

  // Every one-bit chain up to ten scans, so that each capture position is seen whole once. The
  // word taken at each Update-DR is the response shifted by one, with op {busy, error}.
  chain_overruns_seen = 0;
  chain_both_seen = 0;
  for (int count = 0; count <= 10; count++) begin
    chain_lengths(lengths, 1, count);
    chain_trial(lengths);
    one_bit_requests += chain_requests;
    one_bit_drops += chain_drops;
  end
  one_bit_overruns = chain_overruns_seen;
  pl_tb_report::info($sformatf(
                     {
                       "one-bit chains: %0d requests and %0d drops predicted, %0d overruns and ",
                       "%0d answers beside a request captured whole"
                     },
                     one_bit_requests,
                     one_bit_drops,
                     one_bit_overruns,
                     chain_both_seen
                     ));
  pl_tb_report::check(one_bit_requests > 11 && chain_both_seen != 0, $sformatf(
                      "one-bit chains: %0d requests, %0d captures with done and busy",
                      one_bit_requests,
                      chain_both_seen
                      ));

  // Scans of zero and one bit mixed. A zero-bit scan right after a one-bit write takes its
  // Update-DR at the answer edge of that write, so it is dropped with overrun.
  chain_overruns_seen = 0;
  lengths = {1, 0};
  chain_trial(lengths);
  mixed_drops += chain_drops;
  for (int round = 0; round < 10; round++) begin
    lengths.delete();
    repeat ($urandom_range(8, 2)) lengths.push_back($urandom_range(1, 0));
    chain_trial(lengths);
    mixed_drops += chain_drops;
  end
  pl_tb_report::info($sformatf(
                     "zero- and one-bit chains: %0d drops predicted, %0d overruns captured whole",
                     mixed_drops,
                     chain_overruns_seen
                     ));
  pl_tb_report::check(mixed_drops != 0 && chain_overruns_seen != 0, $sformatf(
                      "zero- and one-bit chains: %0d drops predicted, %0d overruns captured",
                      mixed_drops,
                      chain_overruns_seen
                      ));

  chain_overruns_seen = 0;
  for (int round = 0; round < 4; round++) begin
    chain_lengths(lengths, 2, $urandom_range(16, 4));
    chain_trial(lengths);
    longer_drops += chain_drops;
  end
  chain_lengths(lengths, 3, 6);
  chain_trial(lengths);
  longer_drops += chain_drops;
  chain_lengths(lengths, TDR_WIDTH, 5);
  chain_trial(lengths);
  longer_drops += chain_drops;
  pl_tb_report::info($sformatf(
                     "chains of two or more bits: %0d drops predicted, %0d overruns captured whole",
                     longer_drops,
                     chain_overruns_seen
                     ));
  pl_tb_report::check(longer_drops == 0 && chain_overruns_seen == 0, $sformatf(
                      "chains of two or more bits: %0d drops predicted, %0d overruns captured",
                      longer_drops,
                      chain_overruns_seen
                      ));

  env.apb.read_ok(REG_CFG_SEED_LO, word);
  pl_tb_report::check(word == edge_model.seed_lo, $sformatf(
                      "CFG_SEED_LO %h after the chains, predicted %h", word, edge_model.seed_lo));
  tdr_expect(REG_ID, BLOCK_ID, "ID after the chains");
endtask

// Holding registers after an i_clk reset alone. MISR_LO and SIG_LO are read in a run through
// the TDR, and MISR_LO through APB. TRST keeps the TDR's high words, and i_rst_n clears both
// ports' words.
task automatic tdr_hold_reset();
  pl_tb_cfg cfg;
  pl_tb_model plan;
  bit [31:0] word;
  bit [31:0] tdr_high = '0;
  bit [31:0] sig_high = '0;
  bit [31:0] cycles_high;
  bit [31:0] apb_high = '0;
  bit [TDR_WIDTH-1:0] response;
  bit slverr;
  longint unsigned access;
  longint unsigned first_strobe = 0;
  int unsigned reports = 0;

  env.set_deadline(800000);
  tdr_wait_ready();

  // Long loads, so that the reads fall inside the run, and an interval per pattern
  cfg = env.new_cfg();
  cfg.allowed_modes = built_modes();
  cfg.min_patterns = 8;
  cfg.max_patterns = 8;
  do begin
    env.randomize_valid(cfg);
    cfg.divider      = 4'(MAX_DIVIDER);
    cfg.chain_len    = 9'(NUM_CHAINS);
    cfg.interval_len = 16'd1;
    cfg.compare      = 1'b0;
    cfg.post_randomize();
  end while (env.check_cfg(
      cfg
  ) != ERR_NONE);
  pl_tb_report::info({"run: ", cfg.describe()});
  env.write_config(cfg);
  env.clear_irqs();
  enter_test_mode();
  plan = env.timing_model(cfg, env.probe.cycle + 24);
  foreach (plan.strobes[j])
    if (first_strobe == 0 && plan.strobes[j].compact) first_strobe = plan.strobes[j].cycle;
  pl_tb_report::check(plan.sigs.size() > 1, $sformatf(
                      "the run closes %0d intervals, at least two are needed", plan.sigs.size()));
  tdr_set_checkers(cfg);
  env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, plan.start_cycle);
  env.wait_until(first_strobe + 64);

  // A nonzero high word on each port
  for (int tries = 0; tries < 3 && tdr_high == 0; tries++) begin
    tdr_read(REG_MISR_LO, word);
    tdr_read(REG_MISR_HI, tdr_high);
  end
  for (int tries = 0; tries < 3 && apb_high == 0; tries++) begin
    env.apb.read_ok(REG_MISR_LO, word);
    env.apb.read_ok(REG_MISR_HI, apb_high);
  end
  pl_tb_report::check(
      tdr_high != 0 && apb_high != 0, $sformatf(
      "MISR high word in the run: %h through the TDR, %h through APB", tdr_high, apb_high));
  tdr_read(REG_CYCLES_LO, word);
  tdr_read(REG_CYCLES_HI, cycles_high);

  // SIG of the first interval, read before the second one closes
  if (plan.sigs.size() != 0) env.wait_until(longint'(plan.sigs[0].cycle) + 8);
  tdr_read(REG_SIG_LO, word);
  tdr_read(REG_SIG_HI, sig_high);
  pl_tb_report::check(sig_high != 0, "SIG high word 0 through the TDR in the run");

  // TRST resets the TCK side only
  env.tap.trst_reset();
  env.tap.load_ir();
  tdr_expect(REG_MISR_HI, tdr_high, "MISR_HI after TRST");
  tdr_expect(REG_SIG_HI, sig_high, "SIG_HI after TRST");
  tdr_expect(REG_CYCLES_HI, cycles_high, "CYCLES_HI after TRST");
  env.apb.read_ok(REG_STATUS, word);
  pl_tb_report::check(word[STAT_BUSY], $sformatf("STATUS %h, the run should still be busy", word));

  // i_rst_n alone in the run
  env.reset($urandom_range(8, 1));
  env.apb.read_ok(REG_MISR_HI, word);
  pl_tb_report::check(word == 0, $sformatf("APB MISR_HI %h after an i_clk reset", word));

  // The first captures after the clock side is back report the reset
  repeat (120) env.next_cycle();
  for (int i = 0; i < 4; i++) begin
    env.tap.scan(pl_tb_tap::word(TDR_NOP, '0, '0, 1'b0), response, 1);
    if (response[4]) reports++;
    else break;
  end
  pl_tb_report::check(reports >= 1 && !response[4], $sformatf(
                      "%0d captures reported the i_clk reset, last response %h", reports, response
                      ));
  tdr_expect(REG_MISR_HI, 32'h0, "MISR_HI through the TDR after an i_clk reset");
  tdr_expect(REG_SIG_HI, 32'h0, "SIG_HI through the TDR after an i_clk reset");
  tdr_expect(REG_CYCLES_HI, 32'h0, "CYCLES_HI through the TDR after an i_clk reset");
  env.apb.read_ok(REG_MISR_HI, word);
  pl_tb_report::check(word == 0, $sformatf("APB MISR_HI %h after the TDR read", word));
endtask
