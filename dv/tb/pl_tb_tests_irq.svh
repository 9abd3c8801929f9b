// Interrupt status writes that meet their events, and CTRL writes of both ports in a row

// Runs the named test and sets known, or leaves known low for a name it does not know
task automatic run_irq_test(string test_name, output bit known);
  known = 1'b1;
  case (test_name)
    "irq_interval_clear": irq_interval_clear();
    "irq_clear_meet": irq_clear_meet();
    "ctrl_two_ports": ctrl_two_ports();
    default: known = 1'b0;
  endcase
endtask

// One access of a scenario, in cycles counted from the START access
typedef struct {
  int        cycle;
  bit        tdr;
  bit        write;
  bit [11:0] addr;
  bit [31:0] data;
} irq_access_t;

typedef enum int {
  IRQ_EVENT_DONE,
  IRQ_EVENT_INTERVAL,
  IRQ_EVENT_ABORTED,
  IRQ_EVENT_START_CHECK,
  IRQ_EVENT_APPLY_CHECK,
  IRQ_EVENT_START_BUSY,
  IRQ_EVENT_APPLY_PENDING,
  IRQ_EVENT_CFG_LOCKED
} irq_event_e;

function irq_access_t irq_access(int cycle, bit tdr, bit write, bit [11:0] addr, bit [31:0] data);
  irq_access_t access;
  access.cycle = cycle;
  access.tdr   = tdr;
  access.write = write;
  access.addr  = addr;
  access.data  = data;
  return access;
endfunction

