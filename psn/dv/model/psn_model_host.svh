// Host: admission, frame decode, gaps, flow control, routing, flush, ENUM result and registers

typedef struct {
  bit [1:0] source;
  longint   seq;
  longint   admitted;
  bit       enum_first;
  bit       enum_count_lo;
  bit       enum_count_last;
} psn_route_t;

class psn_model_host;
  int width;
  int unsigned max_latency;
  bit repair_en;
  bit [31:0] mask;
  psn_model_reset rst;
  bit in_rst = 1'b1;

  // Words on o_ring and o_tp in the current cycle, and the pin register
  psn_word_t ring_r;
  psn_word_t tp_r;
  psn_word_t pin_r;

  // Sources
  bit [1:0] src;
  bit [1:0] active_r;
  bit [1:0] active_now;

  // Decode of the taken words; a word taken in cycle x is admitted in x + 1
  bit open;
  int unsigned f_seen;
  int unsigned f_hdr_words;
  int unsigned f_words;
  bit [63:0] f_hdr;
  bit [3:0] f_type;
  longint f_enum_seq;
  int unsigned gap_left;
  longint gap_first;
  longint gap_last;

  // Routing and credit
  psn_route_t route[$];
  longint route_seq;
  int unsigned inflight[4];
  psn_word_t sr_buf[$];
  psn_word_t rx[$];
  psn_word_t tx[$];

  // Flush; a FLUSH written in cycle a stops taking from a + 1 and flushes from a + 2
  bit flushing;
  bit flush_req;
  int unsigned idle_count;
  bit err_event;

  // Registers
  bit [7:0] err;
  bit [7:0] err_set;
  bit [7:0] err_clr;
  bit [3:0] irq_status;
  bit [3:0] irq_set;
  bit [3:0] irq_clr;
  bit [3:0] irq_enable;
  bit [15:0] fuse_timeout;
  bit [5:0] enum_count;
  bit [7:0] enum_latency;
  bit enum_valid;
  bit [5:0] enum_count_seen;
  longint enum_latency_seen;

  // Outputs of the current cycle
  bit st_tready;
  bit pready;
  bit [31:0] prdata;
  bit pslverr;

  // Counters for the tests
  longint admitted_words;
  longint last_enum_latency;
  longint stream_taken;

  function new(int unsigned width, int unsigned max_latency, bit repair_en);
    this.width = width;
    this.max_latency = max_latency;
    this.repair_en = repair_en;
    this.mask = psn_word_mask(width);
    rst = new();
    reset_state();
  endfunction

  function void reset_state();
    ring_r = PSN_IDLE;
    tp_r = PSN_IDLE;
    pin_r = PSN_IDLE;
    src = SRC_PINS;
    active_r = SRC_PINS;
    open = 1'b0;
    f_seen = 0;
    f_words = 0;
    gap_left = 0;
    gap_first = -1;
    gap_last = -2;
    route.delete();
    foreach (inflight[i]) inflight[i] = 0;
    sr_buf.delete();
    rx.delete();
    tx.delete();
    flushing = 1'b1;
    flush_req = 1'b0;
    idle_count = 0;
    err_event = 1'b0;
    err = '0;
    irq_status = '0;
    irq_enable = '0;
    fuse_timeout = FUSE_TIMEOUT_RESET;
    enum_count = '0;
    enum_latency = '0;
    enum_valid = 1'b0;
  endfunction

  function bit [1:0] src_effective();
    return (src == SRC_REPAIR) ? SRC_PINS : src;
  endfunction

  function bit stream_credit();
    return inflight[SRC_STREAM] + sr_buf.size() < STREAM_RET_DEPTH;
  endfunction

  function bit rx_credit();
    return inflight[SRC_APB] + rx.size() < RX_DEPTH;
  endfunction

  function bit taking(longint x);
    return !flushing && !flush_req;
  endfunction

  function bit gap_running(longint x);
    return x >= gap_first && x <= gap_last;
  endfunction

  function bit apb_ready_but_credit(longint x);
    return active_now == SRC_APB && taking(x) && gap_left == 0 && tx.size() != 0;
  endfunction

  function bit [31:0] status_word(longint x);
    bit [31:0] value = '0;
    value[HSTAT_ACTIVE_LSB+:2] = active_r;
    value[HSTAT_PENDING] = src_effective() != active_r;
    value[HSTAT_FLUSHING] = flushing;
    value[HSTAT_IN_FRAME] = open;
    value[HSTAT_GAP] = gap_running(x);
    value[HSTAT_RX_HELD] = apb_ready_but_credit(x) && !rx_credit();
    return value;
  endfunction

  function bit listed(bit [11:0] paddr, output bit read_only, output bit write_only);
    read_only = 1'b0;
    write_only = 1'b0;
    if (paddr >= HREG_RB_WINDOW && paddr <= 12'h7FC && paddr[1:0] == 0) begin
      read_only = 1'b1;
      return 1'b1;
    end
    case (paddr)
      HREG_ID, HREG_STATUS, HREG_ENUM, HREG_RX_DATA, HREG_FIFO_STATUS, HREG_REPAIR_STATUS,
      HREG_RB_COUNT, HREG_RB_CRC: begin
        read_only = 1'b1;
        return 1'b1;
      end
      HREG_TX_DATA, HREG_TX_DATA_SOF, HREG_REPAIR_CMD: begin
        write_only = 1'b1;
        return 1'b1;
      end
      HREG_CTRL, HREG_ERR, HREG_IRQ_STATUS, HREG_IRQ_ENABLE, HREG_FUSE_TIMEOUT: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function bit [31:0] reg_read(longint x, bit [11:0] paddr);
    case (paddr)
      HREG_ID:
      return {HOST_ID_MAGIC, 8'(max_latency), 7'd0, repair_en, 8'(width)};
      HREG_CTRL: return {30'd0, src};
      HREG_STATUS: return status_word(x);
      HREG_ERR: return {24'd0, err};
      HREG_ENUM: return {15'd0, enum_valid, enum_latency, 2'd0, enum_count};
      HREG_RX_DATA: return (rx.size() != 0) ? rx[0].data : '0;
      HREG_FIFO_STATUS:
      return {8'd0, 8'(tx.size()), 7'd0, (rx.size() != 0) ? rx[0].sof : 1'b0, 8'(rx.size())};
      HREG_IRQ_STATUS: return {28'd0, irq_status};
      HREG_IRQ_ENABLE: return {28'd0, irq_enable};
      HREG_FUSE_TIMEOUT: return {16'd0, fuse_timeout};
      default: return '0;
    endcase
  endfunction

  // Outputs of cycle x, before any state changes of the cycle
  function void outputs(longint x, const ref psn_ring_in_t in, ref psn_ring_out_t out);
    bit read_only;
    bit write_only;
    in_rst = rst.in_reset(in.rst_n);
    // The owner of the ring in x + 1; a change to the pins also waits for the end of a gap
    if (open || (src_effective() == SRC_PINS && src_effective() != active_r && gap_running(x)))
      active_now = active_r;
    else active_now = src_effective();
    st_tready = active_now == SRC_STREAM && taking(x) && gap_left == 0 && stream_credit();
    pready = !in_rst;
    prdata = '0;
    pslverr = 1'b0;
    if (!in_rst && in.psel && in.penable) begin
      if (!listed(in.paddr, read_only, write_only)) pslverr = 1'b1;
      else if (in.pwrite) begin
        if (read_only || in.pstrb != 4'hF) pslverr = 1'b1;
        else if ((in.paddr == HREG_TX_DATA || in.paddr == HREG_TX_DATA_SOF) && tx.size() >= TX_DEPTH)
          pslverr = 1'b1;
      end else begin
        if (in.paddr == HREG_RX_DATA && rx.size() == 0) pslverr = 1'b1;
        if (!write_only) prdata = reg_read(x, in.paddr);
      end
    end
    // The bus output is a register and goes idle from the cycle after the reset starts; the
    // other outputs are low from its first cycle
    out.tp = in_rst ? PSN_IDLE : tp_r;
    out.ring = ring_r;
    out.st_tready = !in_rst && st_tready;
    out.sr_tvalid = !in_rst && sr_buf.size() != 0;
    out.sr_tdata = out.sr_tvalid ? sr_buf[0].data : '0;
    out.sr_tuser = out.sr_tvalid ? sr_buf[0].sof : 1'b0;
    out.pready = pready;
    out.prdata = prdata;
    out.pslverr = pslverr;
    out.fuse_req = 1'b0;
    out.repair_fail = 1'b0;
    out.irq = !in_rst && |(irq_status & irq_enable);
  endfunction

  function void take(longint x, psn_word_t word, bit [1:0] source);
    int unsigned index;
    psn_route_t entry;
    word.data &= mask;
    word.vld = 1'b1;
    ring_r = word;
    admitted_words++;
    entry = '{source: source, seq: route_seq, admitted: x + 1, default: '0};
    route_seq++;
    inflight[source]++;

    if (word.sof) begin
      if (open) err_set[HERR_TRUNC] = 1'b1;
      open = 1'b1;
      f_seen = 0;
      f_hdr = '0;
      f_hdr_words = HDR_BITS / width;
      f_words = 0;
    end else if (!open) begin
      err_set[HERR_FRAMING] = 1'b1;
      route.push_back(entry);
      return;
    end

    index = f_seen;
    f_seen++;
    if (index < f_hdr_words) begin
      f_hdr |= 64'(word.data) << (index * width);
      if (index == 0) begin
        f_type = word.data[3:0];
        f_hdr_words = psn_header_words(f_type, width);
        if (f_type == FRAME_ENUM) begin
          entry.enum_first = 1'b1;
          f_enum_seq = entry.seq;
        end
      end
      if (index == f_hdr_words - 1) begin
        if (!psn_header_good(f_hdr)) begin
          err_set[HERR_HDR] = 1'b1;
          f_words = f_hdr_words;
          if (f_type == FRAME_ENUM) begin
            if (index == 0) entry.enum_first = 1'b0;
            foreach (route[i]) if (route[i].seq == f_enum_seq) route[i].enum_first = 1'b0;
          end
        end else begin
          f_words = psn_frame_words(f_hdr, width);
          if ((f_type == FRAME_CAPTURE || f_type == FRAME_RESET) && psn_hdr_gap(f_hdr) != 0) begin
            gap_left = psn_hdr_gap(f_hdr);
            gap_first = x + 2;
            gap_last = x + 1 + gap_left;
          end
        end
      end
    end else if (f_type == FRAME_ENUM) begin
      if (index == f_hdr_words) entry.enum_count_lo = 1'b1;
      if (index == f_words - 1) entry.enum_count_last = 1'b1;
    end
    if (f_words != 0 && f_seen >= f_words) open = 1'b0;
    route.push_back(entry);
  endfunction

  function void return_word(longint x, psn_word_t word, ref psn_word_t tp_next);
    psn_route_t entry;
    longint latency;
    if (flushing) begin
      idle_count = 0;
      return;
    end
    if (route.size() == 0) return;
    entry = route.pop_front();
    if (inflight[entry.source] != 0) inflight[entry.source]--;
    case (entry.source)
      SRC_PINS: tp_next = word;
      SRC_STREAM: sr_buf.push_back(word);
      SRC_APB: rx.push_back(word);
      default: ;
    endcase
    if (entry.enum_first) enum_latency_seen = x - entry.admitted;
    if (entry.enum_count_lo) enum_count_seen = word.data[5:0];
    if (entry.enum_count_last) begin
      latency = enum_latency_seen;
      last_enum_latency = latency;
      enum_count = enum_count_seen;
      enum_latency = (latency > 255) ? 8'd255 : 8'(latency);
      enum_valid = 1'b1;
      irq_set[IRQ_ENUM_DONE] = 1'b1;
      if (enum_count_seen == ENUM_OVERFLOW) err_set[HERR_NODE_OVERFLOW] = 1'b1;
      if (latency > max_latency) err_set[HERR_LATENCY] = 1'b1;
    end
  endfunction

  function void apb_effects(longint x, const ref psn_ring_in_t in);
    if (!in.psel || !in.penable || pslverr) begin
      if (in.psel && in.penable && in.pwrite && pslverr &&
          (in.paddr == HREG_TX_DATA || in.paddr == HREG_TX_DATA_SOF) && in.pstrb == 4'hF)
        err_set[HERR_TX_OVERFLOW] = 1'b1;
      return;
    end
    if (!in.pwrite) begin
      if (in.paddr == HREG_RX_DATA) void'(rx.pop_front());
      return;
    end
    case (in.paddr)
      HREG_CTRL: begin
        src = in.pwdata[1:0];
        if (in.pwdata[HCTRL_FLUSH_BIT]) flush_req = 1'b1;
      end
      HREG_ERR: err_clr = in.pwdata[7:0];
      HREG_TX_DATA, HREG_TX_DATA_SOF:
      tx.push_back('{1'b1, in.paddr == HREG_TX_DATA_SOF, in.pwdata & mask});
      HREG_IRQ_STATUS: irq_clr = in.pwdata[3:0];
      HREG_IRQ_ENABLE: irq_enable = in.pwdata[3:0];
      HREG_FUSE_TIMEOUT: fuse_timeout = in.pwdata[15:0];
      default: ;
    endcase
  endfunction

  // State changes at the end of cycle x
  function void step(longint x, const ref psn_ring_in_t in, psn_word_t ring_in);
    psn_word_t tp_next = PSN_IDLE;
    bit blocked;
    bit stream_take;
    bit apb_take;
    bit sr_pop;
    bit flush_start = flush_req;
    err_set = '0;
    err_clr = '0;
    irq_set = '0;
    irq_clr = '0;

    if (in_rst) begin
      reset_state();
      return;
    end

    sr_pop = sr_buf.size() != 0 && in.sr_tready;

    // Returns
    if (ring_in.vld) return_word(x, ring_in, tp_next);
    else if (flushing) idle_count++;

    // Admission of the word taken in x
    stream_take = !in_rst && st_tready && in.st_tvalid;
    apb_take = apb_ready_but_credit(x) && rx_credit();
    blocked = gap_left > 0;
    if (blocked) gap_left--;
    ring_r = PSN_IDLE;
    if (pin_r.vld) begin
      if (taking(x) && active_now == SRC_PINS) begin
        if (blocked) err_set[HERR_GAP] = 1'b1;
        take(x, pin_r, SRC_PINS);
      end else begin
        err_set[HERR_PIN_IGNORED] = 1'b1;
      end
    end
    if (stream_take) begin
      stream_taken++;
      take(x, '{1'b1, in.st_tuser, in.st_tdata}, SRC_STREAM);
    end
    if (apb_take) take(x, tx.pop_front(), SRC_APB);
    active_r = active_now;

    // Stream return
    if (sr_pop) void'(sr_buf.pop_front());

    if (flush_start) flush_req = 1'b0;
    apb_effects(x, in);

    if (flushing && idle_count >= max_latency) flushing = 1'b0;
    if (flush_start) begin
      flushing = 1'b1;
      idle_count = 0;
      route.delete();
      foreach (inflight[i]) inflight[i] = 0;
      open = 1'b0;
      gap_left = 0;
      gap_first = -1;
      gap_last = -2;
    end

    if (err_event) irq_set[IRQ_ERROR] = 1'b1;
    err_event = err_set != 0;
    err = (err & ~err_clr) | err_set;
    irq_status = (irq_status & ~irq_clr) | irq_set;
    tp_r = tp_next;
    pin_r = in.tp.vld ? '{1'b1, in.tp.sof, in.tp.data & mask} : PSN_IDLE;
  endfunction
endclass
