// Clock controller. A gate engine walks the sequencer's commands in real time and drives the gate
// enables and data-path strobes. A lead engine walks the same commands LEAD cycles ahead and
// produces the scan enable and hold update that the cells must see, and a short line hands each
// value out exactly its own pipeline depth early. Test-mode entry and exit, the commit point of an
// abort and the drain after it are handled here too.
module pl_lbist_clkctl
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_test_mode,
    // Only the fields that place the first pulse and the settle of a switch are read
    /* verilator lint_off UNUSEDSIGNAL */
    input run_cfg_t i_active_run,
    input pat_cfg_t i_active_pat,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic i_run_start,
    input  logic i_run_abort,
    output logic o_abort_done,

    // Commands
    input  logic     i_cmd_valid,
    input  clk_cmd_t i_cmd,
    output logic     o_cmd_ready,

    output logic o_tm_active,
    output logic o_tm_ready,

    // Data-path strobes
    output logic                        o_strobe,
    output logic                        o_strobe_last,
    output logic      [CHAIN_LEN_W-1:0] o_strobe_index,
    output load_tag_t                   o_strobe_tag,
    output logic                        o_cap_start,
    output logic                        o_window_last,

    // Per-domain controls
    output logic [NUM_DOMAINS-1:0] o_clk_gate_en,
    output logic [NUM_DOMAINS-1:0] o_scan_en,
    output logic [NUM_DOMAINS-1:0] o_hold_update
);

  localparam int unsigned LEAD = (SE_PIPE_STAGES > HU_PIPE_STAGES) ? SE_PIPE_STAGES
      : HU_PIPE_STAGES;
  localparam int unsigned SE_TAP = LEAD - SE_PIPE_STAGES;
  localparam int unsigned HU_TAP = LEAD - HU_PIPE_STAGES;
  localparam int unsigned AGE_W = 12;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned TAIL_W = 3;
  localparam int unsigned AHEAD_W = 2;
  localparam logic [TAIL_W-1:0] TAIL_CYCLES = TAIL_W'(DONE_LATENCY - 2);
  localparam logic [NUM_DOMAINS-1:0] ALL = '1;

  typedef enum logic [2:0] {
    TM_OFF,
    TM_ENTER,
    TM_ON,
    TM_RUN,
    TM_EXIT
  } tm_state_e;

  typedef enum logic [2:0] {
    G_IDLE,
    G_PROLOGUE,
    G_SHIFT,
    G_CAPTURE,
    G_TAIL,
    G_WAIT
  } gate_state_e;

  typedef enum logic [1:0] {
    L_IDLE,
    L_PROLOGUE,
    L_SHIFT,
    L_CAPTURE
  } lead_state_e;

  typedef enum logic [1:0] {
    AB_NONE,
    AB_WAIT,
    AB_SETTLE
  } abort_state_e;

  // Commands and their copies carry every field, and each user reads only its own
  /* verilator lint_off UNUSEDSIGNAL */

  // Event timing taken from a command, counted in cycles from the event start. The mark of a SHIFT
  // is the age of its last strobe, the mark of a CAPTURE is the age of the window start B.
  function automatic logic [AGE_W-1:0] mark_age(input clk_cmd_t cmd);
    logic [AGE_W-1:0] strobes_less_one;
    logic [AGE_W-1:0] divider;
    logic [AGE_W-1:0] settle_plus_one;
    divider = AGE_W'(cmd.divider);
    settle_plus_one = AGE_W'(cmd.se_settle) + 1'b1;
    if (cmd.kind == CMD_SHIFT) begin
      strobes_less_one = AGE_W'(cmd.strobes) - 1'b1;
      return strobes_less_one * divider;
    end
    if (cmd.mode == MODE_LOS || settle_plus_one <= divider) return '0;
    return settle_plus_one - divider;
  endfunction

  function automatic logic [AGE_W-1:0] last_age(input clk_cmd_t cmd);
    logic [AGE_W-1:0] divider;
    logic [AGE_W-1:0] se_settle;
    logic [AGE_W-1:0] hu_settle;
    logic [AGE_W-1:0] window;
    logic [AGE_W-1:0] update_gap;
    logic [AGE_W-1:0] after_window;
    divider = AGE_W'(cmd.divider);
    se_settle = AGE_W'(cmd.se_settle);
    hu_settle = AGE_W'(cmd.hu_settle);
    window = AGE_W'(cmd.window);
    if (cmd.kind == CMD_SHIFT) begin
      update_gap = '0;
      if (cmd.tag.kind == LOAD_V1 && hu_settle + AGE_W'(2) > divider) begin
        update_gap = hu_settle + AGE_W'(2) - divider;
      end
      return mark_age(cmd) + divider - 1'b1 + update_gap;
    end
    if (cmd.mode == MODE_LOS) begin
      return ((window + se_settle > divider) ? window + se_settle : divider) - 1'b1;
    end
    after_window = se_settle;
    if (cmd.mode == MODE_ES && hu_settle > se_settle) after_window = hu_settle;
    return mark_age(cmd) + window + after_window - 1'b1;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Test-mode state
  tm_state_e tm_state_r;
  tm_state_e tm_state_nxt;
  logic [COUNT_W-1:0] tm_count_r;
  logic [COUNT_W-1:0] tm_count_nxt;
  logic [COUNT_W-1:0] switch_cycles;
  logic [SETTLE_W-1:0] settle_max;
  logic run_last;

  // Command slot and the command in execution
  logic slot_valid_r;
  clk_cmd_t slot_cmd_r;
  logic [AGE_W-1:0] slot_mark_r;
  logic [AGE_W-1:0] slot_last_r;
  clk_cmd_t current_cmd_r;
  logic [AGE_W-1:0] current_mark_r;
  logic [AGE_W-1:0] current_last_r;
  logic run_open;
  logic accepting;
  logic cmd_fire;
  logic cmd_store;

  // Gate engine
  gate_state_e gate_state_r;
  gate_state_e gate_state_nxt;
  gate_state_e gate_state_step;
  logic [AGE_W-1:0] gate_age_r;
  logic [AGE_W-1:0] gate_age_nxt;
  logic [DIV_W-1:0] gate_phase_r;
  logic [DIV_W-1:0] gate_phase_nxt;
  logic [CHAIN_LEN_W-1:0] gate_index_r;
  logic [CHAIN_LEN_W-1:0] gate_index_nxt;
  logic [AGE_W-1:0] gate_prologue_last_r;
  logic [TAIL_W-1:0] gate_tail_r;
  logic [TAIL_W-1:0] gate_tail_nxt;
  logic gate_stop_r;
  logic gate_stop;
  logic gate_epoch_r;
  logic gate_window_r;
  logic gate_window_nxt;
  logic gate_need;
  logic gate_take;
  logic gate_take_slot;
  clk_cmd_t source_cmd;
  logic [AGE_W-1:0] source_mark;
  logic [AGE_W-1:0] source_last;
  logic source_ok;
  /* verilator lint_off UNUSEDSIGNAL */
  clk_cmd_t next_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AGE_W-1:0] next_mark;
  logic [AGE_W-1:0] next_window_end;
  logic [AGE_W-1:0] gate_window_end;
  logic gate_strobe_tick;
  logic gate_in_load;
  logic gate_at_window_end;
  logic next_in_window;
  logic next_is_window;

  // Gate engine outputs for the next cycle
  logic [NUM_DOMAINS-1:0] gate_en_nxt;
  logic strobe_nxt;
  logic strobe_last_nxt;
  logic [CHAIN_LEN_W-1:0] strobe_index_nxt;
  load_tag_t strobe_tag_nxt;
  logic cap_start_nxt;
  logic window_last_nxt;
  logic [NUM_DOMAINS-1:0] gate_en_r;
  logic strobe_r;
  logic strobe_last_r;
  logic [CHAIN_LEN_W-1:0] strobe_index_r;
  load_tag_t strobe_tag_r;
  logic cap_start_r;
  logic window_last_r;

  // Lead engine
  lead_state_e lead_state_r;
  lead_state_e lead_state_nxt;
  logic [AGE_W-1:0] lead_age_r;
  logic [AGE_W-1:0] lead_age_nxt;
  logic [AHEAD_W-1:0] lead_ahead_r;
  logic [AHEAD_W-1:0] lead_ahead_nxt;
  logic [AGE_W-1:0] lead_prologue_last_r;
  logic lead_stop_r;
  logic lead_stop;
  logic lead_epoch_r;
  logic lead_v1_fall_r;
  logic lead_v1_fall_nxt;
  logic [COUNT_W-1:0] lead_hu_fall_r;
  logic lead_hu_fall_pending_r;
  logic lead_known;
  /* verilator lint_off UNUSEDSIGNAL */
  clk_cmd_t lead_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AGE_W-1:0] lead_mark;
  logic [AGE_W-1:0] lead_last_age;
  logic lead_advance;
  logic lead_window_last;
  logic [AGE_W-1:0] lead_window_end;
  logic lead_load_end;
  logic [NUM_DOMAINS-1:0] record_se;
  logic [NUM_DOMAINS-1:0] record_hu;
  logic record_tag;

  // Prologue
  logic [AGE_W-1:0] first_pulse;
  logic [AGE_W-1:0] hu_fall_cycle;
  logic es_run;

  // Line of cell-side values, entry 0 is the lead engine's cycle
  logic [NUM_DOMAINS-1:0] line_se_r[LEAD+1];
  logic [NUM_DOMAINS-1:0] line_hu_r[LEAD+1];
  logic line_epoch_r[LEAD+1];
  logic line_tag_r[LEAD+1];
  logic line_force[LEAD+1];
  logic hu_tag_out;

  // Abort
  abort_state_e abort_state_r;
  logic [COUNT_W-1:0] abort_count_r;
  logic [SETTLE_W-1:0] abort_settle_r;
  logic abort_window_done_r;
  logic abort_start;
  logic committed;
  logic es_commit_r;
  logic abort_window_done;
  logic abort_ready;

  // Settle of a test-mode switch
  assign settle_max = (i_active_pat.se_settle > i_active_pat.hu_settle) ? i_active_pat.se_settle
      : i_active_pat.hu_settle;
  assign switch_cycles = COUNT_W'(LEAD) + COUNT_W'(settle_max);

  // Commit point and abort start
  assign hu_tag_out = line_tag_r[HU_TAP];
  assign committed = gate_window_r || gate_window_nxt || es_commit_r || hu_tag_out;
  assign abort_start = i_run_abort && tm_state_r == TM_RUN && abort_state_r == AB_NONE;
  assign gate_stop = gate_stop_r || (abort_start && committed);
  assign lead_stop = lead_stop_r || (abort_start && committed && lead_epoch_r == gate_epoch_r);

  // Command handshake
  assign run_open = tm_state_r == TM_RUN || i_run_start;
  assign accepting = run_open && abort_state_r == AB_NONE && !i_run_abort;
  assign o_cmd_ready = accepting && (!slot_valid_r || gate_take_slot);
  assign cmd_fire = i_cmd_valid && o_cmd_ready;
  assign cmd_store = cmd_fire && i_cmd.kind != CMD_UPDATE && !(gate_take && !gate_take_slot);

  // Gate engine step
  always_comb begin
    source_cmd = slot_valid_r ? slot_cmd_r : i_cmd;
    source_mark = slot_valid_r ? slot_mark_r : mark_age(i_cmd);
    source_last = slot_valid_r ? slot_last_r : last_age(i_cmd);
    source_ok = slot_valid_r || (i_cmd_valid && accepting && i_cmd.kind != CMD_UPDATE);

    gate_state_step = gate_state_r;
    gate_age_nxt = gate_age_r + 1'b1;
    gate_phase_nxt = gate_phase_r;
    gate_index_nxt = gate_index_r;
    gate_tail_nxt = gate_tail_r;
    gate_need = 1'b0;
    gate_window_end = current_mark_r + AGE_W'(current_cmd_r.window) - 1'b1;
    gate_in_load = gate_age_r <= current_mark_r;
    gate_strobe_tick = gate_state_r == G_SHIFT && gate_phase_r == '0 && gate_in_load;

    if (gate_strobe_tick) begin
      gate_index_nxt = gate_index_r + 1'b1;
      gate_phase_nxt = current_cmd_r.divider - 1'b1;
    end else if (gate_phase_r != '0) begin
      gate_phase_nxt = gate_phase_r - 1'b1;
    end

    unique case (gate_state_r)
      G_PROLOGUE: gate_need = gate_age_r == gate_prologue_last_r;
      G_SHIFT: begin
        if (current_cmd_r.tag.kind == LOAD_FINAL && gate_age_r == current_mark_r) begin
          gate_state_step = G_TAIL;
          gate_tail_nxt   = TAIL_CYCLES;
        end else begin
          gate_need = gate_age_r == current_last_r;
        end
      end
      G_CAPTURE: begin
        if (gate_stop_r && gate_age_r == gate_window_end) gate_state_step = G_IDLE;
        else gate_need = gate_age_r == current_last_r;
      end
      G_TAIL: if (gate_tail_r != '0) gate_tail_nxt = gate_tail_r - 1'b1;
      G_WAIT: gate_need = 1'b1;
      default: ;
    endcase

    gate_take = gate_need && source_ok;
    gate_take_slot = gate_take && slot_valid_r;
    if (gate_need) begin
      gate_age_nxt   = '0;
      gate_phase_nxt = '0;
      if (!source_ok) gate_state_step = G_WAIT;
      else if (source_cmd.kind == CMD_SHIFT) gate_state_step = G_SHIFT;
      else gate_state_step = G_CAPTURE;
      if (source_ok && source_cmd.kind == CMD_SHIFT) gate_index_nxt = '0;
    end

    if (i_run_start && tm_state_r == TM_ON) gate_age_nxt = '0;
  end

  // Aborts, run end and run start
  assign gate_at_window_end = gate_state_r == G_CAPTURE && gate_age_r == gate_window_end;
  always_comb begin
    gate_state_nxt = gate_state_step;
    if (abort_start && (!committed || gate_at_window_end)) begin
      gate_state_nxt = G_IDLE;
    end
    if (tm_state_r != TM_RUN || run_last) gate_state_nxt = G_IDLE;
    if (i_run_start && tm_state_r == TM_ON) gate_state_nxt = G_PROLOGUE;
  end

  // Commit test on the step before any abort is applied
  assign next_cmd = gate_take ? source_cmd : current_cmd_r;
  assign next_mark = gate_take ? source_mark : current_mark_r;
  assign next_window_end = next_mark + AGE_W'(next_cmd.window) - 1'b1;
  assign next_in_window = gate_age_nxt >= next_mark && gate_age_nxt <= next_window_end;
  assign next_is_window = gate_state_step == G_CAPTURE && next_cmd.mode != MODE_ES;
  assign gate_window_nxt = next_is_window && next_in_window;

  // Gate engine outputs
  always_comb begin
    logic [AGE_W-1:0] launch_age;
    logic [AGE_W-1:0] capture_age;
    launch_age = '0;
    capture_age = '0;
    gate_en_nxt = '0;
    strobe_nxt = 1'b0;
    strobe_last_nxt = 1'b0;
    strobe_index_nxt = gate_index_nxt;
    strobe_tag_nxt = next_cmd.tag;
    cap_start_nxt = 1'b0;
    window_last_nxt = 1'b0;

    if (gate_state_nxt == G_SHIFT && gate_phase_nxt == '0 && gate_age_nxt <= next_mark) begin
      gate_en_nxt = ALL;
      strobe_nxt = 1'b1;
      strobe_last_nxt = gate_age_nxt == next_mark
          && !(next_cmd.mode == MODE_LOS && next_cmd.tag.kind == LOAD_PATTERN);
    end

    if (gate_state_nxt == G_CAPTURE) begin
      cap_start_nxt   = gate_age_nxt == '0;
      window_last_nxt = gate_age_nxt == next_window_end;
      if (next_cmd.mode == MODE_LOS && gate_age_nxt == '0) begin
        strobe_nxt = 1'b1;
        strobe_last_nxt = 1'b1;
      end
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        launch_age  = next_mark + AGE_W'(next_cmd.launch_offset[d]);
        capture_age = launch_age + AGE_W'(next_cmd.spacing_m1[d]) + 1'b1;
        if (next_cmd.domain_en[d]) begin
          if (gate_age_nxt == capture_age) gate_en_nxt[d] = 1'b1;
          if (next_cmd.mode != MODE_ES && gate_age_nxt == launch_age) gate_en_nxt[d] = 1'b1;
        end else if (next_cmd.mode == MODE_LOS && gate_age_nxt == '0) begin
          gate_en_nxt[d] = 1'b1;
        end
      end
    end

    if (!strobe_nxt) begin
      strobe_index_nxt = '0;
      strobe_tag_nxt   = '0;
    end
  end

  // Lead engine step. The lead can be up to two events ahead of the gate engine and may start a
  // SHIFT before its command has arrived, which is safe because scan enable and hold update stay
  // put until the last strobe of a load.
  always_comb begin
    logic [AGE_W-1:0] hu_age;
    logic [AGE_W-1:0] fall_age;
    hu_age   = '0;
    fall_age = '0;
    unique case (lead_ahead_r)
      AHEAD_W'(0): begin
        lead_known = gate_state_r == G_SHIFT || gate_state_r == G_CAPTURE;
        lead_cmd = current_cmd_r;
        lead_mark = current_mark_r;
        lead_last_age = current_last_r;
      end
      AHEAD_W'(1): begin
        lead_known = slot_valid_r;
        lead_cmd = slot_cmd_r;
        lead_mark = slot_mark_r;
        lead_last_age = slot_last_r;
      end
      default: begin
        lead_known = 1'b0;
        lead_cmd = slot_cmd_r;
        lead_mark = slot_mark_r;
        lead_last_age = slot_last_r;
      end
    endcase

    lead_state_nxt = lead_state_r;
    lead_age_nxt = lead_age_r + 1'b1;
    lead_ahead_nxt = lead_ahead_r;
    lead_v1_fall_nxt = 1'b0;
    lead_advance = 1'b0;
    lead_window_end = lead_mark + AGE_W'(lead_cmd.window) - 1'b1;
    lead_window_last = lead_state_r == L_CAPTURE && lead_known && lead_age_r == lead_window_end;
    lead_load_end = lead_state_r == L_SHIFT && lead_known && lead_age_r == lead_mark;
    record_se = line_se_r[0];
    record_hu = line_hu_r[0];
    record_tag = 1'b0;

    unique case (lead_state_r)
      L_PROLOGUE: lead_advance = lead_age_r == lead_prologue_last_r;
      L_SHIFT, L_CAPTURE: lead_advance = lead_known && lead_age_r == lead_last_age;
      default: ;
    endcase

    if (lead_advance) begin
      lead_age_nxt   = '0;
      lead_ahead_nxt = lead_ahead_r + 1'b1;
      if (lead_state_r == L_SHIFT && lead_cmd.tag.kind == LOAD_FINAL) lead_state_nxt = L_IDLE;
      else if (lead_state_r == L_SHIFT && lead_cmd.tag.kind != LOAD_V1) lead_state_nxt = L_CAPTURE;
      else lead_state_nxt = L_SHIFT;
    end
    if (gate_take) lead_ahead_nxt = lead_ahead_nxt - 1'b1;

    // End of a load
    if (lead_load_end && lead_cmd.mode != MODE_LOS) begin
      unique case (lead_cmd.tag.kind)
        LOAD_PATTERN, LOAD_V2: record_se = record_se & ~lead_cmd.domain_en;
        LOAD_V1: begin
          record_hu = ALL;
          lead_v1_fall_nxt = 1'b1;
        end
        default: if (lead_cmd.mode == MODE_ES) record_hu = ALL;
      endcase
    end
    if (lead_v1_fall_r) record_hu = '0;

    // Launch side inside the window
    if (lead_state_nxt == L_CAPTURE && lead_state_r == L_CAPTURE && lead_known) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        fall_age = AGE_W'(lead_cmd.launch_offset[d]) + 1'b1;
        hu_age   = lead_mark + fall_age;
        if (lead_cmd.domain_en[d] && lead_cmd.mode == MODE_LOS && lead_age_nxt == fall_age)
          record_se[d] = 1'b0;
        if (lead_cmd.domain_en[d] && lead_cmd.mode == MODE_ES && lead_age_nxt == hu_age)
          record_hu[d] = 1'b1;
      end
      // Tag the first launch-side hold-update rise, so that the commit point of an ES capture can
      // be seen in the cycle it leaves the block
      record_tag = lead_cmd.mode == MODE_ES && lead_age_nxt == lead_mark + 1'b1;
    end

    // Window end
    if (lead_window_last) begin
      if (lead_stop) begin
        record_se = ALL;
        record_hu = ALL;
        lead_state_nxt = L_IDLE;
      end else begin
        record_se = record_se | lead_cmd.domain_en;
        if (lead_cmd.mode == MODE_ES) record_hu = record_hu & ~lead_cmd.domain_en;
      end
    end

    if (lead_hu_fall_pending_r && lead_hu_fall_r == '0) record_hu = '0;

    if (lead_state_r == L_IDLE) begin
      record_se = line_se_r[0];
      record_hu = line_hu_r[0];
      record_tag = 1'b0;
      lead_v1_fall_nxt = 1'b0;
    end

    // Abort
    if (abort_start && (!committed || lead_epoch_r != gate_epoch_r)) begin
      record_se = ALL;
      record_hu = ALL;
      record_tag = 1'b0;
      lead_v1_fall_nxt = 1'b0;
      lead_state_nxt = L_IDLE;
    end
    if (!HOLD_LATCH_EN) record_hu = ALL;
  end

  // Prologue placement
  always_comb begin
    es_run = i_active_pat.mode == MODE_ES && HOLD_LATCH_EN;
    hu_fall_cycle = i_active_run.topup_en ? AGE_W'(RUN_FIRST_PULSE_TOPUP) : AGE_W'(RUN_FIRST_PULSE);
    first_pulse = hu_fall_cycle + (es_run ? AGE_W'(i_active_pat.hu_settle) : '0);
  end

  // Line forcing on an abort. Entries of a later epoch lie past the window end of a committed
  // capture, and every entry goes high when nothing is committed.
  always_comb begin
    for (int i = 0; i <= LEAD; i++) begin
      line_force[i] = abort_start && (!committed || line_epoch_r[i] != gate_epoch_r);
    end
  end

  // Abort drain
  assign abort_window_done = abort_window_done_r || window_last_r;
  assign abort_ready = abort_state_r == AB_WAIT && abort_count_r == '0 && abort_window_done;
  always_comb begin
    o_abort_done = 1'b0;
    if (abort_ready && abort_settle_r == '0) o_abort_done = 1'b1;
    if (abort_state_r == AB_SETTLE && abort_count_r == COUNT_W'(1)) o_abort_done = 1'b1;
  end

  assign run_last = o_abort_done
      || (gate_state_r == G_TAIL && gate_tail_r == '0 && abort_state_r == AB_NONE && !abort_start);

  // Test-mode sequence
  always_comb begin
    tm_state_nxt = tm_state_r;
    tm_count_nxt = (tm_count_r != '0) ? tm_count_r - 1'b1 : '0;
    unique case (tm_state_r)
      TM_OFF: begin
        if (i_test_mode) begin
          tm_state_nxt = TM_ENTER;
          tm_count_nxt = switch_cycles;
        end
      end
      TM_ENTER: if (tm_count_r == COUNT_W'(1)) tm_state_nxt = TM_ON;
      TM_ON: begin
        if (i_run_start) begin
          tm_state_nxt = TM_RUN;
        end else if (!i_test_mode) begin
          tm_state_nxt = TM_EXIT;
          tm_count_nxt = switch_cycles;
        end
      end
      TM_RUN: begin
        if (run_last && i_test_mode) begin
          tm_state_nxt = TM_ON;
        end else if (run_last) begin
          tm_state_nxt = TM_EXIT;
          tm_count_nxt = switch_cycles;
        end
      end
      TM_EXIT:  if (tm_count_r == COUNT_W'(1)) tm_state_nxt = TM_OFF;
      default:  tm_state_nxt = TM_OFF;
    endcase
  end

  // Test-mode registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tm_state_r  <= TM_OFF;
      tm_count_r  <= '0;
      o_tm_active <= 1'b0;
      o_tm_ready  <= 1'b0;
    end else begin
      tm_state_r  <= tm_state_nxt;
      tm_count_r  <= tm_count_nxt;
      o_tm_active <= tm_state_nxt != TM_OFF;
      o_tm_ready  <= tm_state_nxt == TM_ON || tm_state_nxt == TM_RUN;
    end
  end

  // Command slot and execution
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_valid_r <= 1'b0;
      slot_cmd_r <= '0;
      slot_mark_r <= '0;
      slot_last_r <= '0;
      current_cmd_r <= '0;
      current_mark_r <= '0;
      current_last_r <= '0;
    end else begin
      if (gate_take_slot) slot_valid_r <= 1'b0;
      if (cmd_store) begin
        slot_valid_r <= 1'b1;
        slot_cmd_r   <= i_cmd;
        slot_mark_r  <= mark_age(i_cmd);
        slot_last_r  <= last_age(i_cmd);
      end
      if ((abort_start && !committed) || run_last || (tm_state_r != TM_RUN && !i_run_start)) begin
        slot_valid_r <= 1'b0;
      end

      if (gate_take) begin
        current_cmd_r  <= source_cmd;
        current_mark_r <= source_mark;
        current_last_r <= source_last;
      end
    end
  end

  // Gate engine registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_state_r <= G_IDLE;
      gate_age_r <= '0;
      gate_phase_r <= '0;
      gate_index_r <= '0;
      gate_prologue_last_r <= '0;
      gate_tail_r <= '0;
      gate_stop_r <= 1'b0;
      gate_epoch_r <= 1'b0;
      gate_window_r <= 1'b0;
      es_commit_r <= 1'b0;
    end else begin
      gate_state_r <= gate_state_nxt;
      gate_age_r <= gate_age_nxt;
      gate_phase_r <= gate_phase_nxt;
      gate_index_r <= gate_index_nxt;
      gate_tail_r <= gate_tail_nxt;
      gate_stop_r <= gate_stop && gate_state_nxt != G_IDLE;
      gate_epoch_r <= gate_epoch_r ^ window_last_r;
      gate_window_r <= gate_window_nxt;
      es_commit_r <= (es_commit_r || hu_tag_out) && !window_last_r;
      if (i_run_start && tm_state_r == TM_ON) begin
        gate_prologue_last_r <= first_pulse - AGE_W'(5);
        gate_stop_r <= 1'b0;
        gate_epoch_r <= 1'b0;
        es_commit_r <= 1'b0;
      end
    end
  end

  // Gate enables and strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gate_en_r <= ALL;
      strobe_r <= 1'b0;
      strobe_last_r <= 1'b0;
      strobe_index_r <= '0;
      strobe_tag_r <= '0;
      cap_start_r <= 1'b0;
      window_last_r <= 1'b0;
    end else begin
      strobe_r <= 1'b0;
      strobe_last_r <= 1'b0;
      strobe_index_r <= '0;
      strobe_tag_r <= '0;
      cap_start_r <= 1'b0;
      window_last_r <= 1'b0;
      unique case (tm_state_nxt)
        TM_OFF:  gate_en_r <= ALL;
        TM_RUN: begin
          gate_en_r <= gate_en_nxt;
          strobe_r <= strobe_nxt;
          strobe_last_r <= strobe_last_nxt;
          strobe_index_r <= strobe_index_nxt;
          strobe_tag_r <= strobe_tag_nxt;
          cap_start_r <= cap_start_nxt;
          window_last_r <= window_last_nxt;
        end
        default: gate_en_r <= '0;
      endcase
    end
  end

  // Lead engine registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_state_r <= L_IDLE;
      lead_age_r <= '0;
      lead_ahead_r <= '0;
      lead_prologue_last_r <= '0;
      lead_stop_r <= 1'b0;
      lead_epoch_r <= 1'b0;
      lead_v1_fall_r <= 1'b0;
      lead_hu_fall_r <= '0;
      lead_hu_fall_pending_r <= 1'b0;
    end else if (i_run_start && tm_state_r == TM_ON) begin
      // The first record is for cycle LEAD + 4 of the run, so the lead starts part way in.
      lead_state_r <= (first_pulse == AGE_W'(LEAD + 4)) ? L_SHIFT : L_PROLOGUE;
      lead_ahead_r <= (first_pulse == AGE_W'(LEAD + 4)) ? AHEAD_W'(1) : AHEAD_W'(0);
      lead_age_r <= '0;
      lead_prologue_last_r <= first_pulse - AGE_W'(LEAD + 5);
      lead_stop_r <= 1'b0;
      lead_epoch_r <= 1'b0;
      lead_v1_fall_r <= 1'b0;
      lead_hu_fall_r <= COUNT_W'(hu_fall_cycle - AGE_W'(LEAD + 5));
      lead_hu_fall_pending_r <= es_run && hu_fall_cycle != AGE_W'(LEAD + 4);
    end else begin
      lead_state_r <= (tm_state_r == TM_RUN && !run_last) ? lead_state_nxt : L_IDLE;
      lead_age_r <= lead_age_nxt;
      lead_ahead_r <= lead_ahead_nxt;
      lead_stop_r <= lead_stop && lead_state_nxt != L_IDLE;
      lead_epoch_r <= lead_epoch_r ^ lead_window_last;
      lead_v1_fall_r <= lead_v1_fall_nxt;
      if (lead_hu_fall_r != '0) lead_hu_fall_r <= lead_hu_fall_r - 1'b1;
      else lead_hu_fall_pending_r <= 1'b0;
    end
  end

  // Cell-side line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i <= LEAD; i++) begin
        line_se_r[i] <= '0;
        line_hu_r[i] <= ALL;
        line_epoch_r[i] <= 1'b0;
        line_tag_r[i] <= 1'b0;
      end
    end else if (tm_state_nxt == TM_RUN && (tm_state_r == TM_RUN || i_run_start)) begin
      if (i_run_start && tm_state_r == TM_ON) begin
        line_se_r[0] <= ALL;
        line_hu_r[0] <= (es_run && hu_fall_cycle == AGE_W'(LEAD + 4)) ? '0 : ALL;
        line_epoch_r[0] <= 1'b0;
        line_tag_r[0] <= 1'b0;
      end else begin
        line_se_r[0] <= record_se;
        line_hu_r[0] <= record_hu;
        line_epoch_r[0] <= lead_epoch_r ^ lead_window_last;
        line_tag_r[0] <= record_tag;
      end
      for (int i = 0; i < LEAD; i++) begin
        line_se_r[i+1] <= line_force[i] ? ALL : line_se_r[i];
        line_hu_r[i+1] <= line_force[i] ? ALL : line_hu_r[i];
        line_epoch_r[i+1] <= line_epoch_r[i];
        line_tag_r[i+1] <= line_force[i] ? 1'b0 : line_tag_r[i];
      end
    end else begin
      for (int i = 0; i <= LEAD; i++) begin
        line_se_r[i] <= (tm_state_nxt == TM_OFF || tm_state_nxt == TM_EXIT) ? '0 : ALL;
        line_hu_r[i] <= ALL;
        line_epoch_r[i] <= 1'b0;
        line_tag_r[i] <= 1'b0;
      end
    end
  end

  // Abort registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_state_r <= AB_NONE;
      abort_count_r <= '0;
      abort_settle_r <= '0;
      abort_window_done_r <= 1'b0;
    end else if (abort_start) begin
      abort_state_r <= AB_WAIT;
      abort_count_r <= COUNT_W'(LEAD - 1);
      abort_settle_r <= settle_max;
      abort_window_done_r <= !committed || window_last_r;
    end else begin
      unique case (abort_state_r)
        AB_WAIT: begin
          abort_window_done_r <= abort_window_done;
          if (abort_count_r != '0) begin
            abort_count_r <= abort_count_r - 1'b1;
          end else if (abort_window_done) begin
            abort_state_r <= (abort_settle_r == '0) ? AB_NONE : AB_SETTLE;
            abort_count_r <= COUNT_W'(abort_settle_r);
          end
        end
        AB_SETTLE: begin
          abort_count_r <= abort_count_r - 1'b1;
          if (abort_count_r == COUNT_W'(1)) abort_state_r <= AB_NONE;
        end
        default: ;
      endcase
    end
  end

  assign o_clk_gate_en = gate_en_r;
  assign o_scan_en = line_se_r[SE_TAP];
  assign o_hold_update = line_hu_r[HU_TAP];
  assign o_strobe = strobe_r;
  assign o_strobe_last = strobe_last_r;
  assign o_strobe_index = strobe_index_r;
  assign o_strobe_tag = strobe_tag_r;
  assign o_cap_start = cap_start_r;
  assign o_window_last = window_last_r;

  // Assertions
`ifndef SYNTHESIS
  logic [NUM_DOMAINS-1:0] se_cell_r[SE_PIPE_STAGES];
  logic [NUM_DOMAINS-1:0] hu_cell_r[HU_PIPE_STAGES];
  logic [NUM_DOMAINS-1:0] se_quiet[8];
  logic [NUM_DOMAINS-1:0] hu_quiet[8];
  logic [NUM_DOMAINS-1:0] se_blocked;
  logic [NUM_DOMAINS-1:0] hu_blocked;
  logic [SETTLE_W-1:0] cell_se_settle;
  logic [SETTLE_W-1:0] cell_hu_settle;

  // Cell-side copy of the distribution pipelines
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < SE_PIPE_STAGES; i++) se_cell_r[i] <= '0;
      for (int i = 0; i < HU_PIPE_STAGES; i++) hu_cell_r[i] <= ALL;
    end else begin
      se_cell_r[0] <= o_scan_en;
      hu_cell_r[0] <= o_hold_update;
      for (int i = 1; i < SE_PIPE_STAGES; i++) se_cell_r[i] <= se_cell_r[i-1];
      for (int i = 1; i < HU_PIPE_STAGES; i++) hu_cell_r[i] <= hu_cell_r[i-1];
    end
  end

  // Settle windows of the event in execution and the one before it, the smaller one wins so that
  // a change of the settle values by an APPLY never raises a false alarm
  /* verilator lint_off UNUSEDSIGNAL */
  clk_cmd_t prev_cmd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  always_ff @(posedge i_clk) if (gate_take) prev_cmd_r <= current_cmd_r;
  assign cell_se_settle = (prev_cmd_r.se_settle < current_cmd_r.se_settle) ? prev_cmd_r.se_settle
      : current_cmd_r.se_settle;
  assign cell_hu_settle = (prev_cmd_r.hu_settle < current_cmd_r.hu_settle) ? prev_cmd_r.hu_settle
      : current_cmd_r.hu_settle;

  // Changes at the cells over the last cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < 8; i++) begin
        se_quiet[i] <= ALL;
        hu_quiet[i] <= ALL;
      end
    end else begin
      se_quiet[0] <= ~(se_cell_r[SE_PIPE_STAGES-1] ^ (SE_PIPE_STAGES > 1 ?
          se_cell_r[SE_PIPE_STAGES-2] : o_scan_en));
      hu_quiet[0] <= ~(hu_cell_r[HU_PIPE_STAGES-1] ^ (HU_PIPE_STAGES > 1 ?
          hu_cell_r[HU_PIPE_STAGES-2] : o_hold_update));
      for (int i = 1; i < 8; i++) begin
        se_quiet[i] <= se_quiet[i-1];
        hu_quiet[i] <= hu_quiet[i-1];
      end
    end
  end
  always_comb begin
    se_blocked = '0;
    hu_blocked = '0;
    for (int i = 0; i < 7; i++) begin
      if (i < int'(cell_se_settle)) se_blocked |= ~se_quiet[i];
      if (i < int'(cell_hu_settle)) hu_blocked |= ~hu_quiet[i];
    end
  end

  // A pulse never falls in a settle window during a run
  a_no_pulse_in_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_RUN && gate_state_r != G_IDLE |->
      (o_clk_gate_en & (se_blocked | hu_blocked)) == '0);

  // Gate enables never mix with the functional values outside a run
  a_functional_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_OFF |-> o_clk_gate_en == ALL && o_scan_en == '0 && o_hold_update == ALL);
  a_idle_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_ON |-> o_clk_gate_en == '0 && o_scan_en == ALL && o_hold_update == ALL);

  // Command handshake
  a_cmd_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire |-> tm_state_r == TM_RUN || i_run_start);
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_state_r != G_WAIT);
  a_update_after_v1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire && i_cmd.kind == CMD_UPDATE |->
      (gate_take ? source_cmd.tag.kind : current_cmd_r.tag.kind) == LOAD_V1);
  a_shift_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire && i_cmd.kind == CMD_SHIFT |-> i_cmd.strobes != '0);
  a_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_fire |-> i_cmd.kind != CMD_RSV);

  // The lead engine must know every command before it needs it
  a_lead_capture_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_RUN && lead_state_r == L_CAPTURE && lead_age_r != '0 |-> lead_known);
  a_lead_shift_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_RUN && lead_state_r == L_SHIFT && lead_known |->
      lead_age_r <= lead_last_age);
  logic lead_was_known_r;
  always_ff @(posedge i_clk) begin
    lead_was_known_r <= lead_known && !lead_advance && lead_state_r != L_IDLE
        && lead_state_r != L_PROLOGUE;
  end
  a_lead_shift_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_RUN && lead_state_r == L_SHIFT && lead_known && !lead_was_known_r |->
      lead_age_r <= lead_mark);
  a_lead_rel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state_r == TM_RUN |-> lead_ahead_r <= AHEAD_W'(2));

  // Launch and capture of each domain in a capture event
  logic [15:0] cycle_r;
  logic [NUM_DOMAINS-1:0] hu_cell_prev_r;
  logic [NUM_DOMAINS-1:0] hu_rise;
  logic [2:0] pulses_r[NUM_DOMAINS];
  logic [15:0] launch_cycle_r[NUM_DOMAINS];
  logic [15:0] capture_cycle_r[NUM_DOMAINS];
  logic [2:0] pulses_now[NUM_DOMAINS];
  logic [15:0] launch_now[NUM_DOMAINS];
  logic [15:0] capture_now[NUM_DOMAINS];
  logic window_ok;

  assign hu_rise = hu_cell_r[HU_PIPE_STAGES-1] & ~hu_cell_prev_r;
  always_comb begin
    window_ok = 1'b1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pulses_now[d]  = (o_cap_start ? 3'd0 : pulses_r[d]) + 3'(o_clk_gate_en[d]);
      launch_now[d]  = o_cap_start ? '0 : launch_cycle_r[d];
      capture_now[d] = o_cap_start ? '0 : capture_cycle_r[d];
      if (current_cmd_r.mode == MODE_ES) begin
        if (hu_rise[d]) launch_now[d] = cycle_r;
      end else if (o_clk_gate_en[d] && pulses_now[d] == 3'd1) begin
        launch_now[d] = cycle_r;
      end
      if (o_clk_gate_en[d]) capture_now[d] = cycle_r;
      if (current_cmd_r.domain_en[d]) begin
        if (current_cmd_r.mode == MODE_ES) begin
          if (pulses_now[d] != 3'd1) window_ok = 1'b0;
          if (capture_now[d] - launch_now[d] != 16'(current_cmd_r.spacing_m1[d])) window_ok = 1'b0;
        end else begin
          if (pulses_now[d] != 3'd2) window_ok = 1'b0;
          if (capture_now[d] - launch_now[d] != 16'(current_cmd_r.spacing_m1[d]) + 1'b1) begin
            window_ok = 1'b0;
          end
        end
      end else if (pulses_now[d] != ((current_cmd_r.mode == MODE_LOS) ? 3'd1 : 3'd0)) begin
        window_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    cycle_r <= cycle_r + 1'b1;
    hu_cell_prev_r <= hu_cell_r[HU_PIPE_STAGES-1];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pulses_r[d] <= pulses_now[d];
      launch_cycle_r[d] <= launch_now[d];
      capture_cycle_r[d] <= capture_now[d];
    end
  end

  a_launch_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_window_last |-> window_ok);

  // Command payload is held while it waits, unless the run is aborted
  a_cmd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && !o_cmd_ready && !i_run_abort |=>
      i_run_abort || (i_cmd_valid && $stable(
      i_cmd
  )));

  // Strobes pulse all domains
  a_strobe_pulses_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strobe && gate_state_r == G_SHIFT |-> o_clk_gate_en == ALL);
  a_abort_done_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort_done |-> abort_state_r != AB_NONE);
  a_abort_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_abort |-> tm_state_r == TM_RUN);
  a_start_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start |-> tm_state_r == TM_ON);
`endif

endmodule
