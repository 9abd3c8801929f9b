// Frames, and the pattern builder that predicts responses from the core models

typedef psn_word_t psn_frame_t[$];

function automatic psn_frame_t psn_tb_words(bit [63:0] header, int unsigned bits,
                                            int unsigned width);
  psn_frame_t frame;
  bit [31:0] mask = psn_word_mask(width);
  for (int i = 0; i < int'(bits / width); i++)
    frame.push_back('{1'b1, i == 0, 32'(header >> (i * width)) & mask});
  return frame;
endfunction

function automatic psn_frame_t psn_tb_header_frame(bit [63:0] header, int unsigned width);
  return psn_tb_words(header, (header[3:0] == FRAME_LOAD) ? LOAD_HDR_BITS : HDR_BITS, width);
endfunction

function automatic psn_frame_t psn_tb_slot_frame(bit [63:0] header, bit [31:0] slot,
                                                 int unsigned width);
  psn_frame_t frame = psn_tb_header_frame(header, width);
  psn_frame_t data = psn_tb_words(64'(slot), WORD_BITS, width);
  foreach (data[i]) begin
    data[i].sof = 1'b0;
    frame.push_back(data[i]);
  end
  return frame;
endfunction

function automatic psn_frame_t psn_tb_enum_frame(int unsigned width);
  return psn_tb_slot_frame(psn_hdr_basic(FRAME_ENUM, 0), 0, width);
endfunction

function automatic psn_frame_t psn_tb_write_frame(int unsigned width, bit [5:0] addr,
                                                  bit [7:0] index, bit [31:0] data);
  return psn_tb_slot_frame(psn_hdr_basic(FRAME_WRITE, addr, index), data, width);
endfunction

function automatic psn_frame_t psn_tb_read_frame(int unsigned width, bit [5:0] addr,
                                                 bit [7:0] index, bit [31:0] slot = 0);
  return psn_tb_slot_frame(psn_hdr_basic(FRAME_READ, addr, index), slot, width);
endfunction

function automatic psn_frame_t psn_tb_load_frame(int unsigned width, bit [63:0] header,
                                                 const ref bit bits[$]);
  psn_frame_t frame = psn_tb_header_frame(header, width);
  psn_word_t word;
  int unsigned count = (bits.size() + width - 1) / width;
  for (int w = 0; w < int'(count); w++) begin
    word = '{1'b1, 1'b0, '0};
    for (int i = 0; i < int'(width); i++) begin
      if (w * width + i < bits.size()) word.data[i] = bits[w*width+i];
    end
    frame.push_back(word);
  end
  return frame;
endfunction

// The 32-bit slot of a returned ENUM, WRITE or READ frame
function automatic bit [31:0] psn_tb_slot_of(const ref psn_frame_t frame, int unsigned width);
  bit [31:0] value = '0;
  int unsigned words = WORD_BITS / width;
  for (int i = 0; i < int'(words); i++)
    value |= (frame[frame.size()-words+i].data & psn_word_mask(width)) << (i * width);
  return value;
endfunction

// Payload bit b of a returned LOAD frame
function automatic bit psn_tb_payload_bit(const ref psn_frame_t frame, int unsigned width,
                                          longint b);
  int unsigned hdr_words = LOAD_HDR_BITS / width;
  return frame[hdr_words+b/width].data[b%width];
endfunction

// Slice of one scan node in a LOAD
class psn_tb_slice;
  int unsigned node;
  int unsigned offset;
  int unsigned n_si;
  int unsigned n_so;
  bit [1:0] resp;

  function new(int unsigned node, int unsigned offset, int unsigned n_si, int unsigned n_so,
               bit [1:0] resp);
    this.node = node;
    this.offset = offset;
    this.n_si = n_si;
    this.n_so = n_so;
    this.resp = resp;
  endfunction

  function int unsigned length();
    return n_si + ((resp == RESP_COMPARE) ? 2 * n_so : (resp == RESP_UNLOAD) ? n_so : 0);
  endfunction

  function bit [31:0] slice_reg();
    return {3'd0, 5'(n_so), 3'd0, 5'(n_si), 4'd0, 12'(offset)};
  endfunction
endclass

function automatic psn_tb_slice psn_tb_make_slice(int unsigned node, int unsigned offset,
                                                  int unsigned n_si, int unsigned n_so,
                                                  bit [1:0] resp);
  psn_tb_slice slice = new(node, offset, n_si, n_so, resp);
  return slice;
endfunction

// A LOAD with what the core models say it must return
class psn_tb_load;
  int unsigned k;
  int unsigned p;
  bit [63:0] header;
  bit bits[$];
  psn_frame_t frame;
  psn_tb_slice slices[$];
  bit [15:0] response[PSN_SCAN_NODES][$];
  bit [15:0] unknown[PSN_SCAN_NODES][$];
  int unsigned fails[PSN_SCAN_NODES];
  int first_fail[PSN_SCAN_NODES];
endclass

class psn_tb_patterns;
  int unsigned width;
  psn_tb_core shadow[PSN_SCAN_NODES];
  int unsigned care_percent = 90;

  function new(int unsigned width);
    this.width = width;
  endfunction

  function void sync(psn_tb_core cores[PSN_SCAN_NODES]);
    foreach (cores[j]) shadow[j] = cores[j].clone();
  endfunction

  // Plant a wrong expected bit in packet plant_packet of node plant_node, on a cared channel
  function psn_tb_load build(psn_tb_slice slices[$], int unsigned k, int unsigned p,
                             bit first = 1'b0, int plant_node = -1, int plant_packet = -1,
                             bit [5:0] addr = ADDR_BROADCAST);
    psn_tb_load load = new();
    bit [15:0] si;
    bit [15:0] so;
    bit [15:0] unknown;
    bit [15:0] care;
    bit [15:0] expected;
    longint base;
    load.k = k;
    load.p = p;
    load.slices = slices;
    load.header = psn_hdr_load(addr, 16'(k), 12'(p), first);
    for (longint b = 0; b < longint'(k) * p; b++) load.bits.push_back(1'($urandom));
    foreach (load.fails[j]) begin
      load.fails[j] = 0;
      load.first_fail[j] = -1;
    end
    for (int unsigned pk = 0; pk < k; pk++) begin
      foreach (slices[s]) begin
        psn_tb_slice slice = slices[s];
        int unsigned j = slice.node;
        base = longint'(pk) * p + slice.offset;
        so = shadow[j].so();
        unknown = shadow[j].so_unknown();
        load.response[j].push_back(so);
        load.unknown[j].push_back(unknown);
        si = '0;
        for (int i = 0; i < int'(slice.n_si); i++) si[i] = load.bits[base+i];
        if (slice.resp == RESP_COMPARE) begin
          expected = so;
          care = '0;
          for (int i = 0; i < int'(slice.n_so); i++)
            care[i] = !unknown[i] && ($urandom_range(99, 0) < care_percent);
          if (int'(j) == plant_node && int'(pk) == plant_packet) begin
            for (int i = 0; i < int'(slice.n_so); i++) begin
              if (!unknown[i]) begin
                care[i] = 1'b1;
                expected[i] = !expected[i];
                break;
              end
            end
          end
          if (((expected ^ so) & care) != 0) begin
            load.fails[j]++;
            if (load.first_fail[j] < 0) load.first_fail[j] = pk;
          end
          for (int i = 0; i < int'(slice.n_so); i++) begin
            load.bits[base+slice.n_si+i] = expected[i];
            load.bits[base+slice.n_si+slice.n_so+i] = care[i];
          end
        end
        shadow[j].shift(si);
      end
    end
    load.frame = psn_tb_load_frame(width, load.header, load.bits);
    return load;
  endfunction

  function void capture(int unsigned node);
    shadow[node].capture(1'b1);
  endfunction
endclass
