// Test-mode request against the START check and the end of a run

// Runs the named test and sets known, or leaves known low for a name it does not know
task automatic run_tm_test(string test_name, output bit known);
  known = 1'b1;
  case (test_name)
    "tm_start_clear": tm_start_clear();
    "tm_clear_sweep": tm_clear_sweep();
    "tm_clear_meet": tm_clear_meet();
    "tm_clear_set": tm_clear_set();
    "tm_run_end": tm_run_end();
    default: known = 1'b0;
  endcase
endtask

// One write of a trial, placed by its offset from the START access. A TDR write is placed by the
// cycle that serves it.
typedef struct {
  bit        tdr;
  bit [11:0] addr;
  bit [31:0] data;
  int        offset;
} tm_write_t;

function tm_write_t tm_start(bit tdr = 1'b0);
  tm_write_t write = '{tdr, REG_CTRL, 32'h1 << CTRL_START, 0};
  return write;
endfunction

function tm_write_t tm_request(bit value, int offset, bit tdr = 1'b0);
  tm_write_t write = '{tdr, REG_TEST_MODE, 32'(value), offset};
  return write;
endfunction

// LOC at D 2 and L 8 with one pattern, every other staged field at its reset value. Without
// domains the START check refuses it with DOMAIN_EMPTY. Masked, every chain that a run of L 8
// would unload with unknown cells is masked.
function pl_tb_cfg tm_cfg(int unsigned settle, bit [3:0] domains = 4'hf, bit masked = 1'b0);
  pl_tb_cfg cfg = env.new_cfg();
  cfg.seed = 64'h1;
  cfg.mode = MODE_LOC;
  cfg.divider = 2;
  cfg.domain_en = domains;
  foreach (cfg.spacing_m1[d]) cfg.spacing_m1[d] = 0;
  cfg.stagger = 1'b0;
  cfg.se_settle = 3'(settle);
  cfg.hu_settle = 3'(settle);
  cfg.chain_len = 8;
  cfg.pattern_count = 1;
  cfg.interval_len = 16'h200;
  cfg.compare = 1'b0;
  cfg.extra_masks = 0;
  cfg.static_mask = '0;
  if (masked) begin
    cfg.mask_demo = 1'b1;
    cfg.post_randomize();
  end
  return cfg;
endfunction

function bit tm_slot_free(pl_tb_apb_access_t items[$], longint unsigned cycle);
  foreach (items[i]) begin
    if (items[i].cycle + 1 >= cycle && items[i].cycle <= cycle + 1) return 1'b0;
  end
  return 1'b1;
endfunction

