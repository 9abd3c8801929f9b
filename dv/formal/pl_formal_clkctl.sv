// Proof harness for the pulse rules of the clock controller, seen at the cells
module pl_formal_clkctl
  import pl_lbist_pkg::*;
#(
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2,
    // Optional restrictions of the run, 0 leaves the field free up to its legal limit
    parameter int unsigned MODE_PLUS_ONE = 0,
    parameter int unsigned DIVIDER_MAX = 0,
    parameter int unsigned CHAIN_LEN_MAX = 0,
    parameter int unsigned PATTERNS_MIN = 0,
    parameter int unsigned PATTERNS_MAX = 2,
    // At 1, the capture window is the preset of the mode below
    parameter bit PRESET_WINDOW = 1'b0,
    parameter bit TOPUP_FREE = 1'b1,
    parameter bit ABORT_FREE = 1'b1,
    // Property groups: bit 0 the settle, gating and hold-update rules, bit 1 the capture events,
    // bit 2 the invariants that make the properties inductive
    parameter bit [2:0] CHECKS = 3'b111,
    // At 1, one assertion fails once a run of two patterns has been seen whole
    parameter bit REACH = 1'b0
) (
    input logic     i_clk,
    input logic     i_rst_n,
    // Configuration of the run, taken in the first cycle
    input run_cfg_t i_run,
    input pat_cfg_t i_pat,
    input sched_t   i_sched,
    // Abort request of the sequencer
    input logic     i_abort
);

  localparam logic [NUM_DOMAINS-1:0] ALL = '1;
  localparam int unsigned LEN_LIMIT = (CHAIN_LEN_MAX == 0) ? MAX_CHAIN_LEN : CHAIN_LEN_MAX;
  localparam int unsigned DIV_LIMIT = (DIVIDER_MAX == 0) ? MAX_DIVIDER : DIVIDER_MAX;
  localparam int unsigned PATTERNS_LOW = (PATTERNS_MIN == 0) ? 1 : PATTERNS_MIN;
  localparam logic [PATTERN_W-1:0] PATTERNS_HIGH = (PATTERNS_MAX == 0) ? '1
      : PATTERN_W'(PATTERNS_MAX);
  // Shift counts saturate above the longest legal ES pattern
  localparam int unsigned COUNT_W = $clog2(2 * LEN_LIMIT + 2);
  localparam int unsigned RUN_CYCLE_W = 3;
  // Distances between events in cycles, saturating well above the largest spacing
  localparam int unsigned GAP_W = 3;
  localparam int unsigned RUN_END_DELAY = DONE_LATENCY;

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Run configuration, taken during reset and constant after it
  run_cfg_t run_r;
  pat_cfg_t pat_r;
  sched_t   sched_r;
  run_cfg_t run;
  pat_cfg_t pat;
  sched_t   sched;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= i_run;
      pat_r   <= i_pat;
      sched_r <= i_sched;
    end
  end

  assign run   = !i_rst_n ? i_run : run_r;
  assign pat   = !i_rst_n ? i_pat : pat_r;
  assign sched = !i_rst_n ? i_sched : sched_r;

  // Window presets with domains 0 and 1 staggered and 2 and 3 disabled, placed as the
  // specification places them, with the overhead at most 12 at D = 1
  logic preset_match;

  always_comb begin
    unique case (pat.mode)
      MODE_LOC: begin
        preset_match = pat.domain_en == 4'b0011 && pat.spacing_m1[0] == 2'd1
            && pat.spacing_m1[1] == 2'd0 && sched.launch_offset[1] == 5'd4
            && pat.se_settle == 3'd2 && pat.hu_settle == 3'd1;
      end
      MODE_LOS: begin
        preset_match = pat.domain_en == 4'b0011 && pat.spacing_m1[0] == 2'd2
            && pat.spacing_m1[1] == 2'd1 && sched.launch_offset[1] == 5'd6
            && pat.se_settle == 3'd1 && pat.hu_settle == 3'd0;
      end
      default: begin
        preset_match = pat.domain_en == 4'b0011 && pat.spacing_m1[0] == 2'd1
            && pat.spacing_m1[1] == 2'd1 && sched.launch_offset[1] == 5'd4
            && pat.se_settle == 3'd1 && pat.hu_settle == 3'd1;
      end
    endcase
    preset_match = preset_match && pat.stagger_en && sched.launch_offset[0] == '0
        && pat.spacing_m1[2] == '0 && pat.spacing_m1[3] == '0 && sched.launch_offset[2] == '0
        && sched.launch_offset[3] == '0;
  end

  // Configuration rules of the specification
  logic [3:0] spacing        [NUM_DOMAINS];
  logic [4:0] edge_gap_limit;
  logic [5:0] window_need;
  logic [5:0] overhead;
  logic [5:0] divider;
  logic [5:0] se_settle;
  logic [5:0] hu_settle;
  logic       stagger_ok;
  logic       settle_ok;
  logic       cfg_legal;

  function automatic logic [5:0] max6(input logic [5:0] a, input logic [5:0] b);
    return (a > b) ? a : b;
  endfunction

  function automatic logic [5:0] distance(input logic [5:0] a, input logic [5:0] b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Launch offsets either all zero, or kept apart like the stagger placement does. Any offsets that
  // keep the edges apart are allowed, which includes the placement's own choice.
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) spacing[d] = 4'(pat.spacing_m1[d]) + 4'd1;
    stagger_ok = 1'b1;
    window_need = '0;
    edge_gap_limit = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (pat.domain_en[d]) begin
        if (!pat.stagger_en && sched.launch_offset[d] != '0) stagger_ok = 1'b0;
        window_need = max6(window_need, 6'(sched.launch_offset[d]) + 6'(spacing[d]) + 6'd1);
        for (int e = 0; e < NUM_DOMAINS; e++) begin
          if (e != d && pat.domain_en[e] && pat.stagger_en) begin
            edge_gap_limit = 5'(max6(6'(spacing[d]), 6'(spacing[e])));
            for (int i = 0; i < 2; i++) begin
              for (int j = 0; j < 2; j++) begin
                if (distance(
                        6'(sched.launch_offset[d]) + (i == 1 ? 6'(spacing[d]) : 6'd0),
                        6'(sched.launch_offset[e]) + (j == 1 ? 6'(spacing[e]) : 6'd0)
                    ) < 6'(edge_gap_limit)) begin
                  stagger_ok = 1'b0;
                end
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    divider   = 6'(pat.divider);
    se_settle = 6'(pat.se_settle);
    hu_settle = 6'(pat.hu_settle);
    unique case (pat.mode)
      MODE_LOC: begin
        overhead = ((6'd1 + se_settle > divider) ? 6'd1 + se_settle - divider : '0)
            + 6'(sched.window) + se_settle;
      end
      MODE_LOS: begin
        overhead = (6'(sched.window) + se_settle > divider) ?
            6'(sched.window) + se_settle - divider : '0;
      end
      default: begin
        overhead = ((6'd2 + hu_settle > divider) ? 6'd2 + hu_settle - divider : '0)
            + ((6'd1 + se_settle > divider) ? 6'd1 + se_settle - divider : '0)
            + 6'(sched.window) + max6(se_settle, hu_settle);
      end
    endcase
    settle_ok = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (pat.domain_en[d] && pat.mode == MODE_LOS && 4'(pat.se_settle) >= spacing[d]) begin
        settle_ok = 1'b0;
      end
      if (pat.domain_en[d] && pat.mode == MODE_ES && 4'(pat.hu_settle) >= spacing[d]) begin
        settle_ok = 1'b0;
      end
    end
  end

  assign cfg_legal = pat.mode != MODE_RSV && pat.divider >= DIV_W'(1)
      && pat.divider <= DIV_W'(MAX_DIVIDER) && pat.domain_en != '0 && stagger_ok && settle_ok
      && 6'(sched.window) == window_need && overhead <= 6'(MAX_OVERHEAD)
      && run.chain_len >= CHAIN_LEN_W'(MIN_LOAD_LEN) && run.chain_len <= CHAIN_LEN_W'(LEN_LIMIT)
      && run.pattern_count >= PATTERN_W'(PATTERNS_LOW)
      && run.pattern_count <= PATTERNS_HIGH
      && (MODE_PLUS_ONE == 0 || pat.mode == launch_mode_e'(MODE_PLUS_ONE - 1))
      && pat.divider <= DIV_W'(DIV_LIMIT) && (TOPUP_FREE || !run.topup_en)
      && (!PRESET_WINDOW || preset_match);

  // Sequencer model
  logic                        test_mode_r;
  logic                        started_r;
  logic                        busy_r;
  logic      [RUN_CYCLE_W-1:0] run_cycle_r;
  logic                        start_now;
  logic                        run_start;
  logic                        run_abort;
  logic                        aborted_r;
  logic                        wait_cap_r;
  logic      [  PATTERN_W-1:0] issue_pattern_r;
  logic      [            1:0] issue_step_r;
  logic                        issue_done_r;
  logic      [            2:0] end_count_r;
  logic                        final_last;
  logic                        last_pattern;
  logic                        pattern_last_step;
  logic                        cmd_valid;
  clk_cmd_t                    cmd;

  // Controller outputs
  logic                        abort_done;
  logic                        cmd_ready;
  logic                        tm_active;
  logic                        tm_ready;
  logic                        strobe;
  logic                        strobe_last;
  logic      [CHAIN_LEN_W-1:0] strobe_index;
  load_tag_t                   strobe_tag;
  logic                        cap_start;
  logic                        window_last;
  logic      [NUM_DOMAINS-1:0] clk_gate_en;
  logic      [NUM_DOMAINS-1:0] scan_en;
  logic      [NUM_DOMAINS-1:0] hold_update;

  assign start_now = tm_ready && !started_r;
  assign run_start = busy_r && run_cycle_r == RUN_CYCLE_W'(RUN_CHECK_CYCLES);
  assign run_abort = ABORT_FREE && i_abort && busy_r && !aborted_r && run_cycle_r > RUN_CYCLE_W'(RUN_CHECK_CYCLES);
  assign final_last = strobe && strobe_last && strobe_tag.kind == LOAD_FINAL;
  assign last_pattern = issue_pattern_r + 1'b1 == run.pattern_count;
  assign pattern_last_step = (pat.mode == MODE_ES) ? issue_step_r == 2'd3 : issue_step_r == 2'd1;

  assign cmd_valid = busy_r && !aborted_r && !run_abort && !issue_done_r
      && run_cycle_r > RUN_CYCLE_W'(RUN_CHECK_CYCLES) && (!wait_cap_r || cap_start);

  // Command of the current issue position
  always_comb begin
    cmd = '0;
    cmd.divider = pat.divider;
    cmd.mode = pat.mode;
    cmd.domain_en = pat.domain_en;
    cmd.spacing_m1 = pat.spacing_m1;
    cmd.launch_offset = sched.launch_offset;
    cmd.window = sched.window;
    cmd.se_settle = pat.se_settle;
    cmd.hu_settle = pat.hu_settle;
    cmd.tag.kind = LOAD_PATTERN;
    if (issue_pattern_r == run.pattern_count) begin
      cmd.kind = CMD_SHIFT;
      cmd.strobes = run.chain_len;
      cmd.tag.kind = LOAD_FINAL;
    end else if (pat.mode == MODE_ES) begin
      unique case (issue_step_r)
        2'd0: begin
          cmd.kind = CMD_SHIFT;
          cmd.strobes = run.chain_len;
          cmd.tag.kind = LOAD_V1;
        end
        2'd1: begin
          cmd.kind = CMD_UPDATE;
          cmd.tag.kind = LOAD_V1;
        end
        2'd2: begin
          cmd.kind = CMD_SHIFT;
          cmd.strobes = run.chain_len;
          cmd.tag.kind = LOAD_V2;
        end
        default: begin
          cmd.kind = CMD_CAPTURE;
          cmd.tag.kind = LOAD_V2;
        end
      endcase
    end else if (issue_step_r == 2'd0) begin
      cmd.kind = CMD_SHIFT;
      cmd.strobes = (pat.mode == MODE_LOS) ? run.chain_len - 1'b1 : run.chain_len;
    end else begin
      cmd.kind = CMD_CAPTURE;
      cmd.strobes = (pat.mode == MODE_LOS) ? CHAIN_LEN_W'(1) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_mode_r <= 1'b1;
      started_r <= 1'b0;
      busy_r <= 1'b0;
      run_cycle_r <= '0;
      aborted_r <= 1'b0;
      wait_cap_r <= 1'b1;
      issue_pattern_r <= '0;
      issue_step_r <= '0;
      issue_done_r <= 1'b0;
      end_count_r <= '0;
    end else begin
      if (start_now) begin
        started_r   <= 1'b1;
        busy_r      <= 1'b1;
        run_cycle_r <= '0;
      end else if (busy_r && run_cycle_r <= RUN_CYCLE_W'(RUN_CHECK_CYCLES)) begin
        run_cycle_r <= run_cycle_r + 1'b1;
      end

      if (run_start || cap_start) wait_cap_r <= 1'b0;
      if (cmd_valid && cmd_ready) begin
        if (issue_pattern_r == run.pattern_count) begin
          issue_done_r <= 1'b1;
        end else if (pattern_last_step) begin
          issue_pattern_r <= issue_pattern_r + 1'b1;
          issue_step_r <= '0;
          wait_cap_r <= !cap_start;
        end else begin
          issue_step_r <= issue_step_r + 1'b1;
        end
      end

      if (run_abort) aborted_r <= 1'b1;
      if (abort_done) busy_r <= 1'b0;

      // BUSY clears six cycles after the last strobe of the final unload
      if (final_last && !aborted_r && !run_abort) end_count_r <= 3'(RUN_END_DELAY - 1);
      else if (end_count_r != '0) end_count_r <= end_count_r - 1'b1;
      if (end_count_r == 3'd1 && !aborted_r) busy_r <= 1'b0;
    end
  end

  pl_lbist_clkctl #(
      .HOLD_LATCH_EN (1'b1),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_clkctl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (test_mode_r),
      .i_active_run  (run),
      .i_active_pat  (pat),
      .i_start_checking(busy_r && run_cycle_r < RUN_CYCLE_W'(RUN_CHECK_CYCLES)),
      .i_run_start   (run_start),
      .i_run_abort   (run_abort),
      .o_abort_done  (abort_done),
      .i_cmd_valid   (cmd_valid),
      .i_cmd         (cmd),
      .o_cmd_ready   (cmd_ready),
      .o_tm_active   (tm_active),
      .o_tm_ready    (tm_ready),
      .o_strobe      (strobe),
      .o_strobe_last (strobe_last),
      .o_strobe_index(strobe_index),
      .o_strobe_tag  (strobe_tag),
      .o_cap_start   (cap_start),
      .o_window_last (window_last),
      .o_clk_gate_en (clk_gate_en),
      .o_scan_en     (scan_en),
      .o_hold_update (hold_update)
  );

  // Distribution pipelines of the partition
  logic [NUM_DOMAINS-1:0] se_cell;
  logic [NUM_DOMAINS-1:0] hu_cell;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_pipe
    pl_lbist_dist_pipe #(
        .STAGES     (SE_PIPE_STAGES),
        .RESET_VALUE(1'b0)
    ) u_se_pipe (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (scan_en[d]),
        .o_q    (se_cell[d])
    );

    pl_lbist_dist_pipe #(
        .STAGES     (HU_PIPE_STAGES),
        .RESET_VALUE(1'b1)
    ) u_hu_pipe (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (hold_update[d]),
        .o_q    (hu_cell[d])
    );
  end

  // Cell-side bookkeeping per domain
  logic [NUM_DOMAINS-1:0] pulse;
  logic [NUM_DOMAINS-1:0] se_prev_r;
  logic [NUM_DOMAINS-1:0] hu_prev_r;
  logic [NUM_DOMAINS-1:0] se_fall;
  logic [NUM_DOMAINS-1:0] se_rise;
  logic [NUM_DOMAINS-1:0] hu_rise;
  logic [NUM_DOMAINS-1:0] shift_pulse;
  logic [NUM_DOMAINS-1:0] low_pulse;
  logic [NUM_DOMAINS-1:0] launch_pulse;
  logic [NUM_DOMAINS-1:0] hu_launch;
  logic [2:0] se_age_r[NUM_DOMAINS];
  logic [2:0] hu_age_r[NUM_DOMAINS];
  logic [2:0] se_age[NUM_DOMAINS];
  logic [2:0] hu_age[NUM_DOMAINS];
  logic [1:0] low_pulses_r[NUM_DOMAINS];
  logic [1:0] hu_rises_r[NUM_DOMAINS];
  logic [1:0] events_r[NUM_DOMAINS];
  logic [COUNT_W-1:0] shifts_r[NUM_DOMAINS];
  logic [COUNT_W-1:0] shifts_at_fall_r[NUM_DOMAINS];
  logic [COUNT_W-1:0] load_shifts;
  logic [NUM_DOMAINS-1:0] window_pulses_ok;
  logic [NUM_DOMAINS-1:0] window_spacing_ok;
  logic [NUM_DOMAINS-1:0] window_shifts_ok;
  logic [NUM_DOMAINS-1:0] window_ok;
  logic [NUM_DOMAINS-1:0] window_empty;
  logic [NUM_DOMAINS-1:0] event_judged;

  // Cycles since the launch pulse, the last shift and the hold-update rise, and the same
  // distances taken at the last low pulse and at the scan-enable fall
  logic [GAP_W-1:0] since_launch_r[NUM_DOMAINS];
  logic [GAP_W-1:0] since_shift_r[NUM_DOMAINS];
  logic [GAP_W-1:0] since_hu_rise_r[NUM_DOMAINS];
  logic [GAP_W-1:0] launch_gap_r[NUM_DOMAINS];
  logic [GAP_W-1:0] shift_gap_r[NUM_DOMAINS];
  logic [GAP_W-1:0] hu_rise_gap_r[NUM_DOMAINS];
  logic [GAP_W-1:0] fall_gap_r[NUM_DOMAINS];

  function automatic logic [GAP_W-1:0] gap_step(input logic [GAP_W-1:0] gap);
    return (gap == '1) ? gap : gap + 1'b1;
  endfunction

  assign pulse = clk_gate_en;
  assign se_fall = se_prev_r & ~se_cell;
  assign se_rise = ~se_prev_r & se_cell;
  assign hu_rise = ~hu_prev_r & hu_cell;
  assign shift_pulse = pulse & se_cell;
  assign low_pulse = pulse & ~se_cell;
  assign hu_launch = hu_rise & ~se_cell;
  assign load_shifts = (pat.mode == MODE_ES) ? COUNT_W'(2) * COUNT_W'(run.chain_len)
      : COUNT_W'(run.chain_len);

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      launch_pulse[d] = low_pulse[d] && (se_fall[d] || low_pulses_r[d] == '0);
      se_age[d] = (se_cell[d] != se_prev_r[d]) ? '0 : (se_age_r[d] == '1) ? '1 : se_age_r[d] + 1'b1;
      hu_age[d] = (hu_cell[d] != hu_prev_r[d]) ? '0 : (hu_age_r[d] == '1) ? '1 : hu_age_r[d] + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      se_prev_r <= '0;
      hu_prev_r <= ALL;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        se_age_r[d] <= '1;
        hu_age_r[d] <= '1;
        low_pulses_r[d] <= '0;
        hu_rises_r[d] <= '0;
        events_r[d] <= '0;
        shifts_r[d] <= '0;
        shifts_at_fall_r[d] <= '0;
        since_launch_r[d] <= '1;
        since_shift_r[d] <= '1;
        since_hu_rise_r[d] <= '1;
        launch_gap_r[d] <= '1;
        shift_gap_r[d] <= '1;
        hu_rise_gap_r[d] <= '1;
        fall_gap_r[d] <= '1;
      end
    end else begin
      se_prev_r <= se_cell;
      hu_prev_r <= hu_cell;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        se_age_r[d] <= se_age[d];
        hu_age_r[d] <= hu_age[d];
        if (se_rise[d] && started_r && events_r[d] != '1) events_r[d] <= events_r[d] + 1'b1;

        // Shifts of the loads before a capture event
        if (run_start) shifts_r[d] <= '0;
        else if (se_rise[d]) shifts_r[d] <= COUNT_W'(pulse[d]);
        else if (shift_pulse[d] && shifts_r[d] != '1) shifts_r[d] <= shifts_r[d] + 1'b1;

        since_launch_r[d] <= launch_pulse[d] ? GAP_W'(1) : gap_step(since_launch_r[d]);
        since_shift_r[d] <= shift_pulse[d] ? GAP_W'(1) : gap_step(since_shift_r[d]);
        since_hu_rise_r[d] <= hu_launch[d] ? GAP_W'(1) : gap_step(since_hu_rise_r[d]);

        // Pulses and hold-update rises while scan enable is low
        if (se_fall[d]) begin
          fall_gap_r[d] <= since_shift_r[d];
          shifts_at_fall_r[d] <= shifts_r[d];
          low_pulses_r[d] <= '0;
          hu_rises_r[d] <= '0;
        end
        if (low_pulse[d]) begin
          launch_gap_r[d] <= launch_pulse[d] ? '0 : since_launch_r[d];
          shift_gap_r[d] <= since_shift_r[d];
          hu_rise_gap_r[d] <= hu_launch[d] ? '0 : since_hu_rise_r[d];
          if (se_fall[d]) low_pulses_r[d] <= 2'd1;
          else if (low_pulses_r[d] != '1) low_pulses_r[d] <= low_pulses_r[d] + 1'b1;
        end
        if (hu_launch[d]) begin
          if (se_fall[d]) hu_rises_r[d] <= 2'd1;
          else if (hu_rises_r[d] != '1) hu_rises_r[d] <= hu_rises_r[d] + 1'b1;
        end
      end
    end
  end

  // Capture event of one domain, judged when its scan enable rises again
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      event_judged[d] = se_rise[d] && started_r;
      window_empty[d] = low_pulses_r[d] == '0 && hu_rises_r[d] == '0;
      window_shifts_ok[d] = shifts_at_fall_r[d] == load_shifts;
      unique case (pat.mode)
        MODE_LOC: begin
          window_pulses_ok[d]  = low_pulses_r[d] == 2'd2;
          window_spacing_ok[d] = launch_gap_r[d] == GAP_W'(spacing[d]);
        end
        MODE_LOS: begin
          window_pulses_ok[d]  = low_pulses_r[d] == 2'd1;
          window_spacing_ok[d] = shift_gap_r[d] == GAP_W'(spacing[d]) && fall_gap_r[d] == GAP_W'(1);
        end
        default: begin
          window_pulses_ok[d]  = low_pulses_r[d] == 2'd1 && hu_rises_r[d] == 2'd1;
          window_spacing_ok[d] = hu_rise_gap_r[d] == GAP_W'(spacing[d]) - 1'b1;
        end
      endcase
      window_ok[d] = window_pulses_ok[d] && window_spacing_ok[d] && window_shifts_ok[d];
    end
  end

  // Environment, one reset in the first cycle and one run after it
  always_ff @(posedge i_clk) begin
    if (init_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (!i_rst_n) begin
      m_config_legal : assume (cfg_legal);
    end
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      m_no_reset : assume (i_rst_n);
    end
  end
`endif

  // Properties
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always_ff @(posedge i_clk) begin
      if (!init_r && i_rst_n) begin
        if (CHECKS[0] && pulse[d]) begin
          a_se_settle : assert (6'(se_age[d]) >= se_settle);
          a_hu_settle : assert (6'(hu_age[d]) >= hu_settle);
        end
        if (CHECKS[0] && tm_active && pulse[d] && !pat.domain_en[d]) begin
          a_disabled_no_capture : assert (se_cell[d]);
        end
        if (CHECKS[0] && tm_active && pulse[d] && se_cell[d] && pat.mode == MODE_ES) begin
          a_opaque_in_shift : assert (!hu_cell[d]);
        end
        if (CHECKS[0] && pat.mode != MODE_ES) begin
          a_hold_high : assert (hu_cell[d]);
        end
        if (CHECKS[1] && event_judged[d]) begin
          a_event_enabled : assert (pat.domain_en[d]);
          a_event_pulses : assert (window_pulses_ok[d] || (aborted_r && window_empty[d]));
        end
        if (CHECKS[1] && event_judged[d] && window_pulses_ok[d]) begin
          a_event_spacing : assert (window_spacing_ok[d]);
          a_event_shifts : assert (window_shifts_ok[d]);
        end
      end
    end
  end

`ifndef FORMAL
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_sva
    logic first_low_pulse;
    logic los_launch_r;

    assign first_low_pulse = pulse[d] && !se_cell[d] && (se_fall[d] || low_pulses_r[d] == '0);

    always_ff @(posedge i_clk) los_launch_r <= pulse[d] && se_cell[d];

    for (genvar k = 0; k < 7; k++) begin : g_settle
      a_se_settle_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
          se_cell[d] != se_prev_r[d] && 6'(k) < se_settle |-> ##k !pulse[d]);
      a_hu_settle_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
          hu_cell[d] != hu_prev_r[d] && 6'(k) < hu_settle |-> ##k !pulse[d]);
    end

    for (genvar p = 1; p <= 4; p++) begin : g_spacing
      a_loc_capture_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
          started_r && pat.mode == MODE_LOC && pat.domain_en[d] && spacing[d] == 4'(p) && first_low_pulse
          |-> ##p (pulse[d] && !se_cell[d]));
      a_los_capture_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
          started_r && pat.mode == MODE_LOS && pat.domain_en[d] && spacing[d] == 4'(p) && se_fall[d]
          && los_launch_r |-> ##(p - 1) (pulse[d] && !se_cell[d]));
      a_es_capture_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
          started_r && pat.mode == MODE_ES && pat.domain_en[d] && spacing[d] == 4'(p) && hu_rise[d]
          && !se_cell[d] |-> ##(p - 1) (pulse[d] && !se_cell[d]));
      if (p > 1) begin : g_gap
        a_loc_gap_sva :
        assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
            started_r && pat.mode == MODE_LOC && pat.domain_en[d] && spacing[d] == 4'(p) && first_low_pulse
            |=> !pulse[d] [* (p - 1)]);
      end
    end

    a_disabled_no_capture_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        tm_active && pulse[d] && !pat.domain_en[d] |-> se_cell[d]);
    a_opaque_in_shift_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        tm_active && pulse[d] && se_cell[d] && pat.mode == MODE_ES |-> !hu_cell[d]);
    a_hold_high_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        pat.mode != MODE_ES |-> hu_cell[d]);
    a_event_enabled_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        event_judged[d] |-> pat.domain_en[d]);
    a_event_pulses_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        event_judged[d] |-> window_pulses_ok[d] || (aborted_r && window_empty[d]));
    a_event_spacing_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        event_judged[d] && window_pulses_ok[d] |-> window_spacing_ok[d]);
    a_event_shifts_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r)
        event_judged[d] && window_pulses_ok[d] |-> window_shifts_ok[d]);
  end
`endif

  // Strengthening invariants. They tie the state of the sequencer model, the engines and the
  // bookkeeping above to the position of the gate engine in the run, so that induction needs only
  // a few cycles of history. Each one is an assertion like the properties and is proved with them.
  localparam int unsigned AGE_W = CLK_AGE_W;
  localparam int unsigned LEAD = (SE_PIPE_STAGES > HU_PIPE_STAGES) ? SE_PIPE_STAGES
      : HU_PIPE_STAGES;
  localparam int unsigned INDEX_W = CHAIN_LEN_W + DIV_W;

  // Encodings of the lead engine and abort states, which are local to their modules
  localparam logic [1:0] LEAD_IDLE = 2'd0;
  localparam logic [1:0] LEAD_PROLOGUE = 2'd1;
  localparam logic [1:0] LEAD_SHIFT = 2'd2;
  localparam logic [1:0] LEAD_CAPTURE = 2'd3;
  localparam logic [1:0] ABORT_NONE = 2'd0;
  localparam logic [1:0] ABORT_WAIT = 2'd1;
  localparam logic [1:0] ABORT_SETTLE = 2'd2;
  localparam logic [1:0] ABORT_UNUSED = 2'd3;

  // Events of a pattern: its first load (the only load in LOC and LOS, V1 in ES), the V2 load,
  // the capture event and the final unload
  localparam logic [1:0] EVENT_LOAD = 2'd0;
  localparam logic [1:0] EVENT_V2 = 2'd1;
  localparam logic [1:0] EVENT_CAPTURE = 2'd2;
  localparam logic [1:0] EVENT_FINAL = 2'd3;

  function automatic logic [1:0] event_code(input clk_cmd_t event_cmd);
    if (event_cmd.kind == CMD_CAPTURE) return EVENT_CAPTURE;
    unique case (event_cmd.tag.kind)
      LOAD_V2: return EVENT_V2;
      LOAD_FINAL: return EVENT_FINAL;
      default: return EVENT_LOAD;
    endcase
  endfunction

  function automatic logic [1:0] lead_state_of(input logic [1:0] code);
    return (code == EVENT_CAPTURE) ? LEAD_CAPTURE : LEAD_SHIFT;
  endfunction

  // Engine state, seen through the hierarchy
  clk_tm_state_e          tm_state;
  logic [1:0]             abort_state;
  clk_gate_state_e        gate_state;
  logic [AGE_W-1:0]       gate_age;
  logic [DIV_W-1:0]       gate_phase;
  logic [CHAIN_LEN_W-1:0] gate_index;
  clk_event_t             current_event;
  clk_event_t             slot_event;
  logic                   slot_valid;
  logic [1:0]             lead_state;
  logic [AGE_W-1:0]       lead_age;
  logic [1:0]             lead_ahead;
  logic [NUM_DOMAINS-1:0] line_se;
  logic [NUM_DOMAINS-1:0] line_hu;

  assign tm_state = u_clkctl.u_ctrl.tm_state_r;
  assign abort_state = u_clkctl.u_ctrl.abort_state_r;
  assign gate_state = u_clkctl.u_gate.gate_state_r;
  assign gate_age = u_clkctl.u_gate.gate_age_r;
  assign gate_phase = u_clkctl.u_gate.gate_phase_r;
  assign gate_index = u_clkctl.u_gate.gate_index_r;
  assign current_event = u_clkctl.current;
  assign slot_event = u_clkctl.slot;
  assign slot_valid = u_clkctl.u_gate.slot_valid_r;
  assign lead_state = u_clkctl.u_lead.lead_state_r;
  assign lead_age = u_clkctl.u_lead.lead_age_r;
  assign lead_ahead = u_clkctl.u_lead.lead_ahead_r;
  assign line_se = u_clkctl.u_lead.line_se_r[0];
  assign line_hu = u_clkctl.u_lead.line_hu_r[0];

  // Timeline of the configuration, in event ages as the interface specification gives it
  logic [AGE_W-1:0] age_divider;
  logic [AGE_W-1:0] age_window;
  logic [AGE_W-1:0] fill_cycle;
  logic [AGE_W-1:0] first_pulse;
  logic [AGE_W-1:0] load_mark;
  logic [AGE_W-1:0] los_mark;
  logic [AGE_W-1:0] update_gap;
  logic [AGE_W-1:0] capture_mark;
  logic [AGE_W-1:0] capture_last;
  logic [AGE_W-1:0] window_end;
  logic [AGE_W-1:0] settle_max;
  logic [AGE_W-1:0] hu_fall_age;
  clk_cmd_t         event_base;
  clk_event_t       expect_load;
  clk_event_t       expect_v1;
  clk_event_t       expect_v2;
  clk_event_t       expect_capture;
  clk_event_t       expect_final;

  always_comb begin
    age_divider = AGE_W'(pat.divider);
    age_window = AGE_W'(sched.window);
    settle_max = AGE_W'(6'(max6(se_settle, hu_settle)));
    fill_cycle = run.topup_en ? AGE_W'(RUN_FIRST_PULSE_TOPUP) : AGE_W'(RUN_FIRST_PULSE);
    first_pulse = fill_cycle + ((pat.mode == MODE_ES) ? AGE_W'(pat.hu_settle) : '0);
    // Prologue age of the gate engine in which hold update falls at the cells in ES
    hu_fall_age = fill_cycle - AGE_W'(RUN_CHECK_CYCLES + 1);
    load_mark = (AGE_W'(run.chain_len) - 1'b1) * age_divider;
    los_mark = (AGE_W'(run.chain_len) - AGE_W'(2)) * age_divider;
    update_gap = (AGE_W'(pat.hu_settle) + AGE_W'(2) > age_divider) ?
        AGE_W'(pat.hu_settle) + AGE_W'(2) - age_divider : '0;
    capture_mark = (pat.mode == MODE_LOS || AGE_W'(pat.se_settle) + 1'b1 <= age_divider) ? '0
        : AGE_W'(pat.se_settle) + 1'b1 - age_divider;
    window_end = capture_mark + age_window - 1'b1;
    unique case (pat.mode)
      MODE_LOS: begin
        capture_last = ((age_window + AGE_W'(pat.se_settle) > age_divider) ?
            age_window + AGE_W'(pat.se_settle) : age_divider) - 1'b1;
      end
      MODE_ES: capture_last = capture_mark + age_window + settle_max - 1'b1;
      default: capture_last = capture_mark + age_window + AGE_W'(pat.se_settle) - 1'b1;
    endcase

    event_base = '0;
    event_base.divider = pat.divider;
    event_base.mode = pat.mode;
    event_base.domain_en = pat.domain_en;
    event_base.spacing_m1 = pat.spacing_m1;
    event_base.launch_offset = sched.launch_offset;
    event_base.window = sched.window;
    event_base.se_settle = pat.se_settle;
    event_base.hu_settle = pat.hu_settle;

    expect_load.cmd = event_base;
    expect_load.cmd.kind = CMD_SHIFT;
    expect_load.cmd.tag.kind = LOAD_PATTERN;
    expect_load.cmd.strobes = (pat.mode == MODE_LOS) ? run.chain_len - 1'b1 : run.chain_len;
    expect_load.mark = (pat.mode == MODE_LOS) ? los_mark : load_mark;
    expect_load.last = expect_load.mark + age_divider - 1'b1;

    expect_v1.cmd = event_base;
    expect_v1.cmd.kind = CMD_SHIFT;
    expect_v1.cmd.tag.kind = LOAD_V1;
    expect_v1.cmd.strobes = run.chain_len;
    expect_v1.mark = load_mark;
    expect_v1.last = load_mark + age_divider - 1'b1 + update_gap;

    expect_v2 = expect_v1;
    expect_v2.cmd.tag.kind = LOAD_V2;
    expect_v2.last = load_mark + age_divider - 1'b1;

    expect_final = expect_v2;
    expect_final.cmd.tag.kind = LOAD_FINAL;

    expect_capture.cmd = event_base;
    expect_capture.cmd.kind = CMD_CAPTURE;
    expect_capture.cmd.tag.kind = (pat.mode == MODE_ES) ? LOAD_V2 : LOAD_PATTERN;
    expect_capture.cmd.strobes = (pat.mode == MODE_LOS) ? CHAIN_LEN_W'(1) : '0;
    expect_capture.mark = capture_mark;
    expect_capture.last = capture_last;
  end

  // An event is one of those of the mode, with its own mark and last age
  function automatic logic event_known(input clk_event_t value, input logic enhanced,
                                       input clk_event_t load, input clk_event_t v1,
                                       input clk_event_t v2, input clk_event_t capture,
                                       input clk_event_t final_load);
    if (enhanced) return value == v1 || value == v2 || value == capture || value == final_load;
    return value == load || value == capture || value == final_load;
  endfunction

  // Event that follows another one in a run
  function automatic logic event_follows(input logic [1:0] earlier, input logic [1:0] later,
                                         input logic enhanced);
    unique case (earlier)
      EVENT_LOAD: return later == (enhanced ? EVENT_V2 : EVENT_CAPTURE);
      EVENT_V2: return later == EVENT_CAPTURE;
      EVENT_CAPTURE: return later == EVENT_LOAD || later == EVENT_FINAL;
      default: return 1'b0;
    endcase
  endfunction

  logic       es_mode;
  logic [1:0] current_code;
  logic [1:0] slot_code;
  logic       current_ok;
  logic       slot_ok;
  logic       gate_running;
  logic       in_run;
  logic [1:0] issued_code;
  logic       issued_any;

  assign es_mode = pat.mode == MODE_ES;
  assign current_code = event_code(current_event.cmd);
  assign slot_code = event_code(slot_event.cmd);
  assign current_ok = event_known(
      current_event, es_mode, expect_load, expect_v1, expect_v2, expect_capture, expect_final
  );
  assign slot_ok = event_known(
      slot_event, es_mode, expect_load, expect_v1, expect_v2, expect_capture, expect_final
  );
  assign gate_running = gate_state == G_SHIFT || gate_state == G_CAPTURE;
  // An abort in the last cycle of BUSY still drains in the controller after BUSY has cleared
  assign in_run = started_r && run_cycle_r > RUN_CYCLE_W'(RUN_CHECK_CYCLES)
      && (busy_r || abort_state != ABORT_NONE);

  // Last stored command that the sequencer model has issued
  always_comb begin
    issued_any = issue_done_r || issue_pattern_r != '0 || issue_step_r != '0;
    if (issue_done_r) issued_code = EVENT_FINAL;
    else if (issue_step_r == 2'd0) issued_code = EVENT_CAPTURE;
    else if (es_mode && issue_step_r == 2'd3) issued_code = EVENT_V2;
    else issued_code = EVENT_LOAD;
  end

  // Position of the lead engine, LEAD cycles ahead of the gate engine
  logic [AGE_W-1:0] gate_left;
  logic [1:0]       next_code;
  logic             lead_ok;
  logic             epoch_split;

  assign gate_left = current_event.last - gate_age;
  always_comb begin
    if (slot_valid) next_code = slot_code;
    else if (current_code == EVENT_LOAD && es_mode) next_code = EVENT_V2;
    else if (current_code == EVENT_CAPTURE) next_code = EVENT_LOAD;
    else next_code = EVENT_CAPTURE;

    lead_ok = 1'b1;
    unique case (gate_state)
      G_PROLOGUE: begin
        if (gate_age + AGE_W'(LEAD) <= u_clkctl.u_gate.gate_prologue_last_r) begin
          lead_ok = lead_state == LEAD_PROLOGUE && lead_age == gate_age && lead_ahead == 2'd0;
        end else begin
          lead_ok = lead_state == LEAD_SHIFT && lead_ahead == 2'd1
              && lead_age + u_clkctl.u_gate.gate_prologue_last_r + 1'b1 == gate_age + AGE_W'(LEAD);
        end
      end
      G_SHIFT, G_CAPTURE: begin
        if (gate_left >= AGE_W'(LEAD)) begin
          lead_ok = lead_state == lead_state_of(current_code) && lead_ahead == 2'd0
              && lead_age == gate_age + AGE_W'(LEAD);
        end else begin
          lead_ok = lead_ahead == 2'd1 && lead_age + gate_left + 1'b1 == AGE_W'(LEAD)
              && lead_state == ((current_code == EVENT_FINAL) ? LEAD_IDLE
              : lead_state_of(next_code));
        end
      end
      // The lead leaves the final unload only while the gate engine still shifts it, and
      // otherwise stays in it until the run ends
      G_TAIL: begin
        if (current_event.mark + AGE_W'(LEAD) < current_event.last) begin
          lead_ok = lead_state == LEAD_SHIFT && lead_ahead == 2'd0
              && lead_age == gate_age + AGE_W'(LEAD);
        end else begin
          lead_ok = lead_state == LEAD_IDLE && lead_ahead == 2'd1;
        end
      end
      default: lead_ok = lead_state == LEAD_IDLE;
    endcase

    // The lead has passed the end of the window that the gate engine is still in
    epoch_split = gate_state == G_CAPTURE && gate_age <= window_end
        && gate_age + AGE_W'(LEAD) > window_end;
  end

  // Scan enable and hold update at the cells for a position in the run. The lead engine records
  // the value of its own position, which reaches the cells when the gate engine gets there, so
  // one table gives the line and each stage of the distribution pipelines. Positions are the lead
  // engine's, the gate engine's, the one before and the one after it, and the one before it as
  // seen from the first load of a run, which follows the prologue instead of a capture event.
  localparam int unsigned POSITIONS = 5;
  localparam int unsigned AT_LEAD = 0;
  localparam int unsigned AT_PREVIOUS = 1;
  localparam int unsigned AT_GATE = 2;
  localparam int unsigned AT_NEXT = 3;
  localparam int unsigned AT_FIRST_PREVIOUS = 4;

  clk_event_t             lead_event;
  logic                   lead_known;
  logic [NUM_DOMAINS-1:0] enabled;
  logic [1:0]             previous_code;
  clk_event_t             next_event;
  clk_event_t             previous_event;
  logic [1:0]             position_state [POSITIONS];
  logic                   position_known [POSITIONS];
  clk_event_t             position_event [POSITIONS];
  logic [AGE_W-1:0]       position_age   [POSITIONS];
  logic [NUM_DOMAINS-1:0] expect_se      [POSITIONS];
  logic [NUM_DOMAINS-1:0] expect_hu      [POSITIONS];
  logic [POSITIONS-1:0]   abort_forced;

  assign enabled = pat.domain_en;
  assign lead_event = (lead_ahead == 2'd0) ? current_event : slot_event;
  assign lead_known = lead_ahead == 2'd0 || slot_valid;

  function automatic clk_event_t event_of(input logic [1:0] code, input logic enhanced,
                                          input clk_event_t load, input clk_event_t v1,
                                          input clk_event_t v2, input clk_event_t capture,
                                          input clk_event_t final_load);
    unique case (code)
      EVENT_LOAD: return enhanced ? v1 : load;
      EVENT_V2: return v2;
      EVENT_CAPTURE: return capture;
      default: return final_load;
    endcase
  endfunction

  always_comb begin
    unique case (current_code)
      EVENT_CAPTURE: previous_code = es_mode ? EVENT_V2 : EVENT_LOAD;
      EVENT_V2: previous_code = EVENT_LOAD;
      default: previous_code = EVENT_CAPTURE;
    endcase
    next_event = slot_valid ? slot_event : event_of(
        next_code, es_mode, expect_load, expect_v1, expect_v2, expect_capture, expect_final
    );
    previous_event = event_of(
        previous_code, es_mode, expect_load, expect_v1, expect_v2, expect_capture, expect_final
    );

    for (int i = 0; i < POSITIONS; i++) begin
      position_state[i] = LEAD_IDLE;
      position_known[i] = 1'b1;
      position_event[i] = current_event;
      position_age[i] = gate_age;
    end

    // The lead engine's prologue is LEAD cycles shorter, so its prologue ages move up by LEAD
    position_state[AT_LEAD] = lead_state;
    position_known[AT_LEAD] = lead_known;
    position_event[AT_LEAD] = lead_event;
    position_age[AT_LEAD] = (lead_state == LEAD_PROLOGUE) ? lead_age + AGE_W'(LEAD) : lead_age;

    unique case (gate_state)
      G_PROLOGUE: begin
        position_state[AT_GATE] = LEAD_PROLOGUE;
        position_state[AT_PREVIOUS] = (gate_age == '0) ? LEAD_IDLE : LEAD_PROLOGUE;
        position_age[AT_PREVIOUS] = gate_age - 1'b1;
        if (gate_age < u_clkctl.u_gate.gate_prologue_last_r) begin
          position_state[AT_NEXT] = LEAD_PROLOGUE;
          position_age[AT_NEXT] = gate_age + 1'b1;
        end else begin
          position_state[AT_NEXT] = LEAD_SHIFT;
          position_event[AT_NEXT] = slot_valid ? slot_event : event_of(
              EVENT_LOAD, es_mode, expect_load, expect_v1, expect_v2, expect_capture, expect_final
          );
          position_age[AT_NEXT] = '0;
        end
      end
      G_SHIFT, G_CAPTURE, G_TAIL: begin
        position_state[AT_GATE] = lead_state_of(current_code);
        position_state[AT_NEXT] = lead_state_of(current_code);
        position_age[AT_NEXT] = gate_age + 1'b1;
        if (current_code != EVENT_FINAL && gate_age == current_event.last) begin
          position_state[AT_NEXT] = lead_state_of(next_code);
          position_event[AT_NEXT] = next_event;
          position_age[AT_NEXT] = '0;
        end
        position_state[AT_PREVIOUS] = lead_state_of(current_code);
        position_age[AT_PREVIOUS] = gate_age - 1'b1;
        if (gate_age == '0) begin
          position_state[AT_PREVIOUS] = lead_state_of(previous_code);
          position_event[AT_PREVIOUS] = previous_event;
          position_age[AT_PREVIOUS] = previous_event.last;
        end
      end
      default: ;
    endcase
    position_state[AT_FIRST_PREVIOUS] = position_state[AT_PREVIOUS];
    position_event[AT_FIRST_PREVIOUS] = position_event[AT_PREVIOUS];
    position_age[AT_FIRST_PREVIOUS] = position_age[AT_PREVIOUS];
    if (gate_state == G_SHIFT && current_code == EVENT_LOAD && gate_age == '0) begin
      position_state[AT_FIRST_PREVIOUS] = LEAD_PROLOGUE;
      position_age[AT_FIRST_PREVIOUS] = u_clkctl.u_gate.gate_prologue_last_r;
    end

    for (int i = 0; i < POSITIONS; i++) begin
      logic [AGE_W-1:0] age;
      logic [AGE_W-1:0] mark;
      logic [AGE_W-1:0] position_window_end;
      age = position_age[i];
      mark = position_event[i].mark;
      position_window_end = mark + age_window - 1'b1;
      expect_se[i] = ALL;
      expect_hu[i] = ALL;
      abort_forced[i] = 1'b0;
      unique case (position_state[i])
        LEAD_PROLOGUE: if (es_mode && age >= hu_fall_age) expect_hu[i] = '0;
        LEAD_SHIFT: begin
          if (es_mode) expect_hu[i] = '0;
          if (position_known[i]) begin
            unique case (event_code(position_event[i].cmd))
              EVENT_LOAD: begin
                if (pat.mode == MODE_LOC && age > mark) expect_se[i] = ALL & ~enabled;
                if (es_mode && age == mark + 1'b1) expect_hu[i] = ALL;
              end
              EVENT_V2: if (age > mark) expect_se[i] = ALL & ~enabled;
              default: if (es_mode && age > mark) expect_hu[i] = ALL;
            endcase
          end
        end
        LEAD_CAPTURE: begin
          if (es_mode) expect_hu[i] = '0;
          for (int d = 0; d < NUM_DOMAINS; d++) begin
            if (enabled[d] && age <= position_window_end) begin
              unique case (pat.mode)
                MODE_LOC: expect_se[i][d] = 1'b0;
                MODE_LOS: expect_se[i][d] = age <= AGE_W'(sched.launch_offset[d]);
                default: begin
                  expect_se[i][d] = 1'b0;
                  expect_hu[i][d] = age > mark + AGE_W'(sched.launch_offset[d]);
                end
              endcase
            end
          end
        end
        default: ;
      endcase
      // After a committed abort the lead engine sets both high past the window, but values it
      // recorded before the abort may still come first
      abort_forced[i] = aborted_r && !(position_state[i] == LEAD_CAPTURE
          && age <= position_window_end);
    end
  end

  // First stage of the distribution pipelines, which the cells see in the next cycle
  logic [NUM_DOMAINS-1:0] se_next;
  logic [NUM_DOMAINS-1:0] hu_next;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_pipe_first
    assign se_next[d] = g_pipe[d].u_se_pipe.stage_r[0];
    assign hu_next[d] = g_pipe[d].u_hu_pipe.stage_r[0];
  end

  function automatic logic cells_match(input logic [NUM_DOMAINS-1:0] value,
                                       input logic [NUM_DOMAINS-1:0] expected,
                                       input logic forced);
    return value == expected || (forced && value == {NUM_DOMAINS{1'b1}});
  endfunction

  // Shift pulses counted since the rise of scan enable, per enabled domain
  logic [COUNT_W-1:0] len_count;
  logic [COUNT_W-1:0] expect_shifts [NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] shifts_known;
  logic [NUM_DOMAINS-1:0] fall_known;

  assign len_count = COUNT_W'(run.chain_len);
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      expect_shifts[d] = '0;
      shifts_known[d] = 1'b0;
      fall_known[d] = 1'b0;
      if (gate_state == G_PROLOGUE) begin
        shifts_known[d] = 1'b1;
      end else if (enabled[d] && gate_state == G_SHIFT && current_code != EVENT_FINAL) begin
        shifts_known[d] = se_prev_r[d] || gate_age != '0;
        expect_shifts[d] = ((current_code == EVENT_V2) ? len_count : '0) + COUNT_W'(gate_index);
        fall_known[d] = gate_age > current_event.mark + 1'b1 && (current_code == EVENT_V2
            || (pat.mode == MODE_LOC && current_code == EVENT_LOAD));
      end else if (enabled[d] && gate_state == G_CAPTURE) begin
        shifts_known[d] = 1'b1;
        if (gate_age <= window_end + 1'b1) begin
          unique case (pat.mode)
            MODE_LOS: begin
              expect_shifts[d] = len_count - ((gate_age <= AGE_W'(sched.launch_offset[d])) ?
                  COUNT_W'(1) : '0);
              fall_known[d] = gate_age > AGE_W'(sched.launch_offset[d]) + 1'b1;
            end
            default: begin
              expect_shifts[d] = load_shifts;
              fall_known[d] = gate_age != '0;
            end
          endcase
        end
      end
    end
  end

  // Cycles since scan enable of the enabled domains fell at the cells before the capture window
  // that the gate engine is in or heads for, in LOC and ES. In LOS each domain falls on its own.
  logic [AGE_W-1:0] since_fall;
  logic             fall_seen;
  logic [AGE_W-1:0] window_start;

  assign window_start = age_divider + capture_mark - 1'b1;
  always_comb begin
    since_fall = '0;
    fall_seen  = 1'b0;
    if (gate_state == G_CAPTURE && gate_age <= window_end + 1'b1) begin
      since_fall = gate_age + age_divider - 1'b1;
      fall_seen  = since_fall != '0;
    end else if (gate_state == G_SHIFT && gate_age > current_event.mark + 1'b1
        && ((pat.mode == MODE_LOC && current_code == EVENT_LOAD) || current_code == EVENT_V2)) begin
      since_fall = gate_age - current_event.mark - 1'b1;
      fall_seen  = 1'b1;
    end
    if (pat.mode == MODE_LOS) fall_seen = 1'b0;
  end

  // Window bookkeeping of each enabled domain at the position of the gate engine
  logic [NUM_DOMAINS-1:0] window_known;
  logic [NUM_DOMAINS-1:0] window_counts_ok;

  function automatic logic [GAP_W-1:0] gap_of(input logic [AGE_W-1:0] cycles);
    return (cycles >= AGE_W'(7)) ? '1 : GAP_W'(cycles);
  endfunction

  always_comb begin
    logic [AGE_W-1:0] launch_at;
    logic [AGE_W-1:0] capture_at;
    logic [AGE_W-1:0] offset;
    logic [AGE_W-1:0] gap;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      offset = AGE_W'(sched.launch_offset[d]);
      gap = AGE_W'(spacing[d]);
      window_known[d] = 1'b0;
      window_counts_ok[d] = 1'b1;
      if (pat.mode == MODE_LOS) begin
        launch_at = offset;
        capture_at = offset + gap;
        window_known[d] = gate_state == G_CAPTURE && gate_age > offset + 1'b1
            && gate_age <= age_window;
        window_counts_ok[d] = hu_rises_r[d] == '0 && fall_gap_r[d] == GAP_W'(1)
            && low_pulses_r[d] == 2'(gate_age > capture_at)
            && since_shift_r[d] == gap_of(gate_age - launch_at)
            && (gate_age <= capture_at || shift_gap_r[d] == GAP_W'(gap));
      end else begin
        launch_at = window_start + offset;
        capture_at = launch_at + gap;
        window_known[d] = fall_seen && since_fall <= window_start + age_window;
        if (es_mode) begin
          window_counts_ok[d] = low_pulses_r[d] == 2'(since_fall > capture_at)
              && hu_rises_r[d] == 2'(since_fall > launch_at + 1'b1)
              && (since_fall <= launch_at + 1'b1
              || since_hu_rise_r[d] == gap_of(since_fall - launch_at - 1'b1))
              && (since_fall <= capture_at || hu_rise_gap_r[d] == GAP_W'(gap - 1'b1));
        end else begin
          window_counts_ok[d] = hu_rises_r[d] == '0
              && low_pulses_r[d] == 2'(since_fall > launch_at) + 2'(since_fall > capture_at)
              && (since_fall <= launch_at
              || since_launch_r[d] == gap_of(since_fall - launch_at))
              && (since_fall <= launch_at
              || launch_gap_r[d] == ((since_fall > capture_at) ? GAP_W'(gap) : '0));
        end
      end
    end
  end

  // Cycles since scan enable and hold update last changed at the cells, from the position of the
  // gate engine. A first pattern has no earlier window, so its real count is larger, and the
  // assertion takes these as lower bounds. Zero marks the cycle of a change.
  localparam logic [AGE_W-1:0] AGE_STABLE = AGE_W'(8);

  logic [AGE_W-1:0] se_since [NUM_DOMAINS];
  logic [AGE_W-1:0] hu_since [NUM_DOMAINS];
  logic             since_known;
  logic [AGE_W-1:0] after_window;
  logic [AGE_W-1:0] update_end;
  logic [AGE_W-1:0] entry_elapsed;

  assign after_window = capture_last - window_end;
  assign update_end = expect_v1.last - load_mark - 1'b1;

  always_comb begin
    logic [AGE_W-1:0] age;
    logic [AGE_W-1:0] mark;
    logic [AGE_W-1:0] offset;
    age = gate_age;
    mark = current_event.mark;
    since_known = 1'b0;
    entry_elapsed = '0;
    if (!started_r && tm_state == TM_ENTER) begin
      since_known = 1'b1;
      entry_elapsed = AGE_W'(LEAD) + settle_max - AGE_W'(u_clkctl.u_ctrl.tm_count_r);
    end else if (!started_r && tm_state == TM_ON) begin
      since_known = 1'b1;
      entry_elapsed = AGE_W'(LEAD) + settle_max;
    end else if (started_r && busy_r && run_cycle_r <= RUN_CYCLE_W'(RUN_CHECK_CYCLES)) begin
      since_known = 1'b1;
      entry_elapsed = AGE_W'(LEAD) + settle_max + 1'b1 + AGE_W'(run_cycle_r);
    end else if (in_run && gate_state == G_PROLOGUE) begin
      since_known = 1'b1;
      entry_elapsed = AGE_W'(LEAD) + settle_max + AGE_W'(RUN_CHECK_CYCLES + 2) + age;
    end else if (in_run && (gate_running || gate_state == G_TAIL)) begin
      since_known = 1'b1;
    end

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      offset = AGE_W'(sched.launch_offset[d]);
      se_since[d] = AGE_STABLE;
      hu_since[d] = AGE_STABLE;
      if (gate_state == G_IDLE || gate_state == G_PROLOGUE) begin
        // Scan enable rises at the cells two cycles into the test-mode entry
        if (entry_elapsed >= AGE_W'(2)) se_since[d] = entry_elapsed - AGE_W'(2);
        if (es_mode && gate_state == G_PROLOGUE && age > hu_fall_age) begin
          hu_since[d] = age - hu_fall_age;
        end
      end else if (current_code == EVENT_FINAL) begin
        se_since[d] = age + after_window;
        if (es_mode) begin
          if (age <= mark) hu_since[d] = age + after_window;
          else hu_since[d] = age - mark - 1'b1;
        end
      end else if (current_code == EVENT_LOAD) begin
        if (enabled[d]) begin
          if (pat.mode == MODE_LOC && age > mark) se_since[d] = age - mark - 1'b1;
          else se_since[d] = age + after_window;
        end
        if (es_mode) begin
          if (age <= mark) hu_since[d] = age + AGE_W'(pat.hu_settle);
          else if (age <= mark + AGE_W'(2)) hu_since[d] = '0;
          else hu_since[d] = age - mark - AGE_W'(2);
        end
      end else if (current_code == EVENT_V2) begin
        if (enabled[d]) begin
          if (age <= mark) se_since[d] = expect_v1.last + 1'b1 + age + after_window;
          else se_since[d] = age - mark - 1'b1;
        end
        hu_since[d] = update_end + age;
      end else begin
        if (enabled[d]) begin
          if (age > window_end) se_since[d] = age - window_end - 1'b1;
          else if (pat.mode != MODE_LOS) se_since[d] = age + age_divider - 1'b1;
          else if (age > offset) se_since[d] = age - offset - 1'b1;
          else se_since[d] = expect_load.last + 1'b1 + age + after_window;
        end
        if (es_mode) begin
          hu_since[d] = expect_v2.last + 1'b1 + update_end + age;
          if (enabled[d] && age > window_end) hu_since[d] = age - window_end - 1'b1;
          else if (enabled[d] && age > mark + offset) hu_since[d] = age - mark - offset - 1'b1;
        end
      end
    end
  end

  // Ages as the reset leaves them, which hold in the one cycle of TM_OFF after it
  logic ages_reset;

  always_comb begin
    ages_reset = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (se_age_r[d] != '1 || hu_age_r[d] != '1) ages_reset = 1'b0;
    end
  end

  function automatic logic [GAP_W-1:0] age_bound(input logic [AGE_W-1:0] since);
    return (since == '0) ? '0 : gap_of(since - 1'b1);
  endfunction

  // Invariants
  logic [INDEX_W-1:0] index_span;
  logic [INDEX_W-1:0] load_span;

  assign index_span = INDEX_W'(gate_index) * INDEX_W'(pat.divider);
  assign load_span = INDEX_W'(current_event.cmd.strobes) * INDEX_W'(pat.divider);

  // Helpers of the invariants
  logic             before_run;
  logic             gate_placed;
  logic             hu_fall_pending;
  logic [AGE_W-1:0] hu_fall_left;

  assign before_run = busy_r && run_cycle_r <= RUN_CYCLE_W'(RUN_CHECK_CYCLES);
  assign gate_placed = gate_running || gate_state == G_PROLOGUE || gate_state == G_TAIL;
  assign hu_fall_pending = lead_age + AGE_W'(LEAD + 5) <= fill_cycle;
  assign hu_fall_left = fill_cycle - AGE_W'(LEAD + 5) - lead_age;

  // Invariant expressions, each asserted below for the proofs and as a concurrent twin in
  // simulation
  logic inv_cfg_legal;
  logic inv_seq_bounds;
  logic inv_seq_idle;
  logic inv_seq_wait;
  logic inv_tm_entry;
  logic inv_tm_state;
  logic inv_tm_lines;
  logic inv_abort_state;
  logic inv_outside_run;
  logic inv_stop_aborted;
  logic inv_slot_event;
  logic inv_current_event;
  logic inv_no_wait;
  logic inv_final_strobe;
  logic inv_slot_issued;
  logic inv_current_issued;
  logic inv_slot_follows;
  logic inv_slot_filled;
  logic inv_final_alone;
  logic inv_prologue_slot;
  logic inv_gate_busy;
  logic inv_abort_gate;
  logic inv_abort_lead;
  logic inv_abort_drain;
  logic inv_gate_age;
  logic inv_gate_prologue;
  logic inv_gate_final;
  logic inv_gate_phase;
  logic inv_gate_stop;
  logic inv_gate_tail;
  logic inv_gate_flags;
  logic inv_es_commit;
  logic inv_lead_offset;
  logic inv_lead_epoch;
  logic inv_lead_prologue;
  logic inv_lead_hu_fall;
  logic inv_lead_known;
  logic inv_line_se;
  logic inv_line_hu;
  logic inv_line_tag;
  logic inv_cells_entry;
  logic inv_cells_after;
  logic inv_cells_abort;
  logic inv_cells_se;
  logic inv_cells_hu;

  assign inv_cfg_legal = cfg_legal;
  assign inv_seq_bounds = test_mode_r && run_cycle_r <= RUN_CYCLE_W'(RUN_CHECK_CYCLES + 1)
      && issue_pattern_r <= run.pattern_count
      && (!issue_done_r || issue_pattern_r == run.pattern_count)
      && (issue_pattern_r != run.pattern_count || issue_step_r == '0)
      && (es_mode || issue_step_r <= 2'd1);
  assign inv_seq_idle = (started_r || (!busy_r && run_cycle_r == '0))
      && (run_cycle_r > RUN_CYCLE_W'(RUN_CHECK_CYCLES) || (!aborted_r && !issued_any
      && end_count_r == '0));
  assign inv_seq_wait = aborted_r || wait_cap_r == (run_cycle_r <= RUN_CYCLE_W'(RUN_CHECK_CYCLES)
      || (issued_any && issue_step_r == '0 && !issue_done_r));
  assign inv_tm_entry = (tm_state != TM_OFF || (!started_r && se_cell == '0 && se_prev_r == '0
      && hu_cell == ALL && hu_prev_r == ALL && line_se == '0 && ages_reset))
      && (tm_state != TM_ENTER || (u_clkctl.u_ctrl.tm_count_r != '0
      && AGE_W'(u_clkctl.u_ctrl.tm_count_r) <= AGE_W'(LEAD) + settle_max));
  assign inv_tm_state = started_r ? tm_state == (in_run ? TM_RUN : TM_ON) : tm_state == TM_OFF
      || tm_state == TM_ENTER || tm_state == TM_ON;
  assign inv_tm_lines = in_run || tm_state == TM_OFF || (line_se == ALL && line_hu == ALL);
  assign inv_abort_state = !in_run || aborted_r == (abort_state != ABORT_NONE);
  assign inv_outside_run = in_run || (gate_state == G_IDLE && lead_state == LEAD_IDLE
      && abort_state == ABORT_NONE && !slot_valid && (!issued_any || !busy_r));
  assign inv_stop_aborted = (!u_clkctl.u_gate.gate_stop_r || aborted_r)
      && (!u_clkctl.u_lead.lead_stop_r || aborted_r);
  assign inv_slot_event = !slot_valid || slot_ok;
  assign inv_current_event = (!gate_running && gate_state != G_TAIL || current_ok)
      && (gate_state != G_TAIL || current_code == EVENT_FINAL)
      && (gate_state != G_SHIFT || current_event.cmd.kind == CMD_SHIFT)
      && (gate_state != G_CAPTURE || current_event.cmd.kind == CMD_CAPTURE);
  assign inv_no_wait = gate_state != G_WAIT && gate_state <= G_TAIL;
  assign inv_final_strobe = !final_last || (gate_state == G_SHIFT && current_code == EVENT_FINAL
      && gate_age == current_event.mark);
  assign inv_slot_issued = !in_run || !slot_valid || (issued_any && slot_code == issued_code);
  assign inv_current_issued = !in_run || !gate_running || slot_valid || current_code == issued_code;
  assign inv_slot_follows = !in_run || !gate_running || !slot_valid
      || event_follows(current_code, slot_code, es_mode);
  assign inv_slot_filled = aborted_r || !in_run || !gate_running || slot_valid
      || current_code == EVENT_FINAL || (gate_age == '0 && (current_code == EVENT_CAPTURE
      || (es_mode && current_code == EVENT_LOAD)));
  assign inv_final_alone = !gate_running || current_code != EVENT_FINAL || !slot_valid;
  assign inv_prologue_slot = aborted_r || gate_state != G_PROLOGUE
      || (slot_valid ? slot_code == EVENT_LOAD : gate_age == '0 && !issued_any);
  assign inv_gate_busy = aborted_r || !in_run || gate_state != G_IDLE;
  assign inv_abort_gate = !aborted_r || !in_run || gate_state == G_IDLE
      || (gate_state == G_CAPTURE && u_clkctl.u_gate.gate_stop_r && current_code == EVENT_CAPTURE);
  assign inv_abort_lead = !aborted_r || !in_run || ((gate_state == G_CAPTURE
      && gate_age + AGE_W'(LEAD) <= window_end) ? (lead_state == LEAD_CAPTURE
      && u_clkctl.u_lead.lead_stop_r && lead_ahead == 2'd0 && lead_age == gate_age + AGE_W'(LEAD)
      && u_clkctl.u_lead.lead_epoch_r == u_clkctl.u_gate.gate_epoch_r) : lead_state == LEAD_IDLE);
  assign inv_abort_drain = !aborted_r || !in_run
      || (u_clkctl.u_ctrl.abort_settle_r == SETTLE_W'(settle_max)
      && (abort_state != ABORT_WAIT || (u_clkctl.u_ctrl.abort_count_r <= 4'(LEAD - 1)
      && u_clkctl.u_ctrl.abort_window_done_r == (gate_state != G_CAPTURE)))
      && (abort_state != ABORT_SETTLE || (u_clkctl.u_ctrl.abort_count_r != '0
      && AGE_W'(u_clkctl.u_ctrl.abort_count_r) <= settle_max && gate_state == G_IDLE))
      && abort_state != ABORT_UNUSED);
  assign inv_gate_age = !gate_running || gate_age <= current_event.last;
  assign inv_gate_prologue = gate_state != G_PROLOGUE
      || (u_clkctl.u_gate.gate_prologue_last_r == first_pulse - AGE_W'(5)
      && gate_age <= u_clkctl.u_gate.gate_prologue_last_r);
  assign inv_gate_final = gate_state != G_SHIFT || current_code != EVENT_FINAL
      || gate_age <= current_event.mark;
  assign inv_gate_phase = gate_state != G_SHIFT || ((INDEX_W'(gate_age) <= load_span) ?
      (index_span == INDEX_W'(gate_age) + INDEX_W'(gate_phase) && gate_phase < pat.divider)
      : (gate_index == current_event.cmd.strobes && gate_phase == '0));
  assign inv_gate_stop = gate_state != G_CAPTURE || !u_clkctl.u_gate.gate_stop_r
      || gate_age <= window_end;
  assign inv_gate_tail = (gate_state != G_TAIL || (gate_age + AGE_W'(u_clkctl.u_gate.gate_tail_r)
      == current_event.mark + AGE_W'(DONE_LATENCY - 1)))
      && (gate_state != G_TAIL || aborted_r
      || 4'(u_clkctl.u_gate.gate_tail_r) + 1'b1 == 4'(end_count_r))
      && (aborted_r || end_count_r == '0 || gate_state == G_TAIL);
  assign inv_gate_flags = u_clkctl.u_gate.window_last_r == (tm_state == TM_RUN
      && gate_state == G_CAPTURE && gate_age == window_end)
      && cap_start == (tm_state == TM_RUN && gate_state == G_CAPTURE && gate_age == '0)
      && u_clkctl.u_gate.gate_window_r == (!es_mode && gate_state == G_CAPTURE
      && gate_age >= capture_mark && gate_age <= window_end);
  assign inv_es_commit = u_clkctl.u_gate.es_commit_r == (es_mode && gate_state == G_CAPTURE
      && gate_age >= capture_mark && gate_age <= window_end);
  assign inv_lead_offset = aborted_r || !in_run || lead_ok;
  assign inv_lead_epoch = aborted_r || !in_run
      || (u_clkctl.u_lead.lead_epoch_r ^ u_clkctl.u_gate.gate_epoch_r) == epoch_split;
  assign inv_lead_prologue = lead_state != LEAD_PROLOGUE
      || (u_clkctl.u_lead.lead_prologue_last_r + AGE_W'(LEAD)
      == u_clkctl.u_gate.gate_prologue_last_r
      && lead_age <= u_clkctl.u_lead.lead_prologue_last_r);
  assign inv_lead_hu_fall = (lead_state == LEAD_PROLOGUE) ?
      (u_clkctl.u_lead.lead_hu_fall_pending_r == (es_mode && hu_fall_pending)
      && AGE_W'(u_clkctl.u_lead.lead_hu_fall_r) == (hu_fall_pending ? hu_fall_left : '0))
      : (aborted_r && lead_state == LEAD_IDLE) || (!u_clkctl.u_lead.lead_hu_fall_pending_r
      && u_clkctl.u_lead.lead_hu_fall_r == '0);
  assign inv_lead_known = (lead_state != LEAD_SHIFT || lead_known || lead_age == '0)
      && (lead_state != LEAD_CAPTURE || lead_known) && lead_ahead <= 2'd1;
  assign inv_line_se = !in_run || line_se == expect_se[AT_LEAD];
  assign inv_line_hu = !in_run || line_hu == expect_hu[AT_LEAD];
  assign inv_line_tag = !in_run || u_clkctl.u_lead.line_tag_r[0] == (es_mode
      && lead_state == LEAD_CAPTURE && lead_age == lead_event.mark + 1'b1);
  assign inv_cells_entry = (started_r && !before_run) || tm_state == TM_OFF
      || (se_next == ((entry_elapsed >= AGE_W'(1)) ? ALL : '0)
      && se_cell == ((entry_elapsed >= AGE_W'(2)) ? ALL : '0)
      && se_prev_r == ((entry_elapsed >= AGE_W'(3)) ? ALL : '0)
      && hu_next == ALL && hu_cell == ALL && hu_prev_r == ALL);
  assign inv_cells_after = !started_r || in_run || (se_next == ALL && se_cell == ALL
      && hu_next == ALL && hu_cell == ALL);
  assign inv_cells_abort = !in_run || !aborted_r || ((gate_state != G_IDLE
      || ((se_next & se_cell & se_prev_r) | enabled) == ALL) && (abort_state != ABORT_SETTLE
      || (se_next == ALL && se_cell == ALL && hu_next == ALL && hu_cell == ALL)));
  assign inv_cells_se = !in_run || !gate_placed
      || (cells_match(se_next, expect_se[AT_NEXT], abort_forced[AT_NEXT])
      && cells_match(se_cell, expect_se[AT_GATE], abort_forced[AT_GATE])
      && (cells_match(se_prev_r, expect_se[AT_PREVIOUS], abort_forced[AT_PREVIOUS])
      || se_prev_r == expect_se[AT_FIRST_PREVIOUS]));
  assign inv_cells_hu = !in_run || !gate_placed
      || (cells_match(hu_next, expect_hu[AT_NEXT], abort_forced[AT_NEXT])
      && cells_match(hu_cell, expect_hu[AT_GATE], abort_forced[AT_GATE])
      && (cells_match(hu_prev_r, expect_hu[AT_PREVIOUS], abort_forced[AT_PREVIOUS])
      || hu_prev_r == expect_hu[AT_FIRST_PREVIOUS]));

  // Per domain
  logic [NUM_DOMAINS-1:0] inv_shift_count;
  logic [NUM_DOMAINS-1:0] inv_fall_count;
  logic [NUM_DOMAINS-1:0] inv_window_counts;
  logic [NUM_DOMAINS-1:0] inv_se_age;
  logic [NUM_DOMAINS-1:0] inv_hu_age;
  logic [NUM_DOMAINS-1:0] inv_abort_empty;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      inv_shift_count[d] = !in_run || !shifts_known[d] || shifts_r[d] == expect_shifts[d];
      inv_fall_count[d] = !in_run || !fall_known[d] || shifts_at_fall_r[d] == load_shifts;
      inv_window_counts[d] = !in_run || !enabled[d] || !window_known[d] || window_counts_ok[d];
      inv_se_age[d] = !since_known || se_age_r[d] >= age_bound(se_since[d]);
      inv_hu_age[d] = !since_known || hu_age_r[d] >= age_bound(hu_since[d]);
      // An abort that stops the run before the commit point leaves any open window empty
      inv_abort_empty[d] = !aborted_r || gate_state != G_IDLE || (!hu_launch[d] && (se_cell[d]
          || se_prev_r[d] || (low_pulses_r[d] == '0 && hu_rises_r[d] == '0)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (CHECKS[2] && !init_r && i_rst_n) begin
      // Configuration and sequencer model
      a_cfg_legal : assert (inv_cfg_legal);
      a_seq_bounds : assert (inv_seq_bounds);
      a_seq_idle : assert (inv_seq_idle);
      a_seq_wait : assert (inv_seq_wait);

      // Test mode and run control
      a_tm_entry : assert (inv_tm_entry);
      a_tm_state : assert (inv_tm_state);
      a_tm_lines : assert (inv_tm_lines);
      a_abort_state : assert (inv_abort_state);
      a_outside_run : assert (inv_outside_run);
      a_stop_aborted : assert (inv_stop_aborted);

      // Commands held by the gate engine and their order
      a_slot_event : assert (inv_slot_event);
      a_current_event : assert (inv_current_event);
      a_no_wait : assert (inv_no_wait);
      a_final_strobe : assert (inv_final_strobe);
      a_slot_issued : assert (inv_slot_issued);
      a_current_issued : assert (inv_current_issued);
      a_slot_follows : assert (inv_slot_follows);
      a_slot_filled : assert (inv_slot_filled);
      a_final_alone : assert (inv_final_alone);
      a_prologue_slot : assert (inv_prologue_slot);
      a_gate_busy : assert (inv_gate_busy);

      // After an abort only a committed capture window finishes, and the lead engine either
      // finishes it too or is idle
      a_abort_gate : assert (inv_abort_gate);
      a_abort_lead : assert (inv_abort_lead);
      a_abort_drain : assert (inv_abort_drain);

      // Position of the gate engine inside its event
      a_gate_age : assert (inv_gate_age);
      a_gate_prologue : assert (inv_gate_prologue);
      a_gate_final : assert (inv_gate_final);
      a_gate_phase : assert (inv_gate_phase);
      a_gate_stop : assert (inv_gate_stop);
      a_gate_tail : assert (inv_gate_tail);
      a_gate_flags : assert (inv_gate_flags);
      a_es_commit : assert (inv_es_commit);

      // Lead engine against the gate engine
      a_lead_offset : assert (inv_lead_offset);
      a_lead_epoch : assert (inv_lead_epoch);
      a_lead_prologue : assert (inv_lead_prologue);
      a_lead_hu_fall : assert (inv_lead_hu_fall);
      a_lead_known : assert (inv_lead_known);

      // Scan enable and hold update recorded in the line
      a_line_se : assert (inv_line_se);
      a_line_hu : assert (inv_line_hu);
      a_line_tag : assert (inv_line_tag);

      // Before the run scan enable rises through the pipelines in the first cycles of test-mode
      // entry, and after it both are high
      a_cells_entry : assert (inv_cells_entry);
      a_cells_after : assert (inv_cells_after);
      a_cells_abort : assert (inv_cells_abort);

      // The same values one, two and three cycles later in the pipelines
      a_cells_se : assert (inv_cells_se);
      a_cells_hu : assert (inv_cells_hu);
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain_invariant
    always_ff @(posedge i_clk) begin
      if (CHECKS[2] && !init_r && i_rst_n) begin
        a_shift_count : assert (inv_shift_count[d]);
        a_fall_count : assert (inv_fall_count[d]);
        a_window_counts : assert (inv_window_counts[d]);
        a_se_age : assert (inv_se_age[d]);
        a_hu_age : assert (inv_hu_age[d]);
        a_abort_empty : assert (inv_abort_empty[d]);
      end
    end
  end

`ifndef FORMAL
  if (CHECKS[2]) begin : g_invariant_sva
    a_cfg_legal_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cfg_legal);
    a_seq_bounds_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_seq_bounds);
    a_seq_idle_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_seq_idle);
    a_seq_wait_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_seq_wait);
    a_tm_entry_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_tm_entry);
    a_tm_state_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_tm_state);
    a_tm_lines_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_tm_lines);
    a_abort_state_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_abort_state);
    a_outside_run_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_outside_run);
    a_stop_aborted_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_stop_aborted);
    a_slot_event_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_slot_event);
    a_current_event_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_current_event);
    a_no_wait_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_no_wait);
    a_final_strobe_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_final_strobe);
    a_slot_issued_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_slot_issued);
    a_current_issued_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_current_issued);
    a_slot_follows_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_slot_follows);
    a_slot_filled_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_slot_filled);
    a_final_alone_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_final_alone);
    a_prologue_slot_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_prologue_slot);
    a_gate_busy_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_busy);
    a_abort_gate_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_abort_gate);
    a_abort_lead_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_abort_lead);
    a_abort_drain_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_abort_drain);
    a_gate_age_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_age);
    a_gate_prologue_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_prologue);
    a_gate_final_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_final);
    a_gate_phase_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_phase);
    a_gate_stop_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_stop);
    a_gate_tail_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_tail);
    a_gate_flags_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_gate_flags);
    a_es_commit_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_es_commit);
    a_lead_offset_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_lead_offset);
    a_lead_epoch_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_lead_epoch);
    a_lead_prologue_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_lead_prologue);
    a_lead_hu_fall_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_lead_hu_fall);
    a_lead_known_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_lead_known);
    a_line_se_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_line_se);
    a_line_hu_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_line_hu);
    a_line_tag_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_line_tag);
    a_cells_entry_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cells_entry);
    a_cells_after_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cells_after);
    a_cells_abort_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cells_abort);
    a_cells_se_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cells_se);
    a_cells_hu_sva :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_cells_hu);

    for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
      a_shift_count_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_shift_count[d]);
      a_fall_count_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_fall_count[d]);
      a_window_counts_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_window_counts[d]);
      a_se_age_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_se_age[d]);
      a_hu_age_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_hu_age[d]);
      a_abort_empty_sva :
      assert property (@(posedge i_clk) disable iff (!i_rst_n || init_r) inv_abort_empty[d]);
    end
  end
