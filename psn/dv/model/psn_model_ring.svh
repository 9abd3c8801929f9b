// The reference ring: host, scan nodes, repair nodes, extra nodes and bus stages

class psn_model_ring;
  int width;
  int unsigned extra_nodes;
  int unsigned extra_stages;
  psn_model_host host;
  psn_model_part parts[$];
  psn_model_scan_node scan[PSN_SCAN_NODES];
  psn_model_repair_node repair[PSN_REPAIR_NODES];
  psn_model_scan_node extra[$];
  localparam int unsigned SCAN_CHANNELS[PSN_SCAN_NODES] = '{8, 8, 1, 16};

  function new(int unsigned width, bit repair_en, int unsigned max_latency,
               int unsigned extra_nodes, int unsigned extra_stages, int mux_settle);
    psn_model_stage stage;
    this.width = width;
    this.extra_nodes = extra_nodes;
    this.extra_stages = extra_stages;
    host = new(width, max_latency, repair_en);
    for (int j = 0; j < PSN_NODES; j++) begin
      if (j < PSN_SCAN_NODES) begin
        scan[j] = new(width, SCAN_CHANNELS[j], mux_settle);
        scan[j].rst_node = j;
        parts.push_back(scan[j]);
      end else begin
        repair[j-PSN_SCAN_NODES] = new(width);
        repair[j-PSN_SCAN_NODES].rst_node = j;
        parts.push_back(repair[j-PSN_SCAN_NODES]);
      end
      stage = new(width);
      stage.rst_node = j;
      parts.push_back(stage);
    end
    for (int j = 0; j < int'(extra_nodes); j++) begin
      psn_model_scan_node node = new(width, 1, mux_settle);
      extra.push_back(node);
      parts.push_back(node);
    end
    for (int j = 0; j < int'(extra_stages); j++) begin
      stage = new(width);
      parts.push_back(stage);
    end
  endfunction

  function int unsigned latency();
    return parts.size();
  endfunction

  function int unsigned node_count();
    return PSN_NODES + extra_nodes;
  endfunction

  // Cycle of a word on the input of enumeration index j, for a word admitted in cycle n
  function longint node_input_cycle(int unsigned j, longint n);
    return n + 2 * j;
  endfunction

  // One cycle: the outputs of cycle x from the inputs of cycle x, then the state of x + 1
  function void step(longint x, const ref psn_ring_in_t in, ref psn_ring_out_t out);
    psn_word_t bus[$];
    psn_word_t word;
    bit part_rst;

    host.outputs(x, in, out);
    foreach (parts[i]) begin
      part_rst = in.rst_n && (parts[i].rst_node < 0 || in.node_rst_n[parts[i].rst_node]);
      parts[i].in_rst = parts[i].rst.in_reset(part_rst);
      parts[i].rst.advance(part_rst);
    end

    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      psn_model_scan_node node = scan[j];
      out.si[j] = node.si_r;
      out.se[j] = node.se_r;
      out.clk_en[j] = node.clk_en_r;
      out.clk_sel_func[j] = node.sel_r;
      out.cap_req[j] = node.req_r;
      out.test_mode[j] = node.tm_r;
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++) begin
      psn_model_repair_node node = repair[r];
      out.rep_shift[r] = node.shift_r;
      out.rep_si[r] = node.recirc_r ? in.rep_so[r] : node.si_r;
      out.rep_update[r] = node.update_r;
      out.rep_capture[r] = node.capture_r;
      out.rep_test_mode[r] = node.tm_r;
    end

    // Every part reads its neighbour's output register of this cycle
    word = out.ring;
    foreach (parts[i]) begin
      bus.push_back(word);
      word = parts[i].bus_out();
    end

    for (int j = 0; j < PSN_SCAN_NODES; j++) scan[j].set_core_inputs(in.so[j], in.cap_ack[j]);
    for (int r = 0; r < PSN_REPAIR_NODES; r++) repair[r].set_core_inputs(in.rep_so[r]);
    foreach (extra[i]) extra[i].set_core_inputs('0, 1'b0);
    foreach (parts[i]) begin
      if (parts[i].in_rst) parts[i].reset_state();
      else parts[i].step(x, bus[i]);
    end
    host.step(x, in, word);
    host.rst.advance(in.rst_n);
  endfunction
endclass