// A model of the trial with every TEST_MODE write placed from START access a
function pl_tb_model tm_model(pl_tb_cfg cfg, tm_write_t writes[$], longint unsigned a,
                              bit ready = env.test_mode);
  pl_tb_model model = env.new_model(cfg);
  model.tm_ready = ready;
  model.start_cycle = a;
  model.tm_settle = env.active_settle;
  model.demo_mode = DEMO_UNKNOWN;
  model.allow_unmasked_x = 1'b1;
  foreach (writes[i]) begin
    if (writes[i].addr == REG_TEST_MODE)
      model.add_test_mode(a + longint'(writes[i].offset), writes[i].data[0]);
  end
  model.predict();
  return model;
endfunction

// Run cycle in which BUSY clears with these writes in test mode, for placing writes around it
function int tm_busy_end(pl_tb_cfg cfg, tm_write_t writes[$]);
  pl_tb_model plan = tm_model(cfg, writes, 1000, 1'b1);
  return int'(plan.end_cycle - plan.start_cycle - 1);
endfunction

// Done, pass, fail and the interrupt in every cycle, from the model's STATUS and IRQ_STATUS
function void tm_compare_flags(pl_tb_model model, longint unsigned first, longint unsigned last);
  for (longint unsigned c = first; c <= last; c++) begin
    pl_tb_cycle_t seen = env.monitor.at(c);
    bit [31:0] status = model.status_at(c);
    bit [31:0] care = model.status_care(c);
    bit [2:0] want = {status[STAT_DONE], status[STAT_PASS], status[STAT_FAIL]};
    bit [2:0] mask = {care[STAT_DONE], care[STAT_PASS], care[STAT_FAIL]};
    bit irq = model.irq_line_at(c, IRQ_W'(env.irq_enable));
    pl_tb_report::checks += 2;
    if ((({seen.done, seen.pass, seen.fail} ^ want) & mask) != 0)
      env.scoreboard.mismatch(
          "o_done/o_pass/o_fail", $sformatf(
          "cycle %0d expected %b seen %b", c, want, {seen.done, seen.pass, seen.fail}));
    if (seen.irq != irq)
      env.scoreboard.mismatch("o_irq", $sformatf(
                              "cycle %0d expected %0d seen %0d (IRQ_STATUS %b in cycle %0d)",
                              c,
                              irq,
                              seen.irq,
                              model.irq_status_at(
                                  c - 1
                              ),
                              c - 1
                              ));
  end
endfunction

// One START with TEST_MODE writes around it. Every output and the interrupt are compared with the
// model cycle by cycle from before the first write until every test-mode switch has finished, and
// STATUS is read on APB in every free cycle of one parity. The one TDR write a trial may have is
// served in the cycle after an APB access, because the serve cycle after a take is otherwise one
// of two.
task automatic tm_trial(input string what, input pl_tb_cfg cfg, input tm_write_t writes[$],
                        output pl_tb_model result, input int read_parity = -1);
  pl_tb_model model;
  pl_tb_apb_access_t items[$];
  pl_tb_tdr_rsp_t answer;
  int tdr_index = -1;
  bit tdr_answered = 1'b1;
  bit tdr_tag = env.tap.tag;
  int unsigned takes_before = env.tap.takes.size();
  longint unsigned take = 0;
  longint unsigned a;
  longint unsigned first;
  longint unsigned last;
  longint unsigned low;
  bit [63:0] cycles_before;
  bit [63:0] wide;
  bit [31:0] word;
  bit slverr;
  longint unsigned access;
  err_code_e code;
  bit irq;
  int unsigned depth = env.pipe_depth();
  int unsigned old_settle = env.active_settle;

  foreach (writes[i]) if (writes[i].tdr) tdr_index = i;
  if (read_parity < 0) read_parity = $urandom_range(1, 0);
  pl_tb_report::info({what, ": ", cfg.describe()});
  env.probe.mode = launch_mode_e'(cfg.mode);
  env.probe.spacing_m1 = cfg.domain_word() [SPACING_LSB+:8];
  env.probe.se_settle = 3'(old_settle);
  env.probe.hu_settle = 3'(old_settle);
  env.probe.abort_seen = 1'b0;
  env.write_config(cfg);
  env.apb.write_ok(REG_IRQ_STATUS, 32'hf);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'hf);
  env.irq_enable = 32'hf;
  enter_test_mode();
  env.apb.read64(REG_CYCLES_LO, cycles_before);
  env.set_deadline(20000);
  first = env.probe.cycle + 1;
  env.monitor.start(first);

  // The take of a TDR write is known at the edge that enters Update-DR, eight or nine cycles ahead
  if (tdr_index >= 0) begin
    longint period;
    longint edge_time;
    longint update_time;
    longint unsigned update_cycle;
    tm_write_t request = writes[tdr_index];
    @(posedge env.tap.vif.tck);
    edge_time = longint'($time);
    @(posedge env.tap.vif.tck);
    period = longint'($time) - edge_time;
    tdr_answered = 1'b0;
    fork
      begin
        pl_tb_tdr_rsp_t previous;
        int unsigned captures;
        env.tap.request(TDR_WRITE, request.addr, request.data, previous, 1);
        tdr_answer(1'b0, answer, captures);
        tdr_answered = 1'b1;
      end
    join_none
    do begin
      @(posedge env.tap.vif.tck);
      #1;
    end while (env.tap.state != TAP_UPDATE_DR);
    update_time  = longint'($time) - 1;
    update_cycle = env.probe.cycle;
    @(posedge env.probe.clk);
    take = update_cycle + longint'((period - (longint'($time) - update_time)) / CLK_PERIOD) + 1;
    #(DRIVE_DELAY);
    a   = take + 4 - longint'(request.offset);
    low = take + 3;
  end else begin
    a   = env.probe.cycle + 30;
    low = a - 8;
  end

  // APB accesses, a STATUS read in the cycle before the TDR serve if nothing else is there, and
  // STATUS reads in the free cycles of the chosen parity
  foreach (writes[i]) begin
    if (!writes[i].tdr)
      items.push_back('{a + longint'(writes[i].offset), 1'b1, writes[i].addr, writes[i].data, 1'b0
                      });
  end
  if (tdr_index >= 0 && tm_slot_free(items, take + 3))
    items.push_back('{take + 3, 1'b0, REG_STATUS, 32'h0, 1'b0});
  for (longint unsigned c = low; c <= a + 30; c++) begin
    if (((c - a) & 1) != longint'(read_parity) || !tm_slot_free(items, c)) continue;
    if (tdr_index >= 0 && (c == take + 2 || c == take + 4)) continue;
    items.push_back('{c, 1'b0, REG_STATUS, 32'h0, 1'b0});
  end
  items.sort() with (item.cycle);

  model = tm_model(cfg, writes, a);
  last  = a + 40;
  if (model.start_error == ERR_NONE && model.end_cycle + 16 > last) last = model.end_cycle + 16;
  foreach (model.tm.switches[i]) begin
    longint reached = model.tm.switches[i].cycle + 2 + longint'(depth + model.tm.switches[i].settle);
    if (reached + 16 > longint'(last)) last = longint'(reached + 16);
  end
  pl_tb_report::info($sformatf(
                     "START access in cycle %0d%s: %s, BUSY clears in %0d, test mode ends %s",
                     a,
                     (tdr_index >= 0) ? $sformatf(
                         ", TDR take in %0d", take
                     ) : "",
                     (model.start_error == ERR_NONE) ? (model.aborted ? $sformatf(
                         "aborted from %0d", model.abort_act
                     ) : "runs to the end") : model.start_error.name(),
                     model.end_cycle,
                     model.tm.target() ? string'("on") : string'("off")
                     ));
  foreach (writes[i])
    pl_tb_report::info($sformatf(
                       "  %s %s %h in cycle %0d",
                       writes[i].tdr ? "TDR" : "APB",
                       (writes[i].addr == REG_CTRL) ? string'("CTRL") : string'("TEST_MODE"),
                       writes[i].data,
                       a + longint'(writes[i].offset)
                       ));

  // Checker knobs follow the model
  fork
    begin
      while (env.probe.cycle <= last) begin
        longint unsigned c = env.probe.cycle;
        bit [31:0] status = model.status_at(c);
        env.probe.tm_on = status[STAT_TM_ACTIVE];
        env.probe.tm_functional = !model.in_run(c) && !status[STAT_TM_ACTIVE];
        if (model.start_error == ERR_NONE && c >= a + 1 + RUN_CHECK_CYCLES) begin
          env.probe.se_settle = cfg.se_settle;
          env.probe.hu_settle = cfg.hu_settle;
        end
        if (model.aborted && c + 2 >= model.abort_act) env.probe.abort_seen = 1'b1;
        env.next_cycle();
      end
    end
  join_none

  env.apb.burst(items);
  while (!tdr_answered) env.next_cycle();
  env.wait_until(last + 1);
  env.monitor.stop();

  // Placement
  foreach (items[i])
    if (items[i].write)
      pl_tb_report::check(!items[i].slverr, $sformatf(
                          "APB write of %h to %h in cycle %0d got PSLVERR",
                          items[i].data,
                          items[i].addr,
                          items[i].cycle
                          ));
  if (tdr_index >= 0) begin
    pl_tb_report::check(env.tap.takes.size() > takes_before && env.tap.takes[takes_before] == take,
                        $sformatf(
                        "TDR write taken in cycle %0d, expected %0d",
                        (env.tap.takes.size() > takes_before) ? env.tap.takes[takes_before] : 0,
                        take
                        ));
    pl_tb_report::check(answer.done && !answer.error && answer.tag == tdr_tag && !answer.overrun, {
                        "TDR write: ", pl_tb_tap::show(answer)});
  end

  // Cycle by cycle
  env.scoreboard.compare_cycles(model, env.monitor, first, last);
  env.scoreboard.compare_channels(model, env.monitor, first, last);
  env.scoreboard.compare_strobes(model, env.monitor, last);
  env.scoreboard.compare_sigs(model, env.monitor);
  tm_compare_flags(model, first, last);
  env.check_reads('{model}, first, last);

  // Registers once everything has settled
  env.apb.read(REG_STATUS, word, slverr, access);
  pl_tb_report::check(
      ((word ^ model.status_at(access)) & model.status_care(access)) == 0, $sformatf(
      "STATUS %h in cycle %0d, expected %h", word, access, model.status_at(access)));
  env.apb.read(REG_ERROR, word, slverr, access);
  model.error_at(access, code, irq);
  pl_tb_report::check(word == 32'(code), $sformatf("ERROR expected %h seen %h", code, word));
  env.apb.read(REG_IRQ_STATUS, word, slverr, access);
  pl_tb_report::check(word == 32'(model.irq_status_at(access)), $sformatf(
                      "IRQ_STATUS expected %h seen %h", model.irq_status_at(access), word));
  env.apb.read64(REG_CYCLES_LO, wide);
  if (model.start_error == ERR_NONE)
    pl_tb_report::check(wide == 64'(model.run_cycles), $sformatf(
                        "CYCLES expected %0d seen %0d", model.run_cycles, wide));
  else
    pl_tb_report::check(wide == cycles_before, $sformatf(
                        "CYCLES %0d after a refused START, %0d before it", wide, cycles_before));
  env.apb.read(REG_PATTERN, word, slverr, access);
  begin
    string expected;
    pl_tb_report::check(model.pattern_fits(access, word, expected), $sformatf(
                        "PATTERN expected %s seen %0d", expected, word));
  end
  env.apb.read(REG_TEST_MODE, word, slverr, access);
  pl_tb_report::check(word == 32'(model.request_at(access)), $sformatf(
                      "TEST_MODE expected %0d seen %h", model.request_at(access), word));

  // What the next trial starts from
  env.test_mode = model.tm.target();
  if (model.start_error == ERR_NONE) begin
    env.active_settle = model.end_settle;
    env.last_status   = model.status_end;
    env.last_pattern  = model.pattern_end;
    if (model.sig_end_valid) begin
      env.last_sig = model.sig_end;
      env.last_interval = model.result_end[RES_INTERVAL_LSB+:5];
    end
  end
  env.probe.tm_on = env.test_mode;
  env.probe.tm_functional = !env.test_mode;
  env.probe.se_settle = 3'(env.active_settle);
  env.probe.hu_settle = 3'(env.active_settle);
  result = model;
