// Repair node: chain shift, update and capture pulses, recirculation

typedef struct {
  longint cycle;
  bit     value;
} psn_shift_t;

class psn_model_repair_node extends psn_model_node;

  // Core outputs in the current cycle; o_rep_si follows i_rep_so while recirculating
  bit shift_r;
  bit si_r;
  bit update_r;
  bit capture_r;
  bit tm_r;
  bit recirc_r;

  bit so_now;
  bit rcmd_capture;
  bit rcmd_update;

  // Load in progress
  bit load_on;
  bit load_recirc;
  bit load_update;
  bit load_overrun;
  longint load_bits;
  longint load_words;
  longint load_h;
  longint last_arrival;
  psn_shift_t shifts[$];
  longint update_at;
  longint recirc_end;
  bit recirc_so[$];

  int unsigned shifted;
  int unsigned updates;

  function new(int unsigned width);
    super.new(width);
    node_type = NODE_TYPE_REPAIR;
    reset_state();
  endfunction

  virtual function void reset_state();
    super.reset_state();
    shift_r = 1'b0;
    si_r = 1'b0;
    update_r = 1'b0;
    capture_r = 1'b0;
    tm_r = 1'b0;
    recirc_r = 1'b0;
    rcmd_capture = 1'b0;
    rcmd_update = 1'b0;
    load_on = 1'b0;
    last_arrival = -1000;
    shifts.delete();
    update_at = -1;
    recirc_end = -1;
    recirc_so.delete();
  endfunction

  virtual function bit [31:0] reg_read(bit [7:0] index);
    if (index == NREG_ID) return {NODE_ID_MAGIC, 8'd0, NODE_TYPE_REPAIR};
    return super.reg_read(index);
  endfunction

  virtual function void reg_write(longint n, bit [7:0] index, bit [31:0] data);
    if (index == NREG_RCMD) begin
      rcmd_capture = data[RCMD_CAPTURE_BIT];
      rcmd_update = data[RCMD_UPDATE_BIT];
    end else begin
      super.reg_write(n, index, data);
    end
  endfunction

  virtual function void on_sof(longint n, bit truncating);
    if (load_on && truncating) begin
      load_on = 1'b0;
      if (load_recirc) recirc_end = n;
    end
  endfunction

  virtual function void on_frame_end(longint n);
    load_on = 1'b0;
  endfunction

  virtual function void on_header(longint n);
    case (frame_type)
      FRAME_LOAD: begin
        if (!addressed() || !ctrl[CTRL_TEST_MODE_BIT] || !ctrl[CTRL_ENABLE_BIT]) return;
        if (hdr[HDR_RECIRC_BIT] && (recirc_running(n + 1) || (shifts.size() != 0 && shifts[$].cycle > n))) begin
          status_set[NSTAT_SHIFT_OVERRUN] = 1'b1;
          return;
        end
        load_on = 1'b1;
        load_recirc = hdr[HDR_RECIRC_BIT];
        load_update = hdr[HDR_UPDATE_BIT];
        load_overrun = 1'b0;
        load_bits = longint'(psn_hdr_k(hdr)) * longint'(psn_hdr_p(hdr));
        load_words = frame_words - hdr_words;
        load_h = n;
        recirc_so.delete();
        if (load_recirc) begin
          recirc_end = n + load_bits;
          if (load_update) update_at = n + load_bits + 1;
        end
      end
      FRAME_RESET: begin
        while (shifts.size() != 0 && shifts[$].cycle >= n + 1) void'(shifts.pop_back());
        if (update_at >= n + 1) update_at = -1;
        if (recirc_end >= n + 1) recirc_end = n;
      end
      default: ;
    endcase
  endfunction

  function bit recirc_running(longint n);
    return recirc_end >= 0 && n >= load_h + 1 && n <= recirc_end;
  endfunction

  virtual function bit [31:0] on_load_word(longint n, longint m, bit [31:0] data);
    longint bits;
    if (!load_on) return data;
    bits = load_bits - m * width;
    if (bits > width) bits = width;
    if (load_recirc) begin
      // Two words of shifted-out bits are kept
      if (n < load_h + 1 + (m + 1) * width ||
          (n > load_h + 1 + (m + 2) * width && (m + 2) * width < load_bits)) begin
        status_set[NSTAT_SHIFT_OVERRUN] = 1'b1;
        load_overrun = 1'b1;
        update_at = -1;
      end else begin
        for (int i = 0; i < bits; i++) data[i] = recirc_so[m*width+i];
      end
    end else begin
      if (n < last_arrival + width || recirc_running(n)) begin
        status_set[NSTAT_SHIFT_OVERRUN] = 1'b1;
        load_overrun = 1'b1;
      end else begin
        for (int i = 0; i < bits; i++) shifts.push_back('{n + 1 + i, data[i]});
        if (m == load_words - 1 && load_update && !load_overrun) update_at = n + bits + 1;
      end
      last_arrival = n;
    end
    return data;
  endfunction

  virtual function void core_step(longint n);
    longint m = n + 1;
    bit tm = ctrl[CTRL_TEST_MODE_BIT];
    if (load_on && load_recirc && n >= load_h + 1 && n <= recirc_end) recirc_so.push_back(so_now);
    shift_r = 1'b0;
    si_r = 1'b0;
    recirc_r = 1'b0;
    if (shifts.size() != 0 && shifts[0].cycle == m) begin
      shift_r = 1'b1;
      si_r = shifts[0].value;
      void'(shifts.pop_front());
      shifted++;
    end
    if (recirc_end >= 0 && m >= load_h + 1 && m <= recirc_end) begin
      shift_r = 1'b1;
      recirc_r = 1'b1;
      shifted++;
    end
    update_r = (m == update_at) || rcmd_update;
    capture_r = rcmd_capture;
    if (m == update_at) updates++;
    rcmd_capture = 1'b0;
    rcmd_update = 1'b0;
    tm_r = tm;
    if (!tm) begin
      shift_r = 1'b0;
      si_r = 1'b0;
      update_r = 1'b0;
      capture_r = 1'b0;
      recirc_r = 1'b0;
    end
  endfunction

  function void set_core_inputs(bit so);
    so_now = so;
  endfunction
endclass
