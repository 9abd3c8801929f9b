// Configuration check and capture schedule. Two pipeline stages run every cycle on the staged
// pattern fields and on the run fields picked by the request (staged at START, active at APPLY).
// The first stage computes the individual check flags and the stagger placement, the second the
// overhead and the error code. A request in cycle c is answered in cycle c + 2, and the schedule
// of the staged fields is valid two cycles after they last changed.
module pl_lbist_cfg_check
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter bit DECOMP_EN = 1'b1,
    parameter bit MASK_EN = 1'b1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_req_valid,
    input  logic         i_req_apply,
    input  logic         i_req_tm_ready,
    input  run_cfg_t     i_staged_run,
    input  pat_cfg_t     i_staged_pat,
    input  run_cfg_t     i_active_run,
    input  launch_mode_e i_active_mode,
    output sched_t       o_staged_sched,
    output logic         o_stage1_valid,
    output logic         o_result_valid,
    output logic         o_result_apply,
    output err_code_e    o_result_code
);

  // Internal offsets and window are wide enough for refused placements too
  localparam int unsigned POS_W = 6;
  localparam int unsigned SUM_W = 7;

  typedef logic [POS_W-1:0] pos_t;
  typedef logic [SUM_W-1:0] sum_t;

  typedef struct packed {
    logic mode_invalid;
    logic no_hold_latch;
    logic no_decomp;
    logic no_mask;
    logic divider;
    logic chan_divider;
    logic chain_len;
    logic len_channel;
    logic pattern_count;
    logic interval_len;
    logic interval_count;
    logic domain_empty;
    logic se_settle;
    logic hu_settle;
  } flags_t;

  // Stage 0: field decode
  run_cfg_t run;
  pat_cfg_t pat;
  logic [NUM_DOMAINS-1:0][SPACING_W:0] spacing;
  logic channel_use;
  logic run_checks;

  assign run = i_req_apply ? i_active_run : i_staged_run;
  assign pat = i_staged_pat;
  assign channel_use = run.topup_en | run.scanout_en | pat.ppm_en;
  assign run_checks = !i_req_apply;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      spacing[d] = {1'b0, pat.spacing_m1[d]} + 1'b1;
    end
  end

  // Stage 0: check flags
  flags_t flags;
  logic [NUM_DOMAINS-1:0] se_over;
  logic [NUM_DOMAINS-1:0] hu_over;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      se_over[d] = pat.domain_en[d] && ({1'b0, pat.se_settle} >= {1'b0, spacing[d]});
      hu_over[d] = pat.domain_en[d] && ({1'b0, pat.hu_settle} >= {1'b0, spacing[d]});
    end

    flags.mode_invalid = pat.mode == MODE_RSV || (i_req_apply && pat.mode != i_active_mode);
    flags.no_hold_latch = !HOLD_LATCH_EN && pat.mode == MODE_ES;
    flags.no_decomp = !DECOMP_EN && channel_use;
    flags.no_mask = !MASK_EN && pat.ppm_en;
    flags.divider = pat.divider == '0 || pat.divider > DIV_W'(MAX_DIVIDER);
    flags.chan_divider = pat.divider == DIV_W'(1) && channel_use;
    flags.chain_len = run_checks && (run.chain_len < CHAIN_LEN_W'(MIN_LOAD_LEN)
        || run.chain_len > CHAIN_LEN_W'(MAX_CHAIN_LEN));
    flags.len_channel = (pat.ppm_en && run.chain_len < CHAIN_LEN_W'(MIN_LEN_PPM))
        || (run.topup_en && run.chain_len < CHAIN_LEN_W'(MIN_LEN_SEED));
    flags.pattern_count = run_checks && run.pattern_count == '0;
    flags.interval_len = run_checks && run.interval_len == '0;
    flags.interval_count = run_checks && {5'b0, run.pattern_count} > {8'b0, run.interval_len, 5'b0};
    flags.domain_empty = pat.domain_en == '0;
    flags.se_settle = pat.mode == MODE_LOS && |se_over;
    flags.hu_settle = pat.mode == MODE_ES && |hu_over;
  end

  // Stage 0: stagger placement
  // Domains are placed in descending spacing, ties to the lower index. Each one must keep both
  // edges at least the larger spacing away from both edges of every domain placed before it,
  // which always puts it right behind the previous one: x = 2 * (sum of earlier spacings).
  logic [NUM_DOMAINS-1:0][NUM_DOMAINS-1:0] placed_before;
  pos_t [NUM_DOMAINS-1:0] offset;
  pos_t [NUM_DOMAINS-1:0] edge_end;
  pos_t window;

  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      for (int e = 0; e < NUM_DOMAINS; e++) begin
        placed_before[d][e] = pat.domain_en[e] && e != d
            && (spacing[e] > spacing[d] || (spacing[e] == spacing[d] && e < d));
      end
    end

    window = '0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      offset[d] = '0;
      if (pat.stagger_en && pat.domain_en[d]) begin
        for (int e = 0; e < NUM_DOMAINS; e++) begin
          if (placed_before[d][e]) offset[d] = offset[d] + pos_t'({spacing[e], 1'b0});
        end
      end
      edge_end[d] = pat.domain_en[d] ? offset[d] + pos_t'(spacing[d]) : '0;
      if (edge_end[d] > window) window = edge_end[d];
    end
    window = window + 1'b1;
  end

  // Fields the check does not read
  // The seed and the compare enable never make a configuration invalid, and the static mask is
  // any 256-bit value.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_fields;
  assign unused_fields = ^{run.seed, run.compare_en, pat.static_mask};
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 1 registers
  logic s1_valid_r;
  logic s1_apply_r;
  logic s1_tm_ready_r;
  flags_t s1_flags_r;
  launch_mode_e s1_mode_r;
  logic [DIV_W-1:0] s1_divider_r;
  logic [SETTLE_W-1:0] s1_se_r;
  logic [SETTLE_W-1:0] s1_hu_r;
  pos_t [NUM_DOMAINS-1:0] s1_offset_r;
  pos_t s1_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_apply_r <= i_req_apply;
    s1_tm_ready_r <= i_req_tm_ready;
    s1_flags_r <= flags;
    s1_mode_r <= pat.mode;
    s1_divider_r <= pat.divider;
    s1_se_r <= pat.se_settle;
    s1_hu_r <= pat.hu_settle;
    s1_offset_r <= offset;
    s1_window_r <= window;
  end

  // Stage 1: overhead per mode
  sum_t divider;
  sum_t se;
  sum_t hu;
  sum_t gap_se;
  sum_t gap_hu;
  sum_t settle_max;
  sum_t overhead;
  logic overhead_over;

  always_comb begin
    divider = sum_t'(s1_divider_r);
    se = sum_t'(s1_se_r);
    hu = sum_t'(s1_hu_r);
    gap_se = (se + 1 > divider) ? se + 1 - divider : '0;
    gap_hu = (hu + 2 > divider) ? hu + 2 - divider : '0;
    settle_max = (se > hu) ? se : hu;
    unique case (s1_mode_r)
      MODE_LOS:
      overhead = (sum_t'(s1_window_r) + se > divider) ? sum_t'(s1_window_r) + se - divider : '0;
      MODE_ES: overhead = gap_hu + gap_se + sum_t'(s1_window_r) + settle_max;
      default: overhead = gap_se + sum_t'(s1_window_r) + se;
    endcase
    overhead_over = overhead > sum_t'(MAX_OVERHEAD);
  end

  // Stage 1: first failing check wins
  err_code_e code;

  always_comb begin
    if (!s1_apply_r && !s1_tm_ready_r) code = ERR_START_NO_TM;
    else if (s1_flags_r.mode_invalid) code = ERR_MODE_INVALID;
    else if (s1_flags_r.no_hold_latch) code = ERR_NO_HOLD_LATCH;
    else if (s1_flags_r.no_decomp) code = ERR_NO_DECOMP;
    else if (s1_flags_r.no_mask) code = ERR_NO_MASK;
    else if (s1_flags_r.divider) code = ERR_DIVIDER;
    else if (s1_flags_r.chan_divider) code = ERR_CHAN_DIVIDER;
    else if (s1_flags_r.chain_len) code = ERR_CHAIN_LEN;
    else if (s1_flags_r.len_channel) code = ERR_LEN_CHANNEL;
    else if (s1_flags_r.pattern_count) code = ERR_PATTERN_COUNT;
    else if (s1_flags_r.interval_len) code = ERR_INTERVAL_LEN;
    else if (s1_flags_r.interval_count) code = ERR_INTERVAL_COUNT;
    else if (s1_flags_r.domain_empty) code = ERR_DOMAIN_EMPTY;
    else if (s1_flags_r.se_settle) code = ERR_SE_SETTLE;
    else if (s1_flags_r.hu_settle) code = ERR_HU_SETTLE;
    else if (overhead_over) code = ERR_OVERHEAD;
    else code = ERR_NONE;
  end

  // Stage 2 registers
  logic s2_valid_r;
  logic s2_apply_r;
  err_code_e s2_code_r;
  pos_t [NUM_DOMAINS-1:0] s2_offset_r;
  pos_t s2_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_apply_r  <= s1_apply_r;
    s2_code_r   <= code;
    s2_offset_r <= s1_offset_r;
    s2_window_r <= s1_window_r;
  end

  // Outputs
  always_comb begin
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      o_staged_sched.launch_offset[d] = OFFSET_W'(s2_offset_r[d]);
    end
    o_staged_sched.window = WINDOW_W'(s2_window_r);
  end

  assign o_stage1_valid = s1_valid_r;
  assign o_result_valid = s2_valid_r;
  assign o_result_apply = s2_apply_r;
  assign o_result_code  = s2_code_r;

  // Assertions
`ifndef SYNTHESIS
  default clocking cb @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // An accepted schedule fits the command fields
  a_offset_fits :
  assert property (o_result_valid && o_result_code == ERR_NONE |->
      s2_window_r < pos_t'(1 << WINDOW_W)
      && s2_offset_r[0] < pos_t'(1 << OFFSET_W) && s2_offset_r[1] < pos_t'(1 << OFFSET_W)
      && s2_offset_r[2] < pos_t'(1 << OFFSET_W) && s2_offset_r[3] < pos_t'(1 << OFFSET_W));
`endif

endmodule