function bit irq_staged(bit [11:0] addr);
  return (addr >= REG_CFG_MODE && addr <= REG_CFG_SEED_HI) ||
      (addr >= REG_STATIC_MASK0 && addr < REG_STATIC_MASK0 + 12'(4 * STATIC_MASK_WORDS));
endfunction

function string irq_port(bit tdr);
  return tdr ? "TDR" : "APB";
endfunction

// TCK edges against i_clk

// One rising edge of each clock. Neither clock is stopped in these tests, so the i_clk cycle of
// every later TCK edge follows from them.
longint unsigned irq_clk_time;
longint unsigned irq_clk_cycle;
longint unsigned irq_tck_time;
longint unsigned irq_tck_period;

task automatic irq_clock_refs();
  longint unsigned first;
  @(posedge env.tap.vif.tck);
  first = $time;
  @(posedge env.tap.vif.tck);
  irq_tck_time   = $time;
  irq_tck_period = irq_tck_time - first;
  env.next_cycle();
  irq_clk_time  = $time - DRIVE_DELAY;
  irq_clk_cycle = env.probe.cycle;
endtask

// The i_clk cycle in which TCK edge k after the reference edge falls
function longint unsigned irq_tck_cycle(int unsigned k);
  longint unsigned edge_time = irq_tck_time + longint'(k) * irq_tck_period;
  return irq_clk_cycle + (edge_time - irq_clk_time) / CLK_PERIOD;
endfunction

// Model side

function void irq_register(pl_tb_model model, irq_access_t access, longint unsigned cycle,
                           pl_tb_cfg cfg, bit [31:0] apply_mode);
  if (!access.write) return;
  if (access.addr == REG_CTRL) begin
    if (access.data[CTRL_ABORT]) begin
      model.add_abort(cycle);
    end else begin
      if (access.data[CTRL_START] && cycle != model.start_cycle) model.add_start(cycle);
      if (access.data[CTRL_APPLY])
        model.add_apply(cycle, apply_mode, cfg.domain_word(), cfg.static_mask);
    end
  end else if (access.addr == REG_IRQ_STATUS) begin
    model.add_irq_clear(cycle, access.data[IRQ_W-1:0]);
  end else if (irq_staged(access.addr)) begin
    model.add_staged_write(cycle);
  end
endfunction

// o_irq in every cycle and every read of IRQ_STATUS and ERROR against one model
function int unsigned irq_misses(pl_tb_model model, longint unsigned first, longint unsigned last,
                                 bit [IRQ_W-1:0] enable, bit report);
  int unsigned misses = 0;
  for (longint unsigned c = first; c <= last; c++) begin
    bit want = model.irq_line_at(c, enable);
    bit seen = env.monitor.at(c).irq;
    if (report) pl_tb_report::checks++;
    if (seen == want) continue;
    misses++;
    if (report)
      env.scoreboard.mismatch("o_irq", $sformatf(
                              "cycle %0d expected %0d seen %0d (IRQ_STATUS %h in cycle %0d)",
                              c,
                              want,
                              seen,
                              model.irq_status_at(
                                  c - 1
                              ),
                              c - 1
                              ));
  end
  foreach (env.apb.log[i]) begin
    pl_tb_apb_access_t access = env.apb.log[i];
    bit [31:0] want;
    if (access.write || access.cycle < first || access.cycle > last) continue;
    if (access.addr == REG_IRQ_STATUS) begin
      want = 32'(model.irq_status_at(access.cycle));
    end else if (access.addr == REG_ERROR) begin
      err_code_e code;
      bit irq;
      model.error_at(access.cycle, code, irq);
      want = 32'(code);
    end else begin
      continue;
    end
    if (report) pl_tb_report::checks++;
    if (access.data == want && !access.slverr) continue;
    misses++;
    if (report)
      env.scoreboard.mismatch("IRQ_STATUS/ERROR read", $sformatf(
                              "APB read of %h in cycle %0d gave %h slverr %0d, expected %h",
                              access.addr,
                              access.cycle,
                              access.data,
                              access.slverr,
                              want
                              ));
  end
  return misses;
endfunction

// ERROR, IRQ_STATUS and o_irq after a scenario
task automatic irq_end_check(string what, pl_tb_model model, bit [IRQ_W-1:0] enable);
  bit [31:0] word;
  bit slverr;
  longint unsigned access;
  err_code_e code;
  bit irq;
  env.apb.read(REG_ERROR, word, slverr, access);
  model.error_at(access, code, irq);
  pl_tb_report::check(word == 32'(code), $sformatf(
                      "%s: ERROR %h in cycle %0d, expected %h", what, word, access, code));
  env.apb.read(REG_IRQ_STATUS, word, slverr, access);
  pl_tb_report::check(
      word == 32'(model.irq_status_at(access)), $sformatf(
      "%s: IRQ_STATUS %h in cycle %0d, expected %h", what, word, access, model.irq_status_at(access)
      ));
  @(negedge env.probe.clk);
  pl_tb_report::check(env.probe.irq == model.irq_line_at(env.probe.cycle, enable), $sformatf(
                      "%s: o_irq %0d in cycle %0d", what, env.probe.irq, env.probe.cycle));
endtask

