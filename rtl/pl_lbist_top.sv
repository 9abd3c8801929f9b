// Passau-LBIST top level. The seven units are wired here by name; the enhanced-scan cells and the
// distribution pipelines live in the partition and connect through the per-domain ports.
module pl_lbist_top
  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter bit DECOMP_EN = 1'b1,
    parameter bit MASK_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [  ADDR_W-1:0] i_paddr,
    input  logic [  DATA_W-1:0] i_pwdata,
    input  logic [DATA_W/8-1:0] i_pstrb,
    input  logic [         2:0] i_pprot,
    output logic                o_pready,
    output logic [  DATA_W-1:0] o_prdata,
    output logic                o_pslverr,

    // TAP-side test data register
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tdr_select,
    input  logic i_tdr_capture,
    input  logic i_tdr_shift,
    input  logic i_tdr_update,
    input  logic i_tdi,
    output logic o_tdo,

    // Tester channels
    input  logic       [NUM_CHANNELS-1:0] i_chan_in,
    output logic                          o_chan_in_strobe,
    output beat_kind_e                    o_chan_in_kind,
    output logic       [NUM_CHANNELS-1:0] o_chan_out,
    output logic                          o_chan_out_valid,

    // Scan chains
    output logic [NUM_CHAINS-1:0] o_chain_si,
    input  logic [NUM_CHAINS-1:0] i_chain_so,

    // Per-domain controls, issued ahead of the distribution pipelines
    output logic [NUM_DOMAINS-1:0] o_scan_en,
    output logic [NUM_DOMAINS-1:0] o_hold_update,
    output logic [NUM_DOMAINS-1:0] o_clk_gate_en,

    // Status
    output logic o_done,
    output logic o_pass,
    output logic o_fail,
    output logic o_irq,

    // Interval signatures
    output logic                  o_sig_valid,
    output logic [CKPT_IDX_W-1:0] o_sig_index,
    output logic [MISR_WIDTH-1:0] o_sig_value
);

  logic rst_n;

  // Configuration
  run_cfg_t staged_run;
  pat_cfg_t staged_pat;
  sched_t staged_sched;
  run_cfg_t active_run;
  pat_cfg_t active_pat;
  sched_t active_sched;
  logic copy_run;
  logic copy_pat;

  // Requests and status
  logic start_req;
  logic abort_req;
  logic apply_req;
  logic test_mode;
  logic busy;
  logic checking;
  logic apply_pending;
  logic run_done;
  logic run_pass;
  logic run_fail;
  logic run_aborted;
  logic err_valid;
  err_code_e err_code;
  logic [CYCLE_W-1:0] run_cycles;
  logic [PATTERN_W-1:0] pattern_index;
  logic [FAIL_COUNT_W-1:0] fail_count;
  logic [CKPT_IDX_W-1:0] first_fail;
  logic first_fail_valid;
  logic tm_active;
  logic tm_ready;

  // Checkpoint table read for the compare
  logic ckpt_rd_en;
  logic [CKPT_IDX_W-1:0] ckpt_rd_addr;
  logic [MISR_WIDTH-1:0] ckpt_rd_data;

  // Clock controller commands and strobes
  logic cmd_valid;
  logic cmd_ready;
  clk_cmd_t cmd;
  logic run_start;
  logic start_checking;
  logic run_abort;
  logic abort_done;
  logic strobe;
  logic strobe_last;
  logic [CHAIN_LEN_W-1:0] strobe_index;
  load_tag_t strobe_tag;
  logic cap_start;
  logic window_last;

  // Data path controls from the sequencer
  logic seed_load;
  logic gen_fill;
  logic prologue_beat;

  // Data path
  logic mask_beat_valid;
  logic [CKPT_IDX_W-1:0] mask_beat_index;
  logic [NUM_CHANNELS-1:0] mask_beat_data;
  logic [NUM_CHAINS-1:0] chain_mask;
  logic [MISR_WIDTH-1:0] misr_value;
  logic sig_valid;
  logic [CKPT_IDX_W-1:0] sig_index;
  logic [MISR_WIDTH-1:0] sig_value;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  pl_lbist_regs #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .DECOMP_EN     (DECOMP_EN),
      .MASK_EN       (MASK_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .i_tck             (i_tck),
      .i_trst_n          (i_trst_n),
      .i_tdr_select      (i_tdr_select),
      .i_tdr_capture     (i_tdr_capture),
      .i_tdr_shift       (i_tdr_shift),
      .i_tdr_update      (i_tdr_update),
      .i_tdi             (i_tdi),
      .o_tdo             (o_tdo),
      .o_staged_run      (staged_run),
      .o_staged_pat      (staged_pat),
      .i_staged_sched    (staged_sched),
      .i_copy_run        (copy_run),
      .i_copy_pat        (copy_pat),
      .o_active_run      (active_run),
      .o_active_pat      (active_pat),
      .o_active_sched    (active_sched),
      .o_start_req       (start_req),
      .o_abort_req       (abort_req),
      .o_apply_req       (apply_req),
      .o_test_mode       (test_mode),
      .i_busy            (busy),
      .i_checking        (checking),
      .i_apply_pending   (apply_pending),
      .i_done            (run_done),
      .i_pass            (run_pass),
      .i_fail            (run_fail),
      .i_aborted         (run_aborted),
      .i_err_valid       (err_valid),
      .i_err_code        (err_code),
      .i_run_cycles      (run_cycles),
      .i_pattern_index   (pattern_index),
      .i_fail_count      (fail_count),
      .i_first_fail      (first_fail),
      .i_first_fail_valid(first_fail_valid),
      .i_tm_active       (tm_active),
      .i_tm_ready        (tm_ready),
      .i_misr            (misr_value),
      .i_sig_valid       (sig_valid),
      .i_sig_index       (sig_index),
      .i_sig_value       (sig_value),
      .i_ckpt_rd_en      (ckpt_rd_en),
      .i_ckpt_rd_addr    (ckpt_rd_addr),
      .o_ckpt_rd_data    (ckpt_rd_data),
      .o_irq             (o_irq)
  );

  pl_lbist_seq #(
      .HOLD_LATCH_EN(HOLD_LATCH_EN),
      .DECOMP_EN    (DECOMP_EN),
      .MASK_EN      (MASK_EN)
  ) u_seq (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_start_req       (start_req),
      .i_abort_req       (abort_req),
      .i_apply_req       (apply_req),
      .i_test_mode       (test_mode),
      .i_tm_ready        (tm_ready),
      .i_staged_run      (staged_run),
      .i_staged_pat      (staged_pat),
      .o_staged_sched    (staged_sched),
      .o_copy_run        (copy_run),
      .o_copy_pat        (copy_pat),
      .i_active_run      (active_run),
      .i_active_pat      (active_pat),
      .i_active_sched    (active_sched),
      .o_cmd_valid       (cmd_valid),
      .o_cmd             (cmd),
      .i_cmd_ready       (cmd_ready),
      .o_run_start       (run_start),
      .o_run_abort       (run_abort),
      .i_abort_done      (abort_done),
      .i_strobe          (strobe),
      .i_strobe_last     (strobe_last),
      .i_strobe_tag      (strobe_tag),
      .i_cap_start       (cap_start),
      .i_window_last     (window_last),
      .o_seed_load       (seed_load),
      .o_gen_fill        (gen_fill),
      .o_prologue_beat   (prologue_beat),
      .i_sig_valid       (sig_valid),
      .i_sig_index       (sig_index),
      .i_sig_value       (sig_value),
      .o_ckpt_rd_en      (ckpt_rd_en),
      .o_ckpt_rd_addr    (ckpt_rd_addr),
      .i_ckpt_rd_data    (ckpt_rd_data),
      .o_busy            (busy),
      .o_checking        (checking),
      .o_start_checking  (start_checking),
      .o_apply_pending   (apply_pending),
      .o_done            (run_done),
      .o_pass            (run_pass),
      .o_fail            (run_fail),
      .o_aborted         (run_aborted),
      .o_err_valid       (err_valid),
      .o_err_code        (err_code),
      .o_run_cycles      (run_cycles),
      .o_pattern_index   (pattern_index),
      .o_fail_count      (fail_count),
      .o_first_fail      (first_fail),
      .o_first_fail_valid(first_fail_valid)
  );

  pl_lbist_clkctl #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_clkctl (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_test_mode     (test_mode),
      .i_active_run    (active_run),
      .i_active_pat    (active_pat),
      .i_start_checking(start_checking),
      .i_run_start     (run_start),
      .i_run_abort     (run_abort),
      .o_abort_done    (abort_done),
      .i_cmd_valid     (cmd_valid),
      .i_cmd           (cmd),
      .o_cmd_ready     (cmd_ready),
      .o_tm_active     (tm_active),
      .o_tm_ready      (tm_ready),
      .o_strobe        (strobe),
      .o_strobe_last   (strobe_last),
      .o_strobe_index  (strobe_index),
      .o_strobe_tag    (strobe_tag),
      .o_cap_start     (cap_start),
      .o_window_last   (window_last),
      .o_clk_gate_en   (o_clk_gate_en),
      .o_scan_en       (o_scan_en),
      .o_hold_update   (o_hold_update)
  );

  pl_lbist_prpg #(
      .DECOMP_EN(DECOMP_EN)
  ) u_prpg (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_active_run     (active_run),
      .i_run_start      (run_start),
      .i_seed_load      (seed_load),
      .i_gen_fill       (gen_fill),
      .i_prologue_beat  (prologue_beat),
      .i_strobe         (strobe),
      .i_strobe_last    (strobe_last),
      .i_strobe_index   (strobe_index),
      .i_strobe_tag     (strobe_tag),
      .i_window_last    (window_last),
      .i_chan_in        (i_chan_in),
      .o_chan_in_strobe (o_chan_in_strobe),
      .o_chan_in_kind   (o_chan_in_kind),
      .o_mask_beat_valid(mask_beat_valid),
      .o_mask_beat_index(mask_beat_index),
      .o_mask_beat_data (mask_beat_data),
      .o_chain_si       (o_chain_si)
  );

  pl_lbist_mask #(
      .MASK_EN  (MASK_EN),
      .DECOMP_EN(DECOMP_EN)
  ) u_mask (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_active_pat     (active_pat),
      .i_run_start      (run_start),
      .i_cap_start      (cap_start),
      .i_mask_beat_valid(mask_beat_valid),
      .i_mask_beat_index(mask_beat_index),
      .i_mask_beat_data (mask_beat_data),
      .o_chain_mask     (chain_mask)
  );

  pl_lbist_compactor #(
      .DECOMP_EN(DECOMP_EN)
  ) u_compactor (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_active_run    (active_run),
      .i_run_start     (run_start),
      .i_chain_so      (i_chain_so),
      .i_chain_mask    (chain_mask),
      .i_strobe        (strobe),
      .i_strobe_last   (strobe_last),
      .i_strobe_tag    (strobe_tag),
      .o_chan_out      (o_chan_out),
      .o_chan_out_valid(o_chan_out_valid),
      .o_misr          (misr_value),
      .o_sig_valid     (sig_valid),
      .o_sig_index     (sig_index),
      .o_sig_value     (sig_value)
  );

  assign o_done = run_done;
  assign o_pass = run_pass;
  assign o_fail = run_fail;
  assign o_sig_valid = sig_valid;
  assign o_sig_index = sig_index;
  assign o_sig_value = sig_value;

  // Run result and reset values
`ifndef SYNTHESIS
  // Simulation-only edge count with a declaration value, because the checks must wait until a
  // reset has been sampled and nothing else here has a known start.
  /* verilator lint_off PROCASSINIT */
  bit [1:0] edges_seen = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    if (edges_seen != 2'd3) edges_seen <= edges_seen + 1'b1;
  end

  a_done_one_result :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_done |-> o_pass ^ o_fail);

  a_reset_functional :
  assert property (@(posedge i_clk) edges_seen == 2'd3 && !rst_n && $past(
      !rst_n
  ) |-> &o_clk_gate_en && !(|o_scan_en) && &o_hold_update && !o_pready);

  a_no_signature_in_reset :
  assert property (@(posedge i_clk) edges_seen == 2'd3 && !rst_n && $past(
      !rst_n
  ) |-> !o_sig_valid && !o_done);
`endif

endmodule
