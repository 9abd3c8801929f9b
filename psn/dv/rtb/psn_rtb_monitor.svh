// Sampling of the ring, the repair nodes, the scan nodes and the host pins

class psn_rtb_monitor;

  virtual psn_rtb_probe_if probe;
  int unsigned width;

  psn_rtb_word_t ring[$];
  psn_rtb_word_t ret[$];
  psn_rtb_word_t tp_out[$];
  psn_rtb_shift_t shifts[2][$];
  longint unsigned updates[2][$];
  longint unsigned captures[2][$];
  longint unsigned irq_rise[$];
  longint unsigned fail_rise[$];
  longint unsigned fail_fall[$];
  int unsigned scan_pulses[4];
  int unsigned scan_se_low[4];
  bit last_irq;
  bit last_fail;

  function new(virtual psn_rtb_probe_if probe, int unsigned width);
    this.probe = probe;
    this.width = width;
    clear();
  endfunction

  function void clear();
    ring.delete();
    ret.delete();
    tp_out.delete();
    for (int r = 0; r < 2; r++) begin
      shifts[r].delete();
      updates[r].delete();
      captures[r].delete();
    end
    irq_rise.delete();
    fail_rise.delete();
    fail_fall.delete();
    foreach (scan_pulses[j]) begin
      scan_pulses[j] = 0;
      scan_se_low[j] = 0;
    end
  endfunction

  function bit [31:0] bus_data(bit [31:0] data);
    return width == 32 ? data : {16'd0, data[15:0]};
  endfunction

  task automatic run();
    forever begin
      @(negedge probe.clk);
      psn_rtb_report::cycle = probe.cycle;
      sample();
    end
  endtask

  function void sample();
    longint unsigned cycle = probe.cycle;
    if (probe.ring_vld) ring.push_back('{cycle, probe.ring_sof, bus_data(probe.ring_data)});
    if (probe.ret_vld) ret.push_back('{cycle, probe.ret_sof, bus_data(probe.ret_data)});
    if (probe.tp_out_vld)
      tp_out.push_back('{cycle, probe.tp_out_sof, bus_data(probe.tp_out_data)});
    for (int r = 0; r < 2; r++) begin
      if (probe.rep_shift[r]) shifts[r].push_back('{cycle, probe.rep_si[r]});
      if (probe.rep_update[r]) updates[r].push_back(cycle);
      if (probe.rep_capture[r]) captures[r].push_back(cycle);
    end
    for (int j = 0; j < 4; j++) begin
      if (probe.test_mode[j] && probe.clk_en[j]) scan_pulses[j]++;
      if (probe.test_mode[j] && !probe.se[j]) scan_se_low[j]++;
    end
    if (probe.irq && !last_irq) irq_rise.push_back(cycle);
    if (probe.repair_fail && !last_fail) fail_rise.push_back(cycle);
    if (!probe.repair_fail && last_fail) fail_fall.push_back(cycle);
    last_irq = probe.irq;
    last_fail = probe.repair_fail;
  endfunction

endclass

// Tester pins: words driven one per cycle, with idle cycles where asked
class psn_rtb_pins;

  virtual psn_rtb_probe_if probe;

  function new(virtual psn_rtb_probe_if probe);
    this.probe = probe;
    idle();
  endfunction

  function void idle();
    probe.tp_in_vld = 1'b0;
    probe.tp_in_sof = 1'b0;
    probe.tp_in_data = '0;
  endfunction

  // Drives each word in its own cycle, from the next cycle on, and returns the cycles used
  task automatic send(psn_rtb_word_t words[$], output longint unsigned cycles[$]);
    cycles.delete();
    foreach (words[i]) begin
      @(posedge probe.clk);
      #(DRIVE_DELAY);
      probe.tp_in_vld = 1'b1;
      probe.tp_in_sof = words[i].sof;
      probe.tp_in_data = words[i].data;
      cycles.push_back(probe.cycle);
    end
    @(posedge probe.clk);
    #(DRIVE_DELAY);
    idle();
  endtask

endclass
