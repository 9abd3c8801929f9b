// TAP side of the test data register, held idle

class pl_tb_tap_stub;

  virtual pl_tb_tdr_if vif;

  function new(virtual pl_tb_tdr_if vif);
    this.vif = vif;
  endfunction

  task automatic idle();
    vif.select = 1'b0;
    vif.capture = 1'b0;
    vif.shift = 1'b0;
    vif.update = 1'b0;
    vif.tdi = 1'b0;
  endtask

  // TRST at power-on, as the chip's TAP controller gives it
  task automatic tap_reset();
    vif.trst_n = 1'b0;
    repeat (3) @(negedge vif.tck);
    vif.trst_n = 1'b1;
  endtask

  // Capture-DR, 47 Shift-DR cycles and Update-DR on the falling edges of TCK
  task automatic scan(input bit [TDR_WIDTH-1:0] request, output bit [TDR_WIDTH-1:0] response);
    @(negedge vif.tck);
    vif.select  = 1'b1;
    vif.capture = 1'b1;
    @(negedge vif.tck);
    vif.capture = 1'b0;
    vif.shift   = 1'b1;
    for (int i = 0; i < TDR_WIDTH; i++) begin
      vif.tdi = request[i];
      @(posedge vif.tck);
      response[i] = vif.tdo;
      @(negedge vif.tck);
    end
    vif.shift  = 1'b0;
    vif.update = 1'b1;
    @(negedge vif.tck);
    vif.update = 1'b0;
    vif.select = 1'b0;
  endtask

endclass
