// Unit testbench of the repair controller, with host, ring, repair chain and fuse models
`timescale 1ns / 1ps
module tb_repair_ctrl #(
    parameter int W = 16
);
  import psn_pkg::*;
  import psn_repair_map_pkg::*;

  localparam int NODES = 6;
  localparam int LATENCY = 2 * NODES;
  localparam int HDR_WORDS = HDR_BITS / W;
  localparam int LOAD_HDR_WORDS = LOAD_HDR_BITS / W;
  localparam int DATA_WORDS = WORD_BITS / W;
  localparam int CELLS = 4096;
  localparam int TIMEOUT = 20;
  localparam int MAX_RING_LATENCY = 96;

  typedef enum int {
    NODE_SCAN,
    NODE_REPAIR,
    NODE_ABSENT
  } node_kind_e;

  typedef enum int {
    RULE_FIRST,
    RULE_NEXT,
    RULE_AFTER_WAIT,
    RULE_PACED,
    RULE_AFTER_LOAD
  } rule_e;

  typedef struct {
    int chain;
    int memory;
    logic [31:0] key;
    logic [31:0] value;
  } record_t;

  typedef struct {
    logic [W-1:0] data;
    logic sof;
    rule_e rule;
    int arg;
    bit load_hdr_end;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n;
  int   cyc = 0;
  int   errors = 0;
  int   checks = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cyc <= cyc + 1;

  bit checking;
  int run_end;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR cycle %0d: %s", cyc, what);
      if (errors > 30) $fatal(1, "TEST FAILED: too many errors");
    end
  endtask

  // Design under test
  logic ring_request;
  logic ring_granted;
  logic word_vld;
  logic word_sof;
  logic [W-1:0] word_data;
  logic ret_vld;
  logic ret_sof;
  logic [W-1:0] ret_data;
  logic cmd_fuse;
  logic cmd_readback;
  logic cmd_soft;
  logic auto_start;
  logic [15:0] fuse_timeout;
  logic fuse_req;
  logic [7:0] fuse_addr;
  logic fuse_ack;
  logic [31:0] fuse_data;
  logic buf_rd_en;
  logic [7:0] buf_rd_addr;
  logic [31:0] buf_rd_data;
  repair_state_e state;
  repair_error_e error;
  logic [15:0] records;
  logic [31:0] rb_count;
  logic [31:0] rb_crc;
  logic refused;
  logic done_pulse;
  logic error_pulse;
  logic repair_fail;

  psn_repair_ctrl #(
      .W(W)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_ring_request(ring_request),
      .i_ring_granted(ring_granted),
      .o_word_vld    (word_vld),
      .o_word_sof    (word_sof),
      .o_word_data   (word_data),
      .i_ret_vld     (ret_vld),
      .i_ret_sof     (ret_sof),
      .i_ret_data    (ret_data),
      .i_cmd_fuse    (cmd_fuse),
      .i_cmd_readback(cmd_readback),
      .i_cmd_soft    (cmd_soft),
      .i_auto_start  (auto_start),
      .i_fuse_timeout(fuse_timeout),
      .o_fuse_req    (fuse_req),
      .o_fuse_addr   (fuse_addr),
      .i_fuse_ack    (fuse_ack),
      .i_fuse_data   (fuse_data),
      .i_buf_rd_en   (buf_rd_en),
      .i_buf_rd_addr (buf_rd_addr),
      .o_buf_rd_data (buf_rd_data),
      .o_state       (state),
      .o_error       (error),
      .o_records     (records),
      .o_rb_count    (rb_count),
      .o_rb_crc      (rb_crc),
      .o_refused     (refused),
      .o_done_pulse  (done_pulse),
      .o_error_pulse (error_pulse),
      .o_repair_fail (repair_fail)
  );

  // Reference functions, written from the specification
  function automatic logic [31:0] crc32(logic [31:0] words[$]);
    logic [31:0] crc = '1;
    foreach (words[i]) begin
      for (int b = 0; b < 32; b++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ words[i][b]) ? 32'hEDB8_8320 : 32'h0);
      end
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] header32(int frame_type, int addr, int reg_idx);
    logic [31:0] header = '0;
    header[3:0] = 4'(frame_type);
    header[9:4] = 6'(addr);
    header[17:10] = 8'(reg_idx);
    header[31] = ^header[30:0];
    return header;
  endfunction

  function automatic logic [63:0] header64(int addr, bit recirc, int bits);
    logic [63:0] header = '0;
    header[3:0] = 4'd4;
    header[9:4] = 6'(addr);
    header[12] = !recirc;
    header[13] = recirc;
    header[29:14] = 16'd1;
    header[43:32] = 12'(bits);
    header[63] = ^header[62:0];
    return header;
  endfunction

  function automatic int reg_bits(int chain, int memory);
    return int'(MAP_REG_BITS[chain][memory]);
  endfunction

  function automatic int reg_cell(int chain, int memory);
    return int'(MAP_REG_CELL[chain][memory]);
  endfunction

  function automatic int chain_bits(int chain);
    return int'(MAP_CHAIN_BITS[chain]);
  endfunction

  function automatic int memories(int chain);
    return int'(MAP_MEMORIES[chain]);
  endfunction

  function automatic logic [31:0] reg_of(logic [CELLS-1:0] cells, int chain, int memory);
    logic [31:0] value = '0;
    for (int j = 0; j < reg_bits(chain, memory); j++) value[j] = cells[reg_cell(chain, memory)+j];
    return value;
  endfunction

  function automatic logic [CELLS-1:0] cells_of(record_t recs[$], int chain);
    logic [CELLS-1:0] cells = '0;
    foreach (recs[i]) begin
      if (recs[i].chain == chain) begin
        for (int j = 0; j < reg_bits(chain, recs[i].memory); j++) begin
          cells[reg_cell(chain, recs[i].memory)+j] = recs[i].value[j];
        end
      end
    end
    return cells;
  endfunction

  function automatic void image_of(record_t recs[$], output logic [31:0] words[$]);
    words = {};
    words.push_back(IMAGE_MAGIC);
    words.push_back(32'(recs.size()));
    foreach (recs[i]) begin
      words.push_back(recs[i].key);
      words.push_back(recs[i].value);
    end
    words.push_back(crc32(words));
  endfunction

  function automatic record_t make_record(int chain, int memory, logic [31:0] value);
    record_t rec;
    rec.chain = chain;
    rec.memory = memory;
    rec.key = 32'(chain) | (32'(memory) << 4);
    rec.value = value;
    return rec;
  endfunction

  function automatic logic [31:0] random_value(int chain, int memory);
    int bits = reg_bits(chain, memory);
    logic [31:0] value = $urandom();
    return (bits == 32) ? value : value & ((32'd1 << bits) - 1);
  endfunction

  // Records of a random subset of the map, ascending
  function automatic void random_records(int percent, output record_t recs[$]);
    recs = {};
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      for (int m = 0; m < memories(c); m++) begin
        if (($urandom_range(99) < percent) && (recs.size() < int'(MAX_RECORDS))) begin
          recs.push_back(make_record(c, m, random_value(c, m)));
        end
      end
    end
  endfunction

  // Host admission model: the grant comes a random number of cycles after the request
  logic granted_r;
  int   grant_wait;
  int   first_grant;

  assign ring_granted = granted_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      granted_r  <= 1'b0;
      grant_wait <= 0;
    end else if (!ring_request) begin
      granted_r  <= 1'b0;
      grant_wait <= $urandom_range(3);
    end else if (grant_wait != 0) begin
      grant_wait <= grant_wait - 1;
    end else begin
      if (!granted_r) first_grant = cyc + 1;
      granted_r <= 1'b1;
    end
  end

  // Ring and node models
  node_kind_e kind[NODES];
  int chain_of[NODES];
  logic [5:0] node_addr[NODES];
  bit node_addr_vld[NODES];
  logic [31:0] node_ctrl[NODES];
  int update_cycle[NODES];
  int last_shift[NODES];
  logic [CELLS-1:0] cells[MAX_CHAINS];
  logic [CELLS-1:0] latches[MAX_CHAINS];
  logic [CELLS-1:0] capture_cells[MAX_CHAINS];

  typedef struct {
    int at;
    logic sof;
    logic [W-1:0] data;
  } ret_t;
  ret_t returns[$];

  // Frame parser shared by the nodes
  bit f_open;
  int f_idx;
  int f_words;
  int f_type;
  logic [63:0] f_hdr;
  logic [31:0] f_data;
  logic [31:0] read_value;
  int load_node;
  bit load_recirc;
  bit load_update;
  int load_bits;
  int load_h;
  int load_prev;
  bit load_overrun;
  logic [CELLS-1:0] load_stream;
  int loads_sent;

  function automatic int node_time(int admitted, int node);
    return admitted + 2 * node;
  endfunction

  function automatic int find_node(int addr);
    for (int k = 0; k < NODES; k++) begin
      if (kind[k] != NODE_ABSENT && node_addr_vld[k] && node_addr[k] == 6'(addr)) return k;
    end
    return -1;
  endfunction

  function automatic logic [31:0] id_of(int k);
    return (kind[k] == NODE_REPAIR) ? 32'h5053_0002 : 32'h5053_0801;
  endfunction

  // Node reset in its chain's step, during the LOAD's payload word reset_word or, with
  // reset_word of -1, as the CTRL READ reaches it. CTRL and the address go back to 0, and a load
  // that is cut off has no update.
  int reset_chain = -1;
  int reset_word;

  function automatic void node_reset(int k);
    node_ctrl[k] = '0;
    node_addr_vld[k] = 1'b0;
    if (load_node == k) load_node = -1;
    reset_chain = -1;
  endfunction

  task automatic on_header(int admitted);
    int k;
    check(((f_type == 4) ? ^f_hdr : ^f_hdr[31:0]) == 1'b0, "header parity");
    if (f_type == 3 && f_hdr[17:10] == 8'd2 && reset_chain >= 0 && reset_word < 0) begin
      k = find_node(int'(f_hdr[9:4]));
      if (k >= 0 && chain_of[k] == reset_chain) node_reset(k);
    end
    if (f_type == 4) begin
      loads_sent++;
      k = find_node(int'(f_hdr[9:4]));
      load_node = -1;
      if (k >= 0 && kind[k] == NODE_REPAIR && node_ctrl[k][1:0] == 2'b11) begin
        load_node = k;
        load_recirc = f_hdr[13];
        load_update = f_hdr[12];
        load_bits = int'(f_hdr[43:32]);
        load_h = node_time(admitted, k);
        load_prev = -1000;
        load_overrun = 1'b0;
        load_stream = '0;
        check(f_hdr[29:14] == 16'd1, "LOAD with K of 1");
        check(load_bits == chain_bits(chain_of[k]), "LOAD P is the chain length");
      end else begin
        check(1'b0, "LOAD to a node that does not take it");
      end
    end
  endtask

  task automatic on_payload(int p, int admitted, inout logic [W-1:0] word);
    int k;
    int t;
    int c;
    unique case (f_type)
      1: begin
        if (p == 0) begin
          c = int'(word[5:0]);
          for (k = 0; k < NODES; k++) begin
            if (kind[k] == NODE_ABSENT) continue;
            if (c <= 61) begin
              node_addr[k] = 6'(c);
              node_addr_vld[k] = 1'b1;
              c++;
            end else begin
              c = 63;
            end
          end
          word[5:0] = 6'(c);
        end
      end
      3: begin
        k = find_node(int'(f_hdr[9:4]));
        if (k >= 0) begin
          if (p == 0) begin
            unique case (f_hdr[17:10])
              8'd0: read_value = id_of(k);
              8'd2: read_value = node_ctrl[k];
              default: read_value = 32'h0;
            endcase
          end
          word = read_value[p*W+:W];
        end
      end
      2: begin
        f_data[p*W+:W] = word;
        k = find_node(int'(f_hdr[9:4]));
        if (p == DATA_WORDS - 1 && k >= 0) begin
          t = node_time(admitted, k);
          if (f_hdr[17:10] == 8'd2) begin
            node_ctrl[k] = f_data;
            if (f_data[0] == 1'b0) begin
              check(update_cycle[k] <= t, "update pulse before test mode ends");
              check(last_shift[k] <= t, "every shift before test mode ends");
            end
          end else if (f_hdr[17:10] == 8'd4 && kind[k] == NODE_REPAIR) begin
            if (f_data[0]) cells[chain_of[k]] = capture_cells[chain_of[k]];
          end
        end
      end
      4: begin
        if (reset_chain >= 0 && load_node >= 0 && chain_of[load_node] == reset_chain &&
            p == reset_word) begin
          node_reset(load_node);
        end
        if (load_node >= 0) begin
          t = node_time(admitted, load_node);
          c = chain_of[load_node];
          if (load_recirc) begin
            if (t < load_h + 1 + (p + 1) * W) begin
              load_overrun = 1'b1;
            end else begin
              for (int i = 0; i < W; i++) begin
                if (p * W + i < load_bits) word[i] = cells[c][load_bits-1-(p*W+i)];
              end
            end
            last_shift[load_node] = load_h + load_bits;
          end else begin
            if (t < load_prev + W) load_overrun = 1'b1;
            load_prev = t;
            for (int i = 0; i < W; i++) begin
              if (p * W + i < load_bits) load_stream[p*W+i] = word[i];
            end
            if ((p + 1) * W >= load_bits) begin
              last_shift[load_node] = t + (load_bits - p * W);
              for (int b = 0; b < load_bits; b++) cells[c][load_bits-1-b] = load_stream[b];
              if (load_update && !load_overrun) begin
                latches[c] = cells[c];
                update_cycle[load_node] = last_shift[load_node] + 1;
              end
            end
          end
          check(!load_overrun, "repair node payload paced");
        end
      end
      default: ;
    endcase
  endtask

  // Expected words of a run and the rules of their cycles
  expect_t expected[$];
  int exp_idx;
  int mark_payload[MAX_CHAINS];
  int mark_ctrl_read[MAX_CHAINS];
  int last_admit;
  int load_hdr_admit;
  int run_last_admit;

  task automatic push_frame(logic [63:0] bits, int words, rule_e first_rule, int first_arg,
                            bit is_load);
    expect_t e;
    for (int i = 0; i < words; i++) begin
      e.data = bits[i*W+:W];
      e.sof = (i == 0);
      e.rule = (i == 0) ? first_rule : RULE_NEXT;
      e.arg = first_arg;
      e.load_hdr_end = is_load && (i == words - 1);
      expected.push_back(e);
    end
  endtask

  task automatic build_expected(bit readback, record_t recs[$], int last_chain = -1);
    expect_t e;
    logic [CELLS-1:0] image;
    int payload_words;
    expected = {};
    exp_idx  = 0;
    push_frame({32'h0, header32(1, 0, 0)}, 2 * HDR_WORDS, RULE_FIRST, 0, 1'b0);
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      push_frame({32'h0, header32(3, int'(MAP_NODE[c]), 0)}, 2 * HDR_WORDS, RULE_AFTER_WAIT, 0,
                 1'b0);
    end
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      payload_words = (chain_bits(c) + W - 1) / W;
      push_frame({32'd3, header32(2, int'(MAP_NODE[c]), 2)}, 2 * HDR_WORDS,
                 (c == 0) ? RULE_AFTER_WAIT : RULE_NEXT, 0, 1'b0);
      if (readback) begin
        push_frame({32'd1, header32(2, int'(MAP_NODE[c]), 4)}, 2 * HDR_WORDS, RULE_NEXT, 0, 1'b0);
      end
      push_frame(header64(int'(MAP_NODE[c]), readback, chain_bits(c)), LOAD_HDR_WORDS, RULE_NEXT, 0,
                 1'b1);
      image = readback ? '0 : cells_of(recs, c);
      mark_payload[c] = expected.size();
      for (int n = 0; n < payload_words; n++) begin
        for (int i = 0; i < W; i++) begin
          e.data[i] = (n * W + i < chain_bits(c)) ? image[chain_bits(c)-1-(n*W+i)] : 1'b0;
        end
        e.sof = 1'b0;
        e.rule = RULE_PACED;
        e.arg = n;
        e.load_hdr_end = 1'b0;
        expected.push_back(e);
      end
      mark_ctrl_read[c] = expected.size();
      push_frame({32'd0, header32(3, int'(MAP_NODE[c]), 2)}, 2 * HDR_WORDS, RULE_AFTER_LOAD,
                 payload_words, 1'b0);
      if (c == last_chain) break;
      push_frame({32'd0, header32(2, int'(MAP_NODE[c]), 2)}, 2 * HDR_WORDS, RULE_AFTER_WAIT, 0,
                 1'b0);
    end
  endtask

  task automatic check_expected(logic [W-1:0] data, logic sof, int admitted);
    expect_t e;
    int at;
    if (exp_idx >= expected.size()) begin
      check(1'b0, "word beyond the expected run");
      return;
    end
    e = expected[exp_idx];
    unique case (e.rule)
      RULE_FIRST: at = first_grant + 1;
      RULE_NEXT: at = last_admit + 1;
      RULE_AFTER_WAIT: at = last_admit + LATENCY + 3;
      RULE_PACED: at = load_hdr_admit + 1 + (e.arg + 1) * W;
      default: at = load_hdr_admit + 1 + (e.arg + 1) * W;
    endcase
    check(data == e.data && sof == e.sof, $sformatf(
          "word %0d: %h sof %0d, expected %h sof %0d", exp_idx, data, sof, e.data, e.sof));
    check(admitted == at, $sformatf("word %0d admitted in %0d, expected %0d", exp_idx, admitted, at
          ));
    if (e.load_hdr_end) load_hdr_admit = admitted;
    last_admit = admitted;
    exp_idx++;
    if (exp_idx == expected.size()) run_last_admit = admitted;
  endtask

  task automatic admit(logic [W-1:0] data_in, logic sof, int admitted);
    ret_t ret;
    logic [W-1:0] data = data_in;
    if (checking) check_expected(data, sof, admitted);
    if (sof) begin
      f_open = 1'b1;
      f_idx  = 0;
      f_hdr  = '0;
    end
    check(f_open, "word inside a frame");
    if (f_idx == 0) begin
      f_type  = int'(data[3:0]);
      f_words = (f_type == 4) ? LOAD_HDR_WORDS : HDR_WORDS;
    end
    if (f_idx < f_words) begin
      f_hdr[f_idx*W+:W] = data;
      if (f_idx == f_words - 1) on_header(admitted);
    end else begin
      on_payload(f_idx - f_words, admitted, data);
    end
    f_idx++;
    ret.at   = admitted + LATENCY + 1;
    ret.sof  = sof;
    ret.data = data;
    returns.push_back(ret);
  endtask

  int drop_at_word = -1;
  int words_admitted = 0;
  int last_admitted;

  always @(posedge clk) begin
    if (rst_n && word_vld && ring_granted) begin
      admit(word_data, word_sof, cyc + 1);
      last_admitted = cyc + 1;
      if (words_admitted == drop_at_word) void'(returns.pop_back());
      words_admitted++;
    end
    // The host drops the returns of frames sent before its reset
    if (!rst_n) begin
      returns = {};
      ret_vld <= 1'b0;
      ret_sof <= 1'b0;
      ret_data <= '0;
    end else if (returns.size() != 0 && returns[0].at == cyc + 1) begin
      ret_vld  <= 1'b1;
      ret_sof  <= returns[0].sof;
      ret_data <= returns[0].data;
      void'(returns.pop_front());
    end else begin
      ret_vld  <= 1'b0;
      ret_sof  <= 1'b0;
      ret_data <= '0;
    end
  end

  // Fuse array model with random latency
  logic [31:0] fuse_mem[256];
  int fuse_hang = -1;
  int fuse_stuck = -1;
  bit stuck_now;
  int fuse_max_addr;
  int fuse_delay;
  bit fuse_busy;
  int ack_low_at;
  int req_rise;
  logic fuse_rst_n;

  // The fuse array has a reset of its own, so a controller reset can find it mid-handshake
  always @(posedge clk) begin
    if (!fuse_rst_n) begin
      fuse_ack  <= 1'b0;
      fuse_data <= '0;
      fuse_busy <= 1'b0;
    end else begin
      if (fuse_req && !fuse_busy && !fuse_ack) begin
        fuse_busy  <= 1'b1;
        fuse_delay <= $urandom_range(4);
        if (int'(fuse_addr) > fuse_max_addr) fuse_max_addr = int'(fuse_addr);
      end
      if (fuse_busy && fuse_req && !fuse_ack && int'(fuse_addr) != fuse_hang) begin
        if (fuse_delay == 0) begin
          fuse_ack  <= 1'b1;
          fuse_data <= fuse_mem[fuse_addr];
        end else begin
          fuse_delay <= fuse_delay - 1;
        end
      end
      if (fuse_req && fuse_ack) stuck_now <= (int'(fuse_addr) == fuse_stuck);
      if (fuse_ack && !fuse_req && $urandom_range(1) == 0 && !stuck_now) begin
        fuse_ack  <= 1'b0;
        fuse_busy <= 1'b0;
      end
    end
  end

  // Handshake timing seen at the port
  logic fuse_req_q;
  logic fuse_ack_q;
  always @(posedge clk) begin
    fuse_req_q <= fuse_req;
    fuse_ack_q <= fuse_ack;
    if (rst_n) begin
      if (fuse_req_q && fuse_ack_q) check(!fuse_req, "request drops after the acknowledge");
      if (fuse_req && !fuse_req_q) begin
        check(!fuse_ack_q, "request only after the acknowledge was seen low");
        req_rise = cyc;
      end
    end
  end

  // Commands and waits
  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  task automatic wait_run(output int end_cycle);
    int guard = 0;
    @(negedge clk);
    while (state == REPAIR_RUNNING && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    end_cycle = cyc;
    run_end   = cyc;
    check(guard < 20000, "run ends");
  endtask

  task automatic load_fuses(logic [31:0] words[$]);
    foreach (fuse_mem[i]) fuse_mem[i] = $urandom();
    foreach (words[i]) fuse_mem[i] = words[i];
  endtask

  function automatic bit same_words(logic [31:0] a[$], logic [31:0] b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[i]) if (a[i] !== b[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit latches_kept(logic [CELLS-1:0] saved[MAX_CHAINS]);
    for (int c = 0; c < int'(MAX_CHAINS); c++) if (latches[c] !== saved[c]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit chain_latches_are(record_t recs[$], int c);
    for (int m = 0; m < memories(c); m++) begin
      logic [31:0] want = '0;
      foreach (recs[i]) if (recs[i].chain == c && recs[i].memory == m) want = recs[i].value;
      if (reg_of(latches[c], c, m) != want) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit latches_are(record_t recs[$]);
    for (int c = 0; c < int'(MAP_CHAINS); c++) if (!chain_latches_are(recs, c)) return 1'b0;
    return 1'b1;
  endfunction

  task automatic read_buffer(int words, output logic [31:0] data[$]);
    data = {};
    for (int i = 0; i < words; i++) begin
      @(negedge clk);
      buf_rd_en   = 1'b1;
      buf_rd_addr = 8'(i);
      @(negedge clk);
      buf_rd_en = 1'b0;
      data.push_back(buf_rd_data);
    end
  endtask

  // A run that ends in a failure, with its code, and nothing loaded
  task automatic expect_failure(repair_error_e code, string what, bit readback = 1'b0);
    int end_cycle;
    int loads_before = loads_sent;
    logic [CELLS-1:0] saved[MAX_CHAINS];
    saved = latches;
    wait_run(end_cycle);
    check(state == REPAIR_FAILED && error == code, $sformatf(
          "%s: state %0d code %0d, expected %0d", what, state, error, code));
    check(repair_fail, {what, ": o_repair_fail"});
    if (!readback) check(loads_sent == loads_before, {what, ": no chain loaded"});
    check(latches_kept(saved), {what, ": latches kept"});
  endtask

  // Fuse repair that must pass, with every word and cycle checked. The run ends when the last
  // word is back on the ring input in cycle d, and shows done from d + 2. After a controller
  // reset the command comes in the first cycle after the reset ends.
  task automatic fuse_repair(record_t recs[$], bit after_reset = 1'b0);
    logic [31:0] image[$];
    logic [31:0] readout[$];
    int end_cycle;
    image_of(recs, image);
    load_fuses(image);
    build_expected(1'b0, recs);
    checking = 1'b1;
    if (after_reset) begin
      rst_n = 1'b1;
      cmd_fuse = 1'b1;
      @(negedge clk);
      cmd_fuse = 1'b0;
    end else begin
      pulse(cmd_fuse);
    end
    wait_run(end_cycle);
    checking = 1'b0;
    check(exp_idx == expected.size(), $sformatf(
          "fuse repair sent %0d of %0d words", exp_idx, expected.size()));
    check(end_cycle == run_last_admit + LATENCY + 2, $sformatf(
          "fuse repair done in %0d, expected %0d", end_cycle, run_last_admit + LATENCY + 2));
    check(state == REPAIR_DONE && error == RERR_NONE && done_pulse, "fuse repair done");
    check(records == 16'(recs.size()), "records applied");
    check(!repair_fail, "o_repair_fail clear after a good repair");
    check(latches_are(recs), "latches hold the fuse records");
    read_buffer(image.size(), readout);
    check(same_words(readout, image), "buffer holds the fuse image");
  endtask

  // No word goes out once a run has failed
  task automatic expect_silence(string what);
    checking = 1'b1;
    check(!ring_request && !word_vld, {what, ": ring released"});
    repeat (4 * LATENCY) @(negedge clk);
    checking = 1'b0;
  endtask

  // Run in which the node of one chain is reset during the chain's step. The CTRL READ that shows
  // it is the run's last frame, the run fails with code 14 from d + 2, and the chains before it
  // stay loaded. A readback leaves the buffer, RB_COUNT, RB_CRC and RECORDS_APPLIED as they were.
  task automatic node_reset_run(record_t recs[$], int chain, int word, bit readback, string what);
    logic [31:0] image[$];
    logic [31:0] kept[$];
    logic [31:0] readout[$];
    logic [31:0] kept_count;
    logic [31:0] kept_crc;
    logic [15:0] kept_records;
    logic [CELLS-1:0] saved[MAX_CHAINS];
    int end_cycle;
    saved = latches;
    kept_count = rb_count;
    kept_crc = rb_crc;
    kept_records = records;
    if (readback) begin
      read_buffer(BUFFER_WORDS, kept);
    end else begin
      image_of(recs, image);
      load_fuses(image);
    end
    build_expected(readback, recs, chain);
    reset_chain = chain;
    reset_word = word;
    checking = 1'b1;
    if (readback) pulse(cmd_readback);
    else pulse(cmd_fuse);
    wait_run(end_cycle);
    check(reset_chain < 0, {what, ": the node was reset"});
    check(exp_idx == expected.size(), $sformatf(
          "%s: sent %0d of %0d words up to the CTRL READ", what, exp_idx, expected.size()));
    check(state == REPAIR_FAILED && error == RERR_NODE_RESET, $sformatf(
          "%s: state %0d code %0d, expected code 14", what, state, error));
    check(end_cycle == run_last_admit + LATENCY + 2, $sformatf(
          "%s: fails in %0d, expected %0d", what, end_cycle, run_last_admit + LATENCY + 2));
    check(repair_fail && error_pulse && !done_pulse, {what, ": o_repair_fail and the error pulse"});
    expect_silence(what);
    reset_chain = -1;
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      if (readback || c > chain || (c == chain && word >= 0)) begin
        check(latches[c] === saved[c], $sformatf("%s: chain %0d latches kept", what, c));
      end else begin
        check(chain_latches_are(recs, c), $sformatf("%s: chain %0d loaded", what, c));
      end
    end
    if (readback) begin
      read_buffer(BUFFER_WORDS, readout);
      check(same_words(readout, kept), {what, ": buffer kept"});
      check(rb_count == kept_count && rb_crc == kept_crc && records == kept_records,
            {what, ": RB_COUNT, RB_CRC and RECORDS_APPLIED kept"});
    end else begin
      check(records == 16'd0, {what, ": no records applied"});
    end
  endtask

  // Fuse repair whose words are checked until the caller stops it
  task automatic start_fuse_repair(record_t recs[$], int last_chain = -1);
    logic [31:0] image[$];
    image_of(recs, image);
    load_fuses(image);
    build_expected(1'b0, recs, last_chain);
    checking = 1'b1;
    pulse(cmd_fuse);
  endtask

  // Controller reset for the given cycles, with every output at its reset value from the first
  // cycle of the reset. The caller ends the reset.
  task automatic controller_reset(int cycles, string what);
    @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    check(state == REPAIR_IDLE && error == RERR_NONE && !repair_fail && !refused,
          {what, ": status at reset values"});
    check(!ring_request && !word_vld && !fuse_req && !done_pulse && !error_pulse,
          {what, ": outputs idle in reset"});
    repeat (cycles - 1) @(negedge clk);
    checking = 1'b0;
  endtask

  // Commands at the controller's inputs come in the cycle after the REPAIR_CMD access, and the
  // automatic start counts as a command of that cycle. Of the commands of one cycle the automatic
  // start comes first, then fuse, readback and soft. The first starts its run if none is active,
  // and every other is refused: REPAIR_STATUS bit 2 and the REPAIR_ERR pulse from the next cycle.
  // Three images tell the runs apart: the fuses hold one, the buffer another from an earlier
  // readback, and the chains capture a third.
  typedef enum int {
    WON_FUSE,
    WON_READBACK,
    WON_SOFT
  } winner_e;

  record_t fuse_recs[$];
  record_t buffer_recs[$];
  record_t capture_recs[$];

  function automatic void random_capture(output record_t recs[$]);
    recs = {};
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      for (int m = 0; m < memories(c); m++) begin
        if ($urandom_range(2) == 0 && recs.size() < int'(MAX_RECORDS)) begin
          recs.push_back(make_record(c, m, random_value(c, m)));
          if (recs[$].value == 0) recs[$].value = 32'h1;
        end
      end
    end
  endfunction

  function automatic void capture(record_t recs[$]);
    for (int c = 0; c < int'(MAP_CHAINS); c++) capture_cells[c] = cells_of(recs, c);
  endfunction

  // Latches from the fuse image, the buffer image in the buffer, the third image in the chains
  task automatic command_setup(string what);
    logic [31:0] image[$];
    int end_cycle;
    image_of(fuse_recs, image);
    load_fuses(image);
    pulse(cmd_fuse);
    wait_run(end_cycle);
    capture(buffer_recs);
    pulse(cmd_readback);
    wait_run(end_cycle);
    capture(capture_recs);
    check(state == REPAIR_DONE && latches_are(fuse_recs) &&
          rb_count == 32'(buffer_recs.size()), {what, ": set up"});
    fuse_max_addr = 0;
  endtask

  task automatic check_winner(winner_e winner, string what);
    logic [31:0] image[$];
    logic [31:0] readout[$];
    unique case (winner)
      WON_FUSE: image_of(fuse_recs, image);
      WON_READBACK: image_of(capture_recs, image);
      default: image_of(buffer_recs, image);
    endcase
    read_buffer(image.size(), readout);
    check(state == REPAIR_DONE && error == RERR_NONE, {what, ": run done"});
    check(same_words(readout, image), {what, ": buffer"});
    if (winner == WON_SOFT) check(latches_are(buffer_recs), {what, ": latches"});
    else check(latches_are(fuse_recs), {what, ": latches"});
    check((fuse_max_addr != 0) == (winner == WON_FUSE), {what, ": fuses read"});
  endtask

  task automatic command_set(logic [3:0] bits, string what);
    int end_cycle;
    winner_e winner;
    bit refusal;
    winner = (bits[0] || bits[1]) ? WON_FUSE : bits[2] ? WON_READBACK : WON_SOFT;
    refusal = $countones(bits) > 1;
    command_setup(what);
    check(!refused, {what, ": no refusal before"});
    @(negedge clk);
    {cmd_soft, cmd_readback, cmd_fuse, auto_start} = bits;
    @(negedge clk);
    {cmd_soft, cmd_readback, cmd_fuse, auto_start} = '0;
    check(state == REPAIR_RUNNING && refused == refusal && error_pulse == refusal, $sformatf(
          "%s: state %0d, bit 2 %0d, error pulse %0d, expected running, %0d, %0d", what, state,
          refused, error_pulse, refusal, refusal));
    @(negedge clk);
    check(!error_pulse, {what, ": one error pulse"});
    wait_run(end_cycle);
    check(refused == refusal, {what, ": bit 2 held after the run"});
    check_winner(winner, what);
  endtask

  // A random set of command bits for one cycle while a run is active, called at a negedge
  task automatic command_while_active(string what);
    logic [3:0] bits = 4'($urandom_range(1, 15));
    check(state == REPAIR_RUNNING, {what, ": run active"});
    {cmd_soft, cmd_readback, cmd_fuse, auto_start} = bits;
    @(negedge clk);
    {cmd_soft, cmd_readback, cmd_fuse, auto_start} = '0;
    check(refused && error_pulse, $sformatf("%s: bits %b refused", what, bits));
  endtask

  task automatic after_refusal(winner_e winner, string what);
    int end_cycle;
    wait_run(end_cycle);
    checking = 1'b0;
    check(refused && !repair_fail, {what, ": run done with bit 2 set"});
    check_winner(winner, what);
  endtask

  initial begin
    record_t recs[$];
    record_t bad[$];
    record_t captured[$];
    logic [31:0] image[$];
    logic [31:0] readout[$];
    logic [31:0] kept[$];
    logic [CELLS-1:0] saved[MAX_CHAINS];
    int end_cycle;
    int rise;

    rst_n = 1'b0;
    fuse_rst_n = 1'b0;
    cmd_fuse = 1'b0;
    cmd_readback = 1'b0;
    cmd_soft = 1'b0;
    auto_start = 1'b0;
    fuse_timeout = 16'd1000;
    buf_rd_en = 1'b0;
    buf_rd_addr = '0;
    ret_vld = 1'b0;
    ret_sof = 1'b0;
    ret_data = '0;
    checking = 1'b0;
    fuse_max_addr = 0;
    loads_sent = 0;
    for (int k = 0; k < NODES; k++) begin
      kind[k] = NODE_SCAN;
      chain_of[k] = -1;
      node_ctrl[k] = '0;
      node_addr_vld[k] = 1'b0;
      update_cycle[k] = 0;
      last_shift[k] = 0;
    end
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      kind[int'(MAP_NODE[c])] = NODE_REPAIR;
      chain_of[int'(MAP_NODE[c])] = c;
      cells[c] = '0;
      latches[c] = '0;
    end
    check(crc32('{32'h3433_3231, 32'h3837_3635}) == 32'h9AE0_DAAF, "reference CRC-32");

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    fuse_rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(state == REPAIR_IDLE && !repair_fail && !ring_request && !fuse_req, "idle after reset");

    // Soft repair with no image since reset, and the window reads 0
    read_buffer(4, readout);
    check(same_words(readout, '{32'h0, 32'h0, 32'h0, 32'h0}), "window reads 0 without an image");
    pulse(cmd_soft);
    expect_failure(RERR_MAGIC, "soft repair without an image");

    // Power-on repair from the strap, half the memories repaired, which clears the refusal flag
    check(!refused, "no refusal yet");
    random_records(50, recs);
    image_of(recs, image);
    load_fuses(image);
    build_expected(1'b0, recs);
    checking = 1'b1;
    pulse(auto_start);
    wait_run(end_cycle);
    checking = 1'b0;
    check(exp_idx == expected.size(), "auto repair sent every word");
    check(state == REPAIR_DONE && latches_are(recs), "auto repair loads the latches");

    // Fuse repairs: empty image, one record, a full image
    bad = {};
    fuse_repair(bad);
    bad.push_back(make_record(2, 2, random_value(2, 2)));
    fuse_repair(bad);
    random_records(100, recs);
    while (recs.size() > int'(MAX_RECORDS)) void'(recs.pop_front());
    fuse_repair(recs);
    random_records(30, recs);
    fuse_repair(recs);

    // Image errors, each with nothing loaded
    random_records(20, recs);
    image_of(recs, image);
    image[0] ^= 32'h1;
    load_fuses(image);
    fuse_max_addr = 0;
    pulse(cmd_fuse);
    expect_failure(RERR_MAGIC, "bad magic");
    check(fuse_max_addr == 0, "reading stops after a bad magic");

    image_of(recs, image);
    image[1] = 32'(MAX_RECORDS + 1);
    load_fuses(image);
    fuse_max_addr = 0;
    pulse(cmd_fuse);
    expect_failure(RERR_COUNT, "count above 126");
    check(fuse_max_addr == 1, "reading stops after a bad count");

    image_of(recs, image);
    image[image.size()-1] ^= 32'h8000_0000;
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_CRC, "bad CRC");

    bad = recs;
    bad[1] = recs[2];
    bad[2] = recs[1];
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_ORDER, "unsorted records");

    image[image.size()-1] ^= 32'h1;
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_CRC, "bad CRC before a record error");

    bad = recs;
    bad[3] = recs[2];
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_DUPLICATE, "duplicate record");

    bad = recs;
    bad.push_back(make_record(int'(MAP_CHAINS), 0, 32'h1));
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_RANGE, "chain not in the map");

    bad = recs;
    bad.push_back(make_record(2, memories(2), 32'h1));
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_RANGE, "memory not on its chain");

    bad = recs;
    bad[0].key[20] = 1'b1;
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_RANGE, "nonzero key bits");

    bad = recs;
    bad.push_back(make_record(2, 1, 32'd1 << reg_bits(2, 1)));
    image_of(bad, image);
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_RANGE, "value wider than its register");

    // A returned word lost in the ring, in the ENUM wait and at the end of a run
    image_of(recs, image);
    load_fuses(image);
    drop_at_word = words_admitted + 2 * HDR_WORDS - 1;
    pulse(cmd_fuse);
    expect_failure(RERR_RETURN_LOST, "ENUM count word lost");
    check(
        run_end == last_admitted + 2 * MAX_RING_LATENCY + 2, $sformatf(
        "lost return fails in %0d, expected %0d", run_end, last_admitted + 2 * MAX_RING_LATENCY + 2
        ));
    check(!ring_request, "ring released after a lost return");
    returns = {};
    repeat (LATENCY + 2) @(negedge clk);
    drop_at_word = words_admitted + 2 * HDR_WORDS * (1 + int'(MAP_CHAINS)) + 10;
    pulse(cmd_fuse);
    wait_run(end_cycle);
    check(state == REPAIR_FAILED && error == RERR_RETURN_LOST, "word lost during the loads");
    returns = {};
    drop_at_word = -1;
    repeat (LATENCY + 2) @(negedge clk);

    // Acknowledge that does not fall
    fuse_stuck   = 2;
    fuse_timeout = 16'(TIMEOUT);
    pulse(cmd_fuse);
    wait (fuse_req && fuse_addr == 8'd2);
    wait (!fuse_req);
    rise = cyc;
    expect_failure(RERR_FUSE_TIMEOUT, "acknowledge stuck high");
    check(run_end == rise + TIMEOUT + 1, $sformatf(
          "stuck acknowledge fails in %0d, expected %0d", run_end, rise + TIMEOUT + 1));
    fuse_stuck = -1;
    stuck_now = 1'b0;
    fuse_timeout = 16'd1000;
    repeat (5) @(negedge clk);

    // Fuse timeout on word 3
    image_of(recs, image);
    load_fuses(image);
    fuse_timeout = 16'(TIMEOUT);
    fuse_hang = 3;
    pulse(cmd_fuse);
    wait (fuse_req && fuse_addr == 8'd3);
    rise = cyc;
    expect_failure(RERR_FUSE_TIMEOUT, "fuse timeout");
    check(run_end == rise + TIMEOUT + 1, $sformatf(
          "timeout fails in %0d, expected %0d", run_end, rise + TIMEOUT + 1));
    fuse_hang = -1;
    fuse_timeout = 16'd1000;
    repeat (5) @(negedge clk);

    // Node checks
    random_records(40, recs);
    image_of(recs, image);
    load_fuses(image);
    kind[int'(MAP_NODE[1])] = NODE_ABSENT;
    pulse(cmd_fuse);
    expect_failure(RERR_MISSING_NODE, "missing node");
    kind[int'(MAP_NODE[1])] = NODE_REPAIR;

    kind[int'(MAP_NODE[2])] = NODE_SCAN;
    pulse(cmd_fuse);
    expect_failure(RERR_NOT_REPAIR, "scan node in the map");
    kind[int'(MAP_NODE[2])] = NODE_REPAIR;

    // A later good run clears the failure
    fuse_repair(recs);

    // Command while running
    load_fuses(image);
    pulse(cmd_fuse);
    repeat (10) @(negedge clk);
    cmd_soft = 1'b1;
    @(negedge clk);
    cmd_soft = 1'b0;
    check(error_pulse, "busy command raises the error pulse");
    check(state == REPAIR_RUNNING && error == RERR_NONE && refused, "busy command refused");
    wait_run(end_cycle);
    check(state == REPAIR_DONE && latches_are(recs) && refused, "run goes on after a refusal");

    // Readback of captured registers, then a soft repair from the buffer
    captured = {};
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      capture_cells[c] = '0;
      for (int m = 0; m < memories(c); m++) begin
        if ($urandom_range(2) == 0 && captured.size() < int'(MAX_RECORDS)) begin
          captured.push_back(make_record(c, m, random_value(c, m)));
          if (captured[$].value == 0) captured[$].value = 32'h1;
        end
      end
      capture_cells[c] = cells_of(captured, c);
    end
    image_of(captured, image);
    build_expected(1'b1, captured);
    checking = 1'b1;
    pulse(cmd_readback);
    wait_run(end_cycle);
    checking = 1'b0;
    check(exp_idx == expected.size(), "readback sent every word");
    check(state == REPAIR_DONE, "readback done");
    check(end_cycle == run_last_admit + LATENCY + 5 + int'(MAP_CHAINS) + 2 * captured.size(),
          $sformatf("readback done in %0d, expected %0d", end_cycle,
                    run_last_admit + LATENCY + 5 + int'(MAP_CHAINS) + 2 * captured.size()));
    check(rb_count == 32'(captured.size()) && rb_crc == image[image.size()-1], $sformatf(
          "RB_COUNT %0d and RB_CRC %h, expected %0d and %h",
          rb_count,
          rb_crc,
          captured.size(),
          image[image.size()-1]
          ));
    read_buffer(image.size(), readout);
    check(same_words(readout, image), "readback image in the buffer");
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      check(cells[c] == capture_cells[c], "recirculation keeps the chain");
    end

    pulse(cmd_soft);
    wait_run(end_cycle);
    check(state == REPAIR_DONE && latches_are(captured), "soft repair loads the readback");

    // Readback overflow leaves the buffer as it was
    for (int c = 0; c < int'(MAP_CHAINS); c++) begin
      capture_cells[c] = '0;
      for (int m = 0; m < memories(c); m++) capture_cells[c][reg_cell(c, m)] = 1'b1;
    end
    read_buffer(256, kept);
    pulse(cmd_readback);
    expect_failure(RERR_RB_OVERFLOW, "readback overflow", 1'b1);
    read_buffer(256, readout);
    check(same_words(readout, kept), "buffer kept after an overflow");

    // A failed fuse read leaves its image in the buffer, and a soft repair checks it again
    image_of(recs, image);
    image[image.size()-1] ^= 32'h4;
    load_fuses(image);
    pulse(cmd_fuse);
    expect_failure(RERR_CRC, "bad CRC from the fuses");
    pulse(cmd_soft);
    expect_failure(RERR_CRC, "bad CRC in the buffer");
    image_of(recs, image);
    load_fuses(image);
    fuse_repair(recs);
    pulse(cmd_soft);
    wait_run(end_cycle);
    check(state == REPAIR_DONE && latches_are(recs) && !repair_fail, "soft repair of a good image");

    // Commands given together, and with the automatic start
    random_records(40, fuse_recs);
    random_capture(buffer_recs);
    random_capture(capture_recs);
    command_set(4'b0011, "automatic start with a fuse command");
    command_set(4'b0101, "automatic start with a readback command");
    command_set(4'b1001, "automatic start with a soft command");
    command_set(4'b1111, "automatic start with every command");
    command_set(4'b0110, "fuse and readback bits");
    command_set(4'b1010, "fuse and soft bits");
    command_set(4'b1100, "readback and soft bits");
    command_set(4'b1110, "fuse, readback and soft bits");
    command_set(4'b1000, "soft bit alone");

    // Commands while a run is active, in each phase
    command_setup("refusals");
    @(negedge clk);
    cmd_fuse = 1'b1;
    @(negedge clk);
    cmd_fuse = 1'b0;
    command_while_active("command in the cycle after a start");
    after_refusal(WON_FUSE, "command in the cycle after a start");

    command_setup("refusals");
    pulse(cmd_fuse);
    wait (fuse_req && fuse_addr == 8'd3);
    @(negedge clk);
    command_while_active("command in the fuse read");
    after_refusal(WON_FUSE, "command in the fuse read");

    command_setup("refusals");
    pulse(cmd_soft);
    @(negedge clk);
    command_while_active("command in the image checks");
    after_refusal(WON_SOFT, "command in the image checks");

    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == 2 * HDR_WORDS);
    @(negedge clk);
    command_while_active("command in the ENUM wait");
    after_refusal(WON_FUSE, "command in the ENUM wait");
    check(exp_idx == expected.size(), "every word of the run after a refusal in the ENUM wait");

    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == 2 * HDR_WORDS + 1);
    @(negedge clk);
    command_while_active("command in an identity READ");
    after_refusal(WON_FUSE, "command in an identity READ");

    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == mark_payload[0] + 1);
    @(negedge clk);
    command_while_active("command in a paced LOAD");
    after_refusal(WON_FUSE, "command in a paced LOAD");

    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == mark_ctrl_read[0] + 2 * HDR_WORDS);
    @(negedge clk);
    command_while_active("command in a CTRL READ wait");
    after_refusal(WON_FUSE, "command in a CTRL READ wait");

    command_setup("refusals");
    build_expected(1'b1, capture_recs);
    checking = 1'b1;
    pulse(cmd_readback);
    wait (exp_idx == expected.size());
    @(negedge clk);
    command_while_active("command after a readback's last word");
    after_refusal(WON_READBACK, "command after a readback's last word");

    // The readback's last word is on the ring input in d and the buffer is written from d + 2
    command_setup("refusals");
    build_expected(1'b1, capture_recs);
    checking = 1'b1;
    pulse(cmd_readback);
    wait (exp_idx == expected.size());
    while (cyc < run_last_admit + LATENCY + 3) @(negedge clk);
    command_while_active("command in the buffer write");
    after_refusal(WON_READBACK, "command in the buffer write");

    // A fuse run shows done from d + 2: a command in d + 1 is refused, one in d + 2 starts a run
    // and clears bit 2
    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == expected.size());
    while (cyc < run_last_admit + LATENCY + 1) @(negedge clk);
    command_while_active("command in a run's last cycle");
    checking = 1'b0;
    check(state == REPAIR_DONE && done_pulse && refused, "run ends with the refusal");
    check_winner(WON_FUSE, "command in a run's last cycle");
    command_setup("refusals");
    start_fuse_repair(fuse_recs);
    wait (exp_idx == expected.size());
    while (cyc < run_last_admit + LATENCY + 1) @(negedge clk);
    command_while_active("command in a run's last cycle");
    checking = 1'b0;
    cmd_soft = 1'b1;
    @(negedge clk);
    cmd_soft = 1'b0;
    check(state == REPAIR_RUNNING && !refused && !error_pulse,
          "command in the first cycle after a run starts and clears bit 2");
    wait_run(end_cycle);
    check(state == REPAIR_DONE && latches_are(fuse_recs), "soft repair after a refusal");

    // Node reset in its chain's step: chain 0 in its load, the last chain as its CTRL READ
    // arrives, after the update, and chain 1 in a readback
    random_records(40, recs);
    node_reset_run(recs, 0, 1, 1'b0, "node of chain 0 reset in its load");
    fuse_repair(recs);
    random_records(40, recs);
    node_reset_run(recs, int'(MAP_CHAINS) - 1, -1, 1'b0, "node of the last chain reset");
    fuse_repair(recs);
    node_reset_run(captured, 1, 0, 1'b1, "node of chain 1 reset in a readback");

    // The CTRL READ's return lost in the ring
    random_records(40, recs);
    build_expected(1'b0, recs, 0);
    drop_at_word = words_admitted + mark_ctrl_read[0] + 2 * HDR_WORDS - 1;
    start_fuse_repair(recs, 0);
    wait_run(end_cycle);
    check(state == REPAIR_FAILED && error == RERR_RETURN_LOST, "CTRL READ return lost");
    check(exp_idx == expected.size(), "words up to the lost CTRL READ");
    check(end_cycle == last_admitted + 2 * MAX_RING_LATENCY + 2, $sformatf(
          "lost CTRL READ fails in %0d, expected %0d", end_cycle,
          last_admitted + 2 * MAX_RING_LATENCY + 2));
    expect_silence("lost CTRL READ");
    drop_at_word = -1;

    // Controller reset in each phase of a run, then a clean repair that starts in the first cycle
    // after the reset
    start_fuse_repair(recs);
    checking = 1'b0;
    wait (fuse_req && fuse_addr == 8'd3);
    check(repair_fail, "failure still shown while the next run reads the fuses");
    controller_reset($urandom_range(1, 3), "reset in the fuse read");
    random_records(40, recs);
    fuse_repair(recs, 1'b1);

    pulse(cmd_soft);
    repeat (4) @(negedge clk);
    check(state == REPAIR_RUNNING && !ring_request, "image checks of a soft repair running");
    controller_reset($urandom_range(1, 3), "reset in the image checks");
    random_records(40, recs);
    fuse_repair(recs, 1'b1);

    start_fuse_repair(recs);
    wait (exp_idx == 2 * HDR_WORDS);
    repeat ($urandom_range(1, LATENCY)) @(negedge clk);
    controller_reset($urandom_range(1, 3), "reset in the ENUM wait");
    random_records(40, recs);
    fuse_repair(recs, 1'b1);

    start_fuse_repair(recs);
    wait (exp_idx == 4 * HDR_WORDS + 1);
    controller_reset($urandom_range(1, 3), "reset in the identity READs");
    random_records(40, recs);
    fuse_repair(recs, 1'b1);

    saved = latches;
    bad = recs;
    random_records(40, recs);
    start_fuse_repair(recs);
    wait (exp_idx == mark_payload[1] + 1);
    repeat ($urandom_range(1, W - 2)) @(negedge clk);
    controller_reset($urandom_range(1, 3), "reset in a paced LOAD");
    check(chain_latches_are(recs, 0), "chain before the reset loaded");
    for (int c = 1; c < int'(MAP_CHAINS); c++) begin
      check(latches[c] === saved[c], $sformatf("chain %0d cut off by the reset keeps its latches",
                                               c));
    end
    fuse_repair(bad, 1'b1);

    random_records(40, recs);
    start_fuse_repair(recs);
    wait (exp_idx == mark_ctrl_read[int'(MAP_CHAINS)-1] + 2 * HDR_WORDS);
    repeat ($urandom_range(1, LATENCY)) @(negedge clk);
    controller_reset($urandom_range(1, 3), "reset in the CTRL READ wait");
    check(latches_are(recs), "every chain loaded before the reset");
    random_records(40, recs);
    fuse_repair(recs, 1'b1);

    repeat (5) @(negedge clk);
    $display("W = %0d, checks %0d, errors %0d", W, checks, errors);
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "TEST FAILED: timeout");
  end

endmodule