endtask

// What the rules give for a clear of the request at one offset from the START access
function void tm_expect_clear(pl_tb_model model, int offset, bit accepted, err_code_e refusal);
  longint unsigned a = model.start_cycle;
  longint exit_write = -1;
  if (offset < 0) begin
    pl_tb_report::check(
        model.start_error == ERR_START_NO_TM, $sformatf(
        "model: clear at %0d gives %s, not START_NO_TM", offset, model.start_error.name()));
    exit_write = longint'(a) + longint'(offset);
  end else if (accepted) begin
    longint unsigned x = a + ((offset <= 3) ? 5 : 6);
    pl_tb_report::check(
        model.start_error == ERR_NONE && model.aborted && model.abort_act == x &&
            model.end_cycle == x + 1 + env.pipe_depth() + model.end_settle,
        $sformatf(
        "model: clear at %0d gives error %s aborted %0d from %0d until %0d, expected abort from %0d",
        offset,
        model.start_error.name(),
        model.aborted,
        model.abort_act,
        model.end_cycle,
        x
        ));
    exit_write = model.end_cycle - 2;
  end else begin
    pl_tb_report::check(
        model.start_error == refusal, $sformatf(
        "model: clear at %0d gives %s, not %s", offset, model.start_error.name(), refusal.name()));
    exit_write = a + ((offset <= 3) ? 3 : 4);
  end
  pl_tb_report::check(
      !model.tm.target() && model.tm.switches[model.tm.switches.size()-1].cycle == exit_write,
      $sformatf(
      "model: clear at %0d exits as written in %0d, expected %0d",
      offset,
      model.tm.switches[model.tm.switches.size()-1].cycle,
      exit_write
      ));
