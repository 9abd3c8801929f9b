// APB driver and reset check shared by the host test benches, included in the bench module

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, output longint done_cycle,
                     input logic [3:0] strobe = 4'hF, output int waits);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strobe;
    waits = 0;
    @(posedge clk);
    #1 penable = 1'b1;
    forever begin
      @(negedge clk);
      if (pready) break;
      waits++;
      @(posedge clk);
      #1;
    end
    rdata = prdata;
    err = pslverr;
    done_cycle = cycle;
    @(posedge clk);
    #1 psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    logic [31:0] rdata;
    bit err;
    longint done_cycle;
    int waits;
    apb(1, addr, data, rdata, err, done_cycle, 4'hF, waits);
    check(err == expect_err, $sformatf("write %h: pslverr %0d", addr, err));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] value,
                          input bit expect_err = 0);
    bit err;
    longint done_cycle;
    int waits;
    apb(0, addr, 0, value, err, done_cycle, 4'hF, waits);
    check(err == expect_err, $sformatf("read %h: pslverr %0d", addr, err));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] mask,
                            input logic [31:0] expected, input string what);
    logic [31:0] value;
    read_reg(addr, value);
    check((value & mask) == expected, $sformatf(
          "%s: read %h, expected %h", what, value & mask, expected));
  endtask

  task automatic idle(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Every output but o_ring is 0 in reset
  function automatic bit outputs_idle();
    return !o_tp_vld && !o_tp_sof && o_tp_data == '0 && !st_tready && !sr_tvalid &&
        sr_tdata == '0 && !sr_tuser && !pready && prdata == '0 && !pslverr && !fuse_req &&
        fuse_addr == '0 && !repair_fail && !irq;
  endfunction
