// Reference model of the repair controller, the repair nodes and the repair chains

typedef struct {
  longint unsigned cycle;
  bit              sof;
  bit [31:0]       data;
} psn_rtb_word_t;

typedef struct {
  longint unsigned cycle;
  bit              si;
} psn_rtb_shift_t;

typedef struct {
  int unsigned chain;
  int unsigned memory;
  bit [31:0]   value;
} psn_rtb_record_t;

typedef struct {
  longint unsigned request;
  longint unsigned ack;
  longint unsigned ack_low;
  int unsigned     addr;
  bit              answered;
} psn_rtb_fuse_read_t;

// Reset of one node alone (-1 none), low from cycle on for low cycles. A reset planned in a
// chain's LOAD names the chain; one planned around the ENUM or an identity READ names -1.
typedef struct {
  int              node;
  int              chain;
  longint unsigned cycle;
  bit              words_lost;
  int unsigned     low;
} psn_rtb_node_reset_t;

typedef enum {
  RUN_FUSE,
  RUN_READBACK,
  RUN_SOFT
} psn_rtb_run_e;

// Everything one run does, from its start to its end
class psn_rtb_prediction;
  psn_rtb_fuse_read_t fuse_reads[$];
  psn_rtb_word_t words[$];
  psn_rtb_shift_t shifts[2][$];
  longint unsigned updates[2][$];
  longint unsigned captures[2][$];
  longint unsigned enum_cycle;
  longint unsigned last_word_cycle;
  longint unsigned last_return_cycle;
  // First cycle in which REPAIR_STATUS shows the run done or failed
  longint unsigned end_cycle;
  bit end_known;
  bit sends;
  int unsigned error_code;
  // RB_COUNT, RB_CRC and the buffer before a readback
  int unsigned rb_count_before;
  bit [31:0] rb_crc_before;
  bit [31:0] buffer_before[BUFFER_WORDS];
  bit written_before[BUFFER_WORDS];
endclass

