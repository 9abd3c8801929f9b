// Two refused requests meeting in one cycle, in each pairing the block can produce

// o_irq of every cycle of the test, sampled at the falling edge
bit meet_irq[longint unsigned];

task automatic meet_sample_irq();
  forever begin
    @(negedge env.probe.clk);
    meet_irq[env.probe.cycle] = env.probe.irq;
  end
endtask

// First cycle after the given one with o_irq high, or 0
function longint unsigned meet_irq_rise(longint unsigned after, longint unsigned last);
  for (longint unsigned c = after + 1; c <= last; c++) begin
    if (meet_irq.exists(c) && meet_irq[c]) return c;
  end
  return 0;
endfunction

// A short LOC, LOS or ES run the model accepts. A low divider keeps the runs short, and a high
// one leaves room for a TDR scan inside a pattern.
function pl_tb_cfg meet_cfg(int unsigned patterns, int unsigned min_divider = 1,
                            int unsigned max_divider = 2);
  pl_tb_cfg cfg = env.new_cfg();
  cfg.allowed_modes = built_modes();
  cfg.min_patterns = patterns;
  cfg.max_patterns = patterns;
  cfg.max_extra_masks = 0;
  for (int tries = 0; tries < 200; tries++) begin
    env.randomize_valid(cfg);
    cfg.divider = 4'($urandom_range(max_divider, min_divider));
    if (env.check_cfg(cfg) == ERR_NONE) break;
  end
  if (env.check_cfg(cfg) != ERR_NONE) $fatal(1, "no accepted configuration in 200 draws");
  cfg.compare = 0;
  return cfg;
endfunction

// Launch mode word that an APPLY may not switch to
function bit [31:0] meet_other_mode(pl_tb_cfg cfg);
  bit [31:0] word = cfg.mode_word();
  word[MODE_LSB+:2] = (cfg.mode == MODE_LOC) ? 2'(MODE_LOS) : 2'(MODE_LOC);
  return word;
endfunction

function pl_tb_model meet_model(pl_tb_cfg cfg);
  return env.new_model(cfg);
endfunction

function int meet_latency(pl_tb_refusal_e kind);
  return pl_tb_model_errors::latency(kind);
endfunction

