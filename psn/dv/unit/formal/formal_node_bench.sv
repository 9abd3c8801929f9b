// Random frames into the scan-node proof harness, with its assertions and SVA twins running
module formal_node_bench
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned N_CH = 8,
    parameter int unsigned CHECKS = 1,
    parameter int unsigned EPISODES = 120
) (
    input  logic clk,
    output bit   done,
    output int   unexercised
);

  localparam int unsigned NUM_COUNTS = 13;
  localparam int NO_ADDR = -1;

  logic            rst_n = 1'b0;
  logic            vld = 1'b0;
  logic            sof = 1'b0;
  logic [   W-1:0] data = '0;
  logic [N_CH-1:0] so = '0;
  logic            cap_ack = 1'b0;

  psn_formal_node #(
      .W     (W),
      .N_CH  (N_CH),
      .CHECKS(CHECKS)
  ) u_harness (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_bus_vld (vld),
      .i_bus_sof (sof),
      .i_bus_data(data),
      .i_so      (so),
      .i_cap_ack (cap_ack)
  );

  // Node state as the stimulus last set it
  int node_addr;
  int offset;
  int n_si;
  int n_so;
  int resp;
  int settle;
  bit handshake;
  int gap_percent;
  int reset_odds;

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Bus words
  task automatic next_cycle();
    @(negedge clk);
    rst_n = reset_odds == 0 || $urandom_range(1, reset_odds) != 1;
    so = N_CH'({$urandom(), $urandom()});
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) begin
      next_cycle();
      vld  = 1'b0;
      sof  = chance(10);
      data = chance(25) ? W'($urandom()) : '0;
    end
  endtask

  task automatic put_word(input logic first, input logic [W-1:0] word);
    next_cycle();
    vld  = 1'b1;
    sof  = first;
    data = word;
    if (chance(gap_percent)) idle($urandom_range(1, 3));
  endtask

  // A frame as bits, first bit first, cut after cut_words words when cut_words is not negative
  task automatic send(input logic bits[$], input int cut_words);
    int words;
    logic [W-1:0] word;
    words = (bits.size() + W - 1) / W;
    if (cut_words >= 0 && cut_words < words) words = cut_words;
    for (int i = 0; i < words; i++) begin
      word = '0;
      for (int b = 0; b < W; b++) if (i * W + b < bits.size()) word[b] = bits[i*W+b];
      put_word(i == 0, word);
    end
  endtask

  function automatic void push_bits(inout logic bits[$], input logic [63:0] value, input int count);
    for (int i = 0; i < count; i++) bits.push_back(value[i]);
  endfunction

  // Headers with their parity, wrong on request
  function automatic logic [63:0] short_header(input frame_type_e kind, input int addr,
                                               input int field, input bit bad);
    logic [63:0] header;
    header = '0;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = kind;
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = HDR_ADDR_W'(addr);
    header[HDR_GAP_LSB+:HDR_GAP_W] = HDR_GAP_W'(field);
    header[HDR_PARITY_BIT] = ^header[30:0] ^ bad;
    return header;
  endfunction

  task automatic send_short(input frame_type_e kind, input int addr, input int field,
                            input bit has_word, input logic [31:0] word);
    logic bits[$];
    push_bits(bits, short_header(kind, addr, field, chance(2)), HDR_BITS);
    if (has_word) push_bits(bits, 64'(word), WORD_BITS);
    send(bits, chance(3) ? $urandom_range(1, has_word ? 3 : 1) : -1);
  endtask

  task automatic send_write(input int addr, input logic [REG_IDX_W-1:0] index,
                            input logic [31:0] value);
    send_short(FRAME_WRITE, addr, int'(index), 1'b1, value);
  endtask

  task automatic send_load(input int addr, input int k, input int p);
    logic [63:0] header;
    logic bits[$];
    header = '0;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = FRAME_LOAD;
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = HDR_ADDR_W'(addr);
    header[HDR_FIRST_BIT] = chance(30);
    header[HDR_LAST_BIT] = chance(30);
    header[HDR_K_LSB+:HDR_K_W] = HDR_K_W'(k);
    header[HDR_P_LSB+:HDR_P_W] = HDR_P_W'(p);
    header[LOAD_HDR_PARITY_BIT] = ^header[62:0] ^ chance(2);
    push_bits(bits, header, LOAD_HDR_BITS);
    for (int i = 0; i < k * p; i++) bits.push_back(1'($urandom()));
    send(bits, chance(8) ? $urandom_range(1, (bits.size() + W - 1) / W) : -1);
  endtask

  // Own address, broadcast or another node
  function automatic int target();
    int pick;
    pick = $urandom_range(0, 9);
    if (pick < 6 && node_addr != NO_ADDR) return node_addr;
    if (pick < 8 || node_addr == NO_ADDR) return int'(ADDR_BROADCAST);
    return $urandom_range(0, 62);
  endfunction

  task automatic enumerate();
    int count;
    unique case ($urandom_range(
        0, 9
    ))
      0: count = 61;
      1: count = $urandom_range(62, 63);
      2: count = $urandom_range(0, 61);
      default: count = $urandom_range(0, 5);
    endcase
    node_addr = count <= 61 ? count : NO_ADDR;
    send_short(FRAME_ENUM, $urandom_range(0, 63), 0, 1'b1, {26'($urandom()), 6'(count)});
  endtask

  task automatic configure();
    offset = $urandom_range(0, 12);
    n_si   = $urandom_range(1, N_CH);
    n_so   = $urandom_range(0, N_CH);
    resp   = $urandom_range(0, 2);
    if (chance(5)) n_si = chance(50) ? 0 : $urandom_range(N_CH + 1, 31);
    if (chance(3)) resp = 3;
    settle = $urandom_range(0, 7);
    handshake = chance(30);
    send_write(target(), NREG_SLICE,
               32'(offset) | 32'(n_si) << SLICE_NSI_LSB | 32'(n_so) << SLICE_NSO_LSB);
    send_write(target(), NREG_MODE,
               32'(resp) | 32'(handshake) << MODE_CAP_HS_BIT | 32'(settle) << MODE_SETTLE_LSB);
  endtask

  // Test mode and enable, then the refusal window, cut short now and then
  task automatic enter_test_mode();
    send_write(target(), NREG_CTRL, chance(90) ? 32'd3 : 32'd1);
    idle(chance(85) ? MUX_SETTLE_DEFAULT + 3 + settle + $urandom_range(0, 4) : $urandom_range(
         0, MUX_SETTLE_DEFAULT));
  endtask

  task automatic load();
    int slice;
    int least;
    int p;
    slice = n_si + (resp == 1 ? 2 * n_so : resp == 2 ? n_so : 0);
    least = offset + slice > int'(W) ? offset + slice : int'(W);
    if (resp == 2 && least < 3 * int'(W) - 1) least = 3 * int'(W) - 1;
    p = least + $urandom_range(0, 10);
    if (chance(6)) p = $urandom_range(1, least);
    send_load(target(), chance(85) ? $urandom_range(1, 4) : $urandom_range(5, 9), p);
    idle($urandom_range(0, 3));
  endtask

  // Gap at or above the least capture length mostly, then wait about that long
  task automatic capture();
    int least;
    int gap;
    least = handshake ? 2 * settle + 2 * int'(MUX_SETTLE_DEFAULT) + 9 : 2 * settle + 1;
    gap   = chance(90) ? least + $urandom_range(0, 12) : $urandom_range(0, least);
    send_short(chance(85) ? FRAME_CAPTURE : FRAME_RESET, $urandom_range(0, 63), gap, 1'b0, '0);
    idle(chance(85) ? gap + $urandom_range(0, 8) : $urandom_range(0, gap));
  endtask

  task automatic junk();
    unique case ($urandom_range(
        0, 2
    ))
      0: put_word(1'b0, W'($urandom()));
      1:
      send_short(frame_type_e'($urandom_range(7, 15)), target(), $urandom(), chance(50),
                 $urandom());
      default: put_word(1'b1, W'($urandom()));
    endcase
  endtask

  task automatic operation();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50) load();
    else if (pick < 66) capture();
    else if (pick < 76) send_short(FRAME_READ, target(), $urandom_range(0, 9), 1'b1, $urandom());
    else if (pick < 82) configure();
    else if (pick < 85) send_write(target(), NREG_STATUS, chance(50) ? '1 : $urandom());
    else if (pick < 88) send_write(target(), NREG_FAIL_COUNT, $urandom());
    else if (pick < 91) junk();
    else if (pick < 94) enumerate();
    else if (pick < 97) begin
      send_write(target(), NREG_CTRL, $urandom_range(0, 2));
      idle($urandom_range(0, 20));
      enter_test_mode();
    end else idle($urandom_range(5, 40));
  endtask

  // Core clock controller: acknowledge a request after a delay, drop it soon after the request
  // drops, and now and then never answer so that the capture times out
  initial begin
    int delay;
    forever begin
      @(negedge clk);
      if (u_harness.cap_req) begin
        delay = chance(10) ? 1000 : $urandom_range(0, 6);
        while (u_harness.cap_req && delay > 0) begin
          @(negedge clk);
          delay--;
        end
        if (u_harness.cap_req) cap_ack = 1'b1;
        while (u_harness.cap_req) @(negedge clk);
        repeat ($urandom_range(0, 3)) @(negedge clk);
        cap_ack = 1'b0;
      end
    end
  end

  // Episodes, each from a reset
  initial begin
    node_addr   = NO_ADDR;
    reset_odds  = 0;
    gap_percent = 0;
    for (int episode = 0; episode < int'(EPISODES); episode++) begin
      reset_odds = 0;
      repeat ($urandom_range(
          1, 3
      )) begin
        next_cycle();
        rst_n = 1'b0;
        vld   = chance(50);
        sof   = chance(50);
        data  = W'($urandom());
      end
      idle(3);
      node_addr   = NO_ADDR;
      gap_percent = chance(50) ? 0 : $urandom_range(5, 40);
      reset_odds  = chance(30) ? 3000 : 0;
      enumerate();
      configure();
      enter_test_mode();
      repeat ($urandom_range(30, 60)) operation();
      idle(40);
    end
    done = 1'b1;
  end

  // Cycles in which each property was checked with its antecedent true
  string names[NUM_COUNTS] = '{
      "a_vld_sof_pass (word)",
      "a_idle_zero (idle)",
      "a_outside_slice (taken LOAD word)",
      "a_outside_slice (slice changed)",
      "a_outside_slice (READ answer)",
      "a_enum_count",
      "a_enum_address (address set)",
      "a_enum_address (address dropped)",
      "a_pulse_per_packet (pulse due)",
      "a_take_legal",
      "a_settle (shift pulse)",
      "a_settle (capture pulse)",
      "a_settle (handshake request)"
  };
  int unsigned counts[NUM_COUNTS];
  bit checked;
  bit addressed_r;
  bit requested_r;

  initial for (int i = 0; i < NUM_COUNTS; i++) counts[i] = 0;

  always @(posedge clk) begin
    checked = !u_harness.init_r && u_harness.rst_n && u_harness.checks_r;
    if (checked) begin
      if (u_harness.vld_r) counts[0]++;
      if (!u_harness.bus_vld) counts[1]++;
      if (u_harness.load_word_r) counts[2]++;
      if (u_harness.load_word_r && u_harness.bus_data != u_harness.data_r) counts[3]++;
      if (u_harness.allowed_r == '1 && u_harness.vld_r) counts[4]++;
      if (u_harness.enum_word_r) counts[5]++;
      if (u_harness.addr_vld_r && !addressed_r) counts[6]++;
      if (!u_harness.addr_vld_r && addressed_r) counts[7]++;
      if (u_harness.pulse_due_r) counts[8]++;
    end
    if (!u_harness.init_r && u_harness.rst_n) begin
      if (u_harness.load_take) counts[9]++;
      if (u_harness.pulse && u_harness.se) counts[10]++;
      if (u_harness.pulse && !u_harness.se) counts[11]++;
      if (u_harness.cap_req && !requested_r) counts[12]++;
    end
    addressed_r <= u_harness.addr_vld_r;
    requested_r <= u_harness.cap_req;
  end

  always @(posedge done) begin
    unexercised = 0;
    for (int i = 0; i < NUM_COUNTS; i++) begin
      $display("node W=%0d N_CH=%0d CHECKS=%0d  %-36s %0d", W, N_CH, CHECKS, names[i], counts[i]);
      if (counts[i] == 0) unexercised++;
    end
  end

endmodule
