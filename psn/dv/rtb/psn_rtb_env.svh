// Testbench environment: drivers, monitor, model and the checked repair runs

class psn_rtb_env;

  virtual psn_rtb_probe_if probe;
  psn_rtb_apb apb;
  psn_rtb_fuse fuse;
  psn_rtb_monitor mon;
  psn_rtb_pins pins;
  psn_rtb_model model;

  int unsigned width;
  bit repair_en;
  bit variant_ring;
  int unsigned max_latency;
  longint unsigned reset_end;
  int unsigned fuse_timeout = FUSE_TIMEOUT_RESET;
  bit [IRQ_W-1:0] irq_enable = '0;

  // Bounds where the specification gives no cycle: the ENUM of a readback or soft repair,
  // and the end of a soft repair whose image fails or of a readback that overflows
  int unsigned enum_bound = 64;
  int unsigned failure_bound = 32;

  // Plans for the next run: more command bits in its own write, a command written while it
  // runs, a fuse word whose acknowledge stays high, and a reset of one node
  bit [2:0] command_extra = '0;
  bit [2:0] refuse_bits = '0;
  int stuck_word = -1;
  int unsigned stuck_cycles = 0;

  // Cycles from the command to the fall of a held acknowledge, at least 2 because the fuse
  // array has already acted on the cycle in which the command write returns
  int held_release = -1;
  psn_rtb_node_reset_t node_reset = '{-1, -1, 0, 1'b0};
  int unsigned node_reset_low = 1;

  // REPAIR_STATUS bit 2, set by a refused command until the next run starts
  bit refused = 1'b0;

  function new(virtual psn_rtb_probe_if probe, virtual psn_rtb_apb_if apb_if,
               virtual psn_rtb_fuse_if fuse_if, int unsigned width, bit repair_en,
               bit variant_ring, int unsigned max_latency);
    this.probe = probe;
    this.width = width;
    this.repair_en = repair_en;
    this.variant_ring = variant_ring;
    this.max_latency = max_latency;
    apb = new(apb_if, probe);
    fuse = new(fuse_if, probe);
    mon = new(probe, width);
    pins = new(probe);
    model = new(width, max_latency);
    probe.rst_n = 1'b0;
    probe.node_rst_n = '1;
    probe.repair_auto = 1'b0;
    probe.preset = '0;
    probe.preset_cells = '0;
    probe.results = '0;
  endfunction

  task automatic start();
    fork
      fuse.run();
      mon.run();
    join_none
  endtask

  task automatic step(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge probe.clk);
      #(DRIVE_DELAY);
    end
  endtask

  task automatic wait_until(longint unsigned cycle);
    while (probe.cycle < cycle) step();
  endtask

  // Ring shape: 0 four scan nodes and one repair node, 1 a scan node after them, 2 a
  // repair node after them (the reference shape)
  function void set_ring(int unsigned shape);
    bit [7:0] types[$];
    int unsigned n_ch[$];
    probe.variant = 2'(shape);
    if (!variant_ring) begin
      types = '{1, 1, 1, 1, 2, 2};
      n_ch = '{8, 8, 1, 16, 0, 0};
    end else begin
      types = '{1, 1, 1, 1, 2};
      n_ch = '{1, 1, 1, 1, 0};
      if (shape == 1) begin
        types.push_back(1);
        n_ch.push_back(1);
      end else if (shape == 2) begin
        types.push_back(2);
        n_ch.push_back(0);
      end
    end
    model.set_ring(types, n_ch);
    for (int r = 0; r < 2; r++) probe.chain_length[r] = 0;
    for (int c = 0; c < model.chains; c++) begin
      int port = model.repair_port(model.node_of_chain[c]);
      if (port >= 0 && port < 2) probe.chain_length[port] = model.chain_bits[c];
    end
  endfunction

  function bit [MAX_CELLS-1:0] length_mask(int unsigned port);
    bit [MAX_CELLS-1:0] mask = '0;
    for (int i = 0; i < probe.chain_length[port]; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Random chain contents, set through the chain models' preset
  task automatic preset_chains();
    for (int r = 0; r < 2; r++) begin
      bit [MAX_CELLS-1:0] value;
      for (int i = 0; i < MAX_CELLS; i += 32) value[i+:32] = $urandom;
      value &= length_mask(r);
      probe.preset_cells[r] = value;
      model.cells[r] = value;
    end
    probe.preset = 2'b11;
    step();
    probe.preset = 2'b00;
  endtask

  // Random analysis results, a zero register with the given chance in percent
  function void set_results(int unsigned zero_percent);
    for (int r = 0; r < 2; r++) model.results[r] = '0;
    for (int c = 0; c < model.chains; c++) begin
      int port = model.repair_port(model.node_of_chain[c]);
      if (port < 0 || port > 1) continue;
      for (int m = 0; m < model.memories[c]; m++) begin
        bit [31:0] value = $urandom;
        if (model.reg_bits[c][m] < 32) value &= (32'd1 << model.reg_bits[c][m]) - 1;
        if ($urandom_range(99, 0) < zero_percent) value = 0;
        else if (value == 0) value = 1;
        for (int b = 0; b < model.reg_bits[c][m]; b++)
          model.results[port][model.first_cell[c][m]+b] = value[b];
      end
    end
    for (int r = 0; r < 2; r++) probe.results[r] = model.results[r];
  endfunction

  // Chip reset: every part, and the memories' repair latches
  task automatic chip_reset(bit repair_auto, int unsigned cycles = 4);
    probe.repair_auto = repair_auto;
    probe.rst_n = 1'b0;
    step(cycles);
    probe.rst_n = 1'b1;
    reset_end = probe.cycle;
    for (int r = 0; r < 2; r++) model.latches[r] = '0;
    foreach (model.buffer[i]) model.buffer[i] = '0;
    model.rb_count = 0;
    model.rb_crc = '0;
    model.records_applied = 0;
    fuse_timeout = FUSE_TIMEOUT_RESET;
    irq_enable = '0;
    refused = 1'b0;
  endtask

  // The first accesses after a reset, from the first cycle in which the host runs or one later
  task automatic after_reset(bit first_cycle = 1'b1);
    longint unsigned access_cycle;
    bit [31:0] rdata;
    bit slverr;
    apb.transfer(1'b1, HREG_IRQ_ENABLE, 32'hC, rdata, slverr, access_cycle,
                 reset_end + (first_cycle ? 2 : 3));
    psn_rtb_report::check(!slverr, "IRQ_ENABLE write in the first cycle after reset refused");
    irq_enable = 4'hC;
    apb.expect_read(HREG_REPAIR_STATUS, 32'd0, '1, "REPAIR_STATUS after reset");
    apb.expect_read(HREG_ID, {HOST_ID_MAGIC, 8'(max_latency), 7'd0, repair_en, 8'(width)}, '1,
                    "host ID");
  endtask

  task automatic wait_flush();
    bit [31:0] status;
    int unsigned polls = 0;
    do begin
      apb.read(HREG_STATUS, status);
      polls++;
    end while (status[HSTAT_FLUSHING] && polls < 200);
    psn_rtb_report::check(!status[HSTAT_FLUSHING], "host still flushing after 200 polls");
  endtask

  task automatic clear_irq();
    longint unsigned access_cycle;
    apb.write(HREG_IRQ_STATUS, 32'hF, access_cycle);
  endtask

  task automatic set_irq_enable(bit [IRQ_W-1:0] value);
    longint unsigned access_cycle;
    apb.write(HREG_IRQ_ENABLE, 32'(value), access_cycle);
    irq_enable = value;
  endtask

  task automatic set_fuse_timeout(int unsigned cycles);
    longint unsigned access_cycle;
    apb.write(HREG_FUSE_TIMEOUT, cycles, access_cycle);
    fuse_timeout = cycles;
  endtask

  // Comparisons

  function void compare_words(string what, psn_rtb_word_t seen[$], psn_rtb_word_t expected[$],
                              bit prefix_only = 1'b0);
    int unsigned shown = 0;
    if (prefix_only)
      psn_rtb_report::check(seen.size() <= expected.size(), $sformatf(
                            "%s: %0d words seen, at most %0d expected", what, seen.size(),
                            expected.size()));
    else
      psn_rtb_report::check(seen.size() == expected.size(), $sformatf(
                            "%s: %0d words seen, %0d expected", what, seen.size(),
                            expected.size()));
    for (int i = 0; i < seen.size() && i < expected.size(); i++) begin
      bit same = seen[i].cycle == expected[i].cycle && seen[i].sof == expected[i].sof &&
          seen[i].data == expected[i].data;
      psn_rtb_report::checks++;
      if (!same && shown < 6) begin
        shown++;
        psn_rtb_report::error($sformatf(
                              "%s word %0d: expected cycle %0d sof %0d data 0x%08h, seen cycle %0d sof %0d data 0x%08h",
                              what, i, expected[i].cycle, expected[i].sof, expected[i].data,
                              seen[i].cycle, seen[i].sof, seen[i].data));
      end else if (!same) psn_rtb_report::errors++;
    end
  endfunction

  function void compare_shifts(string what, psn_rtb_shift_t seen[$],
                               psn_rtb_shift_t expected[$], longint unsigned until_cycle = 0);
    psn_rtb_shift_t kept[$];
    psn_rtb_shift_t wanted[$];
    int unsigned shown = 0;
    foreach (seen[i]) if (until_cycle == 0 || seen[i].cycle < until_cycle) kept.push_back(seen[i]);
    foreach (expected[i]) if (until_cycle == 0 || expected[i].cycle < until_cycle) wanted.push_back(expected[i]);
    psn_rtb_report::check(kept.size() == wanted.size(), $sformatf(
                          "%s: %0d shift cycles seen, %0d expected", what, kept.size(),
                          wanted.size()));
    for (int i = 0; i < kept.size() && i < wanted.size(); i++) begin
      bit same = kept[i].cycle == wanted[i].cycle && kept[i].si == wanted[i].si;
      psn_rtb_report::checks++;
      if (!same) begin
        psn_rtb_report::errors++;
        if (shown++ < 4)
          $display("ERROR [cycle %0d] %s shift %0d: expected cycle %0d si %0d, seen cycle %0d si %0d",
                   probe.cycle, what, i, wanted[i].cycle, wanted[i].si, kept[i].cycle,
                   kept[i].si);
      end
    end
  endfunction

  function void compare_cycles(string what, longint unsigned seen[$],
                               longint unsigned expected[$], longint unsigned until_cycle = 0);
    longint unsigned kept[$];
    longint unsigned wanted[$];
    string seen_text = "";
    string wanted_text = "";
    bit same;
    foreach (seen[i]) if (until_cycle == 0 || seen[i] < until_cycle) kept.push_back(seen[i]);
    foreach (expected[i]) if (until_cycle == 0 || expected[i] < until_cycle) wanted.push_back(expected[i]);
    same = kept.size() == wanted.size();
    for (int i = 0; same && i < kept.size(); i++) same = kept[i] == wanted[i];
    foreach (kept[i]) seen_text = {seen_text, $sformatf(" %0d", kept[i])};
    foreach (wanted[i]) wanted_text = {wanted_text, $sformatf(" %0d", wanted[i])};
    psn_rtb_report::check(same, $sformatf("%s: expected cycles [%s ], seen [%s ]", what,
                                          wanted_text, seen_text));
  endfunction

  function void compare_events(psn_rtb_prediction run, longint unsigned until_cycle = 0);
    for (int r = 0; r < 2; r++) begin
      compare_shifts($sformatf("repair node %0d", 4 + r), mon.shifts[r], run.shifts[r], until_cycle);
      compare_cycles($sformatf("repair node %0d update pulses", 4 + r), mon.updates[r],
                     run.updates[r], until_cycle);
      compare_cycles($sformatf("repair node %0d capture pulses", 4 + r), mon.captures[r],
                     run.captures[r], until_cycle);
    end
  endfunction

  function void check_chains(string when, bit cells_too = 1'b1);
    for (int r = 0; r < 2; r++) begin
      bit [MAX_CELLS-1:0] mask = length_mask(r);
      if (probe.chain_length[r] == 0) continue;
      psn_rtb_report::check((probe.latches[r] & mask) == (model.latches[r] & mask), $sformatf(
                            "%s: repair latches of node %0d expected 0x%0h, seen 0x%0h", when,
                            4 + r, model.latches[r] & mask, probe.latches[r] & mask));
      if (cells_too)
        psn_rtb_report::check((probe.cells[r] & mask) == (model.cells[r] & mask), $sformatf(
                              "%s: chain of node %0d expected 0x%0h, seen 0x%0h", when, 4 + r,
                              model.cells[r] & mask, probe.cells[r] & mask));
    end
  endfunction

  function void compare_fuse_reads(psn_rtb_prediction run);
    psn_rtb_report::check_value(fuse.reads.size(), run.fuse_reads.size(), "fuse words read");
    for (int k = 0; k < fuse.reads.size() && k < run.fuse_reads.size(); k++) begin
      psn_rtb_fuse_read_t seen = fuse.reads[k];
      psn_rtb_fuse_read_t wanted = run.fuse_reads[k];
      bit same = seen.addr == wanted.addr && seen.request == wanted.request &&
          seen.answered == wanted.answered;
      if (wanted.answered) same &= seen.ack == wanted.ack;
      if (wanted.answered && k != stuck_word) same &= seen.ack_low == wanted.ack_low;
      psn_rtb_report::check(same, $sformatf(
                            "fuse read %0d: expected address %0d request %0d acknowledge %0d to %0d, seen address %0d request %0d acknowledge %0d to %0d",
                            k, wanted.addr, wanted.request, wanted.ack, wanted.ack_low, seen.addr,
                            seen.request, seen.ack, seen.ack_low));
    end
  endfunction

  task automatic expect_status(int unsigned state, int unsigned code, int records = -1,
                               bit refused_bit = 1'b0);
    bit [31:0] mask = records < 0 ? 32'h0000_FF07 : 32'hFFFF_FF07;
    apb.expect_read(HREG_REPAIR_STATUS, {16'(records), 8'(code), 5'd0, refused_bit, 2'(state)},
                    mask, "REPAIR_STATUS");
  endtask

  task automatic check_buffer(int unsigned words, string what);
    for (int i = 0; i < words; i++)
      apb.expect_read(HREG_RB_WINDOW + 12'(4 * i), model.buffer[i], '1,
                      $sformatf("%s, buffer word %0d", what, i));
  endtask

  static function bit [31:0] command_bit(psn_rtb_run_e kind);
    return 32'd1 << (kind == RUN_FUSE ? RCMD_FUSE_BIT : kind == RUN_READBACK ?
                     RCMD_READBACK_BIT : RCMD_SOFT_BIT);
  endfunction

  // The planned command while a run is active, its access exactly in cycle at
  task automatic refuse(longint unsigned at);
    bit [31:0] rdata;
    bit slverr;
    longint unsigned access_cycle;
    apb.transfer(1'b1, HREG_REPAIR_CMD, 32'(refuse_bits), rdata, slverr, access_cycle, at);
    psn_rtb_report::check(!slverr, "REPAIR_CMD written during a run answered with PSLVERR");
    psn_rtb_report::info($sformatf("command 0x%0h written in cycle %0d during the run",
                                   refuse_bits, access_cycle));
    refused = 1'b1;
  endtask

  // Cycle of the planned node reset inside the chain's LOAD, from a dry run of the model
  function void plan_node_reset(psn_rtb_run_e kind, longint unsigned enum_cycle,
                                psn_rtb_record_t records[$]);
    psn_rtb_prediction dry = new();
    psn_rtb_node_reset_t none = '{-1, -1, 0, 1'b0};
    bit [MAX_CELLS-1:0] cells[2] = model.cells;
    bit [MAX_CELLS-1:0] latches[2] = model.latches;
    bit [31:0] buffer[BUFFER_WORDS] = model.buffer;
    int unsigned rb_count = model.rb_count;
    bit [31:0] rb_crc = model.rb_crc;
    int unsigned records_applied = model.records_applied;
    int unsigned node = node_reset.node;
    int port = model.repair_port(model.node_of_chain[node_reset.chain]);
    longint unsigned candidates[$];
    longint unsigned first;
    longint unsigned last;

    if (kind == RUN_READBACK) model.predict_readback(dry, enum_cycle, none);
    else model.predict_repair(dry, enum_cycle, records, none);
    model.cells = cells;
    model.latches = latches;
    model.buffer = buffer;
    model.rb_count = rb_count;
    model.rb_crc = rb_crc;
    model.records_applied = records_applied;
    if (dry.shifts[port].size() < 2) begin
      psn_rtb_report::setup_error("no LOAD to reset a node in");
      return;
    end
    first = dry.shifts[port][0].cycle;
    last = dry.shifts[port][$].cycle;

    // Lost words: any cycle of the load. Otherwise a cycle in which no word is near the reset
    // node or the stage after it, so that the ring loses nothing.
    for (longint unsigned cycle = first; cycle <= last; cycle++) begin
      bit quiet = 1'b1;
      if (!node_reset.words_lost)
        foreach (dry.words[i]) begin
          longint unsigned at_node = dry.words[i].cycle + 2 * node;
          if (at_node + 2 >= cycle && at_node <= cycle + node_reset_low + 4) quiet = 1'b0;
        end
      if (quiet) candidates.push_back(cycle);
    end
    if (candidates.size() == 0) begin
      psn_rtb_report::setup_error("no quiet cycle in the LOAD for a node reset");
      return;
    end
    node_reset.cycle = candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // One run of the repair controller, from its command (or its automatic start) to its end,
  // with every check that the run allows
  task automatic repair(psn_rtb_run_e kind, bit [31:0] image[$], bit auto_start = 1'b0,
                        int timeout_word = -1, output psn_rtb_prediction run);
    psn_rtb_record_t records[$];
    longint unsigned start;
    bit refuse_late = 1'b0;
    bit fail_before = probe.repair_fail;
    bit refused_run;
    bit [31:0] soft_image[$];

    run = new();

    // Start
    if (auto_start) begin
      start = reset_end + max_latency + 1;
    end else begin
      clear_irq();
      step(2);
      mon.clear();
      if (kind == RUN_FUSE) fuse.load(image);
      fuse.reads.delete();
      fuse.timeout_word = timeout_word;
      fuse.stuck_word = stuck_word;
      fuse.stuck_cycles = stuck_cycles != 0 ? stuck_cycles : fuse_timeout + 8;
      apb.write(HREG_REPAIR_CMD, command_bit(kind) | 32'(command_extra), start);
      if (held_release >= 0) fuse.release_at = start + held_release;
    end
    refused = command_extra != 0;

    // Course up to the ENUM
    if (kind == RUN_FUSE) begin
      model.predict_fuse(run, start, image, timeout_word, stuck_word, fuse_timeout,
                         fuse.ack_latency, fuse.low_delay, held_release >= 0 ?
                         start + held_release : 0, records);
    end else if (kind == RUN_SOFT) begin
      model.buffer_image(soft_image);
      run.error_code = model.check_image(soft_image, records);
      run.sends = run.error_code == RERR_NONE;
      if (!run.sends) model.records_applied = 0;
    end else begin
      run.sends = 1'b1;
    end

    // A command while the run is active, in the start cycle of an automatic run
    if (refused && irq_enable[IRQ_REPAIR_ERR])
      psn_rtb_report::setup_error("a refused command needs REPAIR_ERR disabled");
    if (refuse_bits != 0) begin
      if (!run.sends || irq_enable[IRQ_REPAIR_ERR])
        psn_rtb_report::setup_error("a refused command needs a run that sends, without REPAIR_ERR enabled");
      if (auto_start) refuse(start);
      else if ($urandom_range(1, 0)) refuse(start + 2 + $urandom_range(3, 0));
      else refuse_late = 1'b1;
    end
    refused_run = refused || refuse_late;

    if (run.sends) begin
      psn_rtb_node_reset_t node_reset_now;

      // ENUM
      if (kind != RUN_FUSE) begin
        longint unsigned limit = start + enum_bound + (kind == RUN_SOFT ? 2 * BUFFER_WORDS : 0);
        while (mon.ring.size() == 0 && probe.cycle < limit) step();
        psn_rtb_report::check(mon.ring.size() > 0, $sformatf("no ENUM on the ring by cycle %0d",
                                                             limit));
        if (mon.ring.size() == 0) begin
          clear_plans();
          return;
        end
        run.enum_cycle = mon.ring[0].cycle;
        psn_rtb_report::info($sformatf("ENUM admitted %0d cycles after the command",
                                       run.enum_cycle - start));
      end

      // The rest of the run, with the planned node reset
      if (node_reset.node >= 0) plan_node_reset(kind, run.enum_cycle, records);
      node_reset_now = node_reset;
      if (kind == RUN_READBACK) model.predict_readback(run, run.enum_cycle, node_reset_now);
      else model.predict_repair(run, run.enum_cycle, records, node_reset_now);
      if (node_reset_now.node >= 0) begin
        int unsigned node = node_reset_now.node;
        int unsigned low = node_reset_low;
        psn_rtb_report::info($sformatf("reset of node %0d alone in cycles %0d to %0d, in the LOAD of chain %0d",
                                       node, node_reset_now.cycle,
                                       node_reset_now.cycle + low - 1, node_reset_now.chain));
        fork
          begin
            wait_until(node_reset_now.cycle);
            probe.node_rst_n[node] = 1'b0;
            step(low);
            probe.node_rst_n[node] = 1'b1;
          end
        join_none
      end

      if (refuse_late) begin
        longint unsigned first = probe.cycle + 2 > run.enum_cycle ? probe.cycle + 2 : run.enum_cycle;
        longint unsigned last = run.end_known ? run.end_cycle - 8 : run.last_word_cycle;
        refuse(first >= last ? first : first + $urandom_range(last - first, 0));
      end
    end

    finish(kind, run, start, fail_before, refused_run);

    // Buffer
    if (kind == RUN_FUSE) begin
      int unsigned words = 0;
      foreach (run.fuse_reads[k]) if (run.fuse_reads[k].answered) words++;
      model.fuse_read_into_buffer(image, words);
      check_buffer(words, "fuse run");
    end else if (kind == RUN_READBACK) begin
      apb.expect_read(HREG_RB_COUNT, model.rb_count, '1, "RB_COUNT");
      apb.expect_read(HREG_RB_CRC, model.rb_crc, '1, "RB_CRC");
      check_buffer(2 * model.rb_count + 3, "readback");
    end
    clear_plans();
  endtask

  function void clear_plans();
    command_extra = '0;
    refuse_bits = '0;
    stuck_word = -1;
    stuck_cycles = 0;
    held_release = -1;
    fuse.stuck_word = -1;
    node_reset.node = -1;
  endfunction

  // End of a run: REPAIR_STATUS around its end, the interrupt, o_repair_fail, and everything
  // the run sent and did
  task automatic finish(psn_rtb_run_e kind, psn_rtb_prediction run, longint unsigned start,
                        bit fail_before, bit refused_run);
    bit good = run.error_code == RERR_NONE;
    bit [IRQ_W-1:0] irq_cause = good ? 4'h4 : 4'h8;
    longint unsigned end_cycle;

    // Either REPAIR_STATUS or the interrupt cause on its edge
    if (run.end_known && (!good && refused_run || $urandom_range(1, 0))) begin
      bit [31:0] status;
      longint unsigned at = run.end_cycle - longint'($urandom_range(1, 0));
      if (probe.cycle + 2 >= at)
        psn_rtb_report::setup_error($sformatf("REPAIR_STATUS read in cycle %0d is too late", at));
      else begin
        apb.read(HREG_REPAIR_STATUS, status, at);
        if (at < run.end_cycle)
          psn_rtb_report::check_value(status[1:0], REPAIR_RUNNING, $sformatf(
                                      "REPAIR_STATUS state in cycle %0d, the run ending in %0d",
                                      at, run.end_cycle));
        else
          psn_rtb_report::check_value({status[15:8], status[1:0]}, {8'(run.error_code),
                                      good ? REPAIR_DONE : REPAIR_FAILED}, $sformatf(
                                      "REPAIR_STATUS code and state in cycle %0d, the end of the run",
                                      at));
      end
    end else if (run.end_known) begin
      bit [31:0] status;
      longint unsigned at = run.end_cycle + longint'($urandom_range(1, 0));
      if (probe.cycle + 2 >= at)
        psn_rtb_report::setup_error($sformatf("IRQ_STATUS read in cycle %0d is too late", at));
      else begin
        apb.read(HREG_IRQ_STATUS, status, at);
        psn_rtb_report::check_value(status[IRQ_W-1:0] & irq_cause, at > run.end_cycle ? irq_cause : 0,
                                    $sformatf("IRQ_STATUS in cycle %0d, the run ending in %0d", at,
                                              run.end_cycle));
      end
    end
    if (run.end_known) begin
      wait_until(run.end_cycle + model.latency + 40);
      end_cycle = run.end_cycle;

      // A lost return makes the host flush from the cycle after the failure, and the flush
      // lasts at least MAX_RING_LATENCY cycles
      if (run.error_code == RERR_RETURN_LOST)
        apb.expect_read(HREG_STATUS, 32'd1 << HSTAT_FLUSHING, 32'd1 << HSTAT_FLUSHING |
                        32'd1 << HSTAT_REPAIR, "host STATUS after the lost return",
                        end_cycle + 1 + $urandom_range(max_latency - 8, model.latency + 41));
    end else begin
      longint unsigned limit = kind == RUN_READBACK ? run.last_return_cycle + 600 :
          start + failure_bound + 2 * BUFFER_WORDS;
      if (!irq_enable[IRQ_REPAIR_DONE] || !irq_enable[IRQ_REPAIR_ERR])
        psn_rtb_report::setup_error("a run without a specified end needs both repair interrupts");
      while (mon.irq_rise.size() == 0 && probe.cycle < limit) step();
      step(model.latency + 40);
      psn_rtb_report::check(mon.irq_rise.size() > 0, $sformatf("o_irq did not rise by cycle %0d",
                                                               limit));
      end_cycle = mon.irq_rise.size() > 0 ? mon.irq_rise[0] - 1 : limit;
      psn_rtb_report::info($sformatf("run ended in cycle %0d, %0d cycles after the start",
                                     end_cycle, end_cycle - start));
    end

    // Interrupt and o_repair_fail
    if ((irq_cause & irq_enable) != 0) compare_cycles("o_irq rise", mon.irq_rise, '{end_cycle + 1});
    else psn_rtb_report::check_value(mon.irq_rise.size(), 0, "o_irq rises");
    if (good && fail_before) begin
      compare_cycles("o_repair_fail fall", mon.fail_fall, '{end_cycle});
      psn_rtb_report::check_value(mon.fail_rise.size(), 0, "o_repair_fail rises");
    end else if (!good && !fail_before) begin
      compare_cycles("o_repair_fail rise", mon.fail_rise, '{end_cycle});
      psn_rtb_report::check_value(mon.fail_fall.size(), 0, "o_repair_fail falls");
    end else begin
      psn_rtb_report::check(mon.fail_rise.size() == 0 && mon.fail_fall.size() == 0,
                            "o_repair_fail changed");
    end

    // What the run sent and did
    if (kind == RUN_FUSE) compare_fuse_reads(run);
    else psn_rtb_report::check_value(fuse.reads.size(), 0, "fuse reads outside a fuse run");
    compare_words("ring", mon.ring, run.words);
    compare_events(run);

    // Registers and outputs
    expect_status(good ? REPAIR_DONE : REPAIR_FAILED, run.error_code, model.records_applied,
                  refused_run);
    apb.expect_read(HREG_IRQ_STATUS, 32'(irq_cause | (refused_run ? 4'h8 : 4'h0)), 32'hC,
                    "IRQ_STATUS after the run");
    psn_rtb_report::check_value(probe.repair_fail, !good, "o_repair_fail after the run");
    psn_rtb_report::check_value(probe.irq, ((irq_cause | (refused_run ? 4'h8 : 4'h0)) &
                                            irq_enable) != 0, "o_irq after the run");
    check_chains("after the run");
    if (run.sends && run.error_code != RERR_RETURN_LOST)
      apb.expect_read(HREG_ENUM, {15'd0, 1'b1, 8'(model.latency), 2'd0, 6'(model.node_count)},
                      32'h0001_FF3F, "host ENUM");
  endtask

  // A random image of the map, every record in range and in order
  function void random_image(output bit [31:0] image[$], output psn_rtb_record_t records[$],
                             input int unsigned percent = 50);
    records.delete();
    for (int c = 0; c < model.chains; c++) begin
      for (int m = 0; m < model.memories[c]; m++) begin
        psn_rtb_record_t record;
        if ($urandom_range(99, 0) >= percent) continue;
        record.chain = c;
        record.memory = m;
        record.value = $urandom;
        if (model.reg_bits[c][m] < 32) record.value &= (32'd1 << model.reg_bits[c][m]) - 1;
        records.push_back(record);
      end
    end
    if (records.size() > MAX_RECORDS) records = records[0:MAX_RECORDS-1];
    psn_rtb_model::build_image(records, image);
  endfunction

  // Frames through the APB TX and RX FIFOs; every word returns to the RX FIFO
  task automatic apb_frames(psn_rtb_word_t words[$], output psn_rtb_word_t returned[$]);
    longint unsigned access_cycle;
    returned.delete();
    for (int first = 0; first < words.size(); first += 24) begin
      int unsigned batch = words.size() - first < 24 ? words.size() - first : 24;
      bit [31:0] level;
      int unsigned polls = 0;
      for (int i = first; i < first + batch; i++)
        apb.write(words[i].sof ? HREG_TX_DATA_SOF : HREG_TX_DATA, words[i].data, access_cycle);
      do begin
        apb.read(HREG_FIFO_STATUS, level);
        polls++;
      end while (level[7:0] < batch && polls < 100);
      psn_rtb_report::check_value(level[7:0], batch, "RX FIFO level");
      for (int i = 0; i < batch && i < int'(level[7:0]); i++) begin
        psn_rtb_word_t word;
        bit [31:0] head;
        bit [31:0] data;
        apb.read(HREG_FIFO_STATUS, head);
        apb.read(HREG_RX_DATA, data);
        word.cycle = 0;
        word.sof = head[8];
        word.data = width == 32 ? data : {16'd0, data[15:0]};
        returned.push_back(word);
      end
    end
  endtask

  function void add_frame(ref psn_rtb_word_t words[$], input bit [31:0] head,
                          input bit [31:0] payload);
    longint unsigned cycle = 0;
    model.frame32(words, cycle, head, payload);
  endfunction

endclass
