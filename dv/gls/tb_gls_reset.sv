// Gate-level reset from unknown state: every control output must be known once reset is applied
`timescale 1ps / 1ps

module tb_gls_reset
  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
;

  localparam int unsigned CLK_PERIOD_PS = 3125;
  localparam int unsigned TCK_PERIOD_PS = 25000;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TCK_RESET_CYCLES = 2;
  localparam int unsigned CHECK_CYCLES = 200;

  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_n;
  logic trst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [DATA_W-1:0] pwdata;
  logic [DATA_W/8-1:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [DATA_W-1:0] prdata;
  logic pslverr;

  logic tdr_select;
  logic tdr_capture;
  logic tdr_shift;
  logic tdr_update;
  logic tdi;
  logic tdo;

  logic [NUM_CHANNELS-1:0] chan_in;
  logic chan_in_strobe;
  logic [1:0] chan_in_kind;
  logic [NUM_CHANNELS-1:0] chan_out;
  logic chan_out_valid;

  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;

  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] hold_update;
  logic [NUM_DOMAINS-1:0] clk_gate_en;
  logic done;
  logic pass;
  logic fail;
  logic irq;
  logic sig_valid;
  logic [CKPT_IDX_W-1:0] sig_index;
  logic [MISR_WIDTH-1:0] sig_value;

  always #(CLK_PERIOD_PS / 2) clk = !clk;
  always #(TCK_PERIOD_PS / 2) tck = !tck;

  pl_lbist_top u_dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_psel(psel),
      .i_penable(penable),
      .i_pwrite(pwrite),
      .i_paddr(paddr),
      .i_pwdata(pwdata),
      .i_pstrb(pstrb),
      .i_pprot(pprot),
      .o_pready(pready),
      .o_prdata(prdata),
      .o_pslverr(pslverr),
      .i_tck(tck),
      .i_trst_n(trst_n),
      .i_tdr_select(tdr_select),
      .i_tdr_capture(tdr_capture),
      .i_tdr_shift(tdr_shift),
      .i_tdr_update(tdr_update),
      .i_tdi(tdi),
      .o_tdo(tdo),
      .i_chan_in(chan_in),
      .o_chan_in_strobe(chan_in_strobe),
      .o_chan_in_kind(chan_in_kind),
      .o_chan_out(chan_out),
      .o_chan_out_valid(chan_out_valid),
      .o_chain_si(chain_si),
      .i_chain_so(chain_so),
      .o_scan_en(scan_en),
      .o_hold_update(hold_update),
      .o_clk_gate_en(clk_gate_en),
      .o_done(done),
      .o_pass(pass),
      .o_fail(fail),
      .o_irq(irq),
      .o_sig_valid(sig_valid),
      .o_sig_index(sig_index),
      .o_sig_value(sig_value)
  );

  // Control outputs in one vector, with a name per bit group for the messages
  localparam int unsigned CONTROL_W = 3 * NUM_DOMAINS + 10;
  logic [CONTROL_W-1:0] controls;
  assign controls = {
    scan_en,
    hold_update,
    clk_gate_en,
    pready,
    pslverr,
    done,
    pass,
    fail,
    irq,
    sig_valid,
    chan_in_strobe,
    chan_out_valid,
    tdo
  };

  int errors = 0;
  int checks = 0;

  task automatic check_known(input string when);
    checks++;
    if ($isunknown(controls)) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "ERROR %s at %0t ps: scan_en %b hold_update %b clk_gate_en %b pready %b pslverr %b",
            when, $time, scan_en, hold_update, clk_gate_en, pready, pslverr);
        $display("  done %b pass %b fail %b irq %b sig_valid %b chan_in_strobe %b", done, pass,
                 fail, irq, sig_valid, chan_in_strobe);
        $display("  chan_out_valid %b tdo %b", chan_out_valid, tdo);
      end
    end
  endtask

  // Data outputs are reported but not judged
  task automatic report_data;
    int unknown_bits;
    unknown_bits = 0;
    for (int i = 0; i < DATA_W; i++) unknown_bits += $isunknown(prdata[i]);
    for (int i = 0; i < NUM_CHAINS; i++) unknown_bits += $isunknown(chain_si[i]);
    for (int i = 0; i < NUM_CHANNELS; i++) unknown_bits += $isunknown(chan_out[i]);
    for (int i = 0; i < MISR_WIDTH; i++) unknown_bits += $isunknown(sig_value[i]);
    for (int i = 0; i < CKPT_IDX_W; i++) unknown_bits += $isunknown(sig_index[i]);
    for (int i = 0; i < 2; i++) unknown_bits += $isunknown(chan_in_kind[i]);
    $display("data outputs: %0d unknown bits after reset", unknown_bits);
  endtask

  initial begin
    // Idle inputs, both resets asserted
    rst_n = 1'b0;
    trst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    tdr_select = 1'b0;
    tdr_capture = 1'b0;
    tdr_shift = 1'b0;
    tdr_update = 1'b0;
    tdi = 1'b0;
    chan_in = '0;
    chain_so = '0;

    // The TCK side resets on its own clock, so we hold both resets over its cycles
    repeat (TCK_RESET_CYCLES) @(negedge tck);
    @(negedge clk);
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    trst_n = 1'b1;
    rst_n  = 1'b1;

    // Released, inputs still idle
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known($sformatf("cycle %0d after reset", cycle));
    end
    report_data();

    if (errors == 0 && checks == CHECK_CYCLES + 1) begin
      $display("%0d checks of %0d control outputs, all known", checks, CONTROL_W);
      $display("TEST PASSED");
      $finish;
    end
    $display("%0d of %0d checks found unknown control outputs", errors, checks);
    $display("TEST FAILED");
    $fatal(1, "unknown control outputs");
  end

endmodule
