// Test-mode and abort control of the clock controller. We step test mode through entry, idle, run
// and exit, with LEAD plus the larger settle value at each switch, and place the first pulse of a
// run from the active configuration. An abort takes the gate engine's commit point, then waits
// for the cell-side line and any open capture window to drain and for the larger settle before it
// reports done.
module pl_lbist_clkctl_ctrl
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter int unsigned LEAD = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_test_mode,
    // Only the fields that place the first pulse and the settle of a switch are read
    /* verilator lint_off UNUSEDSIGNAL */
    input run_cfg_t i_active_run,
    input pat_cfg_t i_active_pat,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic i_start_checking,
    input  logic i_run_start,
    input  logic i_run_abort,
    output logic o_abort_done,
    output logic o_tm_active,
    output logic o_tm_ready,

    // Gate engine
    input logic i_committed,
    input logic i_window_last,
    input logic i_tail_done,

    // Run control of both engines
    output clk_tm_state_e                 o_tm_state,
    output clk_tm_state_e                 o_tm_state_nxt,
    output logic                          o_run_last,
    output logic                          o_abort_start,
    output logic                          o_accepting,
    output logic          [CLK_AGE_W-1:0] o_first_pulse,
    output logic          [CLK_AGE_W-1:0] o_hu_fall_cycle,
    output logic                          o_es_run
);

  localparam int unsigned AGE_W = CLK_AGE_W;
  localparam int unsigned COUNT_W = 4;

  typedef enum logic [1:0] {
    AB_NONE,
    AB_WAIT,
    AB_SETTLE
  } abort_state_e;

  // Test-mode state
  clk_tm_state_e tm_state_r;
  clk_tm_state_e tm_state_nxt;
  logic [COUNT_W-1:0] tm_count_r;
  logic [COUNT_W-1:0] tm_count_nxt;
  logic [COUNT_W-1:0] switch_cycles;
  logic [SETTLE_W-1:0] settle_max;
  logic run_open;
  logic accepting;
  logic run_last;

  // Prologue
  logic [AGE_W-1:0] first_pulse;
  logic [AGE_W-1:0] hu_fall_cycle;
  logic es_run;

  // Abort
  abort_state_e abort_state_r;
  logic [COUNT_W-1:0] abort_count_r;
  logic [SETTLE_W-1:0] abort_settle_r;
  logic abort_window_done_r;
  logic abort_start;
  logic abort_window_done;
  logic abort_ready;

  // Settle of a test-mode switch
  assign settle_max = (i_active_pat.se_settle > i_active_pat.hu_settle) ? i_active_pat.se_settle
      : i_active_pat.hu_settle;
  assign switch_cycles = COUNT_W'(LEAD) + COUNT_W'(settle_max);

  // Abort start and command acceptance
  assign abort_start = i_run_abort && tm_state_r == TM_RUN && abort_state_r == AB_NONE;
  assign run_open = tm_state_r == TM_RUN || i_run_start;
  assign accepting = run_open && abort_state_r == AB_NONE && !i_run_abort;

  // Prologue placement
  always_comb begin
    es_run = i_active_pat.mode == MODE_ES && HOLD_LATCH_EN;
    hu_fall_cycle = i_active_run.topup_en ? AGE_W'(RUN_FIRST_PULSE_TOPUP) : AGE_W'(RUN_FIRST_PULSE);
    first_pulse = hu_fall_cycle + (es_run ? AGE_W'(i_active_pat.hu_settle) : '0);
  end

  // Abort drain
  assign abort_window_done = abort_window_done_r || i_window_last;
  assign abort_ready = abort_state_r == AB_WAIT && abort_count_r == '0 && abort_window_done;
  always_comb begin
    o_abort_done = 1'b0;
    if (abort_ready && abort_settle_r == '0) o_abort_done = 1'b1;
    if (abort_state_r == AB_SETTLE && abort_count_r == COUNT_W'(1)) o_abort_done = 1'b1;
  end

  assign run_last = o_abort_done || (i_tail_done && abort_state_r == AB_NONE && !abort_start);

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
        end else if (!i_test_mode && !i_start_checking) begin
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
      abort_window_done_r <= !i_committed || i_window_last;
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

  assign o_tm_state = tm_state_r;
  assign o_tm_state_nxt = tm_state_nxt;
  assign o_run_last = run_last;
  assign o_abort_start = abort_start;
  assign o_accepting = accepting;
  assign o_first_pulse = first_pulse;
  assign o_hu_fall_cycle = hu_fall_cycle;
  assign o_es_run = es_run;

  // Assertions
`ifndef SYNTHESIS
  a_abort_done_in_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort_done |-> abort_state_r != AB_NONE);
  a_abort_only_in_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_abort |-> tm_state_r == TM_RUN);
  a_start_only_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_start |-> tm_state_r == TM_ON);
`endif

endmodule