// IRQ_STATUS cleared, and only ERROR enabled so that o_irq shows when it is set
task automatic meet_irq_setup();
  env.set_deadline(20000);
  env.apb.write_ok(REG_IRQ_STATUS, 32'hf);
  env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
  env.irq_enable = 32'h1 << IRQ_ERROR;
endtask

function pl_tb_apb_access_t meet_access(longint unsigned cycle, bit write, bit [11:0] addr,
                                        bit [31:0] data);
  pl_tb_apb_access_t access;
  access.cycle  = cycle;
  access.write  = write;
  access.addr   = addr;
  access.data   = data;
  access.slverr = 1'b0;
  return access;
endfunction

function bit meet_slverr(longint unsigned cycle);
  foreach (env.apb.log[i]) if (env.apb.log[i].cycle == cycle) return env.apb.log[i].slverr;
  pl_tb_report::error($sformatf("no APB access logged in cycle %0d", cycle));
  return 1'b0;
endfunction

// ERROR, IRQ_STATUS.ERROR and STATUS read against the model
task automatic meet_check(string what, pl_tb_model model);
  bit [31:0] word;
  bit slverr;
  longint unsigned access;
  err_code_e code;
  bit irq;

  env.apb.read(REG_ERROR, word, slverr, access);
  model.error_at(access, code, irq);
  pl_tb_report::check(word == 32'(code), $sformatf("%s: ERROR %h, expected %h", what, word, code));
  if (word == 32'(code)) pl_tb_report::info($sformatf("%s: ERROR %h as expected", what, word));
  env.apb.read(REG_IRQ_STATUS, word, slverr, access);
  model.error_at(access, code, irq);
  pl_tb_report::check(word[IRQ_ERROR] == irq, $sformatf(
                      "%s: IRQ_STATUS %h, expected ERROR %0d", what, word, irq));
  env.apb.read(REG_STATUS, word, slverr, access);
  pl_tb_report::check(((word ^ model.status_at(access)) & model.status_care(access)) == 0,
                      $sformatf("%s: STATUS %h, expected %h", what, word, model.status_at(access)));
endtask

// Where two refusals become visible in one cycle
function string meet_when(longint unsigned first, pl_tb_refusal_e first_kind,
                          longint unsigned second, pl_tb_refusal_e second_kind);
  longint unsigned one = first + longint'(meet_latency(first_kind));
  longint unsigned two = second + longint'(meet_latency(second_kind));
  return (one == two) ? $sformatf(
      "meeting in cycle %0d", one
  ) : $sformatf(
      "%0d cycles apart", (one > two) ? one - two : two - one
  );
endfunction

// Latch cycles

// o_irq follows IRQ_STATUS.ERROR one cycle later, so it rises in the cycle after ERROR first
// shows the code
task automatic meet_latency_one(string what, pl_tb_refusal_e kind, longint unsigned access);
  longint unsigned rise = meet_irq_rise(access, access + 12);
  longint unsigned expected = access + longint'(meet_latency(kind)) + 1;
  pl_tb_report::check(
      rise == expected, $sformatf(
      "%s in cycle %0d: o_irq rises in cycle %0d, expected %0d", what, access, rise, expected));
endtask

task automatic meet_latencies();
  pl_tb_cfg cfg;
  pl_tb_model model;
  pl_tb_model plan;
  pl_tb_apply_req_t applies[$];
  longint unsigned starts[$];
  longint unsigned a;
  bit slverr;
  longint unsigned access;

  // START refused by its check, then START without test mode
  for (int round = 0; round < 2; round++) begin
    cfg = meet_cfg(2);
    if (round == 0) cfg.divider = 0;
    env.write_config(cfg);
    meet_irq_setup();
    if (round == 0) enter_test_mode();
    else if (env.test_mode) env.set_test_mode(1'b0);
    a = env.probe.cycle + 10;
    env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, a);
    env.wait_until(a + 12);
    if (round == 0) meet_latency_one("START refused by its check", REFUSE_START_CHECK, a);
    else meet_latency_one("START without test mode", REFUSE_START_NO_TM, a);
  end

  // START while BUSY, APPLY refused by its check, APPLY while pending, each in a run of its own
  for (int round = 0; round < 3; round++) begin
    longint unsigned request;
    cfg = meet_cfg(3);
    env.write_config(cfg);
    meet_irq_setup();
    enter_test_mode();
    plan = env.timing_model(cfg, env.probe.cycle + 24);
    request = plan.abs_cycle(plan.events[0].boundary) + 200;
    model = env.new_model(cfg);
    model.start_cycle = plan.start_cycle;
    applies.delete();
    starts.delete();
    case (round)
      0: starts.push_back(request);
      1:
      applies.push_back('{request, meet_other_mode(cfg), cfg.domain_word(), cfg.static_mask, 1'b1});
      default: begin
        applies.push_back('{request - 20, cfg.mode_word(), cfg.domain_word(), cfg.static_mask, 1'b0
                          });
        applies.push_back('{request, cfg.mode_word(), cfg.domain_word(), cfg.static_mask, 1'b0});
      end
    endcase
    env.run(model, cfg, applies, .busy_starts(starts), .mid_run_reads(1'b0));
    case (round)
      0: meet_latency_one("START while BUSY", REFUSE_START_BUSY, request);
      1: meet_latency_one("APPLY refused by its check", REFUSE_APPLY_CHECK, request);
      default: meet_latency_one("APPLY while pending", REFUSE_APPLY_PENDING, request);
    endcase
  end
endtask

// Pairs around a refused START, no run. The second request is a START, a staged write or an
// ABORT, all inside the START check.
task automatic meet_start_pair(string what, bit check_refusal, int unsigned second,
                               int unsigned offset);
  pl_tb_cfg cfg = meet_cfg(2);
  pl_tb_model model;
  pl_tb_apb_access_t items[$];
  longint unsigned a;
  bit tm = check_refusal;
  pl_tb_refusal_e first_kind = check_refusal ? REFUSE_START_CHECK : REFUSE_START_NO_TM;

  if (check_refusal) cfg.divider = 0;
  env.write_config(cfg);
  meet_irq_setup();
  if (tm) enter_test_mode();
  else if (env.test_mode) env.set_test_mode(1'b0);
  a = env.probe.cycle + 12;
  model = meet_model(cfg);
  model.start_cycle = a;
  items.push_back(meet_access(a, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
  case (second)
    0: begin
      items.push_back(meet_access(a + offset, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
      model.add_start(a + offset);
    end
    1: begin
      items.push_back(meet_access(a + offset, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      model.add_staged_write(a + offset);
    end
    default: begin
      items.push_back(meet_access(a + offset, 1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
      model.add_abort(a + offset);
    end
  endcase
  model.predict();
  pl_tb_report::info($sformatf(
                     "%s: START in cycle %0d, second request in cycle %0d, %s",
                     what,
                     a,
                     a + offset,
                     (second == 0) ? meet_when(
                         a, first_kind, a + offset, REFUSE_START_BUSY
                     ) : (second == 1) ? meet_when(
                         a, first_kind, a + offset, REFUSE_CFG_LOCKED
                     ) : "no refusal"
                     ));
  env.apb.burst(items);
  pl_tb_report::check(items[1].slverr == (second == 1 && model.staged_locked(a + offset)),
                      $sformatf("%s: PSLVERR %0d on the second request", what, items[1].slverr));
  env.wait_until(a + 12);
  meet_check(what, model);
endtask

// Pairs inside a run. An APPLY refused by its check in cycle c meets a staged write, a second
// APPLY or a START; or an accepted APPLY keeps the staged registers locked while a START or a
// second APPLY meets a staged write.
task automatic meet_run_pair(string what, int unsigned pairing, int unsigned offset);
  pl_tb_cfg cfg = meet_cfg(3);
  pl_tb_model model;
  pl_tb_model plan;
  pl_tb_apb_access_t items[$];
  longint unsigned c;
  longint unsigned second;
  bit [31:0] refused_mode = meet_other_mode(cfg);
  string when = "";

  env.write_config(cfg);
  meet_irq_setup();
  enter_test_mode();
  plan = env.timing_model(cfg, env.probe.cycle + 24);
  c = plan.abs_cycle(plan.events[0].boundary) + 120;
  second = c + offset;
  model = meet_model(cfg);
  model.start_cycle = plan.start_cycle;

  // A refused APPLY needs another launch mode staged first, and an accepted one keeps the
  // staged registers locked until the next boundary
  if (pairing == 5) begin
    items.push_back(meet_access(c - 60, 1'b1, REG_CFG_MODE, refused_mode));
  end else if (pairing <= 2 || pairing == 7) begin
    items.push_back(meet_access(c - 60, 1'b1, REG_CFG_MODE, refused_mode));
    items.push_back(meet_access(c, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
    model.add_apply(c, refused_mode, cfg.domain_word(), cfg.static_mask);
  end else begin
    items.push_back(meet_access(c - 40, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
    model.add_apply(c - 40, cfg.mode_word(), cfg.domain_word(), cfg.static_mask);
  end
  case (pairing)
    0: begin
      items.push_back(meet_access(second, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      model.add_staged_write(second);
      when = meet_when(c, REFUSE_APPLY_CHECK, second, REFUSE_CFG_LOCKED);
    end
    1: begin
      items.push_back(meet_access(second, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      model.add_apply(second, refused_mode, cfg.domain_word(), cfg.static_mask);
      when = meet_when(c, REFUSE_APPLY_CHECK, second, REFUSE_APPLY_PENDING);
    end
    2: begin
      items.push_back(meet_access(second, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
      model.add_start(second);
      when = meet_when(c, REFUSE_APPLY_CHECK, second, REFUSE_START_BUSY);
    end
    3: begin
      items.push_back(meet_access(c, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
      items.push_back(meet_access(second, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      model.add_start(c);
      model.add_staged_write(second);
      when = meet_when(c, REFUSE_START_BUSY, second, REFUSE_CFG_LOCKED);
    end
    4: begin
      items.push_back(meet_access(c, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      items.push_back(meet_access(second, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      model.add_apply(c, cfg.mode_word(), cfg.domain_word(), cfg.static_mask);
      model.add_staged_write(second);
      when = meet_when(c, REFUSE_APPLY_PENDING, second, REFUSE_CFG_LOCKED);
    end
    5: begin
      // START and a refused APPLY in one write
      items.push_back(meet_access(c, 1'b1, REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_APPLY)
                      ));
      model.add_apply(c, refused_mode, cfg.domain_word(), cfg.static_mask);
      model.add_start(c);
      when = meet_when(c, REFUSE_APPLY_CHECK, c, REFUSE_START_BUSY);
    end
    6: begin
      // START and APPLY in one write while an APPLY is pending
      items.push_back(meet_access(c, 1'b1, REG_CTRL, (32'h1 << CTRL_START) | (32'h1 << CTRL_APPLY)
                      ));
      model.add_apply(c, cfg.mode_word(), cfg.domain_word(), cfg.static_mask);
      model.add_start(c);
      when = meet_when(c, REFUSE_APPLY_PENDING, c, REFUSE_START_BUSY);
    end
    default: begin
      // The second APPLY starts no check, so the staged write after the first check is taken
      items.push_back(meet_access(c + 2, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      items.push_back(meet_access(second, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      model.add_apply(c + 2, refused_mode, cfg.domain_word(), cfg.static_mask);
      model.add_staged_write(second);
      when = meet_when(c, REFUSE_APPLY_CHECK, c + 2, REFUSE_APPLY_PENDING);
    end
  endcase
  pl_tb_report::info($sformatf("%s: requests in cycles %0d and %0d, %s", what, c, second, when));
  env.run(model, cfg, .mid_run_reads(1'b0), .plan(items));
  foreach (items[i]) begin
    bit locked = items[i].addr == REG_CFG_CHAIN && model.staged_locked(items[i].cycle);
    pl_tb_report::check(meet_slverr(items[i].cycle) == locked, $sformatf(
                        "%s: PSLVERR %0d on the write to %h in cycle %0d",
                        what,
                        !locked,
                        items[i].addr,
                        items[i].cycle
                        ));
  end
  meet_check(what, model);
endtask

// ABORT against a refusal inside a run: after an APPLY refused by its check, in one write with
// such an APPLY, and in one write with a START while BUSY
task automatic meet_abort(string what, int unsigned pairing);
  pl_tb_cfg cfg = meet_cfg(3);
  pl_tb_model model;
  pl_tb_model plan;
  pl_tb_apb_access_t items[$];
  longint unsigned c;
  bit [31:0] refused_mode = meet_other_mode(cfg);

  env.write_config(cfg);
  meet_irq_setup();
  enter_test_mode();
  plan = env.timing_model(cfg, env.probe.cycle + 24);
  c = plan.abs_cycle(plan.loads[1].start) + 100;
  model = meet_model(cfg);
  model.start_cycle = plan.start_cycle;
  items.push_back(meet_access(c - 60, 1'b1, REG_CFG_MODE, refused_mode));
  case (pairing)
    0: begin
      items.push_back(meet_access(c, 1'b1, REG_CTRL, 32'h1 << CTRL_APPLY));
      items.push_back(meet_access(c + 2, 1'b1, REG_CTRL, 32'h1 << CTRL_ABORT));
      model.add_apply(c, refused_mode, cfg.domain_word(), cfg.static_mask);
      model.add_abort(c + 2);
    end
    1: begin
      items.push_back(meet_access(c, 1'b1, REG_CTRL, (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_APPLY)
                      ));
      model.add_abort(c);
    end
    default: begin
      items.push_back(meet_access(c, 1'b1, REG_CTRL, (32'h1 << CTRL_ABORT) | (32'h1 << CTRL_START)
                      ));
      model.add_abort(c);
    end
  endcase
  pl_tb_report::info($sformatf("%s: in cycle %0d", what, c));

  // The cell checkers allow an event without pulses once the ABORT is written
  fork
    begin
      env.wait_until(c);
      env.probe.abort_seen = 1'b1;
    end
  join_none
  env.run(model, cfg, .mid_run_reads(1'b0), .plan(items));
  pl_tb_report::check(model.aborted, $sformatf("%s: the model did not take the ABORT", what));
  meet_check(what, model);
endtask

// One APB and one TDR request. An APB access in the cycle after the take plus three holds the
// TDR request off to the cycle after it, so the TDR request is served in exactly take + 4.
task automatic meet_tdr_pair(string what, int unsigned pairing);
  pl_tb_cfg cfg = meet_cfg(2);
  pl_tb_model model;
  pl_tb_tdr_rsp_t answer;
  pl_tb_apb_access_t items[$];
  longint unsigned take;
  longint unsigned served;
  bit [11:0] tdr_addr;
  bit [31:0] tdr_data;
  bit tdr_error;
  int unsigned n;

  if (pairing <= 1) cfg.divider = 0;
  env.write_config(cfg);
  meet_irq_setup();
  enter_test_mode();
  case (pairing)
    0: begin
      tdr_addr = REG_CTRL;
      tdr_data = 32'h1 << CTRL_START;
    end
    1: begin
      tdr_addr = REG_CFG_CHAIN;
      tdr_data = 32'(cfg.chain_len);
    end
    default: begin
      tdr_addr = REG_STATUS;
      tdr_data = 32'hffff_ffff;
    end
  endcase
  n = env.tap.takes.size();
  fork
    begin
      pl_tb_tdr_rsp_t previous;
      int unsigned captures;
      env.tap.request(TDR_WRITE, tdr_addr, tdr_data, previous, 1);
      tdr_answer(1'b0, answer, captures);
    end
    begin
      while (env.tap.takes.size() <= n) env.next_cycle();
      take   = env.tap.takes[n];
      served = take + 4;
      case (pairing)
        0: begin
          // TDR START refused by its check, APB staged write in its check
          int unsigned offset = meet_latency(REFUSE_START_CHECK) - 1;
          if (offset > RUN_CHECK_CYCLES) offset = RUN_CHECK_CYCLES;
          items.push_back(meet_access(take + 3, 1'b0, REG_ID, '0));
          items.push_back(meet_access(served + offset, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
        end
        1: begin
          // APB START refused by its check, TDR staged write in the next cycle
          items.push_back(meet_access(take + 3, 1'b1, REG_CTRL, 32'h1 << CTRL_START));
        end
        default: begin
          // Both ports write a read-only register
          items.push_back(meet_access(take + 3, 1'b1, REG_ID, 32'hffff_ffff));
        end
      endcase
      env.apb.burst(items);
    end
  join

  // The model starts at the refused START of either port
  model = meet_model(cfg);
  tdr_error = pairing != 0;
  case (pairing)
    0: begin
      model.start_cycle = served;
      model.add_staged_write(items[1].cycle);
      pl_tb_report::info($sformatf(
                         "%s: TDR START served in cycle %0d, APB staged write in %0d, %s",
                         what,
                         served,
                         items[1].cycle,
                         meet_when(
                             served, REFUSE_START_CHECK, items[1].cycle, REFUSE_CFG_LOCKED
                         )
                         ));
      pl_tb_report::check(items[1].slverr, $sformatf(
                          "%s: no PSLVERR on the staged write in the check", what));
      tdr_error = 1'b0;
    end
    1: begin
      model.start_cycle = take + 3;
      model.add_staged_write(served);
      pl_tb_report::info($sformatf(
                         "%s: APB START in cycle %0d, TDR staged write served in %0d, %s",
                         what,
                         take + 3,
                         served,
                         meet_when(
                             take + 3, REFUSE_START_CHECK, served, REFUSE_CFG_LOCKED
                         )
                         ));
      pl_tb_report::check(!items[0].slverr, $sformatf("%s: PSLVERR on START", what));
    end
    default: begin
      pl_tb_report::check(items[0].slverr, $sformatf("%s: no PSLVERR on the APB write", what));
    end
  endcase
  pl_tb_report::check(
      answer.done && answer.error == tdr_error, $sformatf(
      "%s: TDR answer %s, expected error %0d", what, pl_tb_tap::show(answer), tdr_error));
  if (pairing <= 1) begin
    model.predict();
    meet_check(what, model);
  end else begin
    bit [31:0] word;
    env.apb.read_ok(REG_ERROR, word);
    pl_tb_report::check(word == 0, $sformatf("%s: ERROR %h after two PSLVERR writes", what, word));
  end
endtask

// In a run: a TDR START while BUSY and an APB staged write while an APPLY is pending, placed to
// meet where the latencies allow it
task automatic meet_tdr_busy(string what);
  pl_tb_cfg cfg = meet_cfg(3, 6, MAX_DIVIDER);
  pl_tb_model model;
  pl_tb_model plan;
  pl_tb_tdr_rsp_t answer;
  pl_tb_apb_access_t items[$];
  longint unsigned apply_cycle;
  longint unsigned take;
  longint unsigned served;
  bit [31:0] word;
  bit slverr;
  longint unsigned access;
  int unsigned n;
  int unsigned offset = meet_latency(REFUSE_START_BUSY) - meet_latency(REFUSE_CFG_LOCKED);

  env.write_config(cfg);
  meet_irq_setup();
  enter_test_mode();
  plan = env.timing_model(cfg, env.probe.cycle + 24);
  env.set_deadline(plan.run_cycles + 8000);
  tdr_set_checkers(cfg);
  apply_cycle = plan.abs_cycle(plan.events[0].boundary) + 30;
  env.apb.write(REG_CTRL, 32'h1 << CTRL_START, slverr, access, plan.start_cycle);
  env.apb.write(REG_CTRL, 32'h1 << CTRL_APPLY, slverr, access, apply_cycle);

  // Inside the pending window
  env.wait_until(apply_cycle + 20);
  n = env.tap.takes.size();
  fork
    begin
      pl_tb_tdr_rsp_t previous;
      int unsigned captures;
      env.tap.request(TDR_WRITE, REG_CTRL, 32'h1 << CTRL_START, previous, 1);
      tdr_answer(1'b0, answer, captures);
    end
    begin
      while (env.tap.takes.size() <= n) env.next_cycle();
      take   = env.tap.takes[n];
      served = take + 4;
      items.push_back(meet_access(take + 3, 1'b0, REG_ID, '0));
      items.push_back(meet_access(served + offset, 1'b1, REG_CFG_CHAIN, 32'(cfg.chain_len)));
      env.apb.burst(items);
    end
  join
  do env.apb.read_ok(REG_STATUS, word); while (word[STAT_BUSY]);
  env.active_settle = env.settle_of(cfg.mode_word());

  model = meet_model(cfg);
  model.start_cycle = plan.start_cycle;
  model.add_apply(apply_cycle, cfg.mode_word(), cfg.domain_word(), cfg.static_mask);
  model.add_start(served);
  model.add_staged_write(items[1].cycle);
  model.predict();
  pl_tb_report::info($sformatf(
                     "%s: TDR START served in cycle %0d, APB staged write in %0d, %s",
                     what,
                     served,
                     items[1].cycle,
                     meet_when(
                         served, REFUSE_START_BUSY, items[1].cycle, REFUSE_CFG_LOCKED
                     )
                     ));
  pl_tb_report::check(answer.done && !answer.error, $sformatf(
                      "%s: TDR answer %s", what, pl_tb_tap::show(answer)));
  pl_tb_report::check(items[1].slverr == model.staged_locked(items[1].cycle), $sformatf(
                      "%s: PSLVERR %0d on the staged write", what, items[1].slverr));
  meet_check(what, model);
  env.last_status  = model.status_end;
  env.last_pattern = model.pattern_end;
  if (model.sig_end_valid) begin
    env.last_sig = model.sig_end;
    env.last_interval = model.result_end[RES_INTERVAL_LSB+:5];
  end
endtask

task automatic errors_meet();
  bit demo_masked = env.demo_masked;
  env.set_deadline(20000);
  tdr_wait_ready();

  // Responses do not matter here, so the demonstrator is masked and the oracle is not run
  env.demo_masked = env.mask_en;
  fork
    meet_sample_irq();
  join_none

  meet_latencies();

  // Around a refused START
  for (int offset = 2; offset <= 3; offset++) begin
    meet_start_pair($sformatf("check result and START_BUSY at +%0d", offset), 1'b1, 0, offset);
    meet_start_pair($sformatf("START_NO_TM and START_BUSY at +%0d", offset), 1'b0, 0, offset);
    meet_start_pair($sformatf("check result and CFG_LOCKED at +%0d", offset), 1'b1, 1, offset);
    meet_start_pair($sformatf("START_NO_TM and CFG_LOCKED at +%0d", offset), 1'b0, 1, offset);
  end
  meet_start_pair("check result and ABORT in the check", 1'b1, 2, 2);

  // Inside a run, at the offsets where the two meet and one later
  for (int step = 0; step < 2; step++) begin
    int gap;
    meet_run_pair($sformatf("APPLY check result and CFG_LOCKED, step %0d", step), 0, 2 + step);
    gap = meet_latency(REFUSE_APPLY_CHECK) - meet_latency(REFUSE_APPLY_PENDING);
    meet_run_pair($sformatf("APPLY check result and APPLY_PENDING, step %0d", step), 1,
                  ((gap > 2) ? gap : 2) + step);
    gap = meet_latency(REFUSE_APPLY_CHECK) - meet_latency(REFUSE_START_BUSY);
    meet_run_pair($sformatf("APPLY check result and START_BUSY, step %0d", step), 2,
                  ((gap > 2) ? gap : 2) + step);
    gap = meet_latency(REFUSE_START_BUSY) - meet_latency(REFUSE_CFG_LOCKED);
    meet_run_pair($sformatf("START_BUSY and CFG_LOCKED, step %0d", step), 3,
                  ((gap > 2) ? gap : 2) + step);
    gap = meet_latency(REFUSE_APPLY_PENDING) - meet_latency(REFUSE_CFG_LOCKED);
    meet_run_pair($sformatf("APPLY_PENDING and CFG_LOCKED, step %0d", step), 4,
                  ((gap > 2) ? gap : 2) + step);
  end

  // START and APPLY in one write while BUSY
  meet_run_pair("START with a refused APPLY in one write", 5, 0);
  meet_run_pair("START with an APPLY while pending in one write", 6, 0);

  // A refused APPLY, a second APPLY in its check and a staged write in the second one's check
  meet_run_pair("APPLY check result, APPLY_PENDING and CFG_LOCKED", 7, 4);

  // ABORT against a refusal
  meet_abort("APPLY check result, then ABORT", 0);
  meet_abort("ABORT with a refused APPLY in one write", 1);
  meet_abort("ABORT with START while BUSY in one write", 2);

  // APB against TDR
  meet_tdr_pair("TDR START check result and APB CFG_LOCKED", 0);
  meet_tdr_pair("APB START check result and TDR CFG_LOCKED", 1);
  meet_tdr_pair("APB and TDR writes to read-only registers", 2);
  meet_tdr_busy("TDR START_BUSY and APB CFG_LOCKED");
  env.set_test_mode(1'b0);
  env.demo_masked = demo_masked;
endtask
