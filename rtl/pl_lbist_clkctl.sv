// Clock controller. A gate engine walks the sequencer's commands in real time and drives the gate
// enables and data-path strobes. A lead engine walks the same commands LEAD cycles ahead and
// produces the scan enable and hold update that the cells must see, each handed out exactly its
// own pipeline depth early. A control part steps test mode through entry and exit, and handles the
// commit point of an abort and the drain after it.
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
    input run_cfg_t i_active_run,
    input pat_cfg_t i_active_pat,

    input  logic i_start_checking,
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
  localparam logic [NUM_DOMAINS-1:0] ALL = '1;

  // Run control
  clk_tm_state_e tm_state;
  clk_tm_state_e tm_state_nxt;
  logic run_last;
  logic abort_start;
  logic accepting;
  logic [CLK_AGE_W-1:0] first_pulse;
  logic [CLK_AGE_W-1:0] hu_fall_cycle;
  logic es_run;

  // Gate engine state
  clk_gate_state_e gate_state;
  logic gate_take;
  logic gate_epoch;
  logic committed;
  logic tail_done;
  logic slot_valid;
  clk_event_t slot;
  clk_event_t current;

  // Lead engine tag of an ES launch
  logic hu_tag_out;

  pl_lbist_clkctl_ctrl #(
      .HOLD_LATCH_EN(HOLD_LATCH_EN),
      .LEAD         (LEAD)
  ) u_ctrl (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_test_mode     (i_test_mode),
      .i_active_run    (i_active_run),
      .i_active_pat    (i_active_pat),
      .i_start_checking(i_start_checking),
      .i_run_start     (i_run_start),
      .i_run_abort     (i_run_abort),
      .o_abort_done    (o_abort_done),
      .o_tm_active     (o_tm_active),
      .o_tm_ready      (o_tm_ready),
      .i_committed     (committed),
      .i_window_last   (o_window_last),
      .i_tail_done     (tail_done),
      .o_tm_state      (tm_state),
      .o_tm_state_nxt  (tm_state_nxt),
      .o_run_last      (run_last),
      .o_abort_start   (abort_start),
      .o_accepting     (accepting),
      .o_first_pulse   (first_pulse),
      .o_hu_fall_cycle (hu_fall_cycle),
      .o_es_run        (es_run)
  );

  pl_lbist_clkctl_gate u_gate (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tm_state    (tm_state),
      .i_tm_state_nxt(tm_state_nxt),
      .i_run_start   (i_run_start),
      .i_run_last    (run_last),
      .i_abort_start (abort_start),
      .i_accepting   (accepting),
      .i_first_pulse (first_pulse),
      .i_hu_tag_out  (hu_tag_out),
      .i_cmd_valid   (i_cmd_valid),
      .i_cmd         (i_cmd),
      .o_cmd_ready   (o_cmd_ready),
      .o_strobe      (o_strobe),
      .o_strobe_last (o_strobe_last),
      .o_strobe_index(o_strobe_index),
      .o_strobe_tag  (o_strobe_tag),
      .o_cap_start   (o_cap_start),
      .o_window_last (o_window_last),
      .o_clk_gate_en (o_clk_gate_en),
      .o_gate_state  (gate_state),
      .o_gate_take   (gate_take),
      .o_gate_epoch  (gate_epoch),
      .o_committed   (committed),
      .o_tail_done   (tail_done),
      .o_slot_valid  (slot_valid),
      .o_slot        (slot),
      .o_current     (current)
  );

  pl_lbist_clkctl_lead #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_lead (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_tm_state     (tm_state),
      .i_tm_state_nxt (tm_state_nxt),
      .i_run_start    (i_run_start),
      .i_run_last     (run_last),
      .i_abort_start  (abort_start),
      .i_first_pulse  (first_pulse),
      .i_hu_fall_cycle(hu_fall_cycle),
      .i_es_run       (es_run),
      .i_gate_state   (gate_state),
      .i_gate_take    (gate_take),
      .i_gate_epoch   (gate_epoch),
      .i_committed    (committed),
      .i_slot_valid   (slot_valid),
      .i_slot         (slot),
      .i_current      (current),
      .o_scan_en      (o_scan_en),
      .o_hold_update  (o_hold_update),
      .o_hu_tag_out   (hu_tag_out)
  );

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
  always_ff @(posedge i_clk) if (gate_take) prev_cmd_r <= current.cmd;
  assign cell_se_settle = (prev_cmd_r.se_settle < current.cmd.se_settle) ? prev_cmd_r.se_settle
      : current.cmd.se_settle;
  assign cell_hu_settle = (prev_cmd_r.hu_settle < current.cmd.hu_settle) ? prev_cmd_r.hu_settle
      : current.cmd.hu_settle;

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
      tm_state == TM_RUN && gate_state != G_IDLE |->
      (o_clk_gate_en & (se_blocked | hu_blocked)) == '0);

  // Gate enables never mix with the functional values outside a run
  a_functional_off :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state == TM_OFF |-> o_clk_gate_en == ALL && o_scan_en == '0 && o_hold_update == ALL);
  a_idle_on :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tm_state == TM_ON |-> o_clk_gate_en == '0 && o_scan_en == ALL && o_hold_update == ALL);

  // Commands arrive only in a run
  a_cmd_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cmd_valid && o_cmd_ready |-> tm_state == TM_RUN || i_run_start);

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
      if (current.cmd.mode == MODE_ES) begin
        if (hu_rise[d]) launch_now[d] = cycle_r;
      end else if (o_clk_gate_en[d] && pulses_now[d] == 3'd1) begin
        launch_now[d] = cycle_r;
      end
      if (o_clk_gate_en[d]) capture_now[d] = cycle_r;
      if (current.cmd.domain_en[d]) begin
        if (current.cmd.mode == MODE_ES) begin
          if (pulses_now[d] != 3'd1) window_ok = 1'b0;
          if (capture_now[d] - launch_now[d] != 16'(current.cmd.spacing_m1[d])) window_ok = 1'b0;
        end else begin
          if (pulses_now[d] != 3'd2) window_ok = 1'b0;
          if (capture_now[d] - launch_now[d] != 16'(current.cmd.spacing_m1[d]) + 1'b1) begin
            window_ok = 1'b0;
          end
        end
      end else if (pulses_now[d] != ((current.cmd.mode == MODE_LOS) ? 3'd1 : 3'd0)) begin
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

`endif

endmodule
