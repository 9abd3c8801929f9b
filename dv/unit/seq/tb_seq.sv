// Sequencer and configuration check unit test
module tb_seq;
  import pl_lbist_pkg::*;
  import tb_seq_ref_pkg::*;

  localparam int NUM_CHECKS = 8;
  localparam int ALL_ON = 7;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(string msg);
    errors++;
    $display("%0d ERROR %s", cycle, msg);
    if (errors >= 40) begin
      $display("TEST FAILED (%0d errors, stopping)", errors);
      $fatal(1, "too many errors");
    end
  endtask

  function automatic build_t build_of(int i);
    build_t b;
    b.hold_latch = (i & 1) != 0;
    b.decomp = (i & 2) != 0;
    b.mask = (i & 4) != 0;
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Configuration check instances, one per build and feature set
  // ---------------------------------------------------------------------------------------------
  run_cfg_t sw_staged_run;
  pat_cfg_t sw_pat;
  run_cfg_t sw_active_run;
  launch_mode_e sw_active_mode;
  logic sw_valid = 1'b0;
  logic sw_apply = 1'b0;
  logic sw_tm = 1'b1;
  sched_t sw_sched[NUM_CHECKS];
  logic sw_s1[NUM_CHECKS];
  logic sw_rvalid[NUM_CHECKS];
  logic sw_rapply[NUM_CHECKS];
  err_code_e sw_code[NUM_CHECKS];

  for (genvar i = 0; i < NUM_CHECKS; i++) begin : g_check
    localparam bit HL = (i & 1) != 0;
    localparam bit DC = (i & 2) != 0;
    localparam bit MK = (i & 4) != 0;
    pl_lbist_cfg_check #(
        .HOLD_LATCH_EN(HL),
        .DECOMP_EN    (DC),
        .MASK_EN      (MK)
    ) u_check (
        .i_clk         (clk),
        .i_rst_n       (rst_n),
        .i_req_valid   (sw_valid),
        .i_req_apply   (sw_apply),
        .i_req_tm_ready(sw_tm),
        .i_staged_run  (sw_staged_run),
        .i_staged_pat  (sw_pat),
        .i_active_run  (sw_active_run),
        .i_active_mode (sw_active_mode),
        .o_staged_sched(sw_sched[i]),
        .o_stage1_valid(sw_s1[i]),
        .o_result_valid(sw_rvalid[i]),
        .o_result_apply(sw_rapply[i]),
        .o_result_code (sw_code[i])
    );
  end

  typedef struct {
    run_cfg_t     staged_run;
    pat_cfg_t     pat;
    run_cfg_t     active_run;
    launch_mode_e active_mode;
    bit           apply;
    bit           tm;
    bit           directed;
    err_code_e    want_code;
    bit           want_sched;
    int           want_x[NUM_DOMAINS];
    int           want_w;
    string        name;
  } stim_t;

  int code_hits[int];
  int sched_checked = 0;
  int sched_unrepresentable = 0;

  function automatic run_cfg_t default_run();
    run_cfg_t r;
    r = '0;
    r.chain_len = 9'd16;
    r.pattern_count = 24'd4;
    r.interval_len = 16'd2;
    r.seed = 64'h1;
    return r;
  endfunction

  function automatic pat_cfg_t default_pat();
    pat_cfg_t p;
    p = '0;
    p.mode = MODE_LOC;
    p.divider = 4'd2;
    p.domain_en = 4'hf;
    return p;
  endfunction

  function automatic pat_cfg_t spaced(pat_cfg_t p, int s0, int s1, int s2, int s3);
    int s[4] = '{s0, s1, s2, s3};
    for (int d = 0; d < NUM_DOMAINS; d++) p.spacing_m1[d] = SPACING_W'(s[d] - 1);
    return p;
  endfunction

  function automatic stim_t random_stim();
    stim_t s;
    int il;
    s.staged_run = '0;
    s.active_run = '0;
    s.pat = '0;
    s.directed = 1'b0;
    s.want_sched = 1'b0;
    s.pat.mode = launch_mode_e'($urandom_range(0, 3));
    s.active_mode = ($urandom_range(0, 4) == 0) ? launch_mode_e'($urandom_range(0, 2)) : s.pat.mode;
    s.pat.divider = ($urandom_range(0, 9) == 0) ? DIV_W'($urandom) : DIV_W'($urandom_range(1, 8));
    s.pat.domain_en = ($urandom_range(0, 15) == 0) ? '0 : NUM_DOMAINS'($urandom);
    for (int d = 0; d < NUM_DOMAINS; d++) s.pat.spacing_m1[d] = SPACING_W'($urandom);
    s.pat.se_settle = ($urandom_range(0, 1) == 0) ? '0 : SETTLE_W'($urandom);
    s.pat.hu_settle = ($urandom_range(0, 1) == 0) ? '0 : SETTLE_W'($urandom);
    s.pat.stagger_en = 1'($urandom);
    s.pat.ppm_en = $urandom_range(0, 5) == 0;
    s.pat.static_mask = {8{$urandom}};
    for (int k = 0; k < 2; k++) begin
      run_cfg_t r;
      int pick = $urandom_range(0, 12);
      r = '0;
      case (pick)
        0: r.chain_len = '0;
        1: r.chain_len = 9'd4;
        2: r.chain_len = 9'd5;
        3: r.chain_len = 9'd8;
        4: r.chain_len = 9'd39;
        5: r.chain_len = 9'd40;
        6: r.chain_len = 9'd256;
        7: r.chain_len = 9'd257;
        8: r.chain_len = CHAIN_LEN_W'($urandom);
        default: r.chain_len = CHAIN_LEN_W'($urandom_range(2, 256));
      endcase
      il = $urandom_range(0, 7) == 0 ? 0 : $urandom_range(1, 3) == 1 ? 1 : $urandom_range(1, 600);
      r.interval_len = INTERVAL_W'(il);
      case ($urandom_range(
          0, 6
      ))
        0: r.pattern_count = '0;
        1: r.pattern_count = PATTERN_W'(32 * il);
        2: r.pattern_count = PATTERN_W'(32 * il + 1);
        3: r.pattern_count = PATTERN_W'($urandom);
        default: r.pattern_count = PATTERN_W'($urandom_range(1, 32 * (il > 0 ? il : 1)));
      endcase
      r.seed = {$urandom, $urandom};
      r.topup_en = $urandom_range(0, 5) == 0;
      r.scanout_en = $urandom_range(0, 5) == 0;
      r.compare_en = 1'($urandom);
      if (k == 0) s.staged_run = r;
      else s.active_run = r;
    end
    s.apply = $urandom_range(0, 3) == 0;
    s.tm = $urandom_range(0, 15) != 0;
    s.name = "random";
    return s;
  endfunction

  // Directed case with values worked from the specification text
  function automatic stim_t directed(string name, pat_cfg_t p, run_cfg_t r, err_code_e code);
    stim_t s;
    s.staged_run = r;
    s.active_run = r;
    s.pat = p;
    s.active_mode = p.mode;
    s.apply = 1'b0;
    s.tm = 1'b1;
    s.directed = 1'b1;
    s.want_code = code;
    s.want_sched = 1'b0;
    s.name = name;
    return s;
  endfunction

  function automatic stim_t with_sched(stim_t s, int x0, int x1, int x2, int x3, int w);
    s.want_sched = 1'b1;
    s.want_x = '{x0, x1, x2, x3};
    s.want_w = w;
    return s;
  endfunction

  stim_t stims[$];

  task automatic build_directed();
    pat_cfg_t p;
    run_cfg_t r = default_run();

    // Placement example: spacings 2, 1, 1, 1 give x = 0, 4, 6, 8 and W = 10
    p = spaced(default_pat(), 2, 1, 1, 1);
    p.stagger_en = 1'b1;
    p.divider = 4'd8;
    stims.push_back(with_sched(directed("placement 2111", p, r, ERR_NONE), 0, 4, 6, 8, 10));
    p.mode = MODE_LOS;
    stims.push_back(with_sched(directed("placement 2111 LOS", p, r, ERR_NONE), 0, 4, 6, 8, 10));

    // Overhead example: LOC, D = 1, four domains of spacing 1, stagger: W = 8, SE 2 gives 12
    p = spaced(default_pat(), 1, 1, 1, 1);
    p.stagger_en = 1'b1;
    p.divider = 4'd1;
    p.se_settle = 3'd2;
    stims.push_back(with_sched(directed("overhead 12 LOC D1", p, r, ERR_NONE), 0, 2, 4, 6, 8));
    p.se_settle = 3'd3;
    stims.push_back(directed("overhead 14 LOC D1", p, r, ERR_OVERHEAD));
    p.divider   = 4'd2;
    p.se_settle = 3'd2;
    stims.push_back(directed("overhead 11 LOC D2", p, r, ERR_NONE));
    p.se_settle = 3'd3;
    stims.push_back(directed("overhead 13 LOC D2", p, r, ERR_OVERHEAD));

    // ES at D = 1, four staggered domains of spacing 1, settle 0: 1 + 0 + 8 + 0
    p = spaced(default_pat(), 1, 1, 1, 1);
    p.mode = MODE_ES;
    p.stagger_en = 1'b1;
    p.divider = 4'd1;
    stims.push_back(directed("ES D1 four domains", p, r, ERR_NONE));

    // Settle windows against the spacing: one below runs, equal is refused
    for (int sp = 1; sp <= 4; sp++) begin
      p = spaced(default_pat(), 4, 4, 4, 4);
      p.spacing_m1[2] = SPACING_W'(sp - 1);
      p.domain_en = 4'b0101;
      p.divider = 4'd8;
      p.mode = MODE_LOS;
      p.se_settle = SETTLE_W'(sp - 1);
      stims.push_back(directed($sformatf("LOS SE %0d P %0d", sp - 1, sp), p, r, ERR_NONE));
      p.se_settle = SETTLE_W'(sp);
      stims.push_back(directed($sformatf("LOS SE %0d P %0d", sp, sp), p, r, ERR_SE_SETTLE));
      p.se_settle = '0;
      p.mode = MODE_ES;
      p.hu_settle = SETTLE_W'(sp - 1);
      stims.push_back(directed($sformatf("ES HU %0d P %0d", sp - 1, sp), p, r, ERR_NONE));
      p.hu_settle = SETTLE_W'(sp);
      stims.push_back(directed($sformatf("ES HU %0d P %0d", sp, sp), p, r, ERR_HU_SETTLE));
    end

    // Review cases: LOS P 1 SE 1, ES P 4 HU 7, LOC D 1 spacings 3 3 3 4 stagger SE 1
    p = spaced(default_pat(), 1, 1, 1, 1);
    p.mode = MODE_LOS;
    p.domain_en = 4'b0001;
    p.se_settle = 3'd1;
    stims.push_back(directed("LOS P1 SE1", p, r, ERR_SE_SETTLE));
    p = spaced(default_pat(), 4, 4, 4, 4);
    p.mode = MODE_ES;
    p.hu_settle = 3'd7;
    stims.push_back(directed("ES P4 HU7", p, r, ERR_HU_SETTLE));
    p = spaced(default_pat(), 3, 3, 3, 4);
    p.divider = 4'd1;
    p.stagger_en = 1'b1;
    p.se_settle = 3'd1;
    stims.push_back(directed("LOC 3334 stagger", p, r, ERR_OVERHEAD));

    // LOS at D = 8 accepts a window of 18 with an offset of 16
    p = spaced(default_pat(), 4, 4, 1, 1);
    p.mode = MODE_LOS;
    p.domain_en = 4'b0111;
    p.divider = 4'd8;
    p.stagger_en = 1'b1;
    stims.push_back(with_sched(directed("LOS wide window", p, r, ERR_NONE), 0, 8, 16, 0, 18));

    // Count limits
    r = default_run();
    r.interval_len = 16'd3;
    r.pattern_count = 24'd96;
    stims.push_back(directed("N = 32 IL", default_pat(), r, ERR_NONE));
    r.pattern_count = 24'd97;
    stims.push_back(directed("N = 32 IL + 1", default_pat(), r, ERR_INTERVAL_COUNT));
  endtask

  task automatic build_exhaustive();
    stim_t s;
    // Every domain set, spacing and stagger setting
    for (int en = 0; en < 16; en++) begin
      for (int sp = 0; sp < 256; sp++) begin
        for (int st = 0; st < 2; st++) begin
          s = random_stim();
          s.pat.domain_en = NUM_DOMAINS'(en);
          s.pat.spacing_m1 = 8'(sp);
          s.pat.stagger_en = 1'(st);
          stims.push_back(s);
        end
      end
    end
    // Every mode, divider and settle pair, with a few domain sets each
    for (int m = 0; m < 3; m++) begin
      for (int d = 1; d <= 8; d++) begin
        for (int se = 0; se < 8; se++) begin
          for (int hu = 0; hu < 8; hu++) begin
            for (int k = 0; k < 6; k++) begin
              s = random_stim();
              s.tm = 1'b1;
              s.staged_run = default_run();
              s.active_run = default_run();
              s.pat.ppm_en = 1'b0;
              s.pat.mode = launch_mode_e'(m);
              s.active_mode = s.pat.mode;
              s.pat.divider = DIV_W'(d);
              s.pat.se_settle = SETTLE_W'(se);
              s.pat.hu_settle = SETTLE_W'(hu);
              if (s.pat.domain_en == '0) s.pat.domain_en = 4'b0001;
              stims.push_back(s);
            end
          end
        end
      end
    end
    for (int k = 0; k < 120000; k++) stims.push_back(random_stim());
  endtask

  task automatic check_result(stim_t s);
    for (int i = 0; i < NUM_CHECKS; i++) begin
      run_cfg_t  run = s.apply ? s.active_run : s.staged_run;
      err_code_e want = expect_code(run, s.pat, s.apply, s.tm, build_of(i), s.active_mode);
      if (!sw_rvalid[i] || sw_rapply[i] != s.apply) error($sformatf("check %0d: no result", i));
      if (sw_code[i] != want) begin
        error($sformatf(
              "check %0d %s: code %02x, want %02x (mode %0d D %0d en %b sp %b st %0d SE %0d HU %0d L %0d N %0d IL %0d apply %0d)",
              i,
              s.name,
              sw_code[i],
              want,
              s.pat.mode,
              s.pat.divider,
              s.pat.domain_en,
              s.pat.spacing_m1,
              s.pat.stagger_en,
              s.pat.se_settle,
              s.pat.hu_settle,
              run.chain_len,
              run.pattern_count,
              run.interval_len,
              s.apply
              ));
      end
      code_hits[int'(want)]++;
    end

    if (s.directed && sw_code[ALL_ON] != s.want_code) begin
      error($sformatf(
            "%s: code %02x, specification gives %02x", s.name, sw_code[ALL_ON], s.want_code));
    end

    begin
      place_t pl = place(s.pat);
      bit fits = pl.window < (1 << WINDOW_W);
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (s.pat.domain_en[d] && pl.x[d] >= (1 << OFFSET_W)) fits = 1'b0;
      end
      if (s.want_sched) begin
        if (pl.window != s.want_w) error($sformatf("%s: reference W %0d", s.name, pl.window));
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (s.pat.domain_en[d] && pl.x[d] != s.want_x[d]) begin
            error($sformatf("%s: reference x%0d %0d", s.name, d, pl.x[d]));
          end
          if (s.pat.domain_en[d] && int'(sw_sched[ALL_ON].launch_offset[d]) != s.want_x[d]) begin
            error($sformatf(
                  "%s: x%0d = %0d, want %0d",
                  s.name,
                  d,
                  sw_sched[ALL_ON].launch_offset[d],
                  s.want_x[d]
                  ));
          end
        end
        if (int'(sw_sched[ALL_ON].window) != s.want_w) begin
          error($sformatf("%s: W = %0d, want %0d", s.name, sw_sched[ALL_ON].window, s.want_w));
        end
      end
      if (!fits) begin
        sched_unrepresentable++;
      end else begin
        sched_checked++;
        if (s.pat.domain_en != '0 && int'(sw_sched[ALL_ON].window) != pl.window) begin
          error($sformatf(
                "W = %0d, reference %0d (en %b sp %b st %0d)",
                sw_sched[ALL_ON].window,
                pl.window,
                s.pat.domain_en,
                s.pat.spacing_m1,
                s.pat.stagger_en
                ));
        end
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (s.pat.domain_en[d] && int'(sw_sched[ALL_ON].launch_offset[d]) != pl.x[d]) begin
            error($sformatf(
                  "x%0d = %0d, reference %0d (en %b sp %b st %0d)",
                  d,
                  sw_sched[ALL_ON].launch_offset[d],
                  pl.x[d],
                  s.pat.domain_en,
                  s.pat.spacing_m1,
                  s.pat.stagger_en
                  ));
          end
        end
      end
    end
  endtask

  task automatic run_check_sweep();
    stim_t hist[$];
    int total;
    build_directed();
    build_exhaustive();
    total = stims.size();
    $display("configuration check: %0d requests on %0d builds", total, NUM_CHECKS);
    for (int k = 0; k < total + 3; k++) begin
      @(posedge clk);
      if (k >= 3) check_result(hist[k-3]);
      if (k < total) begin
        hist.push_back(stims[k]);
        sw_valid <= 1'b1;
        sw_apply <= stims[k].apply;
        sw_tm <= stims[k].tm;
        sw_staged_run <= stims[k].staged_run;
        sw_active_run <= stims[k].active_run;
        sw_active_mode <= stims[k].active_mode;
        sw_pat <= stims[k].pat;
      end else begin
        sw_valid <= 1'b0;
        hist.push_back(stims[0]);
      end
    end

    // Every check row must have been reached
    foreach (code_hits[c]) $display("  code %02x: %0d", c, code_hits[c]);
    for (int c = 'h10; c <= 'h2a; c++) begin
      if ((c <= 'h13 || c >= 'h20) && !code_hits.exists(c)) begin
        error($sformatf("check row %02x never reached", c));
      end
    end
    if (!code_hits.exists('h02) || !code_hits.exists('h00))
      error("START_NO_TM or pass never reached");
    $display("configuration check: schedule compared on %0d requests, %0d not representable",
             sched_checked, sched_unrepresentable);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Sequencer with a behavioural clock controller, register file and compactor around it
  // ---------------------------------------------------------------------------------------------
  logic start_req = 1'b0;
  logic abort_req = 1'b0;
  logic apply_req = 1'b0;
  logic test_mode = 1'b1;
  logic tm_ready = 1'b1;
  run_cfg_t staged_run;
  pat_cfg_t staged_pat;
  sched_t staged_sched;
  logic copy_run;
  logic copy_pat;
  run_cfg_t active_run;
  pat_cfg_t active_pat;
  sched_t active_sched;
  logic cmd_valid;
  clk_cmd_t cmd;
  logic cmd_ready;
  logic run_start;
  logic run_abort;
  logic abort_done;
  logic strobe;
  logic strobe_last;
  load_tag_t strobe_tag;
  logic cap_start;
  logic window_last;
  logic seed_load;
  logic gen_fill;
  logic prologue_beat;
  logic sig_valid;
  logic [CKPT_IDX_W-1:0] sig_index;
  logic [MISR_WIDTH-1:0] sig_value;
  logic ckpt_rd_en;
  logic [CKPT_IDX_W-1:0] ckpt_rd_addr;
  logic [MISR_WIDTH-1:0] ckpt_rd_data;
  logic busy;
  logic checking;
  logic start_checking;
  logic apply_pending;
  logic done;
  logic pass;
  logic fail;
  logic aborted;
  logic err_valid;
  err_code_e err_code;
  logic [CYCLE_W-1:0] run_cycles;
  logic [PATTERN_W-1:0] pattern_index;
  logic [FAIL_COUNT_W-1:0] fail_count;
  logic [CKPT_IDX_W-1:0] first_fail;
  logic first_fail_valid;
  int underruns;
  int abort_y;

  pl_lbist_seq u_dut (
      .i_clk             (clk),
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
      .o_done            (done),
      .o_pass            (pass),
      .o_fail            (fail),
      .o_aborted         (aborted),
      .o_err_valid       (err_valid),
      .o_err_code        (err_code),
      .o_run_cycles      (run_cycles),
      .o_pattern_index   (pattern_index),
      .o_fail_count      (fail_count),
      .o_first_fail      (first_fail),
      .o_first_fail_valid(first_fail_valid)
  );

  tb_seq_clkctl u_clkctl (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cycle      (cycle),
      .i_active_run (active_run),
      .i_run_start  (run_start),
      .i_run_abort  (run_abort),
      .i_cmd_valid  (cmd_valid),
      .i_cmd        (cmd),
      .o_cmd_ready  (cmd_ready),
      .o_abort_done (abort_done),
      .o_strobe     (strobe),
      .o_strobe_last(strobe_last),
      .o_strobe_tag (strobe_tag),
      .o_cap_start  (cap_start),
      .o_window_last(window_last),
      .o_underruns  (underruns),
      .o_abort_y    (abort_y)
  );

  // Sequencer with the default feature set, for the refusals only
  logic dflt_start = 1'b0;
  logic dflt_start_checking;
  logic dflt_err_valid;
  err_code_e dflt_err_code;
  logic dflt_copy_run;

  pl_lbist_seq u_dut_default (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_start_req       (dflt_start),
      .i_abort_req       (1'b0),
      .i_apply_req       (1'b0),
      .i_test_mode       (1'b1),
      .i_tm_ready        (1'b1),
      .i_staged_run      (staged_run),
      .i_staged_pat      (staged_pat),
      .o_staged_sched    (),
      .o_copy_run        (dflt_copy_run),
      .o_copy_pat        (),
      .i_active_run      (active_run),
      .i_active_pat      (active_pat),
      .i_active_sched    (active_sched),
      .o_cmd_valid       (),
      .o_cmd             (),
      .i_cmd_ready       (1'b0),
      .o_run_start       (),
      .o_run_abort       (),
      .i_abort_done      (1'b0),
      .i_strobe          (1'b0),
      .i_strobe_last     (1'b0),
      .i_strobe_tag      ('0),
      .i_cap_start       (1'b0),
      .i_window_last     (1'b0),
      .o_seed_load       (),
      .o_gen_fill        (),
      .o_prologue_beat   (),
      .i_sig_valid       (1'b0),
      .i_sig_index       ('0),
      .i_sig_value       ('0),
      .o_ckpt_rd_en      (),
      .o_ckpt_rd_addr    (),
      .i_ckpt_rd_data    ('0),
      .o_busy            (),
      .o_checking        (),
      .o_start_checking  (dflt_start_checking),
      .o_apply_pending   (),
      .o_done            (),
      .o_pass            (),
      .o_fail            (),
      .o_aborted         (),
      .o_err_valid       (dflt_err_valid),
      .o_err_code        (dflt_err_code),
      .o_run_cycles      (),
      .o_pattern_index   (),
      .o_fail_count      (),
      .o_first_fail      (),
      .o_first_fail_valid()
  );

  // Register file stand-in: active copy and checkpoint table
  logic [MISR_WIDTH-1:0] ckpt[CHECKPOINT_DEPTH];

  always @(posedge clk) begin
    if (!rst_n) begin
      active_run   <= default_run();
      active_pat   <= default_pat();
      active_sched <= '0;
    end else if (copy_run) begin
      active_run   <= staged_run;
      active_pat   <= staged_pat;
      active_sched <= staged_sched;
    end else if (copy_pat) begin
      active_pat   <= staged_pat;
      active_sched <= staged_sched;
    end
    if (ckpt_rd_en) ckpt_rd_data <= ckpt[ckpt_rd_addr];
  end

  // Compactor stand-in: a close whose last strobe is in cycle t gives its signature in t + 3
  int run_id = 0;
  logic [2:0] sig_pipe;
  logic [CKPT_IDX_W-1:0] sig_pipe_index[3];

  function automatic logic [MISR_WIDTH-1:0] signature(int id, int k);
    return {32'(id * 7919 + k * 104729 + 17), 32'(k * 2654435761 + id)};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      sig_pipe <= '0;
    end else begin
      sig_pipe <= {sig_pipe[1:0], strobe && strobe_last && strobe_tag.close && strobe_tag.compact};
      sig_pipe_index[0] <= strobe_tag.interval;
      sig_pipe_index[1] <= sig_pipe_index[0];
      sig_pipe_index[2] <= sig_pipe_index[1];
    end
  end

  assign sig_valid = sig_pipe[2];
  assign sig_index = sig_pipe_index[2];
  assign sig_value = signature(run_id, int'(sig_pipe_index[2]));

  // ---------------------------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    int cyc;
    clk_cmd_t cmd;
  } cmd_rec_t;

  typedef struct {
    int cyc;
    err_code_e code;
  } err_rec_t;

  int runs_done = 0;
  int runs_aborted = 0;
  int applies_copied = 0;
  int applies_refused = 0;

  cmd_rec_t log_cmds[$];
  err_rec_t log_errs[$];
  int log_checking[$];
  int log_start_checking[$];
  int log_dflt_start_checking[$];
  int log_copy_run[$];
  int log_copy_pat[$];
  int log_pending[$];
  int log_run_start[$];
  int log_seed_load[$];
  int log_gen_fill[$];
  int log_beats[$];
  int log_caps[$];
  int log_wlast[$];
  int log_sigs[$];
  int log_sig_cyc[$];
  int log_abort[$];
  int log_final[$];
  int first_valid;
  int busy_rise;
  int busy_fall;
  int done_rise;
  int aborted_rise;
  logic busy_q;
  logic done_q;
  logic aborted_q;

  task automatic clear_log();
    log_cmds.delete();
    log_errs.delete();
    log_checking.delete();
    log_start_checking.delete();
    log_dflt_start_checking.delete();
    log_copy_run.delete();
    log_copy_pat.delete();
    log_pending.delete();
    log_run_start.delete();
    log_seed_load.delete();
    log_gen_fill.delete();
    log_beats.delete();
    log_caps.delete();
    log_wlast.delete();
    log_sigs.delete();
    log_sig_cyc.delete();
    log_abort.delete();
    log_final.delete();
    first_valid = -1;
    busy_rise = -1;
    busy_fall = -1;
    done_rise = -1;
    aborted_rise = -1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (cmd_valid && cmd_ready) log_cmds.push_back('{cycle, cmd});
      if (cmd_valid && first_valid < 0) first_valid = cycle;
      if (err_valid) log_errs.push_back('{cycle, err_code});
      if (checking) log_checking.push_back(cycle);
      if (start_checking) log_start_checking.push_back(cycle);
      if (dflt_start_checking) log_dflt_start_checking.push_back(cycle);
      if (copy_run) log_copy_run.push_back(cycle);
      if (copy_pat) log_copy_pat.push_back(cycle);
      if (apply_pending) log_pending.push_back(cycle);
      if (run_start) log_run_start.push_back(cycle);
      if (seed_load) log_seed_load.push_back(cycle);
      if (gen_fill) log_gen_fill.push_back(cycle);
      if (prologue_beat) log_beats.push_back(cycle);
      if (cap_start) log_caps.push_back(cycle);
      if (window_last) log_wlast.push_back(cycle);
      if (sig_valid) begin
        log_sigs.push_back(int'(sig_index));
        log_sig_cyc.push_back(cycle);
      end
      if (run_abort) log_abort.push_back(cycle);
      if (strobe && strobe_last && strobe_tag.kind == LOAD_FINAL) log_final.push_back(cycle);
      if (busy && !busy_q) busy_rise = cycle;
      if (!busy && busy_q) busy_fall = cycle;
      if (done && !done_q) done_rise = cycle;
      if (aborted && !aborted_q) aborted_rise = cycle;
      if (done && (pass == fail)) error("done without exactly one of pass and fail");
    end
    busy_q <= busy;
    done_q <= done;
    aborted_q <= aborted;
  end

  // ---------------------------------------------------------------------------------------------
  // Expected command stream, from the command lists and load tags of the design note
  // ---------------------------------------------------------------------------------------------
  function automatic clk_cmd_t make_cmd(cmd_kind_e kind, int strobes, run_cfg_t run, pat_cfg_t pat,
                                        load_tag_t tag);
    clk_cmd_t c;
    place_t   pl = place(pat);
    c = '0;
    c.kind = kind;
    c.strobes = CHAIN_LEN_W'(strobes);
    c.divider = pat.divider;
    c.mode = pat.mode;
    c.domain_en = pat.domain_en;
    c.spacing_m1 = pat.spacing_m1;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      c.launch_offset[d] = pat.domain_en[d] ? OFFSET_W'(pl.x[d]) : '0;
    end
    c.window = WINDOW_W'(pl.window);
    c.se_settle = pat.se_settle;
    c.hu_settle = pat.hu_settle;
    c.tag = tag;
    return c;
  endfunction

  // Pattern n unloads the response of pattern n - 1
  function automatic load_tag_t unload_tag(load_kind_e kind, int n, run_cfg_t run, pat_cfg_t pat);
    load_tag_t t;
    int il = int'(run.interval_len);
    int prev = n - 1;
    t = '0;
    t.kind = kind;
    t.seed_beats = run.topup_en;
    t.seed_late = run.topup_en && pat.ppm_en;
    if (kind == LOAD_FINAL) begin
      t.compact = 1'b1;
      t.close = 1'b1;
      t.interval = CKPT_IDX_W'(prev / il);
      t.seed_beats = 1'b0;
      t.seed_late = 1'b0;
    end else if (kind == LOAD_V2) begin
      t.mask_beats = pat.ppm_en;
    end else begin
      t.mask_beats = kind == LOAD_PATTERN && pat.ppm_en;
      if (n > 0) begin
        t.compact = 1'b1;
        t.close = (prev % il) == il - 1;
        t.interval = CKPT_IDX_W'(prev / il);
      end
    end
    return t;
  endfunction

  function automatic void expected_stream(run_cfg_t run, pat_cfg_t pats[$], ref clk_cmd_t cmds[$]);
    int n_pat = int'(run.pattern_count);
    int len = int'(run.chain_len);
    for (int n = 0; n < n_pat; n++) begin
      pat_cfg_t  p = pats[n];
      load_tag_t first;
      load_tag_t v2;
      case (p.mode)
        MODE_LOS: begin
          first = unload_tag(LOAD_PATTERN, n, run, p);
          cmds.push_back(make_cmd(CMD_SHIFT, len - 1, run, p, first));
          cmds.push_back(make_cmd(CMD_CAPTURE, 1, run, p, first));
        end
        MODE_ES: begin
          first = unload_tag(LOAD_V1, n, run, p);
          v2 = unload_tag(LOAD_V2, n, run, p);
          cmds.push_back(make_cmd(CMD_SHIFT, len, run, p, first));
          cmds.push_back(make_cmd(CMD_UPDATE, 0, run, p, first));
          cmds.push_back(make_cmd(CMD_SHIFT, len, run, p, v2));
          cmds.push_back(make_cmd(CMD_CAPTURE, 0, run, p, v2));
        end
        default: begin
          first = unload_tag(LOAD_PATTERN, n, run, p);
          cmds.push_back(make_cmd(CMD_SHIFT, len, run, p, first));
          cmds.push_back(make_cmd(CMD_CAPTURE, 0, run, p, first));
        end
      endcase
    end
    cmds.push_back(make_cmd(
                   CMD_SHIFT, len, run, pats[n_pat], unload_tag(LOAD_FINAL, n_pat, run, pats[n_pat])
                   ));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run driver and checks
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    run_cfg_t run;
    pat_cfg_t pat;
    bit       apply;
    int       apply_at;
    pat_cfg_t apply_pat;
    bit       abort;
    int       abort_at;
    bit       tm_clear;
    bit       restart;
    int       restart_at;
    bit       apply2;
    int       apply2_delta;
    bit       compare_bad[CHECKPOINT_DEPTH];
    string    name;
  } run_t;

  function automatic bit has(int q[$], int c);
    foreach (q[i]) if (q[i] == c) return 1'b1;
    return 1'b0;
  endfunction

  function automatic string cmd_text(clk_cmd_t c);
    return $sformatf(
        "kind %0d strobes %0d D %0d mode %0d en %b sp %b x %h W %0d se %0d hu %0d tag %b",
        c.kind,
        c.strobes,
        c.divider,
        c.mode,
        c.domain_en,
        c.spacing_m1,
        c.launch_offset,
        c.window,
        c.se_settle,
        c.hu_settle,
        c.tag
    );
  endfunction

  // An admitted START (TM_READY and the request both set in its access cycle) gives
  // o_start_checking in exactly run cycles 0 to 2, whatever the check decides. Nothing else does.
  task automatic check_start_checking(string name, int log[$], int r0, bit admitted);
    int want [$];
    bit same;
    if (admitted) want = '{r0, r0 + 1, r0 + 2};
    same = log.size() == want.size();
    foreach (want[i]) if (same && log[i] != want[i]) same = 1'b0;
    if (!same) begin
      error($sformatf(
            "%s: o_start_checking in %0d cycles from run cycle %0d, want %0s",
            name,
            log.size(),
            log.size() > 0 ? log[0] - r0 : -1,
            admitted ? "run cycles 0 to 2" : "none"
            ));
    end
  endtask

  task automatic do_run(run_t t);
    int r0;
    int a_apply;
    int a_apply2;
    int a_restart;
    int a_abort;
    bit apply_live;
    int k_copy;
    int copy_pattern;
    bit apply_ok;
    err_code_e apply_code;
    pat_cfg_t pats[$];
    clk_cmd_t want[$];
    int n_pat;
    int n_int;
    int t_f;
    int want_tf;
    int bad_count;
    int first_bad;
    int want_abort;

    // Configuration and checkpoint table
    $display("%0d run %s: mode %0d D %0d L %0d N %0d IL %0d", cycle, t.name, t.pat.mode,
             t.pat.divider, t.run.chain_len, t.run.pattern_count, t.run.interval_len);
    @(posedge clk);
    staged_run <= t.run;
    staged_pat <= t.pat;
    run_id++;
    n_pat = int'(t.run.pattern_count);
    n_int = (n_pat + int'(t.run.interval_len) - 1) / int'(t.run.interval_len);
    bad_count = 0;
    first_bad = -1;
    for (int k = 0; k < CHECKPOINT_DEPTH; k++) begin
      ckpt[k] = signature(run_id, k);
      if (t.compare_bad[k] && k < n_int) begin
        ckpt[k][k] = !ckpt[k][k];
        bad_count++;
        if (first_bad < 0) first_bad = k;
      end
    end
    repeat (3) @(posedge clk);
    clear_log();

    // START
    r0 = cycle + 1;
    start_req <= 1'b1;
    fork
      begin
        @(posedge clk);
        start_req <= 1'b0;
      end
      begin
        if (t.apply) begin
          // The new fields are written in the access cycle, before the check locks them
          while (cycle < r0 + t.apply_at - 1) @(posedge clk);
          staged_pat <= t.apply_pat;
          a_apply = cycle + 1;
          @(posedge clk);
          if (checking || apply_pending) error("test writes staged fields while locked");
          apply_req <= 1'b1;
          @(posedge clk);
          apply_req <= 1'b0;
        end
      end
      begin
        if (t.restart) begin
          while (cycle < r0 + t.restart_at - 1) @(posedge clk);
          a_restart = cycle + 1;
          @(posedge clk);
          start_req <= 1'b1;
          @(posedge clk);
          start_req <= 1'b0;
        end
      end
      begin
        if (t.apply2) begin
          while (cycle < r0 + t.apply_at + t.apply2_delta - 1) @(posedge clk);
          a_apply2 = cycle + 1;
          @(posedge clk);
          apply_req <= 1'b1;
          @(posedge clk);
          apply_req <= 1'b0;
        end
      end
      begin
        if (t.abort && t.abort_at < 0) begin
          // Request low from run cycle 0, as if cleared together with the START access
          a_abort = cycle;
          test_mode <= 1'b0;
        end else if (t.abort) begin
          while (cycle < r0 + t.abort_at - 1) @(posedge clk);
          a_abort = cycle + 1;
          @(posedge clk);
          if (t.tm_clear) test_mode <= 1'b0;
          else abort_req <= 1'b1;
          @(posedge clk);
          abort_req <= 1'b0;
        end
      end
    join

    // Wait for the end of the run
    while ((busy_rise < 0 || busy || cycle < r0 + 4) && cycle < r0 + TIMEOUT) @(posedge clk);
    repeat (8) @(posedge clk);
    test_mode <= 1'b1;
    if (cycle >= r0 + TIMEOUT) error($sformatf("%s: run did not end", t.name));

    // Prologue and check timing
    if (!(log_checking.size() >= 3 && log_checking[0] == r0 && log_checking[1] == r0 + 1
          && log_checking[2] == r0 + 2 && !has(
            log_checking, r0 + 3
        ))) begin
      error($sformatf("%s: CHECKING not exactly in run cycles 0 to 2", t.name));
    end
    if (log_copy_run.size() != 1 || log_copy_run[0] != r0 + 2) error("copy_run not in run cycle 2");
    check_start_checking(t.name, log_start_checking, r0, 1'b1);
    if (busy_rise != r0 + 3)
      error($sformatf("%s: BUSY rose in run cycle %0d", t.name, busy_rise - r0));
    if (log_run_start.size() != 1 || log_run_start[0] != r0 + 3)
      error("run_start not in run cycle 3");
    if (log_seed_load.size() != 1 || log_seed_load[0] != r0 + 3)
      error("seed_load not in run cycle 3");
    // An abort that acts in run cycle 4 may come before the first command
    if (first_valid != r0 + 4 && !(first_valid < 0 && log_abort.size() > 0 && log_abort[0] <= r0 + 4))
      error($sformatf("%s: first command offered in run cycle %0d", t.name, first_valid - r0));
    if (t.run.topup_en) begin
      // An abort stops the prologue from the cycle after run_abort
      int last_beat = r0 + 11;
      int beats;
      if (log_abort.size() > 0 && log_abort[0] < last_beat) last_beat = log_abort[0];
      beats = last_beat - (r0 + 4) + 1;
      if (log_beats.size() != beats || log_beats[0] != r0 + 4
          || log_beats[beats-1] != last_beat) begin
        error($sformatf("%s: prologue beats wrong (%0d)", t.name, log_beats.size()));
      end
      if (log_abort.size() > 0 && log_abort[0] < r0 + 12) begin
        if (log_gen_fill.size() != 0) error("gen_fill after the abort");
      end else if (log_gen_fill.size() != 1 || log_gen_fill[0] != r0 + 12) begin
        error("gen_fill not in run cycle 12");
      end
    end else begin
      if (log_beats.size() != 0) error("prologue beats without top-up");
      if (log_gen_fill.size() != 1 || log_gen_fill[0] != r0 + 4)
        error("gen_fill not in run cycle 4");
    end
    if (underruns != 0)
      error($sformatf("%s: %0d commands late or lost at the clock controller", t.name, underruns));

    // APPLY outcome
    copy_pattern = n_pat + 1;
    k_copy = -1;
    apply_ok = 1'b0;
    apply_live = t.apply && busy_rise >= 0 && busy_rise <= a_apply
        && (busy_fall < 0 || a_apply < busy_fall);
    if (t.apply && !apply_live) begin
      if (has(
              log_checking, a_apply + 1
          ) || log_pending.size() != 0 || log_copy_pat.size() != 0) begin
        error($sformatf("%s: APPLY while not BUSY had an effect", t.name));
      end
    end
    if (apply_live) begin
      apply_code = expect_code(t.run, t.apply_pat, 1'b1, 1'b1, build_of(ALL_ON), t.pat.mode);
      apply_ok   = apply_code == ERR_NONE;
      if (!has(
              log_checking, a_apply + 1
          ) || !has(
              log_checking, a_apply + 2
          ) || has(
              log_checking, a_apply + 3
          )) begin
        if (busy_fall < 0 || busy_fall > a_apply)
          error($sformatf("%s: APPLY CHECKING timing", t.name));
      end
      if (apply_ok) begin
        foreach (log_caps[i]) begin
          if (log_caps[i] >= a_apply + 3 && k_copy < 0 && (busy_fall < 0 || log_caps[i] < busy_fall)
              && (!t.abort || log_abort.size() == 0 || log_caps[i] < log_abort[0])) begin
            k_copy = log_caps[i];
            copy_pattern = i + 1;
          end
        end
        if (k_copy >= 0) begin
          applies_copied++;
          if (log_copy_pat.size() != 1 || log_copy_pat[0] != k_copy) begin
            error($sformatf("%s: APPLY copy not at the boundary %0d", t.name, k_copy));
          end
          if (!has(
                  log_pending, a_apply + 3
              ) || !has(
                  log_pending, k_copy
              ) || has(
                  log_pending, k_copy + 1
              ) || has(
                  log_pending, a_apply + 2
              )) begin
            error($sformatf("%s: APPLY_PENDING not from a + 3 to K", t.name));
          end
        end else if (log_copy_pat.size() != 0) begin
          error($sformatf("%s: APPLY copied with no boundary left", t.name));
        end
      end else begin
        bit seen = 1'b0;
        foreach (log_errs[i]) begin
          if (log_errs[i].code == apply_code && log_errs[i].cyc <= a_apply + 4) seen = 1'b1;
        end
        applies_refused++;
        if (!seen) error($sformatf("%s: refused APPLY did not report %02x", t.name, apply_code));
        if (log_copy_pat.size() != 0 || log_pending.size() != 0) error("refused APPLY was taken");
      end
    end

    // Requests refused while busy or pending
    if (t.restart) begin
      bit seen = 1'b0;
      foreach (log_errs[i]) begin
        if (log_errs[i].code == ERR_START_BUSY && log_errs[i].cyc <= a_restart + 4) seen = 1'b1;
      end
      if (!seen) error($sformatf("%s: START while busy not refused", t.name));
      if (log_copy_run.size() != 1) error($sformatf("%s: second START copied", t.name));
    end
    if (t.apply2) begin
      bit seen = 1'b0;
      foreach (log_errs[i]) begin
        if (log_errs[i].code == ERR_APPLY_PENDING && log_errs[i].cyc <= a_apply2 + 4) seen = 1'b1;
      end
      if (!seen) error($sformatf("%s: second APPLY not refused", t.name));
      if (log_copy_pat.size() > 1) error($sformatf("%s: second APPLY copied", t.name));
    end

    // Command stream
    for (int n = 0; n <= n_pat; n++) pats.push_back(n >= copy_pattern ? t.apply_pat : t.pat);
    expected_stream(t.run, pats, want);
    if (!t.abort) begin
      if (log_cmds.size() != want.size()) begin
        error($sformatf("%s: %0d commands, want %0d", t.name, log_cmds.size(), want.size()));
      end
    end
    foreach (log_cmds[i]) begin
      if (i >= want.size()) break;
      if (log_cmds[i].cmd != want[i]) begin
        error($sformatf(
              "%s: command %0d\n  got  %s\n  want %s",
              t.name,
              i,
              cmd_text(
                  log_cmds[i].cmd
              ),
              cmd_text(
                  want[i]
              )
              ));
        break;
      end
    end

    // A test mode clear during the START check acts as if written in run cycle 2
    want_abort = a_abort + 2;
    if (t.abort && t.tm_clear && a_abort < r0 + 2) begin
      want_abort = r0 + 4;
      if (log_abort.size() == 0) error($sformatf("%s: no run_abort", t.name));
    end

    if (t.abort && log_abort.size() > 0) begin
      // Abort outcome
      runs_aborted++;
      if (log_abort.size() != 1 || log_abort[0] != want_abort) begin
        error($sformatf("%s: run_abort in cycle %0d, want %0d", t.name, log_abort[0], want_abort));
      end
      foreach (log_cmds[i]) begin
        if (log_cmds[i].cyc >= log_abort[0])
          error($sformatf("%s: command taken after the abort", t.name));
      end
      if (busy_fall != abort_y || aborted_rise != abort_y) begin
        error($sformatf(
              "%s: BUSY fell %0d ABORTED %0d, abort_done gives %0d",
              t.name,
              busy_fall,
              aborted_rise,
              abort_y
              ));
      end
      if (done || pass || fail) error("done or result after an abort");
      if (int'(pattern_index) != log_wlast.size()) error("PATTERN not the finished windows");
      if (run_cycles != CYCLE_W'(busy_fall - r0)) error("run cycle counter wrong after abort");
    end else begin
      // Run outcome
      runs_done++;
      if (t.abort && a_abort + 1 >= busy_fall) begin
        // ABORT after BUSY cleared has no effect
      end
      want_tf = r0 + first_pulse(t.run, pats[0]) +
          (int'(t.run.chain_len) - 1) * int'(pats[n_pat].divider);
      for (int n = 0; n < n_pat; n++) want_tf += pattern_cycles(t.run, pats[n]);
      t_f = (log_final.size() == 1) ? log_final[0] : -1;
      if (t_f != want_tf)
        error($sformatf(
              "%s: final unload ends in %0d, overhead formula gives %0d", t.name, t_f, want_tf));
      if (done_rise != t_f + 6 || busy_fall != t_f + 6) begin
        error($sformatf(
              "%s: done in t_f + %0d, BUSY fell in t_f + %0d",
              t.name,
              done_rise - t_f,
              busy_fall - t_f
              ));
      end
      if (run_cycles != CYCLE_W'(t_f + 6 - r0)) begin
        error($sformatf("%s: CYCLES %0d, want %0d", t.name, run_cycles, t_f + 6 - r0));
      end
      if (int'(pattern_index) != n_pat) error($sformatf("%s: PATTERN %0d", t.name, pattern_index));
      if (log_sigs.size() != n_int)
        error($sformatf("%s: %0d signatures, want %0d", t.name, log_sigs.size(), n_int));
      foreach (log_sigs[i])
      if (log_sigs[i] != i)
        error($sformatf("%s: signature %0d has index %0d", t.name, i, log_sigs[i]));
      if (t.run.compare_en && bad_count > 0) begin
        if (!fail || pass) error($sformatf("%s: want FAIL", t.name));
        if (int'(fail_count) != bad_count)
          error($sformatf("%s: fail count %0d, want %0d", t.name, fail_count, bad_count));
        if (!first_fail_valid || int'(first_fail) != first_bad) begin
          error($sformatf("%s: first failing interval %0d, want %0d", t.name, first_fail, first_bad
                ));
        end
      end else begin
        if (!pass || fail) error($sformatf("%s: want PASS", t.name));
        if (fail_count != 0 || first_fail_valid || first_fail != 0)
          error("failure recorded in a passing run");
      end
      if (aborted) error("ABORTED after a normal run");
    end
  endtask

  // Random accepted pattern configuration
  function automatic pat_cfg_t random_pat(run_cfg_t run);
    pat_cfg_t p;
    for (int tries = 0; tries < 1000; tries++) begin
      p = '0;
      p.mode = launch_mode_e'($urandom_range(0, 2));
      p.divider = DIV_W'($urandom_range(1, 8));
      p.domain_en = NUM_DOMAINS'($urandom_range(1, 15));
      for (int d = 0; d < NUM_DOMAINS; d++) p.spacing_m1[d] = SPACING_W'($urandom);
      p.se_settle = SETTLE_W'($urandom_range(0, 2) == 0 ? $urandom_range(0, 7) : 0);
      p.hu_settle = SETTLE_W'($urandom_range(0, 2) == 0 ? $urandom_range(0, 7) : 0);
      p.stagger_en = 1'($urandom);
      p.ppm_en = run.chain_len >= 40 && $urandom_range(0, 1) == 0;
      p.static_mask = {8{$urandom}};
      if (expect_code(run, p, 1'b0, 1'b1, build_of(ALL_ON), p.mode) == ERR_NONE) return p;
    end
    $fatal(1, "no accepted configuration found");
    return p;
  endfunction

  function automatic run_t random_run(int seed_kind);
    run_t t;
    t.run = default_run();
    t.run.topup_en = $urandom_range(0, 5) == 0;
    t.run.scanout_en = $urandom_range(0, 5) == 0;
    t.run.chain_len = ($urandom_range(0, 5) == 0) ? CHAIN_LEN_W'($urandom_range(40, 44)) :
        t.run.topup_en ? CHAIN_LEN_W'($urandom_range(8, 12)) : CHAIN_LEN_W'($urandom_range(5, 9));
    t.run.interval_len = INTERVAL_W'($urandom_range(1, 4));
    t.run.pattern_count = PATTERN_W'($urandom_range(1, 9));
    t.run.compare_en = 1'($urandom);
    t.pat = random_pat(t.run);
    t.apply = seed_kind == 1;
    t.apply_at = $urandom_range(3, 150);
    t.apply_pat = random_pat(t.run);
    if ($urandom_range(0, 3) == 0) t.apply_pat.divider = '0;
    t.abort = seed_kind == 2;
    t.abort_at = $urandom_range(3, 200);
    t.tm_clear = $urandom_range(0, 3) == 0;
    t.restart = !t.abort && $urandom_range(0, 7) == 0;
    t.restart_at = $urandom_range(1, 8);
    t.apply2 = 1'b0;
    t.apply2_delta = 0;
    for (int k = 0; k < CHECKPOINT_DEPTH; k++) t.compare_bad[k] = $urandom_range(0, 3) == 0;
    t.name = $sformatf("random %0d", seed_kind);
    return t;
  endfunction

  // Request levels around a START: TM_READY and the request held (TM_HELD), the request cleared
  // in the access cycle with TM_READY still set and falling in run cycle 0 (TM_CLEARED), or the
  // request low in the access cycle only (TM_DIP)
  localparam int TM_HELD = 0;
  localparam int TM_CLEARED = 1;
  localparam int TM_DIP = 2;

  task automatic start_refused(string name, pat_cfg_t p, run_cfg_t r, bit tm, err_code_e want,
                               bit default_dut, int tm_case = TM_HELD);
    int r0;
    @(posedge clk);
    staged_run <= r;
    staged_pat <= p;
    tm_ready   <= tm;
    repeat (2) @(posedge clk);
    if (tm_case != TM_HELD) test_mode <= 1'b0;
    @(posedge clk);
    clear_log();
    r0 = cycle + 1;
    if (default_dut) dflt_start <= 1'b1;
    else start_req <= 1'b1;
    if (tm_case == TM_CLEARED) tm_ready <= 1'b0;
    if (tm_case == TM_DIP) test_mode <= 1'b1;
    @(posedge clk);
    dflt_start <= 1'b0;
    start_req  <= 1'b0;
    fork
      begin
        for (int k = 0; k < 8; k++) begin
          @(posedge clk);
          if (default_dut && dflt_err_valid) begin
            if (dflt_err_code != want)
              error($sformatf("%s: code %02x, want %02x", name, dflt_err_code, want));
            if (cycle - 1 > r0 + 4) error($sformatf("%s: error reported late", name));
          end
          if (default_dut && dflt_copy_run) error($sformatf("%s: refused START copied", name));
        end
      end
    join
    tm_ready  <= 1'b1;
    test_mode <= 1'b1;
    if (default_dut)
      check_start_checking(name, log_dflt_start_checking, r0, tm && tm_case == TM_HELD);
    else check_start_checking(name, log_start_checking, r0, tm && tm_case == TM_HELD);
    if (!default_dut) begin
      if (log_errs.size() != 1 || log_errs[0].code != want || log_errs[0].cyc > r0 + 4) begin
        error($sformatf("%s: error not reported as %02x by run cycle 4", name, want));
      end
      if (log_copy_run.size() != 0 || busy) error($sformatf("%s: refused START began a run", name));
      if (log_checking.size() != 3 || log_checking[0] != r0) error($sformatf("%s: CHECKING", name));
    end
  endtask

  // Reset in the middle of a run: every output goes to its reset value at once
  task automatic reset_in_run();
    staged_run <= default_run();
    staged_pat <= default_pat();
    repeat (2) @(posedge clk);
    start_req <= 1'b1;
    @(posedge clk);
    start_req <= 1'b0;
    repeat (40) @(posedge clk);
    if (!busy) error("reset test: run not busy");
    rst_n <= 1'b0;
    @(posedge clk);
    @(negedge clk);
    if (busy || checking || start_checking || apply_pending || done || pass || fail || aborted
        || err_valid
        || cmd_valid || run_start || run_abort || copy_run || copy_pat || seed_load || gen_fill
        || prologue_beat || ckpt_rd_en || run_cycles != 0 || pattern_index != 0
        || fail_count != 0 || first_fail_valid) begin
      error("reset test: outputs not at their reset values in the first reset cycle");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  initial begin
    run_t t;
    pat_cfg_t p;
    run_cfg_t r;
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    staged_run = default_run();
    staged_pat = default_pat();
    sw_staged_run = default_run();
    sw_active_run = default_run();
    sw_active_mode = MODE_LOC;
    sw_pat = default_pat();
    clear_log();

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    run_check_sweep();

    // Directed runs
    t = random_run(0);
    t.run.chain_len = 9'd5;
    t.run.pattern_count = 24'd5;
    t.run.interval_len = 16'd2;
    t.run.compare_en = 1'b1;
    t.run.topup_en = 1'b0;
    t.run.scanout_en = 1'b0;
    t.pat = default_pat();
    t.pat.divider = 4'd1;
    t.pat.domain_en = 4'b0001;
    t.pat.spacing_m1 = '0;
    foreach (t.compare_bad[k]) t.compare_bad[k] = 1'b0;
    t.name = "LOC D1 W2 back to back";
    do_run(t);

    t.run.chain_len = 9'd6;
    t.name = "LOC L6 D1";
    do_run(t);

    t.pat.mode = MODE_LOS;
    t.run.chain_len = 9'd5;
    t.name = "LOS L5 D1";
    do_run(t);

    t.pat.mode = MODE_ES;
    t.pat.divider = 4'd2;
    t.run.chain_len = 9'd5;
    t.compare_bad[1] = 1'b1;
    t.compare_bad[2] = 1'b1;
    t.name = "ES L5 D2 zero update gap, two failing intervals";
    do_run(t);

    t.pat = default_pat();
    t.run.chain_len = 9'd5;
    t.run.pattern_count = 24'd6;
    t.run.interval_len = 16'd6;
    t.apply = 1'b1;
    t.apply_at = 10;
    t.apply_pat = default_pat();
    t.apply_pat.divider = 4'd3;
    t.apply_pat.mode = MODE_ES;
    t.name = "APPLY LOC to ES refused";
    do_run(t);

    t.apply_pat.divider = 4'd0;
    t.name = "APPLY refused";
    do_run(t);

    // A second APPLY while the first is checked, then while it is pending
    t.run.chain_len = 9'd6;
    t.run.pattern_count = 24'd3;
    t.pat.divider = 4'd8;
    t.apply_at = 12;
    t.apply_pat = default_pat();
    t.apply_pat.divider = 4'd5;
    t.apply2 = 1'b1;
    t.apply2_delta = 1;
    t.name = "APPLY while checking";
    do_run(t);
    t.apply2_delta = 4;
    t.name = "APPLY while pending";
    do_run(t);
    t.apply2 = 1'b0;
    t.apply = 1'b0;

    // START while checking and while busy, ABORT during the START check
    t.restart = 1'b1;
    t.restart_at = 1;
    t.name = "START while checking";
    do_run(t);
    t.restart_at = 2;
    t.name = "START in the first busy cycle";
    do_run(t);
    t.restart_at = 6;
    t.name = "START while busy";
    do_run(t);
    t.restart = 1'b0;
    for (int k = 0; k < 3; k++) begin
      t.abort = 1'b1;
      t.tm_clear = 1'b0;
      t.abort_at = k;
      t.name = $sformatf("ABORT in check cycle %0d", k);
      do_run(t);
    end
    t.abort_at = 3;
    t.name = "ABORT in the first busy cycle";
    do_run(t);
    t.tm_clear = 1'b1;
    for (int k = -1; k < 3; k++) begin
      t.abort_at = k;
      t.name = k < 0 ? "test mode cleared with the START access" :
          $sformatf("test mode cleared in run cycle %0d", k);
      do_run(t);
    end
    t.abort_at = 30;
    t.name = "test mode cleared in a load";
    do_run(t);
    t.abort = 1'b0;
    t.tm_clear = 1'b0;

    // APPLY and ABORT while idle
    clear_log();
    apply_req <= 1'b1;
    @(posedge clk);
    apply_req <= 1'b0;
    abort_req <= 1'b1;
    @(posedge clk);
    abort_req <= 1'b0;
    repeat (6) @(posedge clk);
    if (log_checking.size() != 0 || log_errs.size() != 0 || log_abort.size() != 0 || busy) begin
      error("APPLY or ABORT while idle had an effect");
    end

    reset_in_run();

    // START refusals
    p = default_pat();
    r = default_run();
    start_refused("START without TM_READY", p, r, 1'b0, ERR_START_NO_TM, 1'b0);
    start_refused("START after the request cleared", p, r, 1'b1, ERR_START_NO_TM, 1'b0, TM_CLEARED);
    start_refused("START with the request low in its access cycle", p, r, 1'b1, ERR_START_NO_TM,
                  1'b0, TM_DIP);
    p.divider = '0;
    start_refused("START divider 0", p, r, 1'b1, ERR_DIVIDER, 1'b0);
    p = default_pat();
    p.divider = '0;
    start_refused("default build divider 0", p, r, 1'b1, ERR_DIVIDER, 1'b1);

    // Random runs: plain, with APPLY, with ABORT or test mode cleared
    for (int k = 0; k < 400; k++) do_run(random_run(k % 3));

    $display("runs: %0d completed, %0d aborted, %0d APPLY copies, %0d APPLY refusals", runs_done,
             runs_aborted, applies_copied, applies_refused);
    if (runs_done < 50 || runs_aborted < 20 || applies_copied < 10 || applies_refused < 5) begin
      error("random runs did not reach every outcome");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
