// Unit test of the clock controller against a timeline predictor written from the run timeline
module tb_clkctl
  import pl_lbist_pkg::*;
#(
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
);

  localparam int unsigned LEAD = (SE_PIPE_STAGES > HU_PIPE_STAGES) ? SE_PIPE_STAGES
      : HU_PIPE_STAGES;
  localparam int MAX_CYCLES = 4096;
  localparam int MAX_PATTERNS = 8;
  localparam int MAX_CMDS = 4 * MAX_PATTERNS + 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Stimulus
  logic test_mode;
  run_cfg_t active_run;
  pat_cfg_t active_pat;
  logic start_checking;
  logic run_start;
  logic run_abort;
  logic cmd_valid;
  clk_cmd_t cmd;

  // Design outputs
  logic abort_done;
  logic cmd_ready;
  logic tm_active;
  logic tm_ready;
  logic strobe;
  logic strobe_last;
  logic [CHAIN_LEN_W-1:0] strobe_index;
  load_tag_t strobe_tag;
  logic cap_start;
  logic window_last;
  logic [NUM_DOMAINS-1:0] clk_gate_en;
  logic [NUM_DOMAINS-1:0] scan_en;
  logic [NUM_DOMAINS-1:0] hold_update;

  pl_lbist_clkctl #(
      .HOLD_LATCH_EN (1'b1),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_test_mode     (test_mode),
      .i_active_run    (active_run),
      .i_active_pat    (active_pat),
      .i_start_checking(start_checking),
      .i_run_start     (run_start),
      .i_run_abort     (run_abort),
      .o_abort_done    (abort_done),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_cmd_ready     (cmd_ready),
      .o_tm_active     (tm_active),
      .o_tm_ready      (tm_ready),
      .o_strobe        (strobe),
      .o_strobe_last   (strobe_last),
      .o_strobe_index  (strobe_index),
      .o_strobe_tag    (strobe_tag),
      .o_cap_start     (cap_start),
      .o_window_last   (window_last),
      .o_clk_gate_en   (clk_gate_en),
      .o_scan_en       (scan_en),
      .o_hold_update   (hold_update)
  );

  // Distribution pipelines of the partition
  logic [NUM_DOMAINS-1:0] se_pipe [SE_PIPE_STAGES];
  logic [NUM_DOMAINS-1:0] hu_pipe [HU_PIPE_STAGES];
  logic [NUM_DOMAINS-1:0] se_cell;
  logic [NUM_DOMAINS-1:0] hu_cell;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < SE_PIPE_STAGES; i++) se_pipe[i] <= '0;
      for (int i = 0; i < HU_PIPE_STAGES; i++) hu_pipe[i] <= '1;
    end else begin
      se_pipe[0] <= scan_en;
      hu_pipe[0] <= hold_update;
      for (int i = 1; i < SE_PIPE_STAGES; i++) se_pipe[i] <= se_pipe[i-1];
      for (int i = 1; i < HU_PIPE_STAGES; i++) hu_pipe[i] <= hu_pipe[i-1];
    end
  end
  assign se_cell = se_pipe[SE_PIPE_STAGES-1];
  assign hu_cell = hu_pipe[HU_PIPE_STAGES-1];

  // Run description
  typedef struct {
    launch_mode_e mode;
    int divider;
    bit [NUM_DOMAINS-1:0] domain_en;
    int spacing[NUM_DOMAINS];
    int se_settle;
    int hu_settle;
    bit stagger;
    int offset[NUM_DOMAINS];
    int window;
  } pattern_t;

  int chain_len;
  int num_patterns;
  bit topup;
  pattern_t pats[MAX_PATTERNS+1];
  int abort_cycle;

  // Commands of the run, as the sequencer issues them
  clk_cmd_t cmds[MAX_CMDS];
  int num_cmds;

  // Expected values per run cycle
  bit [NUM_DOMAINS-1:0] exp_gate[MAX_CYCLES];
  bit [NUM_DOMAINS-1:0] exp_se[MAX_CYCLES];
  bit [NUM_DOMAINS-1:0] exp_hu[MAX_CYCLES];
  bit exp_strobe[MAX_CYCLES];
  bit exp_last[MAX_CYCLES];
  int exp_index[MAX_CYCLES];
  load_tag_t exp_tag[MAX_CYCLES];
  bit exp_cap_start[MAX_CYCLES];
  bit exp_window_last[MAX_CYCLES];
  int exp_done_cycle;
  bit exp_abort;
  int settle_at[MAX_CYCLES][2];
  int cap_k[MAX_PATTERNS];
  int cap_b[MAX_PATTERNS];
  int cap_w[MAX_PATTERNS];
  int cap_c[MAX_PATTERNS];
  int run_last_cycle;

  int errors = 0;
  int runs_by_mode[3] = '{0, 0, 0};
  int aborts_committed = 0;
  int aborts_free = 0;

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Capture placement: descending spacing, ties to the lower index, earliest offset whose two
  // edges keep max(P_d, P_e) from both edges of every domain already placed
  function automatic void place(inout pattern_t p);
    int order [NUM_DOMAINS];
    int count;
    bit placed[NUM_DOMAINS];
    count = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      p.offset[d] = 0;
      placed[d]   = 1'b0;
    end
    for (int sp = 4; sp >= 1; sp--) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (p.domain_en[d] && p.spacing[d] == sp) begin
          order[count] = d;
          count++;
        end
      end
    end
    if (p.stagger) begin
      for (int i = 0; i < count; i++) begin
        int d;
        d = order[i];
        for (int x = 0; x < 64; x++) begin
          bit ok;
          ok = 1'b1;
          for (int e = 0; e < NUM_DOMAINS; e++) begin
            if (placed[e]) begin
              int m;
              m = max2(p.spacing[d], p.spacing[e]);
              if (abs_diff(x, p.offset[e]) < m) ok = 1'b0;
              if (abs_diff(x, p.offset[e] + p.spacing[e]) < m) ok = 1'b0;
              if (abs_diff(x + p.spacing[d], p.offset[e]) < m) ok = 1'b0;
              if (abs_diff(x + p.spacing[d], p.offset[e] + p.spacing[e]) < m) ok = 1'b0;
            end
          end
          if (ok) begin
            p.offset[d] = x;
            placed[d]   = 1'b1;
            break;
          end
        end
      end
    end
    p.window = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (p.domain_en[d]) p.window = max2(p.window, p.offset[d] + p.spacing[d] + 1);
    end
  endfunction

  function automatic int overhead(pattern_t p);
    int se;
    int hu;
    int dv;
    se = p.se_settle;
    hu = p.hu_settle;
    dv = p.divider;
    unique case (p.mode)
      MODE_LOC: return max2(0, 1 + se - dv) + p.window + se;
      MODE_LOS: return max2(0, p.window + se - dv);
      default:  return max2(0, 2 + hu - dv) + max2(0, 1 + se - dv) + p.window + max2(se, hu);
    endcase
  endfunction

  // A configuration the checks accept, restricted to offsets that fit the command fields
  function automatic bit accepted(pattern_t p);
    if (p.domain_en == '0) return 1'b0;
    if (overhead(p) > MAX_OVERHEAD) return 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (p.domain_en[d] && p.mode == MODE_LOS && p.se_settle >= p.spacing[d]) return 1'b0;
      if (p.domain_en[d] && p.mode == MODE_ES && p.hu_settle >= p.spacing[d]) return 1'b0;
      if (p.offset[d] >= (1 << OFFSET_W)) return 1'b0;
    end
    return p.window < (1 << WINDOW_W);
  endfunction

  function automatic pattern_t random_pattern(launch_mode_e mode, bit allow_stagger);
    pattern_t p;
    do begin
      p.mode = mode;
      p.divider = $urandom_range(1, MAX_DIVIDER);
      p.domain_en = NUM_DOMAINS'($urandom_range(1, (1 << NUM_DOMAINS) - 1));
      for (int d = 0; d < NUM_DOMAINS; d++) p.spacing[d] = $urandom_range(1, 4);
      p.se_settle = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, 7);
      p.hu_settle = ($urandom_range(0, 2) == 0) ? 0 : $urandom_range(0, 7);
      p.stagger   = allow_stagger && $urandom_range(0, 1);
      place(p);
    end while (!accepted(
        p
    ));
    return p;
  endfunction

  function automatic pat_cfg_t to_cfg(pattern_t p);
    pat_cfg_t c;
    c = '0;
    c.mode = p.mode;
    c.divider = DIV_W'(p.divider);
    c.domain_en = p.domain_en;
    for (int d = 0; d < NUM_DOMAINS; d++) c.spacing_m1[d] = SPACING_W'(p.spacing[d] - 1);
    c.se_settle  = SETTLE_W'(p.se_settle);
    c.hu_settle  = SETTLE_W'(p.hu_settle);
    c.stagger_en = p.stagger;
    return c;
  endfunction

  function automatic clk_cmd_t make_cmd(cmd_kind_e kind, int strobes, pattern_t p, load_kind_e load,
                                        int serial);
    clk_cmd_t c;
    c = '0;
    c.kind = kind;
    c.strobes = CHAIN_LEN_W'(strobes);
    c.divider = DIV_W'(p.divider);
    c.mode = p.mode;
    c.domain_en = p.domain_en;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      c.spacing_m1[d] = SPACING_W'(p.spacing[d] - 1);
      c.launch_offset[d] = OFFSET_W'(p.offset[d]);
    end
    c.window = WINDOW_W'(p.window);
    c.se_settle = SETTLE_W'(p.se_settle);
    c.hu_settle = SETTLE_W'(p.hu_settle);
    c.tag.kind = load;
    c.tag.interval = CKPT_IDX_W'(serial);
    c.tag.compact = serial[0];
    c.tag.seed_beats = serial[1];
    return c;
  endfunction

  // Command list of the run
  function automatic void build_commands();
    num_cmds = 0;
    for (int n = 0; n < num_patterns; n++) begin
      pattern_t p;
      p = pats[n];
      unique case (p.mode)
        MODE_LOC: begin
          cmds[num_cmds++] = make_cmd(CMD_SHIFT, chain_len, p, LOAD_PATTERN, n);
          cmds[num_cmds++] = make_cmd(CMD_CAPTURE, 0, p, LOAD_PATTERN, n);
        end
        MODE_LOS: begin
          cmds[num_cmds++] = make_cmd(CMD_SHIFT, chain_len - 1, p, LOAD_PATTERN, n);
          cmds[num_cmds++] = make_cmd(CMD_CAPTURE, 1, p, LOAD_PATTERN, n);
        end
        default: begin
          cmds[num_cmds++] = make_cmd(CMD_SHIFT, chain_len, p, LOAD_V1, n);
          cmds[num_cmds++] = make_cmd(CMD_UPDATE, 0, p, LOAD_V1, n);
          cmds[num_cmds++] = make_cmd(CMD_SHIFT, chain_len, p, LOAD_V2, n);
          cmds[num_cmds++] = make_cmd(CMD_CAPTURE, 0, p, LOAD_V2, n);
        end
      endcase
    end
    cmds[num_cmds++] = make_cmd(CMD_SHIFT, chain_len, pats[num_patterns], LOAD_FINAL, 31);
  endfunction

  // Expected timeline
  function automatic void set_range_se(int from, int to, bit [NUM_DOMAINS-1:0] mask, bit value);
    for (int c = from; c < to && c < MAX_CYCLES; c++) begin
      exp_se[c] = value ? (exp_se[c] | mask) : (exp_se[c] & ~mask);
    end
  endfunction

  function automatic void set_range_hu(int from, int to, bit [NUM_DOMAINS-1:0] mask, bit value);
    for (int c = from; c < to && c < MAX_CYCLES; c++) begin
      exp_hu[c] = value ? (exp_hu[c] | mask) : (exp_hu[c] & ~mask);
    end
  endfunction

  function automatic void shift_strobe(int c, int index, bit last, load_tag_t tag);
    exp_gate[c] = '1;
    exp_strobe[c] = 1'b1;
    exp_last[c] = last;
    exp_index[c] = index;
    exp_tag[c] = tag;
  endfunction

  int settle_owner_end;
  function automatic void set_settle(int from, int to, pattern_t p);
    for (int c = max2(from, settle_owner_end); c < to && c < MAX_CYCLES; c++) begin
      settle_at[c][0] = p.se_settle;
      settle_at[c][1] = p.hu_settle;
    end
    settle_owner_end = 0;
  endfunction

  function automatic void predict();
    int s;
    int first_top;
    int cmd_index;
    int t;
    int t1;
    int b;
    int k;
    int v;
    int last_pattern;
    int hu_low_from;
    for (int c = 0; c < MAX_CYCLES; c++) begin
      exp_gate[c] = '0;
      exp_se[c] = '1;
      exp_hu[c] = '1;
      exp_strobe[c] = 1'b0;
      exp_last[c] = 1'b0;
      exp_index[c] = 0;
      exp_tag[c] = '0;
      exp_cap_start[c] = 1'b0;
      exp_window_last[c] = 1'b0;
      settle_at[c][0] = 0;
      settle_at[c][1] = 0;
    end
    first_top = topup ? RUN_FIRST_PULSE_TOPUP : RUN_FIRST_PULSE;
    s = first_top + ((pats[0].mode == MODE_ES) ? pats[0].hu_settle : 0);
    cmd_index = 0;
    hu_low_from = first_top;
    settle_owner_end = 0;
    set_settle(0, s, pats[0]);
    for (int n = 0; n < num_patterns; n++) begin
      pattern_t p;
      int d;
      int w;
      p = pats[n];
      d = p.divider;
      w = p.window;
      unique case (p.mode)
        MODE_LOC: begin
          for (int i = 0; i < chain_len; i++) begin
            shift_strobe(s + i * d, i, i == chain_len - 1, cmds[cmd_index].tag);
          end
          t = s + (chain_len - 1) * d;
          b = t + max2(d, 1 + p.se_settle);
          k = t + d;
          for (int e = 0; e < NUM_DOMAINS; e++) begin
            if (p.domain_en[e]) begin
              exp_gate[b+p.offset[e]][e] = 1'b1;
              exp_gate[b+p.offset[e]+p.spacing[e]][e] = 1'b1;
            end
          end
          set_range_se(t + 1, b + w, p.domain_en, 1'b0);
          cap_c[n] = b - 1;
          set_settle(s, b + w + 1 + p.se_settle, p);
          settle_owner_end = b + w + 1;
          s = b + w + p.se_settle;
          cmd_index += 2;
        end
        MODE_LOS: begin
          for (int i = 0; i < chain_len - 1; i++) begin
            shift_strobe(s + i * d, i, 1'b0, cmds[cmd_index].tag);
          end
          b = s + (chain_len - 1) * d;
          k = b;
          shift_strobe(b, chain_len - 1, 1'b1, cmds[cmd_index+1].tag);
          exp_gate[b] = ~p.domain_en;
          for (int e = 0; e < NUM_DOMAINS; e++) begin
            if (p.domain_en[e]) begin
              exp_gate[b+p.offset[e]][e] = 1'b1;
              exp_gate[b+p.offset[e]+p.spacing[e]][e] = 1'b1;
              set_range_se(b + p.offset[e] + 1, b + w, NUM_DOMAINS'(1) << e, 1'b0);
            end
          end
          cap_c[n] = b - 1;
          set_settle(s, b + max2(d, w + p.se_settle) + 1, p);
          settle_owner_end = b + w + 1;
          s = b + max2(d, w + p.se_settle);
          cmd_index += 2;
        end
        default: begin
          for (int i = 0; i < chain_len; i++) begin
            shift_strobe(s + i * d, i, i == chain_len - 1, cmds[cmd_index].tag);
          end
          t1 = s + (chain_len - 1) * d;
          v  = t1 + max2(d, 2 + p.hu_settle);
          for (int i = 0; i < chain_len; i++) begin
            shift_strobe(v + i * d, i, i == chain_len - 1, cmds[cmd_index+2].tag);
          end
          t = v + (chain_len - 1) * d;
          b = t + max2(d, 1 + p.se_settle);
          k = t + d;
          set_range_hu(hu_low_from, b + w, '1, 1'b0);
          hu_low_from = b + w;
          set_range_hu(t1 + 1, t1 + 2, '1, 1'b1);
          set_range_se(t + 1, b + w, p.domain_en, 1'b0);
          for (int e = 0; e < NUM_DOMAINS; e++) begin
            if (p.domain_en[e]) begin
              exp_gate[b+p.offset[e]+p.spacing[e]][e] = 1'b1;
              set_range_hu(b + p.offset[e] + 1, b + w, NUM_DOMAINS'(1) << e, 1'b1);
            end
          end
          cap_c[n] = b + 1 - HU_PIPE_STAGES;
          set_settle(s, b + w + 1 + max2(p.se_settle, p.hu_settle), p);
          settle_owner_end = b + w + 1;
          s = b + w + max2(p.se_settle, p.hu_settle);
          cmd_index += 4;
        end
      endcase
      cap_k[n] = k;
      cap_b[n] = b;
      cap_w[n] = w;
      exp_cap_start[k] = 1'b1;
      exp_window_last[b+w-1] = 1'b1;
    end

    // Final unload
    last_pattern = num_patterns;
    for (int i = 0; i < chain_len; i++) begin
      shift_strobe(s + i * pats[last_pattern].divider, i, i == chain_len - 1, cmds[cmd_index].tag);
    end
    t = s + (chain_len - 1) * pats[last_pattern].divider;
    if (pats[0].mode == MODE_ES) set_range_hu(hu_low_from, t + 1, '1, 1'b0);
    set_settle(s, t + 8, pats[last_pattern]);
    run_last_cycle = t + DONE_LATENCY - 1;
    exp_done_cycle = -1;
    exp_abort = 1'b0;
  endfunction

  // Settle and pulse rules on the expected timeline itself
  function automatic void check_prediction();
    for (int c = 1; c < run_last_cycle + 8 && c < MAX_CYCLES; c++) begin
      for (int e = 0; e < NUM_DOMAINS; e++) begin
        for (int back = 0; back < 8; back++) begin
          if (c - back >= 1 && exp_gate[c][e]) begin
            if (back < settle_at[c-back][0] && exp_se[c-back][e] != exp_se[c-back-1][e]) begin
              $display("PREDICTOR: domain %0d pulse in cycle %0d inside the SE window  (mode %0d)",
                       e, c, pats[0].mode);
              errors++;
            end
            if (back < settle_at[c-back][1] && exp_hu[c-back][e] != exp_hu[c-back-1][e]) begin
              $display("PREDICTOR: domain %0d pulse in cycle %0d inside the HU window", e, c);
              errors++;
            end
          end
        end
      end
    end
  endfunction

  // Abort acting from cycle x, with the commit point of the pattern in progress
  function automatic void apply_abort(int x);
    int stop;
    int se_from;
    int hu_from;
    int settle;
    int active;
    bit hit;
    hit = 1'b0;
    stop = x + 1;
    se_from = x + 1 + SE_PIPE_STAGES;
    hu_from = x + 1 + HU_PIPE_STAGES;
    exp_done_cycle = x + LEAD;
    active = 0;
    for (int n = 0; n < num_patterns; n++) begin
      if (cap_k[n] < x) active = n + 1;
      if (!hit && x >= cap_c[n] && x <= cap_b[n] + cap_w[n] - 1) begin
        hit = 1'b1;
        stop = cap_b[n] + cap_w[n];
        se_from = max2(stop, se_from);
        hu_from = max2(stop, hu_from);
        exp_done_cycle = max2(stop, x + 1 + LEAD) - 1;
      end
    end
    if (active > num_patterns) active = num_patterns;
    settle = max2(pats[active].se_settle, pats[active].hu_settle);
    exp_done_cycle += settle;
    if (hit) aborts_committed++;
    else aborts_free++;
    for (int c = stop; c < MAX_CYCLES; c++) begin
      exp_gate[c] = '0;
      exp_strobe[c] = 1'b0;
      exp_last[c] = 1'b0;
      exp_index[c] = 0;
      exp_tag[c] = '0;
      exp_cap_start[c] = 1'b0;
      exp_window_last[c] = 1'b0;
    end
    set_range_se(se_from, MAX_CYCLES, '1, 1'b1);
    set_range_hu(hu_from, MAX_CYCLES, '1, 1'b1);
    run_last_cycle = exp_done_cycle;
    exp_abort = 1'b1;
  endfunction

  // Behavioural sequencer
  int   rc;
  logic before_abort;
  bit   running;
  int   cmd_next;
  bit   wait_cap;
  int   pattern_active;
  bit   tm_request;
  bit   check_only;

  // The START check covers run cycles 0 to 2. A refused START has the check and no run.
  assign start_checking = (running || check_only) && rc < 3;
  assign run_start = running && rc == 3;
  assign run_abort = running && rc == abort_cycle;
  assign before_abort = abort_cycle < 0 || rc < abort_cycle;
  assign cmd_valid = running && rc >= 4 && cmd_next < num_cmds && before_abort
      && (!wait_cap || cap_start);
  assign cmd = cmds[(cmd_next<num_cmds)?cmd_next : 0];
  assign test_mode = tm_request;

  always @(posedge clk) begin
    if (running || check_only) rc <= rc + 1;
    if (running) begin
      if (cmd_valid && cmd_ready) begin
        cmd_next <= cmd_next + 1;
        if (cmd.kind == CMD_CAPTURE) wait_cap <= !cap_start;
      end
      if (cap_start && !(cmd_valid && cmd_ready && cmd.kind == CMD_CAPTURE)) wait_cap <= 1'b0;
      if (cap_start && pattern_active < num_patterns) begin
        active_pat <= to_cfg(pats[pattern_active+1]);
        pattern_active <= pattern_active + 1;
      end
    end
  end

  // Cycle-by-cycle compare
  int mismatches_this_run;
  task automatic report(string what, int c, int got, int want);
    if (mismatches_this_run < 6) begin
      $display("MISMATCH run cycle %0d: %s got %0h expected %0h", c, what, got, want);
    end
    mismatches_this_run++;
    errors++;
  endtask

  always @(posedge clk) begin
    if (running && rst_n && rc >= 3 && rc < MAX_CYCLES) begin
      if (clk_gate_en != exp_gate[rc]) report("gate", rc, clk_gate_en, exp_gate[rc]);
      if (se_cell != exp_se[rc]) report("se_cell", rc, se_cell, exp_se[rc]);
      if (hu_cell != exp_hu[rc]) report("hu_cell", rc, hu_cell, exp_hu[rc]);
      if (strobe != exp_strobe[rc]) report("strobe", rc, strobe, exp_strobe[rc]);
      if (strobe && exp_strobe[rc]) begin
        if (strobe_last != exp_last[rc]) report("strobe_last", rc, strobe_last, exp_last[rc]);
        if (int'(strobe_index) != exp_index[rc]) begin
          report("strobe_index", rc, strobe_index, exp_index[rc]);
        end
        if (strobe_tag != exp_tag[rc]) report("strobe_tag", rc, strobe_tag, exp_tag[rc]);
      end
      if (cap_start != exp_cap_start[rc]) report("cap_start", rc, cap_start, exp_cap_start[rc]);
      if (window_last != exp_window_last[rc]) begin
        report("window_last", rc, window_last, exp_window_last[rc]);
      end
      if (abort_done != (exp_abort && rc == exp_done_cycle)) begin
        report("abort_done", rc, abort_done, exp_abort && rc == exp_done_cycle);
      end
      if (rc > 3 && (!tm_ready || !tm_active) && rc <= run_last_cycle) begin
        report("tm_ready", rc, tm_ready, 1);
      end
    end
  end

  // One run from the cycle before START to well after its end
  // Prediction and sequencer state of a run with an abort acting in run cycle x (none if x < 0)
  task automatic prepare_run(int x);
    build_commands();
    predict();
    if (x >= 0) apply_abort(x);
    check_prediction();
    abort_cycle = x;
    active_run = '0;
    active_run.chain_len = CHAIN_LEN_W'(chain_len);
    active_run.topup_en = topup;
    active_pat = to_cfg(pats[0]);
    pattern_active = 0;
    cmd_next = 0;
    wait_cap = 1'b0;
    mismatches_this_run = 0;
  endtask

  task automatic do_run(int x);
    prepare_run(x);
    @(negedge clk);
    rc = 0;
    running = 1'b1;
    while (rc < run_last_cycle + 2 * LEAD + 12) @(posedge clk);
    running = 1'b0;
    @(posedge clk);
    if (mismatches_this_run != 0) begin
      $display("  in run: mode %s L %0d N %0d topup %0d abort %0d", pats[0].mode.name(), chain_len,
               num_patterns, topup, x);
      for (int n = 0; n <= num_patterns; n++) begin
        $display("    pattern %0d: D %0d en %b P %0d %0d %0d %0d SE %0d HU %0d stagger %0d", n,
                 pats[n].divider, pats[n].domain_en, pats[n].spacing[0], pats[n].spacing[1],
                 pats[n].spacing[2], pats[n].spacing[3], pats[n].se_settle, pats[n].hu_settle,
                 pats[n].stagger);
      end
    end
    runs_by_mode[int'(pats[0].mode)]++;
  endtask

  task automatic random_run(launch_mode_e mode, bit allow_stagger, bit apply, int x);
    // The controller needs L of at least LEAD + 1 to see each command before its early scan
    // enable is due
    chain_len = $urandom_range(LEAD + 1, LEAD + 8);
    if (mode == MODE_LOS && chain_len < 2) chain_len = 2;
    num_patterns = $urandom_range(1, 4);
    topup = $urandom_range(0, 1);
    pats[0] = random_pattern(mode, allow_stagger);
    for (int n = 1; n <= num_patterns; n++) begin
      if (apply && $urandom_range(0, 1) == 1) pats[n] = random_pattern(mode, allow_stagger);
      else pats[n] = pats[n-1];
    end
    do_run(x);
  endtask

  // Test-mode entry and exit
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic check_switch(bit entry, int settle);
    int q_s;
    active_pat = '0;
    active_pat.se_settle = SETTLE_W'(settle);
    active_pat.hu_settle = SETTLE_W'(settle > 0 ? settle - 1 : 0);
    q_s = LEAD + settle;
    @(posedge clk);
    tm_request <= entry;
    for (int c = 0; c < q_s + 6; c++) begin
      @(posedge clk);
      // Cycle a + 1 + c has just ended
      if (entry) begin
        if (c >= 1 && clk_gate_en != '0) report("entry gate", c, clk_gate_en, 0);
        if (c >= 1 && scan_en != '1) report("entry scan_en", c, scan_en, 'hf);
        if (c >= 1 && !tm_active) report("entry tm_active", c, tm_active, 1);
        if (tm_ready != (c >= q_s + 1)) report("entry tm_ready", c, tm_ready, c >= q_s + 1);
      end else begin
        if (c >= 1 && scan_en != '0) report("exit scan_en", c, scan_en, 0);
        if (c >= 1 && tm_ready) report("exit tm_ready", c, tm_ready, 0);
        if (c >= 1 && clk_gate_en != ((c >= q_s + 1) ? '1 : '0)) begin
          report("exit gate", c, clk_gate_en, (c >= q_s + 1) ? 'hf : 0);
        end
        if (tm_active != (c < q_s + 1)) report("exit tm_active", c, tm_active, c < q_s + 1);
      end
      if (hold_update != '1) report("switch hold_update", c, hold_update, 'hf);
    end
  endtask

  // A request that flips back while its switch is still in progress: the switch finishes, then
  // the opposite one starts as if the request had changed in the first cycle of the new state
  task automatic check_toggle(bit entry, int se_settle, int hu_settle);
    int q_s;
    int first_end;
    active_pat = '0;
    active_pat.se_settle = SETTLE_W'(se_settle);
    active_pat.hu_settle = SETTLE_W'(hu_settle);
    q_s = LEAD + max2(se_settle, hu_settle);
    first_end = q_s;
    @(posedge clk);
    tm_request <= entry;
    @(posedge clk);
    @(posedge clk);
    tm_request <= !entry;
    for (int c = 1; c < 2 * q_s + 8; c++) begin
      @(posedge clk);
      // Cycle a + 2 + c has just ended
      if (entry) begin
        if (tm_ready != (c == first_end)) report("toggle tm_ready", c, tm_ready, c == first_end);
        if (scan_en != ((c <= first_end) ? '1 : '0)) begin
          report("toggle scan_en", c, scan_en, (c <= first_end) ? 'hf : 0);
        end
        if (clk_gate_en != ((c >= first_end + q_s + 1) ? '1 : '0)) begin
          report("toggle gate", c, clk_gate_en, (c >= first_end + q_s + 1) ? 'hf : 0);
        end
        if (tm_active != (c < first_end + q_s + 1)) begin
          report("toggle tm_active", c, tm_active, c < first_end + q_s + 1);
        end
      end else begin
        if (clk_gate_en != ((c == first_end) ? '1 : '0)) begin
          report("toggle gate", c, clk_gate_en, (c == first_end) ? 'hf : 0);
        end
        if (scan_en != ((c > first_end) ? '1 : '0)) begin
          report("toggle scan_en", c, scan_en, (c > first_end) ? 'hf : 0);
        end
        if (tm_ready != (c >= first_end + q_s + 1)) begin
          report("toggle tm_ready", c, tm_ready, c >= first_end + q_s + 1);
        end
        if (tm_active != (c != first_end)) report("toggle tm_active", c, tm_active, c != first_end);
      end
    end
  endtask

  // Levels of an idle exit whose request changed in cycle a, seen in cycle c
  task automatic check_exit_levels(string what, int c, int a, int q_s);
    if (tm_ready != (c < a + 2)) report({what, " tm_ready"}, c, tm_ready, c < a + 2);
    if (scan_en != ((c < a + 2) ? '1 : '0)) begin
      report({what, " scan_en"}, c, scan_en, (c < a + 2) ? 'hf : 0);
    end
    if (clk_gate_en != ((c >= a + 2 + q_s) ? '1 : '0)) begin
      report({what, " gate"}, c, clk_gate_en, (c >= a + 2 + q_s) ? 'hf : 0);
    end
    if (tm_active != (c < a + 2 + q_s)) report({what, " tm_active"}, c, tm_active, c < a + 2 + q_s);
    if (hold_update != '1) report({what, " hold_update"}, c, hold_update, 'hf);
    if (strobe || cap_start || window_last || abort_done) begin
      report({what, " event"}, c, {strobe, cap_start, window_last, abort_done}, 0);
    end
  endtask

  // Request cleared during the check of a START that the check refuses: test mode is kept until
  // the check ends, then the idle exit runs as if the clear had been written in run cycle 2. The
  // clear is written in run cycle k, so k = -1 gives a request low from run cycle 0.
  task automatic refused_start_clear(int k, int settle);
    int q_s;
    check_switch(1'b1, settle);
    q_s = LEAD + settle;
    mismatches_this_run = 0;
    @(negedge clk);
    rc = 0;
    check_only = 1'b1;
    if (k < 0) tm_request = 1'b0;
    while (rc < 2 + 2 + q_s + 4) begin
      @(posedge clk);
      // Run cycle rc has just ended
      if (rc == k) tm_request <= 1'b0;
      check_exit_levels("refused check exit", rc, 2, q_s);
    end
    check_only = 1'b0;
    if (mismatches_this_run != 0) begin
      $display("  in the refused START check with the request cleared in run cycle %0d, settle %0d",
               k, settle);
    end
  endtask

  // Request cleared during the check of a START that the check accepts: the run starts in TM_RUN
  // and the sequencer aborts it as if the clear had been written in run cycle 2, so from run
  // cycle 4. When the abort is done (BUSY clears in y), the exit follows as if the request had
  // been written in y - 2.
  task automatic started_run_clear(int k);
    int y;
    int q_s;
    int c;
    check_switch(1'b1, 0);
    chain_len = LEAD + 3;
    num_patterns = 2;
    topup = $urandom_range(0, 1);
    pats[0] = random_pattern(MODE_LOC, 1'b1);
    pats[1] = pats[0];
    pats[2] = pats[0];
    prepare_run(4);
    y = exp_done_cycle + 1;
    q_s = LEAD + settle_of(0);
    @(negedge clk);
    rc = 0;
    running = 1'b1;
    if (k < 0) tm_request = 1'b0;
    while (rc < y) begin
      @(posedge clk);
      if (rc == k) tm_request <= 1'b0;
      if (rc <= 3 && (!tm_ready || !tm_active)) report("check tm_ready", rc, tm_ready, 1);
    end
    running = 1'b0;

    // Run cycle y has just ended
    c = y;
    check_exit_levels("exit after the abort", c, y - 2, q_s);
    while (c < y + q_s + 4) begin
      @(posedge clk);
      c++;
      check_exit_levels("exit after the abort", c, y - 2, q_s);
    end
    if (mismatches_this_run != 0) begin
      $display("  in the run with the request cleared in run cycle %0d: D %0d SE %0d HU %0d", k,
               pats[0].divider, pats[0].se_settle, pats[0].hu_settle);
    end
    runs_by_mode[int'(MODE_LOC)]++;
  endtask

  // Reset in the middle of a run
  task automatic reset_in_run(launch_mode_e mode, int at);
    chain_len = LEAD + 4;
    num_patterns = 2;
    topup = 1'b0;
    pats[0] = random_pattern(mode, 1'b1);
    pats[1] = pats[0];
    pats[2] = pats[0];
    build_commands();
    predict();
    abort_cycle = -1;
    active_run = '0;
    active_run.chain_len = CHAIN_LEN_W'(chain_len);
    active_pat = to_cfg(pats[0]);
    pattern_active = 0;
    cmd_next = 0;
    wait_cap = 1'b0;
    mismatches_this_run = 0;
    @(negedge clk);
    rc = 0;
    running = 1'b1;
    while (rc < at) @(posedge clk);
    rst_n <= 1'b0;
    tm_request <= 1'b0;
    @(posedge clk);
    running = 1'b0;
    for (int c = 0; c < 3; c++) begin
      @(posedge clk);
      if (clk_gate_en != '1 || scan_en != '0 || hold_update != '1 || tm_active || tm_ready
          || strobe || cap_start || window_last) begin
        report("reset values", c, {clk_gate_en, scan_en, hold_update}, 'hf0f);
      end
    end
    rst_n <= 1'b1;
    @(posedge clk);
    check_switch(1'b1, 0);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    running = 1'b0;
    rc = 0;
    abort_cycle = -1;
    tm_request = 1'b0;
    check_only = 1'b0;
    active_run = '0;
    active_pat = '0;
    mismatches_this_run = 0;

    // Placement example of the interface specification
    begin
      pattern_t p;
      p.domain_en = '1;
      p.spacing   = '{2, 1, 1, 1};
      p.stagger   = 1'b1;
      place(p);
      if (p.offset[0] != 0 || p.offset[1] != 4 || p.offset[2] != 6 || p.offset[3] != 8
          || p.window != 10) begin
        $display("PREDICTOR: placement example gives %p W %0d", p.offset, p.window);
        errors++;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    if (clk_gate_en != '1 || scan_en != '0 || hold_update != '1) begin
      report("functional values", 0, {clk_gate_en, scan_en, hold_update}, 'hf0f);
    end

    // Test-mode switches
    for (int settle = 0; settle < 8; settle += 3) begin
      check_switch(1'b1, settle);
      check_switch(1'b0, settle);
    end
    check_toggle(1'b1, 2, 5);
    check_switch(1'b1, 0);
    check_toggle(1'b0, 4, 1);
    $display("test-mode switches: %0d errors", errors);

    // Launch-on-capture, stagger off, then stagger and APPLY
    for (int i = 0; i < 60; i++) random_run(MODE_LOC, 1'b0, 1'b0, -1);
    for (int i = 0; i < 60; i++) random_run(MODE_LOC, 1'b1, 1'b1, -1);
    $display("LOC runs: %0d errors", errors);
    for (int i = 0; i < 80; i++) random_run(MODE_LOS, 1'b1, 1'b1, -1);
    $display("LOS runs: %0d errors", errors);
    for (int i = 0; i < 80; i++) random_run(MODE_ES, 1'b1, 1'b1, -1);
    $display("ES runs: %0d errors", errors);

    // Abort swept over every cycle of a two-pattern run in each mode
    for (int m = 0; m < 3; m++) begin
      launch_mode_e mode;
      pattern_t p;
      int end_cycle;
      mode = launch_mode_e'(m);
      chain_len = LEAD + 2;
      num_patterns = 2;
      topup = 1'b0;
      p = random_pattern(mode, 1'b1);
      for (int n = 0; n <= num_patterns; n++) pats[n] = p;
      build_commands();
      predict();
      end_cycle = run_last_cycle;
      for (int x = 4; x < end_cycle; x++) do_run(x);
    end
    $display("abort sweep: %0d errors (%0d committed, %0d before the commit point)", errors,
             aborts_committed, aborts_free);

    // Random aborts with random configurations
    for (int i = 0; i < 60; i++) begin
      launch_mode_e mode;
      mode = launch_mode_e'($urandom_range(0, 2));
      chain_len = $urandom_range(LEAD + 1, LEAD + 6);
      num_patterns = $urandom_range(1, 3);
      topup = $urandom_range(0, 1);
      pats[0] = random_pattern(mode, 1'b1);
      for (int n = 1; n <= num_patterns; n++) pats[n] = pats[0];
      build_commands();
      predict();
      do_run($urandom_range(4, run_last_cycle - 1));
    end
    $display("random aborts: %0d errors", errors);

    // Test mode cleared while a run is busy, acting as an abort followed by the exit
    begin
      int x;
      chain_len = LEAD + 3;
      num_patterns = 2;
      topup = 1'b0;
      pats[0] = random_pattern(MODE_LOC, 1'b0);
      pats[1] = pats[0];
      pats[2] = pats[0];
      build_commands();
      predict();
      x = cap_b[0] - 4;
      apply_abort(x);
      abort_cycle = x;
      active_run = '0;
      active_run.chain_len = CHAIN_LEN_W'(chain_len);
      active_pat = to_cfg(pats[0]);
      pattern_active = 0;
      cmd_next = 0;
      wait_cap = 1'b0;
      mismatches_this_run = 0;
      @(negedge clk);
      rc = 0;
      running = 1'b1;
      while (rc < x - 2) @(posedge clk);
      tm_request <= 1'b0;
      while (rc < exp_done_cycle + 1) @(posedge clk);
      running = 1'b0;
      for (int c = 0; c < LEAD + 10; c++) begin
        @(posedge clk);
        // Cycle y + 1 + c has just ended
        if (scan_en != '0) report("busy exit scan_en", c, scan_en, 0);
        if (tm_ready) report("busy exit tm_ready", c, tm_ready, 0);
        if (clk_gate_en != ((c >= LEAD + settle_of(0) - 1) ? '1 : '0)) begin
          report("busy exit gate", c, clk_gate_en, (c >= LEAD + settle_of(0) - 1) ? 'hf : 0);
        end
      end
      check_switch(1'b1, 0);
    end
    $display("exit while busy: %0d errors", errors);

    // Test mode cleared during the START check, with and without the run start after it
    check_switch(1'b0, 0);
    for (int k = -1; k < 3; k++) started_run_clear(k);
    for (int k = -1; k < 3; k++) begin
      refused_start_clear(k, 0);
      refused_start_clear(k, 5);
    end
    check_switch(1'b1, 0);
    $display("test mode cleared in the START check: %0d errors", errors);

    // Reset in the middle of runs
    for (int i = 0; i < 12; i++) begin
      reset_in_run(launch_mode_e'(i % 3), $urandom_range(5, 60));
    end
    $display("reset in run: %0d errors", errors);

    $display("runs: LOC %0d, LOS %0d, ES %0d", runs_by_mode[0], runs_by_mode[1], runs_by_mode[2]);
    if (errors != 0) begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "clock controller unit test failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  function automatic int settle_of(int n);
    return max2(pats[n].se_settle, pats[n].hu_settle);
  endfunction

  // Watchdog
  initial begin
    #50ms;
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