endfunction

// Tests

// TEST_MODE cleared on APB in run cycle 1 of an accepted START, the run aborted from run cycle 4
// and BUSY cleared in run cycle 5 + Q + S. Two runs read STATUS on either parity.
task automatic tm_start_clear();
  tdr_wait_ready();
  for (int parity = 0; parity < 2; parity++) begin
    pl_tb_cfg cfg = tm_cfg(0);
    tm_write_t writes[$] = '{tm_start(), tm_request(1'b0, 2)};
    pl_tb_model model;
    pl_tb_report::check(cfg.mode_word() == 32'h20 && cfg.domain_word() == 32'hf, $sformatf(
                        "CFG_MODE %h CFG_DOMAIN %h", cfg.mode_word(), cfg.domain_word()));
    tm_trial($sformatf("clear in run cycle 1, STATUS on parity %0d", parity), cfg, writes, model,
             parity);
    pl_tb_report::check(
        model.start_error == ERR_NONE && model.busy_cycle == model.start_cycle + 4 &&
            model.aborted && model.abort_act == model.start_cycle + 5 &&
            model.end_cycle == model.start_cycle + 6 + env.pipe_depth(),
        $sformatf(
        "model: BUSY from %0d, abort from %0d, BUSY clears in %0d after START in %0d",
        model.busy_cycle,
        model.abort_act,
        model.end_cycle,
        model.start_cycle
        ));
  end
