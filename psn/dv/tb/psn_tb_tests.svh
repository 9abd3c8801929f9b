// Ring tests: enumeration, registers, loads and captures

function automatic bit [31:0] psn_tb_node_id(int unsigned node);
  if (node == 4 || node == 5) return {NODE_ID_MAGIC, 8'd0, NODE_TYPE_REPAIR};
  if (node < 4) return {NODE_ID_MAGIC, 8'(psn_model_ring::SCAN_CHANNELS[node]), NODE_TYPE_SCAN};
  return {NODE_ID_MAGIC, 8'd1, NODE_TYPE_SCAN};
endfunction

function automatic bit [31:0] psn_tb_host_id(psn_tb_env env);
  return {HOST_ID_MAGIC, 8'(env.max_latency), 7'd0, env.repair_en, 8'(env.width)};
endfunction

task automatic psn_tb_enumerate(psn_tb_env env, int unsigned source = SRC_PINS);
  int unsigned count;
  env.enumerate(source, count);
  psn_tb_report::check_eq(count, env.model.node_count() > 62 ? 63 : env.model.node_count(),
                          "ENUM node count");
endtask

// Slice and mode of each node, then test mode and enable
task automatic psn_tb_configure(psn_tb_env env, psn_tb_slice slices[$], bit cap_hs = 1'b0,
                                int unsigned settle = 0);
  foreach (slices[s]) env.configure(slices[s].node, slices[s], cap_hs, settle);
  foreach (slices[s]) env.enter_test_mode(slices[s].node);
endtask

function automatic void psn_tb_fails_now(psn_tb_env env, ref int unsigned fails[PSN_SCAN_NODES]);
  foreach (fails[j]) fails[j] = env.model.scan[j].fail_count;
endfunction

// One LOAD from the pattern builder, with every check the core models allow
task automatic psn_tb_run_load(psn_tb_env env, psn_tb_slice slices[$], int unsigned k,
                           int unsigned p, string what, bit first = 1'b0,
                           int plant_node = -1, int plant_packet = -1,
                           int unsigned source = SRC_PINS, bit exact_unload = 1'b1);
  psn_tb_load load;
  psn_frame_t back;
  int unsigned fails[PSN_SCAN_NODES];
  int unsigned expected_words;
  foreach (fails[j]) fails[j] = 0;
  foreach (slices[s]) fails[slices[s].node] = env.model.scan[slices[s].node].fail_count;
  env.patterns.sync(env.cores);
  load = env.patterns.build(slices, k, p, first, plant_node, plant_packet);
  expected_words = LOAD_HDR_BITS / env.width + (k * p + env.width - 1) / env.width;
  if (source != SRC_PINS) env.set_source(source);
  psn_tb_report::check_eq(load.frame.size(), expected_words, {what, ": LOAD words"});
  env.exchange(source, load.frame, back);
  psn_tb_report::check_eq(back.size(), load.frame.size(), {what, ": LOAD returns whole"});
  if (exact_unload) env.check_unload(load, back, what);
  env.wait_cycles(8);
  foreach (slices[s]) env.check_shadow(slices[s].node, what);
  env.check_compare(load, fails, what, source);
  if (source != SRC_PINS) env.set_source(SRC_PINS);
endtask

// Every node of the slices captures once; the pattern builder predicts what the chains hold
task automatic psn_tb_capture_all(psn_tb_env env, psn_tb_slice slices[$], int unsigned gap,
                                  int unsigned source = SRC_PINS);
  env.patterns.sync(env.cores);
  env.capture(gap, source);
  env.wait_cycles(4);
  foreach (slices[s]) begin
    env.patterns.capture(slices[s].node);
    env.check_shadow(slices[s].node, "capture");
  end
  env.patterns.sync(env.cores);
endtask

task automatic test_smoke(psn_tb_env env);
  bit [31:0] data;
  int unsigned sources[3] = '{SRC_PINS, SRC_STREAM, SRC_APB};
  env.apb_read_ok(HREG_ID, data);
  psn_tb_report::check_eq(data, psn_tb_host_id(env), "host ID");
  foreach (sources[i]) begin
    int unsigned source = sources[i];
    env.set_source(source);
    psn_tb_enumerate(env, source);
    env.apb_read_ok(HREG_ENUM, data);
    psn_tb_report::check_eq(data, {15'd0, 1'b1, 8'(env.model.latency()), 2'd0, 6'(PSN_NODES)},
                            "host ENUM register");
    for (int j = 0; j < PSN_NODES; j++) begin
      env.node_check(source, j, NREG_ID, psn_tb_node_id(j), $sformatf("node %0d ID", j));
      env.node_check(source, j, NREG_ADDR, {23'd0, 1'b1, 2'd0, 6'(j)}, $sformatf("node %0d ADDR", j));
      env.node_write(source, j, NREG_CTRL, 32'h2);
      env.node_check(source, j, NREG_CTRL, 32'h2, $sformatf("node %0d CTRL", j));
      if (j < PSN_SCAN_NODES) begin
        env.node_write(source, j, NREG_SLICE, 32'h0304_0011 + i);
        env.node_check(source, j, NREG_SLICE, 32'h0304_0011 + i, $sformatf("node %0d SLICE", j));
      end
      env.node_write(source, j, NREG_CTRL, 32'h0);
    end
    env.node_check(source, ADDR_BROADCAST, NREG_ID, 32'h0, "broadcast READ returns the slot");
  end
  env.set_source(SRC_PINS);
endtask

// Four slices: offset 0, across a word boundary, one channel, and ending at P - 1
function automatic void psn_tb_slices(psn_tb_env env, bit [1:0] resp, int unsigned p,
                                      ref psn_tb_slice slices[$]);
  int unsigned w = env.width;
  psn_tb_slice s3;
  slices.delete();
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, resp));
  slices.push_back(psn_tb_make_slice(1, 2 * w - 3, 5, 4, resp));
  slices.push_back(psn_tb_make_slice(2, 2 * w + 12, 1, 1, resp));
  s3 = psn_tb_make_slice(3, 0, 16, 8, resp);
  s3.offset = p - s3.length();
  slices.push_back(s3);
endfunction

function automatic int unsigned psn_tb_longest(psn_tb_env env);
  int unsigned best = 0;
  foreach (env.cores[j]) if (env.cores[j].longest() > best) best = env.cores[j].longest();
  return best;
endfunction

task automatic test_load_compare(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned p = 6 * env.width + 1;
  int unsigned k = psn_tb_longest(env) + 1;
  psn_tb_enumerate(env);
  psn_tb_slices(env, RESP_COMPARE, p, slices);
  psn_tb_configure(env, slices);

  psn_tb_run_load(env, slices, k, p, "first load", 1'b1);
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, k, p, "load after capture", 1'b0, 1, 2);
  env.node_check(SRC_PINS, 1, NREG_FIRST_FAIL, {16'd2, 16'd1}, "FIRST_FAIL of node 1");
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, 1, p, "K = 1", 1'b0, 3, 0);
  psn_tb_run_load(env, slices, k, p, "stream load", 1'b0, 0, int'(k) - 1, SRC_STREAM);
  psn_tb_run_load(env, slices, 3, p, "APB load", 1'b0, -1, -1, SRC_APB);

  // Idle cycles between the scan-in and the care words delay the compare
  env.pins.max_idle = 4;
  psn_tb_run_load(env, slices, k, p, "pins with idle cycles", 1'b0, 2, 1);
  psn_tb_run_load(env, slices, k, p, "pins with idle cycles again", 1'b0, 1, int'(k) - 2);
  env.pins.max_idle = 0;
endtask

task automatic test_load_unload(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned p = 6 * env.width + 1;
  int unsigned k = psn_tb_longest(env) + 1;
  psn_tb_enumerate(env);
  psn_tb_slices(env, RESP_UNLOAD, p, slices);
  slices[3] = psn_tb_make_slice(3, p - 32, 16, 16, RESP_UNLOAD);
  psn_tb_configure(env, slices);

  psn_tb_run_load(env, slices, k, p, "first unload", 1'b1);
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, k, p, "unload after capture");
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, 1, p, "K = 1 unload");
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, k, p, "stream unload", 1'b0, -1, -1, SRC_STREAM);

  // Idle cycles do not change what is unloaded
  env.pins.max_idle = 4;
  psn_tb_run_load(env, slices, k, p, "unload with idle cycles");
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, k, p, "unload with idle cycles after capture");
  env.pins.max_idle = 0;
  psn_tb_run_load(env, slices, k, p, "APB unload", 1'b0, -1, -1, SRC_APB);
endtask

// The least unload P, and one below it, where the node must refuse the LOAD
task automatic test_unload_min_p(psn_tb_env env);
  psn_tb_slice slices[$];
  psn_frame_t back;
  psn_tb_load load;
  int unsigned w = env.width;
  int unsigned p = 3 * w - 1;
  int unsigned k = psn_tb_longest(env) + 1;
  bit [31:0] status;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(3, 0, 8, 8, RESP_UNLOAD));
  slices.push_back(psn_tb_make_slice(0, p - 16, 8, 8, RESP_UNLOAD));
  slices.push_back(psn_tb_make_slice(1, 16, 4, 4, RESP_COMPARE));
  psn_tb_configure(env, slices);

  psn_tb_run_load(env, slices, k, p, "unload at the least P", 1'b1);
  psn_tb_capture_all(env, slices, 1);
  psn_tb_run_load(env, slices, k, p, "unload at the least P after capture");

  // One below: both unload nodes refuse, and the payload passes unchanged
  p = 3 * w - 2;
  slices[1].offset = p - 16;
  env.patterns.sync(env.cores);
  load = env.patterns.build(slices, 4, p);
  env.exchange(SRC_PINS, load.frame, back);
  psn_tb_report::check(back.size() == load.frame.size(), "refused LOAD returns whole");
  for (int i = 0; i < back.size() && i < load.frame.size(); i++)
    psn_tb_report::check_eq(back[i].data, load.frame[i].data, $sformatf("refused LOAD word %0d", i));
  env.node_check(SRC_PINS, 3, NREG_STATUS, 32'h4, "node 3 CFG_ERR at P = 3W - 2");
  env.node_check(SRC_PINS, 0, NREG_STATUS, 32'h4, "node 0 CFG_ERR at P = 3W - 2");
  env.node_read(SRC_PINS, 1, NREG_STATUS, status);
  psn_tb_report::check(!status[NSTAT_CFG_ERR], "compare node takes P = 3W - 2");

  // The review's case: P = W with eight scan-in and eight unload bits, K = 4
  env.node_write(SRC_PINS, 3, NREG_STATUS, 32'hFF);
  env.node_write(SRC_PINS, 0, NREG_STATUS, 32'hFF);
  slices.delete();
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_UNLOAD));
  env.patterns.sync(env.cores);
  load = env.patterns.build(slices, 4, w);
  env.exchange(SRC_PINS, load.frame, back);
  env.node_check(SRC_PINS, 0, NREG_STATUS, 32'h4, "node 0 CFG_ERR at P = W in unload mode");

  // Compare mode takes any P of at least W
  env.node_write(SRC_PINS, 0, NREG_STATUS, 32'hFF);
  slices[0].resp = RESP_COMPARE;
  slices[0].n_so = 4;
  env.configure(0, slices[0]);
  psn_tb_run_load(env, slices, k, w, "compare at P = W", 1'b0, 0, 1);
  slices[0].n_si = 4;
  slices[0].n_so = 8;
  slices[0].offset = 0;
  env.configure(0, slices[0]);
  env.node_write(SRC_PINS, 0, NREG_STATUS, 32'hFF);
  env.patterns.sync(env.cores);
  load = env.patterns.build(slices, 4, w - 1);
  env.exchange(SRC_PINS, load.frame, back);
  env.node_check(SRC_PINS, 0, NREG_STATUS, 32'h4, "node 0 CFG_ERR at P = W - 1");
endtask

// LOAD lengths on the pins with no idle cycles, against the formula and the ring latency
task automatic test_load_length(psn_tb_env env);
  int unsigned ks[4] = '{1, 3, 7, 200};
  int unsigned ps[4] = '{1, 17, 100, 33};
  psn_tb_enumerate(env);
  foreach (ks[i]) begin
    bit bits[$];
    psn_frame_t frame;
    psn_frame_t back;
    longint first_return;
    longint sent_before = env.pins.sent;
    longint admitted_before = env.model.host.admitted_words;
    int unsigned words;
    for (int b = 0; b < ks[i] * ps[i]; b++) bits.push_back(1'($urandom));
    frame = psn_tb_load_frame(env.width, psn_hdr_load(6'd20, 16'(ks[i]), 12'(ps[i])), bits);
    words = LOAD_HDR_BITS / env.width + (ks[i] * ps[i] + env.width - 1) / env.width;
    psn_tb_report::check_eq(frame.size(), words, "LOAD frame words");
    first_return = env.returned[SRC_PINS].size();
    env.exchange(SRC_PINS, frame, back);
    psn_tb_report::check_eq(env.model.host.admitted_words - admitted_before, words,
                            "words the model admits for the LOAD");
    psn_tb_report::check_eq(back.size(), words, "LOAD words returned");
    psn_tb_report::check_eq(env.returned[SRC_PINS][first_return+words-1].cycle
                            - env.returned[SRC_PINS][first_return].cycle, words - 1,
                            "LOAD returns back to back");
    psn_tb_report::check_eq(env.returned[SRC_PINS][first_return+words-1].cycle,
                            env.pins.last_sent + 2 + 12 + 1,
                            "last LOAD word returns after two pin registers, twelve stages and the pin output");
    for (int j = 0; j < int'(words) && j < back.size(); j++)
      psn_tb_report::check_eq(back[j].data, frame[j].data, "LOAD word to no node returns unchanged");
  end
endtask

// Single-pulse capture at every settle value, at the least gap and one below
task automatic test_capture_single(psn_tb_env env);
  psn_tb_slice slices[$];
  bit [31:0] status;
  int unsigned p = 4 * env.width;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(2, 40, 1, 1, RESP_COMPARE));
  psn_tb_configure(env, slices);
  for (int s = 0; s < 8; s++) begin
    foreach (slices[i]) env.configure(slices[i].node, slices[i], 1'b0, s);
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load before settle %0d", s));
    psn_tb_capture_all(env, slices, 2 * s + 1, (s % 2) ? SRC_STREAM : SRC_PINS);
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load after settle %0d", s));
    env.node_read(SRC_PINS, 0, NREG_STATUS, status);
    psn_tb_report::check_eq(status, 0, $sformatf("no error at settle %0d, gap %0d", s, 2 * s + 1));
    if (s != 0) begin
      env.capture(2 * s, SRC_PINS);
      env.node_check(SRC_PINS, 0, NREG_STATUS, 32'h4, $sformatf("CFG_ERR at settle %0d, gap %0d", s, 2 * s));
      env.node_write(SRC_PINS, 0, NREG_STATUS, 32'hFF);
      env.node_write(SRC_PINS, 2, NREG_STATUS, 32'hFF);
    end
  end
  psn_tb_report::check(env.model.scan[0].captures == 8, "eight captures at node 0");
endtask

// Handshake capture with the acknowledge at random delays
task automatic test_capture_handshake(psn_tb_env env);
  psn_tb_slice slices[$];
  bit [31:0] status;
  int unsigned p = 4 * env.width;
  int unsigned settle;
  psn_tb_enumerate(env);
  slices.push_back(psn_tb_make_slice(0, 0, 8, 8, RESP_COMPARE));
  slices.push_back(psn_tb_make_slice(3, 20, 16, 8, RESP_COMPARE));
  psn_tb_configure(env, slices, 1'b1, 2);
  for (int round = 0; round < 6; round++) begin
    settle = $urandom_range(7, 0);
    foreach (slices[i]) env.configure(slices[i].node, slices[i], 1'b1, settle);
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load before handshake %0d", round));
    psn_tb_capture_all(env, slices, 2 * settle + 60, SRC_STREAM);
    psn_tb_run_load(env, slices, psn_tb_longest(env), p, $sformatf("load after handshake %0d", round));
    env.node_read(SRC_PINS, 3, NREG_STATUS, status);
    psn_tb_report::check_eq(status, 0, $sformatf("no error after handshake %0d", round));
  end
  psn_tb_report::check(env.responders[0].handshakes == 6, "six handshakes at node 0");
endtask
