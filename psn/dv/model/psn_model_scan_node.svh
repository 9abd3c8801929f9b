// Scan node: slice extraction, shift pulses, capture procedures, compare and unload

typedef enum int {
  PROC_IDLE,
  PROC_PULSE,
  PROC_REQUEST,
  PROC_ACKED,
  PROC_RETURN,
  PROC_WAIT,
  PROC_SETTLE
} psn_proc_e;

typedef struct {
  bit [15:0] si;
  bit [15:0] expected;
  bit [15:0] care;
  bit [15:0] response;
  bit        have_t;
  bit        have_e;
  bit        have_response;
  longint    t;
  longint    e;
  bit [15:0] load_index;
  longint    k;
  bit [1:0]  resp;
  int        n_so;
} psn_packet_t;

class psn_model_scan_node extends psn_model_node;

  // Configuration registers
  bit [11:0] offset;
  bit [4:0] n_si;
  bit [4:0] n_so;
  bit [1:0] resp;
  bit cap_hs;
  bit [2:0] settle;
  bit [15:0] fail_count;
  bit [15:0] first_fail_load;
  bit [15:0] first_fail_packet;
  bit [15:0] load_index;

  // Core outputs in the current cycle
  bit [15:0] si_r;
  bit se_r;
  bit clk_en_r;
  bit sel_r;
  bit req_r;
  bit tm_r;

  // Core inputs
  bit [15:0] so_now;
  bit [15:0] so_prev;
  bit ack_now;
  bit ack_1;
  bit ack_2;
  int unsigned quiet;

  // Last test-mode change, written at the end of tm_write, and the end of its busy window
  longint tm_write;
  longint window_end;
  int mux_settle;
  bit fail_count_written;

  // Capture procedure
  psn_proc_e proc;
  bit proc_busy;
  longint proc_h;
  longint proc_t;
  longint proc_b;
  longint proc_until;
  longint proc_wait_from;
  longint proc_q;
  int proc_s;
  bit req_on;

  // Load in progress
  bit load_on;
  longint load_k;
  longint load_p;
  longint load_words;
  int unsigned load_o;
  int unsigned load_nsi;
  int unsigned load_nso;
  int unsigned load_sl;
  bit [1:0] load_resp;
  // Packets keyed by load and index, so that a LOAD can start while the last one still compares
  psn_packet_t packets[longint];
  longint load_key;
  bit pulse_next;
  bit [15:0] pulse_si;

  // Counters for the tests
  int unsigned pulses;
  int unsigned captures;
  int unsigned compares;

  function new(int unsigned width, int unsigned n_ch, int mux_settle);
    super.new(width);
    this.n_ch = n_ch;
    this.mux_settle = mux_settle;
    node_type = NODE_TYPE_SCAN;
    reset_state();
  endfunction

  virtual function void reset_state();
    super.reset_state();
    offset = '0;
    n_si = '0;
    n_so = '0;
    resp = '0;
    cap_hs = 1'b0;
    settle = '0;
    fail_count = '0;
    first_fail_load = '0;
    first_fail_packet = '0;
    load_index = '0;
    si_r = '0;
    se_r = 1'b0;
    clk_en_r = 1'b1;
    sel_r = 1'b1;
    req_r = 1'b0;
    tm_r = 1'b0;
    so_prev = '0;
    so_now = '0;
    ack_now = 1'b0;
    ack_1 = 1'b0;
    ack_2 = 1'b0;
    quiet = 0;
    tm_write = -1000;
    window_end = -1000;
    proc = PROC_IDLE;
    proc_busy = 1'b0;
    req_on = 1'b0;
    load_on = 1'b0;
    packets.delete();
    pulse_next = 1'b0;
  endfunction

  function bit capture_running();
    return !proc_busy && proc != PROC_IDLE;
  endfunction

  function bit busy();
    return proc_busy && proc != PROC_IDLE;
  endfunction

  function bit in_window(longint n);
    return n >= tm_write + 1 && n <= window_end;
  endfunction

  function bit idle();
    return proc == PROC_IDLE;
  endfunction

  virtual function bit [31:0] reg_read(bit [7:0] index);
    case (index)
      NREG_ID: return {NODE_ID_MAGIC, 8'(n_ch), NODE_TYPE_SCAN};
      NREG_SLICE: return {3'd0, n_so, 3'd0, n_si, 4'd0, offset};
      NREG_MODE: return {21'd0, settle, 3'd0, cap_hs, 2'd0, resp};
      NREG_FAIL_COUNT: return {16'd0, fail_count};
      NREG_FIRST_FAIL: return {first_fail_packet, first_fail_load};
      NREG_LOAD_INDEX: return {16'd0, load_index};
      default: return super.reg_read(index);
    endcase
  endfunction

  virtual function void reg_write(longint n, bit [7:0] index, bit [31:0] data);
    bit old_tm = ctrl[CTRL_TEST_MODE_BIT];
    bit old_en = ctrl[CTRL_ENABLE_BIT];
    case (index)
      NREG_SLICE: begin
        offset = data[SLICE_OFFSET_LSB+:SLICE_OFFSET_W];
        n_si = data[SLICE_NSI_LSB+:SLICE_COUNT_W];
        n_so = data[SLICE_NSO_LSB+:SLICE_COUNT_W];
      end
      NREG_MODE: begin
        resp = data[MODE_RESP_LSB+:MODE_RESP_W];
        cap_hs = data[MODE_CAP_HS_BIT];
        settle = data[MODE_SETTLE_LSB+:MODE_SETTLE_W];
      end
      NREG_FAIL_COUNT: begin
        fail_count = '0;
        fail_count_written = 1'b1;
      end
      default: super.reg_write(n, index, data);
    endcase
    if (index != NREG_CTRL) return;
    if (old_tm && (!ctrl[CTRL_TEST_MODE_BIT] || (old_en && !ctrl[CTRL_ENABLE_BIT]))) stop_procedure(n);
    if (ctrl[CTRL_TEST_MODE_BIT] != old_tm) begin
      tm_write = n;
      window_end = n + 2 + mux_settle + settle;
    end
  endfunction

  virtual function void on_sof(longint n, bit truncating);
    longint cut[$];
    if (capture_running()) status_set[NSTAT_CAP_OVERRUN] = 1'b1;
    if (load_on && truncating) begin
      load_on = 1'b0;
      foreach (packets[k]) begin
        if (k >= load_key &&
            (!packets[k].have_t || packets[k].resp != RESP_COMPARE || !packets[k].have_e))
          cut.push_back(k);
      end
      foreach (cut[i]) packets.delete(cut[i]);
    end
  endfunction

  virtual function void on_frame_end(longint n);
    load_on = 1'b0;
  endfunction

  function bit config_bad(longint p);
    int unsigned r = (resp == RESP_COMPARE) ? 2 * n_so : (resp == RESP_UNLOAD) ? n_so : 0;
    if (n_si == 0 || n_si > n_ch || n_so > n_ch) return 1'b1;
    if (resp == RESP_RESERVED) return 1'b1;
    if (longint'(offset) + n_si + r > p) return 1'b1;
    if (p < width) return 1'b1;
    if (resp == RESP_UNLOAD && p < 3 * width - 1) return 1'b1;
    return 1'b0;
  endfunction

  // What a RESET does to a running procedure
  function void stop_procedure(longint n);
    case (proc)
      PROC_PULSE: begin
        proc = PROC_SETTLE;
        proc_busy = 1'b1;
        proc_until = n + 1 + proc_s;
      end
      PROC_REQUEST, PROC_ACKED: begin
        req_on = 1'b0;
        proc = PROC_WAIT;
        proc_busy = 1'b1;
        proc_wait_from = n + 1;
      end
      PROC_RETURN: begin
        if (!proc_busy) begin
          proc = PROC_WAIT;
          proc_busy = 1'b1;
          proc_wait_from = n + 1;
        end
      end
      default: ;
    endcase
  endfunction

  // Header checks in their order: window, test mode and enable, running capture, busy
  function bit may_start(longint n);
    if (in_window(n)) begin
      status_set[NSTAT_BUSY_ERR] = 1'b1;
      return 1'b0;
    end
    if (!ctrl[CTRL_TEST_MODE_BIT] || !ctrl[CTRL_ENABLE_BIT]) return 1'b0;
    if (capture_running()) return 1'b0;
    if (busy()) begin
      status_set[NSTAT_BUSY_ERR] = 1'b1;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  virtual function void on_header(longint n);
    bit [15:0] gap;
    case (frame_type)
      FRAME_LOAD: begin
        if (!targeted()) return;
        if (!may_start(n)) return;
        if (config_bad(psn_hdr_p(hdr))) begin
          status_set[NSTAT_CFG_ERR] = 1'b1;
          return;
        end
        load_on = 1'b1;
        load_k = psn_hdr_k(hdr);
        load_p = psn_hdr_p(hdr);
        load_words = frame_words - hdr_words;
        load_o = offset;
        load_nsi = n_si;
        load_nso = n_so;
        load_resp = resp;
        load_sl = n_si + ((resp == RESP_COMPARE) ? 2 * n_so : (resp == RESP_UNLOAD) ? n_so : 0);
        load_key += 64'h1_0000_0000;
        if (hdr[HDR_FIRST_BIT]) load_index = '0;
        else if (load_index != 16'hFFFF) load_index++;
      end
      FRAME_CAPTURE: begin
        if (!may_start(n)) return;
        gap = psn_hdr_gap(hdr);
        proc_s = settle;
        if (gap < (cap_hs ? 2 * proc_s + 2 * mux_settle + 9 : 2 * proc_s + 1)) begin
          status_set[NSTAT_CFG_ERR] = 1'b1;
          return;
        end
        captures++;
        proc_h = n;
        proc_busy = 1'b0;
        if (cap_hs) begin
          proc = PROC_REQUEST;
          proc_t = n + gap - proc_s - mux_settle - 7;
          req_on = 1'b0;
        end else begin
          proc = PROC_PULSE;
        end
      end
      FRAME_RESET: stop_procedure(n);
      default: ;
    endcase
  endfunction

  virtual function bit [31:0] on_load_word(longint n, longint m, bit [31:0] data);
    longint base;
    longint bit_index;
    longint k;
    longint p;
    int unsigned q;
    int unsigned r;
    if (!load_on) return data;
    base = m * width;
    k = load_key + base / load_p;
    p = base % load_p;
    for (int i = 0; i < int'(width); i++) begin
      bit_index = base + i;
      if (bit_index >= load_k * load_p) break;
      if (p >= load_o && p < load_o + load_sl) begin
        q = int'(p - load_o);
        if (!packets.exists(k) && (q < load_nsi || load_resp != RESP_OFF)) begin
          packets[k] = '{default: '0};
          packets[k].load_index = load_index;
          packets[k].k = k - load_key;
          packets[k].resp = load_resp;
          packets[k].n_so = load_nso;
        end
        if (q < load_nsi) begin
          packets[k].si[q] = data[i];
          if (q == load_nsi - 1) begin
            packets[k].have_t = 1'b1;
            packets[k].t = n;
            pulse_next = 1'b1;
            pulse_si = packets[k].si;
            if (load_resp == RESP_OFF || load_nso == 0) packets.delete(k);
          end
        end else if (load_resp == RESP_COMPARE) begin
          r = q - load_nsi;
          if (r < load_nso) packets[k].expected[r] = data[i];
          else packets[k].care[r-load_nso] = data[i];
          if (q == load_sl - 1) begin
            packets[k].have_e = 1'b1;
            packets[k].e = n;
          end
        end else if (load_resp == RESP_UNLOAD) begin
          // The value before pulse k, also when idle cycles delay the word past t_k + 2
          r = q - load_nsi;
          if (packets[k].have_t && n > packets[k].t + 2) data[i] = packets[k].response[r];
          else data[i] = so_prev[r];
          if (q == load_sl - 1) packets.delete(k);
        end
      end
      p++;
      if (p == load_p) begin
        p = 0;
        k++;
      end
    end
    if (m == load_words - 1) load_on = 1'b0;
    return data;
  endfunction

  function void compare_packets(longint n);
    bit [15:0] so_mask;
    bit fail;
    longint when;
    longint done[$];
    foreach (packets[k]) begin
      if (!packets[k].have_t) continue;
      if (n == packets[k].t + 1) begin
        packets[k].response = so_now;
        packets[k].have_response = 1'b1;
      end
      if (packets[k].resp != RESP_COMPARE || !packets[k].have_e || !packets[k].have_response) continue;
      when = packets[k].t + 3;
      if (packets[k].e + 1 > when) when = packets[k].e + 1;
      if (n != when) continue;
      so_mask = 16'((32'd1 << packets[k].n_so) - 1);
      fail = |((packets[k].response ^ packets[k].expected) & packets[k].care & so_mask);
      compares++;
      if (fail) begin
        status_set[NSTAT_FAIL] = 1'b1;
        if (fail_count != 16'hFFFF && !fail_count_written) fail_count++;
        if (!status[NSTAT_FAIL] || status_clr[NSTAT_FAIL]) begin
          first_fail_load = packets[k].load_index;
          first_fail_packet = 16'(packets[k].k);
        end
      end
      done.push_back(k);
    end
    foreach (done[i]) packets.delete(done[i]);
  endfunction

  // Procedure transitions in cycle n, then the core outputs of cycle n + 1
  virtual function void core_step(longint n);
    bit ack_s = ack_2;
    longint m = n + 1;
    bit tm = ctrl[CTRL_TEST_MODE_BIT];

    quiet = ack_s ? 0 : ((quiet < 1000) ? quiet + 1 : quiet);
    if (packets.num() != 0) compare_packets(n);

    case (proc)
      PROC_PULSE: if (n == proc_h + 1 + 2 * proc_s) proc = PROC_IDLE;
      PROC_REQUEST: begin
        if (req_on && n > proc_q && ack_s) begin
          req_on = 1'b0;
          proc = PROC_ACKED;
        end else if (n == proc_t) begin
          status_set[NSTAT_CAP_TIMEOUT] = 1'b1;
          req_on = 1'b0;
          proc = PROC_WAIT;
          proc_busy = 1'b1;
          proc_wait_from = n + 1;
        end else if (!req_on && m >= proc_h + 1 + proc_s + mux_settle && !ack_s) begin
          req_on = 1'b1;
          proc_q = m;
        end
      end
      PROC_ACKED: begin
        if (!ack_s) begin
          proc_b = n;
          proc = PROC_RETURN;
        end
      end
      PROC_WAIT: begin
        if (n >= proc_wait_from && quiet >= ACK_QUIET) begin
          proc_b = n;
          proc = PROC_RETURN;
        end
      end
      PROC_RETURN: if (n == proc_b + mux_settle + proc_s) proc = PROC_IDLE;
      PROC_SETTLE: if (m >= proc_until) proc = PROC_IDLE;
      default: ;
    endcase
    if (proc == PROC_IDLE) proc_busy = 1'b0;

    if (!tm) begin
      tm_r = 1'b0;
      se_r = 1'b0;
      si_r = '0;
      req_r = 1'b0;
      if (m >= tm_write + 2) sel_r = 1'b1;
      clk_en_r = (m >= tm_write + 2 + mux_settle);
    end else if (m < tm_write + 2) begin
      tm_r = 1'b1;
      clk_en_r = 1'b0;
      req_r = 1'b0;
    end else begin
      tm_r = 1'b1;
      req_r = req_on;
      clk_en_r = 1'b0;
      case (proc)
        PROC_IDLE: begin
          se_r = 1'b1;
          sel_r = 1'b0;
        end
        PROC_PULSE: begin
          se_r = !(m >= proc_h + 1 && m <= proc_h + 1 + proc_s);
          clk_en_r = (m == proc_h + 1 + proc_s);
          sel_r = 1'b0;
        end
        PROC_REQUEST, PROC_ACKED: begin
          se_r = 1'b0;
          sel_r = (m >= proc_h + 1 + proc_s);
        end
        PROC_RETURN: begin
          if (m >= proc_b + 1) sel_r = 1'b0;
          if (m >= proc_b + 1 + mux_settle) se_r = 1'b1;
        end
        PROC_SETTLE: se_r = 1'b1;
        default: ;
      endcase
      if (pulse_next) begin
        clk_en_r = 1'b1;
        si_r = pulse_si & 16'((32'd1 << load_nsi) - 1);
        pulses++;
      end
    end
    pulse_next = 1'b0;
    fail_count_written = 1'b0;
  endfunction

  function void set_core_inputs(bit [15:0] so, bit ack);
    so_prev = so_now;
    so_now = so & 16'((32'd1 << n_ch) - 1);
    ack_2 = ack_1;
    ack_1 = ack_now;
    ack_now = ack;
  endfunction
endclass