endtask

// The clear in every cycle from two before the START access to run cycle 3, on APB where it can
// reach the cycle and on the TDR, for an accepted START and for one the check refuses. A TDR clear
// whose serve cycle is the START's is served one cycle later, so offset 0 is offset 1 here.
task automatic tm_clear_sweep();
  int apb_offsets[$] = '{-2, 2, 3, 4};
  int tdr_offsets[$] = '{-2, -1, 1, 3, 4};
  int unsigned trials = 0;
  tdr_wait_ready();
  for (int port = 0; port < 2; port++) begin
    int offsets[$] = port ? tdr_offsets : apb_offsets;
    foreach (offsets[i]) begin
      for (int accepted = 1; accepted >= 0; accepted--) begin
        pl_tb_cfg cfg = accepted ? tm_cfg(2) : tm_cfg(5, 4'h0);
        tm_write_t writes[$] = '{tm_start(), tm_request(1'b0, offsets[i], port[0])};
        pl_tb_model model;
        tm_trial($sformatf(
                 "%s clear at %0d, %s START",
                 port ? "TDR" : "APB",
                 offsets[i],
                 accepted ? string'("accepted") : string'("refused")
                 ), cfg, writes, model);
        tm_expect_clear(model, offsets[i], accepted[0], ERR_DOMAIN_EMPTY);
        trials++;
      end
    end
  end
  pl_tb_report::info($sformatf("%0d trials", trials));
endtask

// A clear served on one port in the cycle before a START on the other, in both orders. TM_READY
// still reads 1 in the START's cycle, and the START is refused with START_NO_TM.
task automatic tm_clear_meet();
  tdr_wait_ready();
  for (int round = 0; round < 4; round++) begin
    bit tdr_clear = round % 2 == 0;
    pl_tb_cfg cfg = tm_cfg(round);
    tm_write_t writes[$] = '{tm_request(1'b0, -1, tdr_clear), tm_start(!tdr_clear)};
    pl_tb_model model;
    tm_trial(
        $sformatf(
        "%s clear, %s START in the next cycle", tdr_clear ? "TDR" : "APB", tdr_clear ? "APB" : "TDR"
        ), cfg, writes, model, round / 2);
    pl_tb_report::check(model.status_at(model.start_cycle) [STAT_TM_READY], $sformatf(
                        "model: TM_READY low in cycle %0d of the START", model.start_cycle));
    tm_expect_clear(model, -1, 1'b1, ERR_NONE);
  end
endtask

// A clear and a new set, both within the check, leave test mode on. A set in run cycle 3 comes too
// late for the check, so the run is aborted but test mode stays on.
task automatic tm_clear_set();
  tdr_wait_ready();
  for (int round = 0; round < 4; round++) begin
    pl_tb_cfg cfg = (round == 3) ? tm_cfg(1, 4'h0) : tm_cfg(1, 4'hf, 1'b1);
    tm_write_t writes[$];
    pl_tb_model model;
    string what;
    case (round)
      0: begin
        writes = '{tm_start(), tm_request(1'b0, 1, 1'b1), tm_request(1'b1, 3)};
        what   = "TDR clear in run cycle 0, APB set in run cycle 2";
      end
      1: begin
        writes = '{tm_start(), tm_request(1'b0, 2), tm_request(1'b1, 3, 1'b1)};
        what   = "APB clear in run cycle 1, TDR set in run cycle 2";
      end
      2: begin
        writes = '{tm_start(), tm_request(1'b0, 2), tm_request(1'b1, 4)};
        what   = "APB clear in run cycle 1, APB set in run cycle 3";
      end
      default: begin
        writes = '{tm_start(), tm_request(1'b0, 1, 1'b1), tm_request(1'b1, 3)};
        what   = "TDR clear in run cycle 0, APB set in run cycle 2, refused START";
      end
    endcase
    tm_trial(what, cfg, writes, model);
    pl_tb_report::check(
        model.tm.target() && model.tm.switches.size() == 1, $sformatf(
        "model: %0d test-mode switches, ends %0d", model.tm.switches.size() - 1, model.tm.target()
        ));
    case (round)
      0, 1:
      pl_tb_report::check(model.start_error == ERR_NONE && !model.aborted && model.done_end,
                          "model: the run should end with DONE");
      2:
      pl_tb_report::check(
          model.start_error == ERR_NONE && model.aborted &&
                              model.abort_act == model.start_cycle + 5,
          "model: the run should be aborted from run cycle 4");
      default:
      pl_tb_report::check(model.start_error == ERR_DOMAIN_EMPTY,
                          "model: the START should be refused with DOMAIN_EMPTY");
    endcase
  end
