// One scan node against a cycle predictor, for one W, N_CH and MUX_SETTLE
module scan_node_bench
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned N_CH = 8,
    parameter int unsigned MUX_SETTLE = MUX_SETTLE_DEFAULT,
    parameter int unsigned SEED = 1
) (
    input  logic clk,
    output bit   done,
    output int   errors,
    output int   checks
);

  localparam int MAXC = 24000;
  localparam int HW = 32 / W;
  localparam int LHW = 64 / W;
  localparam int NONE = -1;
  localparam int MS = MUX_SETTLE;

  // ---------------------------------------------------------------------------------------------
  // Stimulus and expected values, indexed by cycle
  // ---------------------------------------------------------------------------------------------
  bit st_rst_n[MAXC];
  bit st_vld[MAXC];
  bit st_sof[MAXC];
  logic [W-1:0] st_data[MAXC];
  bit st_ack[MAXC];
  logic [N_CH-1:0] st_so[MAXC];

  bit ex_vld[MAXC];
  bit ex_sof[MAXC];
  logic [W-1:0] ex_data[MAXC];
  int set_se[MAXC];
  int set_en[MAXC];
  int set_sel[MAXC];
  int set_req[MAXC];
  int set_tm[MAXC];
  longint set_si[MAXC];

  // Register effects at the end of a cycle
  bit [7:0] eff_set[MAXC];
  bit [7:0] eff_clr[MAXC];
  bit eff_fail[MAXC];
  int eff_fail_pkt[MAXC];
  int eff_fail_load[MAXC];
  bit eff_wr[MAXC];
  int eff_wr_idx[MAXC];
  bit [31:0] eff_wr_data[MAXC];

  // Coverage of the predicted events
  int n_pulses, n_fails, n_unload_words, n_single, n_handshake, n_timeouts, n_resets_cap;
  int n_truncs, n_answers, n_busy, n_cfg, n_overruns, n_hdr_err;

  // Coverage of the directed cases
  int n_hs_least, n_hs_short, n_ack_before, n_ack_at, n_ack_after, n_unload_held;
  int n_ff_older, n_ff_cleared, n_count_write, n_tm_clear_hs, n_en_clear;

  // ---------------------------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------------------------
  bit [63:0] rng;

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31:0];
  endfunction

  function automatic int range(input int lo, input int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(input int percent);
    return range(0, 99) < percent;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Frame builder
  // ---------------------------------------------------------------------------------------------
  int wc;  // next cycle to place a word in
  int gap_pct;

  function automatic bit [63:0] with_parity(input bit [63:0] hdr, input bit is_load, input bit bad);
    if (is_load) hdr[63] = ^hdr[62:0] ^ bad;
    else hdr[31] = ^hdr[30:0] ^ bad;
    return hdr;
  endfunction

  function automatic bit [63:0] header(input int t, input int a, input int field);
    bit [63:0] h = '0;
    h[3:0]   = 4'(t);
    h[9:4]   = 6'(a);
    h[29:10] = 20'(field);
    return h;
  endfunction

  function automatic bit [63:0] load_header(input int a, input bit first, input int k, input int p);
    bit [63:0] h = '0;
    h[3:0] = 4'(FRAME_LOAD);
    h[9:4] = 6'(a);
    h[10] = first;
    h[11] = bit'(range(0, 1));
    h[29:14] = 16'(k);
    h[43:32] = 12'(p);
    return h;
  endfunction

  task automatic put_word(input bit sof, input logic [W-1:0] data);
    st_vld[wc]  = 1'b1;
    st_sof[wc]  = sof;
    st_data[wc] = data;
    wc++;
    if (chance(gap_pct)) wc += range(1, 3);
  endtask

  // Sends bits as a frame; stops after cut_words words when cut_words is not negative
  task automatic put_bits(input bit bits[$], input int cut_words);
    int n = (bits.size() + W - 1) / W;
    for (int i = 0; i < n; i++) begin
      logic [W-1:0] word = '0;
      if (cut_words >= 0 && i >= cut_words) break;
      for (int b = 0; b < W; b++) if (i * W + b < bits.size()) word[b] = bits[i*W+b];
      put_word(i == 0, word);
    end
  endtask

  function automatic void push_value(inout bit bits[$], input bit [63:0] value, input int n);
    for (int i = 0; i < n; i++) bits.push_back(value[i]);
  endfunction

  task automatic put_short(input int t, input int a, input int field, input bit has_word,
                           input bit [31:0] word, input bit bad);
    bit bits[$];
    push_value(bits, with_parity(header(t, a, field), 1'b0, bad), 32);
    if (has_word) push_value(bits, word, 32);
    put_bits(bits, -1);
  endtask

  task automatic put_write(input int a, input int idx, input bit [31:0] data);
    put_short(FRAME_WRITE, a, idx, 1'b1, data, 1'b0);
  endtask

  task automatic put_read(input int a, input int idx);
    put_short(FRAME_READ, a, idx, 1'b1, rnd(), 1'b0);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Predictor state
  // ---------------------------------------------------------------------------------------------
  // Frame tracking
  bit m_in_frame;
  bit m_in_hdr;
  bit [63:0] m_hdr;
  int m_hdr_n;
  int m_type;
  bit m_mine;
  bit m_bcast;
  int m_reg;
  int m_pay_n;
  int m_pay_words;
  bit [31:0] m_word;
  bit [31:0] m_rd_val;

  // Registers
  bit [5:0] m_addr;
  bit m_addr_vld;
  bit m_tm, m_en;
  bit [ 7:0] m_status;
  bit [11:0] m_off;
  bit [4:0] m_nsi, m_nso;
  bit [1:0] m_resp;
  bit m_hs;
  bit [2:0] m_settle;
  int m_fail_count, m_ff_load, m_ff_pkt, m_load_index;

  // Timing of the capture side
  int m_window_until;
  int m_cap_h, m_cap_end, m_cap_s, m_busy_until, m_timeout_at;
  bit m_cap_hs;

  // The load taken
  bit m_load;
  int l_k, l_p, l_o, l_nsi, l_nso, l_resp, l_index;
  bit l_bits[$];
  int l_si_next, l_fld_next;
  int l_t[$];

  // Values of the expected outputs as the sets are applied
  int cur_se;

  function automatic int ack_s(input int c);
    return c >= 2 ? int'(st_ack[c-2]) : 0;
  endfunction

  function automatic void cancel_after(input int c);
    if (m_timeout_at > c) begin
      eff_set[m_timeout_at][NSTAT_CAP_TIMEOUT] = 1'b0;
      m_timeout_at = -1;
    end
    for (int i = c + 1; i < MAXC; i++) begin
      set_se[i]  = NONE;
      set_en[i]  = NONE;
      set_sel[i] = NONE;
      set_req[i] = NONE;
    end
  endfunction

  function automatic void status_event(input int c, input int bit_index);
    eff_set[c][bit_index] = 1'b1;
  endfunction

  function automatic bit [31:0] reg_value(input int idx);
    bit [31:0] v = '0;
    case (idx)
      0: v = {16'h5053, 8'(N_CH), 8'd1};
      1: begin
        v[5:0] = m_addr;
        v[8]   = m_addr_vld;
      end
      2: v[1:0] = {m_en, m_tm};
      3: v[7:0] = m_status;
      4: v = {3'b0, m_nso, 3'b0, m_nsi, 4'b0, m_off};
      5: v = {21'b0, m_settle, 3'b0, m_hs, 2'b0, m_resp};
      6: v[15:0] = 16'(m_fail_count);
      7: v = {16'(m_ff_pkt), 16'(m_ff_load)};
      8: v[15:0] = 16'(m_load_index);
      default: v = '0;
    endcase
    return v;
  endfunction

  // Capture side states in cycle c
  function automatic bit running(input int c);
    return m_cap_h < c && c <= m_cap_end;
  endfunction

  function automatic bit busy(input int c);
    return c <= m_busy_until;
  endfunction

  // First cycle b >= from that ends four cycles with ack_s low
  function automatic int quiet_end(input int from);
    for (int b = from; b < MAXC; b++) begin
      if (ack_s(b) == 0 && ack_s(b - 1) == 0 && ack_s(b - 2) == 0 && ack_s(b - 3) == 0) return b;
    end
    return MAXC;
  endfunction

  function automatic void set_at(inout int arr[MAXC], input int c, input int v);
    if (c < MAXC) arr[c] = v;
  endfunction

  function automatic void after_quiet(input int from, input int s);
    int b = quiet_end(from);
    set_at(set_sel, b + 1, 0);
    set_at(set_se, b + 1 + MS, 1);
    m_busy_until = b + MS + s;
  endfunction

  function automatic void start_capture(input int h, input int g);
    int s = m_settle;
    m_cap_h  = h;
    m_cap_s  = s;
    m_cap_hs = m_hs;
    set_at(set_se, h + 1, 0);
    if (!m_hs) begin
      n_single++;
      set_at(set_en, h + 1 + s, 1);
      set_at(set_en, h + 2 + s, 0);
      set_at(set_se, h + 2 + s, 1);
      m_cap_end = h + 1 + 2 * s;
    end else begin
      int c = h + 1 + s + MS;
      int t = h + g - s - MS - 7;
      int q = MAXC;
      int a = MAXC;
      n_handshake++;
      set_at(set_sel, h + 1 + s, 1);
      for (int x = c; x < MAXC; x++) begin
        if (ack_s(x - 1) == 0) begin
          q = x;
          break;
        end
      end
      for (int x = q + 1; x < MAXC; x++) begin
        if (ack_s(x) == 1) begin
          a = x;
          break;
        end
      end
      if (g == 2 * s + 2 * MS + 9) n_hs_least++;
      if (q <= t) set_at(set_req, q, 1);
      if (a <= t) begin
        int b = MAXC;
        if (a == t - 1) n_ack_before++;
        if (a == t) n_ack_at++;
        set_at(set_req, a + 1, 0);
        for (int x = a + 1; x < MAXC; x++) begin
          if (ack_s(x) == 0) begin
            b = x;
            break;
          end
        end
        set_at(set_sel, b + 1, 0);
        set_at(set_se, b + 1 + MS, 1);
        m_cap_end = b + MS + s;
      end else begin
        n_timeouts++;
        if (a == t + 1) n_ack_after++;
        set_at(set_req, t + 1, 0);
        status_event(t, NSTAT_CAP_TIMEOUT);
        m_timeout_at = t;
        m_cap_end = t;
        after_quiet(t + 1, s);
      end
    end
  endfunction

  function automatic void reset_frame(input int r);
    if (!running(r)) return;
    n_resets_cap++;
    cancel_after(r);
    m_cap_end = r;
    if (!m_cap_hs) begin
      if (cur_se_at(r) == 0) set_at(set_se, r + 1, 1);
      set_at(set_en, r + 1, 0);
      m_busy_until = r + m_cap_s;
    end else begin
      set_at(set_req, r + 1, 0);
      after_quiet(r + 1, m_cap_s);
    end
  endfunction

  // o_se as scheduled up to cycle c
  function automatic int cur_se_at(input int c);
    int v = 0;
    for (int i = 0; i <= c; i++) if (set_se[i] != NONE) v = set_se[i];
    return v;
  endfunction

  function automatic void test_mode_change(input int w, input bit on);
    if (!on && running(w) && m_cap_hs) n_tm_clear_hs++;
    cancel_after(w);
    m_window_until = w + 2 + MS + m_settle;
    m_cap_end = -1;
    m_busy_until = -1;
    if (on) begin
      set_at(set_tm, w + 1, 1);
      set_at(set_en, w + 1, 0);
      set_at(set_sel, w + 2, 0);
      set_at(set_se, w + 2, 1);
    end else begin
      set_at(set_tm, w + 1, 0);
      set_at(set_se, w + 1, 0);
      set_at(set_en, w + 1, 0);
      set_at(set_req, w + 1, 0);
      set_at(set_sel, w + 2, 1);
      set_at(set_en, w + 2 + MS, 1);
      if (w + 1 < MAXC) set_si[w+1] = 0;
    end
  endfunction

  function automatic void apply_effects(input int e);
    bit [7:0] old = m_status;
    if (e < 0) return;
    if (eff_wr[e]) begin
      case (eff_wr_idx[e])
        2: begin
          m_tm = eff_wr_data[e][0];
          m_en = eff_wr_data[e][1];
        end
        4: begin
          m_off = eff_wr_data[e][11:0];
          m_nsi = eff_wr_data[e][20:16];
          m_nso = eff_wr_data[e][28:24];
        end
        5: begin
          m_resp = eff_wr_data[e][1:0];
          m_hs = eff_wr_data[e][4];
          m_settle = eff_wr_data[e][10:8];
        end
        6: m_fail_count = 0;
        default: ;
      endcase
    end
    if (eff_fail[e]) begin
      if (!old[NSTAT_FAIL] || eff_clr[e][NSTAT_FAIL]) begin
        m_ff_load = eff_fail_load[e];
        m_ff_pkt  = eff_fail_pkt[e];
        if (old[NSTAT_FAIL]) n_ff_cleared++;
        if (eff_fail_load[e] != m_load_index) n_ff_older++;
      end
      if (eff_wr[e] && eff_wr_idx[e] == 6) n_count_write++;
      else if (m_fail_count < 65535) m_fail_count++;
    end
    m_status = (m_status & ~eff_clr[e]) | eff_set[e];
  endfunction

  function automatic bit load_cfg_ok(input int p);
    int r = m_resp == 1 ? 2 * m_nso : m_resp == 2 ? m_nso : 0;
    if (m_nsi == 0 || m_nsi > N_CH || m_nso > N_CH) return 0;
    if (m_resp == 3) return 0;
    if (m_off + m_nsi + r > p) return 0;
    if (p < W) return 0;
    if (m_resp == 2 && p < 3 * W - 1) return 0;
    return 1;
  endfunction

  function automatic void end_load();
    m_load = 1'b0;
  endfunction

  // A LOAD payload word of a load taken by the node, in cycle c
  function automatic void load_word(input int c, inout logic [W-1:0] data);
    int base = l_bits.size();
    int total = l_k * l_p;
    for (int b = 0; b < W; b++) if (base + b < total) l_bits.push_back(data[b]);

    // Scan-in fields complete in this word
    while (l_si_next < l_k && l_bits.size() >= l_si_next * l_p + l_o + l_nsi) begin
      longint si = 0;
      for (int i = 0; i < l_nsi; i++) si[i] = l_bits[l_si_next*l_p+l_o+i];
      if (c + 1 < MAXC) set_si[c+1] = si;
      set_at(set_en, c + 1, 1);
      set_at(set_en, c + 2, 0);
      l_t.push_back(c);
      n_pulses++;
      l_si_next++;
    end

    // Unload insertion, from the cycle before the word or the pulse cycle if that is earlier
    if (l_resp == 2 && l_nso != 0) begin
      bit touched = 1'b0;
      for (int b = 0; b < W; b++) begin
        int gb = base + b;
        int q;
        int pk;
        int src;
        if (gb >= total) break;
        q  = gb % l_p;
        pk = gb / l_p;
        if (q >= l_o + l_nsi && q < l_o + l_nsi + l_nso) begin
          if (pk >= l_t.size()) begin
            $display("W=%0d N_CH=%0d: response bit of packet %0d before its pulse", W, N_CH, pk);
            errors++;
            break;
          end
          src = l_t[pk] + 1 < c - 1 ? l_t[pk] + 1 : c - 1;
          data[b] = st_so[src][q-l_o-l_nsi];
          if (src < c - 1 && st_so[src][q-l_o-l_nsi] != st_so[c-1][q-l_o-l_nsi]) n_unload_held++;
          touched = 1'b1;
        end
      end
      if (touched) n_unload_words++;
    end

    // Compare fields complete in this word
    if (l_resp == 1 && l_nso != 0) begin
      while (l_fld_next < l_si_next &&
             l_bits.size() >= l_fld_next * l_p + l_o + l_nsi + 2 * l_nso) begin
        int k = l_fld_next;
        int tk = l_t[k];
        int cc = tk + 3 > c + 1 ? tk + 3 : c + 1;
        bit miss = 1'b0;
        for (int i = 0; i < l_nso; i++) begin
          bit e = l_bits[k*l_p+l_o+l_nsi+i];
          bit care = l_bits[k*l_p+l_o+l_nsi+l_nso+i];
          if (care && (e != st_so[tk+1][i])) miss = 1'b1;
        end
        if (miss && cc < MAXC) begin
          eff_fail[cc] = 1'b1;
          eff_fail_pkt[cc] = k;
          eff_fail_load[cc] = l_index;
          eff_set[cc][NSTAT_FAIL] = 1'b1;
          n_fails++;
        end
        l_fld_next++;
      end
    end
  endfunction

  function automatic void header_done(input int h);
    int t = m_hdr[3:0];
    bit is_load = t == FRAME_LOAD;
    bit par_ok = is_load ? ^m_hdr == 1'b0 : ^m_hdr[31:0] == 1'b0;
    bit known = t >= 1 && t <= 6;
    int k = m_hdr[29:14];
    int p = m_hdr[43:32];
    int g = m_hdr[25:10];
    bit good = par_ok && known && !(is_load && (k == 0 || p == 0));
    m_in_hdr = 1'b0;
    if (!good) begin
      status_event(h, NSTAT_HDR_ERR);
      n_hdr_err++;
      m_in_frame = 1'b0;
      return;
    end
    m_type  = t;
    m_bcast = m_hdr[9:4] == 6'd63;
    m_mine  = m_bcast || (m_addr_vld && m_hdr[9:4] == m_addr);
    m_reg   = m_hdr[17:10];
    m_pay_n = 0;
    case (t)
      FRAME_ENUM, FRAME_WRITE, FRAME_READ: m_pay_words = HW;
      FRAME_LOAD: m_pay_words = (k * p + W - 1) / W;
      default: m_pay_words = 0;
    endcase
    m_in_frame = m_pay_words != 0;

    if (t == FRAME_LOAD && m_mine || t == FRAME_CAPTURE) begin
      int least = 2 * m_settle + (m_hs ? 2 * MS + 9 : 1);
      if (h <= m_window_until) begin
        status_event(h, NSTAT_BUSY_ERR);
        n_busy++;
      end else if (!m_tm || !m_en || running(h)) begin
      end else if (busy(h)) begin
        status_event(h, NSTAT_BUSY_ERR);
        n_busy++;
      end else if (t == FRAME_CAPTURE) begin
        if (g < least) begin
          status_event(h, NSTAT_CFG_ERR);
          if (m_hs && g == least - 1) n_hs_short++;
          n_cfg++;
        end else begin
          start_capture(h, g);
        end
      end else if (!load_cfg_ok(p)) begin
        status_event(h, NSTAT_CFG_ERR);
        n_cfg++;
      end else begin
        m_load = 1'b1;
        l_k = k;
        l_p = p;
        l_o = m_off;
        l_nsi = m_nsi;
        l_nso = m_nso;
        l_resp = m_resp;
        l_bits.delete();
        l_t.delete();
        l_si_next  = 0;
        l_fld_next = 0;
        if (m_hdr[10]) m_load_index = 0;
        else if (m_load_index < 65535) m_load_index++;
        l_index = m_load_index;
      end
    end
    if (t == FRAME_RESET) reset_frame(h);
  endfunction

  // One cycle of the predictor
  function automatic void predict(input int c);
    logic [W-1:0] data;
    apply_effects(c - 1);
    if (!st_vld[c]) return;
    data = st_data[c];

    if (st_sof[c]) begin
      if (m_in_frame) begin
        status_event(c, NSTAT_TRUNC);
        n_truncs++;
      end
      if (running(c)) begin
        status_event(c, NSTAT_CAP_OVERRUN);
        n_overruns++;
      end
      end_load();
      m_in_frame = 1'b1;
      m_in_hdr = 1'b1;
      m_hdr = '0;
      m_hdr_n = 0;
    end

    if (m_in_frame && m_in_hdr) begin
      int hw;
      m_hdr[m_hdr_n*W+:W] = data;
      m_hdr_n++;
      hw = m_hdr[3:0] == FRAME_LOAD ? LHW : HW;
      if (m_hdr_n == hw) header_done(c);
    end else if (m_in_frame) begin
      bit first = m_pay_n == 0;
      bit last = m_pay_n == m_pay_words - 1;
      case (m_type)
        FRAME_ENUM:
        if (first) begin
          int cnt = data[5:0];
          if (cnt <= 61) begin
            data[5:0] = 6'(cnt + 1);
            m_addr = 6'(cnt);
            m_addr_vld = 1'b1;
          end else begin
            data[5:0] = 6'd63;
            m_addr = '0;
            m_addr_vld = 1'b0;
          end
        end
        FRAME_WRITE: begin
          m_word[m_pay_n*W+:W] = data;
          if (last && m_mine) begin
            eff_wr[c] = 1'b1;
            eff_wr_idx[c] = m_reg;
            eff_wr_data[c] = m_word;
            if (m_reg == 3) eff_clr[c] = m_word[7:0];
            if (m_reg == 2 && m_word[0] != m_tm) begin
              test_mode_change(c, m_word[0]);
            end else if (m_reg == 2 && !m_word[1] && running(c)) begin
              n_en_clear++;
              reset_frame(c);
            end
          end
        end
        FRAME_READ:
        if (m_mine && !m_bcast) begin
          if (first) begin
            m_rd_val = reg_value(m_reg);
            n_answers++;
          end
          data = m_rd_val[m_pay_n*W+:W];
        end
        FRAME_LOAD: if (m_load) load_word(c, data);
        default: ;
      endcase
      m_pay_n++;
      if (last) begin
        m_in_frame = 1'b0;
        end_load();
      end
    end

    if (c + 1 < MAXC) begin
      ex_vld[c+1]  = 1'b1;
      ex_sof[c+1]  = st_sof[c];
      ex_data[c+1] = data;
    end
  endfunction

  function automatic void predict_reset(input int a, input int r);
    // In reset from cycle a, running again from r + 2
    cancel_after(a);
    set_at(set_se, a + 1, 0);
    set_at(set_en, a + 1, 1);
    set_at(set_sel, a + 1, 1);
    set_at(set_req, a + 1, 0);
    set_at(set_tm, a + 1, 0);
    set_si[a+1] = 0;
    for (int e = a; e < MAXC; e++) begin
      eff_set[e]  = '0;
      eff_clr[e]  = '0;
      eff_fail[e] = 1'b0;
      eff_wr[e]   = 1'b0;
    end
    m_in_frame = 1'b0;
    m_in_hdr = 1'b0;
    m_addr = '0;
    m_addr_vld = 1'b0;
    m_tm = 1'b0;
    m_en = 1'b0;
    m_status = '0;
    m_off = '0;
    m_nsi = '0;
    m_nso = '0;
    m_resp = '0;
    m_hs = 1'b0;
    m_settle = '0;
    m_fail_count = 0;
    m_ff_load = 0;
    m_ff_pkt = 0;
    m_load_index = 0;
    m_window_until = -1;
    m_cap_h = -1;
    m_cap_end = -1;
    m_busy_until = -1;
    m_timeout_at = -1;
    m_load = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Test program
  // ---------------------------------------------------------------------------------------------
  int my_addr;
  int g_settle;
  bit g_hs;
  int g_nsi, g_nso, g_off, g_resp;
  int reset_at;

  task automatic configure();
    g_nsi  = range(1, N_CH);
    g_nso  = range(0, N_CH);
    g_off  = chance(30) ? 0 : range(0, 40);
    g_resp = range(0, 9) < 5 ? 1 : chance(60) ? 2 : 0;
    if (chance(3)) g_resp = 3;
    if (chance(3)) g_nsi = 0;
    g_settle = range(0, 7);
    g_hs = chance(40);
    write_config(chance(50) ? 63 : my_addr);
  endtask

  task automatic write_config(input int slice_addr);
    put_write(slice_addr, 4, {3'b0, 5'(g_nso), 3'b0, 5'(g_nsi), 4'b0, 12'(g_off)});
    put_write(my_addr, 5, {21'b0, 3'(g_settle), 3'b0, g_hs, 2'b0, 2'(g_resp)});
  endtask

  task automatic do_load(input bit truncate);
    int r = g_resp == 1 ? 2 * g_nso : g_resp == 2 ? g_nso : 0;
    int least = g_off + g_nsi + r;
    int k = range(1, 5);
    int p;
    int a;
    bit bits[$];
    if (least < W) least = W;
    if (g_resp == 2 && least < 3 * W - 1) least = 3 * W - 1;
    p = chance(40) ? least : least + range(1, W + 3);
    if (chance(8)) p = least - 1;
    if (p < 1) p = 1;
    a = chance(60) ? 63 : chance(80) ? my_addr : (my_addr + 1) % 62;
    push_value(bits, with_parity(load_header(a, chance(20), k, p), 1'b1, 1'b0), 64);
    for (int i = 0; i < k * p; i++) bits.push_back(bit'(rnd()));
    put_bits(bits, truncate ? LHW + range(0, (k * p) / W) : -1);
  endtask

  task automatic do_capture();
    int h;
    int least = 2 * g_settle + (g_hs ? 2 * MS + 9 : 1);
    int g = chance(10) ? least - 1 : least + range(0, 30);
    bit reset_mid = chance(20);
    if (g < 0) g = 0;
    if (g_hs) g = g + 12;
    put_short(FRAME_CAPTURE, 63, g, 1'b0, '0, 1'b0);
    h = wc - 1;
    while (!st_vld[h]) h--;
    if (g_hs) begin
      // The acknowledge in time, late or never, and always low again
      int rise = chance(
          70
      ) ? h + g_settle + MS + range(
          0, 8
      ) : h + g - g_settle - MS - 9 + range(
          -3, 3
      );
      int fall = rise + range(1, 8);
      if (chance(90)) for (int x = rise; x < fall && x < MAXC; x++) st_ack[x] = 1'b1;
      wc = h + g + 1;
      if (!reset_mid && wc < fall + 8 + MS + g_settle) wc = fall + 8 + MS + g_settle;
    end else begin
      wc = h + g + 1;
    end
    if (reset_mid) begin
      wc = h + range(1, g + 2);
      put_short(FRAME_RESET, 63, 40, 1'b0, '0, 1'b0);
      wc += 48;
    end else if (chance(10)) begin
      wc = h + range(1, g);
      put_read(my_addr, 3);
      wc += g + 30;
    end
  endtask

  // The last word placed
  function automatic int last_word();
    int c = wc - 1;
    while (!st_vld[c]) c--;
    return c;
  endfunction

  task automatic enter_test_mode();
    int w;
    int keep = gap_pct;
    put_write(my_addr, 2, 32'd3);
    w = last_word();
    if (chance(60)) begin
      // A header that ends on either side of the window's end, or inside it
      int h = chance(70) ? w + 2 + MS + g_settle + range(0, 1) : w + range(1, 2 + MS + g_settle);
      bit load = chance(50);
      wc = h - ((load ? LHW : HW) - 1);
      if (wc <= w) wc = w + 1;
      gap_pct = 0;
      if (load) do_load(1'b0);
      else do_capture();
      gap_pct = keep;
    end
    wc += 4 + MS + g_settle;
  endtask

  // A handshake capture with gap g whose acknowledge is seen (ack_s) from cycle c + offset, or
  // from cycle T + offset, for four cycles
  task automatic handshake_capture(input int g, input bit from_timeout, input int offset);
    int h;
    int a;
    put_short(FRAME_CAPTURE, 63, g, 1'b0, '0, 1'b0);
    h = last_word();
    a = from_timeout ? h + g - g_settle - MS - 7 : h + 1 + g_settle + MS;
    a += offset;
    for (int x = a - 2; x < a + 2; x++) st_ack[x] = 1'b1;
    wc = a + 16 + MS + g_settle;
    if (wc <= h + g) wc = h + g + 1;
  endtask

  // A compare load of K packets of P = W bits with gap_pct at 0, so that packet j's word is on
  // the input in a known cycle t_j. Every packet fails on purpose.
  task automatic failing_load(input int k);
    bit bits[$];
    int start = wc;
    push_value(bits, with_parity(load_header(63, 1'b0, k, W), 1'b1, 1'b0), 64);
    for (int j = 0; j < k; j++) begin
      int t = start + LHW + j;
      logic [W-1:0] word = W'(rnd());
      for (int i = 0; i < g_nso; i++) begin
        word[g_nsi+i] = ~st_so[t+1][i];
        word[g_nsi+g_nso+i] = 1'b1;
      end
      for (int b = 0; b < W; b++) bits.push_back(word[b]);
    end
    put_bits(bits, -1);
  endtask

  // A compare load with P = W + 9 and a slice of one scan-in and seven compared channels from
  // bit W - 14, with two idle cycles after every word. Packet k's last care bit then shares a
  // word with the scan-in and first expected bits of packet k + 1, so pulse k + 1 comes before
  // compare k. Every packet passes except packet fail_pkt.
  task automatic late_care_load(input int k, input int fail_pkt);
    bit bits[$];
    int p = W + 9;
    int words = (k * p + W - 1) / W;
    int t_pkt[$];
    push_value(bits, with_parity(load_header(63, 1'b0, k, p), 1'b1, 1'b0), 64);
    put_bits(bits, -1);
    for (int n = 0; n < words; n++) begin
      logic [W-1:0] word = W'(rnd());
      for (int b = 0; b < W; b++) begin
        int gb = n * W + b;
        int pk = gb / p;
        int q = gb % p;
        if (pk >= k) break;
        if (q == g_off) begin
          t_pkt.push_back(wc);
        end else if (q > g_off && q <= g_off + g_nso) begin
          word[b] = st_so[t_pkt[pk]+1][q-g_off-1] ^ (pk == fail_pkt && q == g_off + 1);
        end else if (q > g_off + g_nso && q <= g_off + 2 * g_nso) begin
          word[b] = 1'b1;
        end
      end
      put_word(1'b0, word);
      wc += 2;
    end
  endtask

  // Directed cases for the capture timing, unload holds, first fail and stopped captures
  task automatic directed_cases();
    int keep = gap_pct;
    int least;
    int h;
    gap_pct = 0;

    // Handshake at the least gap, one below it, and acknowledges around the timeout
    g_nsi = 1;
    g_nso = 1;
    g_off = 0;
    g_resp = 0;
    g_hs = 1'b1;
    for (int i = 0; i < 2; i++) begin
      g_settle = i == 0 ? 0 : range(1, 7);
      write_config(my_addr);
      least = 2 * g_settle + 2 * MS + 9;
      handshake_capture(least, 1'b0, 1);
      put_short(FRAME_CAPTURE, 63, least - 1, 1'b0, '0, 1'b0);
      wc += 4;
      for (int offset = -1; offset <= 1; offset++) handshake_capture(least + 20, 1'b1, offset);
    end

    // Unload with idle cycles between the scan-in and response words. The response field starts
    // a word, so packet 0 always has its response in a later word than its scan-in.
    g_nsi  = range(1, N_CH);
    g_nso  = N_CH;
    g_off  = W - g_nsi;
    g_resp = 2;
    g_hs   = 1'b0;
    write_config(my_addr);
    for (int i = 0; i < 6; i++) begin
      gap_pct = 100;
      do_load(1'b0);
      gap_pct = 0;
      wc += 4;
    end

    // FIRST_FAIL of back-to-back loads, and a fail in the cycle that clears FAIL or FAIL_COUNT
    g_off  = 0;
    g_nsi  = 1;
    g_nso  = N_CH < (W - 1) / 2 ? N_CH : (W - 1) / 2;
    g_resp = 1;
    write_config(my_addr);
    for (int i = 0; i < 3; i++) begin
      put_write(my_addr, 3, 32'h40);
      failing_load(1);
      failing_load(2);
      put_read(my_addr, 7);
      put_read(my_addr, 8);
      if (W == 32) begin
        for (int index = 3; index <= 6; index += 3) begin
          failing_load(1);
          wc++;
          put_write(my_addr, index, index == 3 ? 32'h40 : 32'h0);
          put_read(my_addr, 7);
          put_read(my_addr, 6);
        end
      end
    end

    // Compare of packet k after pulse k + 1
    if (N_CH >= 7) begin
      g_off  = W - 14;
      g_nsi  = 1;
      g_nso  = 7;
      g_resp = 1;
      write_config(my_addr);
      for (int i = 0; i < 3; i++) begin
        put_write(my_addr, 3, 32'h40);
        put_write(my_addr, 6, 32'h0);
        late_care_load(4, i);
        wc += 4;
        put_read(my_addr, 6);
        put_read(my_addr, 7);
      end
    end

    // TEST_MODE or ENABLE cleared during a capture
    for (int i = 0; i < 4; i++) begin
      g_hs = i != 3;
      g_settle = range(2, 7);
      write_config(my_addr);
      least = 2 * g_settle + (g_hs ? 2 * MS + 9 : 1);
      put_short(FRAME_CAPTURE, 63, least + 40, 1'b0, '0, 1'b0);
      h = last_word();
      if (i == 1) for (int x = h + g_settle + MS; x < h + g_settle + MS + 30; x++) st_ack[x] = 1'b1;
      wc = g_hs ? h + g_settle + MS + 4 : h + 1;
      put_write(my_addr, 2, i < 2 ? 32'd2 : 32'd1);
      wc += 40 + MS;
      enter_test_mode();
    end

    gap_pct = keep;
  endtask

  task automatic build_program();
    int ops;
    wc = 6;
    gap_pct = 0;

    // First access in the first cycle after reset, before any address
    put_read(5, 0);
    put_short(FRAME_ENUM, 0, 0, 1'b1, 32'(range(62, 63)), 1'b0);
    put_read(63, 1);
    my_addr = range(0, 61);
    put_short(FRAME_ENUM, 17, 0, 1'b1, {26'(rnd()), 6'(my_addr)}, 1'b0);
    put_read(my_addr, 0);
    put_read(my_addr, 1);
    put_read((my_addr + 1) % 62, 1);
    configure();
    do_load(1'b0);
    enter_test_mode();
    put_read(my_addr, 3);
    put_write(my_addr, 3, 32'hFF);
    directed_cases();
    configure();
    gap_pct = 20;

    ops = 500;
    for (int i = 0; i < ops && wc < MAXC - 600; i++) begin
      int pick = range(0, 99);
      if (i == ops / 2) begin
        // Reset in mid-traffic, with a frame in the first cycle after it ends
        do_load(1'b0);
        reset_at = wc - range(2, 6);
        for (int x = reset_at; x < reset_at + 3; x++) st_rst_n[x] = 1'b0;
        for (int x = reset_at; x < reset_at + 5; x++) st_vld[x] = 1'b0;
        wc = reset_at + 5;
        put_read(my_addr, 1);
        put_short(FRAME_ENUM, 0, 0, 1'b1, 32'(my_addr), 1'b0);
        configure();
        enter_test_mode();
      end else if (pick < 45) begin
        if (chance(25)) configure();
        do_load(chance(12));
      end else if (pick < 60) begin
        put_read(chance(80) ? my_addr : chance(50) ? 63 : (my_addr + 1) % 62, range(0, 9));
      end else if (pick < 72) begin
        do_capture();
      end else if (pick < 77) begin
        put_write(my_addr, 3, 32'(rnd()));
      end else if (pick < 80) begin
        put_write(chance(50) ? 63 : my_addr, 6, rnd());
      end else if (pick < 84) begin
        bit bits[$];
        int t = chance(50) ? range(7, 15) : range(1, 6);
        push_value(bits, with_parity(header(t, 63, range(0, 255)), t == FRAME_LOAD, chance(70)),
                   t == FRAME_LOAD ? 64 : 32);
        put_bits(bits, -1);
      end else if (pick < 86) begin
        int count = chance(50) ? range(60, 63) : range(0, 61);
        put_word(1'b0, W'(rnd()));
        put_short(FRAME_ENUM, 63, 0, 1'b1, 32'(count), 1'b0);
        put_read(count, 1);
        if (chance(50)) put_short(FRAME_ENUM, 0, 0, 1'b1, 32'(my_addr), 1'b0);
        else if (count <= 61) my_addr = count;
      end else if (pick < 89) begin
        put_write(my_addr, 2, 32'd2);
        put_read(my_addr, 2);
        wc += range(0, 10);
        enter_test_mode();
      end else if (pick < 92) begin
        put_short(FRAME_RESET, 63, 20, 1'b0, '0, 1'b0);
      end else if (pick < 95) begin
        put_write(my_addr, 2, 32'(range(0, 3)));
        wc += 8;
        put_write(my_addr, 2, 32'd3);
        wc += 4 + MS + g_settle;
      end else begin
        configure();
      end
      if (chance(30)) wc += range(0, 6);
    end

    // Read every register at the end
    for (int i = 0; i < 10; i++) put_read(my_addr, i);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------------------------
  logic rst_n = 1'b0;
  logic bus_vld;
  logic bus_sof;
  logic [W-1:0] bus_data;
  logic out_vld;
  logic out_sof;
  logic [W-1:0] out_data;
  logic [N_CH-1:0] si;
  logic [N_CH-1:0] so;
  logic se;
  logic clk_en;
  logic clk_sel_func;
  logic cap_req;
  logic cap_ack;
  logic test_mode;

  psn_scan_node #(
      .W         (W),
      .N_CH      (N_CH),
      .MUX_SETTLE(MUX_SETTLE)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_bus_vld     (bus_vld),
      .i_bus_sof     (bus_sof),
      .i_bus_data    (bus_data),
      .o_bus_vld     (out_vld),
      .o_bus_sof     (out_sof),
      .o_bus_data    (out_data),
      .o_si          (si),
      .i_so          (so),
      .o_se          (se),
      .o_clk_en      (clk_en),
      .o_clk_sel_func(clk_sel_func),
      .o_cap_req     (cap_req),
      .i_cap_ack     (cap_ack),
      .o_test_mode   (test_mode)
  );

  // ---------------------------------------------------------------------------------------------
  // Run and check
  // ---------------------------------------------------------------------------------------------
  int cyc;
  int last_cycle;

  task automatic check(input string name, input longint seen, input longint expected);
    checks++;
    if (seen !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("W=%0d N_CH=%0d seed %0d cycle %0d %s: expected %0h, seen %0h", W, N_CH, SEED,
                 cyc, name, expected, seen);
      end
    end
  endtask

  initial begin
    int e_se, e_en, e_sel, e_req, e_tm;
    longint e_si;
    rng = 64'h9E37_79B9_7F4A_7C15 ^ (64'(SEED) << 20) ^ (64'(W) << 8) ^ 64'(N_CH);
    done = 1'b0;
    errors = 0;
    checks = 0;
    reset_at = -1;
    for (int c = 0; c < MAXC; c++) begin
      st_rst_n[c] = c >= 4;
      st_so[c] = N_CH'(rnd());
      set_se[c] = NONE;
      set_en[c] = NONE;
      set_sel[c] = NONE;
      set_req[c] = NONE;
      set_tm[c] = NONE;
      set_si[c] = NONE;
    end
    build_program();
    last_cycle = wc + 80;

    // Predict every cycle
    predict_reset(0, 4);
    for (int c = 6; c < last_cycle; c++) begin
      if (reset_at >= 0 && c == reset_at) begin
        predict_reset(reset_at, reset_at + 3);
        c = reset_at + 4;
        continue;
      end
      predict(c);
    end

    // Drive and compare
    e_se  = 0;
    e_en  = 1;
    e_sel = 1;
    e_req = 0;
    e_tm  = 0;
    e_si  = 0;
    for (cyc = 0; cyc < last_cycle; cyc++) begin
      @(posedge clk);
      #1;
      rst_n = st_rst_n[cyc];
      bus_vld = st_vld[cyc];
      bus_sof = st_vld[cyc] && st_sof[cyc];
      bus_data = st_vld[cyc] ? st_data[cyc] : '0;
      cap_ack = st_ack[cyc];
      so = st_so[cyc];
      if (set_se[cyc] != NONE) e_se = set_se[cyc];
      if (set_en[cyc] != NONE) e_en = set_en[cyc];
      if (set_sel[cyc] != NONE) e_sel = set_sel[cyc];
      if (set_req[cyc] != NONE) e_req = set_req[cyc];
      if (set_tm[cyc] != NONE) e_tm = set_tm[cyc];
      if (set_si[cyc] != NONE) e_si = set_si[cyc];
      if (cyc >= 1) begin
        check("o_bus_vld", out_vld, ex_vld[cyc]);
        check("o_bus_sof", out_sof, ex_sof[cyc]);
        check("o_bus_data", out_data, ex_vld[cyc] ? ex_data[cyc] : '0);
        check("o_se", se, e_se);
        check("o_clk_en", clk_en, e_en);
        check("o_clk_sel_func", clk_sel_func, e_sel);
        check("o_cap_req", cap_req, e_req);
        check("o_test_mode", test_mode, e_tm);
        check("o_si", si, e_si);
      end
    end
    $display(
        "W=%0d N_CH=%0d: %0d cycles, %0d checks, %0d errors; pulses %0d, fails %0d, unload words %0d, single %0d, handshake %0d, timeouts %0d, captures reset %0d, truncations %0d, answers %0d, busy %0d, cfg %0d, overruns %0d, header errors %0d",
        W, N_CH, last_cycle, checks, errors, n_pulses, n_fails, n_unload_words, n_single,
        n_handshake, n_timeouts, n_resets_cap, n_truncs, n_answers, n_busy, n_cfg, n_overruns,
        n_hdr_err);

    // A run that predicts none of these events checks too little
    if (n_pulses == 0 || n_fails == 0 || n_unload_words == 0 || n_single == 0 ||
        n_handshake == 0 || n_timeouts == 0 || n_resets_cap == 0 || n_truncs == 0 ||
        n_answers == 0 || n_busy == 0 || n_cfg == 0 || n_hdr_err == 0) begin
      $display("W=%0d N_CH=%0d: an event class was never predicted", W, N_CH);
      errors++;
    end
    $display(
        "W=%0d N_CH=%0d MUX_SETTLE=%0d: least handshake %0d, one below %0d, acknowledge before, at and after T %0d %0d %0d, held unload bits %0d, older first fails %0d, first fails while FAIL clears %0d, FAIL_COUNT writes with a fail %0d, test mode cleared in handshake %0d, ENABLE cleared in capture %0d",
        W, N_CH, MS, n_hs_least, n_hs_short, n_ack_before, n_ack_at, n_ack_after, n_unload_held,
        n_ff_older, n_ff_cleared, n_count_write, n_tm_clear_hs, n_en_clear);
    if (n_hs_least == 0 || n_hs_short == 0 || n_ack_before == 0 || n_ack_at == 0 ||
        n_ack_after == 0 || n_unload_held == 0 || n_tm_clear_hs == 0 || n_en_clear == 0 ||
        (W == 32 && (n_ff_older == 0 || n_ff_cleared == 0 || n_count_write == 0))) begin
      $display("W=%0d N_CH=%0d: a directed case was never predicted", W, N_CH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
