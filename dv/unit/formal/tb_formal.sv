// Random stimulus for the proof harnesses, so that their properties and SVA twins run in simulation
module tb_formal;
  import pl_lbist_pkg::*;

  localparam int unsigned CELL_WIDTH = 4;
  localparam int unsigned MIN_PROBES = 2_000;
  localparam int unsigned CLKCTL_RUNS = 400;
  localparam int unsigned RUN_TIMEOUT = 2_000;
  localparam int unsigned NUM_MODES = 3;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // Cells with and without the hold latch
  logic                  cell_scan_en;
  logic                  cell_hold_update;
  logic [CELL_WIDTH-1:0] cell_d;
  logic                  cell_si;

  logic [CELL_WIDTH-1:0] latch_q;
  logic [CELL_WIDTH-1:0] latch_func;
  logic                  latch_so;
  logic [CELL_WIDTH-1:0] plain_q;
  logic [CELL_WIDTH-1:0] plain_func;
  logic                  plain_so;

  pl_formal_cells #(
      .WIDTH        (CELL_WIDTH),
      .HOLD_LATCH_EN(1'b1)
  ) u_cells_latch (
      .i_clk        (clk),
      .i_scan_en    (cell_scan_en),
      .i_hold_update(cell_hold_update),
      .i_d          (cell_d),
      .i_si         (cell_si),
      .o_q          (latch_q),
      .o_func       (latch_func),
      .o_so         (latch_so)
  );

  pl_formal_cells #(
      .WIDTH        (CELL_WIDTH),
      .HOLD_LATCH_EN(1'b0)
  ) u_cells_plain (
      .i_clk        (clk),
      .i_scan_en    (cell_scan_en),
      .i_hold_update(cell_hold_update),
      .i_d          (cell_d),
      .i_si         (cell_si),
      .o_q          (plain_q),
      .o_func       (plain_func),
      .o_so         (plain_so)
  );

  // Compactor pairs, one per probe kind
  typedef struct packed {
    logic                  rst_n;
    logic                  run_start;
    logic                  scanout_en;
    logic                  strobe;
    logic                  strobe_last;
    load_tag_t             tag;
    logic [NUM_CHAINS-1:0] chain_so;
    logic [NUM_CHAINS-1:0] chain_mask;
    logic                  probe;
    logic [NUM_CHAINS-1:0] flip;
  } compact_stim_t;

  compact_stim_t detect_stim;
  compact_stim_t masked_stim;

  pl_formal_compactor #(
      .MASKED_ONLY(1'b0)
  ) u_detect (
      .i_clk        (clk),
      .i_rst_n      (detect_stim.rst_n),
      .i_run_start  (detect_stim.run_start),
      .i_scanout_en (detect_stim.scanout_en),
      .i_strobe     (detect_stim.strobe),
      .i_strobe_last(detect_stim.strobe_last),
      .i_strobe_tag (detect_stim.tag),
      .i_chain_so   (detect_stim.chain_so),
      .i_chain_mask (detect_stim.chain_mask),
      .i_probe      (detect_stim.probe),
      .i_flip       (detect_stim.flip)
  );

  pl_formal_compactor #(
      .MASKED_ONLY(1'b1)
  ) u_masked (
      .i_clk        (clk),
      .i_rst_n      (masked_stim.rst_n),
      .i_run_start  (masked_stim.run_start),
      .i_scanout_en (masked_stim.scanout_en),
      .i_strobe     (masked_stim.strobe),
      .i_strobe_last(masked_stim.strobe_last),
      .i_strobe_tag (masked_stim.tag),
      .i_chain_so   (masked_stim.chain_so),
      .i_chain_mask (masked_stim.chain_mask),
      .i_probe      (masked_stim.probe),
      .i_flip       (masked_stim.flip)
  );

  // Clock controller with its sequencer model, legal from time zero
  localparam run_cfg_t FIRST_RUN = '{chain_len: 5, pattern_count: 1, default: '0};
  localparam pat_cfg_t FIRST_PAT = '{mode: MODE_LOC, divider: 1, domain_en: 1, default: '0};
  localparam sched_t FIRST_SCHED = '{window: 2, default: '0};

  logic     ctl_rst_n = 1'b0;
  run_cfg_t ctl_run = FIRST_RUN;
  pat_cfg_t ctl_pat = FIRST_PAT;
  sched_t   ctl_sched = FIRST_SCHED;
  logic     ctl_abort = 1'b0;

  pl_formal_clkctl u_clkctl (
      .i_clk  (clk),
      .i_rst_n(ctl_rst_n),
      .i_run  (ctl_run),
      .i_pat  (ctl_pat),
      .i_sched(ctl_sched),
      .i_abort(ctl_abort)
  );

  // Stimulus helpers
  function automatic logic [NUM_CHAINS-1:0] random_chains();
    logic [NUM_CHAINS-1:0] value;
    for (int i = 0; i < NUM_CHAINS / 32; i++) value[32*i+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [NUM_CHAINS-1:0] random_mask();
    unique case ($urandom_range(
        0, 3
    ))
      0: return '0;
      1: return random_chains() & random_chains() & random_chains();
      2: return random_chains();
      default: return random_chains() | random_chains();
    endcase
  endfunction

  // Unmasked flips among the probed chains: one, two or an odd number
  function automatic logic [NUM_CHAINS-1:0] detect_flip(logic [NUM_CHAINS-1:0] mask);
    int unsigned free_chains[$];
    int unsigned count;
    logic [NUM_CHAINS-1:0] flip;
    flip = '0;
    for (int c = 0; c < 16; c++) if (!mask[c]) free_chains.push_back(c);
    if (free_chains.size() == 0) return '0;
    unique case ($urandom_range(
        0, 2
    ))
      0: count = 1;
      1: count = 2;
      default: count = 2 * $urandom_range(0, 7) + 1;
    endcase
    if (count > free_chains.size()) count = (free_chains.size() % 2 == 1) ? free_chains.size() : 1;
    free_chains.shuffle();
    for (int i = 0; i < int'(count); i++) flip[free_chains[i]] = 1'b1;
    return flip | (random_chains() & mask);
  endfunction

  // Channel scan-out needs two cycles per compacted strobe, so with it on the strobes keep one
  // cycle apart, and it is switched on only together with a reset or a run start. A closing
  // strobe also needs a free cycle after it for the MISR restart.
  function automatic compact_stim_t compact_step(bit masked_only, logic seen, logic [2:0] age,
                                                 compact_stim_t last);
    compact_stim_t stim;
    bit in_flight;
    in_flight = age[1:0] != '0;
    stim.rst_n = in_flight || $urandom_range(0, 199) != 0;
    stim.run_start = !in_flight && $urandom_range(0, 15) == 0;
    stim.scanout_en = last.scanout_en;
    if (!stim.rst_n || stim.run_start) stim.scanout_en = 1'($urandom_range(0, 1));
    stim.strobe = 1'($urandom_range(0, 1)) && !(stim.scanout_en && last.strobe) &&
        !(last.strobe && last.strobe_last && last.tag.close);
    stim.strobe_last = $urandom_range(0, 7) == 0;
    stim.tag = load_tag_t'($urandom());
    if (stim.tag.close) stim.tag.compact = 1'b1;
    stim.chain_so = random_chains();
    stim.chain_mask = random_mask();
    stim.probe = 1'b0;
    stim.flip = random_chains();
    if (!seen && !in_flight && stim.rst_n && !stim.run_start && stim.strobe && $urandom_range(
            0, 3
        ) == 0) begin
      stim.tag.compact = 1'b1;
      stim.flip = masked_only ? random_chains() & stim.chain_mask : detect_flip(stim.chain_mask);
      stim.probe = masked_only || stim.flip[15:0] != '0;
    end
    return stim;
  endfunction

  // Clock-controller configuration with the stagger placement of the specification
  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic void place(ref pat_cfg_t pat, ref sched_t sched);
    int offset [NUM_DOMAINS];
    bit placed [NUM_DOMAINS];
    int window;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      offset[d] = 0;
      placed[d] = 1'b0;
    end
    if (pat.stagger_en) begin
      for (int spacing = 4; spacing >= 1; spacing--) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (pat.domain_en[d] && int'(pat.spacing_m1[d]) + 1 == spacing) begin
            for (int x = 0; x < 32; x++) begin
              bit ok;
              ok = 1'b1;
              for (int e = 0; e < NUM_DOMAINS; e++) begin
                if (placed[e]) begin
                  int pe;
                  int gap;
                  pe  = int'(pat.spacing_m1[e]) + 1;
                  gap = max2(spacing, pe);
                  if (abs_diff(x, offset[e]) < gap) ok = 1'b0;
                  if (abs_diff(x, offset[e] + pe) < gap) ok = 1'b0;
                  if (abs_diff(x + spacing, offset[e]) < gap) ok = 1'b0;
                  if (abs_diff(x + spacing, offset[e] + pe) < gap) ok = 1'b0;
                end
              end
              if (ok) begin
                offset[d] = x;
                placed[d] = 1'b1;
                break;
              end
            end
          end
        end
      end
    end
    window = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (pat.domain_en[d]) window = max2(window, offset[d] + int'(pat.spacing_m1[d]) + 2);
      sched.launch_offset[d] = OFFSET_W'(offset[d]);
    end
    sched.window = WINDOW_W'(window);
  endfunction

  function automatic bit accepted(pat_cfg_t pat, sched_t sched);
    int se;
    int hu;
    int divider;
    int window;
    int overhead;
    se = int'(pat.se_settle);
    hu = int'(pat.hu_settle);
    divider = int'(pat.divider);
    window = int'(sched.window);
    unique case (pat.mode)
      MODE_LOC: overhead = max2(0, 1 + se - divider) + window + se;
      MODE_LOS: overhead = max2(0, window + se - divider);
      default:
      overhead = max2(0, 2 + hu - divider) + max2(0, 1 + se - divider) + window + max2(se, hu);
    endcase
    if (overhead > int'(MAX_OVERHEAD)) return 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (pat.domain_en[d] && pat.mode == MODE_LOS && se > int'(pat.spacing_m1[d])) return 1'b0;
      if (pat.domain_en[d] && pat.mode == MODE_ES && hu > int'(pat.spacing_m1[d])) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic random_config(int mode);
    do begin
      ctl_pat = '0;
      ctl_pat.mode = launch_mode_e'(mode);
      ctl_pat.divider = DIV_W'($urandom_range(1, MAX_DIVIDER));
      ctl_pat.domain_en = NUM_DOMAINS'($urandom_range(1, 15));
      for (int d = 0; d < NUM_DOMAINS; d++)
      ctl_pat.spacing_m1[d] = SPACING_W'($urandom_range(0, 3));
      ctl_pat.se_settle = ($urandom_range(0, 2) == 0) ? '0 : SETTLE_W'($urandom_range(0, 7));
      ctl_pat.hu_settle = ($urandom_range(0, 2) == 0) ? '0 : SETTLE_W'($urandom_range(0, 7));
      ctl_pat.stagger_en = 1'($urandom_range(0, 1));
      ctl_sched = '0;
      place(ctl_pat, ctl_sched);
    end while (!accepted(
        ctl_pat, ctl_sched
    ));
    ctl_run = '0;
    ctl_run.chain_len = CHAIN_LEN_W'($urandom_range(5, 12));
    ctl_run.pattern_count = PATTERN_W'($urandom_range(1, 2));
    ctl_run.topup_en = 1'($urandom_range(0, 1));
  endtask

  // Event counts, so that a run that checks nothing fails
  int unsigned probes_detect = 0;
  int unsigned probes_masked = 0;
  int unsigned opaque_cycles = 0;
  int unsigned windows[NUM_MODES];
  int unsigned aborted_windows = 0;
  int unsigned runs_done = 0;
  int unsigned runs_aborted = 0;

  initial for (int m = 0; m < NUM_MODES; m++) windows[m] = 0;

  always @(posedge clk) begin
    if (u_detect.probe_age_r[2]) probes_detect++;
    if (u_masked.probe_age_r[2]) probes_masked++;
    if (!cell_hold_update && u_cells_latch.past_valid_r && !u_cells_latch.hold_update_r) begin
      opaque_cycles++;
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (ctl_rst_n && u_clkctl.se_rise[d] && u_clkctl.started_r) begin
        if (u_clkctl.window_ok[d]) windows[int'(u_clkctl.pat.mode)]++;
        if (u_clkctl.window_ok[d] && u_clkctl.aborted_r) aborted_windows++;
      end
    end
  end

  // Cells and compactor stimulus, changed at the falling edge
  initial begin
    detect_stim = '0;
    masked_stim = '0;
    cell_scan_en = 1'b0;
    cell_hold_update = 1'b1;
    cell_d = '0;
    cell_si = 1'b0;
    for (int cycle = 0;; cycle++) begin
      @(negedge clk);
      cell_scan_en = 1'($urandom_range(0, 1));
      cell_hold_update = $urandom_range(0, 3) == 0;
      cell_d = CELL_WIDTH'($urandom());
      cell_si = 1'($urandom_range(0, 1));
      detect_stim = compact_step(1'b0, u_detect.probe_seen_r, u_detect.probe_age_r, detect_stim);
      masked_stim = compact_step(1'b1, u_masked.probe_seen_r, u_masked.probe_age_r, masked_stim);
      if (cycle == 0) begin
        detect_stim.rst_n = 1'b0;
        detect_stim.probe = 1'b0;
        masked_stim.rst_n = 1'b0;
        masked_stim.probe = 1'b0;
      end
    end
  end

  // Clock-controller runs, one configuration per reset
  initial begin
    int abort_at;
    int mode;
    int cycles;
    for (int run = 0; run < int'(CLKCTL_RUNS); run++) begin
      mode = run % NUM_MODES;
      @(negedge clk);
      ctl_rst_n = 1'b0;
      random_config(mode);
      @(negedge clk);
      ctl_rst_n = 1'b1;
      abort_at = ($urandom_range(0, 2) == 0) ? $urandom_range(20, 200) : -1;
      cycles = 0;
      while (!(u_clkctl.started_r && !u_clkctl.busy_r)) begin
        @(negedge clk);
        cycles++;
        ctl_abort = cycles == abort_at;
        if (cycles > int'(RUN_TIMEOUT)) begin
          $display("TEST FAILED: clock-controller run %0d did not end", run);
          $fatal(1);
        end
      end
      ctl_abort = 1'b0;
      if (u_clkctl.aborted_r) runs_aborted++;
      runs_done++;
      repeat (4) @(negedge clk);
    end

    while (probes_detect < MIN_PROBES || probes_masked < MIN_PROBES) @(negedge clk);

    $display("probes: detect %0d, masked %0d; opaque cycles %0d", probes_detect, probes_masked,
             opaque_cycles);
    $display("runs %0d (aborted %0d); windows LOC %0d, LOS %0d, ES %0d, after an abort %0d",
             runs_done, runs_aborted, windows[0], windows[1], windows[2], aborted_windows);
    if (opaque_cycles < 1000 || windows[0] < 100
        || windows[1] < 100 || windows[2] < 100 || aborted_windows == 0) begin
      $display("TEST FAILED: too few checked events");
      $fatal(1);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
