// Testbench environment: drivers, core models, model, scoreboard and the common steps

typedef struct {
  longint    cycle;
  psn_word_t word;
} psn_tb_return_t;

class psn_tb_env;
  virtual psn_tb_if vif;
  int unsigned width;
  bit repair_en;
  int unsigned shape;
  int unsigned max_latency;
  int unsigned seed;

  psn_model_ring model;
  psn_tb_scoreboard scoreboard;
  psn_tb_core cores[PSN_SCAN_NODES];
  psn_tb_responder responders[PSN_SCAN_NODES];
  psn_tb_repair_chain chains[PSN_REPAIR_NODES];
  psn_tb_pins pins;
  psn_tb_stream_source stream;
  psn_tb_stream_sink sink;
  psn_tb_apb apb;
  psn_tb_patterns patterns;

  // What the testbench drives
  bit rst_n = 1'b0;
  bit [5:0] node_rst_n = '1;

  // With +MODEL_ONLY the testbench runs against the model's own outputs, to try tests without RTL
  bit model_only = 1'b0;
  bit trace = 1'b0;

  // Cycle bookkeeping
  longint cycle = 0;
  longint compare_from = 4;
  longint watchdog = 200000;
  psn_ring_in_t last_in;
  psn_ring_out_t last_out;
  psn_ring_out_t last_pred;

  // Pulses each scan node gave its core, as seen on the ports
  int unsigned pulses_seen[PSN_SCAN_NODES];

  // Words sent and returned per source, and the source the testbench last selected
  longint sent[3];
  int unsigned current_source = SRC_PINS;
  psn_tb_return_t returned[3][$];

  function new(virtual psn_tb_if vif, int unsigned width, bit repair_en, int unsigned shape,
               int unsigned extra_nodes, int unsigned extra_stages, int unsigned max_latency,
               int unsigned seed);
    int unsigned lengths[PSN_REPAIR_NODES] = '{72, 40};
    this.vif = vif;
    this.width = width;
    this.repair_en = repair_en;
    this.shape = shape;
    this.max_latency = max_latency;
    this.seed = seed;
    void'($urandom(seed));
    model_only = $test$plusargs("MODEL_ONLY");
    trace = $test$plusargs("TRACE");
    model = new(width, repair_en, max_latency, extra_nodes, extra_stages, MUX_SETTLE_DEFAULT);
    scoreboard = new(width);
    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      cores[j] = new(psn_model_ring::SCAN_CHANNELS[j], 1, 12, 60);
      responders[j] = new(cores[j], model.scan[j]);
    end
    foreach (chains[r]) chains[r] = new(lengths[r]);
    pins = new();
    stream = new();
    sink = new();
    apb = new();
    patterns = new(width);
    foreach (sent[s]) sent[s] = 0;
    drive();
  endfunction

  function void drive();
    vif.rst_n <= rst_n;
    vif.node_rst_n <= node_rst_n;
    vif.tp_vld_i <= pins.drive.vld;
    vif.tp_sof_i <= pins.drive.sof;
    vif.tp_data_i <= pins.drive.data;
    vif.st_tvalid <= stream.tvalid;
    vif.st_tdata <= stream.tvalid ? stream.current.data : '0;
    vif.st_tuser <= stream.tvalid ? stream.current.sof : 1'b0;
    vif.sr_tready <= sink.tready;
    vif.psel <= apb.psel;
    vif.penable <= apb.penable;
    vif.pwrite <= apb.psel ? apb.current.write : 1'b0;
    vif.paddr <= apb.psel ? apb.current.addr : '0;
    vif.pwdata <= apb.psel ? apb.current.data : '0;
    vif.pstrb <= apb.psel ? apb.current.strb : '0;
    vif.pprot <= '0;
    vif.fuse_ack <= 1'b0;
    vif.fuse_data <= '0;
    vif.repair_auto <= 1'b0;
    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      vif.so[j] <= cores[j].so();
      vif.cap_ack[j] <= responders[j].ack;
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++) vif.rep_so[r] <= chains[r].so();
  endfunction

  function void sample(output psn_ring_in_t in, output psn_ring_out_t out);
    in.rst_n = vif.rst_n;
    in.node_rst_n = vif.node_rst_n;
    in.tp = '{vif.tp_vld_i, vif.tp_sof_i, vif.tp_data_i};
    in.st_tvalid = vif.st_tvalid;
    in.st_tdata = vif.st_tdata;
    in.st_tuser = vif.st_tuser;
    in.sr_tready = vif.sr_tready;
    in.psel = vif.psel;
    in.penable = vif.penable;
    in.pwrite = vif.pwrite;
    in.paddr = vif.paddr;
    in.pwdata = vif.pwdata;
    in.pstrb = vif.pstrb;
    in.fuse_ack = vif.fuse_ack;
    in.fuse_data = vif.fuse_data;
    in.repair_auto = vif.repair_auto;
    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      in.so[j] = vif.so[j];
      in.cap_ack[j] = vif.cap_ack[j];
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++) in.rep_so[r] = vif.rep_so[r];

    out.tp = '{vif.tp_vld_o, vif.tp_sof_o, vif.tp_data_o};
    out.ring = '{vif.ring_vld, vif.ring_sof, vif.ring_data};
    out.st_tready = vif.st_tready;
    out.sr_tvalid = vif.sr_tvalid;
    out.sr_tdata = vif.sr_tdata;
    out.sr_tuser = vif.sr_tuser;
    out.pready = vif.pready;
    out.prdata = vif.prdata;
    out.pslverr = vif.pslverr;
    out.fuse_req = vif.fuse_req;
    out.repair_fail = vif.repair_fail;
    out.irq = vif.irq;
    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      out.si[j] = vif.si[j];
      out.se[j] = vif.se[j];
      out.clk_en[j] = vif.clk_en[j];
      out.clk_sel_func[j] = vif.clk_sel_func[j];
      out.cap_req[j] = vif.cap_req[j];
      out.test_mode[j] = vif.test_mode[j];
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++) begin
      out.rep_shift[r] = vif.rep_shift[r];
      out.rep_si[r] = vif.rep_si[r];
      out.rep_update[r] = vif.rep_update[r];
      out.rep_capture[r] = vif.rep_capture[r];
      out.rep_test_mode[r] = vif.rep_test_mode[r];
    end
  endfunction

  // One cycle: sample mid-cycle, step the model, compare, then work out the next inputs
  function void cycle_step(longint n);
    psn_ring_in_t in;
    psn_ring_out_t out;
    psn_ring_out_t pred;
    bit host_rst;
    sample(in, out);
    host_rst = model.host.rst.in_reset(in.rst_n);
    model.step(n, in, pred);
    if (model_only) out = pred;
    if (trace)
      $display("TRACE %0d rst %b ring %b/%b/%h tp %b/%h st %b%b/%h sr %b%b/%h apb %b%b%b %h %h/%h src %0d act %0d open %b fl %b gap %0d route %0d",
               n, in.rst_n, model.host.ring_r.vld, model.host.ring_r.sof, model.host.ring_r.data,
               in.tp.vld, in.tp.data, in.st_tvalid, pred.st_tready, in.st_tdata, pred.sr_tvalid,
               in.sr_tready, pred.sr_tdata, in.psel, in.penable, in.pwrite, in.paddr, in.pwdata,
               pred.prdata, model.host.src, model.host.active_now, model.host.open,
               model.host.flushing, model.host.gap_left, model.host.route.size());
    if (n >= compare_from) scoreboard.compare(in, out, pred, host_rst);
    last_in = in;
    last_out = out;
    last_pred = pred;

    if (out.tp.vld) returned[SRC_PINS].push_back('{n, out.tp});
    if (out.sr_tvalid && in.sr_tready)
      returned[SRC_STREAM].push_back('{n, '{1'b1, out.sr_tuser, out.sr_tdata}});

    for (int j = 0; j < PSN_SCAN_NODES; j++) begin
      if (out.test_mode[j] && out.clk_en[j] && !out.clk_sel_func[j]) begin
        pulses_seen[j]++;
        if (out.se[j]) cores[j].shift(out.si[j]);
        else cores[j].capture(1'b0);
      end
      responders[j].tick(n, out.cap_req[j]);
    end
    for (int r = 0; r < PSN_REPAIR_NODES; r++)
      chains[r].tick(out.rep_shift[r], out.rep_si[r], out.rep_update[r], out.rep_capture[r]);

    pins.next(n);
    stream.next(n, out.st_tready);
    sink.next();
    apb.next(n, out.pready, out.prdata, out.pslverr);
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      cycle = vif.cycle;
      psn_tb_report::cycle = cycle;
      cycle_step(cycle);
      if (cycle > watchdog) begin
        psn_tb_report::error($sformatf("watchdog: test still running after %0d cycles", watchdog));
        psn_tb_report::finish("watchdog");
      end
      @(posedge vif.clk);
      #(DRIVE_DELAY);
      drive();
    end
  endtask

  task start();
    fork
      run();
    join_none
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(negedge vif.clk);
    #1;
  endtask

  // Wait until the end of cycle n has been processed
  task wait_until(longint n);
    while (cycle < n) @(negedge vif.clk);
    #1;
  endtask

  task wait_flush_done();
    longint limit = cycle + 4 * max_latency + 100;
    #1;
    while ((model.host.flushing || model.host.in_rst) && cycle < limit) @(negedge vif.clk);
    #1;
    psn_tb_report::check(!model.host.flushing, "host flush ends");
  endtask

  task reset_all(int unsigned cycles = 6);
    rst_n = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
    current_source = SRC_PINS;
    wait_flush_done();
    foreach (sent[s]) begin
      sent[s] = 0;
      returned[s].delete();
    end
  endtask

  // After a flush the words in the ring are gone, so the counts start afresh
  task resync();
    longint limit = cycle + 2000;
    while (model.host.sr_buf.size() != 0 && cycle < limit) @(negedge vif.clk);
    #1;
    foreach (sent[s]) sent[s] = returned[s].size();
  endtask

  function bit drivers_busy();
    return pins.busy() || stream.busy() || apb.busy();
  endfunction

  task wait_quiet(int unsigned margin = 8);
    longint limit = cycle + 20000;
    #1;
    while ((drivers_busy() || model.host.route.size() != 0 || model.host.tx.size() != 0 ||
            model.host.sr_buf.size() != 0 || model.host.ring_r.vld || model.host.pin_r.vld)
           && cycle < limit)
      @(negedge vif.clk);
    wait_cycles(margin);
  endtask

  // APB

  task apb_do(psn_tb_apb_op op);
    apb.queue.push_back(op);
    while (!op.done) @(negedge vif.clk);
    #1;
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data, output bit slverr);
    psn_tb_apb_op op = new(1'b1, addr, data);
    apb_do(op);
    slverr = op.slverr;
  endtask

  task apb_write_ok(bit [11:0] addr, bit [31:0] data);
    bit slverr;
    apb_write(addr, data, slverr);
    psn_tb_report::check(!slverr, $sformatf("APB write 0x%03h accepted", addr));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    psn_tb_apb_op op = new(1'b0, addr);
    apb_do(op);
    data = op.rdata;
    slverr = op.slverr;
  endtask

  task apb_read_ok(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    apb_read(addr, data, slverr);
    psn_tb_report::check(!slverr, $sformatf("APB read 0x%03h accepted", addr));
  endtask

  task set_source(int unsigned source);
    apb_write_ok(HREG_CTRL, source);
    current_source = source;
  endtask

  // Words to the TX FIFO as it has room, and the RX FIFO read as words come back
  task apb_exchange(psn_frame_t frame, bit read_back = 1'b1);
    int unsigned next = 0;
    longint target;
    bit [31:0] status;
    bit [31:0] data;
    int unsigned free;
    longint limit = cycle + 20000 + 40 * frame.size();
    sent[SRC_APB] += frame.size();
    target = sent[SRC_APB];
    while ((next < frame.size() || (read_back && returned[SRC_APB].size() < target)) &&
           cycle < limit) begin
      apb_read_ok(HREG_FIFO_STATUS, status);
      if (read_back) begin
        repeat (status[7:0]) begin
          apb_read_ok(HREG_RX_DATA, data);
          returned[SRC_APB].push_back('{cycle, '{1'b1, 1'b0, data}});
        end
      end
      free = TX_DEPTH - status[23:16];
      while (free != 0 && next < frame.size()) begin
        apb_write_ok(frame[next].sof ? HREG_TX_DATA_SOF : HREG_TX_DATA, frame[next].data);
        next++;
        free--;
      end
    end
    psn_tb_report::check(cycle < limit, "APB exchange completes");
  endtask

  // Send a frame and wait for its return; a gapped frame leaves its gap on the pins
  task exchange(int unsigned source, psn_frame_t frame, output psn_frame_t back,
                input int unsigned gap_after = 0);
    longint first = sent[source];
    longint limit = cycle + 20000 + 4 * frame.size();
    back.delete();
    if (source != current_source) set_source(source);
    case (source)
      SRC_PINS: begin
        pins.push_frame(frame, gap_after);
        sent[source] += frame.size();
      end
      SRC_STREAM: begin
        stream.push_frame(frame);
        sent[source] += frame.size();
      end
      default: apb_exchange(frame);
    endcase
    while (returned[source].size() < first + frame.size() && cycle < limit)
      @(negedge vif.clk);
    #1;
    psn_tb_report::check(returned[source].size() >= first + frame.size(),
                         $sformatf("frame of %0d words returns to source %0d", frame.size(), source));
    for (longint i = first; i < first + frame.size() && i < returned[source].size(); i++)
      back.push_back(returned[source][i].word);
    if (frame_gap(frame) != 0) wait_cycles(frame_gap(frame));
  endtask

  task send(int unsigned source, psn_frame_t frame, int unsigned gap_after = 0);
    psn_frame_t back;
    exchange(source, frame, back, gap_after);
  endtask

  task node_write(int unsigned source, bit [5:0] addr, bit [7:0] index, bit [31:0] data);
    send(source, psn_tb_write_frame(width, addr, index, data));
  endtask

  task node_read(int unsigned source, bit [5:0] addr, bit [7:0] index, output bit [31:0] data);
    psn_frame_t back;
    exchange(source, psn_tb_read_frame(width, addr, index), back);
    data = (back.size() == (HDR_BITS + WORD_BITS) / width) ? psn_tb_slot_of(back, width) : '0;
  endtask

  // Read a node register and check it against what the model holds
  task node_check(int unsigned source, bit [5:0] addr, bit [7:0] index, bit [31:0] expected,
                  string what);
    bit [31:0] data;
    node_read(source, addr, index, data);
    psn_tb_report::check_eq(data, expected, what);
  endtask

  task enumerate(int unsigned source, output int unsigned count);
    psn_frame_t back;
    exchange(source, psn_tb_enum_frame(width), back);
    count = (back.size() != 0) ? psn_tb_slot_of(back, width) & 6'h3F : 0;
  endtask

  // Test mode, enable, slice and mode of one scan node, through the pins
  task configure(int unsigned node, psn_tb_slice slice, bit cap_hs = 1'b0,
                 int unsigned settle = 0, int unsigned source = SRC_PINS);
    node_write(source, node, NREG_SLICE, slice.slice_reg());
    node_write(source, node, NREG_MODE, {21'd0, 3'(settle), 3'd0, cap_hs, 2'd0, slice.resp});
  endtask

  task enter_test_mode(int unsigned node, int unsigned source = SRC_PINS);
    node_write(source, node, NREG_CTRL, 3);
    wait_cycles(24);
  endtask

  function int unsigned frame_gap(psn_frame_t frame);
    bit [63:0] header = '0;
    int unsigned words = HDR_BITS / width;
    if (frame.size() < words) return 0;
    for (int i = 0; i < int'(words); i++) header |= 64'(frame[i].data) << (i * width);
    if (header[3:0] == FRAME_CAPTURE || header[3:0] == FRAME_RESET) return psn_hdr_gap(header);
    return 0;
  endfunction

  task capture(int unsigned gap, int unsigned source = SRC_PINS);
    send(source, psn_tb_header_frame(psn_hdr_gapped(FRAME_CAPTURE, 16'(gap)), width), gap);
  endtask

  task ring_reset(int unsigned gap, int unsigned source = SRC_PINS);
    send(source, psn_tb_header_frame(psn_hdr_gapped(FRAME_RESET, 16'(gap)), width), gap);
  endtask

  // The LOAD's returned payload, checked against the core models where the node unloads
  function void check_unload(psn_tb_load load, const ref psn_frame_t back, string what);
    if (back.size() != load.frame.size()) return;
    foreach (load.slices[s]) begin
      psn_tb_slice slice = load.slices[s];
      int unsigned j = slice.node;
      int unsigned errors = 0;
      if (slice.resp != RESP_UNLOAD) continue;
      for (int pk = 0; pk < int'(load.k); pk++) begin
        for (int i = 0; i < int'(slice.n_so); i++) begin
          longint b = longint'(pk) * load.p + slice.offset + slice.n_si + i;
          if (load.unknown[j][pk][i]) continue;
          if (psn_tb_payload_bit(back, width, b) != load.response[j][pk][i]) errors++;
        end
      end
      psn_tb_report::check(errors == 0, $sformatf(
                           "%s: node %0d unloads its chain ends (%0d wrong bits)", what, j, errors));
    end
  endfunction

  // The real chains against the pattern builder's copy, wherever no X reached a cell
  function void check_shadow(int unsigned node, string what);
    int unsigned errors = 0;
    psn_tb_core real_core = cores[node];
    psn_tb_core copy = patterns.shadow[node];
    for (int c = 0; c < int'(real_core.n_ch); c++) begin
      for (int i = 0; i < int'(real_core.length[c]); i++) begin
        if (!copy.x_flag[c][i] && copy.cells[c][i] != real_core.cells[c][i]) errors++;
      end
    end
    psn_tb_report::check(errors == 0, $sformatf("%s: node %0d chains hold the loaded values (%0d wrong)",
                                                what, node, errors));
  endfunction

  // FAIL, FAIL_COUNT and FIRST_FAIL of every compare slice against the pattern builder
  task check_compare(psn_tb_load load, int unsigned fails_before[PSN_SCAN_NODES], string what,
                     int unsigned source = SRC_PINS);
    bit [31:0] data;
    foreach (load.slices[s]) begin
      psn_tb_slice slice = load.slices[s];
      int unsigned j = slice.node;
      if (slice.resp != RESP_COMPARE) continue;
      node_read(source, j, NREG_FAIL_COUNT, data);
      psn_tb_report::check_eq(data, fails_before[j] + load.fails[j],
                              $sformatf("%s: node %0d FAIL_COUNT", what, j));
      if (fails_before[j] == 0 && load.fails[j] != 0) begin
        node_read(source, j, NREG_FIRST_FAIL, data);
        psn_tb_report::check_eq(data[31:16], load.first_fail[j],
                                $sformatf("%s: node %0d FIRST_FAIL packet", what, j));
      end
    end
  endtask
endclass
