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
    // At 1, the capture window is the preset of the mode below
    parameter bit PRESET_WINDOW = 1'b0,
    parameter bit TOPUP_FREE = 1'b1,
    parameter bit ABORT_FREE = 1'b1,
    // Property groups: bit 0 the settle, gating and hold-update rules, bit 1 the capture events
    parameter bit [1:0] CHECKS = 2'b11,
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
  localparam int unsigned MAX_PATTERNS = 2;
  localparam int unsigned LEN_LIMIT = (CHAIN_LEN_MAX == 0) ? MAX_CHAIN_LEN : CHAIN_LEN_MAX;
  localparam int unsigned DIV_LIMIT = (DIVIDER_MAX == 0) ? MAX_DIVIDER : DIVIDER_MAX;
  localparam int unsigned PATTERNS_LOW = (PATTERNS_MIN == 0) ? 1 : PATTERNS_MIN;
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
      && run.pattern_count <= PATTERN_W'(MAX_PATTERNS)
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
  logic      [            1:0] issue_pattern_r;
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
  assign last_pattern = 24'(issue_pattern_r) + 1'b1 == run.pattern_count;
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
    if (24'(issue_pattern_r) == run.pattern_count) begin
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
        if (24'(issue_pattern_r) == run.pattern_count) begin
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

  // Reachability
  logic longest_run;

  assign longest_run = run.pattern_count == PATTERN_W'(MAX_PATTERNS)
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
