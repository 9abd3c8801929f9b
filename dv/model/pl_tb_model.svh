// Transaction-level reference model of one LBIST run
class pl_tb_model;

  // Build
  bit hold_latch_en;
  bit decomp_en;
  bit mask_en;
  int se_pipe;
  int hu_pipe;

  // Staged configuration as written, and the run requests
  bit [31:0] cfg_mode = 32'h0000_0010;
  bit [31:0] cfg_domain = 32'h0000_000f;
  bit [31:0] cfg_chain = 32'h0000_0100;
  bit [31:0] cfg_patterns = 32'h0000_0001;
  bit [31:0] cfg_interval = 32'h0000_0200;
  bit [31:0] cfg_seed_lo = 32'h0000_0001;
  bit [31:0] cfg_seed_hi = 32'h0000_0000;
  bit [255:0] static_mask = '0;
  bit [63:0] checkpoint[CHECKPOINT_DEPTH];

  // Test mode on and ready before the first listed TEST_MODE write, and the active S until START
  bit tm_ready = 1;
  int unsigned tm_settle = 0;
  pl_tb_tm_write_t tm_writes[$];
  bit start_busy = 0;
  bit [31:0] prev_status = '0;
  longint start_cycle = 0;
  pl_tb_apply_t applies[$];
  longint abort_cycles[$];
  longint busy_start_cycles[$];
  longint staged_write_cycles[$];
  longint error_clear_cycles[$];
  pl_tb_irq_clear_t irq_clears[$];
  pl_tb_chan_source chan;

  // Register values of the last run, shown until this run replaces them
  bit prev_known = 0;
  bit [31:0] prev_pattern = '0;
  bit [63:0] prev_sig = '0;
  pl_tb_model_errors errors;

  // IRQ_STATUS.DONE, ABORTED and INTERVAL before the START; ERROR is kept by errors
  bit [IRQ_W-1:0] irq_before = '0;

  // Partition side
  demo_mode_e demo_mode = DEMO_ORACLE;
  bit allow_unmasked_x = 0;
  string python_path;
  string netlist_path;
  string oracle_path;
  string work_dir = ".";

  // Results
  err_code_e start_error;
  pl_tb_run_t run;
  pl_tb_pat_t cfgs[$];
  pl_tb_load_t loads[$];
  pl_tb_event_t events[$];
  pl_tb_strobe_t strobes[$];
  pl_tb_sig_t sigs[$];
  longint busy_cycle;
  longint end_cycle;
  longint run_cycles;
  bit aborted;
  int abort_case;
  longint abort_act;
  bit [31:0] status_end;
  bit [31:0] result_end;
  bit [31:0] pattern_end;
  err_code_e error_end;
  bit [IRQ_W-1:0] irq_status_end;
  bit [63:0] misr_end;
  bit [63:0] misr_x_end;
  bit [63:0] sig_end;
  bit sig_end_valid;
  bit done_end;
  bit pass_end;
  bit fail_end;
  int unsigned unmasked_x;
  pl_tb_model_tm tm;
  int unsigned end_settle;

  // Timeline in run cycles
  protected int run_end;
  protected int length;
  protected int cut;
  protected bit [3:0] gate_q[];
  protected bit [3:0] se_q[];
  protected bit [3:0] hu_q[];
  protected bit [3:0] scan_en_q[];
  protected bit [3:0] hold_update_q[];
  protected bit [3:0] pulse_at[int];
  protected bit [3:0] se_rise_at[int];
  protected bit [3:0] se_fall_at[int];
  protected bit [3:0] hu_rise_at[int];
  protected bit [3:0] hu_fall_at[int];
  protected int strobe_at_q[int];
  protected bit [1:0] kind_at[int];
  protected bit [8:0] chan_out_at[int];
  protected int unsigned pattern_cfg[$];
  protected bit [255:0] ppm_mask[$];
  protected bit [63:0] load_seed[$];
  protected int unsigned final_cfg;
  protected int request_aborts[$];

  // Before every cycle a test can reach
  localparam longint TM_PAST = -64'sd1000000;

  // Model chains
  protected bit [255:0] chain_q [NUM_CHAINS];
  protected bit [255:0] chain_qx[NUM_CHAINS];
  protected bit [255:0] chain_l [NUM_CHAINS];
  protected bit [255:0] chain_lx[NUM_CHAINS];

  function new(bit hold_latch = 1, bit decomp = 1, bit mask = 1, int se_pipe_stages = 2,
               int hu_pipe_stages = 2);
    string root;
    hold_latch_en = hold_latch;
    decomp_en = decomp;
    mask_en = mask;
    this.se_pipe = se_pipe_stages;
    this.hu_pipe = hu_pipe_stages;
    chan = new();
    errors = new();
    if (!$value$plusargs("PYTHON=%s", python_path)) python_path = "python3";
    if (!$value$plusargs("NETLIST=%s", netlist_path)) netlist_path = "";
    if (!$value$plusargs("ROOT=%s", root)) root = ".";
    oracle_path = {root, "/dv/demo/demo_oracle.py"};
  endfunction

  function void add_apply(longint cycle, bit [31:0] mode_word, bit [31:0] domain_word,
                          bit [255:0] mask_words);
    pl_tb_apply_t apply;
    apply.cycle = cycle;
    apply.cfg_mode = mode_word;
    apply.cfg_domain = domain_word;
    apply.static_mask = mask_words;
    apply.error = ERR_NONE;
    apply.pending_from = -1;
    apply.copy_cycle = -1;
    apply.pending_clear = -1;
    applies.push_back(apply);
  endfunction

  function void add_abort(longint cycle);
    abort_cycles.push_back(cycle);
  endfunction

  // A START after the run's own, which can only be refused
  function void add_start(longint cycle);
    busy_start_cycles.push_back(cycle);
  endfunction

  // A TEST_MODE write, which changes the request from the next cycle
  function void add_test_mode(longint cycle, bit value);
    tm_writes.push_back('{cycle, value});
    tm_writes.sort() with (item.cycle);
  endfunction

  // A write to a staged register, refused while the configuration is locked
  function void add_staged_write(longint cycle);
    staged_write_cycles.push_back(cycle);
  endfunction

  // A write of 1 to IRQ_STATUS.ERROR
  function void add_error_clear(longint cycle);
    error_clear_cycles.push_back(cycle);
  endfunction

  // A write of IRQ_STATUS with these bits set
  function void add_irq_clear(longint cycle, bit [IRQ_W-1:0] bits);
    irq_clears.push_back('{cycle, bits});
    if (bits[IRQ_ERROR]) add_error_clear(cycle);
  endfunction

  // Cycle conversion
  function longint abs_cycle(int r);
    return start_cycle + 1 + longint'(r);
  endfunction

  function int run_cycle(longint cycle);
    return int'(cycle - start_cycle - 1);
  endfunction

  static function int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Per-cycle outputs
  //--------------------------------------------------------------------------------------------

  // The run's own timeline from the START access until BUSY clears, the test-mode timeline
  // before and after it
  function bit in_run(longint cycle);
    return start_error == ERR_NONE && cycle > start_cycle && cycle < end_cycle;
  endfunction

  function bit [3:0] gate_en(longint cycle);
    int r = run_cycle(cycle);
    if (tm != null && !in_run(cycle)) return tm.gate_en(cycle);
    return (r >= 0 && r < length) ? gate_q[r] : 4'h0;
  endfunction

  function bit [3:0] se_cell(longint cycle);
    int r = run_cycle(cycle);
    if (tm != null && !in_run(cycle)) return scan_en(cycle - longint'(se_pipe));
    return (r >= 0 && r < length) ? se_q[r] : 4'hf;
  endfunction

  function bit [3:0] hu_cell(longint cycle);
    int r = run_cycle(cycle);
    if (tm != null && !in_run(cycle))
      return hold_latch_en ? hold_update(cycle - longint'(hu_pipe)) : 4'hf;
    return (r >= 0 && r < length) ? hu_q[r] : 4'hf;
  endfunction

  function bit [3:0] scan_en(longint cycle);
    int r = run_cycle(cycle);
    if (tm != null && !in_run(cycle)) return tm.scan_en(cycle);
    return (r >= 0 && r < length) ? scan_en_q[r] : 4'hf;
  endfunction

  function bit [3:0] hold_update(longint cycle);
    int r = run_cycle(cycle);
    if (tm != null && !in_run(cycle)) return tm.hold_update(cycle);
    return (r >= 0 && r < length) ? hold_update_q[r] : 4'hf;
  endfunction

  // The request in this cycle
  function bit request_at(longint cycle);
    bit request = tm_ready;
    foreach (tm_writes[i]) if (tm_writes[i].cycle < cycle) request = tm_writes[i].value;
    return request;
  endfunction

  function int strobe_at(longint cycle);
    int r = run_cycle(cycle);
    return strobe_at_q.exists(r) ? strobe_at_q[r] : -1;
  endfunction

  function bit [1:0] chan_in_kind(longint cycle);
    int r = run_cycle(cycle);
    return kind_at.exists(r) ? kind_at[r] : BEAT_NONE;
  endfunction

  function void chan_out(longint cycle, output bit valid, output bit [7:0] value);
    int r = run_cycle(cycle);
    {valid, value} = chan_out_at.exists(r) ? chan_out_at[r] : 9'h000;
  endfunction

  function bit apply_pending(longint cycle);
    foreach (applies[i]) begin
      if (applies[i].pending_from >= 0 && cycle >= applies[i].pending_from &&
          cycle < applies[i].pending_clear)
        return 1;
    end
    return 0;
  endfunction

  // START check, or the check of an APPLY that was taken while BUSY
  function bit checking(longint cycle);
    int r = run_cycle(cycle);
    if (r >= 0 && r < RUN_CHECK_CYCLES) return 1;
    if (start_error != ERR_NONE) return 0;
    foreach (applies[i]) begin
      int ra = run_cycle(applies[i].cycle);
      if (ra < int'(RUN_CHECK_CYCLES) || ra >= run_end || applies[i].error == ERR_APPLY_PENDING)
        continue;
      if (cycle == applies[i].cycle + 1 || cycle == applies[i].cycle + 2) return 1;
    end
    return 0;
  endfunction

  // A staged register write in this access cycle gets PSLVERR and CFG_LOCKED
  function bit staged_locked(longint cycle);
    return checking(cycle) || apply_pending(cycle);
  endfunction

  function bit busy(longint cycle);
    int r = run_cycle(cycle);
    return start_error == ERR_NONE && r >= int'(RUN_CHECK_CYCLES) && r < run_end;
  endfunction

  // STATUS from the START access on. DONE, PASS, FAIL and ABORTED keep prev_status until run
  // cycle 3.
  function bit [31:0] status_at(longint cycle);
    int r = run_cycle(cycle);
    bit [31:0] status = '0;
    bit [31:0] tm_bits = '0;
    tm_bits[STAT_TM_ACTIVE] = 1'b1;
    tm_bits[STAT_TM_READY]  = 1'b1;
    status[STAT_TM_ACTIVE]  = (tm != null) ? tm.tm_active(cycle) : tm_ready;
    status[STAT_TM_READY]   = (tm != null) ? tm.tm_ready(cycle) : tm_ready;
    status[STAT_CHECKING]   = checking(cycle);
    if (start_error != ERR_NONE || r < int'(RUN_CHECK_CYCLES)) begin
      status[STAT_ABORTED:STAT_DONE] = prev_status[STAT_ABORTED:STAT_DONE];
      return status;
    end
    if (r >= run_end) return (status_end & ~tm_bits) | status;
    status[STAT_BUSY] = 1;
    status[STAT_APPLY_PENDING] = apply_pending(cycle);
    return status;
  endfunction

  // STATUS bits the specification fixes in this cycle. The last run's DONE to ABORTED are
  // unknown to a model that was not told them.
  function bit [31:0] status_care(longint cycle);
    bit [31:0] care = '1;
    if (!prev_known && (start_error != ERR_NONE || run_cycle(cycle) < int'(RUN_CHECK_CYCLES)))
      care[STAT_ABORTED:STAT_DONE] = '0;
    return care;
  endfunction

  // PATTERN read in this cycle. Each counted capture event shows from the cycle after its
  // window, an event cut off before its commit cycle is never counted, and the last run's count
  // reads until the clear at the end of run cycle 2. Returns 0 where the model cannot know it.
  function bit pattern_at(longint cycle, output bit [31:0] value);
    int r = run_cycle(cycle);
    value = prev_pattern;
    if (start_error != ERR_NONE || r < int'(RUN_CHECK_CYCLES)) return prev_known;
    if (r >= run_end) begin
      value = pattern_end;
      return 1;
    end
    value = 0;
    foreach (events[i]) begin
      if (aborted && events[i].commit > run_cycle(abort_act)) continue;
      if (events[i].window_start + int'(events[i].window) <= r) value++;
    end
    return 1;
  endfunction

  function bit pattern_fits(longint cycle, bit [31:0] value, output string expected);
    bit [31:0] want;
    if (!pattern_at(cycle, want)) begin
      expected = "the last run's count";
      return 1;
    end
    expected = $sformatf("%0d", want);
    return value == want;
  endfunction

  // Live MISR read in this cycle: every compacted strobe up to three cycles before it, and 0
  // from the cycle after an interval signature until the next strobe. Returns 0 where the model
  // cannot know it (the last run's value before run cycle 3).
  function bit misr_at(longint cycle, output bit [63:0] value, output bit [63:0] unknown);
    int r = run_cycle(cycle);
    value   = '0;
    unknown = '0;
    if (start_error != ERR_NONE || r < int'(RUN_CHECK_CYCLES)) return 0;
    foreach (strobes[j]) begin
      bit restarted;
      if (!strobes[j].compact) continue;
      if (strobes[j].cycle + 3 > cycle) break;
      restarted = strobes[j].close && cycle > strobes[j].cycle + longint'(SIG_LATENCY);
      value = restarted ? '0 : strobes[j].misr;
      unknown = restarted ? '0 : strobes[j].misr_x;
    end
    return 1;
  endfunction

  // SIG read in this cycle, which shows a signature from the cycle after its strobe
  function bit sig_at(longint cycle, output bit [63:0] value, output bit [63:0] unknown);
    bit known = prev_known;
    value   = prev_sig;
    unknown = '0;
    if (start_error != ERR_NONE) return known;
    foreach (sigs[i]) begin
      if (sigs[i].cycle + 1 > cycle) continue;
      value   = sigs[i].value;
      unknown = sigs[i].value_x;
      known   = 1;
    end
    return known;
  endfunction

  // ERROR and IRQ_STATUS.ERROR read in this cycle
  function void error_at(longint cycle, output err_code_e code, output bit irq);
    errors.read(cycle, code, irq);
  endfunction

  // Cycles in which DONE, ABORTED or INTERVAL is set. The bit reads 1 from that cycle on, and a
  // clearing write in that same cycle leaves it set.
  protected function void irq_sets(int unsigned index, ref longint sets[$]);
    sets.delete();
    if (start_error != ERR_NONE) return;
    case (index)
      IRQ_DONE: if (!aborted) sets.push_back(end_cycle);
      IRQ_ABORTED: if (aborted) sets.push_back(end_cycle);
      IRQ_INTERVAL: foreach (sigs[i]) sets.push_back(sigs[i].cycle + 1);
      default: ;
    endcase
  endfunction

  // IRQ_STATUS read in this cycle. A write clears a bit from the cycle after its access unless
  // the bit is set in the cycle of the access.
  function bit [IRQ_W-1:0] irq_status_at(longint cycle);
    bit [IRQ_W-1:0] status = '0;
    err_code_e code;
    bit error_irq;
    for (int unsigned b = 0; b < IRQ_W; b++) begin
      longint sets[$];
      longint from = -1;
      bit value = irq_before[b];
      if (b == IRQ_ERROR) continue;
      irq_sets(b, sets);
      foreach (sets[i]) if (sets[i] <= cycle && sets[i] > from) from = sets[i];
      if (from >= 0) value = 1'b1;
      foreach (irq_clears[i]) begin
        if (irq_clears[i].bits[b] && irq_clears[i].access > from && irq_clears[i].access < cycle)
          value = 1'b0;
      end
      status[b] = value;
    end
    errors.read(cycle, code, error_irq);
    status[IRQ_ERROR] = error_irq;
    return status;
  endfunction

  // o_irq comes from a flop of the status and enables of the cycle before
  function bit irq_line_at(longint cycle, bit [IRQ_W-1:0] enable);
    return (irq_status_at(cycle - 1) & enable) != 0;
  endfunction

  // DONE, ABORTED and INTERVAL once every event and clearing write is past
  protected function void finish_irq();
    longint last = end_cycle;
    bit [IRQ_W-1:0] status;
    foreach (irq_clears[i]) if (irq_clears[i].access > last) last = irq_clears[i].access;
    status = irq_status_at(last + 16);
    irq_status_end[IRQ_DONE] = status[IRQ_DONE];
    irq_status_end[IRQ_ABORTED] = status[IRQ_ABORTED];
    irq_status_end[IRQ_INTERVAL] = status[IRQ_INTERVAL];
  endfunction

  // The refused requests of the run, its own START among them
  protected function void build_errors();
    longint last = start_cycle;
    bit irq;
    errors.clear();
    if (start_error != ERR_NONE) begin
      pl_tb_refusal_e kind = REFUSE_START_CHECK;
      if (start_error == ERR_START_BUSY) kind = REFUSE_START_BUSY;
      else if (start_error == ERR_START_NO_TM) kind = REFUSE_START_NO_TM;
      errors.add(kind, start_cycle, start_error);
    end
    foreach (applies[i]) begin
      if (applies[i].error == ERR_NONE) continue;
      errors.add(
          (applies[i].error == ERR_APPLY_PENDING) ? REFUSE_APPLY_PENDING : REFUSE_APPLY_CHECK,
          applies[i].cycle, applies[i].error);
      if (applies[i].cycle > last) last = applies[i].cycle;
    end
    foreach (busy_start_cycles[i]) begin
      longint c = busy_start_cycles[i];
      if (!busy(c) && !checking(c))
        $fatal(1, "model: START in cycle %0d would begin a new run, which is not modelled", c);
      errors.add(REFUSE_START_BUSY, c, ERR_START_BUSY);
      if (c > last) last = c;
    end
    foreach (staged_write_cycles[i]) begin
      longint c = staged_write_cycles[i];
      if (staged_locked(c)) errors.add(REFUSE_CFG_LOCKED, c, ERR_CFG_LOCKED);
      if (c > last) last = c;
    end
    foreach (error_clear_cycles[i]) begin
      errors.add_clear(error_clear_cycles[i]);
      if (error_clear_cycles[i] > last) last = error_clear_cycles[i];
    end

    // Outcome once every refusal has been latched
    errors.read(last + 16, error_end, irq);
    irq_status_end[IRQ_ERROR] = irq;
  endfunction

  //--------------------------------------------------------------------------------------------
  // Whole run
  //--------------------------------------------------------------------------------------------

  function void predict();
    clear();
    run = pl_tb_model_cfg::decode_run(cfg_mode, cfg_chain, cfg_patterns, cfg_interval, cfg_seed_lo,
                                      cfg_seed_hi);
    cfgs.push_back(pl_tb_model_cfg::decode_pat(cfg_mode, cfg_domain, static_mask, mask_en));

    if (start_busy) start_error = ERR_START_BUSY;
    else if (!ready_at_start()) start_error = ERR_START_NO_TM;
    else
      start_error = pl_tb_model_cfg::check(
          run, cfgs[0], hold_latch_en, decomp_en, mask_en, 0, cfgs[0].mode
      );
    if (start_error != ERR_NONE) begin
      build_errors();
      build_tm();
      finish_irq();
      return;
    end

    build_timeline();
    fill_cycles();
    end_settle = max2(cfgs[final_cfg].se_settle, cfgs[final_cfg].hu_settle);
    find_request_aborts();
    apply_abort();
    check_timeline();
    stimulus();
    responses();
    compact();
    finish();
    build_errors();
    build_tm();
    finish_irq();
    status_end[STAT_TM_ACTIVE] = tm.target();
    status_end[STAT_TM_READY]  = tm.target();
  endfunction

  //--------------------------------------------------------------------------------------------
  // Test mode
  //--------------------------------------------------------------------------------------------

  // START needs TM_READY and the request both set in its access cycle
  protected function bit ready_at_start();
    pl_tb_model_tm idle_only = new(se_pipe, hu_pipe);
    bit request = tm_ready;
    if (tm_ready) idle_only.add(1'b1, TM_PAST, 0);
    foreach (tm_writes[i]) begin
      if (tm_writes[i].cycle >= start_cycle || tm_writes[i].value == request) continue;
      request = tm_writes[i].value;
      idle_only.add(request, tm_writes[i].cycle, int'(tm_settle));
    end
    return idle_only.tm_ready(start_cycle) && request_at(start_cycle);
  endfunction

  // A clear of the request that the run takes as an ABORT, in run cycles of the ABORT write. The
  // request of run cycle 3 decides over every change in the check, as if written in run cycle 2.
  protected function void find_request_aborts();
    request_aborts.delete();
    if (!request_at(abs_cycle(RUN_CHECK_CYCLES))) request_aborts.push_back(RUN_CHECK_CYCLES - 1);
    foreach (tm_writes[i]) begin
      int ra = run_cycle(tm_writes[i].cycle);
      if (!tm_writes[i].value && ra >= int'(RUN_CHECK_CYCLES)) request_aborts.push_back(ra);
    end
  endfunction

  // Test-mode switches. A write outside the START check and the run switches as in idle. If a
  // START passed the test-mode check and the configuration check refused it, the writes of its
  // check count as one written in run cycle 2. An accepted run holds test mode until BUSY clears
  // in y, and the request of y - 1 then counts as written in y - 2.
  protected function void build_tm();
    bit request = tm_ready;
    bit held_done = 1'b1;
    longint held_from = 0;
    longint held_at = 0;
    int settle = int'(tm_settle);

    if (start_error != ERR_START_NO_TM && start_error != ERR_START_BUSY) begin
      held_done = 1'b0;
      held_from = start_cycle;
      held_at   = (start_error == ERR_NONE) ? end_cycle - 2 : abs_cycle(RUN_CHECK_CYCLES - 1);
    end
    tm = new(se_pipe, hu_pipe);
    if (tm_ready) tm.add(1'b1, TM_PAST, 0);

    foreach (tm_writes[i]) begin
      longint at = tm_writes[i].cycle;
      if (!held_done && at >= held_from && at <= held_at) begin
        request = tm_writes[i].value;
        continue;
      end
      if (!held_done && at > held_at) begin
        held_done = 1'b1;
        if (start_error == ERR_NONE) settle = int'(end_settle);
        if (request != tm.target()) tm.add(request, held_at, settle);
      end
      if (tm_writes[i].value == request) continue;
      request = tm_writes[i].value;
      tm.add(request, at, settle);
    end
    if (!held_done) begin
      if (start_error == ERR_NONE) settle = int'(end_settle);
      if (request != tm.target()) tm.add(request, held_at, settle);
    end
  endfunction

  protected function void clear();
    cfgs.delete();
    loads.delete();
    events.delete();
    strobes.delete();
    sigs.delete();
    pulse_at.delete();
    se_rise_at.delete();
    se_fall_at.delete();
    hu_rise_at.delete();
    hu_fall_at.delete();
    strobe_at_q.delete();
    kind_at.delete();
    chan_out_at.delete();
    pattern_cfg.delete();
    ppm_mask.delete();
    load_seed.delete();
    length = 0;
    run_end = 0;
    cut = 0;
    aborted = 0;
    abort_case = 0;
    abort_act = -1;
    error_end = ERR_NONE;
    irq_status_end = '0;
    status_end = '0;
    result_end = '0;
    pattern_end = '0;
    misr_end = '0;
    misr_x_end = '0;
    sig_end = '0;
    sig_end_valid = 0;
    done_end = 0;
    pass_end = 0;
    fail_end = 0;
    unmasked_x = 0;
    busy_cycle = -1;
    end_cycle = -1;
    run_cycles = 0;
    foreach (applies[i]) begin
      applies[i].error = ERR_NONE;
      applies[i].pending_from = -1;
      applies[i].copy_cycle = -1;
      applies[i].pending_clear = -1;
    end
  endfunction

  //--------------------------------------------------------------------------------------------
  // Timeline
  //--------------------------------------------------------------------------------------------

  protected function void pulse(bit [3:0] domains, int r);
    if (domains == 0) return;
    if (pulse_at.exists(r)) pulse_at[r] |= domains;
    else pulse_at[r] = domains;
  endfunction

  protected function void se_change(bit [3:0] domains, int r, bit value);
    if (domains == 0) return;
    if (value) se_rise_at[r] = (se_rise_at.exists(r) ? se_rise_at[r] : 4'h0) | domains;
    else se_fall_at[r] = (se_fall_at.exists(r) ? se_fall_at[r] : 4'h0) | domains;
  endfunction

  protected function void hu_change(bit [3:0] domains, int r, bit value);
    if (domains == 0 || !hold_latch_en) return;
    if (value) hu_rise_at[r] = (hu_rise_at.exists(r) ? hu_rise_at[r] : 4'h0) | domains;
    else hu_fall_at[r] = (hu_fall_at.exists(r) ? hu_fall_at[r] : 4'h0) | domains;
  endfunction

  protected function void shifts(int s, int unsigned count, int unsigned divider);
    for (int unsigned k = 0; k < count; k++) pulse(4'hf, s + int'(k * divider));
  endfunction

  protected function void add_load(load_kind_e kind, int unsigned n, int s, pl_tb_pat_t pat);
    pl_tb_load_t load;
    load.p = loads.size();
    load.kind = kind;
    load.pattern = n;
    load.start = s;
    load.divider = pat.divider;
    load.compact = (load.p != 0) && (kind != LOAD_V2);
    load.response = load.compact ? ((kind == LOAD_FINAL) ? run.patterns - 1 : n - 1) : -1;
    load.close = load.compact &&
        (((load.response + 1) % run.interval) == 0 || load.response == run.patterns - 1);
    load.interval = load.compact ? load.response / run.interval : 0;
    load.mask_beats = pat.ppm && (kind == LOAD_PATTERN || kind == LOAD_V2);
    load.seed_beats = run.topup && (kind != LOAD_FINAL);
    load.seed_first = pat.ppm ? MASK_BEATS : 0;
    loads.push_back(load);
  endfunction

  // Staged pattern fields of an APPLY against the active run fields
  protected function bit resolve_apply(int i, int boundary, ref int pending_until);
    int ra = run_cycle(applies[i].cycle);
    pl_tb_pat_t pat;
    if (ra < int'(RUN_CHECK_CYCLES)) return 0;
    if (ra <= pending_until) begin
      applies[i].error = ERR_APPLY_PENDING;
      return 0;
    end
    pat = pl_tb_model_cfg::decode_pat(applies[i].cfg_mode, applies[i].cfg_domain,
                                      applies[i].static_mask, mask_en);
    applies[i].error =
        pl_tb_model_cfg::check(run, pat, hold_latch_en, decomp_en, mask_en, 1, cfgs[0].mode);
    if (applies[i].error != ERR_NONE) begin
      if (ra + 2 > pending_until) pending_until = ra + 2;
      return 0;
    end
    applies[i].pending_from = abs_cycle(ra + 3);
    if (boundary < 0) begin
      pending_until = 1 << 30;
      return 0;
    end
    applies[i].copy_cycle = abs_cycle(boundary);
    applies[i].pending_clear = abs_cycle(boundary + 1);
    pending_until = boundary;
    cfgs.push_back(pat);
    return 1;
  endfunction

  protected function void build_timeline();
    pl_tb_pat_t cur;
    int unsigned cfg_index = 0;
    int unsigned length_run = run.chain_len;
    int first;
    int s;
    int pending_until = -1;
    int next_apply = 0;

    // Requests in cycle order
    applies.sort() with (item.cycle);

    cur   = cfgs[0];
    first = run.topup ? RUN_FIRST_PULSE_TOPUP : RUN_FIRST_PULSE;
    if (cur.mode == MODE_ES) begin
      first += cur.hu_settle;
      hu_change(4'hf, first - cur.hu_settle, 0);
    end
    s = first;

    for (int unsigned n = 0; n < run.patterns; n++) begin
      pl_tb_event_t event_info;
      int d = cur.divider;
      int se = cur.se_settle;
      int hu = cur.hu_settle;
      int w = cur.window;
      bit [3:0] en = cur.domain_en;
      int t;
      int b;
      int k;
      int next;
      int commit;
      pattern_cfg.push_back(cfg_index);

      case (cur.mode)
        MODE_ES: begin
          int t1;
          int v;
          add_load(LOAD_V1, n, s, cur);
          shifts(s, length_run, d);
          t1 = s + int'(length_run - 1) * d;

          // V1 update
          hu_change(4'hf, t1 + 1, 1);
          hu_change(4'hf, t1 + 2, 0);

          v = t1 + max2(d, 2 + hu);
          add_load(LOAD_V2, n, v, cur);
          shifts(v, length_run, d);
          t = v + int'(length_run - 1) * d;
          k = t + d;

          // Capture window
          se_change(en, t + 1, 0);
          b = t + max2(d, 1 + se);
          for (int dom = 0; dom < NUM_DOMAINS; dom++) begin
            if (!en[dom]) continue;
            hu_change(4'(1 << dom), b + int'(cur.offset[dom]) + 1, 1);
            pulse(4'(1 << dom), b + int'(cur.offset[dom] + cur.spacing[dom]));
          end
          se_change(en, b + w, 1);
          hu_change(en, b + w, 0);
          next   = b + w + max2(se, hu);
          commit = b + 1 - hu_pipe;
        end

        MODE_LOS: begin
          add_load(LOAD_PATTERN, n, s, cur);
          shifts(s, length_run - 1, d);
          b = s + int'(length_run - 1) * d;
          k = b;

          // Last shift is the launch
          pulse(~en, b);
          for (int dom = 0; dom < NUM_DOMAINS; dom++) begin
            if (!en[dom]) continue;
            pulse(4'(1 << dom), b + int'(cur.offset[dom]));
            se_change(4'(1 << dom), b + int'(cur.offset[dom]) + 1, 0);
            pulse(4'(1 << dom), b + int'(cur.offset[dom] + cur.spacing[dom]));
          end
          se_change(en, b + w, 1);
          next   = b + max2(d, w + se);
          commit = b - 1;
        end

        default: begin
          add_load(LOAD_PATTERN, n, s, cur);
          shifts(s, length_run, d);
          t = s + int'(length_run - 1) * d;
          k = t + d;

          se_change(en, t + 1, 0);
          b = t + max2(d, 1 + se);
          for (int dom = 0; dom < NUM_DOMAINS; dom++) begin
            if (!en[dom]) continue;
            pulse(4'(1 << dom), b + int'(cur.offset[dom]));
            pulse(4'(1 << dom), b + int'(cur.offset[dom] + cur.spacing[dom]));
          end
          se_change(en, b + w, 1);
          next   = b + w + se;
          commit = b - 1;
        end
      endcase

      event_info.pattern = n;
      event_info.boundary = k;
      event_info.window_start = b;
      event_info.window = w;
      event_info.commit = commit;
      event_info.offset = cur.offset;
      event_info.mode = cur.mode;
      event_info.domain_en = en;
      event_info.next_load = next;
      event_info.cfg = cfg_index;
      events.push_back(event_info);

      // Pending APPLY copied at the end of this boundary
      while (next_apply < applies.size() && run_cycle(
          applies[next_apply].cycle
      ) + 3 <= k) begin
        if (resolve_apply(next_apply, k, pending_until)) begin
          pl_tb_pat_t new_pat = cfgs[cfgs.size()-1];
          if ((new_pat.mode == MODE_ES) != (cur.mode == MODE_ES))
            $fatal(
                1,
                "model: APPLY at cycle %0d switches between ES and LOC/LOS, which has no timeline",
                applies[next_apply].cycle
            );
          cur = new_pat;
          cfg_index = cfgs.size() - 1;
        end
        next_apply++;
      end
      s = next;
    end

    // Final unload
    final_cfg = cfg_index;
    add_load(LOAD_FINAL, run.patterns, s, cur);
    shifts(s, length_run, cur.divider);
    begin
      int t_final = s + int'(length_run - 1) * int'(cur.divider);
      if (cur.mode == MODE_ES) hu_change(4'hf, t_final + 1, 1);
      run_end = t_final + DONE_LATENCY;
    end

    // Requests that meet no boundary
    while (next_apply < applies.size()) begin
      int ra = run_cycle(applies[next_apply].cycle);
      if (ra < run_end) begin
        void'(resolve_apply(next_apply, -1, pending_until));
        if (applies[next_apply].pending_from >= 0)
          applies[next_apply].pending_clear = abs_cycle(run_end);
      end
      next_apply++;
    end
  endfunction

  protected function void fill_cycles();
    bit [3:0] se = 4'hf;
    bit [3:0] hu = 4'hf;
    length = run_end + 32;
    gate_q = new[length];
    se_q = new[length];
    hu_q = new[length];
    scan_en_q = new[length];
    hold_update_q = new[length];
    for (int r = 0; r < length; r++) begin
      if (se_rise_at.exists(r)) se |= se_rise_at[r];
      if (se_fall_at.exists(r)) se &= ~se_fall_at[r];
      if (hu_rise_at.exists(r)) hu |= hu_rise_at[r];
      if (hu_fall_at.exists(r)) hu &= ~hu_fall_at[r];
      se_q[r]   = se;
      hu_q[r]   = hu;
      gate_q[r] = pulse_at.exists(r) ? pulse_at[r] : 4'h0;
    end
    for (int r = 0; r < length; r++) begin
      scan_en_q[r] = (r + se_pipe < length) ? se_q[r+se_pipe] : 4'hf;
      hold_update_q[r] = (r + hu_pipe < length) ? hu_q[r+hu_pipe] : 4'hf;
    end
    cut = run_end;
  endfunction

  // Pattern whose configuration is in force in run cycle r
  protected function int unsigned owner_cfg(int r);
    foreach (events[i]) begin
      if (r < events[i].next_load) return events[i].cfg;
    end
    return final_cfg;
  endfunction

  protected function void apply_abort();
    int x = -1;
    int target = -1;
    int q = max2(se_pipe, hu_pipe);
    int s_settle;
    int busy_end;
    pl_tb_pat_t pat;

    foreach (abort_cycles[i]) begin
      int ra = run_cycle(abort_cycles[i]);
      if (ra >= int'(RUN_CHECK_CYCLES) && ra + 2 < run_end && (x < 0 || ra + 2 < x)) x = ra + 2;
    end
    foreach (request_aborts[i]) begin
      int ra = request_aborts[i];
      if (ra + 2 < run_end && (x < 0 || ra + 2 < x)) x = ra + 2;
    end
    if (x < 0) return;
    aborted   = 1;
    abort_act = abs_cycle(x);

    foreach (events[i]) begin
      if (events[i].commit <= x && x < events[i].window_start + int'(events[i].window)) target = i;
    end

    if (target < 0) begin
      pat = cfgs[owner_cfg(x)];
      s_settle = max2(pat.se_settle, pat.hu_settle);
      end_settle = s_settle;
      abort_case = 1;
      cut = x + 1;
      busy_end = x + 1 + q + s_settle;
      for (int r = x + 1; r < length; r++) begin
        gate_q[r] = 4'h0;
        scan_en_q[r] = 4'hf;
        hold_update_q[r] = 4'hf;
      end
    end else begin
      int window_end = events[target].window_start + int'(events[target].window);
      int high_from = window_end;
      pat = cfgs[events[target].cfg];
      s_settle = max2(pat.se_settle, pat.hu_settle);
      end_settle = s_settle;
      abort_case = 2;
      cut = window_end;

      // Late in a window the abort reaches the cells only through the pipelines, so the end of
      // BUSY moves out with the deeper one.
      if (x + 1 + q > high_from) high_from = x + 1 + q;
      busy_end = high_from + s_settle;
      for (int r = window_end; r < length; r++) gate_q[r] = 4'h0;
      for (int r = max2(x + 1, window_end - se_pipe); r < length; r++) scan_en_q[r] = 4'hf;
      for (int r = max2(x + 1, window_end - hu_pipe); r < length; r++) hold_update_q[r] = 4'hf;
    end

    // Cells follow the early outputs through the pipelines
    for (int r = 0; r < length; r++) begin
      se_q[r] = (r >= se_pipe) ? scan_en_q[r-se_pipe] : 4'hf;
      if (hold_latch_en) hu_q[r] = (r >= hu_pipe) ? hold_update_q[r-hu_pipe] : 4'hf;
    end
    run_end = busy_end;

    // Requests after the end, and copies that never came
    foreach (applies[i]) begin
      int ra = run_cycle(applies[i].cycle);
      if (ra >= run_end) begin
        applies[i].error = ERR_NONE;
        applies[i].pending_from = -1;
        applies[i].copy_cycle = -1;
        applies[i].pending_clear = -1;
      end else if (applies[i].pending_from >= 0 && (applies[i].copy_cycle < 0 || run_cycle(
              applies[i].copy_cycle
          ) >= x)) begin
        applies[i].copy_cycle = -1;
        applies[i].pending_clear = abs_cycle(run_end);
      end
    end
  endfunction

  // Settle windows and hold-latch opacity of the predicted timeline
  protected function void check_timeline();
    int unsigned se_min = 7;
    int unsigned hu_min = 7;
    bit es_run = 0;
    foreach (cfgs[i]) begin
      if (cfgs[i].se_settle < se_min) se_min = cfgs[i].se_settle;
      if (cfgs[i].hu_settle < hu_min) hu_min = cfgs[i].hu_settle;
      if (cfgs[i].mode == MODE_ES) es_run = 1;
    end
    for (int r = 1; r < length; r++) begin
      bit [3:0] se_moved = se_q[r] ^ se_q[r-1];
      bit [3:0] hu_moved = hu_q[r] ^ hu_q[r-1];
      for (int dom = 0; dom < NUM_DOMAINS; dom++) begin
        if (se_moved[dom]) begin
          for (int i = r; i < r + int'(se_min) && i < length; i++)
          if (gate_q[i][dom])
            $fatal(
                1, "model: domain %0d pulses in run cycle %0d inside its SE settle window", dom, i
            );
        end
        if (hu_moved[dom]) begin
          for (int i = r; i < r + int'(hu_min) && i < length; i++)
          if (gate_q[i][dom])
            $fatal(
                1, "model: domain %0d pulses in run cycle %0d inside its HU settle window", dom, i
            );
        end
        if (es_run && gate_q[r][dom] && se_q[r][dom] && hu_q[r][dom])
          $fatal(
              1, "model: ES shift of domain %0d in run cycle %0d with the hold latch open", dom, r
          );
      end
    end
  endfunction

  //--------------------------------------------------------------------------------------------
  // Stimulus
  //--------------------------------------------------------------------------------------------

  // Sample cycles of the channel beats, in run cycles. A mask or seed beat is sampled in the first
  // clock of its shift cycle and a data beat in the second, which the channel features' D >= 2
  // keeps apart.
  protected function int prologue_beat_cycle(int b);
    return RUN_SEED_BEAT_CYCLE + b;
  endfunction

  protected function int load_beat_cycle(int p, int shift);
    return loads[p].start + shift * int'(loads[p].divider);
  endfunction

  protected function int data_beat_cycle(int strobe_cycle);
    return strobe_cycle + 1;
  endfunction

  // Absolute sample cycle of mask beat b of load p
  function longint mask_beat_cycle(int p, int b);
    return abs_cycle(load_beat_cycle(p, b));
  endfunction

  protected function bit [7:0] sample (int r, bit [1:0] kind);
    if (kind_at.exists(r))
      $fatal(
          1,
          "model: channel beats of kinds %0d and %0d both sampled in run cycle %0d",
          kind_at[r],
          kind,
          r
      );
    kind_at[r] = kind;
    return chan.value(abs_cycle(r));
  endfunction

  protected function void stimulus();
    bit [63:0] state;
    bit [7:0] beats[$];
    int unsigned j = 0;
    int length_run = run.chain_len;

    // Channel seeds of every load and per-pattern masks
    for (int p = 0; p < loads.size(); p++) load_seed.push_back('0);
    for (int n = 0; n < run.patterns; n++) ppm_mask.push_back('0);
    if (run.topup) begin
      for (int b = 0; b < SEED_BEATS; b++) begin
        if (prologue_beat_cycle(b) >= cut) break;
        load_seed[0][8*b+:8] = sample (prologue_beat_cycle(b), BEAT_SEED);
      end
    end
    foreach (loads[p]) begin
      if (loads[p].mask_beats) begin
        for (int b = 0; b < MASK_BEATS; b++) begin
          int r = load_beat_cycle(p, b);
          if (r >= cut) break;
          ppm_mask[loads[p].pattern][8*b+:8] = sample (r, BEAT_MASK);
        end
      end
      if (loads[p].seed_beats && p + 1 < loads.size()) begin
        for (int b = 0; b < SEED_BEATS; b++) begin
          int r = load_beat_cycle(p, int'(loads[p].seed_first) + b);
          if (r >= cut) break;
          load_seed[p+1][8*b+:8] = sample (r, BEAT_SEED);
        end
      end
    end

    // Generator and slices, one step per strobe
    state = run.seed ^ load_seed[0];
    foreach (loads[p]) begin
      for (int k = 0; k < length_run; k++) begin
        pl_tb_strobe_t strobe;
        bit [63:0] applied;
        int r = loads[p].start + k * int'(loads[p].divider);
        if (r >= cut) break;
        applied = (run.topup && k == 0 && p >= 1) ? state ^ load_seed[p] : state;
        strobe.cycle = abs_cycle(r);
        strobe.index = j;
        strobe.load = p;
        strobe.shift = k;
        strobe.kind = loads[p].kind;
        strobe.compact = loads[p].compact;
        strobe.close = loads[p].close && k == length_run - 1;
        strobe.interval = loads[p].interval;
        strobe.slice = pl_tb_slice(applied);
        strobe.so = '0;
        strobe.so_x = '0;
        strobe.mask = '0;
        strobe.y = '0;
        strobe.y_x = '0;
        strobe.misr = '0;
        strobe.misr_x = '0;
        strobes.push_back(strobe);
        strobe_at_q[r] = j;

        state = pl_tb_ring_step(applied) ^ ((j >= 2) ? pl_tb_inject(beats[j-2]) : 64'h0);
        beats.push_back(run.topup ? sample (data_beat_cycle(r), BEAT_DATA) : 8'h00);
        j++;
      end
    end
    if (!decomp_en) kind_at.delete();
  endfunction

  //--------------------------------------------------------------------------------------------
  // Chains
  //--------------------------------------------------------------------------------------------

  protected function void responses();
    bit [255:0] slice = '0;
    bit [  3:0] hu_prev = 4'hf;

    for (int c = 0; c < NUM_CHAINS; c++) begin
      chain_q[c]  = '0;
      chain_qx[c] = '1;
      chain_l[c]  = '0;
      chain_lx[c] = '1;
    end

    for (int r = 0; r < length; r++) begin
      bit [3:0] gate = gate_q[r];
      bit [3:0] hu = hold_latch_en ? hu_q[r] : 4'hf;
      bit [3:0] se = se_q[r];
      if (gate == 0 && hu == hu_prev) continue;
      hu_prev = hu;

      if (strobe_at_q.exists(r)) begin
        int j = strobe_at_q[r];
        slice = strobes[j].slice;
        for (int c = DEMO_CHAINS; c < NUM_CHAINS; c++) begin
          int last = chain_length(c) - 1;
          strobes[j].so[c]   = chain_q[c][last];
          strobes[j].so_x[c] = chain_qx[c][last];
        end
      end

      for (int c = DEMO_CHAINS; c < NUM_CHAINS; c++) begin
        int dom = c % NUM_DOMAINS;
        bit [255:0] keep = chain_keep(c);
        if (hu[dom]) begin
          chain_l[c]  = chain_q[c];
          chain_lx[c] = chain_qx[c];
        end
        if (gate[dom]) begin
          if (se[dom]) begin
            chain_q[c]  = ((chain_q[c] << 1) | 256'(slice[c])) & keep;
            chain_qx[c] = (chain_qx[c] << 1) & keep;
          end else begin
            chain_q[c]  = ((chain_l[c] << 1) ^ chain_l[c] ^ 256'(1)) & keep;
            chain_qx[c] = ((chain_lx[c] << 1) | chain_lx[c]) & keep;
          end
        end
        if (hu[dom]) begin
          chain_l[c]  = chain_q[c];
          chain_lx[c] = chain_qx[c];
        end
      end
    end

    if (demo_mode == DEMO_ORACLE) demo_oracle();
    else foreach (strobes[j]) strobes[j].so_x[DEMO_CHAINS-1:0] = '1;
  endfunction

  static function int chain_length(int c);
    return (c < DEMO_CHAINS) ? DEMO_CHAIN_LEN : NUM_CHAINS - (c % 8);
  endfunction

  static function bit [255:0] chain_keep(int c);
    return {256{1'b1}} >> (NUM_CHAINS - chain_length(c));
  endfunction

  // Demonstrator chains through the netlist oracle, once per run
  protected function void demo_oracle();
    string request = {work_dir, "/model_oracle_req.txt"};
    string response = {work_dir, "/model_oracle_resp.txt"};
    string command;
    string line;
    int fd;
    int status;
    int shift_cycles[$];
    bit [255:0] slice = '0;
    bit [3:0] hu_prev = 4'hf;
    int line_count = 0;

    if (netlist_path == "") $fatal(1, "model: no demonstrator netlist given (+NETLIST=)");
    fd = $fopen(request, "w");
    if (fd == 0) $fatal(1, "model: cannot write %s", request);
    $fdisplay(fd, "init x");
    for (int r = 0; r < length; r++) begin
      bit [3:0] gate = gate_q[r];
      bit [3:0] hu = hold_latch_en ? hu_q[r] : 4'hf;
      bit [3:0] capture = gate & ~se_q[r];
      bit [3:0] shift = gate & se_q[r];
      string si = "";
      if (strobe_at_q.exists(r)) slice = strobes[strobe_at_q[r]].slice;
      if (r != 0 && gate == 0 && hu == hu_prev) continue;
      hu_prev = hu;
      for (int c = 0; c < DEMO_CHAINS; c++) si = {si, slice[c] ? "1" : "0"};
      $fdisplay(fd, "c %h %h %h %s", hu, capture, shift, si);
      if (shift != 0) shift_cycles.push_back(r);
    end
    $fdisplay(fd, "end");
    $fclose(fd);

    command = $sformatf(
        "%s %s --netlist %s --in %s --out %s",
        python_path,
        oracle_path,
        netlist_path,
        request,
        response
    );
    status = $system(command);
    if (status != 0) $fatal(1, "model: oracle failed (status %0d): %s", status, command);

    fd = $fopen(response, "r");
    if (fd == 0) $fatal(1, "model: no oracle response %s", response);
    while ($fgets(
        line, fd
    ) != 0) begin
      int r;
      while (line.len() > 0 && (line[line.len()-1] == "\n" || line[line.len()-1] == 8'd13)) begin
        line = line.substr(0, line.len() - 2);
      end
      if (line == "done") break;
      if (line.len() != DEMO_CHAINS || line_count >= shift_cycles.size())
        $fatal(1, "model: bad oracle response line %0d: '%s'", line_count + 1, line);
      r = shift_cycles[line_count];
      line_count++;
      if (!strobe_at_q.exists(r)) continue;
      for (int c = 0; c < DEMO_CHAINS; c++) begin
        int j = strobe_at_q[r];
        case (line[c])
          "0": begin
            strobes[j].so[c]   = 0;
            strobes[j].so_x[c] = 0;
          end
          "1": begin
            strobes[j].so[c]   = 1;
            strobes[j].so_x[c] = 0;
          end
          "x", "X": begin
            strobes[j].so[c]   = 0;
            strobes[j].so_x[c] = 1;
          end
          default: $fatal(1, "model: bad oracle character in '%s'", line);
        endcase
      end
    end
    $fclose(fd);
    if (line_count != shift_cycles.size() || line != "done")
      $fatal(1, "model: oracle gave %0d of %0d scan-out lines", line_count, shift_cycles.size());
  endfunction

  //--------------------------------------------------------------------------------------------
  // Compactor, MISR and intervals
  //--------------------------------------------------------------------------------------------

  protected function bit [255:0] unload_mask(int unsigned n);
    pl_tb_pat_t pat = cfgs[pattern_cfg[n]];
    bit [255:0] mask = pat.static_mask;
    if (pat.ppm && mask_en) mask |= ppm_mask[n];
    return mask;
  endfunction

  protected function void compact();
    bit [63:0] misr = '0;
    bit [63:0] misr_x = '0;
    foreach (strobes[j]) begin
      pl_tb_load_t load = loads[strobes[j].load];
      bit [255:0] open;
      if (!strobes[j].compact) continue;
      strobes[j].mask = unload_mask(load.response);
      open = strobes[j].so_x & ~strobes[j].mask;
      if (open != 0) begin
        for (int c = 0; c < NUM_CHAINS; c++) begin
          if (!open[c]) continue;
          unmasked_x++;
          if (!allow_unmasked_x)
            $fatal(
                1,
                "model: unmasked X on chain %0d, strobe %0d (cycle %0d, load %0d, response %0d)",
                c,
                j,
                strobes[j].cycle,
                load.p,
                load.response
            );
          strobes[j].y_x |= COMPACT_COLS[c];
        end
      end
      strobes[j].y = pl_tb_compact(strobes[j].so & ~strobes[j].so_x, strobes[j].mask);
      misr = pl_tb_misr_step(misr, strobes[j].y);
      misr_x = pl_tb_misr_x_step(misr_x, strobes[j].y_x);
      strobes[j].misr = misr;
      strobes[j].misr_x = misr_x;

      if (run.scanout && decomp_en) begin
        int r = run_cycle(strobes[j].cycle);
        chan_out_at[r+3] = {1'b1, strobes[j].y[7:0]};
        chan_out_at[r+4] = {1'b1, strobes[j].y[15:8]};
      end

      if (strobes[j].close) begin
        pl_tb_sig_t sig;
        sig.cycle = strobes[j].cycle + longint'(SIG_LATENCY);
        sig.index = strobes[j].interval;
        sig.value = misr;
        sig.value_x = misr_x;
        sig.mismatch = run.compare && (misr != checkpoint[sig.index]);
        sigs.push_back(sig);
        misr   = '0;
        misr_x = '0;
      end
    end
    misr_end   = misr;
    misr_x_end = misr_x;
  endfunction

  protected function void finish();
    int unsigned fails = 0;
    int first_fail = -1;
    int unsigned finished = 0;

    busy_cycle = abs_cycle(RUN_CHECK_CYCLES);
    end_cycle  = abs_cycle(run_end);
    run_cycles = longint'(run_end);

    foreach (sigs[i]) begin
      if (sigs[i].mismatch) begin
        if (fails < 63) fails++;
        if (first_fail < 0) first_fail = sigs[i].index;
      end
    end
    if (sigs.size() > 0) begin
      sig_end = sigs[sigs.size()-1].value;
      sig_end_valid = 1;
      result_end[RES_INTERVAL_LSB+:5] = 5'(sigs[sigs.size()-1].index);
    end
    result_end[RES_FAIL_COUNT_LSB+:6] = 6'(fails);
    if (first_fail >= 0) begin
      result_end[RES_FIRST_FAIL_LSB+:5] = 5'(first_fail);
      result_end[RES_FIRST_FAIL_VALID]  = 1;
    end

    foreach (events[i]) begin
      if (!aborted || events[i].commit <= run_cycle(abort_act)) finished++;
    end
    pattern_end = finished;

    done_end = !aborted;
    pass_end = !aborted && fails == 0;
    fail_end = !aborted && fails != 0;
    status_end[STAT_DONE] = done_end;
    status_end[STAT_PASS] = pass_end;
    status_end[STAT_FAIL] = fail_end;
    status_end[STAT_ABORTED] = aborted;

    irq_status_end[IRQ_DONE] = done_end;
    irq_status_end[IRQ_ABORTED] = aborted;
    irq_status_end[IRQ_INTERVAL] = sigs.size() > 0;
  endfunction

endclass
