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

typedef enum {
  RUN_FUSE,
  RUN_READBACK,
  RUN_SOFT
} psn_rtb_run_e;

// Everything one run sends and does, from its ENUM on
class psn_rtb_prediction;
  psn_rtb_word_t words[$];
  psn_rtb_shift_t shifts[2][$];
  longint unsigned updates[2][$];
  longint unsigned captures[2][$];
  longint unsigned last_word_cycle;
  longint unsigned last_return_cycle;
  longint unsigned end_cycle;
  int unsigned error_code;
endclass

class psn_rtb_model;

  int unsigned width;
  int unsigned latency;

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

  // Readback buffer as software sees it
  bit [31:0] buffer[BUFFER_WORDS];
  int unsigned rb_count;
  bit [31:0] rb_crc;

  function new(int unsigned width);
    this.width = width;
    load_map();
    foreach (buffer[i]) buffer[i] = '0;
    for (int r = 0; r < 2; r++) begin
      cells[r] = '0;
      latches[r] = '0;
      results[r] = '0;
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

  // A step that waits goes on three cycles after its awaited word is on i_ring
  function longint unsigned wait_return(psn_rtb_prediction run);
    run.last_return_cycle = run.words[$].cycle + latency;
    return run.last_return_cycle + 3;
  endfunction

  // ENUM, the identity READs and the node checks
  function longint unsigned predict_identify(psn_rtb_prediction run, longint unsigned start);
    longint unsigned cycle = start;
    frame32(run.words, cycle, header(FRAME_ENUM, 0, 0), 32'd0);
    cycle = wait_return(run);
    for (int c = 0; c < chains; c++) begin
      frame32(run.words, cycle, header(FRAME_READ, node_of_chain[c], NREG_ID), 32'd0);
      cycle = wait_return(run);
    end
    run.error_code = RERR_NONE;
    for (int c = 0; c < chains && run.error_code == RERR_NONE; c++) begin
      int unsigned node = node_of_chain[c];
      if (node >= node_count || node_id[node] == 0) run.error_code = RERR_MISSING_NODE;
      else if (node_id[node][7:0] != NODE_TYPE_REPAIR) run.error_code = RERR_NOT_REPAIR;
    end
    return cycle;
  endfunction

  // One chain's paced LOAD from cycle onwards, with its node's shifts
  function void predict_load(psn_rtb_prediction run, inout longint unsigned cycle,
                             input int unsigned chain, input bit recirc,
                             input bit [MAX_CELLS-1:0] image);
    int unsigned node = node_of_chain[chain];
    int port = repair_port(node);
    int unsigned length = chain_bits[chain];
    int unsigned payload = (length + width - 1) / width;
    longint unsigned offset = 2 * node;
    longint unsigned last_header;
    bit [31:0] parts[$];

    split(load_header(node, !recirc, recirc, 1, length), 64, parts);
    foreach (parts[i]) begin
      psn_rtb_word_t word;
      word.cycle = cycle++;
      word.sof = i == 0;
      word.data = parts[i];
      run.words.push_back(word);
    end
    last_header = cycle - 1;

    for (int n = 0; n < payload; n++) begin
      psn_rtb_word_t word;
      word.cycle = last_header + 1 + (n + 1) * width;
      word.sof = 1'b0;
      word.data = recirc ? 32'd0 : payload_word(image, length, n);
      run.words.push_back(word);
    end
    cycle = last_header + 1 + (payload + 1) * width;

    // Node side
    if (recirc) begin
      for (int k = 0; k < length; k++) begin
        psn_rtb_shift_t shift;
        shift.cycle = last_header + offset + 1 + k;
        shift.si = image[length-1-k];
        run.shifts[port].push_back(shift);
      end
    end else begin
      for (int n = 0; n < payload; n++) begin
        longint unsigned arrival = last_header + 1 + (n + 1) * width + offset;
        for (int i = 0; i < width && n * width + i < length; i++) begin
          psn_rtb_shift_t shift;
          shift.cycle = arrival + 1 + i;
          shift.si = image[length-1-(n*width+i)];
          run.shifts[port].push_back(shift);
        end
      end
      run.updates[port].push_back(run.shifts[port][$].cycle + 1);
    end
  endfunction

  // A load run (from the fuses or the buffer) of the given records
  function psn_rtb_prediction predict_repair(longint unsigned start, psn_rtb_record_t records[$]);
    psn_rtb_prediction run = new();
    longint unsigned cycle = predict_identify(run, start);
    if (run.error_code != RERR_NONE) begin
      run.last_word_cycle = run.words[$].cycle;
      run.end_cycle = cycle;
      return run;
    end
    for (int c = 0; c < chains; c++) begin
      int unsigned node = node_of_chain[c];
      bit [MAX_CELLS-1:0] image = chain_image(c, records);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd3);
      predict_load(run, cycle, c, 1'b0, image);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd0);
      cells[repair_port(node)] = image;
      latches[repair_port(node)] = image;
    end
    run.last_word_cycle = run.words[$].cycle;
    run.end_cycle = run.last_word_cycle + latency + 2;
    return run;
  endfunction

  // Readback: capture, recirculate and compress; end_cycle is the earliest end
  function psn_rtb_prediction predict_readback(longint unsigned start);
    psn_rtb_prediction run = new();
    longint unsigned cycle = predict_identify(run, start);
    psn_rtb_record_t records[$];
    if (run.error_code != RERR_NONE) begin
      run.last_word_cycle = run.words[$].cycle;
      run.end_cycle = cycle;
      return run;
    end
    for (int c = 0; c < chains; c++) begin
      int unsigned node = node_of_chain[c];
      int port = repair_port(node);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd3);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_RCMD), 32'd1);
      run.captures[port].push_back(run.words[$].cycle + 2 * node + 1);
      cells[port] = results[port];
      predict_load(run, cycle, c, 1'b1, results[port]);
      frame32(run.words, cycle, header(FRAME_WRITE, node, NREG_CTRL), 32'd0);
    end
    run.last_word_cycle = run.words[$].cycle;
    run.end_cycle = run.last_word_cycle + latency + 2;

    readback_records(records);
    if (records.size() > MAX_RECORDS) begin
      run.error_code = RERR_RB_OVERFLOW;
    end else begin
      bit [31:0] image[$];
      build_image(records, image);
      foreach (image[i]) buffer[i] = image[i];
      rb_count = records.size();
      rb_crc = image[$];
    end
    return run;
  endfunction

  // The fuse reader writes every word it reads into the buffer
  function void fuse_read_into_buffer(bit [31:0] image[$], int unsigned words);
    for (int i = 0; i < words && i < image.size(); i++) buffer[i] = image[i];
  endfunction

  function void buffer_image(output bit [31:0] image[$]);
    int unsigned n = buffer[1] > MAX_RECORDS ? 0 : buffer[1];
    image.delete();
    for (int i = 0; i < 2 * n + 3; i++) image.push_back(buffer[i]);
  endfunction

endclass
