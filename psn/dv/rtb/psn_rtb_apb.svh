// APB4 master

class psn_rtb_apb;

  virtual psn_rtb_apb_if vif;
  virtual psn_rtb_probe_if probe;
  int unsigned max_gap = 2;

  function new(virtual psn_rtb_apb_if vif, virtual psn_rtb_probe_if probe);
    this.vif = vif;
    this.probe = probe;
    idle_bus();
  endfunction

  // Inputs change just after a rising edge, outputs are sampled at the falling edge
  task automatic next_cycle();
    @(posedge vif.clk);
    #(DRIVE_DELAY);
  endtask

  function void idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // One transfer; a nonzero at places its first access cycle exactly there
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit slverr,
                          output longint unsigned access_cycle, input longint unsigned at = 0);
    int unsigned waits = 0;
    if (at != 0) begin
      if (probe.cycle >= at) begin
        psn_rtb_report::setup_error($sformatf("APB access planned for cycle %0d, now %0d", at,
                                              probe.cycle));
      end
      while (probe.cycle + 1 < at) next_cycle();
    end else begin
      next_cycle();
      repeat ($urandom_range(max_gap, 0)) next_cycle();
    end

    // Setup
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? 4'hF : 4'h0;
    vif.pprot = 3'($urandom);
    next_cycle();

    // Access
    vif.penable = 1'b1;
    access_cycle = probe.cycle;
    forever begin
      @(negedge vif.clk);
      if (vif.pready) break;
      waits++;
      if (waits > 16) begin
        psn_rtb_report::error($sformatf("APB access to 0x%03h not ready in 16 cycles", addr));
        break;
      end
      next_cycle();
    end
    rdata = vif.prdata;
    slverr = vif.pslverr;
    psn_rtb_report::check(waits == (!write && addr >= HREG_RB_WINDOW ? 1 : 0), $sformatf(
                          "APB %s of 0x%03h took %0d wait cycles", write ? "write" : "read", addr,
                          waits));
    next_cycle();
    idle_bus();
  endtask

  task automatic write(bit [11:0] addr, bit [31:0] data, output longint unsigned access_cycle);
    bit [31:0] rdata;
    bit slverr;
    transfer(1'b1, addr, data, rdata, slverr, access_cycle);
    psn_rtb_report::check(!slverr, $sformatf("APB write of 0x%03h answered with PSLVERR", addr));
  endtask

  task automatic read(bit [11:0] addr, output bit [31:0] data, input longint unsigned at = 0);
    bit slverr;
    longint unsigned access_cycle;
    transfer(1'b0, addr, '0, data, slverr, access_cycle, at);
    psn_rtb_report::check(!slverr, $sformatf("APB read of 0x%03h answered with PSLVERR", addr));
  endtask

  task automatic expect_read(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask, string what,
                             input longint unsigned at = 0);
    bit [31:0] data;
    read(addr, data, at);
    psn_rtb_report::check((data & mask) == (expected & mask),
                          $sformatf("%s (0x%03h): expected 0x%08h under mask 0x%08h, seen 0x%08h",
                                    what, addr, expected, mask, data));
  endtask

endclass
