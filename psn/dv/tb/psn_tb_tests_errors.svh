// Ring tests: errors, truncation, RESET and the handshake timeout

// A CAPTURE from the stream with the next frame queued behind it, so that the host sends it
// straight after the gap
task automatic psn_tb_stream_gapped(psn_tb_env env, int unsigned gap, psn_frame_t next);
  psn_frame_t capture = psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'(gap)), env.width);
  env.set_source(SRC_STREAM);
  env.stream.push_frame(capture);
  env.stream.push_frame(next);
  env.sent[SRC_STREAM] += capture.size() + next.size();
  env.wait_quiet(gap + 20);
endtask

task automatic psn_tb_clear_status(psn_tb_env env);
  env.node_write(SRC_PINS, ADDR_BROADCAST, NREG_STATUS, 32'hFF);
endtask

task automatic psn_tb_check_status(psn_tb_env env, int unsigned node, bit [7:0] expected,
                                   string what);
  env.node_check(SRC_PINS, node, NREG_STATUS, {24'd0, expected}, $sformatf("%s: node %0d STATUS", what, node));
endtask

task automatic psn_tb_check_err(psn_tb_env env, bit [7:0] expected, string what);
  bit [31:0] data;
  env.apb_read_ok(HREG_ERR, data);
  psn_tb_report::check_eq(data, expected, {what, ": host ERR"});
  env.apb_write_ok(HREG_ERR, 32'hFF);
endtask

task automatic test_read_missing(psn_tb_env env);
  psn_frame_t back;
  bit [5:0] addrs[4] = '{6'd6, 6'd40, 6'd62, ADDR_BROADCAST};
  psn_tb_enumerate(env);
  foreach (addrs[i]) begin
    bit [31:0] slot = $urandom;
    env.exchange(SRC_PINS, psn_tb_read_frame(env.width, addrs[i], NREG_ID, slot), back);
    psn_tb_report::check_eq(psn_tb_slot_of(back, env.width), slot,
                            $sformatf("READ to address %0d returns its slot", addrs[i]));
  end
  env.exchange(SRC_PINS, psn_tb_read_frame(env.width, 5, 8'd77, 32'hFFFF_FFFF), back);
  psn_tb_report::check_eq(psn_tb_slot_of(back, env.width), 0, "unknown register reads 0");
  for (int j = 0; j < PSN_NODES; j++) psn_tb_check_status(env, j, 0, "no error");
endtask

// A parity error, unknown types and a LOAD with K = 0
task automatic test_header_errors(psn_tb_env env);
  psn_frame_t frame;
  bit [63:0] header;
  bit [3:0] types[4] = '{4'd0, 4'd7, 4'd15, 4'd9};
  bit bits[$];
  psn_tb_enumerate(env);

  header = psn_hdr_basic(FRAME_READ, 2, NREG_ID);
  header[HDR_PARITY_BIT] = !header[HDR_PARITY_BIT];
  env.send(SRC_PINS, psn_tb_header_frame(header, env.width));
  for (int j = 0; j < PSN_NODES; j++) psn_tb_check_status(env, j, 8'h1, "bad parity");
  psn_tb_check_err(env, 8'h08, "bad parity");
  psn_tb_clear_status(env);

  foreach (types[i]) begin
    header = '0;
    header[3:0] = types[i];
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = 6'd1;
    header = psn_with_parity(header);
    env.send(SRC_PINS, psn_tb_header_frame(header, env.width));
    psn_tb_check_status(env, 1, 8'h1, $sformatf("type %0d", types[i]));
    psn_tb_check_err(env, 8'h08, $sformatf("type %0d", types[i]));
    psn_tb_clear_status(env);
  end

  // The words after a bad header belong to no frame
  bits.push_back(1'b1);
  frame = psn_tb_load_frame(env.width, psn_hdr_load(ADDR_BROADCAST, 16'd0, 12'd20), bits);
  env.send(SRC_PINS, frame);
  psn_tb_check_status(env, 0, 8'h1, "LOAD with K = 0");
  psn_tb_check_err(env, 8'h28, "LOAD with K = 0");
  psn_tb_clear_status(env);
  frame = psn_tb_load_frame(env.width, psn_hdr_load(ADDR_BROADCAST, 16'd4, 12'd0), bits);
  env.send(SRC_PINS, frame);
  psn_tb_check_status(env, 3, 8'h1, "LOAD with P = 0");
  psn_tb_check_err(env, 8'h28, "LOAD with P = 0");
endtask

// A LOAD cut by the next frame's sof, and by a RESET
task automatic test_load_trunc(psn_tb_env env);
  psn_tb_slice slices[$];
  psn_tb_load load;
  psn_frame_t cut;
  int unsigned p = 3 * env.width + 5;
  int unsigned k = 6;
  int unsigned pulses_before[PSN_SCAN_NODES];
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 3, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(3, 28, 16, 8, RESP_UNLOAD));
  psn_tb_configure(env, slices);
  for (int round = 0; round < 3; round++) begin
    int unsigned hdr_words = LOAD_HDR_BITS / env.width;
    int unsigned keep;
    env.patterns.sync(env.cores);
    load = env.patterns.build(slices, k, p);
    keep = hdr_words + $urandom_range(load.frame.size() - hdr_words - 1, 0);
    if (round == 0) keep = 1;
    cut.delete();
    for (int i = 0; i < int'(keep); i++) cut.push_back(load.frame[i]);
    foreach (pulses_before[j]) pulses_before[j] = env.pulses_seen[j];
    env.send(SRC_PINS, cut);
    if (round == 2) env.ring_reset(10);
    else env.send(SRC_PINS, psn_tb_read_frame(env.width, 2, NREG_ID));
    env.wait_cycles(4);
    foreach (slices[s]) begin
      int unsigned j = slices[s].node;
      int unsigned whole = 0;
      for (int pk = 0; pk < int'(k); pk++) begin
        longint last_bit = longint'(pk) * p + slices[s].offset + slices[s].n_si - 1;
        if (keep > hdr_words && last_bit / env.width < keep - hdr_words) whole++;
      end
      psn_tb_report::check_eq(env.pulses_seen[j] - pulses_before[j], whole,
                              $sformatf("pulses of node %0d before the cut after word %0d", j, keep));
    end
    for (int j = 0; j < PSN_NODES; j++)
      psn_tb_check_status(env, j, 8'h2, $sformatf("cut after word %0d", keep));
    psn_tb_check_err(env, 8'h10, "truncated LOAD");
    psn_tb_clear_status(env);
    env.node_write(SRC_PINS, 0, NREG_FAIL_COUNT, 0);
  end
endtask

// RESET in the middle of a single-pulse and of a handshake capture, from the pins inside the gap
task automatic test_reset_capture(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned p = 4 * env.width;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(1, 24, 8, 0, RESP_OFF));
  psn_tb_configure(env, slices, 1'b0, 7);
  env.configure(1, slices[1], 1'b1, 0);
  env.responders[1].min_delay = 30;
  env.responders[1].max_delay = 40;
  for (int round = 0; round < 4; round++) begin
    int unsigned at = 4 * round;
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load before RESET %0d", round));
    env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'd60), env.width));
    env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_RESET, 16'd30), env.width), 30, at);
    env.sent[SRC_PINS] += 2 * (HDR_BITS / env.width);
    env.wait_quiet(60);
    env.patterns.sync(env.cores);
    psn_tb_check_status(env, 0, 8'h08, $sformatf("RESET %0d cycles into a single-pulse capture", at));
    psn_tb_check_status(env, 1, 8'h08, $sformatf("RESET %0d cycles into a handshake capture", at));
    psn_tb_check_err(env, 8'h01, "RESET inside the gap");
    psn_tb_clear_status(env);
  end
  env.responders[1].min_delay = 1;
  env.responders[1].max_delay = 6;
endtask

// Acknowledge one cycle before, at and after the timeout, and during a RESET, then the next LOAD
task automatic test_handshake_timeout(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned p = 4 * env.width;
  int offsets[5] = '{-1, 0, 1, 2, -10};
  bit [31:0] status;
  int unsigned settle = 4;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(2, 20, 1, 1, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(3, 30, 16, 8, RESP_COMPARE));
  psn_tb_configure(env, slices, 1'b1, settle);
  foreach (offsets[i]) begin
    bit timed_out = offsets[i] > 0;
    foreach (env.responders[j]) begin
      env.responders[j].timed = 1'b1;
      env.responders[j].timed_offset = offsets[i];
    end
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load before offset %0d", offsets[i]));
    if (offsets[i] == -10) begin
      // RESET from the pins while the request is up; the acknowledge comes during it
      env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'd60), env.width));
      env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_RESET, 16'd60), env.width), 60,
                          24 - HDR_BITS / env.width);
      env.sent[SRC_PINS] += 2 * (HDR_BITS / env.width);
      env.wait_quiet(60);
      env.patterns.sync(env.cores);
      env.send(SRC_STREAM, env.patterns.build(slices, psn_tb_longest(env), p).frame);
    end else begin
      // The next LOAD comes straight after the gap, while a timed-out node still waits
      env.patterns.sync(env.cores);
      psn_tb_stream_gapped(env, 60, env.patterns.build(slices, psn_tb_longest(env), p).frame);
    end
    env.wait_cycles(40);
    env.patterns.sync(env.cores);
    foreach (slices[s]) begin
      env.node_read(SRC_PINS, slices[s].node, NREG_STATUS, status);
      psn_tb_report::check_eq(status[NSTAT_CAP_TIMEOUT], timed_out,
                              $sformatf("node %0d CAP_TIMEOUT, acknowledge at timeout %0d",
                                        slices[s].node, offsets[i]));
      if (offsets[i] == -10)
        psn_tb_report::check(status[NSTAT_CAP_OVERRUN], $sformatf("node %0d CAP_OVERRUN from the RESET", slices[s].node));
    end
    psn_tb_check_err(env, (offsets[i] == -10) ? 8'h01 : 8'h00, $sformatf("offset %0d", offsets[i]));
    psn_tb_clear_status(env);
  end
  foreach (env.responders[j]) env.responders[j].timed = 1'b0;
  psn_tb_run_load(env, slices, psn_tb_longest(env), p, "load after the timeouts");
endtask

// Test-mode entry and exit, with a LOAD inside the busy window and one just after it
task automatic test_test_mode(psn_tb_env env);
  psn_tb_slice slices[$];
  psn_tb_load load;
  psn_frame_t frame;
  bit [31:0] status;
  int unsigned p = 2 * env.width;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 4, RESP_COMPARE));
  for (int s = 0; s < 8; s += 3) begin
    env.configure(0, slices[0], 1'b0, s);
    env.patterns.sync(env.cores);
    frame = psn_tb_write_frame(env.width, 0, NREG_CTRL, 3);
    load = env.patterns.build(slices, 2, p);
    foreach (load.frame[i]) frame.push_back(load.frame[i]);
    env.send(SRC_PINS, frame);
    env.wait_cycles(10);
    psn_tb_check_status(env, 0, 8'h20, $sformatf("LOAD in the entry window, settle %0d", s));
    psn_tb_clear_status(env);
    psn_tb_run_load(env, slices, 3, p, $sformatf("load after entry, settle %0d", s));
    env.node_write(SRC_PINS, 0, NREG_CTRL, 0);
    env.wait_cycles(3 + s);
    env.node_write(SRC_PINS, 0, NREG_CTRL, 3);
    env.wait_cycles(8 + s);
    env.node_read(SRC_PINS, 0, NREG_STATUS, status);
    psn_tb_report::check_eq(status, 0, "no error after exit and entry");
    env.node_write(SRC_PINS, 0, NREG_CTRL, 0);
    env.wait_cycles(12);
  end
endtask

// Every node error, one at a time
task automatic test_node_errors(psn_tb_env env);
  psn_tb_slice slices[$];
  psn_tb_slice bad;
  bit bits[$];
  psn_frame_t frame;
  int unsigned p = 4 * env.width;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  psn_tb_configure(env, slices, 1'b0, 3);
  env.patterns.sync(env.cores);

  // CFG_ERR: no scan-in channel, the reserved mode, a slice past P, and a gap too short
  bad = psn_tb_make_slice(0, 0, 0, 4, RESP_COMPARE);
  env.configure(0, bad, 1'b0, 3);
  env.send(SRC_PINS, env.patterns.build(slices, 2, p).frame);
  psn_tb_check_status(env, 0, 8'h04, "N_SI of 0");
  psn_tb_clear_status(env);
  bad = psn_tb_make_slice(0, 0, 4, 4, RESP_RESERVED);
  env.configure(0, bad, 1'b0, 3);
  env.send(SRC_PINS, env.patterns.build(slices, 2, p).frame);
  psn_tb_check_status(env, 0, 8'h04, "RESP of 3");
  psn_tb_clear_status(env);
  bad = psn_tb_make_slice(0, p - 23, 8, 8, RESP_COMPARE);
  env.configure(0, bad, 1'b0, 3);
  env.send(SRC_PINS, env.patterns.build(slices, 2, p).frame);
  psn_tb_check_status(env, 0, 8'h04, "slice past P");
  psn_tb_clear_status(env);
  env.configure(0, slices[0], 1'b0, 3);
  env.capture(6);
  psn_tb_check_status(env, 0, 8'h04, "gap below 2S + 1");
  psn_tb_clear_status(env);

  // CAP_OVERRUN: a frame from the pins inside the capture
  env.pins.push_frame(psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'd20), env.width));
  env.sent[SRC_PINS] += HDR_BITS / env.width;
  env.send(SRC_PINS, psn_tb_read_frame(env.width, 3, NREG_ID));
  env.wait_quiet(20);
  psn_tb_check_status(env, 0, 8'h08, "sof during a capture");
  psn_tb_check_err(env, 8'h01, "sof during a capture");
  psn_tb_clear_status(env);

  // CAP_TIMEOUT: no acknowledge at all
  env.configure(0, slices[0], 1'b1, 3);
  env.responders[0].timed = 1'b1;
  env.responders[0].timed_offset = 30;
  env.patterns.sync(env.cores);
  psn_tb_stream_gapped(env, 40, env.patterns.build(slices, 1, p).frame);
  env.responders[0].timed = 1'b0;
  env.wait_cycles(60);
  psn_tb_check_status(env, 0, 8'h10, "no acknowledge");
  psn_tb_clear_status(env);
  env.configure(0, slices[0], 1'b0, 3);

  // BUSY_ERR: a LOAD straight after test-mode entry
  env.node_write(SRC_PINS, 0, NREG_CTRL, 0);
  env.wait_cycles(20);
  frame = psn_tb_write_frame(env.width, 0, NREG_CTRL, 3);
  env.patterns.sync(env.cores);
  begin
    psn_tb_load load = env.patterns.build(slices, 2, p);
    foreach (load.frame[i]) frame.push_back(load.frame[i]);
  end
  env.send(SRC_PINS, frame);
  env.wait_cycles(20);
  psn_tb_check_status(env, 0, 8'h20, "LOAD in the entry window");
  psn_tb_clear_status(env);

  // FAIL
  psn_tb_run_load(env, slices, 2, p, "planted fail", 1'b0, 0, 1);
  psn_tb_check_status(env, 0, 8'h40, "planted fail");
  psn_tb_clear_status(env);

  // SHIFT_OVERRUN: an unpaced LOAD to a repair node
  env.node_write(SRC_PINS, 4, NREG_CTRL, 3);
  for (int b = 0; b < 72; b++) bits.push_back(1'($urandom));
  frame = psn_tb_load_frame(env.width, psn_hdr_load(6'd4, 16'd1, 12'd72, 1'b0, 1'b0, 1'b1), bits);
  env.send(SRC_PINS, frame);
  env.wait_cycles(80);
  psn_tb_check_status(env, 4, 8'h80, "unpaced repair LOAD");
  psn_tb_report::check(env.chains[0].updates == 0, "no update after an overrun");

  // A paced one updates
  env.pins.max_idle = 0;
  frame = psn_tb_load_frame(env.width, psn_hdr_load(6'd4, 16'd1, 12'd72, 1'b0, 1'b0, 1'b1), bits);
  for (int i = 0; i < frame.size(); i++) env.pins.queue.push_back('{frame[i], (i > int'(LOAD_HDR_BITS / env.width)) ? env.width : 0});
  env.sent[SRC_PINS] += frame.size();
  env.wait_quiet(env.width + 20);
  psn_tb_report::check(env.chains[0].updates == 1, "one update after a paced repair LOAD");
  for (int i = 0; i < 72; i++)
    psn_tb_report::check_eq(env.chains[0].latches[71-i], bits[i], $sformatf("repair latch %0d", 71 - i));
  psn_tb_check_status(env, 4, 8'h80, "paced repair LOAD adds no error");
  env.node_write(SRC_PINS, 4, NREG_CTRL, 0);
endtask
