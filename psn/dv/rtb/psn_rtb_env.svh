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

  // Plans for the next run: more command bits in its own write, a command written while it
  // runs, a fuse word whose acknowledge stays high, and a reset of one node
  bit [2:0] command_extra = '0;
  bit [2:0] refuse_bits = '0;
  bit refuse_last = 1'b0;
  int stuck_word = -1;
  int unsigned stuck_cycles = 0;

  // Cycles from the command's access to the fall of a held acknowledge
  int held_release = -1;

  // Fuse words answered at the edges of FUSE_TIMEOUT: an acknowledge that rises after
  // rise_latency cycles, one that falls fall_delay cycles after it rose, and one that rises a
  // cycle too late, after the request has timed out
  int rise_word = -1;
  int unsigned rise_latency = 0;
  int fall_word = -1;
  int unsigned fall_delay = 0;
  int late_word = -1;

  // Node reset of the next run. Without a chain it comes around frame node_reset_frame of the
  // identity step (0 the ENUM, then the READs), on its words or in a quiet cycle after them.
  psn_rtb_node_reset_t node_reset = '{-1, -1, 0, 1'b0, 1};
  int unsigned node_reset_frame = 0;

  // The automatic start comes while the next run is active, and the fuse array answers no
  // faster than min_ack_latency cycles
  bit auto_refused = 1'b0;
  int unsigned min_ack_latency = 0;

  // Access cycles of the refused commands of the current run
  longint unsigned refusals[$];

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
    model.clear_buffer();
    model.rb_count = 0;
    model.rb_crc = '0;
    model.records_applied = 0;
    fuse_timeout = FUSE_TIMEOUT_RESET;
    irq_enable = '0;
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
      bit same = seen.addr == wanted.addr && seen.request == wanted.request;
      if (k != late_word) same &= seen.answered == wanted.answered;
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

  // The planned command while a run is active, its access exactly in cycle at. Bit 2 of
  // REPAIR_STATUS shows the refusal from at + 2.
  task automatic refuse(longint unsigned at, psn_rtb_prediction run);
    bit [31:0] rdata;
    bit slverr;
    longint unsigned access_cycle;
    apb.transfer(1'b1, HREG_REPAIR_CMD, 32'(refuse_bits), rdata, slverr, access_cycle, at);
    psn_rtb_report::check(!slverr, "REPAIR_CMD written during a run answered with PSLVERR");
    psn_rtb_report::info($sformatf("command 0x%0h written in cycle %0d during the run",
                                   refuse_bits, access_cycle));
    refusals.push_back(access_cycle);
    if (run.end_cycle >= access_cycle + 5)
      expect_status_at(access_cycle + 2, REPAIR_RUNNING, 1'b1, "after the refused command");
  endtask

  // State and bit 2 of REPAIR_STATUS in one cycle
  task automatic expect_status_at(longint unsigned at, int unsigned state, bit refused_bit,
                                  string what);
    apb.expect_read(HREG_REPAIR_STATUS, {29'd0, refused_bit, 2'(state)}, 32'h7, $sformatf(
                    "REPAIR_STATUS in cycle %0d, %s", at, what), at);
  endtask

  // The whole run from its start as the model sees it
  function void predict(psn_rtb_run_e kind, psn_rtb_prediction run, longint unsigned start,
                        bit [31:0] image[$], int timeout_word, psn_rtb_node_reset_t plan,
                        output psn_rtb_record_t records[$]);
    records.delete();
    if (kind == RUN_FUSE) begin
      model.predict_fuse(run, start, image, timeout_word >= 0 ? timeout_word : late_word,
                         stuck_word, fuse_timeout, fuse.ack_latency, fuse.low_delay,
                         held_release >= 0 ? start + held_release : 0, records);
      if (run.sends) model.predict_repair(run, run.enum_cycle, records, plan);
    end else if (kind == RUN_READBACK) begin
      model.predict_readback(run, start + 4, plan);
    end else begin
      model.predict_soft(run, start, plan);
    end
  endfunction

  // Cycle and length of the planned node reset, from a dry run of the model
  function void plan_node_reset(psn_rtb_run_e kind, longint unsigned start, bit [31:0] image[$],
                                int timeout_word);
    psn_rtb_prediction dry = new();
    psn_rtb_node_reset_t none = '{-1, -1, 0, 1'b0, 1};
    psn_rtb_record_t records[$];
    bit [MAX_CELLS-1:0] cells[2] = model.cells;
    bit [MAX_CELLS-1:0] latches[2] = model.latches;
    bit [31:0] buffer[BUFFER_WORDS] = model.buffer;
    bit written[BUFFER_WORDS] = model.written;
    int unsigned rb_count = model.rb_count;
    bit [31:0] rb_crc = model.rb_crc;
    int unsigned records_applied = model.records_applied;
    int unsigned node = node_reset.node;
    int unsigned frame_words = 64 / width;
    longint unsigned candidates[$];
    longint unsigned first;
    longint unsigned last;

    predict(kind, dry, start, image, timeout_word, none, records);
    model.cells = cells;
    model.latches = latches;
    model.buffer = buffer;
    model.written = written;
    model.rb_count = rb_count;
    model.rb_crc = rb_crc;
    model.records_applied = records_applied;

    if (node_reset.chain >= 0) begin
      int port = model.repair_port(model.node_of_chain[node_reset.chain]);
      if (dry.shifts[port].size() < 2) begin
        psn_rtb_report::setup_error("no LOAD to reset a node in");
        return;
      end
      first = dry.shifts[port][0].cycle;
      last = dry.shifts[port][$].cycle;
    end else begin
      int unsigned index = node_reset_frame * frame_words;
      if (dry.words.size() < index + 2 * frame_words) begin
        psn_rtb_report::setup_error("no identity frame to reset a node around");
        return;
      end
      first = dry.words[index].cycle + 2 * node;
      last = dry.words[index+frame_words-1].cycle + 2 * node;

      // Every word of the frame lost at the node or the stage after it
      if (node_reset.words_lost) begin
        node_reset.cycle = first - 1 - $urandom_range(2, 0);
        node_reset.low = last + 1 - node_reset.cycle + $urandom_range(2, 0);
        return;
      end

      // A quiet cycle after the frame has passed the node and before the next one reaches it
      first = last + 1;
      last = dry.words[index+frame_words].cycle + 2 * node - 1;
    end

    // Lost words: any cycle of the load. Otherwise a cycle in which no word is near the reset
    // node or the stage after it, so that the ring loses nothing.
    for (longint unsigned cycle = first; cycle <= last; cycle++) begin
      bit quiet = 1'b1;
      if (!node_reset.words_lost)
        foreach (dry.words[i]) begin
          longint unsigned at_node = dry.words[i].cycle + 2 * node;
          if (at_node + 2 >= cycle && at_node <= cycle + node_reset.low + 4) quiet = 1'b0;
        end
      if (quiet) candidates.push_back(cycle);
    end
    if (candidates.size() == 0) begin
      psn_rtb_report::setup_error("no quiet cycle for a node reset");
      return;
    end
    node_reset.cycle = candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  // Fuse array settings of the next run, after its latencies are drawn
  function void fuse_plans(bit [31:0] image[$]);
    fuse.load(image);
    foreach (fuse.ack_latency[i])
      if (fuse.ack_latency[i] < min_ack_latency) fuse.ack_latency[i] = min_ack_latency;
    if (rise_word >= 0) fuse.ack_latency[rise_word] = rise_latency;
    if (fall_word >= 0) begin
      fuse.hold_ack = 1'b1;
      fuse.low_delay[fall_word] = fall_delay;
    end
    if (late_word >= 0) fuse.ack_latency[late_word] = fuse_timeout + 1;
    fuse.late_word = late_word;
  endfunction

  // One run of the repair controller, from its command (or its automatic start) to its end,
  // with every check that the run allows
  task automatic repair(psn_rtb_run_e kind, bit [31:0] image[$], bit auto_start = 1'b0,
                        int timeout_word = -1, output psn_rtb_prediction run);
    psn_rtb_record_t records[$];
    longint unsigned start;
    bit fail_before = probe.repair_fail;
    bit refuse_late = 1'b0;
    bit refuse_early = 1'b0;
    psn_rtb_node_reset_t node_reset_now;

    run = new();
    refusals.delete();

    // Start
    if (auto_start) begin
      start = reset_end + max_latency + 1;
    end else begin
      clear_irq();
      step(2);
      mon.clear();
      if (kind == RUN_FUSE) fuse_plans(image);
      fuse.reads.delete();
      fuse.timeout_word = timeout_word;
      fuse.stuck_word = stuck_word;
      fuse.stuck_cycles = stuck_cycles != 0 ? stuck_cycles : fuse_timeout + 8;
      if (held_release >= 0) begin
        bit [31:0] rdata;
        bit slverr;
        longint unsigned at = probe.cycle + 2 + $urandom_range(2, 0);

        // The fall is planned before the write, so that it can come in the access cycle
        fuse.release_at = at + held_release;
        apb.transfer(1'b1, HREG_REPAIR_CMD, command_bit(kind) | 32'(command_extra), rdata,
                     slverr, start, at);
        psn_rtb_report::check(!slverr, "REPAIR_CMD write answered with PSLVERR");
      end else begin
        apb.write(HREG_REPAIR_CMD, command_bit(kind) | 32'(command_extra), start);
      end
      if (command_extra != 0) refusals.push_back(start);
    end

    // The whole run, with the planned node reset
    if (node_reset.node >= 0) plan_node_reset(kind, start, image, timeout_word);
    node_reset_now = node_reset;
    predict(kind, run, start, image, timeout_word, node_reset_now, records);
    if (!run.end_known) psn_rtb_report::setup_error("the model gives no end for the run");
    if (run.sends)
      psn_rtb_report::info($sformatf("ENUM admitted %0d cycles after the command",
                                     run.enum_cycle - start));
    if (node_reset_now.node >= 0) begin
      int unsigned node = node_reset_now.node;
      psn_rtb_report::info($sformatf("reset of node %0d alone in cycles %0d to %0d, code %0d expected",
                                     node, node_reset_now.cycle,
                                     node_reset_now.cycle + node_reset_now.low - 1,
                                     run.error_code));
      fork
        begin
          wait_until(node_reset_now.cycle);
          probe.node_rst_n[node] = 1'b0;
          step(node_reset_now.low);
          probe.node_rst_n[node] = 1'b1;
        end
      join_none
    end

    // A command while the run is active, at the automatic start or soon after the start,
    // or late in the run
    if (refuse_bits != 0) begin
      if (!run.sends) psn_rtb_report::setup_error("a refused command needs a run that sends");
      if (auto_start) refuse(start, run);
      else if (refuse_last) refuse_late = 1'b1;
      else if ($urandom_range(1, 0)) refuse_early = 1'b1;
      else refuse_late = 1'b1;
    end

    // REPAIR_STATUS as the run starts: idle before an automatic start, running from two
    // cycles after the command, with bit 2 for a refusal in the same cycle
    if (refuse_early) begin
      refuse(start + 2 + $urandom_range(3, 0), run);
    end else if (refusals.size() == 0 && run.end_cycle >= start + 5) begin
      if (auto_start && $urandom_range(1, 0))
        expect_status_at(start + 1, REPAIR_IDLE, 1'b0, "before the automatic start");
      else expect_status_at(start + 2, REPAIR_RUNNING, 1'b0, "as the run starts");
    end else if (!auto_start && refusals.size() > 0 && run.end_cycle >= start + 5) begin
      expect_status_at(start + 2, REPAIR_RUNNING, 1'b1, "as the run starts with a refusal");
    end

    // The strap's start at the end of the first flush, refused because the run is active
    if (auto_refused) begin
      longint unsigned at = reset_end + max_latency + 1;
      if (auto_start || probe.cycle + 1 >= at || run.end_cycle < at + 5)
        psn_rtb_report::setup_error("the automatic start does not meet the run");
      refusals.push_back(at);
      psn_rtb_report::info($sformatf("automatic start in cycle %0d during the run", at));
      if ($urandom_range(1, 0))
        expect_status_at(at + 1, REPAIR_RUNNING, 1'b0, "after the refused automatic start");
      else expect_status_at(at + 2, REPAIR_RUNNING, 1'b1, "after the refused automatic start");
    end

    // The last cycle in which a command is refused: REPAIR_STATUS shows running in the cycle
    // after the access, the cycle before the end
    if (refuse_late && refuse_last) begin
      refuse(run.end_cycle - 2, run);
    end else if (refuse_late) begin
      longint unsigned first = probe.cycle + 2 > run.enum_cycle ? probe.cycle + 2 : run.enum_cycle;
      longint unsigned last = run.end_cycle - 8;
      refuse(first >= last ? first : first + $urandom_range(last - first, 0), run);
    end

    finish(kind, run, fail_before);

    // Buffer: a fuse run leaves the words it read and every later word as it was. Words never
    // written since reset are left to the fuse_fail_buffer test.
    if (kind == RUN_FUSE) begin
      int unsigned words = 0;
      int unsigned known = 0;
      foreach (run.fuse_reads[k]) if (run.fuse_reads[k].answered) words++;
      model.fuse_read_into_buffer(image, words);
      while (known < image.size() && model.written[known]) known++;
      check_buffer(words > known ? words : known, "fuse run");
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
    refuse_last = 1'b0;
    stuck_word = -1;
    stuck_cycles = 0;
    held_release = -1;
    rise_word = -1;
    fall_word = -1;
    late_word = -1;
    auto_refused = 1'b0;
    min_ack_latency = 0;
    fuse.stuck_word = -1;
    fuse.late_word = -1;
    node_reset.node = -1;
  endfunction

  // One word of a readback's new image read in the cycle it is written (the old word) or the
  // cycle after (the new word), chosen among the words that change and leave time for the
  // read on the run's end
  task automatic buffer_edge_read(psn_rtb_prediction run);
    longint unsigned cycles[$];
    int unsigned words[$];
    bit early = $urandom_range(1, 0);
    string when = early ? "in the cycle of its write" : "in the cycle after its write";
    int unsigned pick;
    for (int i = 0; i < 2 * model.rb_count + 3; i++) begin
      longint unsigned at = model.buffer_write_cycle(run.last_return_cycle, i) + (early ? 0 : 1);
      if (!run.written_before[i] || run.buffer_before[i] == model.buffer[i]) continue;
      if (at <= probe.cycle || at + 4 > run.end_cycle) continue;
      cycles.push_back(at);
      words.push_back(i);
    end
    if (words.size() == 0) return;
    pick = $urandom_range(words.size() - 1, 0);
    apb.expect_read(HREG_RB_WINDOW + 12'(4 * words[pick]), early ?
                    run.buffer_before[words[pick]] : model.buffer[words[pick]], '1, $sformatf(
                    "buffer word %0d read in cycle %0d, %s", words[pick], cycles[pick], when),
                    cycles[pick]);
  endtask

  // One register read on the edge of the run's end, the cycle before it or the cycle of it
  task automatic edge_read(psn_rtb_run_e kind, psn_rtb_prediction run, bit refused_run);
    bit good = run.error_code == RERR_NONE;
    int unsigned choice = $urandom_range(kind == RUN_READBACK ? 3 : 1, 0);
    bit early = $urandom_range(1, 0);
    bit [31:0] status;
    longint unsigned at;

    // The interrupt cause comes a cycle after the state, and a refused run has REPAIR_ERR set.
    // A command written just before the end leaves only the cycle of the end.
    if (choice == 1 && !good && refused_run) choice = 0;
    if (probe.cycle + 1 >= run.end_cycle) early = 1'b0;
    at = run.end_cycle + (choice == 1 ? 1 : 0) - (early ? 1 : 0);
    if (probe.cycle >= at) begin
      psn_rtb_report::setup_error($sformatf("edge read in cycle %0d is too late", at));
      return;
    end
    case (choice)
      0: begin
        apb.read(HREG_REPAIR_STATUS, status, at);
        if (early)
          psn_rtb_report::check_value(status[1:0], REPAIR_RUNNING, $sformatf(
                                      "REPAIR_STATUS state in cycle %0d, the run ending in %0d",
                                      at, run.end_cycle));
        else
          psn_rtb_report::check_value({status[15:8], status[1:0]}, {8'(run.error_code),
                                      good ? REPAIR_DONE : REPAIR_FAILED}, $sformatf(
                                      "REPAIR_STATUS code and state in cycle %0d, the end of the run",
                                      at));
      end
      1: begin
        bit [IRQ_W-1:0] cause = good ? 4'h4 : 4'h8;
        apb.read(HREG_IRQ_STATUS, status, at);
        psn_rtb_report::check_value(status[IRQ_W-1:0] & cause, early ? 0 : cause, $sformatf(
                                    "IRQ_STATUS in cycle %0d, the run ending in %0d", at,
                                    run.end_cycle));
      end
      2: begin
        bit changed = good && !early;
        apb.read(HREG_RB_COUNT, status, at);
        psn_rtb_report::check_value(status, changed ? model.rb_count : run.rb_count_before,
                                    $sformatf("RB_COUNT in cycle %0d, the run ending in %0d", at,
                                              run.end_cycle));
      end
      default: begin
        bit changed = good && !early;
        apb.read(HREG_RB_CRC, status, at);
        psn_rtb_report::check_value(status, changed ? model.rb_crc : run.rb_crc_before,
                                    $sformatf("RB_CRC in cycle %0d, the run ending in %0d", at,
                                              run.end_cycle));
      end
    endcase
  endtask

  // End of a run: a register on the edge of its end, the interrupt, o_repair_fail, and
  // everything the run sent and did
  task automatic finish(psn_rtb_run_e kind, psn_rtb_prediction run, bit fail_before);
    bit good = run.error_code == RERR_NONE;
    bit refused_run = refusals.size() > 0;
    bit [IRQ_W-1:0] irq_cause = good ? 4'h4 : 4'h8;
    longint unsigned end_cycle = run.end_cycle;
    longint unsigned rises[$];

    if (kind == RUN_READBACK && good) buffer_edge_read(run);
    edge_read(kind, run, refused_run);
    wait_until(end_cycle + model.latency + 40);

    // A lost return makes the host flush from the cycle after the failure, and the flush
    // lasts at least MAX_RING_LATENCY cycles
    if (run.error_code == RERR_RETURN_LOST)
      apb.expect_read(HREG_STATUS, 32'd1 << HSTAT_FLUSHING, 32'd1 << HSTAT_FLUSHING |
                      32'd1 << HSTAT_REPAIR, "host STATUS after the lost return",
                      end_cycle + 1 + $urandom_range(max_latency - 8, model.latency + 41));

    // Interrupt: a refusal raises REPAIR_ERR three cycles after its access, the end of the
    // run its own cause a cycle after the state
    if (refused_run && irq_enable[IRQ_REPAIR_ERR]) rises.push_back(refusals[0] + 3);
    else if ((irq_cause & irq_enable) != 0) rises.push_back(end_cycle + 1);
    compare_cycles("o_irq rise", mon.irq_rise, rises);

    // o_repair_fail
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
