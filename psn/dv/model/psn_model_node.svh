// Bus parts: the common frame engine of every node, and the bus stage

virtual class psn_model_part;
  int width;
  bit [31:0] mask;
  psn_word_t out_r = PSN_IDLE;
  psn_model_reset rst;
  bit in_rst = 1'b1;

  // Index of the node whose i_node_rst_n also resets this part, or -1
  int rst_node = -1;

  function new(int unsigned width);
    this.width = width;
    this.mask = psn_word_mask(width);
    rst = new();
  endfunction

  // Outputs are registers, so a reset shows on them from the cycle after it is first applied
  function psn_word_t bus_out();
    return out_r;
  endfunction

  pure virtual function void reset_state();
  pure virtual function void step(longint n, psn_word_t in);
endclass

class psn_model_stage extends psn_model_part;
  function new(int unsigned width);
    super.new(width);
  endfunction

  virtual function void reset_state();
    out_r = PSN_IDLE;
  endfunction

  virtual function void step(longint n, psn_word_t in);
    out_r = in;
  endfunction
endclass

class psn_model_node extends psn_model_part;
  bit [7:0] node_type;
  int unsigned n_ch;

  // Frame engine
  bit in_frame;
  int unsigned seen;
  int unsigned hdr_words;
  int unsigned frame_words;
  bit [63:0] hdr;
  bit [3:0] frame_type;
  bit [31:0] data_acc;
  bit [31:0] read_value;
  bit read_hit;

  // Registers common to every node
  bit [5:0] addr;
  bit addr_valid;
  bit [1:0] ctrl;
  bit [7:0] status;
  bit [7:0] status_set;
  bit [7:0] status_clr;

  // A WRITE lands at the end of its last data cycle
  bit write_pending;
  bit [7:0] write_reg;
  bit [31:0] write_data;

  function new(int unsigned width);
    super.new(width);
  endfunction

  virtual function void reset_state();
    out_r = PSN_IDLE;
    in_frame = 1'b0;
    seen = 0;
    hdr_words = 0;
    frame_words = 0;
    hdr = '0;
    frame_type = '0;
    addr = '0;
    addr_valid = 1'b0;
    ctrl = '0;
    status = '0;
  endfunction

  function bit [5:0] hdr_addr();
    return hdr[HDR_ADDR_LSB+:HDR_ADDR_W];
  endfunction

  function bit [7:0] hdr_reg();
    return hdr[HDR_REG_LSB+:HDR_REG_W];
  endfunction

  function bit addressed();
    return addr_valid && hdr_addr() == addr && hdr_addr() != ADDR_BROADCAST;
  endfunction

  function bit targeted();
    return hdr_addr() == ADDR_BROADCAST || addressed();
  endfunction

  virtual function bit [31:0] reg_read(bit [7:0] index);
    case (index)
      NREG_ADDR: return {23'd0, addr_valid, 2'd0, addr};
      NREG_CTRL: return {30'd0, ctrl};
      NREG_STATUS: return {24'd0, status};
      default: return '0;
    endcase
  endfunction

  virtual function void reg_write(longint n, bit [7:0] index, bit [31:0] data);
    case (index)
      NREG_CTRL: ctrl = data[1:0];
      NREG_STATUS: status_clr = data[7:0];
      default: ;
    endcase
  endfunction

  virtual function void on_sof(longint n, bit truncating);
  endfunction

  virtual function void on_header(longint n);
  endfunction

  virtual function bit [31:0] on_load_word(longint n, longint m, bit [31:0] data);
    return data;
  endfunction

  virtual function void on_frame_end(longint n);
  endfunction

  virtual function void core_step(longint n);
  endfunction

  function void decode(longint n);
    if (!psn_header_good(hdr)) begin
      status_set[NSTAT_HDR_ERR] = 1'b1;
      frame_words = hdr_words;
    end else begin
      frame_words = psn_frame_words(hdr, width);
      on_header(n);
    end
  endfunction

  function bit [31:0] payload(longint n, longint m, bit [31:0] data);
    int unsigned slot_words = WORD_BITS / width;
    case (frame_type)
      FRAME_ENUM: begin
        if (m == 0) begin
          if (data[5:0] <= ENUM_LAST_ADDR) begin
            addr = data[5:0];
            addr_valid = 1'b1;
            data[5:0] = data[5:0] + 1;
          end else begin
            addr_valid = 1'b0;
            data[5:0] = ENUM_OVERFLOW;
          end
        end
      end
      FRAME_WRITE: begin
        data_acc[m*width+:16] = data[15:0];
        if (width == 32) data_acc = data;
        if (m == slot_words - 1 && targeted()) begin
          write_pending = 1'b1;
          write_reg = hdr_reg();
          write_data = data_acc;
        end
      end
      FRAME_READ: begin
        if (m == 0) begin
          read_hit = addressed();
          if (read_hit) read_value = reg_read(hdr_reg());
        end
        if (read_hit) data = (read_value >> (m * width)) & mask;
      end
      FRAME_LOAD: data = on_load_word(n, m, data);
      default: ;
    endcase
    return data;
  endfunction

  virtual function void step(longint n, psn_word_t in);
    psn_word_t word = in;
    int unsigned index;
    status_set = '0;
    status_clr = '0;
    write_pending = 1'b0;

    if (in.vld) begin
      if (in.sof) begin
        if (in_frame) status_set[NSTAT_TRUNC] = 1'b1;
        on_sof(n, in_frame);
        in_frame = 1'b1;
        seen = 0;
        hdr = '0;
        hdr_words = HDR_BITS / width;
        frame_words = 0;
      end
      if (in_frame) begin
        index = seen;
        seen++;
        if (index < hdr_words) begin
          hdr |= 64'(in.data & mask) << (index * width);
          if (index == 0) begin
            frame_type = in.data[3:0];
            hdr_words = psn_header_words(frame_type, width);
          end
          if (index == hdr_words - 1) decode(n);
        end else begin
          word.data = payload(n, index - hdr_words, in.data);
        end
        if (frame_words != 0 && seen >= frame_words) begin
          in_frame = 1'b0;
          on_frame_end(n);
        end
      end
    end

    if (write_pending) reg_write(n, write_reg, write_data);
    core_step(n);
    status = (status & ~status_clr) | status_set;
    out_r = word.vld ? word : PSN_IDLE;
  endfunction
endclass
