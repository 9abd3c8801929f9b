// APB4 master with random idle gaps

typedef struct {
  longint unsigned cycle;
  bit              write;
  bit [11:0]       addr;
  bit [31:0]       data;
  bit              slverr;
} pl_tb_apb_access_t;

class pl_tb_apb_driver;

  virtual pl_tb_apb_if vif;
  virtual pl_tb_probe_if probe;
  int unsigned max_gap = 3;
  pl_tb_apb_access_t log[$];

  function new(virtual pl_tb_apb_if vif, virtual pl_tb_probe_if probe);
    this.vif   = vif;
    this.probe = probe;
  endfunction

  // Inputs are driven just after a rising edge, outputs sampled at the falling edge
  task automatic next_cycle();
    @(posedge vif.clk);
    #(DRIVE_DELAY);
  endtask

  task automatic idle_bus();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endtask

  // One transfer; a nonzero access cycle places the access phase exactly there. An access in
  // the next cycle puts the setup phase in the current one, right behind the previous access.
  task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                          output bit [31:0] rdata, output bit slverr,
                          output longint unsigned access_cycle, input longint unsigned at = 0);
    bit setup_now = 1'b0;
    if (at != 0) begin
      if (probe.cycle >= at)
        $fatal(1, "APB access planned for cycle %0d, now %0d", at, probe.cycle);
      setup_now = probe.cycle + 1 == at;
      while (probe.cycle + 1 < at - 1) next_cycle();
    end else begin
      repeat ($urandom_range(max_gap, 0)) next_cycle();
    end

    // Setup
    if (!setup_now) next_cycle();
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = write ? wdata : 32'($urandom);
    vif.pstrb = write ? 4'hf : 4'h0;
    vif.pprot = 3'($urandom);

    // Access, extended while PREADY is low
    next_cycle();
    vif.penable = 1'b1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready) break;
      next_cycle();
    end
    access_cycle = probe.cycle;
    rdata = vif.prdata;
    slverr = vif.pslverr;
    log.push_back('{access_cycle, write, addr, write ? wdata : rdata, slverr});
    next_cycle();
    idle_bus();
  endtask

  // Transfers with their access phases in the planned cycles, at least two apart, so that two
  // requests can meet closer than separate transfers allow. Each item returns its read data and
  // PSLVERR.
  task automatic burst(ref pl_tb_apb_access_t items[$]);
    if (items.size() == 0) return;
    if (probe.cycle + 1 >= items[0].cycle)
      $fatal(1, "APB burst planned for cycle %0d, now %0d", items[0].cycle, probe.cycle);
    while (probe.cycle + 2 < items[0].cycle) next_cycle();
    foreach (items[i]) begin
      if (i > 0 && items[i].cycle < items[i-1].cycle + 2)
        $fatal(1, "APB burst accesses in cycles %0d and %0d", items[i-1].cycle, items[i].cycle);

      // Setup
      next_cycle();
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = items[i].write;
      vif.paddr = items[i].addr;
      vif.pwdata = items[i].write ? items[i].data : 32'($urandom);
      vif.pstrb = items[i].write ? 4'hf : 4'h0;
      vif.pprot = 3'($urandom);

      // Access
      next_cycle();
      vif.penable = 1'b1;
      @(negedge vif.clk);
      if (!vif.pready || probe.cycle != items[i].cycle)
        $fatal(
            1,
            "APB burst access planned for cycle %0d, in cycle %0d with PREADY %0d",
            items[i].cycle,
            probe.cycle,
            vif.pready
        );
      if (!items[i].write) items[i].data = vif.prdata;
      items[i].slverr = vif.pslverr;
      log.push_back(items[i]);

      // Idle until the next setup
      if (i + 1 < items.size() && items[i+1].cycle == items[i].cycle + 2) continue;
      next_cycle();
      idle_bus();
      if (i + 1 < items.size()) while (probe.cycle + 2 < items[i+1].cycle) next_cycle();
    end
  endtask

  // Whether an access phase was logged in this cycle
  function bit access_at(longint unsigned cycle);
    for (int i = log.size() - 1; i >= 0; i--) begin
      if (log[i].cycle == cycle) return 1'b1;
      if (log[i].cycle < cycle) return 1'b0;
    end
    return 1'b0;
  endfunction

  task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit slverr,
                       output longint unsigned access_cycle, input longint unsigned at = 0);
    bit [31:0] unused;
    transfer(1'b1, addr, data, unused, slverr, access_cycle, at);
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit slverr,
                      output longint unsigned access_cycle, input longint unsigned at = 0);
    transfer(1'b0, addr, '0, data, slverr, access_cycle, at);
  endtask

  // Writes that must be accepted
  task automatic write_ok(input bit [11:0] addr, input bit [31:0] data);
    bit slverr;
    longint unsigned cycle;
    write(addr, data, slverr, cycle);
    if (slverr) pl_tb_report::error($sformatf("APB write %h to %h got PSLVERR", data, addr));
  endtask

  task automatic read_ok(input bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    longint unsigned cycle;
    read(addr, data, slverr, cycle);
    if (slverr) pl_tb_report::error($sformatf("APB read of %h got PSLVERR", addr));
  endtask

  task automatic read64(input bit [11:0] addr_lo, output bit [63:0] data);
    bit [31:0] lo;
    bit [31:0] hi;
    read_ok(addr_lo, lo);
    read_ok(addr_lo + 12'h4, hi);
    data = {hi, lo};
  endtask

endclass
