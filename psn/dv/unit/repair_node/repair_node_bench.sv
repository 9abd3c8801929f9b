// Repair node at one bus width, with a repair chain model and a cycle-based reference
module repair_node_bench
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned SEED = 1,
    parameter int unsigned ROUNDS = 800
) (
    input  logic clk,
    output bit   done,
    output int   errors,
    output int   checks
);

  localparam int unsigned MAX_CHAIN = 256;
  localparam int unsigned SHORT_WORDS = HDR_BITS / W;
  localparam int unsigned LOAD_WORDS = LOAD_HDR_BITS / W;
  localparam int unsigned SLOT_WORDS = WORD_BITS / W;
  localparam logic [ADDR_W-1:0] NODE_ADDR = 6'd5;
  localparam logic [ADDR_W-1:0] OTHER_ADDR = 6'd9;
  localparam longint NEVER = -64'sd1_000_000;

  typedef logic [W-1:0] data_t;

  typedef struct {
    bit    vld;
    bit    sof;
    data_t data;
    bit    rst;
  } beat_t;

  typedef struct {
    bit    vld;
    bit    sof;
    data_t data;
  } word_t;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR W=%0d cycle %0d: %s", W, cycle, what);
    end
  endtask

  // Device
  logic  rst_n;
  logic  bus_vld;
  logic  bus_sof;
  data_t bus_data;
  logic  out_vld;
  logic  out_sof;
  data_t out_data;
  logic  rep_shift;
  logic  rep_si;
  logic  rep_so;
  logic  rep_update;
  logic  rep_capture;
  logic  test_mode;

  psn_repair_node #(
      .W(W)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_bus_vld    (bus_vld),
      .i_bus_sof    (bus_sof),
      .i_bus_data   (bus_data),
      .o_bus_vld    (out_vld),
      .o_bus_sof    (out_sof),
      .o_bus_data   (out_data),
      .o_rep_shift  (rep_shift),
      .o_rep_si     (rep_si),
      .i_rep_so     (rep_so),
      .o_rep_update (rep_update),
      .o_rep_capture(rep_capture),
      .o_test_mode  (test_mode)
  );

  // Repair chain of chain_len cells, cell 0 at the scan-in, and its repair latches
  int unsigned chain_len = 72;
  logic [MAX_CHAIN-1:0] chain_r;
  logic [MAX_CHAIN-1:0] latch_r;
  logic [MAX_CHAIN-1:0] capture_value;

  always_ff @(posedge clk) begin
    if (rep_capture) chain_r <= capture_value;
    else if (rep_shift) chain_r <= {chain_r[MAX_CHAIN-2:0], rep_si};
    if (rep_update) latch_r <= chain_r;
  end

  assign rep_so = chain_r[chain_len-1];

  // Driver: one beat a cycle, idle when the queue is empty
  longint cycle = 0;
  beat_t beats[$];

  initial begin
    rst_n = 1'b0;
    bus_vld = 1'b0;
    bus_sof = 1'b0;
    bus_data = '0;
  end

  always @(posedge clk) begin
    beat_t beat;
    cycle <= cycle + 1;
    #1;
    beat = '{vld: 1'b0, sof: 1'b0, data: '0, rst: 1'b0};
    if (beats.size() != 0) beat = beats.pop_front();
    rst_n = !beat.rst;
    bus_vld = beat.vld;
    bus_sof = beat.vld && beat.sof;
    bus_data = beat.vld ? beat.data : '0;
  end

  // Reference state, written from the specification. Cycle n is the cycle the reference steps;
  // the values below hold in cycle n until the step, and in n + 1 after it.
  bit r_tm;
  bit r_en;
  logic [NSTAT_W-1:0] r_status;
  logic [ADDR_W-1:0] r_addr;
  bit r_addr_vld;
  bit rst_hist[3];

  // Frame parser
  bit f_open;
  int unsigned f_seen;
  int unsigned f_hdr_words;
  int unsigned f_words;
  logic [63:0] f_hdr;
  logic [WORD_BITS-1:0] f_acc;
  bit f_read_hit;
  logic [WORD_BITS-1:0] f_read_value;

  // Load in progress
  bit l_on;
  bit l_recirc;
  bit l_update;
  bit l_overrun;
  longint l_h;
  longint l_kp;
  longint l_words;
  longint l_rc_end;
  longint last_word_at;

  // Schedules by cycle
  bit sh_val[longint];
  bit rc[longint];
  bit upd_load[longint];
  bit upd_rcmd[longint];
  bit cap[longint];
  longint rc_update_at;
  bit so_hist[longint];

  // Expected bus output and core outputs of the next cycle
  word_t exp_out;
  bit exp_in_reset;

  // Event counts
  int unsigned n_shifts;
  int unsigned n_recirc_bits;
  int unsigned n_updates;
  int unsigned n_captures;
  int unsigned n_overruns;
  int unsigned n_truncs;
  int unsigned n_resets;
  int unsigned n_refused;
  int unsigned n_late;
  int unsigned n_masked;
  int unsigned n_recirc_cuts;
  int unsigned dut_shifts;
  int unsigned dut_updates;

  function automatic void ref_reset();
    r_tm = 1'b0;
    r_en = 1'b0;
    r_status = '0;
    r_addr = '0;
    r_addr_vld = 1'b0;
    f_open = 1'b0;
    l_on = 1'b0;
    last_word_at = NEVER;
    sh_val.delete();
    rc.delete();
    upd_load.delete();
    upd_rcmd.delete();
    cap.delete();
    rc_update_at = NEVER;
  endfunction

  function automatic void drop_recirc_from(input longint first);
    longint k;
    while (rc.last(k) && k >= first) rc.delete(k);
    if (rc_update_at >= first) rc_update_at = NEVER;
  endfunction

  function automatic void drop_from(input longint first);
    longint k;
    while (sh_val.last(k) && k >= first) sh_val.delete(k);
    while (rc.last(k) && k >= first) rc.delete(k);
    while (upd_load.last(k) && k >= first) upd_load.delete(k);
    if (rc_update_at >= first) rc_update_at = NEVER;
  endfunction

  function automatic bit busy_from(input longint first);
    longint k;
    if (sh_val.last(k) && k >= first) return 1'b1;
    if (rc.last(k) && k >= first) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [WORD_BITS-1:0] reg_value(input logic [REG_IDX_W-1:0] index);
    case (index)
      NREG_ID: return {NODE_ID_MAGIC, 8'd0, NODE_TYPE_REPAIR};
      NREG_ADDR: return WORD_BITS'({r_addr_vld, 2'b00, r_addr});
      NREG_CTRL: return WORD_BITS'({r_en, r_tm});
      NREG_STATUS: return WORD_BITS'(r_status);
      default: return '0;
    endcase
  endfunction

  function automatic bit addressed();
    logic [ADDR_W-1:0] a = f_hdr[HDR_ADDR_LSB+:HDR_ADDR_W];
    return r_addr_vld && a == r_addr && a != ADDR_BROADCAST;
  endfunction

  function automatic bit header_good(input logic [63:0] header);
    logic [3:0] kind = header[3:0];
    if (!(kind inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD, FRAME_CAPTURE, FRAME_RESET}))
      return 1'b0;
    if (kind == FRAME_LOAD)
      return !(^header) && header[HDR_K_LSB+:HDR_K_W] != 0 && header[HDR_P_LSB+:HDR_P_W] != 0;
    return !(^header[31:0]);
  endfunction

  // Header decode in cycle n
  function automatic void decode(input longint n, inout logic [NSTAT_W-1:0] set);
    logic [3:0] kind = f_hdr[3:0];
    longint k = f_hdr[HDR_K_LSB+:HDR_K_W];
    longint p = f_hdr[HDR_P_LSB+:HDR_P_W];
    if (!header_good(f_hdr)) begin
      set[NSTAT_HDR_ERR] = 1'b1;
      f_words = f_hdr_words;
      return;
    end
    case (kind)
      FRAME_ENUM, FRAME_WRITE, FRAME_READ: f_words = f_hdr_words + SLOT_WORDS;
      FRAME_LOAD: f_words = f_hdr_words + int'((k * p + W - 1) / W);
      default: f_words = f_hdr_words;
    endcase
    if (kind == FRAME_LOAD && addressed() && r_tm && r_en) begin
      if (f_hdr[HDR_RECIRC_BIT] && busy_from(n + 1)) begin
        set[NSTAT_SHIFT_OVERRUN] = 1'b1;
        n_refused++;
      end else begin
        l_on = 1'b1;
        l_recirc = f_hdr[HDR_RECIRC_BIT];
        l_update = f_hdr[HDR_UPDATE_BIT];
        l_overrun = 1'b0;
        l_h = n;
        l_kp = k * p;
        l_words = (k * p + W - 1) / W;
        l_rc_end = n + k * p;
        if (l_recirc) begin
          for (longint c = n + 1; c <= n + k * p; c++) rc[c] = 1'b1;
          rc_update_at = l_update ? n + k * p + 1 : NEVER;
        end
      end
    end
    if (kind == FRAME_RESET) begin
      drop_from(n + 1);
      n_resets++;
    end
  endfunction

  // LOAD payload word m in cycle n
  function automatic data_t load_word(input longint n, input longint m, input data_t data,
                                      inout logic [NSTAT_W-1:0] set);
    longint bits = l_kp - m * W;
    longint done_shifts;
    bit early;
    bit late;
    if (bits > W) bits = W;
    if (!l_recirc) begin
      if (n - last_word_at < W || rc.exists(n + 1)) begin
        set[NSTAT_SHIFT_OVERRUN] = 1'b1;
        l_overrun = 1'b1;
        n_overruns++;
      end else begin
        for (longint i = 0; i < bits; i++) sh_val[n+1+i] = data[i];
        if (m == l_words - 1 && l_update && !l_overrun) upd_load[n+bits+1] = 1'b1;
      end
      last_word_at = n;
      return data;
    end
    done_shifts = n - l_h - 1;
    if (done_shifts > l_rc_end - l_h) done_shifts = l_rc_end - l_h;
    early = n < l_h + 1 + (m + 1) * W;
    late  = done_shifts > (m + 2) * W;
    if (early || late) begin
      set[NSTAT_SHIFT_OVERRUN] = 1'b1;
      if (rc_update_at >= n + 1) rc_update_at = NEVER;
      n_overruns++;
      if (late) n_late++;
      return data;
    end
    for (longint i = 0; i < bits; i++) data[i] = so_hist[l_h+1+m*W+i];
    n_recirc_bits += int'(bits);
    return data;
  endfunction

  // One cycle of the reference, for the word on the input in cycle n
  function automatic void step(input longint n, input bit vld, input bit sof, input data_t data);
    logic [NSTAT_W-1:0] set = '0;
    logic [NSTAT_W-1:0] clear = '0;
    bit write = 1'b0;
    logic [REG_IDX_W-1:0] write_index;
    logic [WORD_BITS-1:0] write_data;
    int unsigned index;
    longint m;

    exp_out = '{vld: vld, sof: vld && sof, data: vld ? data : '0};
    exp_in_reset = rst_hist[0] || rst_hist[1] || rst_hist[2];
    if (exp_in_reset) begin
      ref_reset();
      exp_out = '{vld: 1'b0, sof: 1'b0, data: '0};
      return;
    end

    if (vld) begin
      if (sof) begin
        if (f_open) begin
          set[NSTAT_TRUNC] = 1'b1;
          n_truncs++;
          if (l_on && l_recirc) begin
            drop_recirc_from(n + 1);
            l_rc_end = n;
          end
          l_on = 1'b0;
        end
        f_open = 1'b1;
        f_seen = 0;
        f_hdr = '0;
        f_hdr_words = SHORT_WORDS;
        f_words = 0;
      end
      if (f_open) begin
        index = f_seen;
        f_seen++;
        if (index < f_hdr_words) begin
          f_hdr |= 64'(data) << (index * W);
          if (index == 0 && data[3:0] == FRAME_LOAD) f_hdr_words = LOAD_WORDS;
          if (index == f_hdr_words - 1) decode(n, set);
        end else begin
          m = index - f_hdr_words;
          case (f_hdr[3:0])
            FRAME_ENUM: begin
              if (m == 0) begin
                if (data[5:0] <= ENUM_LAST_ADDR) begin
                  r_addr = data[5:0];
                  r_addr_vld = 1'b1;
                  exp_out.data[5:0] = data[5:0] + 1;
                end else begin
                  r_addr_vld = 1'b0;
                  exp_out.data[5:0] = ENUM_OVERFLOW;
                end
              end
            end
            FRAME_WRITE: begin
              f_acc[m*W+:W] = data;
              if (m == SLOT_WORDS - 1 && (addressed() ||
                                          f_hdr[HDR_ADDR_LSB+:HDR_ADDR_W] == ADDR_BROADCAST)) begin
                write = 1'b1;
                write_index = f_hdr[HDR_REG_LSB+:HDR_REG_W];
                write_data = f_acc;
              end
            end
            FRAME_READ: begin
              if (m == 0) begin
                f_read_hit   = addressed();
                f_read_value = reg_value(f_hdr[HDR_REG_LSB+:HDR_REG_W]);
              end
              if (f_read_hit) exp_out.data = f_read_value[m*W+:W];
            end
            FRAME_LOAD: if (l_on) exp_out.data = load_word(n, m, data, set);
            default: ;
          endcase
          if (f_hdr[3:0] == FRAME_LOAD && l_on && m == l_words - 1) l_on = 1'b0;
        end
        if (f_words != 0 && f_seen >= f_words) f_open = 1'b0;
      end
    end

    if (write) begin
      case (write_index)
        NREG_CTRL: begin
          r_tm = write_data[CTRL_TEST_MODE_BIT];
          r_en = write_data[CTRL_ENABLE_BIT];
        end
        NREG_STATUS: clear = write_data[NSTAT_W-1:0];
        NREG_RCMD: begin
          if (write_data[RCMD_CAPTURE_BIT]) cap[n+1] = 1'b1;
          if (write_data[RCMD_UPDATE_BIT]) upd_rcmd[n+1] = 1'b1;
        end
        default: ;
      endcase
    end
    r_status = (r_status & ~clear) | set;
  endfunction

  // Every cycle: check the outputs of cycle c against the reference, then step it
  bit out_idle_next = 1'b1;

  always @(negedge clk) begin
    longint c;
    bit shift;
    bit si;
    bit update;
    bit capture;

    c = cycle;
    if (rep_shift === 1'b1) dut_shifts++;
    if (rep_update === 1'b1) dut_updates++;
    rst_hist[2] = rst_hist[1];
    rst_hist[1] = rst_hist[0];
    rst_hist[0] = !rst_n;
    so_hist[c]  = rep_so;
    if (so_hist.exists(c - 4 * MAX_CHAIN)) so_hist.delete(c - 4 * MAX_CHAIN);

    // Core outputs
    if (out_idle_next) begin
      check(!rep_shift && !rep_si && !rep_update && !rep_capture && !test_mode,
            "core outputs not functional after reset");
    end else begin
      check(!(sh_val.exists(c) && rc.exists(c)), "reference schedules two shifts");
      shift = r_tm && (sh_val.exists(c) || rc.exists(c));
      si = r_tm && (rc.exists(c) ? rep_so : (sh_val.exists(c) ? sh_val[c] : 1'b0));
      update = r_tm && (upd_load.exists(c) || upd_rcmd.exists(c) || rc_update_at == c);
      capture = r_tm && cap.exists(c);
      check(test_mode === r_tm, $sformatf("o_test_mode %b, expected %b", test_mode, r_tm));
      check(rep_shift === shift, $sformatf("o_rep_shift %b, expected %b", rep_shift, shift));
      check(rep_si === si, $sformatf("o_rep_si %b, expected %b", rep_si, si));
      check(rep_update === update, $sformatf("o_rep_update %b, expected %b", rep_update, update));
      check(rep_capture === capture, $sformatf("o_rep_capture %b, expected %b", rep_capture, capture
            ));
      if (shift) n_shifts++;
      if (update) n_updates++;
      if (capture) n_captures++;
      if (!r_tm && (sh_val.exists(c) || rc.exists(c))) n_masked++;
    end
    sh_val.delete(c);
    rc.delete(c);
    upd_load.delete(c);
    upd_rcmd.delete(c);
    cap.delete(c);

    // Bus output
    check(out_vld === exp_out.vld && out_sof === exp_out.sof && out_data === exp_out.data,
          $sformatf(
          "bus out %b %b %h, expected %b %b %h",
          out_vld,
          out_sof,
          out_data,
          exp_out.vld,
          exp_out.sof,
          exp_out.data
          ));

    step(c, bus_vld, bus_sof, bus_data);
    out_idle_next = exp_in_reset;
  end

  // Frame builders
  function automatic logic [63:0] short_header(
      input frame_type_e kind, input logic [ADDR_W-1:0] addr, input logic [HDR_GAP_W-1:0] field);
    logic [63:0] h = '0;
    h[HDR_TYPE_LSB+:HDR_TYPE_W] = kind;
    h[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    h[HDR_GAP_LSB+:HDR_GAP_W] = field;
    h[HDR_PARITY_BIT] = ^h[31:0];
    return h;
  endfunction

  function automatic logic [63:0] load_header(input logic [ADDR_W-1:0] addr, input bit update,
                                              input bit recirc, input int unsigned k,
                                              input int unsigned p);
    logic [63:0] h = '0;
    h[HDR_TYPE_LSB+:HDR_TYPE_W] = FRAME_LOAD;
    h[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    h[HDR_UPDATE_BIT] = update;
    h[HDR_RECIRC_BIT] = recirc;
    h[HDR_K_LSB+:HDR_K_W] = HDR_K_W'(k);
    h[HDR_P_LSB+:HDR_P_W] = HDR_P_W'(p);
    h[LOAD_HDR_PARITY_BIT] = ^h;
    return h;
  endfunction

  task automatic idle(input int unsigned count);
    repeat (count) beats.push_back('{vld: 1'b0, sof: 1'b0, data: '0, rst: 1'b0});
  endtask

  task automatic put(input bit sof, input data_t data);
    beats.push_back('{vld: 1'b1, sof: sof, data: data, rst: 1'b0});
  endtask

  task automatic put_header(input logic [63:0] header, input int unsigned words);
    for (int unsigned i = 0; i < words; i++) put(i == 0, header[i*W+:W]);
  endtask

  task automatic short_frame(input frame_type_e kind, input logic [ADDR_W-1:0] addr,
                             input logic [HDR_GAP_W-1:0] field, input logic [WORD_BITS-1:0] slot);
    put_header(short_header(kind, addr, field), SHORT_WORDS);
    if (kind inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ}) begin
      for (int unsigned i = 0; i < SLOT_WORDS; i++) put(1'b0, slot[i*W+:W]);
    end
  endtask

  task automatic write_reg(input logic [REG_IDX_W-1:0] index, input logic [WORD_BITS-1:0] value);
    short_frame(FRAME_WRITE, NODE_ADDR, HDR_GAP_W'(index), value);
  endtask

  task automatic read_reg(input logic [REG_IDX_W-1:0] index);
    short_frame(FRAME_READ, NODE_ADDR, HDR_GAP_W'(index), WORD_BITS'($urandom()));
  endtask

  // LOAD with the gap before each payload word given by the pacing: exact (the first word
  // W cycles after the header, then one every W cycles), paced with extra idle cycles, or
  // unpaced. At most cut words are sent, after which the caller cuts the frame.
  typedef enum int {
    PACE_EXACT,
    PACE_SLOW,
    PACE_NONE,
    PACE_MIXED,
    PACE_LATE
  } pace_e;

  task automatic load(input logic [ADDR_W-1:0] addr, input bit update, input bit recirc,
                      input int unsigned k, input int unsigned p, input pace_e pace,
                      input logic [MAX_CHAIN-1:0] payload, input int unsigned cut = 0);
    int unsigned words = (k * p + W - 1) / W;
    int unsigned gap;
    if (cut != 0 && cut < words) words = cut;
    put_header(load_header(addr, update, recirc, k, p), LOAD_WORDS);
    for (int unsigned n = 0; n < words; n++) begin
      data_t word = '0;
      for (int unsigned i = 0; i < W; i++) begin
        if (n * W + i < k * p && n * W + i < MAX_CHAIN) word[i] = payload[n*W+i];
      end
      case (pace)
        PACE_EXACT: gap = (n == 0) ? W : W - 1;
        PACE_SLOW: gap = ((n == 0) ? W : W - 1) + $urandom_range(W / 2);
        PACE_NONE: gap = $urandom_range(1);
        PACE_LATE: gap = ((n == 0) ? W : W - 1) + (($urandom_range(2) == 0) ? W + 1 : 0);
        default: gap = $urandom_range(W + 2);
      endcase
      idle(gap);
      put(1'b0, word);
    end
  endtask

  task automatic node_reset(input int unsigned count);
    repeat (count) beats.push_back('{vld: 1'b0, sof: 1'b0, data: '0, rst: 1'b1});
  endtask

  task automatic drain(input int unsigned extra);
    while (beats.size() != 0) @(posedge clk);
    repeat (extra) @(posedge clk);
  endtask

  // Address and test mode
  task automatic bring_up();
    short_frame(FRAME_ENUM, ADDR_BROADCAST, '0, WORD_BITS'(NODE_ADDR));
    write_reg(NREG_CTRL, 32'd3);
  endtask

  // Chain content as the node shifts it: payload bit j ends in cell L - 1 - j
  function automatic logic [MAX_CHAIN-1:0] image_of(input logic [MAX_CHAIN-1:0] payload,
                                                    input int unsigned length);
    logic [MAX_CHAIN-1:0] image = '0;
    for (int unsigned j = 0; j < length; j++) image[length-1-j] = payload[j];
    return image;
  endfunction

  function automatic logic [MAX_CHAIN-1:0] random_bits();
    logic [MAX_CHAIN-1:0] value;
    for (int unsigned i = 0; i < MAX_CHAIN; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [MAX_CHAIN-1:0] low_bits(input logic [MAX_CHAIN-1:0] value,
                                                    input int unsigned length);
    logic [MAX_CHAIN-1:0] mask = '0;
    for (int unsigned i = 0; i < length; i++) mask[i] = 1'b1;
    return value & mask;
  endfunction

  int unsigned chain_sizes[] = '{72, 40, 4, 1, 33, 200};

  // Readback bits of the directed loads against the chain model: payload bit i is cell L - 1 - i
  logic [MAX_CHAIN-1:0] recirc_expected;
  int unsigned recirc_checked = 0;
  int unsigned returned_words = 0;
  bit returned_recirc = 1'b0;
  bit directed_on = 1'b0;

  always @(negedge clk) begin
    if (out_vld && out_sof) begin
      returned_recirc = out_data[3:0] == FRAME_LOAD && out_data[HDR_RECIRC_BIT] == 1'b1;
      returned_words  = 0;
    end
    if (out_vld && directed_on && returned_recirc && returned_words >= LOAD_WORDS) begin
      for (int unsigned i = 0; i < W; i++) begin
        int unsigned bit_index;
        bit_index = (returned_words - LOAD_WORDS) * W + i;
        if (bit_index < chain_len) begin
          check(out_data[i] === recirc_expected[chain_len-1-bit_index], "readback bit");
          recirc_checked++;
        end
      end
    end
    if (out_vld) returned_words++;
  end

  // Recirculating LOAD with UPDATE, cut by the sof of a READ in cycle h + cut with its paced
  // words sent up to then. The chain shifts through the sof's cycle and gets no update, also
  // when the sof comes in the last shift cycle.
  task automatic recirc_cut(input int unsigned k, input int unsigned p, input int unsigned cut);
    int unsigned words = (k * p + W - 1) / W;
    int unsigned sent = 0;
    int unsigned shifts_before;
    int unsigned updates_before;
    int unsigned truncs_before;
    int unsigned expected;
    bit readback_on;

    // The cut leaves the chain rotated, so the readback check of the directed loads stays off
    drain(2 * W + 4);
    readback_on = directed_on;
    directed_on = 1'b0;
    shifts_before = dut_shifts;
    updates_before = dut_updates;
    truncs_before = n_truncs;
    put_header(load_header(NODE_ADDR, 1'b1, 1'b1, k, p), LOAD_WORDS);
    for (int unsigned d = 1; d < cut; d++) begin
      if (sent < words && d == 1 + (sent + 1) * W) begin
        put(1'b0, data_t'($urandom()));
        sent++;
      end else begin
        idle(1);
      end
    end
    read_reg(NREG_STATUS);
    drain(2 * W + 4);

    expected = (cut < k * p) ? cut : k * p;
    check(n_truncs == truncs_before + 1, $sformatf("recirculating load of %0d not cut", k * p));
    check(dut_shifts - shifts_before == expected, $sformatf(
          "%0d shifts of a recirculating load of %0d cut in cycle h + %0d",
          dut_shifts - shifts_before,
          k * p,
          cut
          ));
    check(dut_updates == updates_before, $sformatf(
          "update after a recirculating load of %0d cut in cycle h + %0d", k * p, cut));
    n_recirc_cuts++;
    directed_on = readback_on;
  endtask

  // Paced loads with UPDATE reach the latches, and a recirculating load returns the chain
  task automatic directed();
    logic [MAX_CHAIN-1:0] payload;
    logic [MAX_CHAIN-1:0] chain_before;

    foreach (chain_sizes[i]) begin
      chain_len = chain_sizes[i];
      payload   = random_bits();
      load(NODE_ADDR, 1'b1, 1'b0, 1, chain_len, (i % 2 == 0) ? PACE_EXACT : PACE_SLOW, payload);
      drain(W + 4);
      check(low_bits(latch_r, chain_len) == low_bits(image_of(payload, chain_len), chain_len),
            $sformatf("latches after a paced load of %0d cells", chain_len));

      // Capture, then read back by recirculation; the chain keeps its content
      capture_value = random_bits();
      write_reg(NREG_RCMD, 32'd1);
      drain(2);
      chain_before = chain_r;
      check(low_bits(chain_before, chain_len) == low_bits(capture_value, chain_len),
            "capture pulse");
      recirc_expected = chain_before;
      load(NODE_ADDR, 1'b0, 1'b1, 1, chain_len, PACE_EXACT, '0);
      drain(W + 4);
      check(low_bits(chain_r, chain_len) == low_bits(chain_before, chain_len),
            "chain changed by a recirculating load");
      check(recirc_checked == chain_len, $sformatf(
            "%0d of %0d readback bits checked", recirc_checked, chain_len));
      recirc_checked = 0;

      // Update from RCMD copies the chain
      write_reg(NREG_RCMD, 32'd2);
      drain(2);
      check(low_bits(latch_r, chain_len) == low_bits(chain_before, chain_len), "RCMD update pulse");

      // Cuts in the last shift cycle, the one before, the first and a random one
      recirc_cut(1, chain_len, chain_len);
      if (chain_len > 1) recirc_cut(1, chain_len, chain_len - 1);
      recirc_cut(1, chain_len, 1);
      recirc_cut(2, chain_len, $urandom_range(1, 2 * chain_len));
    end
  endtask

  // Random frames
  task automatic random_round();
    int unsigned kind = $urandom_range(99);
    int unsigned k = $urandom_range(1, 3);
    int unsigned p = $urandom_range(1, 48);
    bit recirc = $urandom_range(2) == 0;
    bit update = $urandom_range(1);
    pace_e pace = pace_e'($urandom_range(4));
    int unsigned words = (k * p + W - 1) / W;

    if (kind < 35) begin
      load(NODE_ADDR, update, recirc, k, p, pace, random_bits());
    end else if (kind < 42) begin
      // Cut by a RESET, by the sof of another frame or by a node reset
      load(NODE_ADDR, update, recirc, k, p, pace, random_bits(), $urandom_range(1, words));
      idle($urandom_range(W));
      case ($urandom_range(
          4
      ))
        0, 1: short_frame(FRAME_RESET, ADDR_BROADCAST, HDR_GAP_W'(8), '0);
        2, 3: read_reg(NREG_STATUS);
        default: begin
          node_reset($urandom_range(1, 3));
          idle(2);
          bring_up();
        end
      endcase
    end else if (kind < 47) begin
      // RESET while the last word still shifts
      load(NODE_ADDR, 1'b1, recirc, k, p, PACE_EXACT, random_bits());
      idle($urandom_range(W));
      short_frame(FRAME_RESET, ADDR_BROADCAST, HDR_GAP_W'(8), '0);
    end else if (kind < 52) begin
      load((kind % 2 == 0) ? ADDR_BROADCAST : OTHER_ADDR, update, recirc, k, p, pace,
           random_bits());
    end else if (kind < 62) begin
      write_reg(NREG_RCMD, 32'($urandom_range(3)));
    end else if (kind < 70) begin
      write_reg(NREG_CTRL, 32'($urandom_range(3)));
    end else if (kind < 74) begin
      write_reg(NREG_CTRL, 32'd3);
    end else if (kind < 84) begin
      read_reg(REG_IDX_W'($urandom_range(5)));
    end else if (kind < 89) begin
      write_reg(NREG_STATUS, $urandom());
    end else if (kind < 92) begin
      // Bad parity
      put_header(short_header(FRAME_READ, NODE_ADDR, '0) ^ 64'd1 << 20, SHORT_WORDS);
    end else if (kind < 94) begin
      // Words outside any frame
      put(1'b0, data_t'($urandom()));
    end else if (kind < 96) begin
      // Node reset in the middle of traffic, and an ENUM in the first cycle after it
      node_reset($urandom_range(1, 4));
      idle(2);
      bring_up();
    end else begin
      short_frame(FRAME_CAPTURE, ADDR_BROADCAST, HDR_GAP_W'(4), '0);
    end
    idle($urandom_range(2) == 0 ? 0 : $urandom_range(2 * W));
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    checks = 0;
    void'($urandom(SEED));
    ref_reset();
    rst_hist = '{1'b1, 1'b1, 1'b1};
    exp_out = '{vld: 1'b0, sof: 1'b0, data: '0};
    capture_value = random_bits();

    node_reset(8);
    idle(2);
    bring_up();
    read_reg(NREG_ID);
    read_reg(NREG_ADDR);
    drain(4);

    directed_on = 1'b1;
    directed();
    directed_on = 1'b0;
    $display("W=%0d directed loads done, %0d errors", W, errors);

    chain_len = 72;
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      random_round();
      if (round % 16 == 0) begin
        capture_value = random_bits();
        drain(0);
      end
    end
    drain(4 * W);

    $display("W=%0d: %0d shifts, %0d readback bits, %0d updates, %0d captures", W, n_shifts,
             n_recirc_bits, n_updates, n_captures);
    $display("W=%0d: %0d overruns (%0d late), %0d refused, %0d truncations, %0d RESETs", W,
             n_overruns, n_late, n_refused, n_truncs, n_resets);
    $display("W=%0d: %0d shifts masked out of test mode, %0d checks, %0d errors", W, n_masked,
             checks, errors);
    check(n_shifts > 1000 && n_recirc_bits > 100 && n_updates > 10 && n_captures > 10,
          "too few chain events");
    check(n_overruns > 10 && n_late > 0 && n_refused > 0 && n_truncs > 10 && n_resets > 5,
          "too few error events");
    check(n_masked > 0, "no shift masked by test mode");
    check(n_recirc_cuts == 4 * chain_sizes.size() - 1, "directed cuts missing");
    done = 1'b1;
  end

endmodule
