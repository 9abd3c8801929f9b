// Tester channel driver

// Channel values are a hash of the cycle, so the model can ask for any cycle
class pl_tb_chan_random extends pl_tb_chan_source;
  bit [31:0] key;

  function new(bit [31:0] key);
    this.key = key;
  endfunction

  virtual function bit [7:0] value(longint cycle);
    bit [63:0] h = 64'(cycle) ^ {key, 32'h9e37_79b9};
    h = (h ^ (h >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    h = (h ^ (h >> 27)) * 64'h94d0_49bb_1331_11eb;
    return 8'(h ^ (h >> 31));
  endfunction
endclass

// Hash values with chosen cycles forced, for recorded streams and planted mask beats
class pl_tb_chan_script extends pl_tb_chan_source;
  pl_tb_chan_source base;
  bit [7:0] forced[longint];

  function new(pl_tb_chan_source base);
    this.base = base;
  endfunction

  function void force_beat(longint cycle, bit [7:0] beat);
    forced[cycle] = beat;
  endfunction

  virtual function bit [7:0] value(longint cycle);
    return forced.exists(cycle) ? forced[cycle] : base.value(cycle);
  endfunction
endclass

class pl_tb_chan_driver;

  virtual pl_tb_chan_if vif;
  virtual pl_tb_probe_if probe;
  pl_tb_chan_source source;

  function new(virtual pl_tb_chan_if vif, virtual pl_tb_probe_if probe, pl_tb_chan_source source);
    this.vif = vif;
    this.probe = probe;
    this.source = source;
  endfunction

  task automatic run();
    forever begin
      @(posedge vif.clk);
      #(DRIVE_DELAY);
      vif.chan_in = source.value(probe.cycle);
    end
  endtask

endclass
