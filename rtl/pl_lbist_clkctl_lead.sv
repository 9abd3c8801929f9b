// Lead engine of the clock controller. It walks the same events as the gate engine, LEAD cycles
// ahead, and records the scan enable and hold update that the cells must see into a short line,
// one entry a cycle. Each value leaves the line at its own tap, so that after its distribution
// pipeline it reaches the cells in the cycle the gate engine expects. An abort forces the entries
// that lie past the commit point back to their idle values.
module pl_lbist_clkctl_lead
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Run control
    input clk_tm_state_e                 i_tm_state,
    input clk_tm_state_e                 i_tm_state_nxt,
    input logic                          i_run_start,
    input logic                          i_run_last,
    input logic                          i_abort_start,
    input logic          [CLK_AGE_W-1:0] i_first_pulse,
    input logic          [CLK_AGE_W-1:0] i_hu_fall_cycle,
    input logic                          i_es_run,

    // Gate engine
    input clk_gate_state_e i_gate_state,
    input logic            i_gate_take,
    input logic            i_gate_epoch,
    input logic            i_committed,
    input logic            i_slot_valid,
    // Each event's command carries every field, and the lead reads only its own
    /* verilator lint_off UNUSEDSIGNAL */
    input clk_event_t      i_slot,
    input clk_event_t      i_current,
    /* verilator lint_on UNUSEDSIGNAL */

    // Cell-side values
    output logic [NUM_DOMAINS-1:0] o_scan_en,
    output logic [NUM_DOMAINS-1:0] o_hold_update,
    output logic                   o_hu_tag_out
);

  localparam int unsigned LEAD = (SE_PIPE_STAGES > HU_PIPE_STAGES) ? SE_PIPE_STAGES
      : HU_PIPE_STAGES;
  localparam int unsigned SE_TAP = LEAD - SE_PIPE_STAGES;
  localparam int unsigned HU_TAP = LEAD - HU_PIPE_STAGES;
  localparam int unsigned AGE_W = CLK_AGE_W;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned AHEAD_W = 2;
  localparam logic [NUM_DOMAINS-1:0] ALL = '1;

  typedef enum logic [1:0] {
    L_IDLE,
    L_PROLOGUE,
    L_SHIFT,
    L_CAPTURE
  } lead_state_e;

  // Engine state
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
  // The lead's command carries every field, and the lead reads only its own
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

  // Line of cell-side values, entry 0 is the lead engine's cycle
  logic [NUM_DOMAINS-1:0] line_se_r[LEAD+1];
  logic [NUM_DOMAINS-1:0] line_hu_r[LEAD+1];
  logic line_epoch_r[LEAD+1];
  logic line_tag_r[LEAD+1];
  logic line_force[LEAD+1];

  assign lead_stop = lead_stop_r || (i_abort_start && i_committed && lead_epoch_r == i_gate_epoch);

  // Engine step. The lead can be up to two events ahead of the gate engine and may start a SHIFT
  // before its command has arrived, which is safe because scan enable and hold update stay put
  // until the last strobe of a load.
  always_comb begin
    logic [AGE_W-1:0] hu_age;
    logic [AGE_W-1:0] fall_age;
    hu_age   = '0;
    fall_age = '0;
    unique case (lead_ahead_r)
      AHEAD_W'(0): begin
        lead_known = i_gate_state == G_SHIFT || i_gate_state == G_CAPTURE;
        lead_cmd = i_current.cmd;
        lead_mark = i_current.mark;
        lead_last_age = i_current.last;
      end
      AHEAD_W'(1): begin
        lead_known = i_slot_valid;
        lead_cmd = i_slot.cmd;
        lead_mark = i_slot.mark;
        lead_last_age = i_slot.last;
      end
      default: begin
        lead_known = 1'b0;
        lead_cmd = i_slot.cmd;
        lead_mark = i_slot.mark;
        lead_last_age = i_slot.last;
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
    if (i_gate_take) lead_ahead_nxt = lead_ahead_nxt - 1'b1;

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
    if (i_abort_start && (!i_committed || lead_epoch_r != i_gate_epoch)) begin
      record_se = ALL;
      record_hu = ALL;
      record_tag = 1'b0;
      lead_v1_fall_nxt = 1'b0;
      lead_state_nxt = L_IDLE;
    end
    if (!HOLD_LATCH_EN) record_hu = ALL;
  end

  // Line forcing on an abort. Entries of a later epoch lie past the window end of a committed
  // capture, and every entry goes high when nothing is committed.
  always_comb begin
    for (int i = 0; i <= LEAD; i++) begin
      line_force[i] = i_abort_start && (!i_committed || line_epoch_r[i] != i_gate_epoch);
    end
  end

  // Engine registers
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
    end else if (i_run_start && i_tm_state == TM_ON) begin
      // The first record is for cycle LEAD + 4 of the run, so the lead starts part way in.
      lead_state_r <= (i_first_pulse == AGE_W'(LEAD + 4)) ? L_SHIFT : L_PROLOGUE;
      lead_ahead_r <= (i_first_pulse == AGE_W'(LEAD + 4)) ? AHEAD_W'(1) : AHEAD_W'(0);
      lead_age_r <= '0;
      lead_prologue_last_r <= i_first_pulse - AGE_W'(LEAD + 5);
      lead_stop_r <= 1'b0;
      lead_epoch_r <= 1'b0;
      lead_v1_fall_r <= 1'b0;
      lead_hu_fall_r <= COUNT_W'(i_hu_fall_cycle - AGE_W'(LEAD + 5));
      lead_hu_fall_pending_r <= i_es_run && i_hu_fall_cycle != AGE_W'(LEAD + 4);
    end else begin
      lead_state_r <= (i_tm_state == TM_RUN && !i_run_last) ? lead_state_nxt : L_IDLE;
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
    end else if (i_tm_state_nxt == TM_RUN && (i_tm_state == TM_RUN || i_run_start)) begin
      if (i_run_start && i_tm_state == TM_ON) begin
        line_se_r[0] <= ALL;
        line_hu_r[0] <= (i_es_run && i_hu_fall_cycle == AGE_W'(LEAD + 4)) ? '0 : ALL;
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
        line_se_r[i] <= (i_tm_state_nxt == TM_OFF || i_tm_state_nxt == TM_EXIT) ? '0 : ALL;
        line_hu_r[i] <= ALL;
        line_epoch_r[i] <= 1'b0;
        line_tag_r[i] <= 1'b0;
      end
    end
  end

  assign o_scan_en = line_se_r[SE_TAP];
  assign o_hold_update = line_hu_r[HU_TAP];
  assign o_hu_tag_out = line_tag_r[HU_TAP];

  // Assertions
`ifndef SYNTHESIS
  // The lead engine must know every command before it needs it
  a_lead_capture_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tm_state == TM_RUN && lead_state_r == L_CAPTURE && lead_age_r != '0 |-> lead_known);
  a_lead_shift_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tm_state == TM_RUN && lead_state_r == L_SHIFT && lead_known |->
      lead_age_r <= lead_last_age);
  logic lead_was_known_r;
  always_ff @(posedge i_clk) begin
    lead_was_known_r <= lead_known && !lead_advance && lead_state_r != L_IDLE
        && lead_state_r != L_PROLOGUE;
  end
  a_lead_shift_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tm_state == TM_RUN && lead_state_r == L_SHIFT && lead_known && !lead_was_known_r |->
      lead_age_r <= lead_mark);
  a_lead_rel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tm_state == TM_RUN |-> lead_ahead_r <= AHEAD_W'(2));
`endif

endmodule
