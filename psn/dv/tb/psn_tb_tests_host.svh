// Ring tests: sources, flow control, resets and long rings

// Read the RX FIFO until the APB source has all its words back
task automatic psn_tb_apb_collect(psn_tb_env env, longint target);
  bit [31:0] status;
  bit [31:0] data;
  longint limit = env.cycle + 20000;
  while (env.returned[SRC_APB].size() < target && env.cycle < limit) begin
    env.apb_read_ok(HREG_FIFO_STATUS, status);
    repeat (status[7:0]) begin
      env.apb_read_ok(HREG_RX_DATA, data);
      env.returned[SRC_APB].push_back('{env.cycle, '{1'b1, 1'b0, data}});
    end
  end
  psn_tb_report::check(env.returned[SRC_APB].size() >= target, "RX FIFO returns every APB word");
endtask

task automatic psn_tb_tx_push(psn_tb_env env, psn_frame_t frame);
  foreach (frame[i]) env.apb_write_ok(frame[i].sof ? HREG_TX_DATA_SOF : HREG_TX_DATA, frame[i].data);
  env.sent[SRC_APB] += frame.size();
endtask

function automatic void psn_tb_check_frame(psn_tb_env env, int unsigned source, longint first,
                                           psn_frame_t frame, string what);
  int unsigned errors = 0;
  for (int i = 0; i < frame.size(); i++) begin
    if (first + i >= env.returned[source].size()) errors++;
    else if (env.returned[source][first+i].word.data != frame[i].data) errors++;
  end
  psn_tb_report::check(errors == 0, $sformatf("%s: %0d words wrong or missing", what, errors));
endfunction

