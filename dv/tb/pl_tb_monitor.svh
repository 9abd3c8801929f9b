// Per-cycle monitor of the block's outputs and the cell side

typedef struct packed {
  bit [3:0] gate_en;
  bit [3:0] scan_en;
  bit [3:0] hold_update;
  bit [3:0] se_cell;
  bit [3:0] hu_cell;
  bit       done;
  bit       pass;
  bit       fail;
  bit       irq;
  bit       chan_in_strobe;
  bit [1:0] chan_in_kind;
  bit       chan_out_valid;
  bit [7:0] chan_out;
} pl_tb_cycle_t;

typedef struct {
  longint unsigned cycle;
  bit [4:0]        index;
  bit [63:0]       value;
} pl_tb_sig_seen_t;

class pl_tb_monitor;

  virtual pl_tb_probe_if probe;
  virtual pl_tb_chan_if chan;

  bit recording = 1'b0;
  longint unsigned base = 0;
  pl_tb_cycle_t cycles[$];
  bit [NUM_CHAINS-1:0] chain_si[$];
  bit [NUM_CHAINS-1:0] chain_so[$];
  pl_tb_sig_seen_t sigs[$];

  function new(virtual pl_tb_probe_if probe, virtual pl_tb_chan_if chan);
    this.probe = probe;
    this.chan  = chan;
  endfunction

  // Start a fresh record whose first entry is the given cycle
  function void start(longint unsigned first_cycle);
    base = first_cycle;
    cycles.delete();
    chain_si.delete();
    chain_so.delete();
    sigs.delete();
    recording = 1'b1;
  endfunction

  function void stop();
    recording = 1'b0;
  endfunction

  function bit has(longint unsigned cycle);
    return cycle >= base && cycle < base + cycles.size();
  endfunction

  function longint unsigned last_cycle();
    return base + cycles.size() - 1;
  endfunction

  task automatic run();
    pl_tb_cycle_t sample;
    forever begin
      @(negedge probe.clk);
      if (!recording || probe.cycle < base) continue;
      sample.gate_en = probe.gate_en;
      sample.scan_en = probe.scan_en;
      sample.hold_update = probe.hold_update;
      sample.se_cell = probe.se_cell;
      sample.hu_cell = probe.hu_cell;
      sample.done = probe.done;
      sample.pass = probe.pass;
      sample.fail = probe.fail;
      sample.irq = probe.irq;
      sample.chan_in_strobe = chan.in_strobe;
      sample.chan_in_kind = chan.in_kind;
      sample.chan_out_valid = chan.out_valid;
      sample.chan_out = chan.chan_out;
      cycles.push_back(sample);
      chain_si.push_back(probe.chain_si);
      chain_so.push_back(probe.chain_so);
      if (probe.sig_valid) sigs.push_back('{probe.cycle, probe.sig_index, probe.sig_value});
    end
  endtask

  function pl_tb_cycle_t at(longint unsigned cycle);
    return cycles[cycle-base];
  endfunction

endclass
