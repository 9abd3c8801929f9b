// Run sequencer. It checks the configuration at START and APPLY, runs the prologue, and feeds the
// clock controller one command per event, with one command of lookahead, built from the active
// configuration. It keeps the run cycle, pattern and interval counters, compares every interval
// signature with its checkpoint entry and ends the run with done and pass or fail, or aborted.
module pl_lbist_seq
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter bit DECOMP_EN = 1'b1,
    parameter bit MASK_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // Requests from the registers
    input logic i_start_req,
    input logic i_abort_req,
    input logic i_apply_req,
    input logic i_test_mode,
    input logic i_tm_ready,

    // Configuration
    input  run_cfg_t i_staged_run,
    input  pat_cfg_t i_staged_pat,
    output sched_t   o_staged_sched,
    output logic     o_copy_run,
    output logic     o_copy_pat,
    input  run_cfg_t i_active_run,
    input  pat_cfg_t i_active_pat,
    input  sched_t   i_active_sched,

    // Clock controller
    output logic      o_cmd_valid,
    output clk_cmd_t  o_cmd,
    input  logic      i_cmd_ready,
    output logic      o_run_start,
    output logic      o_run_abort,
    input  logic      i_abort_done,
    input  logic      i_strobe,
    input  logic      i_strobe_last,
    input  load_tag_t i_strobe_tag,
    input  logic      i_cap_start,
    input  logic      i_window_last,

    // Pattern source
    output logic o_seed_load,
    output logic o_gen_fill,
    output logic o_prologue_beat,

    // Signatures and checkpoint table
    input  logic                  i_sig_valid,
    input  logic [CKPT_IDX_W-1:0] i_sig_index,
    input  logic [MISR_WIDTH-1:0] i_sig_value,
    output logic                  o_ckpt_rd_en,
    output logic [CKPT_IDX_W-1:0] o_ckpt_rd_addr,
    input  logic [MISR_WIDTH-1:0] i_ckpt_rd_data,

    // Status
    output logic                         o_busy,
    output logic                         o_checking,
    output logic                         o_start_checking,
    output logic                         o_apply_pending,
    output logic                         o_done,
    output logic                         o_pass,
    output logic                         o_fail,
    output logic                         o_aborted,
    output logic                         o_err_valid,
    output err_code_e                    o_err_code,
    output logic      [     CYCLE_W-1:0] o_run_cycles,
    output logic      [   PATTERN_W-1:0] o_pattern_index,
    output logic      [FAIL_COUNT_W-1:0] o_fail_count,
    output logic      [  CKPT_IDX_W-1:0] o_first_fail,
    output logic                         o_first_fail_valid
);

  localparam int unsigned PROLOGUE_W = 4;
  localparam int unsigned DONE_DELAY = DONE_LATENCY - 1;
  localparam int unsigned ABORT_BOUND = 64;

  typedef enum logic [2:0] {
    ISSUE_IDLE,
    ISSUE_LOAD,
    ISSUE_UPDATE,
    ISSUE_V2,
    ISSUE_CAPTURE,
    ISSUE_FINAL
  } issue_e;

  logic busy_r;
  logic aborting_r;
  logic abort_r;
  logic pending_r;
  logic run_begin;
  logic run_end;
  logic done_set;
  logic abort_end;
  logic copy_pat;

  // Status in the write cycle of a request
  // Requests arrive one cycle after their APB access but are judged by the state in the access
  // cycle, so each status bit is delayed by one cycle here.
  logic busy_d1_r;
  logic checking_d1_r;
  logic pending_d1_r;
  logic tm_ready_d1_r;
  logic test_mode_d1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_d1_r <= 1'b0;
      checking_d1_r <= 1'b0;
      pending_d1_r <= 1'b0;
      tm_ready_d1_r <= 1'b0;
      test_mode_d1_r <= 1'b0;
    end else begin
      busy_d1_r <= busy_r;
      checking_d1_r <= o_checking;
      pending_d1_r <= o_apply_pending;
      tm_ready_d1_r <= i_tm_ready;
      test_mode_d1_r <= i_test_mode;
    end
  end

  // Request decode
  logic start_take;
  logic start_busy;
  logic apply_take;
  logic apply_dup;
  logic start_tm_ok;

  // TM_READY is still set in the cycle after a clear, so a START in that cycle must also see the
  // request itself, or it would run with the clock controller already on its way out.
  assign start_tm_ok = tm_ready_d1_r && test_mode_d1_r;
  assign start_take  = i_start_req && !busy_d1_r && !checking_d1_r;
  assign start_busy  = i_start_req && (busy_d1_r || checking_d1_r);
  assign apply_take  = i_apply_req && busy_d1_r && !checking_d1_r && !pending_d1_r;
  assign apply_dup   = i_apply_req && busy_d1_r && (checking_d1_r || pending_d1_r);

  // Configuration check
  logic check_stage1;
  logic result_valid;
  logic result_apply;
  err_code_e result_code;
  logic result_ok;
  logic apply_accept;

  pl_lbist_cfg_check #(
      .HOLD_LATCH_EN(HOLD_LATCH_EN),
      .DECOMP_EN    (DECOMP_EN),
      .MASK_EN      (MASK_EN)
  ) u_cfg_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (start_take || apply_take),
      .i_req_apply   (apply_take),
      .i_req_tm_ready(start_tm_ok),
      .i_staged_run  (i_staged_run),
      .i_staged_pat  (i_staged_pat),
      .i_active_run  (i_active_run),
      .i_active_mode (i_active_pat.mode),
      .o_staged_sched(o_staged_sched),
      .o_stage1_valid(check_stage1),
      .o_result_valid(result_valid),
      .o_result_apply(result_apply),
      .o_result_code (result_code)
  );

  assign result_ok = result_valid && result_code == ERR_NONE;
  assign run_begin = result_ok && !result_apply;
  assign apply_accept = result_ok && result_apply && busy_r;
  assign o_copy_run = run_begin;
  assign o_checking = start_take || apply_take || check_stage1 || (result_valid && !result_apply);

  // START check in progress
  // The clock controller stays in test mode through the check of a START that test mode admitted,
  // so that a clear in those cycles meets the run start and becomes its abort instead of an exit
  // that the run start can no longer join.
  logic [1:0] start_check_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_check_r <= '0;
    end else begin
      start_check_r <= {start_check_r[0], start_take && start_tm_ok};
    end
  end

  assign o_start_checking = (start_take && start_tm_ok) || start_check_r != '0;

  // Errors
  logic err_valid_r;
  err_code_e err_code_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_code_r  <= ERR_NONE;
    end else begin
      err_valid_r <= (result_valid && !result_ok) || start_busy || apply_dup;
      if (result_valid && !result_ok) err_code_r <= result_code;
      else if (start_busy) err_code_r <= ERR_START_BUSY;
      else if (apply_dup) err_code_r <= ERR_APPLY_PENDING;
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err_code  = err_code_r;

  // APPLY copy at the pattern boundary
  logic pending_now;

  assign pending_now = pending_r || apply_accept;
  assign copy_pat = i_cap_start && pending_now && busy_r && !aborting_r && !o_run_abort;
  assign o_copy_pat = copy_pat;
  assign o_apply_pending = pending_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= pending_now && !copy_pat && !run_end;
    end
  end

  // Abort by request or by test mode leaving
  logic abort_take;

  assign abort_take = !aborting_r && !abort_r
      && ((i_abort_req && busy_d1_r) || (!i_test_mode && busy_r));
  assign o_run_abort = abort_r && busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
      aborting_r <= 1'b0;
    end else begin
      abort_r <= abort_take;
      if (run_end) aborting_r <= 1'b0;
      else if (o_run_abort) aborting_r <= 1'b1;
    end
  end

  // Run end
  logic [DONE_DELAY-1:0] done_pipe_r;
  logic final_strobe;
  logic stopping;

  assign stopping = aborting_r || o_run_abort;
  assign final_strobe = i_strobe && i_strobe_last && i_strobe_tag.kind == LOAD_FINAL && busy_r
      && !stopping;
  assign done_set = done_pipe_r[DONE_DELAY-1] && !stopping;
  assign abort_end = stopping && i_abort_done;
  assign run_end = done_set || abort_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pipe_r <= '0;
    end else if (run_begin || stopping) begin
      done_pipe_r <= '0;
    end else begin
      done_pipe_r <= {done_pipe_r[DONE_DELAY-2:0], final_strobe};
    end
  end

  // Checkpoint compare
  logic cmp_read;
  logic cmp_valid_r;
  logic [CKPT_IDX_W-1:0] cmp_index_r;
  logic [MISR_WIDTH-1:0] cmp_sig_r;
  logic mismatch_r;
  logic [CKPT_IDX_W-1:0] mismatch_index_r;

  assign cmp_read = i_sig_valid && busy_r && i_active_run.compare_en;
  assign o_ckpt_rd_en = cmp_read;
  assign o_ckpt_rd_addr = i_sig_index;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_valid_r <= 1'b0;
      mismatch_r  <= 1'b0;
    end else begin
      cmp_valid_r <= cmp_read;
      mismatch_r  <= cmp_valid_r && i_ckpt_rd_data != cmp_sig_r;
    end
  end

  always_ff @(posedge i_clk) begin
    cmp_index_r <= i_sig_index;
    cmp_sig_r <= i_sig_value;
    mismatch_index_r <= cmp_index_r;
  end

  // Result and status
  logic done_r;
  logic pass_r;
  logic fail_r;
  logic aborted_r;
  logic [FAIL_COUNT_W-1:0] fail_count_r;
  logic [CKPT_IDX_W-1:0] first_fail_r;
  logic first_fail_valid_r;
  logic [CYCLE_W-1:0] cycles_r;
  logic [PATTERN_W-1:0] pattern_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= 1'b0;
      pass_r <= 1'b0;
      fail_r <= 1'b0;
      aborted_r <= 1'b0;
      fail_count_r <= '0;
      first_fail_r <= '0;
      first_fail_valid_r <= 1'b0;
      cycles_r <= '0;
      pattern_r <= '0;
    end else if (run_begin) begin
      busy_r <= 1'b1;
      done_r <= 1'b0;
      pass_r <= 1'b0;
      fail_r <= 1'b0;
      aborted_r <= 1'b0;
      fail_count_r <= '0;
      first_fail_r <= '0;
      first_fail_valid_r <= 1'b0;
      cycles_r <= CYCLE_W'(RUN_CHECK_CYCLES);
      pattern_r <= '0;
    end else begin
      if (run_end) busy_r <= 1'b0;

      if (done_set) begin
        done_r <= 1'b1;
        pass_r <= !(first_fail_valid_r || mismatch_r);
        fail_r <= first_fail_valid_r || mismatch_r;
      end

      if (abort_end) aborted_r <= 1'b1;

      if (mismatch_r) begin
        if (fail_count_r != '1) fail_count_r <= fail_count_r + 1'b1;
        if (!first_fail_valid_r) begin
          first_fail_r <= mismatch_index_r;
          first_fail_valid_r <= 1'b1;
        end
      end

      if (busy_r) cycles_r <= cycles_r + 1'b1;

      if (busy_r && i_window_last) pattern_r <= pattern_r + 1'b1;
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_pass = pass_r;
  assign o_fail = fail_r;
  assign o_aborted = aborted_r;
  assign o_fail_count = fail_count_r;
  assign o_first_fail = first_fail_r;
  assign o_first_fail_valid = first_fail_valid_r;
  assign o_run_cycles = cycles_r;
  assign o_pattern_index = pattern_r;

  // Prologue
  logic run_start_r;
  logic [PROLOGUE_W-1:0] prologue_r;
  logic beat_r;
  logic fill_r;
  logic topup;

  assign topup = DECOMP_EN && i_active_run.topup_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_start_r <= 1'b0;
      prologue_r <= '1;
      beat_r <= 1'b0;
      fill_r <= 1'b0;
    end else begin
      run_start_r <= run_begin;
      if (run_begin) prologue_r <= '0;
      else if (prologue_r != '1) prologue_r <= prologue_r + 1'b1;
      beat_r <= busy_r && !stopping && topup && prologue_r < PROLOGUE_W'(SEED_BEATS);
      fill_r <= busy_r && !stopping
          && prologue_r == (topup ? PROLOGUE_W'(SEED_BEATS) : PROLOGUE_W'(0));
    end
  end

  assign o_run_start = run_start_r;
  assign o_seed_load = run_start_r;
  assign o_prologue_beat = beat_r;
  assign o_gen_fill = fill_r;

  // Command issue state
  issue_e issue_r;
  logic issue_wait_r;
  logic first_r;
  logic last_r;
  logic [PATTERN_W-1:0] left_r;
  logic [INTERVAL_W-1:0] pos_r;
  logic pos_last_r;
  logic [INTERVAL_W-1:0] il_m2_r;
  logic il_one_r;
  logic [CKPT_IDX_W-1:0] cur_interval_r;
  logic [CKPT_IDX_W-1:0] resp_interval_r;
  logic resp_close_r;

  // Command fields
  // The first command of a pattern is offered in the boundary cycle itself, so when the APPLY
  // copy happens at the end of that cycle the command is built from the staged fields.
  logic use_staged;
  pat_cfg_t pat;
  sched_t sched;
  logic ppm;
  load_tag_t load_tag;
  load_tag_t v2_tag;
  load_tag_t final_tag;
  logic cmd_fire;

  assign use_staged = issue_wait_r && copy_pat;
  assign pat = use_staged ? i_staged_pat : i_active_pat;
  assign sched = use_staged ? o_staged_sched : i_active_sched;
  assign ppm = pat.ppm_en;

  always_comb begin
    load_tag = '0;
    load_tag.kind = (pat.mode == MODE_ES) ? LOAD_V1 : LOAD_PATTERN;
    load_tag.compact = !first_r;
    load_tag.close = !first_r && resp_close_r;
    load_tag.interval = first_r ? '0 : resp_interval_r;
    load_tag.mask_beats = pat.mode != MODE_ES && ppm;
    load_tag.seed_beats = topup;
    load_tag.seed_late = topup && ppm;

    v2_tag = '0;
    v2_tag.kind = LOAD_V2;
    v2_tag.mask_beats = ppm;
    v2_tag.seed_beats = topup;
    v2_tag.seed_late = topup && ppm;

    final_tag = '0;
    final_tag.kind = LOAD_FINAL;
    final_tag.compact = 1'b1;
    final_tag.close = 1'b1;
    final_tag.interval = resp_interval_r;
  end

  always_comb begin
    o_cmd = '0;
    o_cmd.divider = pat.divider;
    o_cmd.mode = pat.mode;
    o_cmd.domain_en = pat.domain_en;
    o_cmd.spacing_m1 = pat.spacing_m1;
    o_cmd.launch_offset = sched.launch_offset;
    o_cmd.window = sched.window;
    o_cmd.se_settle = pat.se_settle;
    o_cmd.hu_settle = pat.hu_settle;

    unique case (issue_r)
      ISSUE_LOAD: begin
        o_cmd.kind = CMD_SHIFT;
        o_cmd.strobes = (pat.mode == MODE_LOS) ? i_active_run.chain_len - 1'b1
            : i_active_run.chain_len;
        o_cmd.tag = load_tag;
      end
      ISSUE_UPDATE: begin
        o_cmd.kind = CMD_UPDATE;
        o_cmd.tag  = load_tag;
      end
      ISSUE_V2: begin
        o_cmd.kind = CMD_SHIFT;
        o_cmd.strobes = i_active_run.chain_len;
        o_cmd.tag = v2_tag;
      end
      ISSUE_CAPTURE: begin
        o_cmd.kind = CMD_CAPTURE;
        o_cmd.strobes = (pat.mode == MODE_LOS) ? CHAIN_LEN_W'(1) : '0;
        o_cmd.tag = (pat.mode == MODE_ES) ? v2_tag : load_tag;
      end
      ISSUE_FINAL: begin
        o_cmd.kind = CMD_SHIFT;
        o_cmd.strobes = i_active_run.chain_len;
        o_cmd.tag = final_tag;
      end
      default: o_cmd.kind = CMD_RSV;
    endcase
  end

  assign o_cmd_valid = busy_r && !stopping && issue_r != ISSUE_IDLE
      && (!issue_wait_r || i_cap_start);
  assign cmd_fire = o_cmd_valid && i_cmd_ready;

  // Command issue order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= ISSUE_IDLE;
      issue_wait_r <= 1'b0;
    end else if (run_begin) begin
      issue_r <= ISSUE_LOAD;
      issue_wait_r <= 1'b1;
    end else if (o_run_abort || run_end) begin
      issue_r <= ISSUE_IDLE;
      issue_wait_r <= 1'b0;
    end else begin
      if (run_start_r || i_cap_start) issue_wait_r <= 1'b0;

      if (cmd_fire) begin
        unique case (issue_r)
          ISSUE_LOAD: issue_r <= (pat.mode == MODE_ES) ? ISSUE_UPDATE : ISSUE_CAPTURE;
          ISSUE_UPDATE: issue_r <= ISSUE_V2;
          ISSUE_V2: issue_r <= ISSUE_CAPTURE;
          ISSUE_CAPTURE: begin
            issue_r <= last_r ? ISSUE_FINAL : ISSUE_LOAD;
            issue_wait_r <= !i_cap_start;
          end
          default: issue_r <= ISSUE_IDLE;
        endcase
      end
    end
  end

  // Pattern and interval position of the response being unloaded
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      last_r <= 1'b0;
      left_r <= '0;
      pos_r <= '0;
      pos_last_r <= 1'b0;
      il_m2_r <= '0;
      il_one_r <= 1'b0;
      cur_interval_r <= '0;
      resp_interval_r <= '0;
      resp_close_r <= 1'b0;
    end else if (run_begin) begin
      first_r <= 1'b1;
      last_r <= i_staged_run.pattern_count == PATTERN_W'(1);
      left_r <= i_staged_run.pattern_count;
      pos_r <= '0;
      pos_last_r <= i_staged_run.interval_len == INTERVAL_W'(1);
      il_m2_r <= i_staged_run.interval_len - INTERVAL_W'(2);
      il_one_r <= i_staged_run.interval_len == INTERVAL_W'(1);
      cur_interval_r <= '0;
      resp_interval_r <= '0;
      resp_close_r <= 1'b0;
    end else if (cmd_fire && issue_r == ISSUE_CAPTURE) begin
      first_r <= 1'b0;
      last_r <= left_r == PATTERN_W'(2);
      left_r <= left_r - 1'b1;
      resp_close_r <= pos_last_r;
      resp_interval_r <= cur_interval_r;
      if (pos_last_r) begin
        pos_r <= '0;
        pos_last_r <= il_one_r;
        cur_interval_r <= cur_interval_r + 1'b1;
      end else begin
        pos_r <= pos_r + 1'b1;
        pos_last_r <= pos_r == il_m2_r;
      end
    end
  end

  // Fields the sequencer does not read
  // Stagger only shapes the schedule and the static mask goes to the mask unit. Of the strobe tag
  // only the load kind is needed, to find the final unload.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{
      pat.static_mask,
      pat.stagger_en,
      i_strobe_tag.compact,
      i_strobe_tag.close,
      i_strobe_tag.interval,
      i_strobe_tag.mask_beats,
      i_strobe_tag.seed_beats,
      i_strobe_tag.seed_late
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Assertions
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // Command handshake
  a_cmd_stable :
  assert property (o_cmd_valid && !i_cmd_ready |=> o_run_abort || (o_cmd_valid && $stable(o_cmd)));
  a_cmd_not_in_abort :
  assert property (o_run_abort |-> !o_cmd_valid);

  // One-cycle pulses
  a_run_start_pulse :
  assert property (o_run_start |=> !o_run_start);
  a_gen_fill_pulse :
  assert property (o_gen_fill |=> !o_gen_fill);
  a_run_abort_pulse :
  assert property (o_run_abort |=> !o_run_abort);
  a_copy_run_pulse :
  assert property (o_copy_run |=> !o_copy_run);
  a_copy_pat_pulse :
  assert property (o_copy_pat |=> !o_copy_pat);
  a_copy_exclusive :
  assert property (!(o_copy_run && o_copy_pat));

  // Run outcome
  a_done_one_result :
  assert property (o_done |-> o_pass ^ o_fail);
  a_result_needs_done :
  assert property (!o_done |-> !o_pass && !o_fail);
  a_done_or_aborted :
  assert property (!(o_done && o_aborted));
  a_done_idle :
  assert property (o_done || o_aborted |-> !o_busy);

  // Requests and checks
  a_one_check :
  assert property (start_take || apply_take |-> !check_stage1 && !result_valid);
  a_pending_busy :
  assert property (o_apply_pending |-> o_busy);
  a_copy_pat_busy :
  assert property (o_copy_pat |-> o_busy);
  a_err_code :
  assert property (o_err_valid |-> o_err_code != ERR_NONE);

  // Clock controller responses
  a_abort_done_expected :
  assert property (i_abort_done |-> stopping);
  int abort_wait;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !stopping) abort_wait <= 0;
    else abort_wait <= abort_wait + 1;
  end
  a_abort_done_bound :
  assert property (abort_wait < ABORT_BOUND);
  a_cap_start_busy :
  assert property (i_cap_start |-> o_busy);
`endif

endmodule
