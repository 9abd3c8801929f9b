// Demonstrator partition against the kyupy oracle in LOC, LOS and ES
module tb_demo;
  import pl_demo_pkg::*;

  parameter bit HOLD_LATCH_EN = 1'b1;
  parameter int unsigned SE_PIPE_STAGES = 2;
  parameter int unsigned HU_PIPE_STAGES = 2;

  localparam int unsigned MAX_CYCLES = 16384;
  localparam int unsigned LEAD_CYCLES = 6;
  localparam logic [DEMO_NUM_DOMAINS-1:0] ALL_DOMAINS = '1;
  localparam string ROOT_GUESSES[2] = '{".", "../../.."};

  typedef enum int {
    MODE_LOC,
    MODE_LOS,
    MODE_ES
  } mode_e;

  typedef struct {
    string                       name;
    mode_e                       mode;
    int unsigned                 divider;
    int unsigned                 length;
    logic [DEMO_NUM_DOMAINS-1:0] enable;
    int unsigned                 spacing[DEMO_NUM_DOMAINS];
    bit                          stagger;
    int unsigned                 patterns;
  } run_t;

  // Partition
  logic                          clk;
  logic                          rst_n;
  logic   [DEMO_NUM_DOMAINS-1:0] gate_en;
  logic   [DEMO_NUM_DOMAINS-1:0] scan_en;
  logic   [DEMO_NUM_DOMAINS-1:0] hold_update;
  logic   [ DEMO_NUM_CHAINS-1:0] chain_si;
  logic   [ DEMO_NUM_CHAINS-1:0] chain_so;
  logic                          async_in;
  logic   [DEMO_NUM_DOMAINS-1:0] se_cell;
  logic   [DEMO_NUM_DOMAINS-1:0] hu_cell;
  issue_t                        dram_cmd;

  pl_demo_partition #(
      .HOLD_LATCH_EN (HOLD_LATCH_EN),
      .SE_PIPE_STAGES(SE_PIPE_STAGES),
      .HU_PIPE_STAGES(HU_PIPE_STAGES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_clk_gate_en(gate_en),
      .i_scan_en    (scan_en),
      .i_hold_update(hold_update),
      .i_chain_si   (chain_si),
      .o_chain_so   (chain_so),
      .i_async_in   (async_in),
      .o_se_cell    (se_cell),
      .o_hu_cell    (hu_cell),
      .o_dram_cmd   (dram_cmd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cell-side schedule of one run
  logic        [DEMO_NUM_DOMAINS-1:0] pulse_at      [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] se_rise       [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] se_fall       [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] hu_rise       [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] hu_fall       [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] se_at         [      MAX_CYCLES];
  logic        [DEMO_NUM_DOMAINS-1:0] hu_at         [      MAX_CYCLES];
  logic        [ DEMO_NUM_CHAINS-1:0] si_at         [      MAX_CYCLES];
  int                                 line_at       [      MAX_CYCLES];
  int unsigned                        run_cycles;
  int unsigned                        offset        [DEMO_NUM_DOMAINS];
  int unsigned                        window;

  string                              expected      [               $];
  string                              netlist;
  string                              python;
  string                              oracle;
  string                              work_dir;
  int                                 total_checked;
  int                                 total_unknown;
  int                                 runs_done;

  function automatic int unsigned max2(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  function automatic int unsigned distance(int unsigned a, int unsigned b);
    return a > b ? a - b : b - a;
  endfunction

  // Capture slots, in order of descending spacing with ties to the lower domain
  task automatic place_domains(input run_t run);
    bit placed[DEMO_NUM_DOMAINS];
    window = 0;
    foreach (offset[d]) begin
      offset[d] = 0;
      placed[d] = 0;
    end
    for (int spacing = 4; spacing >= 1; spacing--) begin
      for (int d = 0; d < DEMO_NUM_DOMAINS; d++) begin
        if (!run.enable[d] || run.spacing[d] != spacing) continue;
        if (run.stagger) begin
          for (int unsigned x = 0; x < 64; x++) begin
            bit fits = 1'b1;
            for (int e = 0; e < DEMO_NUM_DOMAINS; e++) begin
              int unsigned gap;
              if (!placed[e]) continue;
              gap = max2(run.spacing[d], run.spacing[e]);
              if (distance(
                      x, offset[e]
                  ) < gap || distance(
                      x, offset[e] + run.spacing[e]
                  ) < gap || distance(
                      x + run.spacing[d], offset[e]
                  ) < gap || distance(
                      x + run.spacing[d], offset[e] + run.spacing[e]
                  ) < gap) begin
                fits = 1'b0;
              end
            end
            if (fits) begin
              offset[d] = x;
              break;
            end
          end
        end
        placed[d] = 1'b1;
        window = max2(window, offset[d] + run.spacing[d] + 1);
      end
    end
  endtask

  // Schedule building
  function automatic void pulse(int unsigned cycle, logic [DEMO_NUM_DOMAINS-1:0] domains);
    if (cycle >= MAX_CYCLES) $fatal(1, "schedule longer than %0d cycles", MAX_CYCLES);
    pulse_at[cycle] |= domains;
  endfunction

  function automatic int unsigned load(int unsigned start, int unsigned shifts,
                                       int unsigned divider);
    for (int unsigned k = 0; k < shifts; k++) pulse(start + k * divider, ALL_DOMAINS);
    return start + (shifts - 1) * divider;
  endfunction

  task automatic build_schedule(input run_t run);
    int unsigned start;
    int unsigned last;
    int unsigned begin_window;
    int unsigned update;

    for (int n = 0; n < MAX_CYCLES; n++) begin
      pulse_at[n] = '0;
      se_rise[n] = '0;
      se_fall[n] = '0;
      hu_rise[n] = '0;
      hu_fall[n] = '0;
      si_at[n] = DEMO_NUM_CHAINS'({$urandom, $urandom});
    end
    place_domains(run);

    // Latches close before the first ES load
    start = 4;
    if (run.mode == MODE_ES) hu_fall[2] = ALL_DOMAINS;

    for (int unsigned p = 0; p < run.patterns; p++) begin
      unique case (run.mode)
        MODE_LOC: begin
          last = load(start, run.length, run.divider);
          se_fall[last+1] |= run.enable;
          begin_window = last + run.divider;
          for (int d = 0; d < DEMO_NUM_DOMAINS; d++) begin
            if (!run.enable[d]) continue;
            pulse(begin_window + offset[d], DEMO_NUM_DOMAINS'(1 << d));
            pulse(begin_window + offset[d] + run.spacing[d], DEMO_NUM_DOMAINS'(1 << d));
          end
          se_rise[begin_window+window] |= run.enable;
          start = begin_window + window;
        end
        MODE_LOS: begin
          if (run.length > 1) void'(load(start, run.length - 1, run.divider));
          begin_window = start + (run.length - 1) * run.divider;
          pulse(begin_window, ~run.enable);
          for (int d = 0; d < DEMO_NUM_DOMAINS; d++) begin
            if (!run.enable[d]) continue;
            pulse(begin_window + offset[d], DEMO_NUM_DOMAINS'(1 << d));
            se_fall[begin_window+offset[d]+1] |= DEMO_NUM_DOMAINS'(1 << d);
            pulse(begin_window + offset[d] + run.spacing[d], DEMO_NUM_DOMAINS'(1 << d));
          end
          se_rise[begin_window+window] |= run.enable;
          start = begin_window + max2(run.divider, window);
        end
        MODE_ES: begin
          last   = load(start, run.length, run.divider);
          update = last + 1;
          hu_rise[update] |= ALL_DOMAINS;
          hu_fall[update+1] |= ALL_DOMAINS;
          last = load(last + max2(run.divider, 2), run.length, run.divider);
          se_fall[last+1] |= run.enable;
          begin_window = last + run.divider;
          for (int d = 0; d < DEMO_NUM_DOMAINS; d++) begin
            if (!run.enable[d]) continue;
            hu_rise[begin_window+offset[d]+1] |= DEMO_NUM_DOMAINS'(1 << d);
            pulse(begin_window + offset[d] + run.spacing[d], DEMO_NUM_DOMAINS'(1 << d));
          end
          se_rise[begin_window+window] |= run.enable;
          hu_fall[begin_window+window] |= run.enable;
          start = begin_window + window;
        end
        default: $fatal(1, "unknown mode");
      endcase
    end

    // Final unload
    last = load(start, run.length, run.divider);
    if (run.mode == MODE_ES) hu_rise[last+1] |= ALL_DOMAINS;
    run_cycles = last + run.divider + 4;

    // Levels from the edges
    for (int unsigned n = 0; n < run_cycles; n++) begin
      logic [DEMO_NUM_DOMAINS-1:0] se_before;
      logic [DEMO_NUM_DOMAINS-1:0] hu_before;
      se_before = n == 0 ? ALL_DOMAINS : se_at[n-1];
      hu_before = n == 0 ? ALL_DOMAINS : hu_at[n-1];
      se_at[n]  = (se_before | se_rise[n]) & ~se_fall[n];
      hu_at[n]  = (hu_before | hu_rise[n]) & ~hu_fall[n];
    end
  endtask

  // Oracle request and response
  task automatic run_oracle(input run_t run);
    string request;
    string response;
    string command;
    string text;
    int    file;
    int    status;
    int    lines;

    request = $sformatf("%s/tb_demo_%s.req", work_dir, run.name);
    response = $sformatf("%s/tb_demo_%s.resp", work_dir, run.name);
    file = $fopen(request, "w");
    if (file == 0) $fatal(1, "cannot write %s", request);
    $fdisplay(file, "init x");
    lines = 0;
    for (int unsigned n = 0; n < run_cycles; n++) begin
      logic  [DEMO_NUM_DOMAINS-1:0] capture;
      logic  [DEMO_NUM_DOMAINS-1:0] shift;
      string                        scan_in;
      capture = pulse_at[n] & ~se_at[n];
      shift = pulse_at[n] & se_at[n];
      line_at[n] = shift != 0 ? lines : -1;
      if (shift != 0) lines++;
      if (pulse_at[n] == 0 && n != 0 && hu_at[n] == hu_at[n-1]) continue;
      scan_in = "";
      for (int c = 0; c < DEMO_NUM_CHAINS; c++) scan_in = {scan_in, si_at[n][c] ? "1" : "0"};
      $fdisplay(file, "c %h %h %h %s", hu_at[n], capture, shift, scan_in);
    end
    $fdisplay(file, "end");
    $fclose(file);

    command = $sformatf(
        "%s %s --netlist %s --in %s --out %s%s",
        python,
        oracle,
        netlist,
        request,
        response,
        HOLD_LATCH_EN ? "" : " --no-hold-latch"
    );
    status = $system(command);
    if (status != 0) $fatal(1, "oracle failed (status %0d): %s", status, command);

    expected.delete();
    file = $fopen(response, "r");
    if (file == 0) $fatal(1, "cannot read %s", response);
    while ($fgets(
        text, file
    ) != 0) begin
      if (text.len() > 0 && text[text.len()-1] == "\n") text = text.substr(0, text.len() - 2);
      expected.push_back(text);
    end
    $fclose(file);
    if (expected.size() != lines + 1 || expected[lines] != "done") begin
      $fatal(1, "%s: response has %0d lines, expected %0d and done", run.name, expected.size(),
             lines);
    end
    for (int i = 0; i < lines; i++) begin
      if (expected[i].len() != DEMO_NUM_CHAINS) $fatal(1, "%s: bad response line %0d", run.name, i);
    end
  endtask

  // Drive the run and compare every unload slice
  task automatic drive_run(input run_t run);
    int mismatches;
    int checked;
    int unknown;
    int events;
    bit shifted_all;

    mismatches = 0;
    checked = 0;
    unknown = 0;
    events = 0;
    shifted_all = 1'b1;
    for (int m = -int'(LEAD_CYCLES); m < int'(run_cycles); m++) begin
      int se_index;
      int hu_index;
      se_index = m + int'(SE_PIPE_STAGES);
      hu_index = m + int'(HU_PIPE_STAGES);

      @(posedge clk);
      gate_en <= m >= 0 ? pulse_at[m] : '0;
      chain_si <= m >= 0 ? si_at[m] : '0;
      scan_en <= se_index < 0 ? ALL_DOMAINS :
          se_index < int'(run_cycles) ? se_at[se_index] : se_at[run_cycles-1];
      hold_update <= hu_index < 0 ? ALL_DOMAINS :
          hu_index < int'(run_cycles) ? hu_at[hu_index] : hu_at[run_cycles-1];
      async_in <= 1'($urandom);

      @(negedge clk);
      if (m < 0) continue;
      if (se_cell !== se_at[m] || hu_cell !== hu_at[m]) begin
        $fatal(1, "%s cycle %0d: se_cell %b hu_cell %b, expected %b %b", run.name, m, se_cell,
               hu_cell, se_at[m], hu_at[m]);
      end

      // After two capture events every chain outside the X chains holds known data
      if ((pulse_at[m] & ~se_at[m]) != 0) begin
        if (shifted_all) events++;
        shifted_all = 1'b0;
      end
      if ((pulse_at[m] & se_at[m]) == ALL_DOMAINS) shifted_all = 1'b1;

      if (line_at[m] >= 0) begin
        string line;
        line = expected[line_at[m]];
        for (int c = 0; c < DEMO_NUM_CHAINS; c++) begin
          if (line[c] == "x") begin
            unknown++;
            if (events >= 2 && !DEMO_X_CHAIN_MASK[c]) begin
              $fatal(1, "%s cycle %0d: oracle left chain %0d unknown after a full load", run.name,
                     m, c);
            end
            continue;
          end
          checked++;
          if (chain_so[c] !== (line[c] == "1")) begin
            mismatches++;
            if (mismatches <= 10) begin
              $display("%s cycle %0d slice %0d chain %0d: scan-out %b, oracle %s", run.name, m,
                       line_at[m], c, chain_so[c], line.substr(c, c));
            end
          end
        end
      end
    end

    // Back to test-mode idle
    gate_en <= '0;
    scan_en <= ALL_DOMAINS;
    hold_update <= ALL_DOMAINS;
    repeat (LEAD_CYCLES) @(posedge clk);

    $display("%s: %0d cycles, %0d bits compared, %0d unknown, %0d mismatches", run.name,
             run_cycles, checked, unknown, mismatches);
    if (mismatches != 0) $fatal(1, "%s: %0d scan-out mismatches", run.name, mismatches);
    if (events < 2 || checked == 0) $fatal(1, "%s: run too short to check", run.name);
    total_checked += checked;
    total_unknown += unknown;
  endtask

  // Tool paths, from the plusargs or from the repository root above the run folder
  task automatic find_paths();
    string root;
    if (!$value$plusargs("ROOT=%s", root)) begin
      int file;
      root = "";
      foreach (ROOT_GUESSES[i]) begin
        file = $fopen({ROOT_GUESSES[i], "/dv/demo/demo_oracle.py"}, "r");
        if (file != 0) begin
          $fclose(file);
          root = ROOT_GUESSES[i];
          break;
        end
      end
      if (root == "") $fatal(1, "repository root not found, give +ROOT=");
    end
    oracle = {root, "/dv/demo/demo_oracle.py"};
    if (!$value$plusargs("PYTHON=%s", python)) python = {root, "/.venv/bin/python"};
    if (!$value$plusargs("NETLIST=%s", netlist)) begin
      netlist = {root, "/build/demo/pl_demo_logic_netlist.v"};
    end
    if (!$value$plusargs("WORK=%s", work_dir)) work_dir = ".";
  endtask

  // Runs
  run_t runs[$];

  initial begin
    find_paths();

    runs.push_back('{"loc_d2", MODE_LOC, 2, 250, 4'hf, '{1, 2, 3, 4}, 1'b0, 3});
    runs.push_back('{"loc_d1_stagger", MODE_LOC, 1, 256, 4'hf, '{2, 1, 1, 1}, 1'b1, 3});
    runs.push_back('{"los_d1", MODE_LOS, 1, 250, 4'hf, '{1, 1, 1, 1}, 1'b0, 3});
    runs.push_back('{"los_d3_stagger", MODE_LOS, 3, 256, 4'hb, '{3, 1, 4, 2}, 1'b1, 3});
    runs.push_back('{"es_d2_stagger", MODE_ES, 2, 250, 4'hf, '{3, 3, 3, 4}, 1'b1, 3});
    runs.push_back('{"es_d1", MODE_ES, 1, 256, 4'h6, '{1, 2, 1, 1}, 1'b0, 3});

    // Functional reset, then test-mode idle
    rst_n = 1'b0;
    gate_en = ALL_DOMAINS;
    scan_en = '0;
    hold_update = ALL_DOMAINS;
    chain_si = '0;
    async_in = 1'b0;
    repeat (4) @(posedge clk);
    rst_n   <= 1'b1;
    gate_en <= '0;
    scan_en <= ALL_DOMAINS;
    repeat (LEAD_CYCLES) @(posedge clk);

    total_checked = 0;
    total_unknown = 0;
    runs_done = 0;
    foreach (runs[i]) begin
      if (runs[i].mode == MODE_ES && !HOLD_LATCH_EN) continue;
      build_schedule(runs[i]);
      run_oracle(runs[i]);
      drive_run(runs[i]);
      runs_done++;
    end

    $display("%0d runs, %0d bits compared, %0d unknown", runs_done, total_checked, total_unknown);
    $display("TEST PASSED");
    $finish;
  end

endmodule
