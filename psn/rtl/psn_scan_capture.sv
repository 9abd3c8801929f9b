// Scan node clock and scan-enable control. One state machine walks test-mode entry and exit, the
// single-pulse and handshake capture procedures, and the busy wait for a quiet acknowledge after a
// timeout or a RESET. Every core output is a register loaded from the next state, and the shift
// pulses of a load come in from the slice while the machine is idle.
module psn_scan_capture
  import psn_pkg::*;
#(
    parameter int unsigned MUX_SETTLE = MUX_SETTLE_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frames, in the cycle of the header's last word
    input  logic                        i_sof,
    input  logic                        i_hdr_vld,
    input  frame_type_e                 i_hdr_type,
    input  logic                        i_hdr_mine,
    input  logic        [HDR_GAP_W-1:0] i_hdr_gap,
    input  logic                        i_load_cfg_ok,
    output logic                        o_load_take,

    // Configuration
    input logic                     i_ctrl_wr,
    input logic                     i_ctrl_wr_test_mode,
    input logic                     i_ctrl_wr_enable,
    input logic                     i_test_mode,
    input logic                     i_enable,
    input logic                     i_cap_hs,
    input logic [MODE_SETTLE_W-1:0] i_settle,

    // Shift pulse of the load, decided in the cycle before the pulse
    input logic i_shift,

    // Core
    input  logic i_cap_ack,
    output logic o_se,
    output logic o_clk_en,
    output logic o_clk_sel_func,
    output logic o_cap_req,

    // Status events
    output logic o_cfg_err,
    output logic o_cap_overrun,
    output logic o_cap_timeout,
    output logic o_busy_err
);

  localparam int unsigned SWITCH_W = $clog2(MUX_SETTLE);
  localparam int unsigned STEP_W = SWITCH_W > MODE_SETTLE_W ? SWITCH_W : MODE_SETTLE_W;
  localparam int unsigned SETTLE_MAX = (1 << MODE_SETTLE_W) - 1;
  localparam int unsigned WINDOW_W = $clog2(MUX_SETTLE + SETTLE_MAX + 3);
  localparam int unsigned QUIET_W = $clog2(ACK_QUIET);
  localparam logic [STEP_W-1:0] SWITCH_STEPS = STEP_W'(MUX_SETTLE - 1);
  localparam logic [QUIET_W-1:0] QUIET_LAST = QUIET_W'(ACK_QUIET - 1);
  localparam logic [WINDOW_W-1:0] WINDOW_BASE = WINDOW_W'(MUX_SETTLE + 2);
  localparam logic [HDR_GAP_W-1:0] SINGLE_BASE = HDR_GAP_W'(1);
  localparam logic [HDR_GAP_W-1:0] HANDSHAKE_BASE = HDR_GAP_W'(2 * MUX_SETTLE + 9);

  // The timeout count starts at G - S - TIMEOUT_BASE in h + 1 and reaches zero in cycle T
  localparam logic [HDR_GAP_W-1:0] TIMEOUT_BASE = HDR_GAP_W'(MUX_SETTLE + 8);

  typedef enum logic [4:0] {
    ST_FUNC,
    ST_EXIT_SEL,
    ST_EXIT_GATE,
    ST_ENTRY,
    ST_IDLE,
    ST_SP_PRE,
    ST_SP_PULSE,
    ST_SP_POST,
    ST_HS_PRE,
    ST_HS_SWITCH,
    ST_HS_WAIT,
    ST_HS_REQ,
    ST_HS_ACK,
    ST_QUIET,
    ST_BACK,
    ST_POST,
    ST_SETTLE
  } cap_state_e;

  cap_state_e                     state_r;
  cap_state_e                     state_nxt;
  logic       [       STEP_W-1:0] step_r;
  logic       [       STEP_W-1:0] step_nxt;
  logic       [    HDR_GAP_W-1:0] timeout_r;
  logic       [    HDR_GAP_W-1:0] timeout_nxt;
  logic       [MODE_SETTLE_W-1:0] settle_r;
  logic       [MODE_SETTLE_W-1:0] settle_nxt;
  logic                           busy_r;
  logic                           busy_nxt;
  logic                           req_first_r;
  logic       [      QUIET_W-1:0] quiet_r;
  logic       [     WINDOW_W-1:0] window_r;

  logic                           ack_s;
  logic                           se_r;
  logic                           se_nxt;
  logic                           clk_en_r;
  logic                           clk_en_nxt;
  logic                           sel_func_r;
  logic                           sel_func_nxt;
  logic                           cap_req_r;

  logic                           enter;
  logic                           leave;
  logic                           disable_wr;
  logic                           stop;
  logic                           in_window;
  logic                           running;
  logic                           busy;
  logic                           ready;
  logic                           capture_hdr;
  logic                           load_hdr;
  logic                           reset_hdr;
  logic       [    HDR_GAP_W-1:0] least_gap;
  logic                           capture_start;
  logic                           quiet_now;
  logic                           timed_out;
  logic                           last_step;
  logic                           no_settle;
  logic       [       STEP_W-1:0] settle_steps;

  // Acknowledge synchronizer
  pl_lbist_sync2 #(
      .WIDTH(1)
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_cap_ack),
      .o_q    (ack_s)
  );

  // Test mode changes, only on a change of the bit
  assign enter = i_ctrl_wr && i_ctrl_wr_test_mode && !i_test_mode;
  assign leave = i_ctrl_wr && !i_ctrl_wr_test_mode && i_test_mode;
  assign disable_wr = i_ctrl_wr && !i_ctrl_wr_enable;

  // Node state seen by a header
  assign in_window = window_r != '0;
  assign busy = busy_r && state_r inside {ST_QUIET, ST_BACK, ST_POST, ST_SETTLE};
  assign running = !busy_r && state_r inside {ST_SP_PRE, ST_SP_PULSE, ST_SP_POST, ST_HS_PRE,
      ST_HS_SWITCH, ST_HS_WAIT, ST_HS_REQ, ST_HS_ACK, ST_BACK, ST_POST};
  assign ready = i_test_mode && i_enable && !in_window && state_r == ST_IDLE;

  assign capture_hdr = i_hdr_vld && i_hdr_type == FRAME_CAPTURE;
  assign load_hdr = i_hdr_vld && i_hdr_type == FRAME_LOAD && i_hdr_mine;
  assign reset_hdr = i_hdr_vld && i_hdr_type == FRAME_RESET;

  // Clearing ENABLE stops a capture as a RESET does
  assign stop = (reset_hdr || disable_wr) && running;

  assign least_gap = (HDR_GAP_W'(i_settle) << 1) + (i_cap_hs ? HANDSHAKE_BASE : SINGLE_BASE);
  assign capture_start = capture_hdr && ready && i_hdr_gap >= least_gap;

  assign o_load_take = load_hdr && ready && i_load_cfg_ok;
  assign o_cfg_err = ready && ((capture_hdr && i_hdr_gap < least_gap) ||
                               (load_hdr && !i_load_cfg_ok));
  assign o_busy_err = (capture_hdr || load_hdr) && (in_window || (i_test_mode && i_enable && busy));
  assign o_cap_overrun = i_sof && running;

  // Acknowledge quiet count, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) quiet_r <= '0;
    else if (ack_s) quiet_r <= '0;
    else if (quiet_r != QUIET_LAST) quiet_r <= quiet_r + QUIET_W'(1);
  end

  assign quiet_now = !ack_s && quiet_r == QUIET_LAST;
  assign timed_out = timeout_r == '0 &&
      (state_r == ST_HS_WAIT || (state_r == ST_HS_REQ && (req_first_r || !ack_s)));
  assign last_step = step_r == '0;
  assign no_settle = settle_r == '0;
  assign settle_steps = STEP_W'(settle_r) - STEP_W'(1);

  // Window after a test-mode change in which LOAD and CAPTURE are refused
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) window_r <= '0;
    else if (enter || leave) window_r <= WINDOW_BASE + WINDOW_W'(i_settle);
    else if (in_window) window_r <= window_r - WINDOW_W'(1);
  end

  // Next state
  always_comb begin
    state_nxt = state_r;
    step_nxt = last_step ? step_r : step_r - STEP_W'(1);
    timeout_nxt = timeout_r == '0 ? timeout_r : timeout_r - HDR_GAP_W'(1);
    settle_nxt = settle_r;
    busy_nxt = busy_r;

    unique case (state_r)
      ST_EXIT_SEL: begin
        state_nxt = ST_EXIT_GATE;
        step_nxt  = SWITCH_STEPS;
      end
      ST_EXIT_GATE: if (last_step) state_nxt = ST_FUNC;
      ST_ENTRY: state_nxt = ST_IDLE;
      ST_IDLE: begin
        if (capture_start) begin
          settle_nxt = i_settle;
          timeout_nxt = i_hdr_gap - HDR_GAP_W'(i_settle) - TIMEOUT_BASE;
          step_nxt = STEP_W'(i_settle) - STEP_W'(1);
          if (i_cap_hs) begin
            state_nxt = ST_HS_PRE;
            if (i_settle == '0) begin
              state_nxt = ST_HS_SWITCH;
              step_nxt  = SWITCH_STEPS;
            end
          end else begin
            state_nxt = i_settle == '0 ? ST_SP_PULSE : ST_SP_PRE;
          end
        end
      end
      ST_SP_PRE: if (last_step) state_nxt = ST_SP_PULSE;
      ST_SP_PULSE: begin
        state_nxt = no_settle ? ST_IDLE : ST_SP_POST;
        step_nxt  = settle_steps;
      end
      ST_SP_POST: if (last_step) state_nxt = ST_IDLE;
      ST_HS_PRE: begin
        if (last_step) begin
          state_nxt = ST_HS_SWITCH;
          step_nxt  = SWITCH_STEPS;
        end
      end
      ST_HS_SWITCH: if (last_step) state_nxt = ack_s ? ST_HS_WAIT : ST_HS_REQ;
      ST_HS_WAIT: if (!ack_s) state_nxt = ST_HS_REQ;
      ST_HS_REQ: if (!req_first_r && ack_s) state_nxt = ST_HS_ACK;
      ST_HS_ACK: begin
        if (!ack_s) begin
          state_nxt = ST_BACK;
          step_nxt  = SWITCH_STEPS;
        end
      end
      ST_QUIET: begin
        if (quiet_now) begin
          state_nxt = ST_BACK;
          step_nxt  = SWITCH_STEPS;
        end
      end
      ST_BACK: begin
        if (last_step) begin
          state_nxt = no_settle ? ST_IDLE : ST_POST;
          step_nxt  = settle_steps;
        end
      end
      ST_POST, ST_SETTLE: if (last_step) state_nxt = ST_IDLE;
      default: ;
    endcase

    if (timed_out) begin
      state_nxt = ST_QUIET;
      busy_nxt  = 1'b1;
    end

    // RESET stops a capture that runs
    if (stop) begin
      if (state_r inside {ST_SP_PRE, ST_SP_PULSE, ST_SP_POST}) begin
        step_nxt  = settle_steps;
        state_nxt = no_settle ? ST_IDLE : ST_SETTLE;
        busy_nxt  = !no_settle;
      end else begin
        state_nxt = ST_QUIET;
        busy_nxt  = 1'b1;
      end
    end

    if (state_nxt == ST_IDLE) busy_nxt = 1'b0;

    // Test mode changes override everything
    if (leave) begin
      state_nxt = ST_EXIT_SEL;
      busy_nxt  = 1'b0;
    end else if (enter) begin
      state_nxt  = ST_ENTRY;
      settle_nxt = i_settle;
      busy_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_FUNC;
      step_r <= '0;
      timeout_r <= '0;
      settle_r <= '0;
      busy_r <= 1'b0;
      req_first_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      step_r <= step_nxt;
      timeout_r <= timeout_nxt;
      settle_r <= settle_nxt;
      busy_r <= busy_nxt;
      req_first_r <= state_nxt == ST_HS_REQ && state_r != ST_HS_REQ;
    end
  end

  // Core outputs from the next state
  always_comb begin
    se_nxt = se_r;
    clk_en_nxt = 1'b0;
    sel_func_nxt = sel_func_r;
    unique case (state_nxt)
      ST_FUNC: begin
        clk_en_nxt   = 1'b1;
        sel_func_nxt = 1'b1;
      end
      ST_EXIT_SEL: se_nxt = 1'b0;
      ST_EXIT_GATE: begin
        se_nxt = 1'b0;
        sel_func_nxt = 1'b1;
      end
      ST_IDLE: begin
        se_nxt = 1'b1;
        clk_en_nxt = i_shift;
        sel_func_nxt = 1'b0;
      end
      ST_SP_PRE, ST_HS_PRE: begin
        se_nxt = 1'b0;
        sel_func_nxt = 1'b0;
      end
      ST_SP_PULSE: begin
        se_nxt = 1'b0;
        clk_en_nxt = 1'b1;
        sel_func_nxt = 1'b0;
      end
      ST_SP_POST, ST_POST: begin
        se_nxt = 1'b1;
        sel_func_nxt = 1'b0;
      end
      ST_HS_SWITCH, ST_HS_WAIT, ST_HS_REQ, ST_HS_ACK: begin
        se_nxt = 1'b0;
        sel_func_nxt = 1'b1;
      end
      ST_BACK: sel_func_nxt = 1'b0;
      ST_SETTLE: se_nxt = 1'b1;
      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      se_r <= 1'b0;
      clk_en_r <= 1'b1;
      sel_func_r <= 1'b1;
      cap_req_r <= 1'b0;
    end else begin
      se_r <= se_nxt;
      clk_en_r <= clk_en_nxt;
      sel_func_r <= sel_func_nxt;
      cap_req_r <= state_nxt == ST_HS_REQ;
    end
  end

  assign o_se = se_r;
  assign o_clk_en = clk_en_r;
  assign o_clk_sel_func = sel_func_r;
  assign o_cap_req = cap_req_r;
  assign o_cap_timeout = timed_out;

  // Assertions
`ifndef SYNTHESIS
  logic [STEP_W:0] se_age_r;

  // Cycles for which o_se has shown its value, this one included, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || se_nxt != se_r) se_age_r <= (STEP_W + 1)'(1);
    else if (se_age_r != '1) se_age_r <= se_age_r + (STEP_W + 1)'(1);
  end

  // No pulse inside a settle window
  a_no_pulse_in_settle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_test_mode && o_clk_en |-> se_age_r > (STEP_W + 1)'(settle_r));

  a_shift_only_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shift |-> state_r == ST_IDLE);

  // The clock select moves only while the gate is closed. A handshake with S = 0 right after a
  // LOAD can move it in the cycle after the last shift pulse, which is safe because the mux drops
  // its i_clk side only two falling edges later, after that pulse's high phase.
  a_select_with_gate_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(sel_func_r) |-> !clk_en_r);

  // The gate stays closed for the mux switch after a select change
  a_gate_after_switch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      sel_func_r
  ) |-> !clk_en_r [* MUX_SETTLE]);

  // The core's own controller gives the capture pulses, so the i_clk gate stays closed
  a_request_gate_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_req_r |-> !clk_en_r && sel_func_r);

  a_handshake_gate_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_HS_SWITCH, ST_HS_WAIT, ST_HS_REQ, ST_HS_ACK, ST_QUIET, ST_BACK} |-> !clk_en_r);

  // The least gap leaves room for a request before the timeout
  a_timeout_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_HS_SWITCH |-> timeout_r > HDR_GAP_W'(step_r));

  a_test_mode_states :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r inside {ST_FUNC, ST_EXIT_SEL, ST_EXIT_GATE} |-> !i_test_mode);

  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(capture_start && o_load_take));

  a_busy_only_after_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      busy_r |-> state_r inside {ST_QUIET, ST_BACK, ST_POST, ST_SETTLE});
`endif

endmodule