`endif

  // Reachability
  logic longest_run;

  assign longest_run = run.pattern_count == PATTERNS_HIGH
      && run.chain_len == CHAIN_LEN_W'(LEN_LIMIT) && pat.divider == DIV_W'(DIV_LIMIT);

  always_ff @(posedge i_clk) begin
    if (!init_r && i_rst_n) begin
      c_window : cover (se_rise[0] && window_ok[0] && tm_active);
      c_window_stagger :
      cover (se_rise[1] && window_ok[1] && pat.stagger_en && sched.launch_offset[1] != '0);
      c_aborted_window : cover (se_rise[0] && window_ok[0] && aborted_r);
      c_run_end : cover (started_r && !busy_r && !aborted_r);

      // Second pattern at the longest load and divider of the task
      c_second_window :
      cover (se_rise[0] && window_ok[0] && events_r[0] == 2'd1 && longest_run);
      c_second_boundary :
      cover (cmd_valid && cmd_ready && cmd.tag.kind == LOAD_FINAL && longest_run);
      c_second_run_end : cover (started_r && !busy_r && !aborted_r && longest_run);
    end
  end

  // The same events in one run, for an engine without cover support. A counterexample to
  // a_reach_all is a trace of a whole run that reaches all of them.
  localparam int unsigned REACH_W = 6;
  logic [REACH_W-1:0] reach_now;
  logic [REACH_W-1:0] reached_r;

  assign reach_now = {
    started_r && !busy_r && !aborted_r && longest_run,
    cmd_valid && cmd_ready && cmd.tag.kind == LOAD_FINAL && longest_run,
    se_rise[1] && window_ok[1] && events_r[1] == 2'd1 && longest_run,
    se_rise[0] && window_ok[0] && events_r[0] == 2'd1 && longest_run,
    se_rise[1] && window_ok[1] && pat.stagger_en && sched.launch_offset[1] != '0,
    se_rise[0] && window_ok[0]
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) reached_r <= '0;
    else reached_r <= reached_r | reach_now;
    if (REACH && !init_r && i_rst_n) begin
      a_reach_all : assert (reached_r != '1);
    end
  end

endmodule