endtask

// The request of the cycle before BUSY clears decides the exit. Around an aborted run and around
// one that ends with DONE, the request is set again or cleared in the last cycles of BUSY.
task automatic tm_run_end();
  tdr_wait_ready();
  for (int round = 0; round < 5; round++) begin
    pl_tb_cfg cfg = (round < 2) ? tm_cfg(1) : tm_cfg(1, 4'hf, 1'b1);
    tm_write_t writes[$] = '{tm_start()};
    pl_tb_model model;
    int y;
    longint unsigned gates_back;
    string what;
    if (round < 2) writes.push_back(tm_request(1'b0, 2));
    y = tm_busy_end(cfg, writes);
    case (round)
      0: begin
        writes.push_back(tm_request(1'b1, y - 1));
        what = "aborted run, set again in y - 2";
      end
      1: begin
        writes.push_back(tm_request(1'b1, y));
        what = "aborted run, set again in y - 1";
      end
      2: begin
        writes.push_back(tm_request(1'b0, y - 1));
        what = "run to DONE, clear in y - 2";
      end
      3: begin
        writes.push_back(tm_request(1'b0, y));
        what = "run to DONE, clear in y - 1";
      end
      default: begin
        writes.push_back(tm_request(1'b0, y - 2));
        what = "run to DONE, clear in y - 3 that aborts it";
      end
    endcase
    tm_trial(what, cfg, writes, model);
    gates_back = model.end_cycle + env.pipe_depth() + model.end_settle;
    case (round)
      0:
      pl_tb_report::check(model.aborted && model.tm.target() && model.tm.switches.size() == 1,
                          "model: test mode should stay on");
      1:
      pl_tb_report::check(model.aborted && model.tm.target() && model.gate_en(gates_back - 1
                          ) == 4'h0 && model.gate_en(gates_back) == 4'hf && model.gate_en(
                          gates_back + 1) == 4'h0, $sformatf(
                          "model: one high gate cycle expected in %0d", gates_back));
      2:
      pl_tb_report::check(!model.aborted && model.done_end && !model.tm.target() && model.status_at(
                          model.end_cycle - 1) [STAT_TM_READY] && !model.status_at(model.end_cycle
                          ) [STAT_TM_READY], "model: DONE, then TM_READY clear in y");
      3:
      pl_tb_report::check(!model.aborted && model.done_end && !model.tm.target() && model.status_at(
                          model.end_cycle) [STAT_TM_READY] && !model.status_at(model.end_cycle + 1
                          ) [STAT_TM_READY], "model: DONE, then TM_READY clear in y + 1");
      default:
      pl_tb_report::check(
          model.aborted && model.abort_act == model.start_cycle + 1 + longint'(y) - 1 &&
              !model.tm.target(),
          $sformatf(
          "model: abort from %0d expected, one cycle before the end of the unaborted run",
          model.abort_act
          ));
    endcase
  end
endtask