// One TDR access, taken at a planned TCK edge
task automatic irq_tdr(irq_access_t access, longint unsigned release_at, longint unsigned take,
                       output pl_tb_tdr_rsp_t answer);
  pl_tb_tdr_rsp_t previous;
  int unsigned captures;
  int unsigned n = env.tap.takes.size();
  bit tag = env.tap.tag;
  env.tap.request(access.write ? TDR_WRITE : TDR_READ, access.addr, access.data, previous, 1, -1, 0,
                  release_at);
  pl_tb_report::check(env.tap.takes.size() > n && env.tap.takes[n] == take, $sformatf(
                      "TDR request taken in cycle %0d, planned for %0d",
                      (env.tap.takes.size() > n) ? env.tap.takes[n] : 0,
                      take
                      ));
  tdr_answer(1'b0, answer, captures);
  pl_tb_report::check(answer.done && answer.tag == tag && !answer.overrun, {
                      "TDR answer: ", pl_tb_tap::show(answer)});
endtask

// One run (or one refused START) with accesses in planned cycles, at most one of them through
// the TDR. The START is written through APB in cycle 0 of the plan. Reads of the given registers
// fill every other free cycle from read_first to read_last. The model is chosen among the serve
// cycles that the specification allows for the TDR access.
task automatic irq_scenario(input string what, input pl_tb_cfg cfg, input irq_access_t accesses[$],
                            input bit [IRQ_W-1:0] enable, input bit [31:0] apply_mode,
                            input int read_first, input int read_last,
                            input bit [11:0] read_addrs[$], input bit x_run,
                            output pl_tb_model chosen);
  irq_access_t items[$];
  irq_access_t tdr_item;
  pl_tb_apb_access_t plan[$];
  pl_tb_model models[$];
  pl_tb_tdr_rsp_t answer;
  int serve[$];
  bit has_tdr = 1'b0;
  bit forced = 1'b1;
  longint take_offset = 0;
  longint unsigned a;
  longint unsigned take = 0;
  longint unsigned release_at = 0;
  longint unsigned last;
  longint unsigned abort_at = 0;
  int unsigned reads = 0;
  int best = 0;
  int unsigned fewest = 0;

  env.write_config(cfg);
  env.apb.write_ok(REG_IRQ_STATUS, 32'hf);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'(enable));
  env.irq_enable = 32'(enable);
  enter_test_mode();

  // APB accesses, the START first
  items.push_back(irq_access(0, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
  foreach (accesses[i]) begin
    if (!accesses[i].tdr) begin
      items.push_back(accesses[i]);
    end else begin
      if (has_tdr) $fatal(1, "%s: two TDR accesses in one scenario", what);
      tdr_item = accesses[i];
      has_tdr  = 1'b1;
    end
  end

  // An APB access in the cycle before the TDR access fixes its serve cycle, so a read is put
  // there where the APB transfers leave room. Otherwise either of its two serve cycles can occur.
  if (has_tdr) begin
    bit forcing = 1'b0;
    bit blocked = 1'b0;
    foreach (items[i]) begin
      if (items[i].cycle == tdr_item.cycle - 1) forcing = 1'b1;
      if (items[i].cycle == tdr_item.cycle - 2 || items[i].cycle == tdr_item.cycle) blocked = 1'b1;
    end
    if (!forcing && !blocked) begin
      items.push_back(irq_access(tdr_item.cycle - 1, 1'b0, 1'b0, read_addrs[0], '0));
      forcing = 1'b1;
    end
    forced = forcing;
    take_offset = longint'(tdr_item.cycle) - (forced ? 4 : 3);
    serve.push_back(tdr_item.cycle);
    if (!forced) serve.push_back(tdr_item.cycle + 1);
    foreach (items[i]) begin
      foreach (serve[s])
      if (items[i].cycle == serve[s])
        $fatal(1, "%s: APB access in cycle %0d would move the TDR access", what, items[i].cycle);
    end
  end

  // Reads in every other cycle that the other accesses leave free
  for (int c = (read_first < 2) ? 2 : read_first; c <= read_last; c += 2) begin
    bit free = 1'b1;
    foreach (items[i]) if (items[i].cycle > c - 2 && items[i].cycle < c + 2) free = 1'b0;
    foreach (serve[s]) if (c == serve[s]) free = 1'b0;
    if (has_tdr && !forced && c == serve[0] - 1) free = 1'b0;
    if (!free) continue;
    items.push_back(irq_access(c, 1'b0, 1'b0, read_addrs[reads%read_addrs.size()], '0));
    reads++;
  end
  items.sort() with (item.cycle);

  // START cycle. With a TDR access it follows from the TCK edge that takes the request.
  if (has_tdr) begin
    int unsigned k = 60;
    irq_clock_refs();
    while (longint'(irq_tck_cycle(k)) - take_offset < longint'(env.probe.cycle) + 40) k++;
    take = irq_tck_cycle(k);
    a = longint'(take) - take_offset;
    release_at = irq_tck_cycle(k - 5) + TAP_PAUSE_LEAD;
  end else begin
    a = env.probe.cycle + 30;
  end

  // One model for each cycle that can serve the TDR access
  if (!has_tdr) serve.push_back(0);
  foreach (serve[s]) begin
    pl_tb_model model = env.new_model(cfg);
    if (x_run) begin
      model.demo_mode = DEMO_UNKNOWN;
      model.allow_unmasked_x = 1'b1;
    end
    model.start_cycle = a;
    foreach (items[i]) irq_register(model, items[i], a + items[i].cycle, cfg, apply_mode);
    if (has_tdr) irq_register(model, tdr_item, a + serve[s], cfg, apply_mode);
    model.predict();
    models.push_back(model);
  end

  foreach (items[i]) begin
    pl_tb_apb_access_t access;
    access.cycle  = a + items[i].cycle;
    access.write  = items[i].write;
    access.addr   = items[i].addr;
    access.data   = items[i].data;
    access.slverr = 1'b0;
    plan.push_back(access);
  end
  foreach (accesses[i]) begin
    if (accesses[i].write && accesses[i].addr == REG_CTRL && accesses[i].data[CTRL_ABORT] &&
        (abort_at == 0 || a + accesses[i].cycle < abort_at))
      abort_at = a + accesses[i].cycle;
  end

  pl_tb_report::info($sformatf("%s: START in cycle %0d, %s", what, a, cfg.describe()));
  foreach (accesses[i]) begin
    string when = $sformatf("%0d", a + accesses[i].cycle);
    if (accesses[i].tdr && !forced) when = {when, " or the cycle after"};
    pl_tb_report::info($sformatf(
                       "%s: %s %s of %h = %h in cycle %s",
                       what,
                       irq_port(
                           accesses[i].tdr
                       ),
                       accesses[i].write ? "write" : "read",
                       accesses[i].addr,
                       accesses[i].data,
                       when
                       ));
  end

  // Run
  last = a + 24;
  if (models[0].start_error == ERR_NONE) last = models[0].end_cycle + pl_tb_env::RUN_TAIL;
  if (a + items[items.size()-1].cycle + 8 > last) last = a + items[items.size()-1].cycle + 8;
  if (has_tdr && a + serve[serve.size()-1] + 8 > last) last = a + serve[serve.size()-1] + 8;
  // The TDR answer is scanned out after the run
  env.set_deadline(last - env.probe.cycle + 1200);
  tdr_set_checkers(cfg);
  env.monitor.start(a + 1);
  fork
    env.apb.burst(plan);
    if (has_tdr) irq_tdr(tdr_item, release_at, take, answer);
    if (abort_at != 0) begin
      env.wait_until(abort_at);
      env.probe.abort_seen = 1'b1;
    end
  join
  env.wait_until(last + 1);
  env.monitor.stop();

  foreach (models[m]) begin
    int unsigned misses = irq_misses(models[m], a + 1, last, enable, 1'b0);
    if (models.size() > 1)
      pl_tb_report::info(
          $sformatf(
          "%s: %0d misses if the TDR access is served in cycle %0d", what, misses, a + serve[m]));
    if (m == 0 || misses < fewest) begin
      fewest = misses;
      best   = m;
    end
  end
  chosen = models[best];
  if (has_tdr)
    pl_tb_report::info($sformatf(
                       "%s: the TDR access fits serve cycle %0d, %s (%0d misses)",
                       what,
                       a + serve[best],
                       (best == 0) ? "as planned" : "one cycle after the planned one",
                       fewest
                       ));
  fewest = irq_misses(chosen, a + 1, last, enable, 1'b1);
  if (fewest != 0)
    pl_tb_report::error($sformatf("%s: %0d misses of o_irq, IRQ_STATUS or ERROR", what, fewest));

  // PSLVERR only on staged writes while locked
  foreach (items[i]) begin
    bit want = items[i].write && irq_staged(
        items[i].addr
    ) && chosen.staged_locked(
        a + items[i].cycle
    );
    foreach (plan[p]) begin
      if (plan[p].cycle == a + items[i].cycle)
        pl_tb_report::check(plan[p].slverr == want, $sformatf(
                            "%s: PSLVERR %0d on the APB access to %h in cycle %0d",
                            what,
                            plan[p].slverr,
                            plan[p].addr,
                            plan[p].cycle
                            ));
    end
  end
  if (has_tdr) begin
    bit want = tdr_item.write && irq_staged(tdr_item.addr) && chosen.staged_locked(a + serve[best]);
    pl_tb_report::check(answer.error == want, $sformatf(
                        "%s: TDR answer error %0d, expected %0d", what, answer.error, want));
  end

  if (chosen.start_error != ERR_NONE) begin
    irq_end_check(what, chosen, enable);
    return;
  end
  env.scoreboard.compare_cycles(chosen, env.monitor, a + 1, last);
  env.scoreboard.compare_channels(chosen, env.monitor, a + 1, last);
  env.scoreboard.compare_strobes(chosen, env.monitor, last);
  env.scoreboard.compare_sigs(chosen, env.monitor);
  env.scoreboard.compare_status(chosen, env.monitor, last, x_run);
  env.check_reads('{chosen}, a + 1, last);
  if (chosen.applies.size() != 0) env.active_settle = env.settle_of(chosen.applies[$].cfg_mode);
  else env.active_settle = env.settle_of(cfg.mode_word());
  if (!x_run) begin
    env.check_end_registers(chosen);
  end else begin
    irq_end_check(what, chosen, enable);
    env.last_status  = chosen.status_end;
    env.last_pattern = chosen.pattern_end;
  end
endtask

// Case A and the sweep around it

// W1C of INTERVAL in a cycle around the one in which interval 0 sets it, with reads of
// IRQ_STATUS in every other free cycle
task automatic irq_interval_run(string what, pl_tb_cfg cfg, int interval_set, int offset, bit tdr,
                                int parity);
  pl_tb_model model;
  longint unsigned after;
  irq_access_t accesses[$];
  accesses.push_back(irq_access(
                     interval_set + offset, tdr, 1'b1, REG_IRQ_STATUS, 32'h1 << IRQ_INTERVAL));
  irq_scenario(what, cfg, accesses, 4'hf, cfg.mode_word(), interval_set - 6 + parity,
               interval_set + 9, '{REG_IRQ_STATUS}, 1'b1, model);
  pl_tb_report::check(
      model.sigs.size() == 2 && model.sigs[0].cycle + 1 == model.start_cycle + interval_set,
      $sformatf("%s: the model's first close moved", what));

  // A write up to the cycle of the event leaves the bit set
  after = model.start_cycle + interval_set + ((offset > 0) ? offset : 0) + 1;
  pl_tb_report::check(model.irq_status_at(after) [IRQ_INTERVAL] == (offset <= 0), $sformatf(
                      "%s: the model gives INTERVAL %0d in cycle %0d",
                      what,
                      model.irq_status_at(
                          after
                      ) [IRQ_INTERVAL],
                      after
                      ));
endtask

task automatic irq_interval_clear();
  pl_tb_cfg cfg = env.new_cfg();
  pl_tb_model plan;
  int interval_set;

  env.set_deadline(20000);
  tdr_wait_ready();

  // LOC at D 2 with no settle time, L 8, two patterns of one interval each, nothing masked
  cfg.mode = 2'(MODE_LOC);
  cfg.divider = 4'd2;
  cfg.domain_en = 4'hf;
  foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 2'd0;
  cfg.stagger = 1'b0;
  cfg.se_settle = 3'd0;
  cfg.hu_settle = 3'd0;
  cfg.chain_len = 9'd8;
  cfg.pattern_count = 24'd2;
  cfg.interval_len = 16'd1;
  cfg.compare = 1'b0;
  cfg.seed = 64'h1;
  cfg.static_mask = '0;
  pl_tb_report::check(cfg.mode_word() == 32'h0000_0020 && cfg.domain_word() == 32'h0000_000f,
                      $sformatf("CFG_MODE %h CFG_DOMAIN %h", cfg.mode_word(), cfg.domain_word()));

  // Cycles from the START access. Interval 0 closes with its last strobe in t, o_sig_valid is
  // high in t + 3 and IRQ_STATUS.INTERVAL reads 1 from t + 4.
  plan = env.timing_model(cfg, 0);
  interval_set = int'(plan.sigs[0].cycle) + 1;
  pl_tb_report::info($sformatf(
                     "interval 0: last strobe at START + %0d, INTERVAL set at START + %0d",
                     interval_set - 4,
                     interval_set
                     ));

  irq_interval_run("case A, W1C of INTERVAL in t + 4", cfg, interval_set, 0, 1'b0, 0);
  for (int offset = -2; offset <= 2; offset++) begin
    for (int parity = 0; parity < 2; parity++)
    irq_interval_run($sformatf("APB W1C in t + %0d, reads from parity %0d", 4 + offset, parity),
                     cfg, interval_set, offset, 1'b0, parity);
    irq_interval_run($sformatf("TDR W1C in t + %0d", 4 + offset), cfg, interval_set, offset, 1'b1,
                     0);
  end
  env.set_test_mode(1'b0);
endtask

// Every IRQ_STATUS bit against a W1C around its event

// A short run the model accepts, with loads long enough to place requests inside one
function pl_tb_cfg irq_meet_cfg(irq_event_e kind);
  pl_tb_cfg cfg;
  for (int tries = 0; tries < 200; tries++) begin
    cfg = meet_cfg(3, 2, 2);
    cfg.chain_len = 9'($urandom_range(64, 48));
    cfg.interval_len = 16'd1;
    cfg.compare = 1'b0;
    cfg.post_randomize();
    if (env.check_cfg(cfg) == ERR_NONE) break;
  end
  if (env.check_cfg(cfg) != ERR_NONE) $fatal(1, "no accepted configuration in 200 draws");
  if (kind == IRQ_EVENT_START_CHECK) cfg.divider = 4'd0;
  return cfg;
endfunction

// The run of a configuration with an ABORT in the given cycle, counted from the START access
function pl_tb_model irq_abort_plan(pl_tb_cfg cfg, int abort_cycle);
  pl_tb_model model = env.new_model(cfg);
  model.demo_mode = DEMO_UNKNOWN;
  model.allow_unmasked_x = 1'b1;
  model.tm_ready = 1'b1;
  model.start_cycle = 0;
  model.add_abort(abort_cycle);
  model.predict();
  return model;
endfunction

task automatic irq_meet_case(irq_event_e kind, bit tdr, int offset);
  pl_tb_cfg cfg = irq_meet_cfg(kind);
  pl_tb_model plan;
  pl_tb_model model;
  irq_access_t accesses[$];
  bit [31:0] apply_mode = cfg.mode_word();
  bit [11:0] read_addrs[$] = '{REG_IRQ_STATUS, REG_ERROR};
  int unsigned index = IRQ_ERROR;
  int set_cycle;
  int mid = 0;
  int trigger = -1;
  int clear_cycle;
  longint unsigned after;
  string what;

  // Cycles counted from the START access; the requests go into the middle of the second load
  plan = env.timing_model(cfg, 0);
  if (kind != IRQ_EVENT_START_CHECK)
    mid = int'(plan.loads[1].start) + 1 + int'(cfg.chain_len) * int'(cfg.divider) / 2;
  case (kind)
    IRQ_EVENT_DONE: begin
      index = IRQ_DONE;
      set_cycle = int'(plan.end_cycle);
    end
    IRQ_EVENT_INTERVAL: begin
      index = IRQ_INTERVAL;
      set_cycle = int'(plan.sigs[0].cycle) + 1;
    end
    IRQ_EVENT_ABORTED: begin
      index = IRQ_ABORTED;
      accesses.push_back(irq_access(mid, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
      plan = irq_abort_plan(cfg, mid);
      set_cycle = int'(plan.end_cycle);
    end
    IRQ_EVENT_START_CHECK: set_cycle = 4;
    IRQ_EVENT_APPLY_CHECK: begin
      apply_mode = meet_other_mode(cfg);
      accesses.push_back(irq_access(mid - 60, 1'b0, 1'b1, REG_CFG_MODE, apply_mode));
      accesses.push_back(irq_access(mid, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      trigger   = 1;
      set_cycle = mid + 4;
    end
    IRQ_EVENT_START_BUSY: begin
      accesses.push_back(irq_access(mid, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
      trigger   = 0;
      set_cycle = mid + 2;
    end
    IRQ_EVENT_APPLY_PENDING: begin
      accesses.push_back(irq_access(mid - 20, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      accesses.push_back(irq_access(mid, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      trigger   = 1;
      set_cycle = mid + 2;
    end
    default: begin
      accesses.push_back(irq_access(mid - 20, 1'b0, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      accesses.push_back(irq_access(mid, 1'b0, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      trigger   = 1;
      set_cycle = mid;
    end
  endcase
  if (index != IRQ_ERROR) read_addrs = '{REG_IRQ_STATUS};

  // Two APB transfers are at least two cycles apart, so a trigger next to an APB write goes
  // through the TDR
  clear_cycle = set_cycle + offset;
  if (!tdr && trigger >= 0 && accesses[trigger].cycle > clear_cycle - 2 &&
      accesses[trigger].cycle < clear_cycle + 2)
    accesses[trigger].tdr = 1'b1;
  accesses.push_back(irq_access(clear_cycle, tdr, 1'b1, REG_IRQ_STATUS, 32'h1 << index));

  what = $sformatf("%s, %s W1C %0d from its event", kind.name(), irq_port(tdr), offset);
  irq_scenario(what, cfg, accesses, 4'(1 << index), apply_mode, set_cycle - 5, set_cycle + 7,
               read_addrs, 1'b0, model);
  pl_tb_report::check(
      model.start_error == ((kind == IRQ_EVENT_START_CHECK) ? ERR_DIVIDER : ERR_NONE), $sformatf(
      "%s: the model gave START error %s", what, model.start_error.name()));

  // A write up to the cycle of the event leaves the bit set
  after = model.start_cycle + set_cycle + ((offset > 0) ? offset : 0) + 1;
  pl_tb_report::check(model.irq_status_at(after) [index] == (offset <= 0), $sformatf(
                      "%s: the model gives the bit %0d in cycle %0d",
                      what,
                      model.irq_status_at(
                          after
                      ) [index],
                      after
                      ));
endtask

task automatic irq_clear_meet();
  bit demo_masked = env.demo_masked;
  env.set_deadline(20000);
  tdr_wait_ready();

  // Responses do not matter here, so the demonstrator is masked and the oracle is not run
  env.demo_masked = env.mask_en;
  for (int kind = IRQ_EVENT_DONE; kind <= IRQ_EVENT_CFG_LOCKED; kind++) begin
    for (int tdr = 0; tdr < 2; tdr++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        // A staged write and an IRQ_STATUS write are never served in one cycle
        if (kind == IRQ_EVENT_CFG_LOCKED && offset == 0) continue;
        irq_meet_case(irq_event_e'(kind), 1'(tdr), offset);
      end
    end
  end
  env.set_test_mode(1'b0);
  env.demo_masked = demo_masked;
endtask

// CTRL writes of both ports in consecutive cycles of a run

function bit [31:0] ctrl_word(int unsigned op);
  case (op)
    0: return 32'h1 << CTRL_START;
    1: return 32'h1 << CTRL_APPLY;
    default: return 32'h1 << CTRL_ABORT;
  endcase
endfunction

function string ctrl_name(int unsigned op);
  case (op)
    0: return "START";
    1: return "APPLY";
    default: return "ABORT";
  endcase
endfunction

task automatic ctrl_pair(int unsigned apb_op, int unsigned tdr_op, bit tdr_first);
  pl_tb_cfg cfg = irq_meet_cfg(IRQ_EVENT_DONE);
  pl_tb_model plan = env.timing_model(cfg, 0);
  pl_tb_model model;
  irq_access_t accesses[$];
  err_code_e code = ERR_NONE;
  int mid = int'(plan.loads[1].start) + 1 + int'(cfg.chain_len) * int'(cfg.divider) / 2;
  string what = $sformatf(
      "%s %s then %s %s",
      tdr_first ? "TDR" : "APB",
      ctrl_name(
          tdr_first ? tdr_op : apb_op
      ),
      tdr_first ? "APB" : "TDR",
      ctrl_name(
          tdr_first ? apb_op : tdr_op
      )
  );

  accesses.push_back(irq_access(tdr_first ? mid + 1 : mid, 1'b0, 1'b1, REG_CTRL, ctrl_word(apb_op)
                     ));
  accesses.push_back(irq_access(tdr_first ? mid : mid + 1, 1'b1, 1'b1, REG_CTRL, ctrl_word(tdr_op)
                     ));
  irq_scenario(what, cfg, accesses, 4'(1 << IRQ_DONE | 1 << IRQ_ERROR | 1 << IRQ_ABORTED),
               cfg.mode_word(), mid - 6, mid + 16, '{REG_ERROR, REG_IRQ_STATUS, REG_STATUS}, 1'b0,
               model);

  // What the model expects of the pair
  foreach (model.applies[i])
    pl_tb_report::info($sformatf(
                       "%s: APPLY in cycle %0d, error %s, copied in cycle %0d",
                       what,
                       model.applies[i].cycle,
                       model.applies[i].error.name(),
                       model.applies[i].copy_cycle
                       ));
  pl_tb_report::info($sformatf(
                     "%s: the model ends the run in cycle %0d, aborted %0d, ERROR %s",
                     what,
                     model.end_cycle,
                     model.aborted,
                     model.error_end.name()
                     ));
  pl_tb_report::check(
      model.start_error == ERR_NONE && model.aborted == (apb_op == 2 || tdr_op == 2), $sformatf(
      "%s: the model does not abort as the pair asks", what));

  // A START while BUSY is refused even next to an ABORT, and the second of two APPLYs meets the
  // first one's check
  if (apb_op == 0 || tdr_op == 0) code = ERR_START_BUSY;
  else if (apb_op == 1 && tdr_op == 1) code = ERR_APPLY_PENDING;
  pl_tb_report::check(
      model.error_end == code, $sformatf(
      "%s: the model ends with ERROR %s, expected %s", what, model.error_end.name(), code.name()));
endtask

task automatic ctrl_two_ports();
  bit demo_masked = env.demo_masked;
  env.set_deadline(20000);
  tdr_wait_ready();
  env.demo_masked = env.mask_en;
  for (int tdr_first = 0; tdr_first < 2; tdr_first++) begin
    for (int unsigned apb_op = 0; apb_op < 3; apb_op++) begin
      for (int unsigned tdr_op = 0; tdr_op < 3; tdr_op++) ctrl_pair(apb_op, tdr_op, 1'(tdr_first));
    end
  end
  env.set_test_mode(1'b0);
  env.demo_masked = demo_masked;
endtask
