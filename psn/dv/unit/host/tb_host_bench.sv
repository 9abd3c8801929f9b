// Host test bench of one bus width, with the ring closed by a delay line of a few model nodes
module tb_host_bench #(
    parameter int unsigned W = 16
) (
    output bit o_done,
    output int o_errors,
    output int o_checks
);

  import psn_pkg::*;

  localparam int unsigned MAX_LAT = 40;
  localparam int unsigned TIMEOUT_CYCLES = 200000;

  typedef logic [W:0] word_t;  // {sof, data}
  typedef word_t frame_t[$];

  typedef struct {
    word_t   word;
    longint  ring_cycle;
    source_e src;
  } expect_t;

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
  logic st_tvalid;
  logic st_tready;
  logic [W-1:0] st_tdata;
  logic st_tuser;
  logic sr_tvalid;
  logic sr_tready;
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
      .REPAIR_EN       (1'b0),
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
      .i_st_tvalid  (st_tvalid),
      .o_st_tready  (st_tready),
      .i_st_tdata   (st_tdata),
      .i_st_tuser   (st_tuser),
      .o_sr_tvalid  (sr_tvalid),
      .i_sr_tready  (sr_tready),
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
      .i_repair_auto(1'b1),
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
      $display("ERROR W=%0d cycle %0d: %s", W, cycle, what);
      if (errors > 30) $fatal(1, "TEST FAILED: too many errors");
    end
  endfunction

  // Frame building
  function automatic frame_t split(logic [63:0] header, int unsigned header_bits, logic payload[$]);
    frame_t frame;
    logic   bits  [$];
    for (int i = 0; i < int'(header_bits); i++) bits.push_back(header[i]);
    foreach (payload[i]) bits.push_back(payload[i]);
    while (bits.size() % W != 0) bits.push_back(1'b0);
    for (int word = 0; word < bits.size() / W; word++) begin
      word_t value = '0;
      for (int b = 0; b < int'(W); b++) value[b] = bits[word*W+b];
      value[W] = (word == 0);
      frame.push_back(value);
    end
    return frame;
  endfunction

  function automatic logic [63:0] with_parity(logic [63:0] header, bit is_load);
    if (is_load) header[63] = ^header[62:0];
    else header[31] = ^header[30:0];
    return header;
  endfunction

  function automatic frame_t frame32(frame_type_e kind, int unsigned addr, int unsigned field,
                                     bit has_word, logic [31:0] value, bit bad_parity = 0);
    logic [63:0] header = '0;
    logic payload[$];
    header[3:0] = kind;
    header[9:4] = addr[5:0];
    header[25:10] = field[15:0];
    header = with_parity(header, 0);
    if (bad_parity) header[31] = !header[31];
    if (has_word) for (int i = 0; i < 32; i++) payload.push_back(value[i]);
    return split(header, 32, payload);
  endfunction

  function automatic frame_t enum_frame();
    return frame32(FRAME_ENUM, 0, 0, 1, 32'h0000_0000);
  endfunction

  function automatic frame_t write_frame(int unsigned addr, int unsigned register,
                                         logic [31:0] value);
    return frame32(FRAME_WRITE, addr, register, 1, value);
  endfunction

  function automatic frame_t read_frame(int unsigned addr, int unsigned register);
    return frame32(FRAME_READ, addr, register, 1, 32'h0);
  endfunction

  function automatic frame_t capture_frame(int unsigned gap);
    return frame32(FRAME_CAPTURE, 63, gap, 0, 32'h0);
  endfunction

  function automatic frame_t load_frame(int unsigned addr, int unsigned k, int unsigned p,
                                        int unsigned seed);
    logic [63:0] header = '0;
    logic payload[$];
    int unsigned state = seed | 1;
    header[3:0] = FRAME_LOAD;
    header[9:4] = addr[5:0];
    header[29:14] = k[15:0];
    header[43:32] = p[11:0];
    header = with_parity(header, 1);
    for (int i = 0; i < int'(k * p); i++) begin
      state = state * 1103515245 + 12345;
      payload.push_back(state[16]);
    end
    return split(header, 64, payload);
  endfunction

  // Ring model
  // Every node adds one cycle; the delay line carries the word to i_ring after ring_lat cycles.
  // The nodes' changes to ENUM count words and READ slots are applied as the word enters.
  int unsigned ring_lat = 12;
  int unsigned ring_nodes = 6;
  bit ring_enumerated = 0;
  word_t ring_line[longint];
  bit ring_line_vld[longint];

  // Ring-side frame decode
  bit rf_open = 0;
  int unsigned rf_index = 0;
  int unsigned rf_length = 0;
  logic [63:0] rf_header;
  bit rf_good = 0;

  function automatic logic [31:0] node_register(int unsigned addr, int unsigned register);
    if (register == 0) return {16'h5053, 8'd0, 8'd1};
    return 32'hA500_0000 | (addr << 8) | register;
  endfunction

  function automatic int unsigned header_words(logic [3:0] kind);
    return (kind == FRAME_LOAD) ? 64 / W : 32 / W;
  endfunction

  function automatic word_t ring_transform(word_t word);
    word_t result = word;
    if (word[W]) begin
      rf_open   = 1;
      rf_index  = 0;
      rf_header = '0;
      rf_good   = 0;
      rf_length = header_words(word[3:0]);
    end else if (!rf_open) begin
      return result;
    end
    if (rf_index < header_words(rf_header[3:0] | (rf_index == 0 ? word[3:0] : 4'd0))) begin
      rf_header[rf_index*W+:W] = word[W-1:0];
    end
    if (rf_index + 1 == header_words(rf_header[3:0])) begin
      logic [3:0] kind = rf_header[3:0];
      bit parity_ok = (kind == FRAME_LOAD) ? ~^rf_header : ~^rf_header[31:0];
      int unsigned k = rf_header[29:14];
      int unsigned p = rf_header[43:32];
      rf_good = parity_ok && kind >= 1 && kind <= 6 && !(kind == FRAME_LOAD && (k == 0 || p == 0));
      if (rf_good && kind inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ}) rf_length += 32 / W;
      if (rf_good && kind == FRAME_LOAD) rf_length += (k * p + W - 1) / W;
    end else if (rf_index >= header_words(rf_header[3:0]) && rf_good) begin
      int unsigned payload_word = rf_index - header_words(rf_header[3:0]);
      logic [3:0] kind = rf_header[3:0];
      int unsigned addr = rf_header[9:4];
      if (kind == FRAME_ENUM && payload_word == 0) begin
        int unsigned count = word[5:0];
        for (int node = 0; node < int'(ring_nodes); node++) count = (count <= 61) ? count + 1 : 63;
        result[5:0] = count[5:0];
        ring_enumerated = 1;
      end
      if (kind == FRAME_READ && ring_enumerated && addr < ring_nodes && addr < 62) begin
        logic [31:0] value = node_register(addr, rf_header[17:10]);
        result[W-1:0] = value[payload_word*W+:W];
      end
    end
    rf_index++;
    if (rf_index >= rf_length) rf_open = 0;
    return result;
  endfunction

  // Scoreboards
  expect_t expect_pins[$];
  expect_t expect_stream[$];
  expect_t expect_apb[$];
  word_t stream_taken[longint];
  word_t pin_sent[longint];
  word_t tx_written[$];
  bit pins_expected = 1;
  bit pins_strict = 1;
  bit exact_return = 0;
  int unsigned ring_drop = 0;
  int unsigned admitted_apb = 0;
  int unsigned popped_rx = 0;
  int unsigned max_apb_out = 0;
  int unsigned taken_stream = 0;
  int unsigned popped_stream = 0;
  int unsigned discarded_stream = 0;
  int unsigned admitted_count[3];
  longint last_admit[3] = '{-1, -1, -1};
  longint first_admit[3] = '{-1, -1, -1};
  longint admit_log_cycle[$];
  source_e admit_log_src[$];

  function automatic longint first_admit_after(source_e src, longint after);
    foreach (admit_log_cycle[i]) begin
      if (admit_log_src[i] == src && admit_log_cycle[i] > after) return admit_log_cycle[i];
    end
    return -1;
  endfunction

  // Drop the expected returns that a flush or reset will discard
  function automatic void discard_from(longint first_cycle);
    expect_t keep[$];
    foreach (expect_stream[i]) begin
      if (expect_stream[i].ring_cycle >= first_cycle) discarded_stream++;
      else keep.push_back(expect_stream[i]);
    end
    expect_stream = keep;
    keep = {};
    foreach (expect_apb[i]) begin
      if (expect_apb[i].ring_cycle >= first_cycle) admitted_apb--;
      else keep.push_back(expect_apb[i]);
    end
    expect_apb = keep;
    keep = {};
    foreach (expect_pins[i])
    if (expect_pins[i].ring_cycle < first_cycle) keep.push_back(expect_pins[i]);
    expect_pins = keep;
  endfunction

  // Monitor of o_ring, sampled in the middle of each cycle
  always @(negedge clk) begin
    if (ring_out_vld) begin
      automatic word_t word = {ring_out_sof, ring_out_data};
      expect_t entry;
      entry.ring_cycle = cycle + longint'(ring_lat);
      if (stream_taken.exists(cycle - 1)) begin
        entry.src = SRC_STREAM;
        check(word == stream_taken[cycle-1], $sformatf(
              "stream word taken in %0d admitted as %h, expected %h",
              cycle - 1,
              word,
              stream_taken[cycle-1]
              ));
      end else if (pins_expected && pin_sent.exists(cycle - 2)) begin
        entry.src = SRC_PINS;
        check(word == pin_sent[cycle-2], $sformatf(
              "pin word admitted as %h, expected %h", word, pin_sent[cycle-2]));
      end else begin
        entry.src = SRC_APB;
        check(tx_written.size() != 0, $sformatf("word %h admitted from no source", word));
        if (tx_written.size() != 0) begin
          automatic word_t expected = tx_written.pop_front();
          check(word == expected, $sformatf("TX word admitted as %h, expected %h", word, expected));
        end
        admitted_apb++;
        if (admitted_apb - popped_rx > max_apb_out) max_apb_out = admitted_apb - popped_rx;
        check(admitted_apb - popped_rx <= RX_DEPTH, "more APB words out than the RX FIFO holds");
      end
      admitted_count[entry.src]++;
      last_admit[entry.src] = cycle;
      if (first_admit[entry.src] < 0) first_admit[entry.src] = cycle;
      admit_log_cycle.push_back(cycle);
      admit_log_src.push_back(entry.src);
      entry.word = ring_transform(word);
      // A node in reset loses the word
      if (ring_drop != 0) begin
        ring_drop--;
      end else begin
        ring_line[entry.ring_cycle] = entry.word;
        ring_line_vld[entry.ring_cycle] = 1;
      end
      if (ring_line_vld.exists(entry.ring_cycle))
        case (entry.src)
          SRC_PINS: expect_pins.push_back(entry);
          SRC_STREAM: expect_stream.push_back(entry);
          default: expect_apb.push_back(entry);
        endcase
    end else begin
      check(!stream_taken.exists(cycle - 1), "stream word taken but not admitted");
      check(!(pins_expected && pins_strict && pin_sent.exists(cycle - 2
            ) && rst_n && !flushing_expected), "pin word not admitted");
    end
    check(ring_out_vld || (!ring_out_sof && ring_out_data == '0), "idle ring word not zero");
  end

  // Ring output
  always @(posedge clk) begin
    #1;
    if (ring_line_vld.exists(cycle)) begin
      ring_in_vld  = 1'b1;
      ring_in_sof  = ring_line[cycle][W];
      ring_in_data = ring_line[cycle][W-1:0];
      ring_line.delete(cycle);
      ring_line_vld.delete(cycle);
    end else begin
      ring_in_vld  = 1'b0;
      ring_in_sof  = 1'b0;
      ring_in_data = '0;
    end
  end

  // Pin returns, one cycle after the ring
  always @(negedge clk) begin
    if (o_tp_vld) begin
      check(expect_pins.size() != 0, $sformatf("unexpected pin return %h", {o_tp_sof, o_tp_data}));
      if (expect_pins.size() != 0) begin
        automatic expect_t entry = expect_pins.pop_front();
        check({o_tp_sof, o_tp_data} == entry.word && cycle == entry.ring_cycle + 1, $sformatf(
              "pin return %h in %0d, expected %h in %0d",
              {
                o_tp_sof, o_tp_data
              },
              cycle,
              entry.word,
              entry.ring_cycle + 1
              ));
      end
    end
  end

  // Pin driver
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

  // Stream source, with random pauses between words
  word_t stream_queue[$];
  int unsigned stream_idle_pct = 0;
  bit stream_hold = 0;
  always @(posedge clk) begin
    #1;
    if (!st_tvalid || stream_taken.exists(cycle - 1)) begin
      if (stream_queue.size() != 0 && !stream_hold && $urandom_range(99) >= stream_idle_pct) begin
        st_tvalid = 1'b1;
        st_tuser  = stream_queue[0][W];
        st_tdata  = stream_queue[0][W-1:0];
      end else begin
        st_tvalid = 1'b0;
        st_tuser  = 1'b0;
        st_tdata  = '0;
      end
    end
  end

  always @(negedge clk) begin
    if (st_tvalid && st_tready) begin
      stream_taken[cycle] = stream_queue.pop_front();
      taken_stream++;
    end
  end

  // Stream sink
  int unsigned sink_ready_pct = 100;
  always @(posedge clk) begin
    #1;
    sr_tready = ($urandom_range(99) < sink_ready_pct);
  end

  always @(negedge clk) begin
    if (sr_tvalid && sr_tready) begin
      popped_stream++;
      check(expect_stream.size() != 0, "unexpected stream return");
      if (expect_stream.size() != 0) begin
        automatic expect_t entry = expect_stream.pop_front();
        check({sr_tuser, sr_tdata} == entry.word, $sformatf(
              "stream return %h, expected %h", {sr_tuser, sr_tdata}, entry.word));
        if (exact_return)
          check(cycle == entry.ring_cycle + 1, $sformatf(
                "stream return in %0d, on i_ring in %0d", cycle, entry.ring_cycle));
      end
    end
  end

  // Exact stream ready
  // In cycle c, tready is high when the stream owns the ring, no flush runs, c+1 is outside a
  // gap, and the words taken before c, less those popped or discarded, are below 128.
  bit stream_checked = 0;
  bit flushing_expected = 0;
  longint gap_start = -1;
  longint gap_end = -1;
  int used_before = 0;
  always @(posedge clk) begin
    used_before = int'(taken_stream) - int'(popped_stream) - int'(discarded_stream);
  end

  always @(negedge clk) begin
    if (stream_checked && rst_n) begin
      automatic
      bit
      expected = !flushing_expected && !(cycle > gap_start && cycle <= gap_end) &&
          (used_before < STREAM_RET_DEPTH);
      check(st_tready == expected, $sformatf(
            "tready %0d, expected %0d (used %0d)", st_tready, expected, used_before));
    end
  end

  // Gap of a CAPTURE or RESET taken from the stream
  int unsigned st_frame_index = 0;
  logic [31:0] st_header;
  always @(negedge clk) begin
    if (st_tvalid && st_tready) begin
      if (st_tuser) st_frame_index = 0;
      if (st_frame_index < 32 / W) st_header[st_frame_index*W+:W] = st_tdata;
      if (st_frame_index + 1 == 32 / W && st_header[3:0] inside {FRAME_CAPTURE, FRAME_RESET} &&
          ~^st_header && st_header[25:10] != 0)
      begin
        gap_start = cycle;
        gap_end   = cycle + longint'(st_header[25:10]);
      end
      st_frame_index++;
    end
  end

  `include "tb_host_apb.svh"

  // RX reads, checked against the returns of the APB source
  task automatic read_rx(int unsigned count);
    logic [31:0] value;
    repeat (count) begin
      read_reg(HREG_RX_DATA, value);
      popped_rx++;
      check(expect_apb.size() != 0, "RX word without an APB frame");
      if (expect_apb.size() != 0) begin
        expect_t entry = expect_apb.pop_front();
        check(value == 32'(entry.word[W-1:0]), $sformatf(
              "RX word %h, expected %h", value, entry.word[W-1:0]));
      end
    end
  endtask

  task automatic push_tx(frame_t frame);
    foreach (frame[i]) begin
      write_reg(frame[i][W] ? HREG_TX_DATA_SOF : HREG_TX_DATA, 32'(frame[i][W-1:0]));
      tx_written.push_back(frame[i]);
    end
  endtask

  task automatic wait_rx_level(int unsigned level);
    logic [31:0] value;
    for (int i = 0; i < 400; i++) begin
      read_reg(HREG_FIFO_STATUS, value);
      if (value[7:0] >= level) return;
    end
    check(0, $sformatf("RX level never reached %0d", level));
  endtask

  task automatic wait_stream_done();
    for (int i = 0; i < 20000; i++) begin
      if (stream_queue.size() == 0 && expect_stream.size() == 0) return;
      idle(1);
    end
    check(0, "stream traffic did not finish");
  endtask

  task automatic wait_stream_idle();
    for (int i = 0; i < 20000; i++) begin
      if (expect_stream.size() == 0) return;
      idle(1);
    end
    check(0, "stream returns did not finish");
  endtask

  task automatic host_reset(int unsigned cycles);
    @(posedge clk);
    #1 rst_n = 1'b0;
    // The ring output is a register, so the word taken in the last cycle before the reset is
    // still on o_ring in its first cycle
    @(negedge clk);
    check(outputs_idle(), "host output not 0 in the first reset cycle");
    @(posedge clk);
    #1;
    discard_from(cycle);
    expect_apb = {};
    expect_stream = {};
    expect_pins = {};
    tx_written = {};
    admitted_apb = 0;
    popped_rx = 0;
    taken_stream = 0;
    popped_stream = 0;
    discarded_stream = 0;
    flushing_expected = 1;
    pins_expected = 0;
    stream_checked = 0;
    stream_queue = {};
    st_tvalid = 1'b0;
    st_tuser = 1'b0;
    st_tdata = '0;
    pin_queue = {};
    repeat (cycles - 1) begin
      @(negedge clk);
      check(outputs_idle() && !ring_out_vld, "host output not 0 in reset");
      @(posedge clk);
      #1;
    end
    rst_n = 1'b1;
  endtask

  // Last flushing cycle of a flush whose first cycle is first: MAX_LAT idle cycles on i_ring
  function automatic longint flush_end(longint first);
    longint last_end = first + MAX_LAT - 1;
    foreach (ring_line[ring_cycle]) begin
      if (ring_cycle >= first && ring_cycle + MAX_LAT > last_end) last_end = ring_cycle + MAX_LAT;
    end
    return last_end;
  endfunction

  // Pin words sent around the end of a flush: a word is admitted two cycles after it was sent
  // when that cycle is past the flush, so the first one was sent in the cycle before the last
  // flushing cycle
  task automatic probe_flush_end(longint last_flush);
    int unsigned admitted_before = admitted_count[SRC_PINS];
    int unsigned expected = 0;
    while (cycle < last_flush - 4) idle(1);
    for (int i = 0; i < 8; i++) pin_queue.push_back({1'b0, W'(16'h7100 + i)});
    wait (cycle == last_flush);
    #1 pins_expected = 1;
    idle(1);
    flushing_expected = 0;
    idle(10);
    foreach (pin_sent[sent_cycle]) if (sent_cycle >= last_flush - 1) expected++;
    check(admitted_count[SRC_PINS] - admitted_before == expected && expected >= 4, $sformatf(
          "pins admitted %0d words after the flush, expected %0d",
          admitted_count[SRC_PINS] - admitted_before,
          expected
          ));
    write_reg(HREG_ERR, 32'hFF);
    idle(ring_lat + 4);
    expect_pins = {};
  endtask

  // APB accesses of the stimulus
  logic [31:0] value;
  longint done_cycle;
  bit err;
  int waits;
  longint release_cycle;
  longint flush_cycle;
  longint last_stream_admit;
  longint first_apb_admit;
  int unsigned expected_pins;

  initial begin
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    tp_vld = 1'b0;
    st_tvalid = 1'b0;
    st_tuser = 1'b0;
    st_tdata = '0;
    sr_tready = 1'b0;
    ring_in_vld = 1'b0;
    ring_in_sof = 1'b0;
    ring_in_data = '0;
    flushing_expected = 1;

    // Reset, then a STATUS read whose access phase is the first cycle out of reset
    host_reset(4);
    release_cycle = cycle;
    idle(1);
    apb(0, HREG_STATUS, 0, value, err, done_cycle, 4'hF, waits);
    check(done_cycle == release_cycle + 2 && waits == 0, $sformatf(
          "first access after reset done in %0d, expected %0d", done_cycle, release_cycle + 2));
    check(value[HSTAT_FLUSHING] && value[1:0] == SRC_PINS, "not flushing after reset");

    // Flush length: the pins' words are dropped until MAX_RING_LATENCY idle cycles have passed,
    // counted from release + 2. The last flushing cycle is release + 1 + MAX_LAT.
    pins_expected = 0;
    while (cycle < release_cycle + MAX_LAT - 3) idle(1);
    for (int i = 0; i < 8; i++) begin
      automatic word_t word = {1'b0, W'(16'h7000 + i)};
      pin_queue.push_back(word);
    end
    wait (cycle == release_cycle + 1 + MAX_LAT);
    #1 pins_expected = 1;
    idle(1);
    flushing_expected = 0;
    idle(10);
    expected_pins = 0;
    foreach (pin_sent[sent_cycle]) if (sent_cycle >= release_cycle + MAX_LAT) expected_pins++;
    check(expected_pins == 6 && admitted_count[SRC_PINS] == expected_pins, $sformatf(
          "pins admitted %0d words after the flush, expected %0d",
          admitted_count[SRC_PINS],
          expected_pins
          ));
    expect_reg(HREG_ERR, 32'h0000_00FF, 32'h0000_0060, "PIN_IGNORED and FRAMING_ERR after flush");
    write_reg(HREG_ERR, 32'hFF);
    idle(30);
    expect_pins = {};
    write_reg(HREG_IRQ_STATUS, 32'hF);
    expect_reg(HREG_IRQ_STATUS, 32'hF, 32'h0, "IRQ_STATUS cleared");

    // ENUM from the pins
    begin
      automatic frame_t frame = enum_frame();
      foreach (frame[i]) pin_queue.push_back(frame[i]);
    end
    idle(ring_lat + 10);
    check(expect_pins.size() == 0, "ENUM did not return to the pins");
    expect_reg(HREG_ENUM, 32'h0001_FF3F, {15'd0, 1'b1, 8'(ring_lat), 2'd0, 6'(ring_nodes)},
               "ENUM result");
    expect_reg(HREG_IRQ_STATUS, 32'hF, 32'h1, "ENUM_DONE");
    expect_reg(HREG_ERR, 32'hFF, 32'h0, "no error after ENUM");

    // Registers
    expect_reg(HREG_ID, 32'hFFFF_FFFF, {8'h50, 8'(MAX_LAT), 7'd0, 1'b0, 8'(W)}, "ID");
    expect_reg(HREG_FUSE_TIMEOUT, 32'hFFFF_FFFF, 32'd1000, "FUSE_TIMEOUT reset value");
    write_reg(HREG_FUSE_TIMEOUT, 32'h0001_2345);
    expect_reg(HREG_FUSE_TIMEOUT, 32'hFFFF_FFFF, 32'h0000_2345, "FUSE_TIMEOUT");
    write_reg(HREG_ID, 32'h1, 1);
    write_reg(HREG_STATUS, 32'h1, 1);
    write_reg(12'h02C, 32'h1, 1);
    write_reg(12'h044, 32'h1, 1);
    write_reg(12'h800, 32'h1, 1);
    read_reg(12'h3FC, value, 1);
    read_reg(12'h006, value, 1);
    read_reg(HREG_RX_DATA, value, 1);
    check(value == 0, "refused read returns data");
    expect_reg(HREG_TX_DATA, 32'hFFFF_FFFF, 32'h0, "TX_DATA reads 0");
    apb(1, HREG_IRQ_ENABLE, 32'hF, value, err, done_cycle, 4'h7, waits);
    check(err, "partial strobe not refused");
    expect_reg(HREG_IRQ_ENABLE, 32'hF, 32'h0, "partial strobe wrote");
    write_reg(HREG_IRQ_ENABLE, 32'h5);
    expect_reg(HREG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h5, "IRQ_ENABLE");
    @(negedge clk);
    check(irq, "ENUM_DONE enabled but no interrupt");
    write_reg(HREG_IRQ_STATUS, 32'h1);
    @(negedge clk);
    check(!irq, "interrupt after clearing");
    apb(0, HREG_RB_WINDOW + 12'h10, 0, value, err, done_cycle, 4'hF, waits);
    check(waits == 1 && !err && value == 0, "buffer window read");
    apb(1, HREG_RB_WINDOW, 32'h1, value, err, done_cycle, 4'hF, waits);
    check(waits == 0 && err, "buffer window write");
    expect_reg(HREG_REPAIR_STATUS, 32'hFFFF_FFFF, 32'h0, "REPAIR_STATUS idle");
    check(!repair_fail, "repair failure before any command");
    write_reg(HREG_IRQ_ENABLE, 32'h8);
    write_reg(HREG_REPAIR_CMD, 32'h1);
    idle(2);
    expect_reg(HREG_REPAIR_STATUS, 32'hFFFF_FFFF, 32'h0000_0B03, "REPAIR_STATUS not built");
    expect_reg(HREG_IRQ_STATUS, 32'hF, 32'h8, "REPAIR_ERR");
    check(repair_fail && irq && !fuse_req, "repair failure outputs");
    write_reg(HREG_IRQ_STATUS, 32'h8);
    write_reg(HREG_IRQ_ENABLE, 32'h0);
    write_reg(HREG_CTRL, 32'h3);
    expect_reg(HREG_CTRL, 32'h1FF, 32'h3, "CTRL.SRC reads as written");
    expect_reg(HREG_STATUS, 32'h7, {29'd0, 1'b0, SRC_PINS}, "SRC 3 treated as pins");

    // Pin frame errors
    begin
      automatic frame_t bad = frame32(FRAME_WRITE, 1, 2, 1, 32'h1234_5678, 1);
      automatic frame_t good = write_frame(1, 2, 32'h1234_5678);
      automatic frame_t capture = capture_frame(10);
      foreach (bad[i]) pin_queue.push_back(bad[i]);
      idle(6);
      expect_reg(HREG_ERR, 32'hFF, 32'h28, "HDR_ERR and FRAMING_ERR of a bad header");
      write_reg(HREG_ERR, 32'hFF);
      pin_queue.push_back(good[0]);
      foreach (good[i]) pin_queue.push_back(good[i]);
      idle(8);
      expect_reg(HREG_ERR, 32'hFF, 32'h10, "TRUNC");
      write_reg(HREG_ERR, 32'hFF);
      foreach (capture[i]) pin_queue.push_back(capture[i]);
      foreach (good[i]) pin_queue.push_back(good[i]);
      idle(8);
      expect_reg(HREG_ERR, 32'hFF, 32'h01, "GAP_ERR");
      expect_reg(HREG_IRQ_STATUS, 32'h2, 32'h2, "error interrupt");
      write_reg(HREG_ERR, 32'hFF);
      write_reg(HREG_IRQ_STATUS, 32'hF);
      idle(ring_lat + 4);
      check(expect_pins.size() == 0, "pin frames did not return");
    end

    // APB source
    write_reg(HREG_CTRL, SRC_APB);
    idle(2);
    expect_reg(HREG_STATUS, 32'h7, {29'd0, 1'b0, SRC_APB}, "APB source active");
    pins_expected = 0;
    pin_queue.push_back({1'b1, W'(1)});
    idle(4);
    expect_reg(HREG_ERR, 32'hFF, 32'h40, "PIN_IGNORED");
    write_reg(HREG_ERR, 32'hFF);
    push_tx(read_frame(3, 0));
    push_tx(read_frame(5, 7));
    push_tx(read_frame(40, 0));
    push_tx(write_frame(2, 2, 32'h3));
    wait_rx_level(4 * (64 / W));
    read_rx(4 * (64 / W));
    check(expect_apb.size() == 0, "APB frames left over");

    // A LOAD longer than the RX FIFO, with the RX FIFO unread
    begin
      automatic frame_t frame = load_frame(1, 50, W, 7);
      automatic int unsigned sent = 0;
      max_apb_out = 0;
      while (sent < frame.size()) begin
        read_reg(HREG_FIFO_STATUS, value);
        if (value[23:16] < TX_DEPTH && sent < 36) begin
          automatic frame_t part = {frame[sent]};
          push_tx(part);
          sent++;
        end else if (sent >= 36) begin
          break;
        end
      end
      idle(ring_lat + 10);
      check(max_apb_out == RX_DEPTH, $sformatf(
            "APB words out %0d, expected %0d", max_apb_out, RX_DEPTH));
      expect_reg(HREG_FIFO_STATUS, 32'h00FF_01FF, {8'd0, 8'd4, 7'd0, 1'b1, 8'd32},
                 "RX full, TX holding the rest");
      expect_reg(HREG_STATUS, 32'h50, 32'h50, "RX_HELD with the frame open");
      read_rx(1);
      idle(ring_lat + 6);
      expect_reg(HREG_FIFO_STATUS, 32'h00FF_00FF, {8'd0, 8'd3, 8'd0, 8'd32}, "one word per credit");
      while (sent < frame.size()) begin
        read_reg(HREG_FIFO_STATUS, value);
        if (value[23:16] < TX_DEPTH) begin
          automatic frame_t part = {frame[sent]};
          push_tx(part);
          sent++;
        end else begin
          read_rx(1);
        end
      end
      while (expect_apb.size() != 0 || tx_written.size() != 0) begin
        read_reg(HREG_FIFO_STATUS, value);
        if (value[7:0] != 0) read_rx(1);
      end
      expect_reg(HREG_STATUS, 32'h50, 32'h00, "RX_HELD after the LOAD");
    end

    // TX overflow, with the pins owning the ring so that the FIFO fills
    write_reg(HREG_CTRL, SRC_PINS);
    pins_expected = 1;
    for (int i = 0; i < int'(TX_DEPTH * W / 64); i++) push_tx(write_frame(2, 6, 32'(i)));
    apb(1, HREG_TX_DATA, 32'h0, value, err, done_cycle, 4'hF, waits);
    check(err, "TX write when full not refused");
    expect_reg(HREG_FIFO_STATUS, 32'h00FF_0000, {8'd0, 8'd32, 16'd0}, "TX full");
    expect_reg(HREG_ERR, 32'hFF, 32'h80, "TX_OVERFLOW");
    write_reg(HREG_ERR, 32'hFF);
    write_reg(HREG_CTRL, SRC_APB);
    pins_expected = 0;
    while (expect_apb.size() != 0 || tx_written.size() != 0) begin
      read_reg(HREG_FIFO_STATUS, value);
      if (value[7:0] != 0) read_rx(1);
    end

    // Stream source with a slow sink, against the exact ready
    write_reg(HREG_CTRL, SRC_STREAM);
    idle(3);
    expect_reg(HREG_STATUS, 32'h7, SRC_STREAM, "stream source active");
    stream_checked  = 1;
    sink_ready_pct  = 15;
    stream_idle_pct = 20;
    for (int i = 0; i < 8; i++) begin
      automatic frame_t frame = load_frame(63, 20 + i * 9, 16 + i, i);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      frame = capture_frame(3 + i);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      frame = read_frame(i, 0);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
    end
    wait_stream_done();
    expect_reg(HREG_ERR, 32'hFF, 32'h0, "no error from the stream");

    // A long LOAD at one word per cycle with a fast sink
    sink_ready_pct  = 100;
    stream_idle_pct = 0;
    begin
      automatic frame_t frame = load_frame(63, 100, 32, 99);
      automatic longint first_take;
      automatic int unsigned taken_at_start = taken_stream;
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      wait (taken_stream == taken_at_start + 1);
      first_take = cycle;
      wait_stream_done();
      check(last_admit[SRC_STREAM] - first_take == longint'(frame.size()), $sformatf(
            "LOAD of %0d words took %0d cycles", frame.size(), last_admit[SRC_STREAM] - first_take
            ));
    end

    // Source change requested while a stream LOAD pauses, taking effect at its end
    begin
      automatic frame_t frame = load_frame(63, 30, 16, 5);
      automatic frame_t next = write_frame(1, 2, 32'h55);
      automatic longint last_stream;
      stream_checked = 0;
      for (int j = 0; j < 6; j++) stream_queue.push_back(frame[j]);
      wait_stream_done();
      write_reg(HREG_CTRL, SRC_APB);
      push_tx(read_frame(2, 0));
      idle(20);
      expect_reg(HREG_STATUS, 32'h17, {27'd0, 1'b1, 1'b0, 1'b1, SRC_STREAM},
                 "change pending while the LOAD pauses");
      check(expect_apb.size() == 0, "APB word admitted into a paused LOAD");
      for (int j = 6; j < frame.size(); j++) stream_queue.push_back(frame[j]);
      foreach (next[j]) stream_queue.push_back(next[j]);
      wait (stream_queue.size() == next.size());
      idle(4);
      last_stream = last_admit[SRC_STREAM];
      check(!st_tready && stream_queue.size() == next.size(), "stream taken after the change");
      idle(ring_lat + 8);
      check(first_admit_after(SRC_APB, last_stream) == last_stream + 1, $sformatf(
            "first APB word in %0d, LOAD ended in %0d",
            first_admit_after(
                SRC_APB, last_stream
            ),
            last_stream
            ));
      wait_stream_idle();
      while (expect_apb.size() != 0) read_rx(1);
      stream_queue = {};
      st_tvalid = 1'b0;
      idle(2);
    end

    // Flush command with stream words in the ring and a slow sink
    write_reg(HREG_CTRL, SRC_STREAM);
    sink_ready_pct = 30;
    for (int i = 0; i < 4; i++) begin
      automatic frame_t frame = load_frame(63, 60, 16, 40 + i);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
    end
    idle(40);
    apb(1, HREG_CTRL, 32'h100 | SRC_STREAM, value, err, done_cycle, 4'hF, waits);
    flush_cycle = done_cycle + 2;
    flushing_expected = 1;
    discard_from(flush_cycle);
    // The word taken in the command's own cycle is seen on o_ring one cycle later
    idle(1);
    discard_from(flush_cycle);
    expect_reg(HREG_STATUS, 32'h18, 32'h8, "FLUSHING, and the cut LOAD closed, after the command");
    check(last_admit[SRC_STREAM] == done_cycle + 1, $sformatf(
          "last stream word before the flush admitted in %0d, command in %0d",
          last_admit[SRC_STREAM],
          done_cycle
          ));
    wait (cycle == flush_end(flush_cycle));
    idle(1);
    flushing_expected = 0;
    expect_reg(HREG_STATUS, 32'h8, 32'h0, "flush not over");
    wait_stream_done();
    // The rest of the cut LOAD comes after the flush without a sof
    expect_reg(HREG_ERR, 32'hFF, 32'h20, "only FRAMING_ERR across the flush");
    write_reg(HREG_ERR, 32'hFF);

    // Host reset with words in the ring, then a flush of the exact length
    sink_ready_pct = 100;
    for (int i = 0; i < 2; i++) begin
      automatic frame_t frame = load_frame(63, 200, 16, 60 + i);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
    end
    idle(ring_lat + 30);
    host_reset(3);
    release_cycle = cycle;
    idle(1);
    apb(0, HREG_ID, 0, value, err, done_cycle, 4'hF, waits);
    check(done_cycle == release_cycle + 2 && waits == 0 && value[31:24] == 8'h50, $sformatf(
          "ID read after reset done in %0d, expected %0d", done_cycle, release_cycle + 2));
    probe_flush_end(flush_end(release_cycle + 2));

    // ENUM result errors: more than 62 nodes, then a ring longer than MAX_RING_LATENCY
    ring_nodes = 70;
    begin
      automatic frame_t frame = enum_frame();
      foreach (frame[i]) pin_queue.push_back(frame[i]);
    end
    idle(ring_lat + 10);
    expect_reg(HREG_ENUM, 32'h0001_FF3F, {15'd0, 1'b1, 8'(ring_lat), 2'd0, 6'd63},
               "ENUM with too many nodes");
    expect_reg(HREG_ERR, 32'hFF, 32'h02, "NODE_OVERFLOW");
    write_reg(HREG_ERR, 32'hFF);
    ring_nodes = 6;
    ring_lat   = MAX_LAT + 5;
    begin
      automatic frame_t frame = enum_frame();
      foreach (frame[i]) pin_queue.push_back(frame[i]);
    end
    idle(ring_lat + 10);
    expect_reg(HREG_ENUM, 32'h0001_FF3F, {15'd0, 1'b1, 8'(ring_lat), 2'd0, 6'd6},
               "ENUM of a long ring");
    expect_reg(HREG_ERR, 32'hFF, 32'h04, "LATENCY_ERR");
    check(expect_pins.size() == 0, "pin returns missing");


    // Back to the short ring
    ring_lat = 12;
    idle(MAX_LAT + 20);
    write_reg(HREG_ERR, 32'hFF);
    write_reg(HREG_IRQ_STATUS, 32'hF);

    // Write-only registers read 0 without an error
    expect_reg(HREG_TX_DATA_SOF, 32'hFFFF_FFFF, 32'h0, "TX_DATA_SOF reads 0");
    expect_reg(HREG_REPAIR_CMD, 32'hFFFF_FFFF, 32'h0, "REPAIR_CMD reads 0");
    expect_reg(HREG_REPAIR_STATUS, 32'h4, 32'h0, "REPAIR_STATUS command refused");
    apb(1, HREG_CTRL, 32'h100, value, err, done_cycle, 4'hE, waits);
    check(err, "CTRL.FLUSH with a partial strobe not refused");
    expect_reg(HREG_STATUS, 32'h8, 32'h0, "CTRL.FLUSH with a partial strobe flushed");

    // A lost word leaves a stale route tag, which a flush clears before the next ENUM
    begin
      automatic frame_t frame = write_frame(1, 2, 32'h0);
      automatic frame_t enum_words = enum_frame();
      ring_drop = 1;
      foreach (frame[i]) pin_queue.push_back(frame[i]);
      idle(ring_lat + 10);
      check(expect_pins.size() == 0, "pin returns of the cut WRITE missing");
      apb(1, HREG_CTRL, 32'h100 | SRC_PINS, value, err, done_cycle, 4'hF, waits);
      check(!err, "CTRL.FLUSH refused");
      flushing_expected = 1;
      idle(1);
      wait (cycle == flush_end(done_cycle + 2));
      idle(1);
      flushing_expected = 0;
      write_reg(HREG_ERR, 32'hFF);
      foreach (enum_words[i]) pin_queue.push_back(enum_words[i]);
      idle(ring_lat + 10);
      expect_reg(HREG_ENUM, 32'h0001_FF3F, {15'd0, 1'b1, 8'(ring_lat), 2'd0, 6'(ring_nodes)},
                 "ENUM after a lost word and a flush");
      check(expect_pins.size() == 0, "ENUM did not return to the pins");
    end

    // Flush boundary at the pins: a word sent in the cycle before the command is admitted, one
    // sent in the command's cycle is not, and the first word admitted after the flush was sent in
    // the cycle before its last flushing cycle
    begin
      automatic longint last_flush;
      pins_strict = 0;
      for (int i = 0; i < int'(MAX_LAT) + 80; i++) pin_queue.push_back({1'b0, W'(16'h7200 + i)});
      idle(5);
      apb(1, HREG_CTRL, 32'h100 | SRC_PINS, value, err, done_cycle, 4'hF, waits);
      discard_from(done_cycle + 2);
      idle(1);
      discard_from(done_cycle + 2);
      last_flush = flush_end(done_cycle + 2);
      while (cycle < last_flush + 4) idle(1);
      check(last_admit[SRC_PINS] == last_flush + 3, "pins not admitted after the flush");
      check(first_admit_after(SRC_PINS, done_cycle) == done_cycle + 1, $sformatf(
            "last pin word before the flush admitted in %0d, command in %0d",
            first_admit_after(
                SRC_PINS, done_cycle - 1
            ),
            done_cycle
            ));
      check(first_admit_after(SRC_PINS, done_cycle + 1) == last_flush + 1, $sformatf(
            "first pin word after the flush admitted in %0d, last flushing cycle %0d",
            first_admit_after(
                SRC_PINS, done_cycle + 1
            ),
            last_flush
            ));
      wait (pin_queue.size() == 0);
      idle(ring_lat + 6);
      pins_strict = 1;
      write_reg(HREG_ERR, 32'hFF);
    end

    // Source changes take effect in the cycle after the CTRL.SRC access when no frame is open
    begin
      automatic frame_t frame = read_frame(1, 0);
      automatic int unsigned taken_before = taken_stream;
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      idle(4);
      check(taken_stream == taken_before, "stream taken while the pins own the ring");
      apb(1, HREG_CTRL, SRC_STREAM, value, err, done_cycle, 4'hF, waits);
      wait_stream_done();
      check(first_admit_after(SRC_STREAM, done_cycle - 4) == done_cycle + 2, $sformatf(
            "first stream word admitted in %0d after the change in %0d",
            first_admit_after(
                SRC_STREAM, done_cycle - 4
            ),
            done_cycle
            ));

      push_tx(read_frame(2, 0));
      idle(4);
      apb(1, HREG_CTRL, SRC_APB, value, err, done_cycle, 4'hF, waits);
      idle(ring_lat + 10);
      check(first_admit_after(SRC_APB, done_cycle - 4) == done_cycle + 2, $sformatf(
            "first APB word admitted in %0d after the change in %0d",
            first_admit_after(
                SRC_APB, done_cycle - 4
            ),
            done_cycle
            ));
      read_rx(64 / W);

      pins_strict = 0;
      for (int i = 0; i < 12; i++) pin_queue.push_back({1'b0, W'(16'h7300 + i)});
      idle(3);
      apb(1, HREG_CTRL, SRC_PINS, value, err, done_cycle, 4'hF, waits);
      idle(12);
      check(first_admit_after(SRC_PINS, done_cycle - 4) == done_cycle + 2, $sformatf(
            "first pin word admitted in %0d after the change in %0d",
            first_admit_after(
                SRC_PINS, done_cycle - 4
            ),
            done_cycle
            ));
      idle(ring_lat + 6);
      pins_strict = 1;
      expect_reg(HREG_ERR, 32'hFF, 32'h60, "PIN_IGNORED before the change to the pins");
      write_reg(HREG_ERR, 32'hFF);
    end

    // A change to the pins waits for the end of a gap
    begin
      automatic frame_t frame = capture_frame(20);
      automatic longint header_end;
      write_reg(HREG_CTRL, SRC_STREAM);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      wait (stream_queue.size() == 0);
      idle(2);
      header_end  = last_admit[SRC_STREAM];
      pins_strict = 0;
      for (int i = 0; i < 40; i++) pin_queue.push_back({1'b0, W'(16'h7400 + i)});
      apb(1, HREG_CTRL, SRC_PINS, value, err, done_cycle, 4'hF, waits);
      check(done_cycle < header_end + 20, "CTRL.SRC not written inside the gap");
      expect_reg(HREG_STATUS, 32'h27, {26'd0, 1'b1, 2'd0, 1'b1, SRC_STREAM},
                 "pins wait for the gap");
      wait (pin_queue.size() == 0);
      idle(ring_lat + 6);
      check(first_admit_after(SRC_PINS, header_end) == header_end + 22, $sformatf(
            "first pin word admitted in %0d, gap of 20 after %0d",
            first_admit_after(
                SRC_PINS, header_end
            ),
            header_end
            ));
      pins_strict = 1;
      expect_reg(HREG_ERR, 32'hFF, 32'h60, "no GAP_ERR after waiting for the gap");
      write_reg(HREG_ERR, 32'hFF);
    end

    // A flush ends a gap, and the stream is taken right after it
    begin
      automatic frame_t frame = capture_frame(400);
      automatic frame_t next = read_frame(1, 0);
      automatic longint last_flush;
      write_reg(HREG_CTRL, SRC_STREAM);
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      foreach (next[j]) stream_queue.push_back(next[j]);
      wait (stream_queue.size() == next.size());
      idle(4);
      stream_checked = 1;
      apb(1, HREG_CTRL, 32'h100 | SRC_STREAM, value, err, done_cycle, 4'hF, waits);
      flushing_expected = 1;
      gap_end = -1;
      discard_from(done_cycle + 2);
      idle(1);
      discard_from(done_cycle + 2);
      expect_reg(HREG_STATUS, 32'h28, 32'h08, "gap ended by the flush");
      last_flush = flush_end(done_cycle + 2);
      wait (cycle == last_flush);
      idle(1);
      flushing_expected = 0;
      wait_stream_done();
      check(first_admit_after(SRC_STREAM, done_cycle + 1) == last_flush + 2, $sformatf(
            "first stream word admitted in %0d, last flushing cycle %0d",
            first_admit_after(
                SRC_STREAM, done_cycle + 1
            ),
            last_flush
            ));
      stream_checked = 0;
      expect_reg(HREG_ERR, 32'hFF, 32'h0, "no error around the flush of a gap");
    end

    // Returns are in the stream buffer and the RX FIFO in the cycle after they were on i_ring
    begin
      automatic frame_t frame = read_frame(3, 0);
      automatic longint ring_cycle;
      exact_return = 1;
      foreach (frame[j]) stream_queue.push_back(frame[j]);
      wait_stream_done();
      exact_return = 0;

      write_reg(HREG_CTRL, SRC_PINS);
      for (int round = 0; round < 2; round++) begin
        push_tx(read_frame(4, 0));
        apb(1, HREG_CTRL, SRC_APB, value, err, done_cycle, 4'hF, waits);
        ring_cycle = done_cycle + 2 + longint'(ring_lat);
        // Access phase in the return's own cycle, then in the cycle after it
        wait (cycle == ring_cycle - 1 + round);
        #1 apb(0, HREG_FIFO_STATUS, 0, value, err, done_cycle, 4'hF, waits);
        check(done_cycle == ring_cycle + round && value[7:0] == 8'(round), $sformatf(
              "RX level %0d in %0d, return on i_ring in %0d", value[7:0], done_cycle, ring_cycle));
        idle(8);
        read_rx(64 / W);
        write_reg(HREG_CTRL, SRC_PINS);
      end
    end

    $display("W=%0d: checks %0d, errors %0d", W, checks, errors);
    o_done = 1'b1;
  end

  assign o_errors = errors;
  assign o_checks = checks;

  // Time-out
  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES) $fatal(1, "TEST FAILED: time-out");
  end

endmodule