class psn_rtb_model;

  int unsigned width;
  int unsigned latency;
  int unsigned max_latency;

  int unsigned node_count;
  bit [31:0] node_id[$];

  // Map
  int unsigned chains;
  int unsigned node_of_chain[MAX_CHAINS];
  int unsigned memories[MAX_CHAINS];
  int unsigned reg_bits[MAX_CHAINS][MAX_MEMORIES];
  int unsigned first_cell[MAX_CHAINS][MAX_MEMORIES];
  int unsigned chain_bits[MAX_CHAINS];

  // Expected state of the two repair chains, by repair node
  bit [MAX_CELLS-1:0] cells[2];
  bit [MAX_CELLS-1:0] latches[2];
  bit [MAX_CELLS-1:0] results[2];

  // Readback buffer as software sees it, and the words written since reset
  bit [31:0] buffer[BUFFER_WORDS];
  bit written[BUFFER_WORDS];
  int unsigned rb_count;
  bit [31:0] rb_crc;
  int unsigned records_applied;

  function new(int unsigned width, int unsigned max_latency);
    this.width = width;
    this.max_latency = max_latency;
    records_applied = 0;
    load_map();
    clear_buffer();
    for (int r = 0; r < 2; r++) begin
      cells[r] = '0;
      latches[r] = '0;
      results[r] = '0;
    end
  endfunction

  function void clear_buffer();
    foreach (buffer[i]) begin
      buffer[i] = '0;
      written[i] = 1'b0;
    end
  endfunction

  // Cell offsets are summed here rather than taken from the package
  function void load_map();
    chains = psn_repair_map_pkg::MAP_CHAINS;
    for (int c = 0; c < MAX_CHAINS; c++) begin
      int unsigned next_cell = 0;
      node_of_chain[c] = int'(psn_repair_map_pkg::MAP_NODE[c]);
      memories[c] = c < chains ? int'(psn_repair_map_pkg::MAP_MEMORIES[c]) : 0;
      for (int m = 0; m < MAX_MEMORIES; m++) begin
        reg_bits[c][m] = m < memories[c] ? int'(psn_repair_map_pkg::MAP_REG_BITS[c][m]) : 0;
        first_cell[c][m] = next_cell;
        next_cell += reg_bits[c][m];
      end
      chain_bits[c] = next_cell;
    end
  endfunction

  // Ring of scan nodes and repair nodes, each followed by one bus stage
  function void set_ring(bit [7:0] types[$], int unsigned n_ch[$]);
    node_count = types.size();
    latency = 2 * node_count;
    node_id.delete();
    foreach (types[j])
      node_id.push_back({NODE_ID_MAGIC, 8'(types[j] == NODE_TYPE_SCAN ? n_ch[j] : 0), types[j]});
  endfunction

  // Repair node port of an enumeration index
  function int repair_port(int unsigned node);
    return int'(node) - 4;
  endfunction

  // Image

  static function bit [31:0] crc32(bit [31:0] words[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= {24'd0, words[i][8*b+:8]};
        for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  static function void seal(ref bit [31:0] image[$]);
    bit [31:0] body[$];
    int unsigned n = image[1];
    for (int i = 0; i < 2 * n + 2; i++) body.push_back(image[i]);
    image = body;
    image.push_back(crc32(body));
  endfunction

  static function void build_image(psn_rtb_record_t records[$], output bit [31:0] image[$]);
    image.delete();
    image.push_back(IMAGE_MAGIC);
    image.push_back(records.size());
    foreach (records[i]) begin
      image.push_back({22'd0, 6'(records[i].memory), 4'(records[i].chain)});
      image.push_back(records[i].value);
    end
    seal(image);
  endfunction

  // Words the controller reads before it stops
  function int unsigned fuse_words(bit [31:0] image[$]);
    if (image[0] != IMAGE_MAGIC) return 1;
    if (image[1] > MAX_RECORDS) return 2;
    return 2 * image[1] + 3;
  endfunction

  function int unsigned check_image(bit [31:0] image[$], output psn_rtb_record_t records[$]);
    bit [31:0] body[$];
    int unsigned n;
    records.delete();
    if (image[0] != IMAGE_MAGIC) return RERR_MAGIC;
    n = image[1];
    if (n > MAX_RECORDS) return RERR_COUNT;
    for (int i = 0; i < 2 * n + 2; i++) body.push_back(image[i]);
    if (crc32(body) != image[2*n+2]) return RERR_CRC;
    for (int i = 0; i < n; i++) begin
      bit [31:0] head = image[2+2*i];
      bit [31:0] value = image[3+2*i];
      psn_rtb_record_t record;
      record.chain = head[3:0];
      record.memory = head[9:4];
      record.value = value;
      if (record.chain >= chains || record.memory >= memories[record.chain] || head[31:10] != 0)
        return RERR_RANGE;
      if (reg_bits[record.chain][record.memory] < 32 &&
          (value >> reg_bits[record.chain][record.memory]) != 0)
        return RERR_RANGE;
      if (i > 0) begin
        int unsigned key = record.chain * 64 + record.memory;
        int unsigned last = records[i-1].chain * 64 + records[i-1].memory;
        if (key == last) return RERR_DUPLICATE;
        if (key < last) return RERR_ORDER;
      end
      records.push_back(record);
    end
    return RERR_NONE;
  endfunction

  // Chain image of a chain from its records, memory 0 at cell 0
  function bit [MAX_CELLS-1:0] chain_image(int unsigned chain, psn_rtb_record_t records[$]);
    bit [MAX_CELLS-1:0] image = '0;
    foreach (records[i]) begin
      if (records[i].chain != chain) continue;
      for (int b = 0; b < reg_bits[chain][records[i].memory]; b++)
        image[first_cell[chain][records[i].memory]+b] = records[i].value[b];
    end
    return image;
  endfunction

  function bit [31:0] register_of(int unsigned chain, int unsigned memory,
                                  bit [MAX_CELLS-1:0] image);
    bit [31:0] value = '0;
    for (int b = 0; b < reg_bits[chain][memory]; b++)
      value[b] = image[first_cell[chain][memory]+b];
    return value;
  endfunction

  // Records of every nonzero register of the captured results
  function void readback_records(output psn_rtb_record_t records[$]);
    records.delete();
    for (int c = 0; c < chains; c++) begin
      int port = repair_port(node_of_chain[c]);
      for (int m = 0; m < memories[c]; m++) begin
        psn_rtb_record_t record;
        record.chain = c;
        record.memory = m;
        record.value = register_of(c, m, results[port]);
        if (record.value != 0) records.push_back(record);
      end
    end
  endfunction

  // Frames

  static function bit [31:0] header(frame_type_e kind, int unsigned addr, int unsigned field);
    bit [31:0] value = '0;
    value[HDR_TYPE_LSB+:HDR_TYPE_W] = kind;
    value[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    value[HDR_REG_LSB+:HDR_GAP_W] = field;
    value[HDR_PARITY_BIT] = ^value[30:0];
    return value;
  endfunction

  static function bit [63:0] load_header(int unsigned addr, bit update, bit recirc,
                                         int unsigned packets, int unsigned bits);
    bit [63:0] value = '0;
    value[HDR_TYPE_LSB+:HDR_TYPE_W] = FRAME_LOAD;
    value[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    value[HDR_UPDATE_BIT] = update;
    value[HDR_RECIRC_BIT] = recirc;
    value[HDR_K_LSB+:HDR_K_W] = packets;
    value[HDR_P_LSB+:HDR_P_W] = bits;
    value[LOAD_HDR_PARITY_BIT] = ^value[62:0];
    return value;
  endfunction

  // Bus words of a value of 32 or 64 bits, least significant first
  function void split(bit [63:0] value, int unsigned bits, output bit [31:0] words[$]);
    words.delete();
    for (int lsb = 0; lsb < bits; lsb += width)
      words.push_back(width == 32 ? value[lsb+:32] : {16'd0, value[lsb+:16]});
  endfunction

  function void frame32(ref psn_rtb_word_t words[$], inout longint unsigned cycle,
                        input bit [31:0] head, input bit [31:0] payload);
    bit [31:0] parts[$];
    split({payload, head}, 64, parts);
    foreach (parts[i]) begin
      psn_rtb_word_t word;
      word.cycle = cycle++;
      word.sof = i == 0;
      word.data = parts[i];
      words.push_back(word);
    end
  endfunction

  // Payload word n of a chain image; payload bit p is cell L - 1 - p
  function bit [31:0] payload_word(bit [MAX_CELLS-1:0] image, int unsigned length, int unsigned n);
    bit [31:0] word = '0;
    for (int i = 0; i < width; i++)
      if (n * width + i < length) word[i] = image[length-1-(n*width+i)];
    return word;
  endfunction

  // Fuse reads from the run's start. The array's latencies are its own draw: each
  // acknowledge comes ack_latency cycles after its request and falls low_delay cycles later.
  // The acknowledge of timeout_word never comes, and that of stuck_word does not fall in time.
  // An acknowledge of the last run still high at the start falls in cycle held_low; the first
  // request waits for it and fails as a fall timeout when it is still high in q + timeout.
  function void predict_fuse(psn_rtb_prediction run, longint unsigned start, bit [31:0] image[$],
                             int timeout_word, int stuck_word, int unsigned timeout,
                             int unsigned ack_latency[BUFFER_WORDS],
                             int unsigned low_delay[BUFFER_WORDS], longint unsigned held_low,
                             output psn_rtb_record_t records[$]);
    int unsigned words = fuse_words(image);
    longint unsigned first = start + 2;
    longint unsigned request = held_low + 1 > first ? held_low + 1 : first;
    run.error_code = check_image(image, records);
    if (held_low > first + timeout) begin
      run.error_code = RERR_FUSE_TIMEOUT;
      run.end_cycle = first + timeout + 1;
      run.end_known = 1'b1;
      run.sends = 1'b0;
      records_applied = 0;
      return;
    end
    if (timeout_word >= 0 && timeout_word < int'(words)) begin
      words = timeout_word + 1;
      run.error_code = RERR_FUSE_TIMEOUT;
    end
    if (stuck_word >= 0 && stuck_word + 1 < int'(words)) begin
      words = stuck_word + 1;
      run.error_code = RERR_FUSE_TIMEOUT;
    end
    for (int k = 0; k < int'(words); k++) begin
      psn_rtb_fuse_read_t read;
      read.request = request;
      read.addr = k;
      read.answered = k != timeout_word;
      read.ack = 0;
      read.ack_low = 0;
      if (read.answered) begin
        read.ack = request + ack_latency[k];
        read.ack_low = read.ack + low_delay[k];
        request = read.ack_low + 1;
      end
      run.fuse_reads.push_back(read);
    end

    // Outcome
    run.end_known = run.error_code != RERR_NONE;
    run.sends = run.error_code == RERR_NONE;
    if (run.error_code == RERR_FUSE_TIMEOUT && !run.fuse_reads[$].answered)
      run.end_cycle = run.fuse_reads[$].request + timeout + 1;
    else if (run.error_code == RERR_FUSE_TIMEOUT) run.end_cycle = run.fuse_reads[$].ack + timeout + 2;
    else if (run.error_code != RERR_NONE) run.end_cycle = run.fuse_reads[$].ack + 2;
    else run.enum_cycle = run.fuse_reads[$].ack + 4;
    if (run.error_code != RERR_NONE) records_applied = 0;
  endfunction

  // A step that waits goes on three cycles after its awaited word is on i_ring
  function longint unsigned wait_return(psn_rtb_prediction run);
    run.last_return_cycle = run.words[$].cycle + latency;
    return run.last_return_cycle + 3;
  endfunction

  // The run's last frame is on o_ring; it fails or ends from two cycles after its return
  function void finish_at_return(psn_rtb_prediction run, int unsigned code);
    run.last_word_cycle = run.words[$].cycle;
    run.last_return_cycle = run.last_word_cycle + latency;
    run.end_cycle = run.last_return_cycle + 2;
    run.end_known = 1'b1;
    run.error_code = code;
  endfunction

  // A node reset loses a word that is on the node's input from the cycle before the reset
  // until the node runs again, the last one on the stage after the node
  function bit word_lost(psn_rtb_word_t word, psn_rtb_node_reset_t node_reset);
    longint unsigned at_node;
    if (node_reset.node < 0) return 1'b0;
    at_node = word.cycle + 2 * node_reset.node;
    return at_node + 1 >= node_reset.cycle && at_node <= node_reset.cycle + node_reset.low + 1;
  endfunction

  // Frame from word first on lost in the ring: the controller waits for it until code 13
  function bit frame_lost(psn_rtb_prediction run, int unsigned first,
                          psn_rtb_node_reset_t node_reset);
    for (int i = first; i < run.words.size(); i++) begin
      if (!word_lost(run.words[i], node_reset)) continue;
      run.last_word_cycle = run.words[$].cycle;
      run.end_cycle = run.last_word_cycle + 2 * max_latency + 2;
      run.end_known = 1'b1;
      run.error_code = RERR_RETURN_LOST;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ENUM, the identity READs and the node checks; 0 when the run ends there. Every READ is
  // sent, and the first failing chain's code shows after the last one has returned.
  function bit predict_identify(psn_rtb_prediction run, longint unsigned start,
                                psn_rtb_node_reset_t node_reset, output longint unsigned cycle);
    int unsigned code = RERR_NONE;
    longint unsigned enum_passed;
    int unsigned first;
    cycle = start;
    run.enum_cycle = start;
    run.sends = 1'b1;
    run.error_code = RERR_NONE;
    frame32(run.words, cycle, header(FRAME_ENUM, 0, 0), 32'd0);
    if (frame_lost(run, 0, node_reset)) return 1'b0;
    enum_passed = run.words[$].cycle + 2 * (node_reset.node < 0 ? 0 : node_reset.node);
    cycle = wait_return(run);

    for (int c = 0; c < chains; c++) begin
      int unsigned node = node_of_chain[c];
      longint unsigned slot_at_node = cycle + HDR_BITS / width + 2 * node;
      bit reset_before = node_reset.node == int'(node) && node_reset.cycle > enum_passed &&
          node_reset.cycle < slot_at_node;
      first = run.words.size();
      frame32(run.words, cycle, header(FRAME_READ, node, NREG_ID), 32'd0);
      if (frame_lost(run, first, node_reset)) return 1'b0;
      if (code == RERR_NONE) begin
        if (node >= node_count || node_id[node] == 0 || reset_before) code = RERR_MISSING_NODE;
        else if (node_id[node][7:0] != NODE_TYPE_REPAIR) code = RERR_NOT_REPAIR;
      end
      if (c == int'(chains) - 1 && code != RERR_NONE) begin
        finish_at_return(run, code);
        return 1'b0;
      end
      cycle = wait_return(run);
    end
    return 1'b1;
  endfunction

  // One chain's paced LOAD from cycle onwards, with its node's shifts and update before cut
  // (0 for none), applied to the chain
  function void predict_load(psn_rtb_prediction run, inout longint unsigned cycle,
                             input int unsigned chain, input bit recirc,
                             input bit [MAX_CELLS-1:0] image, input longint unsigned cut);
    int unsigned node = node_of_chain[chain];
    int port = repair_port(node);
    int unsigned length = chain_bits[chain];
    int unsigned payload = (length + width - 1) / width;
    longint unsigned offset = 2 * node;
    longint unsigned last_header;
    longint unsigned last_shift = 0;
    bit [MAX_CELLS-1:0] mask = '0;
    bit [31:0] parts[$];

    for (int i = 0; i < int'(length); i++) mask[i] = 1'b1;
    split(load_header(node, !recirc, recirc, 1, length), 64, parts);
    foreach (parts[i]) begin
      psn_rtb_word_t word;
      word.cycle = cycle++;
      word.sof = i == 0;
      word.data = parts[i];
      run.words.push_back(word);
    end
    last_header = cycle - 1;

    for (int n = 0; n < int'(payload); n++) begin
      psn_rtb_word_t word;
      word.cycle = last_header + 1 + (n + 1) * width;
      word.sof = 1'b0;
      word.data = recirc ? 32'd0 : payload_word(image, length, n);
      run.words.push_back(word);
    end
    cycle = last_header + 1 + (payload + 1) * width;

    // Node side
    for (int k = 0; k < int'(length); k++) begin
      psn_rtb_shift_t shift;
      if (recirc) shift.cycle = last_header + offset + 1 + k;
      else shift.cycle = last_header + 1 + (k / width + 1) * width + offset + 1 + k % width;
      shift.si = image[length-1-k];
      last_shift = shift.cycle;
      if (cut != 0 && shift.cycle >= cut) continue;
      run.shifts[port].push_back(shift);
      cells[port] = {cells[port][MAX_CELLS-2:0], shift.si} & mask;
    end
    if (!recirc && (cut == 0 || last_shift + 1 < cut)) begin
      run.updates[port].push_back(last_shift + 1);
      latches[port] = cells[port];
    end
  endfunction

  // Cut of a chain's shifts by a reset of its node, 0 for none
  function longint unsigned reset_cut(int unsigned chain, psn_rtb_node_reset_t node_reset);
    return node_reset.node == int'(node_of_chain[chain]) ? node_reset.cycle + 1 : 0;
  endfunction

  // CTRL READ after a chain's LOAD; 0 when the node was reset before the READ's slot reached
  // it, and the run ends there
  function bit predict_ctrl_read(psn_rtb_prediction run, inout longint unsigned cycle,
                                 input int unsigned chain, input psn_rtb_node_reset_t node_reset);
    int unsigned node = node_of_chain[chain];
    longint unsigned slot_at_node = cycle + HDR_BITS / width + 2 * node;
    frame32(run.words, cycle, header(FRAME_READ, node, NREG_CTRL), 32'd0);
    if (node_reset.node != int'(node) || node_reset.cycle > slot_at_node) begin
      cycle = wait_return(run);
      return 1'b1;
    end
    if (node_reset.words_lost) begin
      run.last_word_cycle = run.words[$].cycle;
      run.end_cycle = run.last_word_cycle + 2 * max_latency + 2;
      run.end_known = 1'b1;
      run.error_code = RERR_RETURN_LOST;
    end else begin
      finish_at_return(run, RERR_NODE_RESET);
    end
    return 1'b0;
  endfunction

  // A load run (from the fuses or the buffer) of the given records from its ENUM
  function void predict_repair(psn_rtb_prediction run, longint unsigned start,
                               psn_rtb_record_t records[$], psn_rtb_node_reset_t node_reset);
    longint unsigned cycle;
    if (!predict_identify(run, start, node_reset, cycle)) begin
      records_applied = 0;
      return;
    end
    for (int c = 0; c < int'(chains); c++) begin
      int unsigned node = node_of_chain[c];
      longint unsigned cut = reset_cut(c, node_reset);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd3);
      predict_load(run, cycle, c, 1'b0, chain_image(c, records), cut);
      if (!predict_ctrl_read(run, cycle, c, node_reset)) begin
        records_applied = 0;
        return;
      end
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd0);
    end
    run.last_word_cycle = run.words[$].cycle;
    run.last_return_cycle = run.last_word_cycle + latency;
    run.end_cycle = run.last_return_cycle + 2;
    run.end_known = 1'b1;
    records_applied = records.size();
  endfunction

  // Readback from its ENUM: capture, recirculate and compress. The buffer is written from two
  // cycles after the last return, and the run is done C + 2 N + 3 cycles later; an overflow
  // fails it two cycles after the last return.
  function void predict_readback(psn_rtb_prediction run, longint unsigned start,
                                 psn_rtb_node_reset_t node_reset);
    longint unsigned cycle;
    psn_rtb_record_t records[$];
    bit [31:0] image[$];
    run.rb_count_before = rb_count;
    run.rb_crc_before = rb_crc;
    run.buffer_before = buffer;
    run.written_before = written;
    if (!predict_identify(run, start, node_reset, cycle)) return;
    for (int c = 0; c < int'(chains); c++) begin
      int unsigned node = node_of_chain[c];
      int port = repair_port(node);
      longint unsigned cut = reset_cut(c, node_reset);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd3);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_RCMD), 32'd1);
      if (cut == 0 || run.words[$].cycle + 2 * node + 1 < cut) begin
        run.captures[port].push_back(run.words[$].cycle + 2 * node + 1);
        cells[port] = results[port];
      end
      predict_load(run, cycle, c, 1'b1, cells[port], cut);
      if (!predict_ctrl_read(run, cycle, c, node_reset)) return;
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd0);
    end
    run.last_word_cycle = run.words[$].cycle;
    run.last_return_cycle = run.last_word_cycle + latency;
    run.end_known = 1'b1;

    readback_records(records);
    if (records.size() > MAX_RECORDS) begin
      run.error_code = RERR_RB_OVERFLOW;
      run.end_cycle = run.last_return_cycle + 2;
      return;
    end
    build_image(records, image);
    foreach (image[i]) begin
      buffer[i] = image[i];
      written[i] = 1'b1;
    end
    rb_count = records.size();
    rb_crc = image[$];
    run.end_cycle = run.last_return_cycle + 5 + chains + 2 * records.size();
  endfunction

  // Cycle in which a readback ending in d writes buffer word i: magic and count, then one idle
  // cycle ahead of each chain's records, and the CRC
  function longint unsigned buffer_write_cycle(longint unsigned d, int unsigned i);
    int unsigned n = buffer[1];
    if (i < 2) return d + 2 + i;
    if (i == 2 * n + 2) return d + 4 + chains + 2 * n;
    return d + 3 + i + buffer[2+2*((i-2)/2)][3:0];
  endfunction

  // Soft repair from its access cycle: the buffer is checked one word per cycle from start + 3,
  // a failure on word k shows from start + 4 + k, and a good image sends its ENUM in
  // start + 2 N + 8
  function void predict_soft(psn_rtb_prediction run, longint unsigned start,
                             psn_rtb_node_reset_t node_reset);
    bit [31:0] image[$];
    psn_rtb_record_t records[$];
    int unsigned failed_word;
    buffer_image(image);
    run.error_code = check_image(image, records);
    run.sends = run.error_code == RERR_NONE;
    if (run.sends) begin
      predict_repair(run, start + 2 * records.size() + 8, records, node_reset);
      return;
    end
    failed_word = run.error_code == RERR_MAGIC ? 0 : run.error_code == RERR_COUNT ? 1 :
        2 * buffer[1] + 2;
    run.end_cycle = start + 4 + failed_word;
    run.end_known = 1'b1;
    records_applied = 0;
  endfunction

  // The fuse reader writes every word it reads into the buffer
  function void fuse_read_into_buffer(bit [31:0] image[$], int unsigned words);
    for (int i = 0; i < words && i < image.size(); i++) begin
      buffer[i] = image[i];
      written[i] = 1'b1;
    end
  endfunction

  function void buffer_image(output bit [31:0] image[$]);
    int unsigned n = buffer[1] > MAX_RECORDS ? 0 : buffer[1];
    image.delete();
    for (int i = 0; i < 2 * n + 3; i++) image.push_back(buffer[i]);
  endfunction

endclass
