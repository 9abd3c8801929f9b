// Unit test of the register block in all eight builds
module tb_regs;

  import pl_lbist_pkg::*;
  import tb_regs_model_pkg::*;

  localparam int unsigned NUM_BUILDS = 8;
  localparam int unsigned RANDOM_CYCLES = 120000;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  // Hooks that fire in the cycle in which a transfer completes
  localparam int unsigned HOOK_SIG_VALID = 0;
  localparam int unsigned HOOK_ERR_VALID = 1;
  localparam int unsigned HOOK_DONE = 2;
  localparam int unsigned HOOK_ABORTED = 3;
  localparam int unsigned HOOK_CHECKING = 4;
  localparam int unsigned HOOK_W = 5;

  typedef struct {
    int              id;
    bit              write;
    bit [11:0]       addr;
    bit [31:0]       data;
    int unsigned     gap;
    longint unsigned not_before;
    bit [HOOK_W-1:0] hooks;
  } xfer_t;

  typedef struct {
    bit              done;
    longint unsigned access_cycle;
    bit [31:0]       rdata[NUM_BUILDS];
    bit              err[NUM_BUILDS];
  } result_t;

  // Sequencer stand-in levels, copied onto the ports every cycle
  typedef struct {
    bit        busy;
    bit        checking;
    bit        apply_pending;
    bit        done;
    bit        pass;
    bit        fail;
    bit        aborted;
    bit        err_valid;
    bit [7:0]  err_code;
    bit [63:0] run_cycles;
    bit [23:0] pattern_index;
    bit [5:0]  fail_count;
    bit [4:0]  first_fail;
    bit        first_fail_valid;
    bit        tm_active;
    bit        tm_ready;
    bit [63:0] misr;
    bit        sig_valid;
    bit [4:0]  sig_index;
    bit [63:0] sig_value;
    sched_t    staged_sched;
    bit        copy_run;
    bit        copy_pat;
    bit        ckpt_rd_en;
    bit [4:0]  ckpt_rd_addr;
  } standin_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // Reset, through the block's own synchronizer
  logic rst_top_n;
  logic rst_n;
  logic seq_in_reset_r;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(rst_top_n),
      .o_rst_n(rst_n)
  );

  always @(posedge clk) seq_in_reset_r <= !rst_n;

  // Shared inputs
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic tck;
  logic trst_n;
  logic tdr_select;
  logic tdr_capture;
  logic tdr_shift;
  logic tdr_update;
  logic tdi;
  standin_t port_in;

  // Outputs of each build
  logic pready[NUM_BUILDS];
  logic [31:0] prdata[NUM_BUILDS];
  logic pslverr[NUM_BUILDS];
  logic tdo[NUM_BUILDS];
  run_cfg_t staged_run[NUM_BUILDS];
  pat_cfg_t staged_pat[NUM_BUILDS];
  run_cfg_t active_run[NUM_BUILDS];
  pat_cfg_t active_pat[NUM_BUILDS];
  sched_t active_sched[NUM_BUILDS];
  logic start_req[NUM_BUILDS];
  logic abort_req[NUM_BUILDS];
  logic apply_req[NUM_BUILDS];
  logic test_mode[NUM_BUILDS];
  logic [63:0] ckpt_rd_data[NUM_BUILDS];
  logic irq[NUM_BUILDS];

  // Build b has HOLD_LATCH_EN = b[0], DECOMP_EN = b[1], MASK_EN = b[2]
  for (genvar b = 0; b < NUM_BUILDS; b++) begin : g_build
    localparam bit HLE = (b % 2) == 1;
    localparam bit DEC = ((b / 2) % 2) == 1;
    localparam bit MSK = ((b / 4) % 2) == 1;
    localparam int unsigned SEP = 1 + (b % 4);
    localparam int unsigned HUP = 4 - (b % 4);

    pl_lbist_regs #(
        .HOLD_LATCH_EN (HLE),
        .DECOMP_EN     (DEC),
        .MASK_EN       (MSK),
        .SE_PIPE_STAGES(SEP),
        .HU_PIPE_STAGES(HUP)
    ) u_dut (
        .i_clk             (clk),
        .i_rst_n           (rst_n),
        .i_psel            (psel),
        .i_penable         (penable),
        .i_pwrite          (pwrite),
        .i_paddr           (paddr),
        .i_pwdata          (pwdata),
        .i_pstrb           (pstrb),
        .i_pprot           (pprot),
        .o_pready          (pready[b]),
        .o_prdata          (prdata[b]),
        .o_pslverr         (pslverr[b]),
        .i_tck             (tck),
        .i_trst_n          (trst_n),
        .i_tdr_select      (tdr_select),
        .i_tdr_capture     (tdr_capture),
        .i_tdr_shift       (tdr_shift),
        .i_tdr_update      (tdr_update),
        .i_tdi             (tdi),
        .o_tdo             (tdo[b]),
        .o_staged_run      (staged_run[b]),
        .o_staged_pat      (staged_pat[b]),
        .i_staged_sched    (port_in.staged_sched),
        .i_copy_run        (port_in.copy_run),
        .i_copy_pat        (port_in.copy_pat),
        .o_active_run      (active_run[b]),
        .o_active_pat      (active_pat[b]),
        .o_active_sched    (active_sched[b]),
        .o_start_req       (start_req[b]),
        .o_abort_req       (abort_req[b]),
        .o_apply_req       (apply_req[b]),
        .o_test_mode       (test_mode[b]),
        .i_busy            (port_in.busy),
        .i_checking        (port_in.checking),
        .i_apply_pending   (port_in.apply_pending),
        .i_done            (port_in.done),
        .i_pass            (port_in.pass),
        .i_fail            (port_in.fail),
        .i_aborted         (port_in.aborted),
        .i_err_valid       (port_in.err_valid),
        .i_err_code        (err_code_e'(port_in.err_code)),
        .i_run_cycles      (port_in.run_cycles),
        .i_pattern_index   (port_in.pattern_index),
        .i_fail_count      (port_in.fail_count),
        .i_first_fail      (port_in.first_fail),
        .i_first_fail_valid(port_in.first_fail_valid),
        .i_tm_active       (port_in.tm_active),
        .i_tm_ready        (port_in.tm_ready),
        .i_misr            (port_in.misr),
        .i_sig_valid       (port_in.sig_valid),
        .i_sig_index       (port_in.sig_index),
        .i_sig_value       (port_in.sig_value),
        .i_ckpt_rd_en      (port_in.ckpt_rd_en),
        .i_ckpt_rd_addr    (port_in.ckpt_rd_addr),
        .o_ckpt_rd_data    (ckpt_rd_data[b]),
        .o_irq             (irq[b])
    );
  end

  // Test state
  regs_model models[NUM_BUILDS];
  xfer_t apb_queue[$];
  result_t results[int];
  standin_t standin;
  longint unsigned cycle = 0;
  int errors = 0;
  int next_id = 0;
  int reset_request = 0;
  bit random_standin = 1'b0;
  bit random_apb = 1'b0;
  bit random_reset = 1'b0;
  bit models_ready = 1'b0;
  bit [63:0] rng_state = 64'h9e37_79b9_7f4a_7c15;

  // APB master state
  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;
  apb_state_e apb_state = APB_IDLE;
  xfer_t current;
  int unsigned gap_left = 0;
  bit access_completes;

  // Coverage of the random phase
  int cov_access;
  int cov_slverr;
  int cov_locked;
  int cov_ckpt_refused;
  int cov_hi_after_change;
  int cov_first_access_after_reset;
  int cov_reset_in_transfer;
  int cov_irq_high;
  int cov_ckpt_read;
  longint unsigned last_release_edge;
  bit [31:0] lo_read_misr_high;
  bit lo_read_seen;

  // TAP side, with TCK at one eighth of i_clk (40 MHz against 320 MHz)
  localparam int unsigned TCK_HALF = 40;
  localparam int unsigned TDR_W = 47;
  localparam int unsigned TDR_WINDOW = 6;
  localparam bit [1:0] OP_NOP = 2'd0;
  localparam bit [1:0] OP_READ = 2'd1;
  localparam bit [1:0] OP_WRITE = 2'd2;
  localparam bit [1:0] OP_NOP3 = 2'd3;

  typedef struct {
    bit        done;
    bit        error;
    bit        busy;
    bit        overrun;
    bit        clk_reset;
    bit        tag;
    bit [8:0]  zero;
    bit [31:0] rdata;
  } response_t;

  bit tap_owned = 1'b0;
  bit tdr_tag = 1'b0;
  bit take_armed = 1'b0;
  bit take_write;
  bit [11:0] take_addr;
  bit [31:0] take_data;
  longint unsigned take_cycle;
  int cov_tdr_access = 0;
  int cov_tdr_meet = 0;

  // Stimulus placed from the cycle of the next TDR request. An APB access phase in r + 2 moves
  // the serve cycle to r + 3 on either synchronizer outcome, and r is the cycle after the take.
  localparam int unsigned TDR_SERVE_PINNED = 4;
  bit take_pinned = 1'b0;
  int take_sig_offset = -1;
  xfer_t take_apb[$];
  longint unsigned sig_pulse_cycle = '1;

  // Pulse log of build 0: cycles of each request pulse
  longint unsigned start_cycles[$];
  longint unsigned abort_cycles[$];
  longint unsigned apply_cycles[$];

  // Request pulses of every build by cycle, as {apply, abort, start}
  bit [2:0] request_log[NUM_BUILDS][longint unsigned];

  // Random phase: W1C of INTERVAL in the cycle in which it first reads 1
  int cov_interval_meet = 0;
  bit sig_valid_seen = 1'b0;

  function automatic bit [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic bit chance(int unsigned one_in);
    return rand_below(one_in) == 0;
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // Stand-in for the sequencer and clock controller
  localparam bit [7:0] ERROR_CODES[20] = '{
      8'h01,
      8'h02,
      8'h03,
      8'h04,
      8'h10,
      8'h11,
      8'h12,
      8'h13,
      8'h14,
      8'h20,
      8'h21,
      8'h22,
      8'h23,
      8'h24,
      8'h25,
      8'h26,
      8'h27,
      8'h28,
      8'h29,
      8'h2a
  };

  function automatic void randomize_standin();
    if (chance(16)) standin.busy = !standin.busy;
    if (chance(16)) standin.checking = !standin.checking;
    if (chance(16)) standin.apply_pending = !standin.apply_pending;
    if (chance(24)) standin.done = !standin.done;
    if (chance(16)) standin.pass = !standin.pass;
    if (chance(16)) standin.fail = !standin.fail;
    if (chance(24)) standin.aborted = !standin.aborted;
    if (chance(16)) standin.tm_active = !standin.tm_active;
    if (chance(16)) standin.tm_ready = !standin.tm_ready;
    if (chance(16)) standin.first_fail_valid = !standin.first_fail_valid;
    standin.err_valid = chance(24);
    standin.err_code  = ERROR_CODES[rand_below(20)];
    if (chance(8)) standin.run_cycles += rand64() & 64'hffff_ffff;
    else standin.run_cycles += 1;
    if (chance(2)) standin.misr = rand64();
    standin.sig_valid = chance(16);
    standin.sig_index = 5'(rand64());
    standin.sig_value = rand64();
    if (chance(8)) standin.pattern_index = 24'(rand64());
    if (chance(8)) standin.fail_count = 6'(rand64());
    if (chance(8)) standin.first_fail = 5'(rand64());
    standin.staged_sched = sched_t'(rand64());
    standin.copy_run = standin.checking && chance(8);
    standin.copy_pat = (standin.checking || standin.apply_pending) && chance(8);
    standin.ckpt_rd_en = chance(3);
    standin.ckpt_rd_addr = 5'(rand64());
  endfunction

  // One random transfer, or a low and high word pair
  function automatic void random_transfer();
    xfer_t x;
    int unsigned pick;
    x.id = -1;
    x.write = chance(2);
    x.data = 32'(rand64());
    x.gap = chance(2) ? 0 : rand_below(4);
    x.not_before = 0;
    x.hooks = '0;
    pick = rand_below(100);
    if (pick < 45) begin
      x.addr = 12'(rand_below(32) * 4);
    end else if (pick < 65) begin
      x.addr = 12'h100 + 12'(rand_below(64) * 4);
    end else if (pick < 80) begin
      x.write = 1'b0;
      x.addr  = chance(3) ? A_SIG_LO : (chance(2) ? A_MISR_LO : A_CYCLES_LO);
      apb_queue.push_back(x);
      x.addr = x.addr + 12'h4;
      x.gap  = rand_below(3);
    end else if (pick < 88) begin
      x.addr = 12'(rand64());
    end else if (pick < 92) begin
      x.addr = 12'(rand_below(1024) * 4) | 12'(1 + rand_below(3));
    end else begin
      x.addr  = chance(2) ? A_CTRL : A_IRQ_STATUS;
      x.write = 1'b1;
      x.data  = 32'(rand_below(16));
    end
    apb_queue.push_back(x);
  endfunction

  // Drive the ports for the cycle that has just begun
  task automatic drive_cycle();
    standin_t next;

    // Reset requests
    if (random_reset && reset_request == 0 && chance(2500)) begin
      reset_request = 1 + rand_below(6);
      if (apb_state != APB_IDLE) cov_reset_in_transfer++;
    end
    if (reset_request > 0) begin
      rst_top_n <= 1'b0;
      reset_request--;
    end else begin
      rst_top_n <= 1'b1;
    end

    // APB master
    if (apb_state == APB_ACCESS && access_completes) begin
      apb_state = APB_IDLE;
      gap_left  = current.gap;
    end
    case (apb_state)
      APB_IDLE: begin
        if (random_apb && apb_queue.size() == 0) random_transfer();
        if (gap_left > 0) begin
          gap_left--;
        end else if (apb_queue.size() > 0 && apb_queue[0].not_before <= cycle) begin
          current   = apb_queue.pop_front();
          apb_state = APB_SETUP;
        end
      end
      APB_SETUP: apb_state = APB_ACCESS;
      default:   ;
    endcase
    psel <= apb_state != APB_IDLE;
    penable <= apb_state == APB_ACCESS;
    pwrite <= apb_state != APB_IDLE ? current.write : 1'(rand64());
    paddr <= apb_state != APB_IDLE ? current.addr : 12'(rand64());
    pwdata <= apb_state != APB_IDLE ? current.data : 32'(rand64());
    pstrb <= 4'(rand64());
    pprot <= 3'(rand64());

    // Outside the TDR tests the TCK side sits in reset, so its inputs carry noise and TDO must
    // stay low
    if (!tap_owned) begin
      tck <= 1'(rand64());
      trst_n <= 1'b0;
      tdr_select <= 1'(rand64());
      tdr_capture <= 1'(rand64());
      tdr_shift <= 1'(rand64());
      tdr_update <= 1'(rand64());
      tdi <= 1'(rand64());
    end

    // Sequencer stand-in, held at its reset values while the sequencer is in reset
    if (random_standin) randomize_standin();
    next = standin;
    if (apb_state == APB_ACCESS && pready[0]) begin
      if (current.hooks[HOOK_SIG_VALID]) next.sig_valid = 1'b1;
      if (current.hooks[HOOK_ERR_VALID]) next.err_valid = 1'b1;
      if (current.hooks[HOOK_CHECKING]) next.checking = 1'b1;
      if (current.hooks[HOOK_DONE]) begin
        next.done = 1'b1;
        standin.done = 1'b1;
      end
      if (current.hooks[HOOK_ABORTED]) begin
        next.aborted = 1'b1;
        standin.aborted = 1'b1;
      end
    end
    if (cycle == sig_pulse_cycle) next.sig_valid = 1'b1;
    if (seq_in_reset_r) next = '{default: '0};
    port_in <= next;
  endtask

  // Everything the block saw in this cycle
  function automatic cycle_in_t sample_inputs();
    cycle_in_t x;
    x.rst_top_n = rst_top_n;
    x.psel = psel;
    x.penable = penable;
    x.pwrite = pwrite;
    x.paddr = paddr;
    x.pwdata = pwdata;
    x.busy = port_in.busy;
    x.checking = port_in.checking;
    x.apply_pending = port_in.apply_pending;
    x.done = port_in.done;
    x.pass = port_in.pass;
    x.fail = port_in.fail;
    x.aborted = port_in.aborted;
    x.err_valid = port_in.err_valid;
    x.err_code = port_in.err_code;
    x.run_cycles = port_in.run_cycles;
    x.pattern_index = port_in.pattern_index;
    x.fail_count = port_in.fail_count;
    x.first_fail = port_in.first_fail;
    x.first_fail_valid = port_in.first_fail_valid;
    x.tm_active = port_in.tm_active;
    x.tm_ready = port_in.tm_ready;
    x.misr = port_in.misr;
    x.sig_valid = port_in.sig_valid;
    x.sig_index = port_in.sig_index;
    x.sig_value = port_in.sig_value;
    x.staged_sched = port_in.staged_sched;
    x.copy_run = port_in.copy_run;
    x.copy_pat = port_in.copy_pat;
    x.ckpt_rd_en = port_in.ckpt_rd_en;
    x.ckpt_rd_addr = port_in.ckpt_rd_addr;
    return x;
  endfunction

  // Compare every build with its model, then advance the models
  task automatic check_cycle();
    cycle_in_t x;
    expect_t   e;
    x = sample_inputs();
    for (int b = 0; b < NUM_BUILDS; b++) begin
      e = models[b].predict(x);
      if (pready[b] !== e.pready)
        fail($sformatf("build %0d pready %b, expected %b", b, pready[b], e.pready));
      if (e.access) begin
        if (pslverr[b] !== e.pslverr)
          fail($sformatf(
               "build %0d %s 0x%03h pslverr %b, expected %b",
               b,
               x.pwrite ? "write" : "read",
               x.paddr,
               pslverr[b],
               e.pslverr
               ));
        if (e.rdata_known && prdata[b] !== e.rdata)
          fail($sformatf(
               "build %0d read 0x%03h data 0x%08h, expected 0x%08h", b, x.paddr, prdata[b], e.rdata
               ));
      end
      if (e.in_reset && (prdata[b] !== '0 || pslverr[b] !== 1'b0))
        fail($sformatf("build %0d APB response not zero in reset", b));
      if (e.outputs_known && (start_req[b] !== e.start_req || abort_req[b] !== e.abort_req ||
          apply_req[b] !== e.apply_req))
        fail($sformatf(
             "build %0d requests start %b abort %b apply %b, expected %b %b %b",
             b,
             start_req[b],
             abort_req[b],
             apply_req[b],
             e.start_req,
             e.abort_req,
             e.apply_req
             ));
      if (e.outputs_known) begin
        if (test_mode[b] !== e.test_mode)
          fail($sformatf("build %0d test mode %b", b, test_mode[b]));
        if (irq[b] !== e.irq) fail($sformatf("build %0d irq %b, expected %b", b, irq[b], e.irq));
        if (staged_run[b] !== e.staged_run) fail($sformatf("build %0d staged run fields", b));
        if (staged_pat[b] !== e.staged_pat) fail($sformatf("build %0d staged pattern fields", b));
      end
      if (!tap_owned && tdo[b] !== 1'b0) fail($sformatf("build %0d TDO not low", b));
      if (e.active_known) begin
        if (active_run[b] !== e.active_run) fail($sformatf("build %0d active run fields", b));
        if (active_pat[b] !== e.active_pat) fail($sformatf("build %0d active pattern fields", b));
        if (active_sched[b] !== e.active_sched) fail($sformatf("build %0d active schedule", b));
      end
      if (e.ckpt_a_known && ckpt_rd_data[b] !== e.ckpt_a)
        fail($sformatf(
             "build %0d checkpoint port A 0x%016h, expected 0x%016h", b, ckpt_rd_data[b], e.ckpt_a
             ));
      if (b == 0 && e.access) begin
        cov_access++;
        if (e.pslverr) cov_slverr++;
      end
      if (b == 0 && irq[b] && !e.in_reset) cov_irq_high++;
    end

    // Results of the completing transfer
    access_completes = apb_state == APB_ACCESS && pready[0];
    if (access_completes) begin
      if (current.id >= 0) begin
        results[current.id].done = 1'b1;
        results[current.id].access_cycle = cycle;
        for (int b = 0; b < NUM_BUILDS; b++) begin
          results[current.id].rdata[b] = prdata[b];
          results[current.id].err[b]   = pslverr[b];
        end
      end
      if (cycle == last_release_edge + 2) cov_first_access_after_reset++;
      if (x.pwrite && pslverr[0] && kind_of(x.paddr) == KIND_STAGED) cov_locked++;
      if (x.pwrite && pslverr[0] && kind_of(x.paddr) == KIND_CHECKPOINT) cov_ckpt_refused++;
      if (!x.pwrite && kind_of(x.paddr) == KIND_CHECKPOINT) cov_ckpt_read++;
      if (!x.pwrite && x.paddr == A_MISR_LO) begin
        lo_read_misr_high = x.misr[63:32];
        lo_read_seen = 1'b1;
      end
      if (!x.pwrite && x.paddr == A_MISR_HI && lo_read_seen && x.misr[63:32] != lo_read_misr_high)
        cov_hi_after_change++;
    end

    // Pulse log
    if (start_req[0]) start_cycles.push_back(cycle);
    if (abort_req[0]) abort_cycles.push_back(cycle);
    if (apply_req[0]) apply_cycles.push_back(cycle);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (start_req[b] !== 1'b0 || abort_req[b] !== 1'b0 || apply_req[b] !== 1'b0)
        request_log[b][cycle] = {apply_req[b], abort_req[b], start_req[b]};
    end

    if (access_completes && x.pwrite && x.paddr == A_IRQ_STATUS && x.pwdata[3] && sig_valid_seen)
      cov_interval_meet++;
    sig_valid_seen = x.sig_valid;

    for (int b = 0; b < NUM_BUILDS; b++) models[b].step(x);
    if (!x.rst_top_n) last_release_edge = cycle + 2;
  endtask

  // Cycle loop
  initial begin
    wait (models_ready);
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      drive_cycle();
      #3;
      check_cycle();
      if (cycle > 64'(TIMEOUT_CYCLES)) $fatal(1, "TEST FAILED: time-out");
    end
  end

  // Directed test helpers
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #2;
  endtask

  task automatic transfer(bit write, bit [11:0] addr, bit [31:0] data, bit [HOOK_W-1:0] hooks,
                          output result_t result, input longint unsigned not_before = 0);
    xfer_t x;
    x.id = next_id++;
    x.write = write;
    x.addr = addr;
    x.data = data;
    x.gap = 0;
    x.not_before = not_before;
    x.hooks = hooks;
    results[x.id].done = 1'b0;
    apb_queue.push_back(x);
    while (!results[x.id].done) @(posedge clk);
    #2;
    result = results[x.id];
  endtask

  task automatic write_all(bit [11:0] addr, bit [31:0] data, bit expect_err = 1'b0,
                           bit [HOOK_W-1:0] hooks = '0);
    result_t r;
    transfer(1'b1, addr, data, hooks, r);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (r.err[b] !== expect_err)
        fail($sformatf(
             "build %0d write 0x%03h: pslverr %b, expected %b", b, addr, r.err[b], expect_err));
    end
  endtask

  // Read and compare with one value for every build
  task automatic read_expect(bit [11:0] addr, bit [31:0] value, bit expect_err = 1'b0,
                             bit [HOOK_W-1:0] hooks = '0);
    result_t r;
    transfer(1'b0, addr, 32'd0, hooks, r);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (r.err[b] !== expect_err || r.rdata[b] !== value)
        fail($sformatf(
             "build %0d read 0x%03h: 0x%08h err %b, expected 0x%08h err %b",
             b,
             addr,
             r.rdata[b],
             r.err[b],
             value,
             expect_err
             ));
    end
  endtask

  function automatic bit [31:0] capability_of(int b);
    return {
      8'd32,
      4'd0,
      4'd4,
      4'(4 - (b % 4)),
      4'(1 + (b % 4)),
      4'd0,
      1'b1,
      1'((b / 4) % 2),
      1'((b / 2) % 2),
      1'(b % 2)
    };
  endfunction

  function automatic bit mask_built(int b);
    return ((b / 4) % 2) == 1;
  endfunction

  // Reset values of every register
  task automatic test_reset_values();
    result_t r;
    bit [11:0] unmapped[8] = '{
        12'h03c,
        12'h080,
        12'h0fc,
        12'h200,
        12'hffc,
        12'h001,
        12'h102,
        12'h07e
    };
    $display("test: reset values and capability");
    read_expect(A_ID, 32'h504c_4253);
    transfer(1'b0, A_CAPABILITY, 32'd0, '0, r);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (r.rdata[b] !== capability_of(b) || r.err[b])
        fail($sformatf(
             "build %0d CAPABILITY 0x%08h, expected 0x%08h", b, r.rdata[b], capability_of(b)));
    end
    read_expect(A_CTRL, 32'h0);
    read_expect(A_TEST_MODE, 32'h0);
    read_expect(A_STATUS, 32'h0);
    read_expect(A_ERROR, 32'h0);
    read_expect(A_IRQ_STATUS, 32'h0);
    read_expect(A_IRQ_ENABLE, 32'h0);
    read_expect(A_CFG_MODE, 32'h0000_0010);
    read_expect(A_CFG_DOMAIN, 32'h0000_000f);
    read_expect(A_CFG_CHAIN, 32'h0000_0100);
    read_expect(A_CFG_PATTERNS, 32'h0000_0001);
    read_expect(A_CFG_INTERVAL, 32'h0000_0200);
    read_expect(A_CFG_SEED_LO, 32'h0000_0001);
    read_expect(A_CFG_SEED_HI, 32'h0);
    for (int m = 0; m < 8; m++) read_expect(A_STATIC_MASK0 + 12'(4 * m), 32'h0);
    read_expect(A_SIG_LO, 32'h0);
    read_expect(A_SIG_HI, 32'h0);
    read_expect(A_MISR_LO, 32'h0);
    read_expect(A_MISR_HI, 32'h0);
    read_expect(A_CYCLES_LO, 32'h0);
    read_expect(A_CYCLES_HI, 32'h0);
    read_expect(A_PATTERN, 32'h0);
    read_expect(A_RESULT, 32'h0);
    foreach (unmapped[k]) read_expect(unmapped[k], 32'h0, 1'b1);
    foreach (unmapped[k]) write_all(unmapped[k], 32'hffff_ffff, 1'b1);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (staged_pat[b].static_mask !== '0 || staged_run[b].chain_len !== 9'd256)
        fail($sformatf("build %0d staged outputs after reset", b));
    end
  endtask

  // RO, RW, W1P and staged bit widths
  task automatic test_access_types();
    bit [11:0] read_only[12] = '{
        A_ID,
        A_CAPABILITY,
        A_STATUS,
        A_ERROR,
        A_SIG_LO,
        A_SIG_HI,
        A_MISR_LO,
        A_MISR_HI,
        A_CYCLES_LO,
        A_CYCLES_HI,
        A_PATTERN,
        A_RESULT
    };
    result_t r;
    $display("test: access types");
    foreach (read_only[k]) write_all(read_only[k], 32'hffff_ffff, 1'b1);
    read_expect(A_ID, 32'h504c_4253);
    read_expect(A_ERROR, 32'h0);
    read_expect(A_SIG_HI, 32'h0);

    write_all(A_TEST_MODE, 32'hffff_ffff);
    read_expect(A_TEST_MODE, 32'h1);
    write_all(A_IRQ_ENABLE, 32'hffff_ffff);
    read_expect(A_IRQ_ENABLE, 32'hf);
    write_all(A_IRQ_ENABLE, 32'h0);
    write_all(A_TEST_MODE, 32'h0);
    read_expect(A_TEST_MODE, 32'h0);

    write_all(A_CFG_MODE, 32'hffff_ffff);
    read_expect(A_CFG_MODE, 32'h0077_73f3);
    write_all(A_CFG_DOMAIN, 32'hffff_ffff);
    read_expect(A_CFG_DOMAIN, 32'h0000_ff0f);
    write_all(A_CFG_CHAIN, 32'hffff_ffff);
    read_expect(A_CFG_CHAIN, 32'h0000_01ff);
    write_all(A_CFG_PATTERNS, 32'hffff_ffff);
    read_expect(A_CFG_PATTERNS, 32'h00ff_ffff);
    write_all(A_CFG_INTERVAL, 32'hffff_ffff);
    read_expect(A_CFG_INTERVAL, 32'h0000_ffff);
    write_all(A_CFG_SEED_LO, 32'h1234_5678);
    write_all(A_CFG_SEED_HI, 32'h9abc_def0);
    read_expect(A_CFG_SEED_LO, 32'h1234_5678);
    read_expect(A_CFG_SEED_HI, 32'h9abc_def0);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (staged_run[b].seed !== 64'h9abc_def0_1234_5678 || staged_pat[b].mode !== MODE_RSV ||
          staged_pat[b].divider !== 4'hf || staged_pat[b].spacing_m1 !== 8'hff ||
          staged_pat[b].se_settle !== 3'd7 || !staged_run[b].compare_en)
        fail($sformatf("build %0d staged fields after writes of ones", b));
    end

    // Static mask without MASK_EN reads 0 and stays 0 at the port
    for (int m = 0; m < 8; m++) write_all(A_STATIC_MASK0 + 12'(4 * m), 32'ha5a5_0000 | 32'(m));
    for (int m = 0; m < 8; m++) begin
      transfer(1'b0, A_STATIC_MASK0 + 12'(4 * m), 32'd0, '0, r);
      for (int b = 0; b < NUM_BUILDS; b++) begin
        if (r.rdata[b] !== (mask_built(b) ? (32'ha5a5_0000 | 32'(m)) : 32'h0) || r.err[b])
          fail($sformatf("build %0d STATIC_MASK%0d read 0x%08h", b, m, r.rdata[b]));
      end
    end
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (!mask_built(b) && staged_pat[b].static_mask !== '0)
        fail($sformatf("build %0d static mask output without MASK_EN", b));
      if (mask_built(b) && staged_pat[b].static_mask[255:224] !== 32'ha5a5_0007)
        fail($sformatf("build %0d static mask output word 7", b));
    end
  endtask

  // Request pulses from CTRL
  task automatic ctrl_case(bit [31:0] data, bit start, bit abort, bit apply);
    result_t r;
    start_cycles.delete();
    abort_cycles.delete();
    apply_cycles.delete();
    transfer(1'b1, A_CTRL, data, '0, r);
    wait_cycles(3);
    if (r.err[0]) fail("CTRL write got pslverr");
    if (start_cycles.size() != int'(start) || (start && start_cycles[0] != r.access_cycle + 1))
      fail($sformatf("CTRL 0x%0h: START pulse wrong", data));
    if (abort_cycles.size() != int'(abort) || (abort && abort_cycles[0] != r.access_cycle + 1))
      fail($sformatf("CTRL 0x%0h: ABORT pulse wrong", data));
    if (apply_cycles.size() != int'(apply) || (apply && apply_cycles[0] != r.access_cycle + 1))
      fail($sformatf("CTRL 0x%0h: APPLY pulse wrong", data));
  endtask

  task automatic test_ctrl();
    result_t r;
    $display("test: CTRL pulses and TEST_MODE");
    ctrl_case(32'h1, 1'b1, 1'b0, 1'b0);
    ctrl_case(32'h2, 1'b0, 1'b1, 1'b0);
    ctrl_case(32'h4, 1'b0, 1'b0, 1'b1);
    ctrl_case(32'h3, 1'b0, 1'b1, 1'b0);
    ctrl_case(32'h6, 1'b0, 1'b1, 1'b0);
    ctrl_case(32'h7, 1'b0, 1'b1, 1'b0);
    ctrl_case(32'h5, 1'b1, 1'b0, 1'b1);
    ctrl_case(32'hffff_fff8, 1'b0, 1'b0, 1'b0);
    read_expect(A_CTRL, 32'h0);

    transfer(1'b1, A_TEST_MODE, 32'h1, '0, r);
    if (r.err[0]) fail("TEST_MODE write got pslverr");
    if (test_mode[0] !== 1'b1) fail("TEST_MODE output not high in the cycle after the write");
    write_all(A_TEST_MODE, 32'h0);
  endtask

  // Interrupt status, enable, W1C and events meeting a clear
  task automatic test_irq();
    $display("test: interrupts");
    write_all(A_IRQ_ENABLE, 32'h8);
    standin.sig_value = 64'h1111_2222_3333_4444;
    standin.sig_index = 5'd9;
    standin.sig_valid = 1'b1;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(3);
    read_expect(A_IRQ_STATUS, 32'h8);
    if (irq[0] !== 1'b1) fail("o_irq not high with INTERVAL enabled");
    read_expect(A_RESULT, 32'h0009_0000);

    // Clear, then clear again while a new event comes
    write_all(A_IRQ_STATUS, 32'h8);
    read_expect(A_IRQ_STATUS, 32'h0);
    if (irq[0] !== 1'b0) fail("o_irq still high after W1C");
    write_all(A_IRQ_STATUS, 32'hf, 1'b0, HOOK_W'(1) << HOOK_SIG_VALID);
    read_expect(A_IRQ_STATUS, 32'h8);
    write_all(A_IRQ_STATUS, 32'h8);

    // DONE shows in IRQ_STATUS in the cycle STATUS.DONE rises, and a W1C in that cycle loses
    standin.done = 1'b0;
    wait_cycles(2);
    read_expect(A_IRQ_STATUS, 32'h1, 1'b0, HOOK_W'(1) << HOOK_DONE);
    read_expect(A_STATUS, 32'h2);
    write_all(A_IRQ_STATUS, 32'h1);
    read_expect(A_IRQ_STATUS, 32'h0);
    standin.done = 1'b0;
    wait_cycles(2);
    write_all(A_IRQ_STATUS, 32'h1, 1'b0, HOOK_W'(1) << HOOK_DONE);
    read_expect(A_IRQ_STATUS, 32'h1);
    if (irq[0] !== 1'b0) fail("o_irq high for a disabled DONE");
    write_all(A_IRQ_ENABLE, 32'h1);
    wait_cycles(1);
    if (irq[0] !== 1'b1) fail("o_irq low after DONE enabled");
    write_all(A_IRQ_STATUS, 32'h1);
    standin.done = 1'b0;

    // ABORTED the same way
    wait_cycles(2);
    write_all(A_IRQ_ENABLE, 32'h4);
    read_expect(A_IRQ_STATUS, 32'h4, 1'b0, HOOK_W'(1) << HOOK_ABORTED);
    write_all(A_IRQ_STATUS, 32'h4);
    standin.aborted = 1'b0;
    wait_cycles(2);
    write_all(A_IRQ_STATUS, 32'h4, 1'b0, HOOK_W'(1) << HOOK_ABORTED);
    read_expect(A_IRQ_STATUS, 32'h4);
    if (irq[0] !== 1'b1) fail("o_irq low with ABORTED set and enabled");
    write_all(A_IRQ_STATUS, 32'h4);
    standin.aborted  = 1'b0;

    // ERROR and its code
    standin.err_code = 8'h21;
    write_all(A_IRQ_ENABLE, 32'h2, 1'b0, HOOK_W'(1) << HOOK_ERR_VALID);
    read_expect(A_ERROR, 32'h21);
    read_expect(A_IRQ_STATUS, 32'h2);
    write_all(A_IRQ_STATUS, 32'h2);
    read_expect(A_ERROR, 32'h0);
    read_expect(A_IRQ_STATUS, 32'h0);
    standin.err_code = 8'h27;
    write_all(A_IRQ_STATUS, 32'h0, 1'b0, HOOK_W'(1) << HOOK_ERR_VALID);
    standin.err_code = 8'h2a;
    write_all(A_IRQ_STATUS, 32'h2, 1'b0, HOOK_W'(1) << HOOK_ERR_VALID);
    read_expect(A_ERROR, 32'h2a);
    read_expect(A_IRQ_STATUS, 32'h2);
    write_all(A_IRQ_STATUS, 32'hf);
    read_expect(A_ERROR, 32'h0);
    write_all(A_IRQ_ENABLE, 32'h0);
    wait_cycles(2);
    if (irq[0] !== 1'b0) fail("o_irq high with nothing pending");
  endtask

  localparam string PLACE[3] = '{"before", "of", "after"};

  // One transfer for the queue, without waiting for it
  function automatic xfer_t make_xfer(bit write, bit [11:0] addr, bit [31:0] data,
                                      longint unsigned not_before = 0);
    xfer_t x;
    x.id = next_id++;
    x.write = write;
    x.addr = addr;
    x.data = data;
    x.gap = 0;
    x.not_before = not_before;
    x.hooks = '0;
    results[x.id].done = 1'b0;
    return x;
  endfunction

  task automatic wait_result(int id);
    while (!results[id].done) @(posedge clk);
    #2;
  endtask

  function automatic void expect_read(int id, bit [31:0] value, string what);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (results[id].err[b] !== 1'b0 || results[id].rdata[b] !== value)
        fail($sformatf(
             "build %0d %s: 0x%08h err %b, expected 0x%08h",
             b,
             what,
             results[id].rdata[b],
             results[id].err[b],
             value
             ));
    end
  endfunction

  function automatic void expect_irq(bit value, string what);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (irq[b] !== value)
        fail($sformatf("build %0d %s: o_irq %b, expected %b", b, what, irq[b], value));
    end
  endfunction

  // W1C of INTERVAL in the cycle before, the cycle of and the cycle after the cycle f in which
  // the bit first reads 1 (f is the cycle after o_sig_valid). Only the earlier two keep it.
  task automatic test_interval_clear();
    xfer_t clear;
    xfer_t check;
    longint unsigned setup;
    bit keeps;
    string what;
    $display("test: INTERVAL clear around its first cycle");
    write_all(A_IRQ_STATUS, 32'hf);
    write_all(A_IRQ_ENABLE, 32'h8);
    for (int offset = -1; offset <= 1; offset++) begin
      what  = $sformatf("APB W1C of INTERVAL in the cycle %s f", PLACE[offset+1]);
      keeps = offset <= 0;
      wait_apb_idle();
      read_expect(A_IRQ_STATUS, 32'h0);

      // Access phase in a = setup + 1 = f + offset
      setup = cycle + 4;
      standin.sig_value = 64'h0ff5_e700_0000_0000 | 64'(offset + 2);
      standin.sig_index = 5'(12 + offset);
      sig_pulse_cycle = setup - longint'(offset);
      clear = make_xfer(1'b1, A_IRQ_STATUS, 32'h8, setup);
      check = make_xfer(1'b0, A_IRQ_STATUS, 32'h0);
      apb_queue.push_back(clear);
      apb_queue.push_back(check);
      wait_result(check.id);
      if (results[clear.id].access_cycle != setup + 1)
        fail(
            $sformatf(
            "%s: access in cycle %0d, expected %0d", what, results[clear.id].access_cycle, setup + 1
            ));
      expect_read(check.id, keeps ? 32'h8 : 32'h0, {what, ", IRQ_STATUS in a + 2"});
      wait_cycles(2);
      expect_irq(keeps, what);
      read_expect(A_RESULT, 32'(12 + offset) << 16);
      write_all(A_IRQ_STATUS, 32'h8);
    end
    sig_pulse_cycle = '1;
    write_all(A_IRQ_ENABLE, 32'h0);
  endtask

  // Staged writes refused while CHECKING or APPLY_PENDING
  task automatic test_cfg_locked();
    bit [11:0] staged[15];
    $display("test: configuration lock");
    for (int k = 0; k < 7; k++) staged[k] = A_CFG_MODE + 12'(4 * k);
    for (int k = 0; k < 8; k++) staged[7+k] = A_STATIC_MASK0 + 12'(4 * k);
    write_all(A_CFG_CHAIN, 32'h40);
    write_all(A_CFG_MODE, 32'h0000_0021);

    standin.checking = 1'b1;
    wait_cycles(1);
    foreach (staged[k]) write_all(staged[k], 32'h0, 1'b1);
    read_expect(A_CFG_CHAIN, 32'h40);
    read_expect(A_CFG_MODE, 32'h0000_0021);
    read_expect(A_ERROR, 32'h04);
    read_expect(A_IRQ_STATUS, 32'h2);
    write_all(A_TEST_MODE, 32'h0);
    write_all(A_IRQ_STATUS, 32'h2);
    read_expect(A_ERROR, 32'h0);
    standin.checking = 1'b0;
    standin.apply_pending = 1'b1;
    wait_cycles(1);
    write_all(A_CFG_DOMAIN, 32'h1, 1'b1);
    read_expect(A_CFG_DOMAIN, 32'h0000_ff0f);
    read_expect(A_ERROR, 32'h04);
    write_all(A_IRQ_STATUS, 32'h2);

    // A check result in the same cycle wins over CFG_LOCKED
    standin.err_code = 8'h10;
    write_all(A_CFG_CHAIN, 32'h80, 1'b1, HOOK_W'(1) << HOOK_ERR_VALID);
    read_expect(A_ERROR, 32'h10);
    read_expect(A_CFG_CHAIN, 32'h40);
    write_all(A_IRQ_STATUS, 32'h2);
    standin.apply_pending = 1'b0;
    wait_cycles(1);

    // Lock raised only in the access cycle
    write_all(A_CFG_CHAIN, 32'h81, 1'b1, HOOK_W'(1) << HOOK_CHECKING);
    read_expect(A_CFG_CHAIN, 32'h40);
    write_all(A_CFG_CHAIN, 32'h81);
    read_expect(A_CFG_CHAIN, 32'h81);
    write_all(A_IRQ_STATUS, 32'h2);
  endtask

  // Checkpoint table through APB and the sequencer read port
  task automatic test_checkpoint();
    bit [63:0] entry[32];
    $display("test: checkpoint table");
    for (int k = 0; k < 32; k++) begin
      entry[k] = {32'(k) * 32'h0101_0101 ^ 32'hdead_0000, 32'(k) * 32'h1111_1111 ^ 32'h0000_beef};
      write_all(A_CHECKPOINT + 12'(8 * k), entry[k][31:0]);
      write_all(A_CHECKPOINT + 12'(8 * k) + 12'h4, entry[k][63:32]);
    end
    for (int k = 31; k >= 0; k--) begin
      read_expect(A_CHECKPOINT + 12'(8 * k), entry[k][31:0]);
      read_expect(A_CHECKPOINT + 12'(8 * k) + 12'h4, entry[k][63:32]);
    end

    // Sequencer port, data in the next cycle
    for (int k = 0; k < 32; k++) begin
      standin.ckpt_rd_en   = 1'b1;
      standin.ckpt_rd_addr = 5'(k);
      wait_cycles(1);
      standin.ckpt_rd_en = 1'b0;
      wait_cycles(1);
      for (int b = 0; b < NUM_BUILDS; b++) begin
        if (ckpt_rd_data[b] !== entry[k])
          fail($sformatf("build %0d port A entry %0d 0x%016h", b, k, ckpt_rd_data[b]));
      end
    end

    // Writes refused while BUSY or CHECKING
    standin.busy = 1'b1;
    wait_cycles(1);
    write_all(A_CHECKPOINT + 12'h28, 32'h5555_5555, 1'b1);
    read_expect(A_CHECKPOINT + 12'h28, entry[5][31:0]);
    standin.busy = 1'b0;
    standin.checking = 1'b1;
    wait_cycles(1);
    write_all(A_CHECKPOINT + 12'h2c, 32'h5555_5555, 1'b1);
    read_expect(A_CHECKPOINT + 12'h2c, entry[5][63:32]);
    read_expect(A_ERROR, 32'h0);
    read_expect(A_IRQ_STATUS, 32'h0);
    standin.checking = 1'b0;
    wait_cycles(1);

    // One half alone
    write_all(A_CHECKPOINT + 12'h28, 32'h5555_5555);
    read_expect(A_CHECKPOINT + 12'h28, 32'h5555_5555);
    read_expect(A_CHECKPOINT + 12'h2c, entry[5][63:32]);
  endtask

  // Coherent 64-bit reads
  task automatic test_coherent();
    $display("test: coherent 64-bit reads");
    standin.misr = 64'h0000_0001_ffff_ffff;
    wait_cycles(1);
    read_expect(A_MISR_LO, 32'hffff_ffff);
    standin.misr = 64'h0000_0002_0000_0000;
    wait_cycles(2);
    read_expect(A_MISR_HI, 32'h0000_0001);
    read_expect(A_MISR_HI, 32'h0000_0001);
    read_expect(A_MISR_LO, 32'h0000_0000);
    read_expect(A_MISR_HI, 32'h0000_0002);

    standin.run_cycles = 64'h0000_0007_ffff_fffe;
    wait_cycles(1);
    read_expect(A_CYCLES_LO, 32'hffff_fffe);
    standin.run_cycles = 64'h0000_0008_0000_0003;
    wait_cycles(1);
    read_expect(A_CYCLES_HI, 32'h0000_0007);
    read_expect(A_CYCLES_LO, 32'h0000_0003);
    read_expect(A_CYCLES_HI, 32'h0000_0008);

    // A new signature between the two reads
    standin.sig_value = 64'haaaa_0001_bbbb_0001;
    standin.sig_index = 5'd3;
    standin.sig_valid = 1'b1;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(1);
    read_expect(A_SIG_LO, 32'hbbbb_0001);
    standin.sig_value = 64'haaaa_0002_bbbb_0002;
    standin.sig_index = 5'd4;
    standin.sig_valid = 1'b1;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(1);
    read_expect(A_SIG_HI, 32'haaaa_0001);
    read_expect(A_SIG_LO, 32'hbbbb_0002);
    read_expect(A_SIG_HI, 32'haaaa_0002);

    // SIG_LO read meeting an interval close returns the old signature
    standin.sig_value = 64'haaaa_0003_bbbb_0003;
    standin.sig_index = 5'd5;
    read_expect(A_SIG_LO, 32'hbbbb_0002, 1'b0, HOOK_W'(1) << HOOK_SIG_VALID);
    read_expect(A_SIG_HI, 32'haaaa_0002);
    read_expect(A_RESULT, 32'h0005_0000);
    read_expect(A_SIG_LO, 32'hbbbb_0003);
    read_expect(A_SIG_HI, 32'haaaa_0003);
    write_all(A_IRQ_STATUS, 32'hf);
  endtask

  // Staged to active copies
  task automatic test_copy();
    sched_t   sched_a;
    sched_t   sched_b;
    run_cfg_t run_a;
    pat_cfg_t pat_a;
    $display("test: staged to active copy");
    write_all(A_CFG_MODE, 32'h0025_5162);
    write_all(A_CFG_DOMAIN, 32'h0000_e405);
    write_all(A_CFG_CHAIN, 32'h0000_00c8);
    write_all(A_CFG_PATTERNS, 32'h0012_3456);
    write_all(A_CFG_INTERVAL, 32'h0000_0101);
    write_all(A_CFG_SEED_LO, 32'hcafe_f00d);
    write_all(A_CFG_SEED_HI, 32'h0bad_beef);
    for (int m = 0; m < 8; m++) write_all(A_STATIC_MASK0 + 12'(4 * m), 32'h0f0f_0000 + 32'(m));
    sched_a = sched_t'(21'h1_2345);
    sched_b = sched_t'(21'h0_abcd);

    standin.checking = 1'b1;
    standin.staged_sched = sched_a;
    standin.copy_run = 1'b1;
    wait_cycles(1);
    standin.copy_run = 1'b0;
    standin.checking = 1'b0;
    standin.staged_sched = sched_b;
    wait_cycles(2);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (active_run[b].chain_len !== 9'd200 || active_run[b].pattern_count !== 24'h12_3456 ||
          active_run[b].interval_len !== 16'h0101 ||
          active_run[b].seed !== 64'h0bad_beef_cafe_f00d || active_run[b].topup_en !== 1'b1 ||
          active_run[b].scanout_en !== 1'b0 || active_run[b].compare_en !== 1'b1)
        fail($sformatf("build %0d active run fields after START copy", b));
      if (active_pat[b].mode !== MODE_ES || active_pat[b].divider !== 4'h6 ||
          active_pat[b].stagger_en !== 1'b1 || active_pat[b].ppm_en !== 1'b0 ||
          active_pat[b].se_settle !== 3'd5 || active_pat[b].hu_settle !== 3'd2 ||
          active_pat[b].domain_en !== 4'h5 || active_pat[b].spacing_m1 !== 8'he4 ||
          active_pat[b].static_mask[31:0] !== (mask_built(
              b
          ) ? 32'h0f0f_0000 : 32'h0))
        fail($sformatf("build %0d active pattern fields after START copy", b));
      if (active_sched[b] !== sched_a) fail($sformatf("build %0d active schedule", b));
    end
    run_a = active_run[0];

    // APPLY copy takes only the pattern-level fields
    write_all(A_CFG_MODE, 32'h0013_0211);
    write_all(A_CFG_DOMAIN, 32'h0000_1b0a);
    write_all(A_CFG_CHAIN, 32'h0000_0011);
    write_all(A_CFG_PATTERNS, 32'h0000_0007);
    write_all(A_CFG_SEED_LO, 32'h0000_0003);
    write_all(A_STATIC_MASK0, 32'hffff_0000);
    standin.apply_pending = 1'b1;
    standin.copy_pat = 1'b1;
    wait_cycles(1);
    standin.copy_pat = 1'b0;
    standin.apply_pending = 1'b0;
    wait_cycles(2);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      pat_a = active_pat[b];
      if (active_run[b] !== run_a) fail($sformatf("build %0d run fields changed by APPLY", b));
      if (pat_a.mode !== MODE_LOS || pat_a.divider !== 4'h1 || pat_a.stagger_en !== 1'b0 ||
          pat_a.ppm_en !== 1'b1 || pat_a.se_settle !== 3'd3 || pat_a.hu_settle !== 3'd1 ||
          pat_a.domain_en !== 4'ha || pat_a.spacing_m1 !== 8'h1b ||
          pat_a.static_mask[31:0] !== (mask_built(
              b
          ) ? 32'hffff_0000 : 32'h0))
        fail($sformatf("build %0d active pattern fields after APPLY copy", b));
      if (active_sched[b] !== sched_b) fail($sformatf("build %0d schedule after APPLY copy", b));
    end
  endtask

  // Reset: o_pready timing and an access in the first ready cycle
  task automatic test_reset();
    result_t r;
    longint unsigned release_cycle;
    longint unsigned first_ready;
    $display("test: reset and the first access after it");
    write_all(A_TEST_MODE, 32'h1);
    write_all(A_CFG_CHAIN, 32'h22);
    write_all(A_CHECKPOINT + 12'h10, 32'h7777_0001);

    // A transfer waits through the reset and completes in the first ready cycle
    reset_request = 3;
    @(posedge clk);
    #2;
    transfer(1'b1, A_CFG_PATTERNS, 32'h55, '0, r);
    release_cycle = last_release_edge;
    if (r.access_cycle != release_cycle + 2)
      fail($sformatf(
           "transfer after reset completed in cycle %0d, release edge %0d",
           r.access_cycle,
           release_cycle
           ));
    read_expect(A_CFG_PATTERNS, 32'h55);
    read_expect(A_TEST_MODE, 32'h0);
    read_expect(A_CFG_CHAIN, 32'h100);
    read_expect(A_CHECKPOINT + 12'h10, 32'h7777_0001);

    // Setup phase placed so that the access phase is edge e + 2
    reset_request = 2;
    while (reset_request > 0) @(posedge clk);
    #2;
    transfer(1'b1, A_TEST_MODE, 32'h1, '0, r, last_release_edge + 1);
    if (r.access_cycle != last_release_edge + 2)
      fail($sformatf("access in cycle %0d, expected %0d", r.access_cycle, last_release_edge + 2));
    read_expect(A_TEST_MODE, 32'h1);

    // Ready exactly from edge e + 2
    reset_request = 4;
    while (reset_request > 0) @(posedge clk);
    first_ready = 0;
    while (first_ready == 0) begin
      @(posedge clk);
      #1;
      if (pready[0]) first_ready = cycle;
    end
    if (first_ready != last_release_edge + 2)
      fail($sformatf(
           "o_pready high from cycle %0d, expected %0d", first_ready, last_release_edge + 2));
    wait_cycles(1);
    write_all(A_TEST_MODE, 32'h0);
  endtask

  // Software header against the specification and the register package
  import "DPI-C" function longint tb_header_value(input string name);
  import "DPI-C" function int tb_header_count();

  int header_checked = 0;

  function automatic void header_is(string name, longint spec_value, longint package_value = -2);
    longint value;
    value = tb_header_value(name);
    header_checked++;
    if (value != spec_value)
      fail($sformatf("header %s = 0x%0h, specification 0x%0h", name, value, spec_value));
    if (package_value != -2 && package_value != spec_value)
      fail($sformatf(
           "package value for %s = 0x%0h, specification 0x%0h", name, package_value, spec_value));
  endfunction

  // Package constants are 32 bits wide and the header values 64, so the widths differ by design.
  /* verilator lint_off WIDTHEXPAND */
  task automatic test_header();
    $display("test: software header");
    header_is("PL_LBIST_ID", 'h000, longint'(pl_lbist_regmap_pkg::REG_ID));
    header_is("PL_LBIST_CAPABILITY", 'h004, longint'(pl_lbist_regmap_pkg::REG_CAPABILITY));
    header_is("PL_LBIST_CTRL", 'h008, longint'(pl_lbist_regmap_pkg::REG_CTRL));
    header_is("PL_LBIST_TEST_MODE", 'h00c, longint'(pl_lbist_regmap_pkg::REG_TEST_MODE));
    header_is("PL_LBIST_STATUS", 'h010, longint'(pl_lbist_regmap_pkg::REG_STATUS));
    header_is("PL_LBIST_ERROR", 'h014, longint'(pl_lbist_regmap_pkg::REG_ERROR));
    header_is("PL_LBIST_IRQ_STATUS", 'h018, longint'(pl_lbist_regmap_pkg::REG_IRQ_STATUS));
    header_is("PL_LBIST_IRQ_ENABLE", 'h01c, longint'(pl_lbist_regmap_pkg::REG_IRQ_ENABLE));
    header_is("PL_LBIST_CFG_MODE", 'h020, longint'(pl_lbist_regmap_pkg::REG_CFG_MODE));
    header_is("PL_LBIST_CFG_DOMAIN", 'h024, longint'(pl_lbist_regmap_pkg::REG_CFG_DOMAIN));
    header_is("PL_LBIST_CFG_CHAIN", 'h028, longint'(pl_lbist_regmap_pkg::REG_CFG_CHAIN));
    header_is("PL_LBIST_CFG_PATTERNS", 'h02c, longint'(pl_lbist_regmap_pkg::REG_CFG_PATTERNS));
    header_is("PL_LBIST_CFG_INTERVAL", 'h030, longint'(pl_lbist_regmap_pkg::REG_CFG_INTERVAL));
    header_is("PL_LBIST_CFG_SEED_LO", 'h034, longint'(pl_lbist_regmap_pkg::REG_CFG_SEED_LO));
    header_is("PL_LBIST_CFG_SEED_HI", 'h038, longint'(pl_lbist_regmap_pkg::REG_CFG_SEED_HI));
    header_is("PL_LBIST_STATIC_MASK(0)", 'h040, longint'(pl_lbist_regmap_pkg::REG_STATIC_MASK0));
    header_is("PL_LBIST_STATIC_MASK(7)", 'h05c);
    header_is("PL_LBIST_SIG_LO", 'h060, longint'(pl_lbist_regmap_pkg::REG_SIG_LO));
    header_is("PL_LBIST_SIG_HI", 'h064, longint'(pl_lbist_regmap_pkg::REG_SIG_HI));
    header_is("PL_LBIST_MISR_LO", 'h068, longint'(pl_lbist_regmap_pkg::REG_MISR_LO));
    header_is("PL_LBIST_MISR_HI", 'h06c, longint'(pl_lbist_regmap_pkg::REG_MISR_HI));
    header_is("PL_LBIST_CYCLES_LO", 'h070, longint'(pl_lbist_regmap_pkg::REG_CYCLES_LO));
    header_is("PL_LBIST_CYCLES_HI", 'h074, longint'(pl_lbist_regmap_pkg::REG_CYCLES_HI));
    header_is("PL_LBIST_PATTERN", 'h078, longint'(pl_lbist_regmap_pkg::REG_PATTERN));
    header_is("PL_LBIST_RESULT", 'h07c, longint'(pl_lbist_regmap_pkg::REG_RESULT));
    header_is("PL_LBIST_CHECKPOINT_LO(0)", 'h100, longint'(pl_lbist_regmap_pkg::REG_CHECKPOINT0));
    header_is("PL_LBIST_CHECKPOINT_HI(0)", 'h104);
    header_is("PL_LBIST_CHECKPOINT_LO(31)", 'h1f8);
    header_is("PL_LBIST_CHECKPOINT_HI(31)", 'h1fc);

    header_is("PL_LBIST_NUM_CHAINS", 256, longint'(NUM_CHAINS));
    header_is("PL_LBIST_NUM_DOMAINS", 4, longint'(NUM_DOMAINS));
    header_is("PL_LBIST_STATIC_MASK_WORDS", 8, longint'(pl_lbist_regmap_pkg::STATIC_MASK_WORDS));
    header_is("PL_LBIST_CHECKPOINT_DEPTH", 32, longint'(CHECKPOINT_DEPTH));
    header_is("PL_LBIST_MAX_CHAIN_LEN", 256, longint'(MAX_CHAIN_LEN));
    header_is("PL_LBIST_MAX_DIVIDER", 8, longint'(MAX_DIVIDER));
    header_is("PL_LBIST_MAX_OVERHEAD", 12, longint'(MAX_OVERHEAD));
    header_is("PL_LBIST_ID_VALUE", 'h504c4253, longint'(pl_lbist_regmap_pkg::BLOCK_ID));

    header_is("PL_LBIST_CAP_HOLD_LATCH", 1 << 0, 1 << pl_lbist_regmap_pkg::CAP_HOLD_LATCH);
    header_is("PL_LBIST_CAP_DECOMP", 1 << 1, 1 << pl_lbist_regmap_pkg::CAP_DECOMP);
    header_is("PL_LBIST_CAP_MASK", 1 << 2, 1 << pl_lbist_regmap_pkg::CAP_MASK);
    header_is("PL_LBIST_CAP_TDR", 1 << 3, 1 << pl_lbist_regmap_pkg::CAP_TDR);
    header_is("PL_LBIST_CAP_SE_PIPE_SHIFT", 8, pl_lbist_regmap_pkg::CAP_SE_PIPE_LSB);
    header_is("PL_LBIST_CAP_SE_PIPE_MASK", 'hf00);
    header_is("PL_LBIST_CAP_HU_PIPE_SHIFT", 12, pl_lbist_regmap_pkg::CAP_HU_PIPE_LSB);
    header_is("PL_LBIST_CAP_HU_PIPE_MASK", 'hf000);
    header_is("PL_LBIST_CAP_DOMAINS_SHIFT", 16, pl_lbist_regmap_pkg::CAP_DOMAINS_LSB);
    header_is("PL_LBIST_CAP_DOMAINS_MASK", 'hf0000);
    header_is("PL_LBIST_CAP_DEPTH_SHIFT", 24, pl_lbist_regmap_pkg::CAP_DEPTH_LSB);
    header_is("PL_LBIST_CAP_DEPTH_MASK", 'hff000000);

    header_is("PL_LBIST_CTRL_START", 1 << 0, 1 << pl_lbist_regmap_pkg::CTRL_START);
    header_is("PL_LBIST_CTRL_ABORT", 1 << 1, 1 << pl_lbist_regmap_pkg::CTRL_ABORT);
    header_is("PL_LBIST_CTRL_APPLY", 1 << 2, 1 << pl_lbist_regmap_pkg::CTRL_APPLY);
    header_is("PL_LBIST_TEST_MODE_REQ", 1);

    header_is("PL_LBIST_STATUS_BUSY", 1 << 0, 1 << pl_lbist_regmap_pkg::STAT_BUSY);
    header_is("PL_LBIST_STATUS_DONE", 1 << 1, 1 << pl_lbist_regmap_pkg::STAT_DONE);
    header_is("PL_LBIST_STATUS_PASS", 1 << 2, 1 << pl_lbist_regmap_pkg::STAT_PASS);
    header_is("PL_LBIST_STATUS_FAIL", 1 << 3, 1 << pl_lbist_regmap_pkg::STAT_FAIL);
    header_is("PL_LBIST_STATUS_ABORTED", 1 << 4, 1 << pl_lbist_regmap_pkg::STAT_ABORTED);
    header_is("PL_LBIST_STATUS_TM_ACTIVE", 1 << 5, 1 << pl_lbist_regmap_pkg::STAT_TM_ACTIVE);
    header_is("PL_LBIST_STATUS_TM_READY", 1 << 6, 1 << pl_lbist_regmap_pkg::STAT_TM_READY);
    header_is("PL_LBIST_STATUS_APPLY_PENDING", 1 << 7,
              1 << pl_lbist_regmap_pkg::STAT_APPLY_PENDING);
    header_is("PL_LBIST_STATUS_CHECKING", 1 << 8, 1 << pl_lbist_regmap_pkg::STAT_CHECKING);
    header_is("PL_LBIST_ERROR_CODE_MASK", 'hff);

    header_is("PL_LBIST_IRQ_DONE", 1 << 0, 1 << pl_lbist_regmap_pkg::IRQ_DONE);
    header_is("PL_LBIST_IRQ_ERROR", 1 << 1, 1 << pl_lbist_regmap_pkg::IRQ_ERROR);
    header_is("PL_LBIST_IRQ_ABORTED", 1 << 2, 1 << pl_lbist_regmap_pkg::IRQ_ABORTED);
    header_is("PL_LBIST_IRQ_INTERVAL", 1 << 3, 1 << pl_lbist_regmap_pkg::IRQ_INTERVAL);
    header_is("PL_LBIST_IRQ_ALL", 'hf, (1 << pl_lbist_regmap_pkg::IRQ_W) - 1);

    header_is("PL_LBIST_MODE_SHIFT", 0, pl_lbist_regmap_pkg::MODE_LSB);
    header_is("PL_LBIST_MODE_MASK", 'h3);
    header_is("PL_LBIST_MODE_LOC", 0, longint'(MODE_LOC));
    header_is("PL_LBIST_MODE_LOS", 1, longint'(MODE_LOS));
    header_is("PL_LBIST_MODE_ES", 2, longint'(MODE_ES));
    header_is("PL_LBIST_DIVIDER_SHIFT", 4, pl_lbist_regmap_pkg::DIVIDER_LSB);
    header_is("PL_LBIST_DIVIDER_MASK", 'hf0);
    header_is("PL_LBIST_STAGGER", 1 << 8, 1 << pl_lbist_regmap_pkg::STAGGER_BIT);
    header_is("PL_LBIST_PPM", 1 << 9, 1 << pl_lbist_regmap_pkg::PPM_BIT);
    header_is("PL_LBIST_TOPUP", 1 << 12, 1 << pl_lbist_regmap_pkg::TOPUP_BIT);
    header_is("PL_LBIST_SCANOUT", 1 << 13, 1 << pl_lbist_regmap_pkg::SCANOUT_BIT);
    header_is("PL_LBIST_COMPARE", 1 << 14, 1 << pl_lbist_regmap_pkg::COMPARE_BIT);
    header_is("PL_LBIST_SE_SETTLE_SHIFT", 16, pl_lbist_regmap_pkg::SE_SETTLE_LSB);
    header_is("PL_LBIST_SE_SETTLE_MASK", 'h70000);
    header_is("PL_LBIST_HU_SETTLE_SHIFT", 20, pl_lbist_regmap_pkg::HU_SETTLE_LSB);
    header_is("PL_LBIST_HU_SETTLE_MASK", 'h700000);
    header_is("PL_LBIST_CFG_MODE_RESET", MODE_RESET);

    header_is("PL_LBIST_DOMAIN_EN_SHIFT", 0, pl_lbist_regmap_pkg::DOMAIN_EN_LSB);
    header_is("PL_LBIST_DOMAIN_EN_MASK", 'hf);
    header_is("PL_LBIST_SPACING_SHIFT(0)", 8, pl_lbist_regmap_pkg::SPACING_LSB);
    header_is("PL_LBIST_SPACING_SHIFT(3)", 14);
    header_is("PL_LBIST_SPACING_MASK(3)", 'hc000);
    header_is("PL_LBIST_SPACING(2, 4)", 'h3000);
    header_is("PL_LBIST_CFG_DOMAIN_RESET", DOMAIN_RESET);
    header_is("PL_LBIST_CHAIN_LEN_MASK", CHAIN_BITS, (1 << CHAIN_LEN_W) - 1);
    header_is("PL_LBIST_CFG_CHAIN_RESET", CHAIN_RESET);
    header_is("PL_LBIST_PATTERN_COUNT_MASK", PATTERNS_BITS, (1 << PATTERN_W) - 1);
    header_is("PL_LBIST_CFG_PATTERNS_RESET", PATTERNS_RESET);
    header_is("PL_LBIST_INTERVAL_LEN_MASK", INTERVAL_BITS, (1 << INTERVAL_W) - 1);
    header_is("PL_LBIST_CFG_INTERVAL_RESET", INTERVAL_RESET);
    header_is("PL_LBIST_CFG_SEED_LO_RESET", SEED_LO_RESET);
    header_is("PL_LBIST_CFG_SEED_HI_RESET", 0);
    header_is("PL_LBIST_PATTERN_MASK", 'hffffff);

    header_is("PL_LBIST_RESULT_FAIL_COUNT_SHIFT", 0, pl_lbist_regmap_pkg::RES_FAIL_COUNT_LSB);
    header_is("PL_LBIST_RESULT_FAIL_COUNT_MASK", 'h3f, (1 << FAIL_COUNT_W) - 1);
    header_is("PL_LBIST_RESULT_FIRST_FAIL_SHIFT", 8, pl_lbist_regmap_pkg::RES_FIRST_FAIL_LSB);
    header_is("PL_LBIST_RESULT_FIRST_FAIL_MASK", 'h1f00);
    header_is("PL_LBIST_RESULT_FIRST_FAIL_VALID", 1 << 15,
              1 << pl_lbist_regmap_pkg::RES_FIRST_FAIL_VALID);
    header_is("PL_LBIST_RESULT_INTERVAL_SHIFT", 16, pl_lbist_regmap_pkg::RES_INTERVAL_LSB);
    header_is("PL_LBIST_RESULT_INTERVAL_MASK", 'h1f0000);

    header_is("PL_LBIST_ERR_NONE", 'h00, longint'(ERR_NONE));
    header_is("PL_LBIST_ERR_START_BUSY", 'h01, longint'(ERR_START_BUSY));
    header_is("PL_LBIST_ERR_START_NO_TM", 'h02, longint'(ERR_START_NO_TM));
    header_is("PL_LBIST_ERR_APPLY_PENDING", 'h03, longint'(ERR_APPLY_PENDING));
    header_is("PL_LBIST_ERR_CFG_LOCKED", 'h04, longint'(ERR_CFG_LOCKED));
    header_is("PL_LBIST_ERR_MODE_INVALID", 'h10, longint'(ERR_MODE_INVALID));
    header_is("PL_LBIST_ERR_NO_HOLD_LATCH", 'h11, longint'(ERR_NO_HOLD_LATCH));
    header_is("PL_LBIST_ERR_NO_DECOMP", 'h12, longint'(ERR_NO_DECOMP));
    header_is("PL_LBIST_ERR_NO_MASK", 'h13, longint'(ERR_NO_MASK));
    header_is("PL_LBIST_ERR_DIVIDER", 'h20, longint'(ERR_DIVIDER));
    header_is("PL_LBIST_ERR_CHAN_DIVIDER", 'h21, longint'(ERR_CHAN_DIVIDER));
    header_is("PL_LBIST_ERR_CHAIN_LEN", 'h22, longint'(ERR_CHAIN_LEN));
    header_is("PL_LBIST_ERR_LEN_CHANNEL", 'h23, longint'(ERR_LEN_CHANNEL));
    header_is("PL_LBIST_ERR_PATTERN_COUNT", 'h24, longint'(ERR_PATTERN_COUNT));
    header_is("PL_LBIST_ERR_INTERVAL_LEN", 'h25, longint'(ERR_INTERVAL_LEN));
    header_is("PL_LBIST_ERR_INTERVAL_COUNT", 'h26, longint'(ERR_INTERVAL_COUNT));
    header_is("PL_LBIST_ERR_DOMAIN_EMPTY", 'h27, longint'(ERR_DOMAIN_EMPTY));
    header_is("PL_LBIST_ERR_SE_SETTLE", 'h28, longint'(ERR_SE_SETTLE));
    header_is("PL_LBIST_ERR_HU_SETTLE", 'h29, longint'(ERR_HU_SETTLE));
    header_is("PL_LBIST_ERR_OVERHEAD", 'h2a, longint'(ERR_OVERHEAD));

    if (header_checked != tb_header_count())
      fail($sformatf("header table has %0d names, %0d checked", tb_header_count(), header_checked));
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // One TCK cycle. The TAP state is set after the falling edge and TDO is sampled before the
  // rising edge. A request armed for this cycle is taken by the model at the rising edge.
  task automatic tck_cycle(bit capture, bit shift, bit update, bit data_in,
                           output bit data_out[NUM_BUILDS]);
    tdr_capture = capture;
    tdr_shift = shift;
    tdr_update = update;
    tdi = data_in;
    #(TCK_HALF);
    for (int b = 0; b < NUM_BUILDS; b++) data_out[b] = tdo[b];
    tck = 1'b1;
    if (update && take_armed) begin
      for (int b = 0; b < NUM_BUILDS; b++) begin
        models[b].tdr_begin(take_write, take_addr, take_data,
                            take_pinned ? TDR_SERVE_PINNED : TDR_WINDOW, take_pinned);
      end
      take_cycle = cycle;
      take_armed = 1'b0;
      if (take_sig_offset >= 0) sig_pulse_cycle = cycle + longint'(take_sig_offset);
      foreach (take_apb[k]) begin
        if (k == 0) take_apb[k].not_before = cycle + 2;
        apb_queue.push_back(take_apb[k]);
      end
      take_apb.delete();
    end
    #(TCK_HALF);
    tck = 1'b0;
  endtask

  task automatic tck_idle(int unsigned count);
    bit unused[NUM_BUILDS];
    repeat (count) tck_cycle(1'b0, 1'b0, 1'b0, 1'b0, unused);
  endtask

  // Select-DR-Scan, Capture-DR, Shift-DR, Exit1-DR, Update-DR, then rti cycles in Run-Test/Idle.
  // With rti = 0 the next scan follows on the shortest path.
  task automatic scan_dr(bit [1:0] op, bit [11:0] addr, bit [31:0] data, int unsigned rti,
                         output response_t rsp[NUM_BUILDS]);
    bit [TDR_W-1:0] word_in;
    bit [TDR_W-1:0] word_out[NUM_BUILDS];
    bit out[NUM_BUILDS];
    word_in = {data, addr, tdr_tag, op};
    tck_cycle(1'b0, 1'b0, 1'b0, 1'b0, out);
    tck_cycle(1'b1, 1'b0, 1'b0, 1'b0, out);
    for (int i = 0; i < TDR_W; i++) begin
      tck_cycle(1'b0, 1'b1, 1'b0, word_in[i], out);
      for (int b = 0; b < NUM_BUILDS; b++) word_out[b][i] = out[b];
    end
    tck_cycle(1'b0, 1'b0, 1'b0, 1'b0, out);
    take_armed = op == OP_READ || op == OP_WRITE;
    take_write = op == OP_WRITE;
    take_addr  = addr;
    take_data  = data;
    tck_cycle(1'b0, 1'b0, 1'b1, 1'b0, out);
    tck_idle(rti);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      rsp[b].done = word_out[b][0];
      rsp[b].error = word_out[b][1];
      rsp[b].busy = word_out[b][2];
      rsp[b].overrun = word_out[b][3];
      rsp[b].clk_reset = word_out[b][4];
      rsp[b].tag = word_out[b][5];
      rsp[b].zero = word_out[b][14:6];
      rsp[b].rdata = word_out[b][46:15];
    end
  endtask

  // A capture with nothing to report
  function automatic void expect_quiet(response_t rsp[NUM_BUILDS], bit clk_reset, string what);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (rsp[b].done || rsp[b].error || rsp[b].busy || rsp[b].overrun || rsp[b].tag ||
          rsp[b].zero != '0 || rsp[b].rdata != '0 || rsp[b].clk_reset != clk_reset)
        fail($sformatf(
             "build %0d %s: response %b%b%b%b%b%b data 0x%08h, expected only clock reset %b",
             b,
             what,
             rsp[b].tag,
             rsp[b].clk_reset,
             rsp[b].overrun,
             rsp[b].busy,
             rsp[b].error,
             rsp[b].done,
             rsp[b].rdata,
             clk_reset
             ));
    end
  endfunction

  // The answer to the last request, from each build's model
  function automatic void expect_answer(response_t rsp[NUM_BUILDS], bit tag, string what);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (!models[b].tdr_answered) begin
        fail($sformatf("build %0d %s: model has no answer", b, what));
        continue;
      end
      if (!rsp[b].done || rsp[b].busy || rsp[b].overrun || rsp[b].clk_reset || rsp[b].zero != '0)
        fail($sformatf(
             "build %0d %s: done %b busy %b overrun %b clock reset %b",
             b,
             what,
             rsp[b].done,
             rsp[b].busy,
             rsp[b].overrun,
             rsp[b].clk_reset
             ));
      if (rsp[b].tag !== tag) fail($sformatf("build %0d %s: tag %b", b, what, rsp[b].tag));
      if (rsp[b].error !== models[b].tdr_err)
        fail($sformatf(
             "build %0d %s: error %b, expected %b", b, what, rsp[b].error, models[b].tdr_err));
      if (models[b].tdr_known && rsp[b].rdata !== models[b].tdr_rdata)
        fail(
            $sformatf(
            "build %0d %s: data 0x%08h, expected 0x%08h", b, what, rsp[b].rdata, models[b].tdr_rdata
            ));
    end
  endfunction

  // Request, then one no-op poll after rti cycles in Run-Test/Idle, which must see the answer
  task automatic tdr_access(bit write, bit [11:0] addr, bit [31:0] data, string what,
                            int unsigned rti = 1);
    response_t rsp[NUM_BUILDS];
    bit tag;
    tdr_tag = !tdr_tag;
    tag = tdr_tag;
    scan_dr(write ? OP_WRITE : OP_READ, addr, data, rti, rsp);
    expect_quiet(rsp, 1'b0, {what, ", capture before the request"});
    tdr_tag = 1'(rand64());
    scan_dr(chance(2) ? OP_NOP : OP_NOP3, 12'(rand64()), 32'(rand64()), 1, rsp);
    expect_answer(rsp, tag, what);
    cov_tdr_access++;
  endtask

  task automatic tdr_read(bit [11:0] addr, string what = "TDR read");
    tdr_access(1'b0, addr, 32'(rand64()), $sformatf("%s 0x%03h", what, addr));
  endtask

  task automatic tdr_write(bit [11:0] addr, bit [31:0] data, string what = "TDR write");
    tdr_access(1'b1, addr, data, $sformatf("%s 0x%03h", what, addr));
  endtask

  // Queue APB transfers back to back, with no idle cycle between them
  function automatic int queue_burst(bit write, bit [11:0] addr[$], bit [31:0] data,
                                     longint unsigned not_before = 0);
    xfer_t x;
    int first;
    first = next_id;
    foreach (addr[k]) begin
      x.id = next_id++;
      x.write = write;
      x.addr = addr[k];
      x.data = data;
      x.gap = 0;
      x.not_before = k == 0 ? not_before : 0;
      x.hooks = '0;
      results[x.id].done = 1'b0;
      apb_queue.push_back(x);
    end
    return first;
  endfunction

  // A read that only the model checks
  task automatic apb_read(bit [11:0] addr);
    result_t r;
    transfer(1'b0, addr, 32'd0, '0, r);
  endtask

  task automatic wait_apb_idle();
    while (apb_queue.size() > 0 || apb_state != APB_IDLE) @(posedge clk);
    #2;
  endtask

  // Register access through the TDR with the TCK side out of reset
  task automatic test_tdr_access();
    response_t rsp[NUM_BUILDS];
    bit [11:0] readable[$];
    $display("test: register access through the TDR");

    // Release the TCK side with TCK running, aligned two units after an i_clk edge
    @(posedge clk);
    #2;
    tap_owned = 1'b1;
    trst_n = 1'b0;
    tdr_select = 1'b1;
    tck_idle(3);
    trst_n = 1'b1;
    tck_idle(5);

    // The first capture after power-on reports the clock-side reset, once
    scan_dr(OP_NOP, 12'h0, 32'h0, 1, rsp);
    expect_quiet(rsp, 1'b1, "first capture");
    scan_dr(OP_NOP3, 12'h0, 32'h0, 1, rsp);
    expect_quiet(rsp, 1'b0, "second capture");

    // Every register of the low page, and unmapped or misaligned words
    for (int w = 0; w < 32; w++) readable.push_back(12'(4 * w));
    readable.push_back(12'h080);
    readable.push_back(12'h202);
    readable.push_back(12'hffc);
    foreach (readable[k]) tdr_read(readable[k]);

    // Writes through the TDR, read back through both ports
    tdr_write(A_CFG_SEED_LO, 32'h1357_9bdf);
    tdr_write(A_CFG_SEED_HI, 32'h2468_ace0);
    tdr_write(A_CFG_DOMAIN, 32'hffff_a50c);
    tdr_write(A_STATIC_MASK0 + 12'h0c, 32'h8000_0001);
    tdr_write(A_IRQ_ENABLE, 32'h0000_0008);
    tdr_write(A_TEST_MODE, 32'h0000_0001);
    read_expect(A_CFG_SEED_LO, 32'h1357_9bdf);
    read_expect(A_CFG_SEED_HI, 32'h2468_ace0);
    read_expect(A_CFG_DOMAIN, 32'h0000_a50c);
    read_expect(A_TEST_MODE, 32'h1);
    tdr_read(A_CFG_DOMAIN);
    tdr_read(A_STATIC_MASK0 + 12'h0c);
    tdr_read(A_IRQ_ENABLE);

    // Refused writes: read-only, unmapped, staged while CHECKING, checkpoint while BUSY
    tdr_write(A_STATUS, 32'hffff_ffff);
    tdr_write(12'h0fc, 32'hffff_ffff);
    tdr_write(12'h105, 32'hffff_ffff);
    standin.checking = 1'b1;
    wait_cycles(2);
    tdr_write(A_CFG_CHAIN, 32'h0000_0033, "TDR write while CHECKING");
    standin.checking = 1'b0;
    wait_cycles(2);
    read_expect(A_ERROR, 32'h04);
    apb_read(A_CFG_CHAIN);
    write_all(A_IRQ_STATUS, 32'h2);
    standin.busy = 1'b1;
    wait_cycles(2);
    tdr_write(A_CHECKPOINT + 12'h18, 32'h0bad_0bad, "TDR checkpoint write while BUSY");
    standin.busy = 1'b0;
    wait_cycles(2);
    read_expect(A_ERROR, 32'h0);

    // Checkpoint words through the TDR
    tdr_write(A_CHECKPOINT + 12'h18, 32'h600d_0018);
    tdr_write(A_CHECKPOINT + 12'h1c, 32'h600d_001c);
    read_expect(A_CHECKPOINT + 12'h18, 32'h600d_0018);
    read_expect(A_CHECKPOINT + 12'h1c, 32'h600d_001c);
    tdr_read(A_CHECKPOINT + 12'h1c);
    tdr_read(A_CHECKPOINT + 12'h28);

    // START through the TDR gives exactly one pulse
    start_cycles.delete();
    tdr_write(A_CTRL, 32'h1);
    if (start_cycles.size() != 1 || start_cycles[0] <= take_cycle ||
        start_cycles[0] > take_cycle + 64'(TDR_WINDOW) + 1)
      fail($sformatf("TDR START gave %0d pulses", start_cycles.size()));

    // W1C through the TDR
    standin.sig_value = 64'h0123_4567_89ab_cdef;
    standin.sig_index = 5'd17;
    standin.sig_valid = 1'b1;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(3);
    tdr_read(A_IRQ_STATUS);
    tdr_write(A_IRQ_STATUS, 32'h8);
    read_expect(A_IRQ_STATUS, 32'h0);
    if (irq[0] !== 1'b0) fail("o_irq high after a TDR W1C");
    write_all(A_IRQ_ENABLE, 32'h0);

    // The shortest path always reports busy, and a poll then returns the answer
    tdr_tag = 1'b1;
    scan_dr(OP_READ, A_CFG_SEED_HI, 32'h0, 0, rsp);
    expect_quiet(rsp, 1'b0, "shortest path, capture before the request");
    tdr_tag = 1'b0;
    scan_dr(OP_NOP, 12'h0, 32'h0, 1, rsp);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      if (rsp[b].done || !rsp[b].busy || rsp[b].error || rsp[b].tag || rsp[b].rdata != '0)
        fail($sformatf("build %0d shortest path: capture not busy", b));
    end
    scan_dr(OP_NOP, 12'h0, 32'h0, 1, rsp);
    expect_answer(rsp, 1'b1, "shortest path poll");
  endtask

  // Each port has its own holding registers
  task automatic test_tdr_coherent();
    $display("test: holding registers per port");
    standin.sig_value = 64'h1111_aaaa_2222_bbbb;
    standin.sig_index = 5'd6;
    standin.sig_valid = 1'b1;
    standin.misr = 64'h3333_cccc_4444_dddd;
    standin.run_cycles = 64'h0000_0055_0000_0066;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(2);
    tdr_read(A_SIG_LO);
    tdr_read(A_MISR_LO);
    tdr_read(A_CYCLES_LO);
    apb_read(A_SIG_HI);
    read_expect(A_MISR_LO, 32'h4444_dddd);
    standin.sig_value = 64'h5555_eeee_6666_ffff;
    standin.sig_index = 5'd7;
    standin.sig_valid = 1'b1;
    standin.misr = 64'h7777_0000_8888_1111;
    standin.run_cycles = 64'h0000_0099_0000_0000;
    wait_cycles(1);
    standin.sig_valid = 1'b0;
    wait_cycles(2);
    tdr_read(A_SIG_HI);
    tdr_read(A_MISR_HI);
    tdr_read(A_CYCLES_HI);
    read_expect(A_MISR_HI, 32'h3333_cccc);
    read_expect(A_SIG_LO, 32'h6666_ffff);
    tdr_read(A_SIG_HI);
    read_expect(A_SIG_HI, 32'h5555_eeee);
    write_all(A_IRQ_STATUS, 32'hf);
  endtask

  // APB and TDR accesses that meet on the register file
  task automatic test_tdr_meet();
    bit [11:0] burst[$];
    bit [11:0] target;
    bit [31:0] apb_value;
    bit [31:0] tdr_value;
    bit [31:0] final_value;
    bit seen_apb_last;
    bit seen_tdr_last;
    longint unsigned start;
    int id;
    result_t r;
    $display("test: APB and TDR accesses that meet");
    for (int k = 0; k < 4; k++) begin
      write_all(A_CHECKPOINT + 12'(8 * k), 32'hface_0000 | 32'(k));
      write_all(A_CHECKPOINT + 12'(8 * k) + 12'h4, 32'hc0de_0000 | 32'(k));
    end

    // APB reads the table in every other cycle while the TDR reads a checkpoint word, writes one
    // or writes a staged register. The TDR access must still be answered in time, and neither
    // port may return the other's data.
    for (int trial = 0; trial < 16; trial++) begin
      target = A_CHECKPOINT + 12'(8 * (trial % 4) + 4 * (trial / 4 % 2));
      burst.delete();
      for (int n = 0; n < 520; n++) begin
        burst.push_back(
            trial % 2 == 1 ? target : A_CHECKPOINT + 12'(8 * (n % 4) + 4 * (n % 3 == 0)));
      end
      id = queue_burst(1'b0, burst, 32'h0);
      wait_cycles(1 + trial);
      case (trial % 4)
        0, 1: tdr_read(target, "TDR read in a burst");
        2: tdr_write(A_CFG_SEED_HI, 32'h5eed_0000 | 32'(trial), "TDR write in a burst");
        default:
        tdr_write(A_CHECKPOINT + 12'h20 + 12'(4 * (trial / 4 % 2)), 32'hbeef_0000 | 32'(trial),
                  "TDR checkpoint write in a burst");
      endcase
      if (apb_queue.size() == 0) fail("APB burst ended before the TDR access");
      else cov_tdr_meet++;
      wait_apb_idle();
    end

    // Two writes to one checkpoint word land in the order of the ports. The APB write is swept
    // over the cycles around the TDR request, which is taken at the 51st rising TCK edge of its
    // scan (404 cycles in).
    seen_apb_last = 1'b0;
    seen_tdr_last = 1'b0;
    for (int offset = -4; offset <= 10; offset++) begin
      apb_value = 32'haaaa_0000 | 32'(offset + 16);
      tdr_value = 32'h5555_0000 | 32'(offset + 16);
      write_all(A_CHECKPOINT + 12'h30, 32'h0);
      start = cycle;
      burst.delete();
      burst.push_back(A_CHECKPOINT + 12'h30);
      id = queue_burst(1'b1, burst, apb_value, start + longint'(404 + offset - 1));
      tdr_write(A_CHECKPOINT + 12'h30, tdr_value, "TDR write meeting APB");
      wait_apb_idle();
      transfer(1'b0, A_CHECKPOINT + 12'h30, 32'h0, '0, r);
      final_value = r.rdata[0];
      for (int b = 1; b < NUM_BUILDS; b++) begin
        if (r.rdata[b] !== final_value) fail("builds disagree on the final write");
      end

      if (final_value != apb_value && final_value != tdr_value)
        fail($sformatf("final checkpoint word 0x%08h is neither write", final_value));
      if (results[id].access_cycle <= take_cycle && final_value != tdr_value)
        fail($sformatf(
             "APB write in cycle %0d before the TDR request in %0d was not overwritten",
             results[id].access_cycle,
             take_cycle
             ));
      if (results[id].access_cycle > take_cycle + 64'(TDR_WINDOW) && final_value != apb_value)
        fail($sformatf(
             "APB write in cycle %0d after the TDR window of %0d was overwritten",
             results[id].access_cycle,
             take_cycle
             ));
      if (final_value == apb_value) begin
        seen_apb_last = 1'b1;
      end else begin
        if (seen_apb_last) fail("the order of the two writes is not monotonic in time");
        seen_tdr_last = 1'b1;
      end
    end
    if (!seen_apb_last || !seen_tdr_last) fail("the write sweep did not see both orders");
  endtask

  // TDR W1C of INTERVAL with its serve cycle s pinned to take + 4 by an APB read of IRQ_STATUS
  // in s - 1. The signature is placed so that s = f + offset.
  task automatic test_tdr_interval_clear();
    xfer_t check;
    bit keeps;
    string what;
    $display("test: TDR clear of INTERVAL around its first cycle");
    write_all(A_IRQ_STATUS, 32'hf);
    write_all(A_IRQ_ENABLE, 32'h8);
    for (int offset = -1; offset <= 1; offset++) begin
      what  = $sformatf("TDR W1C of INTERVAL in the cycle %s f", PLACE[offset+1]);
      keeps = offset <= 0;
      wait_apb_idle();
      read_expect(A_IRQ_STATUS, 32'h0);
      standin.sig_value = 64'h7d12_0000_0000_0000 | 64'(offset + 2);
      standin.sig_index = 5'(22 + offset);
      check = make_xfer(1'b0, A_IRQ_STATUS, 32'h0);
      take_apb.push_back(check);
      take_pinned = 1'b1;
      take_sig_offset = int'(TDR_SERVE_PINNED) - 1 - offset;
      tdr_write(A_IRQ_STATUS, 32'h8, what);
      take_pinned = 1'b0;
      take_sig_offset = -1;
      sig_pulse_cycle = '1;
      wait_result(check.id);
      if (results[check.id].access_cycle != take_cycle + 64'(TDR_SERVE_PINNED) - 1)
        fail($sformatf(
             "%s: APB read in cycle %0d, request taken in %0d",
             what,
             results[check.id].access_cycle,
             take_cycle
             ));

      // The read in s - 1 sees the bit only if s - 1 is f
      expect_read(check.id, offset == 1 ? 32'h8 : 32'h0, {what, ", IRQ_STATUS in s - 1"});
      expect_irq(keeps, what);
      read_expect(A_IRQ_STATUS, keeps ? 32'h8 : 32'h0);
      write_all(A_IRQ_STATUS, 32'h8);
    end
    write_all(A_IRQ_ENABLE, 32'h0);
  endtask

  // CTRL writes served in consecutive cycles, one on each port. Each write gives its own pulses
  // in the cycle after it is served.
  function automatic bit [2:0] requests_of(bit [31:0] data);
    if (data[1]) return 3'b010;
    return {data[2], 1'b0, data[0]};
  endfunction

  task automatic tdr_ctrl_pair(bit apb_first, bit [31:0] apb_data, bit [31:0] tdr_data);
    xfer_t write;
    longint unsigned apb_cycle;
    longint unsigned tdr_cycle;
    bit [2:0] expected[longint unsigned];
    string what;
    what = $sformatf(
        "CTRL 0x%0h on APB %s CTRL 0x%0h on the TDR",
        apb_data,
        apb_first ? "before" : "after",
        tdr_data
    );
    wait_apb_idle();
    if (!apb_first) take_apb.push_back(make_xfer(1'b0, A_ID, 32'h0));
    write = make_xfer(1'b1, A_CTRL, apb_data);
    take_apb.push_back(write);
    for (int b = 0; b < NUM_BUILDS; b++) request_log[b].delete();
    take_pinned = 1'b1;
    tdr_write(A_CTRL, tdr_data, what);
    take_pinned = 1'b0;
    wait_result(write.id);
    wait_cycles(2);

    tdr_cycle = take_cycle + 64'(TDR_SERVE_PINNED);
    apb_cycle = apb_first ? tdr_cycle - 1 : tdr_cycle + 1;
    if (results[write.id].access_cycle != apb_cycle)
      fail($sformatf(
           "%s: APB write in cycle %0d, expected %0d",
           what,
           results[write.id].access_cycle,
           apb_cycle
           ));
    expected[apb_cycle+1] = requests_of(apb_data);
    expected[tdr_cycle+1] = requests_of(tdr_data);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      foreach (request_log[b][c]) begin
        if (!expected.exists(c) || request_log[b][c] !== expected[c])
          fail($sformatf(
               "build %0d %s: {apply, abort, start} %b in cycle %0d", b, what, request_log[b][c], c
               ));
      end
      foreach (expected[c]) begin
        if (!request_log[b].exists(c))
          fail($sformatf("build %0d %s: no pulse in cycle %0d, expected %b", b, what, c, expected[c]
               ));
      end
    end
  endtask

  task automatic test_tdr_ctrl_pairs();
    $display("test: CTRL writes served in consecutive cycles on the two ports");
    tdr_ctrl_pair(1'b1, 32'h1, 32'h4);
    tdr_ctrl_pair(1'b0, 32'h1, 32'h4);
    tdr_ctrl_pair(1'b1, 32'h1, 32'h1);
    tdr_ctrl_pair(1'b0, 32'h2, 32'h5);
    tdr_ctrl_pair(1'b1, 32'h7, 32'h2);
  endtask

  // Hand the TCK side back to reset for the random phase
  task automatic tdr_release();
    // TDO is the last word's bit 0 until TRST, so reset the TCK side before the noise starts
    trst_n = 1'b0;
    tck_idle(2);
    tap_owned = 1'b0;
    wait_cycles(2);
    $display("TDR: %0d accesses, %0d in APB bursts", cov_tdr_access, cov_tdr_meet);
  endtask

  // Random traffic against the models
  task automatic test_random();
    $display("test: random traffic, %0d cycles", RANDOM_CYCLES);
    random_standin = 1'b1;
    random_apb = 1'b1;
    random_reset = 1'b1;
    repeat (RANDOM_CYCLES) @(posedge clk);
    random_apb   = 1'b0;
    random_reset = 1'b0;
    while (apb_queue.size() > 0 || apb_state != APB_IDLE) @(posedge clk);
    random_standin = 1'b0;
    wait_cycles(4);
    $display("random: %0d accesses, %0d slave errors, %0d locked, %0d checkpoint refused",
             cov_access, cov_slverr, cov_locked, cov_ckpt_refused);
    $display("random: %0d torn-word checks, %0d first accesses after reset, %0d resets in transfer",
             cov_hi_after_change, cov_first_access_after_reset, cov_reset_in_transfer);
    $display("random: %0d INTERVAL clears in the cycle in which the bit first reads 1",
             cov_interval_meet);
    if (cov_access < 10000 || cov_slverr < 500 || cov_locked < 100 || cov_ckpt_refused < 100 ||
        cov_hi_after_change < 100 || cov_first_access_after_reset < 3 ||
        cov_reset_in_transfer < 10 || cov_irq_high < 100 || cov_ckpt_read < 500 ||
        cov_interval_meet < 10)
      fail("random phase did not reach its coverage goals");
  endtask

  initial begin
    longint unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng_state = 64'h9e37_79b9_7f4a_7c15 ^ 64'(seed);
    for (int b = 0; b < NUM_BUILDS; b++) begin
      models[b] =
          new((b % 2) == 1, ((b / 2) % 2) == 1, ((b / 4) % 2) == 1, 1 + (b % 4), 4 - (b % 4));
    end
    standin = '{default: '0};
    port_in = '{default: '0};
    rst_top_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    trst_n = 1'b0;
    tck = 1'b0;
    #1 tck = 1'b1;
    #1 tck = 1'b0;
    reset_request = 5;
    models_ready  = 1'b1;
    while (reset_request > 0) @(posedge clk);
    wait_cycles(3);

    test_header();
    test_reset_values();
    test_access_types();
    test_ctrl();
    test_irq();
    test_interval_clear();
    test_cfg_locked();
    test_checkpoint();
    test_coherent();
    test_copy();
    test_reset();
    test_tdr_access();
    test_tdr_coherent();
    test_tdr_meet();
    test_tdr_interval_clear();
    test_tdr_ctrl_pairs();
    tdr_release();
    test_random();

    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