function automatic psn_frame_t psn_tb_plain_load(psn_tb_env env, int unsigned words);
  bit bits[$];
  int unsigned payload = words - LOAD_HDR_BITS / env.width;
  for (int b = 0; b < int'(payload * env.width); b++) bits.push_back(1'($urandom));
  return psn_tb_load_frame(env.width, psn_hdr_load(6'd50, 16'(payload), 12'(env.width)), bits);
endfunction

// A source change requested at every word of a LOAD from the stream, which pauses
task automatic test_source_switch(psn_tb_env env);
  psn_frame_t load;
  psn_frame_t read;
  bit [31:0] status;
  psn_tb_enumerate(env);
  env.stream.pause_percent = 40;
  load = psn_tb_plain_load(env, LOAD_HDR_BITS / env.width + 6);
  read = psn_tb_read_frame(env.width, 2, NREG_ID);
  for (int i = 0; i <= load.size(); i++) begin
    longint stream_first = env.sent[SRC_STREAM];
    longint apb_first = env.sent[SRC_APB];
    longint taken = env.stream.taken;
    env.set_source(SRC_STREAM);
    psn_tb_tx_push(env, read);
    env.stream.push_frame(load);
    env.sent[SRC_STREAM] += load.size();
    while (env.stream.taken < taken + i) @(negedge env.vif.clk);
    #1;
    env.set_source(SRC_APB);
    psn_tb_apb_collect(env, apb_first + read.size());
    env.set_source(SRC_STREAM);
    while (env.returned[SRC_STREAM].size() < stream_first + load.size()) @(negedge env.vif.clk);
    psn_tb_check_frame(env, SRC_STREAM, stream_first, load, $sformatf("LOAD with a switch at word %0d", i));
    psn_tb_report::check_eq(env.returned[SRC_APB][apb_first+read.size()-1].word.data,
                            psn_tb_node_id(2) >> (32 - env.width),
                            $sformatf("APB READ after a switch at word %0d", i));
  end

  // A switch after the stream's last frame, with the stream idle
  env.set_source(SRC_STREAM);
  env.send(SRC_STREAM, load);
  env.set_source(SRC_APB);
  env.node_check(SRC_APB, 3, NREG_ID, psn_tb_node_id(3), "APB READ after the stream ended");
  env.apb_read_ok(HREG_STATUS, status);
  psn_tb_report::check_eq(status[2:0], SRC_APB, "APB active, no change pending");
  env.stream.pause_percent = 0;
endtask

// APB frames before any ENUM, with the RX FIFO left unread until it holds the TX words back
task automatic test_apb_before_enum(psn_tb_env env);
  psn_frame_t frames[$];
  psn_frame_t read;
  bit [31:0] status;
  int unsigned words = 0;
  longint first = env.sent[SRC_APB];
  env.set_source(SRC_APB);
  while (words < RX_DEPTH + 8) begin
    read = psn_tb_read_frame(env.width, words % PSN_NODES, NREG_ID, $urandom);
    frames.push_back(read);
    words += read.size();
  end
  foreach (frames[f]) begin
    env.apb_read_ok(HREG_FIFO_STATUS, status);
    while (status[23:16] + frames[f].size() > TX_DEPTH) begin
      env.wait_cycles(20);
      env.apb_read_ok(HREG_FIFO_STATUS, status);
    end
    psn_tb_tx_push(env, frames[f]);
  end
  env.wait_cycles(80);
  env.apb_read_ok(HREG_FIFO_STATUS, status);
  psn_tb_report::check_eq(status[7:0], RX_DEPTH, "RX FIFO full");
  psn_tb_report::check_eq(status[23:16], words - RX_DEPTH, "TX words held back");
  env.apb_read_ok(HREG_STATUS, status);
  psn_tb_report::check(status[HSTAT_RX_HELD], "RX_HELD while the RX FIFO is full");
  psn_tb_apb_collect(env, first + words);
  foreach (frames[f]) begin
    psn_tb_check_frame(env, SRC_APB, first, frames[f], "READ before ENUM returns as sent");
    first += frames[f].size();
  end
  env.apb_read_ok(HREG_ERR, status);
  psn_tb_report::check_eq(status, 0, "no host error");
endtask

// A LOAD from APB longer than the RX FIFO, in compare mode
task automatic test_apb_long_load(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned p = 3 * env.width;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(3, env.width, 16, 4, RESP_COMPARE));
  psn_tb_configure(env, slices);
  env.set_source(SRC_APB);
  psn_tb_run_load(env, slices, 40, p, "APB load of 40 packets", 1'b1, 3, 33, SRC_APB);
  psn_tb_capture_all(env, slices, 1, SRC_APB);
  psn_tb_run_load(env, slices, 60, p, "APB load of 60 packets", 1'b0, 0, 59, SRC_APB);
endtask

// The stream at one word per cycle with random tready, then both held high
task automatic test_stream_rate(psn_tb_env env);
  psn_frame_t load;
  longint first;
  longint take_first;
  int unsigned percents[3] = '{50, 100, 20};
  psn_tb_enumerate(env);
  env.set_source(SRC_STREAM);
  foreach (percents[i]) begin
    env.sink.ready_percent = percents[i];
    load = psn_tb_plain_load(env, 300);
    first = env.sent[SRC_STREAM];
    take_first = env.stream.take_cycles.size();
    env.send(SRC_STREAM, load);
    psn_tb_check_frame(env, SRC_STREAM, first, load, $sformatf("stream LOAD at tready %0d%%", percents[i]));
    if (percents[i] == 100)
      psn_tb_report::check_eq(env.stream.take_cycles[take_first+load.size()-1] -
                              env.stream.take_cycles[take_first], load.size() - 1,
                              "one word per cycle with tvalid and tready high");
  end
  env.sink.ready_percent = 100;
endtask

// Host reset with words in the ring, an APB access in the first cycle after it, and a flush. The
// pins can go on for pin_cycles into the reset, which must take none of their words.
task automatic psn_tb_host_reset(psn_tb_env env, int unsigned cycles, string what,
                                 int unsigned pin_cycles = 0);
  psn_tb_apb_op op = new(1'b0, HREG_ID);
  longint released;
  env.rst_n = 1'b0;
  env.stream.queue.delete();
  env.apb.queue.push_back(op);
  if (pin_cycles != 0) env.wait_cycles(pin_cycles);
  env.pins.queue.delete();
  env.wait_cycles(cycles - pin_cycles);
  env.rst_n = 1'b1;
  released = env.cycle + 1;
  env.stream.tvalid = 1'b0;
  while (!op.done) @(negedge env.vif.clk);
  psn_tb_report::check_eq(op.cycle, released + 2, {what, ": first APB access completes in the first cycle after reset"});
  psn_tb_report::check_eq(op.rdata, psn_tb_host_id(env), {what, ": host ID after reset"});
  env.current_source = SRC_PINS;
  env.wait_flush_done();
  foreach (env.sent[s]) begin
    env.sent[s] = 0;
    env.returned[s].delete();
  end
endtask

task automatic test_host_reset(psn_tb_env env);
  psn_frame_t load;
  bit [31:0] data;
  psn_tb_enumerate(env);
  env.node_write(SRC_PINS, 1, NREG_CTRL, 2);

  // Stream traffic cut by the reset
  env.set_source(SRC_STREAM);
  load = psn_tb_plain_load(env, 200);
  env.stream.push_frame(load);
  while (env.stream.taken < 60) @(negedge env.vif.clk);
  psn_tb_host_reset(env, 3, "stream");
  env.apb_read_ok(HREG_ERR, data);
  psn_tb_report::check_eq(data, 0, "no host error after the reset");
  env.node_check(SRC_PINS, 1, NREG_ADDR, 0, "i_rst_n resets the nodes with the host");
  psn_tb_enumerate(env);
  env.node_check(SRC_PINS, 1, NREG_CTRL, 0, "node CTRL after the ring reset");

  // A full ring of pin words
  env.pins.push_frame(psn_tb_plain_load(env, 40));
  env.wait_cycles(16);
  psn_tb_host_reset(env, 2, "pins");
  psn_tb_enumerate(env);
  env.apb_read_ok(HREG_ENUM, data);
  psn_tb_report::check_eq(data[15:0], {8'(env.model.latency()), 2'd0, 6'(PSN_NODES)}, "ENUM after the host reset");

  // APB traffic cut by the reset, then a flush by command
  env.set_source(SRC_APB);
  psn_tb_tx_push(env, psn_tb_plain_load(env, 20));
  env.wait_cycles(6);
  psn_tb_host_reset(env, 5, "APB");
  env.apb_write_ok(HREG_CTRL, 32'h100);
  env.wait_flush_done();
  psn_tb_enumerate(env);
endtask

// Wait for an APB op one cycle at a time, so that the caller resumes right after its access cycle
task automatic psn_tb_apb_exact(psn_tb_env env, psn_tb_apb_op op);
  env.apb.queue.push_back(op);
  while (!op.done) env.wait_cycles(1);
  psn_tb_report::check_eq(env.cycle, op.cycle, $sformatf("APB access at 0x%03h ends now", op.addr));
endtask

// A host register against the model, after checking that the model holds the given value
task automatic psn_tb_check_host_reg(psn_tb_env env, bit [11:0] addr, bit [31:0] value, string what);
  bit [31:0] data;
  bit [31:0] expected = env.model.host.reg_read(env.cycle, addr);
  psn_tb_report::check_eq(expected, value, {what, " in the model"});
  env.apb_read_ok(addr, data);
  psn_tb_report::check_eq(data, expected, what);
endtask

// The last cycle with i_rst_n high, delay cycles after the cycle whose error event sets err
function automatic void psn_tb_check_edge(psn_tb_env env, longint event_cycle, int unsigned delay,
                                          bit [7:0] err, bit irq_high, string what);
  psn_tb_report::info($sformatf("%s: error event e in cycle %0d, i_rst_n low from cycle %0d", what,
                                event_cycle, env.cycle + 1));
  psn_tb_report::check_eq(env.cycle, event_cycle + delay, {what, ": last cycle with i_rst_n high"});
  psn_tb_report::check(env.last_in.rst_n && !env.model.host.in_rst, {what, ": host running"});
  psn_tb_report::check_eq(env.model.host.err, err, {what, ": ERR in the model"});
  psn_tb_report::check_eq(env.model.host.err_event, delay == 0, {what, ": error event pending in the model"});
  if (delay != 0)
    psn_tb_report::check(env.model.host.irq_status[IRQ_ERROR], {what, ": error interrupt in the model"});
  psn_tb_report::check_eq(env.last_out.irq, irq_high, {what, ": o_irq before the reset"});
endfunction

// No error and no interrupt left after the reset, even with every cause enabled
task automatic psn_tb_check_error_cleared(psn_tb_env env, string what);
  int unsigned high = 0;
  psn_tb_check_host_reg(env, HREG_ERR, 0, {what, ": ERR"});
  psn_tb_check_host_reg(env, HREG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
  psn_tb_check_host_reg(env, HREG_IRQ_ENABLE, 0, {what, ": IRQ_ENABLE"});
  psn_tb_check_host_reg(env, HREG_FIFO_STATUS, 0, {what, ": FIFO_STATUS"});
  env.apb_write_ok(HREG_IRQ_ENABLE, 32'hF);
  repeat (20) begin
    env.wait_cycles(1);
    if (env.last_out.irq) high++;
  end
  psn_tb_report::check_eq(high, 0, {what, ": cycles with o_irq high, every cause enabled"});
  psn_tb_check_host_reg(env, HREG_IRQ_STATUS, 0, {what, ": IRQ_STATUS, every cause enabled"});
  env.apb_write_ok(HREG_IRQ_ENABLE, 32'h0);
endtask

// TX_OVERFLOW in cycle e, the access cycle of the refused write, and i_rst_n low from e + 1 + delay
task automatic psn_tb_overflow_reset(psn_tb_env env, int unsigned delay, bit irq_on);
  string what = $sformatf("TX_OVERFLOW, i_rst_n low from e + %0d", delay + 1);
  psn_tb_apb_op write = new(1'b1, HREG_TX_DATA, 32'h5A);
  psn_tb_apb_op read = new(1'b0, HREG_IRQ_STATUS);
  if (irq_on) env.apb_write_ok(HREG_IRQ_ENABLE, 32'hF);

  // The pins are active, so the TX FIFO does not drain
  for (int i = 0; i < int'(TX_DEPTH); i++) env.apb_write_ok(HREG_TX_DATA, i);
  psn_tb_check_host_reg(env, HREG_FIFO_STATUS, TX_DEPTH << 16, {what, ": TX FIFO full"});

  // With a delay of 2, an IRQ_STATUS read follows at once and takes the last cycle before the reset
  if (delay == 2) begin
    env.apb.queue.push_back(write);
    psn_tb_apb_exact(env, read);
    psn_tb_report::check_eq(read.rdata, 32'h2, {what, ": IRQ_STATUS before the reset"});
  end else begin
    psn_tb_apb_exact(env, write);
    env.wait_cycles(delay);
  end
  psn_tb_report::check(write.slverr, {what, ": write to the full TX FIFO refused"});
  psn_tb_check_edge(env, write.cycle, delay, 8'h80, irq_on && delay == 2, what);
  psn_tb_host_reset(env, 4, what);
  psn_tb_check_error_cleared(env, what);
endtask

// Pin words dropped while the stream is active, the last one in cycle e, and i_rst_n low from
// e + 1 + delay
task automatic psn_tb_ignored_reset(psn_tb_env env, int unsigned delay, bit irq_on);
  string what = $sformatf("PIN_IGNORED, i_rst_n low from e + %0d", delay + 1);
  longint first = env.pins.sent;
  longint drop;
  env.set_source(SRC_STREAM);
  if (irq_on) env.apb_write_ok(HREG_IRQ_ENABLE, 32'hF);

  // Without a delay the pins run on through the reset
  if (delay == 0) begin
    longint on_pins = -1;
    longint previous = -1;
    env.pins.push_frame(psn_tb_plain_load(env, 40));
    while (env.pins.sent < first + 20) begin
      env.wait_cycles(1);
      previous = on_pins;
      if (env.last_in.tp.vld) on_pins = env.cycle;
    end

    // The word on i_tp in the cycle before is the one dropped now
    drop = previous + 1;
    psn_tb_report::check(env.last_in.tp.vld, {what, ": pin word in the last cycle before the reset"});
    psn_tb_check_edge(env, drop, 0, 8'h40, irq_on, what);
    psn_tb_host_reset(env, 4, what, 3);
  end else begin
    // One word, so that the read below sees the bit in the first cycle it can be set
    psn_tb_apb_op read = new(1'b0, (delay == 1) ? HREG_ERR : HREG_IRQ_STATUS);
    psn_frame_t word;
    word.push_back('{1'b1, 1'b1, 32'h1});
    env.pins.push_frame(word);
    while (env.pins.busy()) env.wait_cycles(1);

    // The word is on i_tp in cycle last_sent and dropped in the one after
    drop = env.pins.last_sent + 1;
    env.wait_cycles(delay - 1);
    psn_tb_apb_exact(env, read);
    psn_tb_report::check_eq(read.rdata, (delay == 1) ? 32'h40 : 32'h2,
                            {what, (delay == 1) ? ": ERR" : ": IRQ_STATUS", " before the reset"});
    psn_tb_check_edge(env, drop, delay, 8'h40, irq_on && delay == 2, what);
    psn_tb_host_reset(env, 4, what);
  end
  psn_tb_check_error_cleared(env, what);
endtask

// Host error events in the last cycles before a host reset, which must leave no error behind
task automatic test_reset_error_irq(psn_tb_env env);
  for (int delay = 0; delay < 3; delay++) psn_tb_overflow_reset(env, delay, delay == 2);
  for (int delay = 0; delay < 3; delay++) psn_tb_ignored_reset(env, delay, delay == 0);
  psn_tb_enumerate(env);
endtask

// Each host error, with its interrupt
task automatic test_host_errors(psn_tb_env env);
  bit [31:0] data;
  psn_frame_t frame;
  bit [63:0] header;
  psn_tb_enumerate(env);
  env.apb_write_ok(HREG_IRQ_ENABLE, 32'hF);
  env.apb_write_ok(HREG_IRQ_STATUS, 32'hF);

  // GAP_ERR
  env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'd30), env.width));
  env.sent[SRC_PINS] += HDR_BITS / env.width;
  env.send(SRC_PINS, psn_tb_read_frame(env.width, 0, NREG_ID));
  env.wait_cycles(30);
  psn_tb_check_err(env, 8'h01, "pin word inside a gap");

  // HDR_ERR
  header = psn_hdr_basic(FRAME_WRITE, 1, NREG_CTRL);
  header[HDR_PARITY_BIT] = !header[HDR_PARITY_BIT];
  env.send(SRC_PINS, psn_tb_header_frame(header, env.width));
  psn_tb_check_err(env, 8'h08, "bad parity");

  // TRUNC
  frame = psn_tb_read_frame(env.width, 0, NREG_ID);
  void'(frame.pop_back());
  env.send(SRC_PINS, frame);
  env.send(SRC_PINS, psn_tb_read_frame(env.width, 0, NREG_ID));
  psn_tb_check_err(env, 8'h10, "frame cut by a sof");

  // FRAMING_ERR
  frame = psn_tb_read_frame(env.width, 0, NREG_ID);
  frame[0].sof = 1'b0;
  env.send(SRC_PINS, frame);
  psn_tb_check_err(env, 8'h20, "words outside a frame");

  // PIN_IGNORED
  env.set_source(SRC_STREAM);
  env.pins.push_frame(psn_tb_read_frame(env.width, 0, NREG_ID));
  env.wait_cycles(10);
  env.set_source(SRC_PINS);
  psn_tb_check_err(env, 8'h40, "pin words while the stream is active");

  // TX_OVERFLOW: the pins are active, so the TX FIFO does not drain
  for (int i = 0; i <= int'(TX_DEPTH); i++) begin
    bit slverr;
    env.apb_write(HREG_TX_DATA, i, slverr);
    psn_tb_report::check_eq(slverr, i == int'(TX_DEPTH), $sformatf("TX write %0d", i));
  end
  env.apb_read_ok(HREG_FIFO_STATUS, data);
  psn_tb_report::check_eq(data[23:16], TX_DEPTH, "TX FIFO full");
  psn_tb_check_err(env, 8'h80, "write to a full TX FIFO");
  env.apb_read_ok(HREG_IRQ_STATUS, data);
  psn_tb_report::check_eq(data, 32'h2, "error interrupt");
  env.apb_write_ok(HREG_IRQ_STATUS, 32'hF);

  // The TX words have no sof, so they go out as framing errors
  env.set_source(SRC_APB);
  psn_tb_apb_collect(env, env.sent[SRC_APB] + TX_DEPTH);
  env.sent[SRC_APB] += TX_DEPTH;
  psn_tb_check_err(env, 8'h20, "TX words outside a frame");

  // Bus errors of APB itself
  begin
    bit slverr;
    psn_tb_apb_op op = new(1'b1, HREG_IRQ_ENABLE, 32'h0);
    op.strb = 4'h7;
    env.apb_do(op);
    psn_tb_report::check(op.slverr, "partial strobe refused");
    env.apb_read(12'h02C, data, slverr);
    psn_tb_report::check(slverr, "unlisted address refused");
    env.apb_write(HREG_ID, 0, slverr);
    psn_tb_report::check(slverr, "write to a read-only register refused");
    env.apb_read(HREG_RX_DATA, data, slverr);
    psn_tb_report::check(slverr, "read of an empty RX FIFO refused");
  end
  env.apb_write_ok(HREG_IRQ_ENABLE, 32'h0);
  env.apb_write_ok(HREG_IRQ_STATUS, 32'hF);
endtask

// Each node alone in reset while the stream runs, then a flush and a new ENUM
task automatic test_node_reset(psn_tb_env env);
  psn_frame_t load;
  bit [31:0] data;
  psn_tb_enumerate(env);
  for (int j = 0; j < PSN_NODES; j++) begin
    env.node_write(SRC_PINS, j, NREG_CTRL, 2);
    env.set_source(SRC_STREAM);
    load = psn_tb_plain_load(env, 120);
    env.stream.push_frame(load);
    while (env.stream.taken < 30 + 10 * j) @(negedge env.vif.clk);
    env.node_rst_n[j] = 1'b0;
    env.wait_cycles(3 + j);
    env.node_rst_n[j] = 1'b1;
    while (env.stream.busy()) @(negedge env.vif.clk);
    env.wait_cycles(40);
    env.apb_write_ok(HREG_CTRL, 32'h100 | SRC_PINS);
    env.wait_flush_done();
    env.resync();
    env.node_check(SRC_PINS, ADDR_BROADCAST, NREG_ID, 0, "broadcast READ after the flush");
    psn_tb_enumerate(env);
    env.node_check(SRC_PINS, j, NREG_CTRL, 0, $sformatf("node %0d CTRL after its reset", j));
    env.apb_read_ok(HREG_ERR, data);
    env.apb_write_ok(HREG_ERR, 32'hFF);
  end
endtask

// A word at each node in the first cycle after its reset ends
task automatic test_first_access(psn_tb_env env);
  psn_frame_t back;
  bit [31:0] data;
  psn_tb_enumerate(env);
  for (int j = 0; j < PSN_NODES; j++) begin
    longint start = env.cycle;
    int unsigned low = 2 * j + 4;
    longint first = env.sent[SRC_PINS];
    env.node_rst_n[j] = 1'b0;
    env.wait_until(start + 3);
    env.pins.push_frame(psn_tb_enum_frame(env.width));
    env.sent[SRC_PINS] += HDR_BITS / env.width + WORD_BITS / env.width;
    env.wait_until(start + low);
    env.node_rst_n[j] = 1'b1;
    env.wait_quiet(4);
    psn_tb_report::check_eq(env.returned[SRC_PINS].size(), first + 2 * WORD_BITS / env.width,
                            $sformatf("ENUM returns whole past node %0d", j));
    data = '0;
    for (int i = 0; i < int'(WORD_BITS / env.width); i++)
      data |= env.returned[SRC_PINS][first+HDR_BITS/env.width+i].word.data << (i * env.width);
    psn_tb_report::check_eq(data[5:0], PSN_NODES, $sformatf("ENUM counts node %0d in its first cycle", j));
    env.node_check(SRC_PINS, j, NREG_ADDR, {23'd0, 1'b1, 2'd0, 6'(j)}, $sformatf("node %0d address", j));
  end
endtask

// Long rings: exactly MAX_RING_LATENCY, one cycle more, and 63 nodes
task automatic test_ring_latency(psn_tb_env env);
  bit [31:0] data;
  int unsigned count;
  psn_frame_t load;
  longint first;
  longint take_first;
  env.enumerate(SRC_PINS, count);
  env.apb_read_ok(HREG_ENUM, data);
  psn_tb_report::check_eq(data, {15'd0, 1'b1, 8'(env.model.latency()), 2'd0, 6'(PSN_NODES)},
                          "ENUM of the long ring");
  psn_tb_check_err(env, (env.model.latency() > env.max_latency) ? 8'h04 : 8'h00, "long ring");
  env.set_source(SRC_STREAM);
  load = psn_tb_plain_load(env, 400);
  first = env.sent[SRC_STREAM];
  take_first = env.stream.take_cycles.size();
  env.send(SRC_STREAM, load);
  psn_tb_check_frame(env, SRC_STREAM, first, load, "stream LOAD over the long ring");
  if (env.model.latency() <= env.max_latency)
    psn_tb_report::check_eq(env.stream.take_cycles[take_first+load.size()-1] -
                            env.stream.take_cycles[take_first], load.size() - 1,
                            "one word per cycle over a ring at MAX_RING_LATENCY");
  env.stream.push_frame(psn_tb_plain_load(env, 200));
  while (env.stream.taken < take_first + load.size() + 150) @(negedge env.vif.clk);
  psn_tb_host_reset(env, 2, "long ring");
  psn_tb_enumerate(env);
endtask

task automatic test_ring_big(psn_tb_env env);
  bit [31:0] data;
  env.set_source(SRC_APB);
  psn_tb_enumerate(env, SRC_APB);
  env.apb_read_ok(HREG_ENUM, data);
  psn_tb_report::check_eq(data, {15'd0, 1'b1, 8'(env.model.latency()), 2'd0, 6'd63}, "ENUM of 63 nodes");
  psn_tb_check_err(env, 8'h02, "more than 62 nodes");
  env.set_source(SRC_PINS);
  env.node_check(SRC_PINS, 61, NREG_ID, psn_tb_node_id(61), "ID of node 61");
  env.node_check(SRC_PINS, 61, NREG_ADDR, {23'd0, 1'b1, 2'd0, 6'd61}, "ADDR of node 61");
  env.node_write(SRC_PINS, ADDR_BROADCAST, NREG_CTRL, 2);
  env.node_check(SRC_PINS, 61, NREG_CTRL, 2, "broadcast WRITE reaches node 61");
  env.node_check(SRC_PINS, 5, NREG_CTRL, 2, "broadcast WRITE reaches node 5");
  env.node_write(SRC_PINS, 61, NREG_CTRL, 0);
  env.node_check(SRC_PINS, 61, NREG_CTRL, 0, "WRITE to node 61");
  env.node_check(SRC_PINS, 60, NREG_CTRL, 2, "node 60 keeps its CTRL");
  env.node_check(SRC_PINS, 62, NREG_ID, 0, "no node holds address 62");
  psn_tb_report::check(!env.model.extra[56].addr_valid, "the 63rd node has no address");
endtask
