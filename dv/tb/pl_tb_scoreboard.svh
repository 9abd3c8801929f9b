// Cycle-by-cycle comparison of the block with the reference model

class pl_tb_scoreboard;

  int unsigned max_per_kind = 6;
  int unsigned mismatches[string];
  bit check_chain_so = 1'b1;
  int ignore_so_chain = -1;

  // o_chan_in_kind between strobes: 3 with channels, 0 without
  bit check_idle_kind = 1'b0;

  local function void miss(string kind, string message);
    if (!mismatches.exists(kind)) mismatches[kind] = 0;
    mismatches[kind]++;
    if (mismatches[kind] <= max_per_kind) pl_tb_report::error({kind, ": ", message});
    else pl_tb_report::checks++;
  endfunction

  function void mismatch(string kind, string message);
    miss(kind, message);
  endfunction

  local function void same4(string kind, longint unsigned cycle, bit [3:0] expected,
                            bit [3:0] seen);
    pl_tb_report::checks++;
    if (expected !== seen)
      miss(kind, $sformatf("cycle %0d expected %b seen %b", cycle, expected, seen));
  endfunction

  // Every pulse, scan enable and hold update, at the block and at the cells
  function void compare_cycles(pl_tb_model model, pl_tb_monitor monitor, longint unsigned first,
                               longint unsigned last);
    for (longint unsigned c = first; c <= last; c++) begin
      pl_tb_cycle_t seen;
      if (!monitor.has(c)) begin
        pl_tb_report::error($sformatf("monitor has no record of cycle %0d", c));
        return;
      end
      seen = monitor.at(c);
      same4("o_clk_gate_en", c, model.gate_en(c), seen.gate_en);
      same4("o_scan_en", c, model.scan_en(c), seen.scan_en);
      same4("o_hold_update", c, model.hold_update(c), seen.hold_update);
      same4("se_cell", c, model.se_cell(c), seen.se_cell);
      same4("hu_cell", c, model.hu_cell(c), seen.hu_cell);
    end
  endfunction

  // Channel strobes and scan-out
  function void compare_channels(pl_tb_model model, pl_tb_monitor monitor, longint unsigned first,
                                 longint unsigned last);
    // Scan-out bits that carry an unmasked X are not compared
    bit [7:0] out_x[longint];
    foreach (model.strobes[j]) begin
      if (!model.strobes[j].compact) continue;
      out_x[model.strobes[j].cycle+3] = model.strobes[j].y_x[7:0];
      out_x[model.strobes[j].cycle+4] = model.strobes[j].y_x[15:8];
    end
    for (longint unsigned c = first; c <= last; c++) begin
      pl_tb_cycle_t seen = monitor.at(c);
      bit [1:0] kind = 2'(model.chan_in_kind(c));
      bit valid;
      bit [7:0] value;
      bit [7:0] unknown;
      pl_tb_report::checks++;
      if (seen.chan_in_strobe !== (kind != 2'd3) ||
          (seen.chan_in_strobe && seen.chan_in_kind !== kind))
        miss("o_chan_in_strobe/kind", $sformatf(
             "cycle %0d expected kind %0d seen strobe %0d kind %0d",
             c,
             kind,
             seen.chan_in_strobe,
             seen.chan_in_kind
             ));
      if (check_idle_kind && !seen.chan_in_strobe) begin
        bit [1:0] idle = model.decomp_en ? 2'd3 : 2'd0;
        pl_tb_report::checks++;
        if (seen.chan_in_kind !== idle)
          miss("o_chan_in_kind", $sformatf(
               "cycle %0d without a strobe expected %0d seen %0d", c, idle, seen.chan_in_kind));
      end
      model.chan_out(c, valid, value);
      pl_tb_report::checks++;
      unknown = out_x.exists(c) ? out_x[c] : 8'h00;
      if (seen.chan_out_valid !== valid || ((seen.chan_out ^ value) & ~unknown) != 0)
        miss("o_chan_out", $sformatf(
             "cycle %0d expected valid %0d value %h seen valid %0d value %h",
             c,
             valid,
             value,
             seen.chan_out_valid,
             seen.chan_out
             ));
    end
  endfunction

  // Scan-in slices in every strobe cycle, and through the LOS capture window; scan-outs where
  // the model knows them
  function void compare_strobes(pl_tb_model model, pl_tb_monitor monitor, longint unsigned last);
    longint unsigned los_hold[longint unsigned];
    foreach (model.events[e]) begin
      if (model.events[e].mode == MODE_LOS) begin
        longint unsigned window_start = model.start_cycle + 1 + model.events[e].window_start;
        los_hold[window_start] = window_start + model.events[e].window - 1;
      end
    end

    for (int i = 0; i < model.strobes.size(); i++) begin
      pl_tb_strobe_t   strobe = model.strobes[i];
      longint unsigned hold_end = strobe.cycle;
      if (!monitor.has(strobe.cycle)) begin
        miss("strobe", $sformatf("strobe %0d in cycle %0d is outside the record", i, strobe.cycle));
        continue;
      end
      if (los_hold.exists(strobe.cycle)) hold_end = los_hold[strobe.cycle];
      if (hold_end > last) hold_end = last;
      for (longint unsigned c = strobe.cycle; c <= hold_end; c++) begin
        bit [NUM_CHAINS-1:0] seen = monitor.chain_si[c-monitor.base];
        pl_tb_report::checks++;
        if (seen !== strobe.slice)
          miss("o_chain_si", $sformatf(
               "strobe %0d (load %0d shift %0d) cycle %0d expected %h seen %h",
               i,
               strobe.load,
               strobe.shift,
               c,
               strobe.slice,
               seen
               ));
      end
      if (check_chain_so) begin
        bit [NUM_CHAINS-1:0] seen = monitor.chain_so[strobe.cycle-monitor.base];
        bit [NUM_CHAINS-1:0] known = ~strobe.so_x;
        if (ignore_so_chain >= 0) known[ignore_so_chain] = 1'b0;
        pl_tb_report::checks++;
        if (((seen ^ strobe.so) & known) != '0)
          miss("chain scan-out", $sformatf(
               "strobe %0d (load %0d shift %0d) cycle %0d chains differ %h",
               i,
               strobe.load,
               strobe.shift,
               strobe.cycle,
               (seen ^ strobe.so) & known
               ));
      end
    end
  endfunction

  // Interval signatures with their cycles
  function void compare_sigs(pl_tb_model model, pl_tb_monitor monitor, int skip_index = -1);
    foreach (model.sigs[i])
    pl_tb_report::info($sformatf(
                       "model signature %0d cycle %0d value %h x %h",
                       model.sigs[i].index,
                       model.sigs[i].cycle,
                       model.sigs[i].value,
                       model.sigs[i].value_x
                       ));
    foreach (monitor.sigs[i])
    pl_tb_report::info($sformatf(
                       "block signature %0d cycle %0d value %h",
                       monitor.sigs[i].index,
                       monitor.sigs[i].cycle,
                       monitor.sigs[i].value
                       ));
    pl_tb_report::checks++;
    if (monitor.sigs.size() != model.sigs.size())
      miss("o_sig_valid", $sformatf(
           "expected %0d signatures, seen %0d", model.sigs.size(), monitor.sigs.size()));
    for (int i = 0; i < model.sigs.size() && i < monitor.sigs.size(); i++) begin
      pl_tb_sig_t expected = model.sigs[i];
      pl_tb_sig_seen_t seen = monitor.sigs[i];
      bit [63:0] known = ~expected.value_x;
      pl_tb_report::checks++;
      if (seen.cycle != expected.cycle || 32'(seen.index) != expected.index)
        miss("o_sig_valid", $sformatf(
             "signature %0d expected cycle %0d index %0d seen cycle %0d index %0d",
             i,
             expected.cycle,
             expected.index,
             seen.cycle,
             seen.index
             ));
      if (int'(expected.index) == skip_index) continue;
      pl_tb_report::checks++;
      if (((seen.value ^ expected.value) & known) != '0)
        miss("o_sig_value", $sformatf(
             "interval %0d expected %h seen %h", expected.index, expected.value, seen.value));
    end
  endfunction

  // Done, pass and fail outputs over the run and after it
  function void compare_status(pl_tb_model model, pl_tb_monitor monitor, longint unsigned last,
                               bit done_only = 1'b0);
    for (longint unsigned c = model.busy_cycle; c <= last; c++) begin
      pl_tb_cycle_t seen = monitor.at(c);
      bit ended = c >= model.end_cycle;
      bit [2:0] expected = ended ? {model.done_end, model.pass_end, model.fail_end} : 3'b000;
      bit [2:0] care = done_only ? 3'b100 : 3'b111;
      pl_tb_report::checks++;
      if ((({seen.done, seen.pass, seen.fail} ^ expected) & care) != 0)
        miss("o_done/o_pass/o_fail", $sformatf(
             "cycle %0d expected %b seen %b", c, expected, {seen.done, seen.pass, seen.fail}));
    end
  endfunction

  function void summary();
    foreach (mismatches[kind]) $display("MISMATCH %s: %0d", kind, mismatches[kind]);
  endfunction

endclass
