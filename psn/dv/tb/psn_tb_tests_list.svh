// Random programs, the test list and its dispatch

// Random slices on a random set of scan nodes, placed without overlap in a random P
function automatic int unsigned psn_tb_random_slices(psn_tb_env env, ref psn_tb_slice slices[$]);
  int unsigned order[$];
  int unsigned at = $urandom_range(5, 0);
  int unsigned p;
  bit unload = 1'b0;
  slices.delete();
  for (int j = 0; j < PSN_SCAN_NODES; j++) if ($urandom_range(3, 0) != 0) order.push_back(j);
  if (order.size() == 0) order.push_back($urandom_range(PSN_SCAN_NODES - 1, 0));
  order.shuffle();
  foreach (order[i]) begin
    int unsigned n_ch = psn_model_ring::SCAN_CHANNELS[order[i]];
    bit [1:0] resp = 2'($urandom_range(2, 0));
    psn_tb_slice slice = new(order[i], at, $urandom_range(n_ch, 1), 0, resp);
    if (resp != RESP_OFF) slice.n_so = $urandom_range(n_ch, 1);
    if (resp == RESP_UNLOAD) unload = 1'b1;
    slices.push_back(slice);
    at += slice.length() + $urandom_range(9, 0);
  end
  p = at + $urandom_range(12, 0);
  if (p < env.width) p = env.width;
  if (unload && p < 3 * env.width - 1) p = 3 * env.width - 1 + $urandom_range(4, 0);
  return p;
endfunction

task automatic test_random(psn_tb_env env);
  psn_tb_slice slices[$];
  int unsigned sources[3] = '{SRC_PINS, SRC_STREAM, SRC_APB};
  env.pins.max_idle = $urandom_range(2, 0);
  env.stream.pause_percent = $urandom_range(1, 0) ? 0 : $urandom_range(30, 5);
  env.sink.ready_percent = $urandom_range(1, 0) ? 100 : $urandom_range(90, 30);
  psn_tb_info_config(env);
  psn_tb_enumerate(env);
  for (int config_index = 0; config_index < 3; config_index++) begin
    int unsigned p = psn_tb_random_slices(env, slices);
    int unsigned settle = $urandom_range(7, 0);
    bit handshake = $urandom_range(1, 0);
    psn_tb_report::info($sformatf("configuration %0d: P %0d, %0d slices, settle %0d, handshake %0d",
                                  config_index, p, slices.size(), settle, handshake));
    foreach (slices[s])
      psn_tb_report::info($sformatf("  node %0d: offset %0d, N_SI %0d, N_SO %0d, RESP %0d", slices[s].node,
                                    slices[s].offset, slices[s].n_si, slices[s].n_so, slices[s].resp));
    for (int j = 0; j < PSN_SCAN_NODES; j++) env.node_write(SRC_PINS, j, NREG_CTRL, 0);
    env.wait_cycles(16);
    psn_tb_configure(env, slices, handshake, settle);
    for (int step = 0; step < 6; step++) begin
      int unsigned source = sources[$urandom_range(2, 0)];
      int unsigned choice = $urandom_range(9, 0);
      bit exact = 1'b1;
      env.set_source(source);
      if (choice < 5) begin
        int plant = $urandom_range(1, 0) ? int'(slices[$urandom_range(slices.size() - 1, 0)].node) : -1;
        int unsigned k = $urandom_range(psn_tb_longest(env) + 2, 1);
        psn_tb_run_load(env, slices, k, p, $sformatf("random load %0d.%0d", config_index, step),
                    step == 0, plant, $urandom_range(k - 1, 0), source, exact);
      end else if (choice < 8) begin
        psn_tb_capture_all(env, slices, handshake ? 2 * settle + 60 : 2 * settle + 1 + $urandom_range(3, 0),
                           source);
      end else begin
        int unsigned j = slices[$urandom_range(slices.size() - 1, 0)].node;
        bit [7:0] index = 8'($urandom_range(8, 0));
        bit [31:0] expected = env.model.scan[j].reg_read(index);
        env.node_check(source, j, index, expected, $sformatf("random READ of node %0d register %0d", j, index));
      end
    end
    env.set_source(SRC_PINS);
    foreach (slices[s]) psn_tb_check_status(env, slices[s].node, env.model.scan[slices[s].node].status & 8'h40,
                                             "no error but FAIL");
    psn_tb_clear_status(env);
  end
endtask

function automatic void psn_tb_info_config(psn_tb_env env);
  psn_tb_report::info($sformatf("pins idle up to %0d, stream pauses %0d%%, sink ready %0d%%",
                                env.pins.max_idle, env.stream.pause_percent, env.sink.ready_percent));
endfunction

function automatic int unsigned psn_tb_shape_of(string name);
  case (name)
    "ring_max_latency": return 1;
    "ring_over_latency": return 2;
    "ring_big": return 3;
    default: return 0;
  endcase
endfunction

task automatic psn_tb_run_test(psn_tb_env env, string name);
  env.start();
  env.reset_all();
  psn_tb_report::info($sformatf("test %s, W %0d, REPAIR_EN %0d, ring latency %0d", name, env.width,
                                env.repair_en, env.model.latency()));
  case (name)
    "smoke": test_smoke(env);
    "load_compare": test_load_compare(env);
    "load_unload": test_load_unload(env);
    "unload_min_p": test_unload_min_p(env);
    "load_length": test_load_length(env);
    "load_trunc": test_load_trunc(env);
    "capture_single": test_capture_single(env);
    "capture_handshake": test_capture_handshake(env);
    "reset_capture": test_reset_capture(env);
    "handshake_timeout": test_handshake_timeout(env);
    "test_mode": test_test_mode(env);
    "read_missing": test_read_missing(env);
    "header_errors": test_header_errors(env);
    "node_errors": test_node_errors(env);
    "host_errors": test_host_errors(env);
    "source_switch": test_source_switch(env);
    "apb_before_enum": test_apb_before_enum(env);
    "apb_long_load": test_apb_long_load(env);
    "stream_rate": test_stream_rate(env);
    "host_reset": test_host_reset(env);
    "reset_error_irq": test_reset_error_irq(env);
    "node_reset": test_node_reset(env);
    "first_access": test_first_access(env);
    "ring_max_latency", "ring_over_latency": test_ring_latency(env);
    "ring_big": test_ring_big(env);
    "random": test_random(env);
    default: psn_tb_report::error($sformatf("unknown test %s", name));
  endcase
  env.wait_quiet();
  psn_tb_report::finish(name);
endtask
