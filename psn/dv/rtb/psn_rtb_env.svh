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

  // Bounds where the specification gives no cycle
  int unsigned first_request_bound = 16;
  int unsigned failure_bound = 32;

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
    model = new(width);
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
  endtask

  // The first accesses after a reset, from the first cycle in which the host runs or one later
  task automatic after_reset(bit first_cycle = 1'b1);
    longint unsigned access_cycle;
    bit [31:0] rdata;
    bit slverr;
    apb.transfer(1'b1, HREG_IRQ_ENABLE, 32'hC, rdata, slverr, access_cycle,
                 reset_end + (first_cycle ? 2 : 3));
    psn_rtb_report::check(!slverr, "IRQ_ENABLE write in the first cycle after reset refused");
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

  // Fuse reads of one run: addresses in order, the handshake's spacing and the count
  task automatic check_fuse_reads(longint unsigned start, int unsigned words, bit timed_out,
                                  output longint unsigned last_event);
    longint unsigned limit = probe.cycle + 40 * words + 2000;
    while (fuse.reads.size() < words && probe.cycle < limit) step();
    step(40);
    psn_rtb_report::check_value(fuse.reads.size(), words, "fuse words read");
    last_event = start;
    foreach (fuse.reads[k]) begin
      psn_rtb_report::check_value(fuse.reads[k].addr, k, $sformatf("address of fuse read %0d", k));
      if (k == 0) begin
        psn_rtb_report::check(fuse.reads[0].request > start &&
                              fuse.reads[0].request <= start + first_request_bound,
                              $sformatf("first fuse request in cycle %0d, expected %0d to %0d",
                                        fuse.reads[0].request, start + 1,
                                        start + first_request_bound));
        psn_rtb_report::info($sformatf("first fuse request %0d cycles after the start",
                                       fuse.reads[0].request - start));
      end else if (fuse.reads[k-1].answered) begin
        psn_rtb_report::check_value(fuse.reads[k].request, fuse.reads[k-1].ack_low + 1,
                                    $sformatf("cycle of fuse request %0d", k));
      end
      psn_rtb_report::check(fuse.reads[k].answered == !(timed_out && k == words - 1),
                            $sformatf("fuse read %0d answered %0d", k, fuse.reads[k].answered));
      last_event = fuse.reads[k].answered ? fuse.reads[k].ack : fuse.reads[k].request;
    end
  endtask

  task automatic expect_status(int unsigned state, int unsigned code, int records = -1);
    bit [31:0] mask = records < 0 ? 32'h0000_FF07 : 32'hFFFF_FF07;
    apb.expect_read(HREG_REPAIR_STATUS, {16'(records), 8'(code), 6'd0, 2'(state)}, mask,
                    "REPAIR_STATUS");
  endtask

  task automatic check_buffer(int unsigned words, string what);
    for (int i = 0; i < words; i++)
      apb.expect_read(HREG_RB_WINDOW + 12'(4 * i), model.buffer[i], '1,
                      $sformatf("%s, buffer word %0d", what, i));
  endtask

  task automatic check_failure(int unsigned code, longint unsigned after, int unsigned bound,
                               bit [MAX_CELLS-1:0] latches_before[2], bit fail_before);
    longint unsigned limit = after + bound;
    while (mon.irq_rise.size() == 0 && probe.cycle < limit + 4) step();
    step(8);
    psn_rtb_report::check(mon.irq_rise.size() == 1, $sformatf(
                          "o_irq rose %0d times, expected once within %0d cycles of %0d",
                          mon.irq_rise.size(), bound, after));
    if (mon.irq_rise.size() > 0) begin
      longint unsigned failed = mon.irq_rise[0] - 1;
      psn_rtb_report::check(failed > after && failed <= limit, $sformatf(
                            "run failed in cycle %0d, expected %0d to %0d", failed, after + 1,
                            limit));
      psn_rtb_report::info($sformatf("run failed %0d cycles after cycle %0d", failed - after,
                                     after));
      if (fail_before)
        psn_rtb_report::check(mon.fail_rise.size() == 0 && mon.fail_fall.size() == 0,
                              "o_repair_fail changed between two failed runs");
      else
        compare_cycles("o_repair_fail rise", mon.fail_rise, '{failed});
    end
    expect_status(REPAIR_FAILED, code);
    apb.expect_read(HREG_IRQ_STATUS, 32'h8, 32'hC, "IRQ_STATUS after a failed run");
    psn_rtb_report::check(probe.repair_fail && probe.irq, "o_repair_fail and o_irq high");
    for (int r = 0; r < 2; r++) begin
      psn_rtb_report::check(mon.updates[r].size() == 0, $sformatf(
                            "repair node %0d updated in a failed run", 4 + r));
      model.latches[r] = latches_before[r];
    end
    check_chains("after a failed run", 1'b0);
  endtask

  // One run of the repair controller, from its command (or its automatic start) to its
  // end, with every check that the run allows
  task automatic repair(psn_rtb_run_e kind, bit [31:0] image[$], bit auto_start = 1'b0,
                        int timeout_word = -1, output psn_rtb_prediction run);
    psn_rtb_record_t records[$];
    int unsigned code = RERR_NONE;
    int unsigned words = 0;
    longint unsigned start;
    longint unsigned last_event;
    longint unsigned enum_cycle = 0;
    bit [MAX_CELLS-1:0] latches_before[2];
    bit fail_before = probe.repair_fail;
    bit [31:0] soft_image[$];
    psn_rtb_word_t ring_words[$];

    for (int r = 0; r < 2; r++) latches_before[r] = model.latches[r];
    run = null;

    // Expected outcome of the image checks
    if (kind == RUN_FUSE) begin
      words = model.fuse_words(image);
      code = model.check_image(image, records);
      if (timeout_word >= 0 && timeout_word < int'(words)) begin
        words = timeout_word + 1;
        code = RERR_FUSE_TIMEOUT;
      end
    end else if (kind == RUN_SOFT) begin
      model.buffer_image(soft_image);
      code = model.check_image(soft_image, records);
    end

    // Start
    if (auto_start) begin
      start = reset_end + 2 + max_latency - 1;
    end else begin
      clear_irq();
      step(2);
      mon.clear();
      if (kind == RUN_FUSE) fuse.load(image);
      fuse.reads.delete();
      fuse.timeout_word = timeout_word;
      apb.write(HREG_REPAIR_CMD, 32'd1 << (kind == RUN_FUSE ? RCMD_FUSE_BIT :
                                         kind == RUN_READBACK ? RCMD_READBACK_BIT :
                                         RCMD_SOFT_BIT), start);
    end

    if (kind == RUN_FUSE) begin
      check_fuse_reads(start, words, code == RERR_FUSE_TIMEOUT, last_event);
    end else begin
      last_event = start;
    end

    // Image check failures send nothing
    if (code != RERR_NONE) begin
      if (code == RERR_FUSE_TIMEOUT) begin
        bit [31:0] timeout;
        apb.read(HREG_FUSE_TIMEOUT, timeout);
        last_event += timeout[15:0] - 1;
      end
      check_failure(code, last_event, failure_bound + (kind == RUN_FUSE ? 8 * words : 0),
                    latches_before, fail_before);
      psn_rtb_report::check(mon.ring.size() == 0, $sformatf(
                            "%0d ring words sent by a run whose image failed", mon.ring.size()));
      if (kind == RUN_FUSE) begin
        int unsigned read_words = code == RERR_FUSE_TIMEOUT ? words - 1 : words;
        model.fuse_read_into_buffer(image, read_words);
        check_buffer(read_words, "failed fuse run");
      end
      return;
    end

    // ENUM from the controller
    begin
      longint unsigned limit = last_event + 64 + 4 * (2 * records.size() + 3);
      while (mon.ring.size() == 0 && probe.cycle < limit) step();
      psn_rtb_report::check(mon.ring.size() > 0, $sformatf(
                            "no ENUM on the ring by cycle %0d", limit));
      if (mon.ring.size() == 0) return;
      enum_cycle = mon.ring[0].cycle;
      psn_rtb_report::info($sformatf("ENUM admitted %0d cycles after cycle %0d", enum_cycle -
                                     last_event, last_event));
    end

    if (kind == RUN_READBACK) run = model.predict_readback(enum_cycle);
    else run = model.predict_repair(enum_cycle, records);

    // Node check failures send ENUM and the READs only
    if (run.error_code == RERR_MISSING_NODE || run.error_code == RERR_NOT_REPAIR) begin
      check_failure(run.error_code, run.last_return_cycle, failure_bound, latches_before, fail_before);
      compare_words("ring", mon.ring, run.words);
      for (int r = 0; r < 2; r++)
        psn_rtb_report::check(mon.shifts[r].size() == 0, $sformatf(
                              "repair node %0d shifted in a failed run", 4 + r));
      return;
    end

    if (kind != RUN_READBACK) begin
      // The state reads running until the last word has come back
      longint unsigned probe_at = run.end_cycle - longint'($urandom_range(1, 0));
      bit [31:0] status;
      apb.read(HREG_REPAIR_STATUS, status, probe_at);
      psn_rtb_report::check_value(status[1:0], probe_at >= run.end_cycle ? REPAIR_DONE :
                                  REPAIR_RUNNING, $sformatf(
                                  "REPAIR_STATUS state in cycle %0d, the run ending in %0d",
                                  probe_at, run.end_cycle));
      wait_until(run.end_cycle + model.latency + 40);
      compare_cycles("o_irq rise", mon.irq_rise, '{run.end_cycle + 1});
      if (fail_before) compare_cycles("o_repair_fail fall", mon.fail_fall, '{run.end_cycle});
      else psn_rtb_report::check(mon.fail_fall.size() == 0, "o_repair_fail changed");
      psn_rtb_report::check(mon.fail_rise.size() == 0, "o_repair_fail rose in a good run");
    end else if (run.error_code == RERR_NONE) begin
      longint unsigned limit = run.last_word_cycle + model.latency + 1200;
      while (mon.irq_rise.size() == 0 && probe.cycle < limit) step();
      step(40);
      psn_rtb_report::check(mon.irq_rise.size() == 1 && mon.irq_rise[0] > run.last_word_cycle,
                            $sformatf("o_irq should rise once after the last word, in cycle %0d or later",
                                      run.last_word_cycle + 1));
      if (mon.irq_rise.size() > 0)
        psn_rtb_report::info($sformatf("readback ended %0d cycles after its last word",
                                       mon.irq_rise[0] - run.last_word_cycle));
    end

    if (run.error_code == RERR_RB_OVERFLOW) begin
      check_failure(RERR_RB_OVERFLOW, enum_cycle, run.last_word_cycle - enum_cycle + 1200,
                    latches_before, fail_before);
      step(model.latency + 40);
      compare_words("ring", mon.ring, run.words, 1'b1);
    end else begin
      compare_words("ring", mon.ring, run.words);
      compare_events(run);
      expect_status(REPAIR_DONE, RERR_NONE, kind == RUN_READBACK ? -1 : records.size());
      apb.expect_read(HREG_IRQ_STATUS, 32'h4, 32'hC, "IRQ_STATUS after a good run");
      psn_rtb_report::check(!probe.repair_fail, "o_repair_fail low after a good run");
      check_chains("after the run");
    end
    apb.expect_read(HREG_ENUM, {15'd0, 1'b1, 8'(model.latency), 2'd0, 6'(model.node_count)},
                    32'h0001_FF3F, "host ENUM");
    if (kind != RUN_FUSE)
      psn_rtb_report::check(fuse.reads.size() == 0, "fuse read outside a fuse run");

    // Buffer
    if (kind == RUN_FUSE) begin
      model.fuse_read_into_buffer(image, words);
      check_buffer(words, "fuse run");
    end else if (kind == RUN_READBACK) begin
      apb.expect_read(HREG_RB_COUNT, model.rb_count, '1, "RB_COUNT");
      apb.expect_read(HREG_RB_CRC, model.rb_crc, '1, "RB_CRC");
      check_buffer(2 * model.rb_count + 3, "readback");
    end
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
