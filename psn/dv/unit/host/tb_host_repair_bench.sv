// Host test bench with the repair controller, on a ring that can lose words
module tb_host_repair_bench #(
    parameter int unsigned W = 16
) (
    output bit o_done,
    output int o_errors,
    output int o_checks
);

  import psn_pkg::*;

  localparam int unsigned MAX_LAT = 40;
  localparam int unsigned RING_LAT = 12;
  localparam int unsigned ENUM_WORDS = 64 / W;
  localparam int unsigned TIMEOUT_CYCLES = 20000;

  typedef logic [W:0] word_t;  // {sof, data}

  logic clk = 1'b0;
  always #5 clk = ~clk;
  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT ports
  logic rst_n;
  logic tp_vld;
  logic tp_sof;
  logic [W-1:0] tp_data;
  logic o_tp_vld;
  logic o_tp_sof;
  logic [W-1:0] o_tp_data;
  logic ring_out_vld;
  logic ring_out_sof;
  logic [W-1:0] ring_out_data;
  logic ring_in_vld;
  logic ring_in_sof;
  logic [W-1:0] ring_in_data;
  logic st_tready;
  logic sr_tvalid;
  logic [W-1:0] sr_tdata;
  logic sr_tuser;
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic fuse_req;
  logic [7:0] fuse_addr;
  logic repair_fail;
  logic irq;

  psn_host_top #(
      .W               (W),
      .REPAIR_EN       (1'b1),
      .MAX_RING_LATENCY(MAX_LAT)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tp_vld     (tp_vld),
      .i_tp_sof     (tp_sof),
      .i_tp_data    (tp_data),
      .o_tp_vld     (o_tp_vld),
      .o_tp_sof     (o_tp_sof),
      .o_tp_data    (o_tp_data),
      .o_ring_vld   (ring_out_vld),
      .o_ring_sof   (ring_out_sof),
      .o_ring_data  (ring_out_data),
      .i_ring_vld   (ring_in_vld),
      .i_ring_sof   (ring_in_sof),
      .i_ring_data  (ring_in_data),
      .i_st_tvalid  (1'b0),
      .o_st_tready  (st_tready),
      .i_st_tdata   ('0),
      .i_st_tuser   (1'b0),
      .o_sr_tvalid  (sr_tvalid),
      .i_sr_tready  (1'b1),
      .o_sr_tdata   (sr_tdata),
      .o_sr_tuser   (sr_tuser),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_fuse_req   (fuse_req),
      .o_fuse_addr  (fuse_addr),
      .i_fuse_ack   (1'b0),
      .i_fuse_data  (32'd0),
      .i_repair_auto(1'b0),
      .o_repair_fail(repair_fail),
      .o_irq        (irq)
  );

  // Checking
  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR W=%0d repair bench cycle %0d: %s", W, cycle, what);
      if (errors > 30) $fatal(1, "TEST FAILED: too many errors");
    end
  endfunction

  // Ring model
  // A plain delay line without nodes. While ring_lose is set, every admitted word is lost.
  bit ring_lose = 0;
  word_t ring_line[longint];
  longint admit_cycle[$];
  word_t admit_word[$];
  word_t pin_sent[longint];
  word_t expect_pins[longint];

  always @(negedge clk) begin
    if (ring_out_vld) begin
      automatic word_t word = {ring_out_sof, ring_out_data};
      admit_cycle.push_back(cycle);
      admit_word.push_back(word);
      if (!ring_lose) ring_line[cycle+longint'(RING_LAT)] = word;
      if (pin_sent.exists(cycle - 2) && !ring_lose)
        expect_pins[cycle+longint'(RING_LAT)+1] = pin_sent[cycle-2];
    end
    check(ring_out_vld || (!ring_out_sof && ring_out_data == '0), "idle ring word not zero");
  end

  always @(posedge clk) begin
    #1;
    if (ring_line.exists(cycle)) begin
      ring_in_vld  = 1'b1;
      ring_in_sof  = ring_line[cycle][W];
      ring_in_data = ring_line[cycle][W-1:0];
      ring_line.delete(cycle);
    end else begin
      ring_in_vld  = 1'b0;
      ring_in_sof  = 1'b0;
      ring_in_data = '0;
    end
  end

  // Pins
  word_t pin_queue[$];
  always @(posedge clk) begin
    #1;
    if (pin_queue.size() != 0) begin
      automatic word_t word = pin_queue.pop_front();
      tp_vld = 1'b1;
      tp_sof = word[W];
      tp_data = word[W-1:0];
      pin_sent[cycle] = word;
    end else begin
      tp_vld  = 1'b0;
      tp_sof  = 1'b0;
      tp_data = '0;
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_pins.exists(cycle)) begin
        check(o_tp_vld && {o_tp_sof, o_tp_data} == expect_pins[cycle], $sformatf(
              "pin return %0d %h, expected %h", o_tp_vld, {o_tp_sof, o_tp_data}, expect_pins[cycle]
              ));
        expect_pins.delete(cycle);
      end else begin
        check(!o_tp_vld, $sformatf("unexpected pin return %h", {o_tp_sof, o_tp_data}));
      end
    end
  end

  // First cycles of o_repair_fail and o_irq high
  longint fail_rise = -1;
  longint irq_rise = -1;
  always @(negedge clk) begin
    if (rst_n && repair_fail && fail_rise < 0) fail_rise = cycle;
    if (rst_n && irq && irq_rise < 0) irq_rise = cycle;
  end

  `include "tb_host_apb.svh"

  // A read whose access phase is in cycle at
  task automatic expect_reg_at(input longint at, input logic [11:0] addr, input logic [31:0] mask,
                               input logic [31:0] expected, input string what);
    logic [31:0] value;
    bit err;
    longint done_cycle;
    int waits;
    check(cycle < at, $sformatf("%s: cycle %0d already passed", what, at));
    while (cycle < at - 1) idle(1);
    apb(0, addr, 0, value, err, done_cycle, 4'hF, waits);
    check(done_cycle == at && !err && (value & mask) == expected, $sformatf(
          "%s: read %h in %0d, expected %h in %0d", what, value & mask, done_cycle, expected, at));
  endtask

  // Every output but o_ring is 0 from the first cycle of the reset
  task automatic host_reset(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    pin_queue = {};
    repeat (cycles) begin
      @(negedge clk);
      check(outputs_idle(), "host output not 0 in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
    expect_pins.delete();
    ring_line.delete();
  endtask

  function automatic logic [31:0] enum_header();
    logic [31:0] header = '0;
    header[3:0] = FRAME_ENUM;
    header[31]  = ^header[30:0];
    return header;
  endfunction

  longint command_cycle;
  longint enum_end;
  longint failed;
  longint last_flush;
  int unsigned pins_after = 0;
  int unsigned enum_first;
  logic [31:0] value;
  bit err;
  int waits;

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    tp_vld = 1'b0;
    tp_sof = 1'b0;
    tp_data = '0;
    ring_in_vld = 1'b0;
    ring_in_sof = 1'b0;
    ring_in_data = '0;

    // Reset and the first flush
    host_reset(4);
    idle(MAX_LAT + 8);
    expect_reg(HREG_STATUS, 32'hFF, 32'h0, "idle after the first flush");
    expect_reg(HREG_REPAIR_STATUS, 32'hFFFF_FFFF, 32'h0, "REPAIR_STATUS after reset");
    write_reg(HREG_IRQ_ENABLE, 32'h1 << IRQ_REPAIR_ERR);

    // Readback whose ENUM is lost in the ring
    ring_lose  = 1;
    enum_first = admit_cycle.size();
    apb(1, HREG_REPAIR_CMD, 32'h2, value, err, command_cycle, 4'hF, waits);
    check(!err, "REPAIR_CMD refused");
    while (admit_cycle.size() < enum_first + ENUM_WORDS && cycle < command_cycle + 100) idle(1);
    check(admit_cycle.size() == enum_first + ENUM_WORDS, "controller sent no ENUM");
    if (admit_cycle.size() == enum_first + ENUM_WORDS) begin
      automatic logic [63:0] frame = '0;
      for (int i = 0; i < int'(ENUM_WORDS); i++) begin
        frame[i*W+:W] = admit_word[enum_first+i][W-1:0];
        check(admit_word[enum_first+i][W] == (i == 0), "ENUM sof");
        check(i == 0 || admit_cycle[enum_first+i] == admit_cycle[enum_first+i-1] + 1,
              "ENUM words not back to back");
      end
      check(frame[3:0] == FRAME_ENUM && ~^frame[31:0], $sformatf("ENUM header %h", frame[31:0]));
      enum_end = admit_cycle[enum_first+ENUM_WORDS-1];
    end
    failed = enum_end + 2 * longint'(MAX_LAT) + 2;
    expect_reg_at(failed - 10, HREG_REPAIR_STATUS, 32'h3, 32'(REPAIR_RUNNING),
                  "run waiting for its ENUM");

    // The host admits nothing from the cycle of the failure and flushes from the next one. Pin
    // words are offered throughout, so a word sent in the cycle before the last flushing cycle is
    // the first one admitted.
    ring_lose  = 0;
    last_flush = failed + longint'(MAX_LAT);
    while (cycle < failed - 2) idle(1);
    for (int i = 0; i < int'(MAX_LAT) + 8; i++) pin_queue.push_back({1'b0, W'(16'h6A00 + i)});
    expect_reg_at(failed + 1, HREG_STATUS, 32'h8, 32'h8, "FLUSHING after the lost return");
    check(fail_rise == failed, $sformatf(
          "o_repair_fail high from %0d, expected %0d", fail_rise, failed));
    check(irq_rise == failed + 1, $sformatf(
          "REPAIR_ERR interrupt from %0d, expected %0d", irq_rise, failed + 1));
    expect_reg(HREG_REPAIR_STATUS, 32'hFFFF_FF07, {16'd0, RERR_RETURN_LOST, 6'd0, REPAIR_FAILED},
               "REPAIR_STATUS after the lost return");
    expect_reg(HREG_IRQ_STATUS, 32'h1 << IRQ_REPAIR_ERR, 32'h1 << IRQ_REPAIR_ERR,
               "REPAIR_ERR raised");
    expect_reg_at(last_flush, HREG_STATUS, 32'h8, 32'h8, "FLUSHING in the last flushing cycle");
    wait (pin_queue.size() == 0);
    idle(RING_LAT + 4);
    foreach (admit_cycle[i]) begin
      if (i >= enum_first + ENUM_WORDS) begin
        check(admit_cycle[i] > last_flush, $sformatf(
              "word admitted in %0d, flush until %0d", admit_cycle[i], last_flush));
      end
    end
    foreach (pin_sent[sent]) if (sent >= last_flush - 1) pins_after++;
    check(admit_cycle.size() == enum_first + ENUM_WORDS + pins_after && pins_after >= 4, $sformatf(
          "%0d pin words admitted after the flush, expected %0d",
          admit_cycle.size() - enum_first - ENUM_WORDS,
          pins_after
          ));
    if (admit_cycle.size() > enum_first + ENUM_WORDS) begin
      check(admit_cycle[enum_first+ENUM_WORDS] == last_flush + 1, $sformatf(
            "first pin word admitted in %0d, last flushing cycle %0d",
            admit_cycle[enum_first+ENUM_WORDS],
            last_flush
            ));
    end
    expect_reg(HREG_STATUS, 32'hFF, 32'h0, "pins own the ring after the failed run");
    expect_reg(HREG_ERR, 32'h40, 32'h40, "PIN_IGNORED during the flush");
    write_reg(HREG_ERR, 32'hFF);

    // No stale route tag is left, so an ENUM from the pins returns to the pins
    begin
      automatic logic [31:0] header = enum_header();
      for (int i = 0; i < int'(32 / W); i++) pin_queue.push_back({i == 0, header[i*W+:W]});
      for (int i = 0; i < int'(32 / W); i++) pin_queue.push_back({1'b0, W'(0)});
    end
    idle(RING_LAT + 10);
    check(expect_pins.size() == 0, "pin returns missing after the flush");
    expect_reg(HREG_ENUM, 32'h0001_FF3F, {15'd0, 1'b1, 8'(RING_LAT), 2'd0, 6'd0},
               "ENUM from the pins after the failed run");
    expect_reg(HREG_ERR, 32'hFF, 32'h0, "no error from the pin ENUM");

    // A reset with the failure and its interrupt pending
    check(repair_fail && irq, "failure outputs before the reset");
    host_reset(3);
    idle(MAX_LAT + 8);
    expect_reg(HREG_REPAIR_STATUS, 32'hFFFF_FFFF, 32'h0, "REPAIR_STATUS after the second reset");

    $display("W=%0d repair: checks %0d, errors %0d", W, checks, errors);
    o_done = 1'b1;
  end

  assign o_errors = errors;
  assign o_checks = checks;

  // Time-out
  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES) $fatal(1, "TEST FAILED: time-out");
  end

endmodule
