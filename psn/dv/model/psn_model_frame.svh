// Header fields, parity and frame lengths

function automatic bit psn_known_type(bit [3:0] frame_type);
  return frame_type >= FRAME_ENUM && frame_type <= FRAME_RESET;
endfunction

function automatic int unsigned psn_header_words(bit [3:0] frame_type, int unsigned width);
  return (frame_type == FRAME_LOAD) ? LOAD_HDR_BITS / width : HDR_BITS / width;
endfunction

function automatic bit [15:0] psn_hdr_k(bit [63:0] header);
  return header[HDR_K_LSB+:HDR_K_W];
endfunction

function automatic bit [11:0] psn_hdr_p(bit [63:0] header);
  return header[HDR_P_LSB+:HDR_P_W];
endfunction

function automatic bit [15:0] psn_hdr_gap(bit [63:0] header);
  return header[HDR_GAP_LSB+:HDR_GAP_W];
endfunction

// A header is good when its parity holds, its type is known and a LOAD has K and P
function automatic bit psn_header_good(bit [63:0] header);
  bit [3:0] frame_type = header[3:0];
  if (!psn_known_type(frame_type)) return 1'b0;
  if (frame_type == FRAME_LOAD) begin
    if (^header) return 1'b0;
    return psn_hdr_k(header) != 0 && psn_hdr_p(header) != 0;
  end
  return ^header[31:0] == 1'b0;
endfunction

// Words of a frame with a good header
function automatic int unsigned psn_frame_words(bit [63:0] header, int unsigned width);
  bit [3:0] frame_type = header[3:0];
  int unsigned hdr_words = psn_header_words(frame_type, width);
  longint unsigned bits;
  case (frame_type)
    FRAME_ENUM, FRAME_WRITE, FRAME_READ: return hdr_words + WORD_BITS / width;
    FRAME_LOAD: begin
      bits = longint'(psn_hdr_k(header)) * longint'(psn_hdr_p(header));
      return hdr_words + int'((bits + width - 1) / width);
    end
    default: return hdr_words;
  endcase
endfunction

// Set the parity bit so that the XOR of the header is 0
function automatic bit [63:0] psn_with_parity(bit [63:0] header);
  if (header[3:0] == FRAME_LOAD) begin
    header[LOAD_HDR_PARITY_BIT] = 1'b0;
    header[LOAD_HDR_PARITY_BIT] = ^header;
  end else begin
    header[63:32] = '0;
    header[HDR_PARITY_BIT] = 1'b0;
    header[HDR_PARITY_BIT] = ^header[31:0];
  end
  return header;
endfunction

function automatic bit [63:0] psn_hdr_basic(frame_type_e frame_type, bit [5:0] addr,
                                            bit [7:0] reg_index = 0);
  bit [63:0] header = '0;
  header[HDR_TYPE_LSB+:HDR_TYPE_W] = frame_type;
  header[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
  if (frame_type == FRAME_WRITE || frame_type == FRAME_READ)
    header[HDR_REG_LSB+:HDR_REG_W] = reg_index;
  return psn_with_parity(header);
endfunction

function automatic bit [63:0] psn_hdr_gapped(frame_type_e frame_type, bit [15:0] gap);
  bit [63:0] header = '0;
  header[HDR_TYPE_LSB+:HDR_TYPE_W] = frame_type;
  header[HDR_ADDR_LSB+:HDR_ADDR_W] = ADDR_BROADCAST;
  header[HDR_GAP_LSB+:HDR_GAP_W] = gap;
  return psn_with_parity(header);
endfunction

function automatic bit [63:0] psn_hdr_load(bit [5:0] addr, bit [15:0] k, bit [11:0] p,
                                           bit first = 0, bit last = 0, bit update = 0,
                                           bit recirc = 0);
  bit [63:0] header = '0;
  header[HDR_TYPE_LSB+:HDR_TYPE_W] = FRAME_LOAD;
  header[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
  header[HDR_FIRST_BIT] = first;
  header[HDR_LAST_BIT] = last;
  header[HDR_UPDATE_BIT] = update;
  header[HDR_RECIRC_BIT] = recirc;
  header[HDR_K_LSB+:HDR_K_W] = k;
  header[HDR_P_LSB+:HDR_P_W] = p;
  return psn_with_parity(header);
endfunction

function automatic bit [31:0] psn_word_mask(int unsigned width);
  return (width >= 32) ? 32'hFFFF_FFFF : ((32'd1 << width) - 1);
endfunction
