// Gate engine of the clock controller. It takes the sequencer's commands through a one-entry slot
// and walks each event in real time, one age step a cycle, to register the gate enables and the
// data-path strobes. It also tells whether an abort has passed the commit point, which holds in a
// LOC or LOS capture window and in ES from the cycle the first launch leaves the block.
module pl_lbist_clkctl_gate
  import pl_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input clk_tm_state_e                 i_tm_state,
    input clk_tm_state_e                 i_tm_state_nxt,
    input logic                          i_run_start,
    input logic                          i_run_last,
    input logic                          i_abort_start,
    input logic                          i_accepting,
    input logic          [CLK_AGE_W-1:0] i_first_pulse,

    // ES launch tag at the hold-update output of the lead engine
    input logic i_hu_tag_out,

    // Commands
    input  logic     i_cmd_valid,
    input  clk_cmd_t i_cmd,
    output logic     o_cmd_ready,

    // Data-path strobes
    output logic                        o_strobe,
    output logic                        o_strobe_last,
    output logic      [CHAIN_LEN_W-1:0] o_strobe_index,
    output load_tag_t                   o_strobe_tag,
    output logic                        o_cap_start,
    output logic                        o_window_last,

    output logic [NUM_DOMAINS-1:0] o_clk_gate_en,

    // Engine state for the lead engine and the control
    output clk_gate_state_e o_gate_state,
    output logic            o_gate_take,
    output logic            o_gate_epoch,
    output logic            o_committed,
    output logic            o_tail_done,
    output logic            o_slot_valid,
    output clk_event_t      o_slot,
    output clk_event_t      o_current
);

  localparam int unsigned AGE_W = CLK_AGE_W;
  localparam int unsigned TAIL_W = 3;
  localparam logic [TAIL_W-1:0] TAIL_CYCLES = TAIL_W'(DONE_LATENCY - 2);
  localparam logic [NUM_DOMAINS-1:0] ALL = '1;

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

  // Command slot and the command in execution
  logic slot_valid_r;
  clk_cmd_t slot_cmd_r;
  logic [AGE_W-1:0] slot_mark_r;
  logic [AGE_W-1:0] slot_last_r;
  clk_cmd_t current_cmd_r;
  logic [AGE_W-1:0] current_mark_r;
  logic [AGE_W-1:0] current_last_r;
  logic cmd_fire;
  logic cmd_store;

  // Engine state
  clk_gate_state_e gate_state_r;
  clk_gate_state_e gate_state_nxt;
  clk_gate_state_e gate_state_step;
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
  // The next command carries every field, and the engine reads only its own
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

  // Commit point
  logic committed;
  logic es_commit_r;

  // Outputs for the next cycle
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

  // Commit point and stop
  assign committed = gate_window_r || gate_window_nxt || es_commit_r || i_hu_tag_out;
  assign gate_stop = gate_stop_r || (i_abort_start && committed);

  // Command handshake
  assign o_cmd_ready = i_accepting && (!slot_valid_r || gate_take_slot);
  assign cmd_fire = i_cmd_valid && o_cmd_ready;
  assign cmd_store = cmd_fire && i_cmd.kind != CMD_UPDATE && !(gate_take && !gate_take_slot);

  // Engine step
  always_comb begin
    source_cmd = slot_valid_r ? slot_cmd_r : i_cmd;
    source_mark = slot_valid_r ? slot_mark_r : mark_age(i_cmd);
    source_last = slot_valid_r ? slot_last_r : last_age(i_cmd);
    source_ok = slot_valid_r || (i_cmd_valid && i_accepting && i_cmd.kind != CMD_UPDATE);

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

    if (i_run_start && i_tm_state == TM_ON) gate_age_nxt = '0;
  end

  // Aborts, run end and run start
  assign gate_at_window_end = gate_state_r == G_CAPTURE && gate_age_r == gate_window_end;
  always_comb begin
    gate_state_nxt = gate_state_step;
    if (i_abort_start && (!committed || gate_at_window_end)) begin
      gate_state_nxt = G_IDLE;
    end
    if (i_tm_state != TM_RUN || i_run_last) gate_state_nxt = G_IDLE;
    if (i_run_start && i_tm_state == TM_ON) gate_state_nxt = G_PROLOGUE;
  end

  // Commit test on the step before any abort is applied
  assign next_cmd = gate_take ? source_cmd : current_cmd_r;
  assign next_mark = gate_take ? source_mark : current_mark_r;
  assign next_window_end = next_mark + AGE_W'(next_cmd.window) - 1'b1;
  assign next_in_window = gate_age_nxt >= next_mark && gate_age_nxt <= next_window_end;
  assign next_is_window = gate_state_step == G_CAPTURE && next_cmd.mode != MODE_ES;
  assign gate_window_nxt = next_is_window && next_in_window;

  // Outputs for the next cycle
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
      if ((i_abort_start && !committed) || i_run_last
          || (i_tm_state != TM_RUN && !i_run_start)) begin
        slot_valid_r <= 1'b0;
      end

      if (gate_take) begin
        current_cmd_r  <= source_cmd;
        current_mark_r <= source_mark;
        current_last_r <= source_last;
      end
    end
  end

  // Engine registers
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
      es_commit_r <= (es_commit_r || i_hu_tag_out) && !window_last_r;
      if (i_run_start && i_tm_state == TM_ON) begin
        gate_prologue_last_r <= i_first_pulse - AGE_W'(5);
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
      unique case (i_tm_state_nxt)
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

  assign o_clk_gate_en = gate_en_r;
  assign o_strobe = strobe_r;
  assign o_strobe_last = strobe_last_r;
  assign o_strobe_index = strobe_index_r;
  assign o_strobe_tag = strobe_tag_r;
  assign o_cap_start = cap_start_r;
  assign o_window_last = window_last_r;

  assign o_gate_state = gate_state_r;
  assign o_gate_take = gate_take;
  assign o_gate_epoch = gate_epoch_r;
  assign o_committed = committed;
  assign o_tail_done = gate_state_r == G_TAIL && gate_tail_r == '0;
  assign o_slot_valid = slot_valid_r;
  assign o_slot = '{cmd: slot_cmd_r, mark: slot_mark_r, last: slot_last_r};
  assign o_current = '{cmd: current_cmd_r, mark: current_mark_r, last: current_last_r};

  // Assertions
`ifndef SYNTHESIS
  // The engine never waits for a command
  a_no_underrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gate_state_r != G_WAIT);

  // Command handshake
  a_update_after_v1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire && i_cmd.kind == CMD_UPDATE |->
      (gate_take ? source_cmd.tag.kind : current_cmd_r.tag.kind) == LOAD_V1);
  a_shift_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_fire && i_cmd.kind == CMD_SHIFT |-> i_cmd.strobes != '0);
  a_cmd_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_fire |-> i_cmd.kind != CMD_RSV);

  // Strobes pulse all domains
  a_strobe_pulses_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_strobe && gate_state_r == G_SHIFT |-> o_clk_gate_en == ALL);
`endif

endmodule
