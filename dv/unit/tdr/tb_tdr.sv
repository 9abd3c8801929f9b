// Unit test of the test data register and its crossing, through the register block
module tb_tdr;

  import pl_lbist_pkg::*;
  import tb_regs_model_pkg::*;

  // Clocks: i_clk at 320 MHz, TCK near 40 MHz with a slow drift and random pauses
  localparam int unsigned CLK_HALF_PS = 1562;
  localparam int unsigned TCK_HALF_PS = 12503;
  localparam int unsigned TIMEOUT_CYCLES = 3_000_000;

  // Test data register word
  localparam int unsigned TDR_W = 47;
  localparam bit [1:0] OP_NOP = 2'd0;
  localparam bit [1:0] OP_READ = 2'd1;
  localparam bit [1:0] OP_WRITE = 2'd2;
  localparam bit [1:0] OP_NOP3 = 2'd3;

  // Run-Test/Idle cycles after Update-DR that the specification says report done
  localparam int unsigned SPEC_RTI = 1;
  localparam int unsigned MAX_RTI = 6;

  // TAP instruction register
  localparam int unsigned IR_W = 4;
  localparam bit [IR_W-1:0] IR_LBIST = 4'b1010;
  localparam bit [IR_W-1:0] IR_BYPASS = 4'b1111;

  typedef enum int {
    TLR,
    RTI,
    SEL_DR,
    CAP_DR,
    SH_DR,
    EX1_DR,
    PAU_DR,
    EX2_DR,
    UPD_DR,
    SEL_IR,
    CAP_IR,
    SH_IR,
    EX1_IR,
    PAU_IR,
    EX2_IR,
    UPD_IR
  } tap_state_e;

  // One request word as the tester shifts it
  typedef struct {
    bit [1:0]  op;
    bit        tag;
    bit [11:0] addr;
    bit [31:0] data;
  } request_t;

  // Response fields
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

  // Register file access seen by the model, in cycle order
  typedef struct {
    bit              write;
    bit [11:0]       addr;
    bit [31:0]       wdata;
    bit              err;
    bit              known;
    bit [31:0]       rdata;
    longint unsigned cycle;
  } access_t;

  // Sequencer stand-in
  typedef struct {
    bit        busy;
    bit        checking;
    bit        apply_pending;
    bit [63:0] run_cycles;
    bit [63:0] misr;
    bit        sig_valid;
    bit [4:0]  sig_index;
    bit [63:0] sig_value;
  } standin_t;

  // Clocks and resets
  logic clk = 1'b0;
  logic tck = 1'b0;
  logic rst_top_n;
  logic rst_n;
  logic trst_n;

  // i_clk can be stopped low, which holds a TDR request pending
  bit   clk_run = 1'b1;
  always begin
    #(CLK_HALF_PS * 1ps);
    if (clk_run || clk) clk = ~clk;
  end

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (clk),
      .i_rst_n(rst_top_n),
      .o_rst_n(rst_n)
  );

  // TAP controller model
  tap_state_e tap_state;
  logic tms;
  logic tdi;
  logic tap_tdo;
  logic [IR_W-1:0] ir_shift;
  logic [IR_W-1:0] ir;
  logic bypass_r;
  logic tdr_select;
  logic tdr_capture;
  logic tdr_shift;
  logic tdr_update;
  logic dut_tdo;

  function automatic tap_state_e tap_next(tap_state_e state, logic mode);
    case (state)
      TLR: return mode ? TLR : RTI;
      RTI: return mode ? SEL_DR : RTI;
      SEL_DR: return mode ? SEL_IR : CAP_DR;
      CAP_DR: return mode ? EX1_DR : SH_DR;
      SH_DR: return mode ? EX1_DR : SH_DR;
      EX1_DR: return mode ? UPD_DR : PAU_DR;
      PAU_DR: return mode ? EX2_DR : PAU_DR;
      EX2_DR: return mode ? UPD_DR : SH_DR;
      UPD_DR: return mode ? SEL_DR : RTI;
      SEL_IR: return mode ? TLR : CAP_IR;
      CAP_IR: return mode ? EX1_IR : SH_IR;
      SH_IR: return mode ? EX1_IR : SH_IR;
      EX1_IR: return mode ? UPD_IR : PAU_IR;
      PAU_IR: return mode ? EX2_IR : PAU_IR;
      EX2_IR: return mode ? UPD_IR : SH_IR;
      default: return mode ? SEL_DR : RTI;
    endcase
  endfunction

  always @(posedge tck) begin
    tap_state <= tap_next(tap_state, tms);
    if (tap_state == TLR) ir <= IR_BYPASS;
    if (tap_state == CAP_IR) ir_shift <= 4'b0001;
    if (tap_state == SH_IR) ir_shift <= {tdi, ir_shift[IR_W-1:1]};
    if (tap_state == UPD_IR) ir <= ir_shift;
    if (tap_state == CAP_DR) bypass_r <= 1'b0;
    if (tap_state == SH_DR) bypass_r <= tdi;
  end

  // TDO leaves the TAP on the falling edge
  always @(negedge tck) begin
    if (tap_state == SH_DR) tap_tdo <= (ir == IR_LBIST) ? dut_tdo : bypass_r;
    else if (tap_state == SH_IR) tap_tdo <= ir_shift[0];
  end

  assign tdr_select  = ir == IR_LBIST;
  assign tdr_capture = tap_state == CAP_DR;
  assign tdr_shift   = tap_state == SH_DR;
  assign tdr_update  = tap_state == UPD_DR;

  // APB and stand-in ports
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  standin_t port_in;
  run_cfg_t staged_run;
  pat_cfg_t staged_pat;
  run_cfg_t active_run;
  pat_cfg_t active_pat;
  sched_t active_sched;
  logic start_req;
  logic abort_req;
  logic apply_req;
  logic test_mode;
  logic [63:0] ckpt_rd_data;
  logic irq;

  pl_lbist_regs u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (4'hf),
      .i_pprot           (3'd0),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .i_tck             (tck),
      .i_trst_n          (trst_n),
      .i_tdr_select      (tdr_select),
      .i_tdr_capture     (tdr_capture),
      .i_tdr_shift       (tdr_shift),
      .i_tdr_update      (tdr_update),
      .i_tdi             (tdi),
      .o_tdo             (dut_tdo),
      .o_staged_run      (staged_run),
      .o_staged_pat      (staged_pat),
      .i_staged_sched    ('0),
      .i_copy_run        (1'b0),
      .i_copy_pat        (1'b0),
      .o_active_run      (active_run),
      .o_active_pat      (active_pat),
      .o_active_sched    (active_sched),
      .o_start_req       (start_req),
      .o_abort_req       (abort_req),
      .o_apply_req       (apply_req),
      .o_test_mode       (test_mode),
      .i_busy            (port_in.busy),
      .i_checking        (port_in.checking),
      .i_apply_pending   (port_in.apply_pending),
      .i_done            (1'b0),
      .i_pass            (1'b0),
      .i_fail            (1'b0),
      .i_aborted         (1'b0),
      .i_err_valid       (1'b0),
      .i_err_code        (ERR_NONE),
      .i_run_cycles      (port_in.run_cycles),
      .i_pattern_index   ('0),
      .i_fail_count      ('0),
      .i_first_fail      ('0),
      .i_first_fail_valid(1'b0),
      .i_tm_active       (1'b0),
      .i_tm_ready        (1'b0),
      .i_misr            (port_in.misr),
      .i_sig_valid       (port_in.sig_valid),
      .i_sig_index       (port_in.sig_index),
      .i_sig_value       (port_in.sig_value),
      .i_ckpt_rd_en      (1'b0),
      .i_ckpt_rd_addr    ('0),
      .o_ckpt_rd_data    (ckpt_rd_data),
      .o_irq             (irq)
  );

  // Test state
  regs_model model;
  standin_t standin;
  longint unsigned cycle = 0;
  int errors = 0;
  bit models_ready = 1'b0;
  bit [63:0] rng_state = 64'h2545_f491_4f6c_dd1d;

  // Clock-side reset control, in cycles of the top-level reset input
  int reset_request = 0;
  longint unsigned last_release_edge = 0;

  // Holding registers of the TDR port in the model
  bit [31:0] tdr_hold_sig;
  bit [31:0] tdr_hold_misr;
  bit [31:0] tdr_hold_cycles;

  // Access logs
  access_t tdr_log[$];
  longint unsigned start_pulses = 0;
  longint unsigned tdr_arrival_cycle = 0;
  bit tdr_valid_before = 1'b0;
  int cov_tdr_after_apb = 0;
  int cov_tdr_ckpt_read = 0;
  int cov_apb_access = 0;
  int cov_tdr_forward = 0;
  int cov_apb_forward = 0;
  int cov_reset_done = 0;
  int cov_reset_dropped = 0;

  // Values of the 64-bit counters seen in each cycle, for the coherence checks
  bit seen_cycles[bit [63:0]];
  bit seen_misr[bit [63:0]];

  // APB master
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
  } apb_xfer_t;

  typedef enum int {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS
  } apb_state_e;

  apb_xfer_t apb_queue[$];
  apb_state_e apb_state = APB_IDLE;
  apb_xfer_t apb_current;
  bit apb_completes = 1'b0;
  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_MIXED,
    TRAFFIC_CKPT_READS,
    TRAFFIC_HAMMER
  } traffic_e;

  traffic_e apb_traffic = TRAFFIC_OFF;
  int unsigned hammer_count = 0;
  bit [11:0] hammer_addr = A_CFG_PATTERNS;
  bit hammer_write = 1'b1;
  int apb_done_count = 0;
  bit [31:0] apb_last_rdata;
  bit apb_last_err;
  longint unsigned apb_access_cycle;

  function automatic bit [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic void fail(string message);
    errors++;
    $display("ERROR %0t cycle %0d: %s", $time, cycle, message);
    if (errors > 20) $fatal(1, "TEST FAILED: too many errors");
  endfunction

  // Background APB traffic. Writes go only to registers that no directed check reads back.
  function automatic apb_xfer_t random_apb();
    apb_xfer_t   x;
    int unsigned pick;
    pick = rand_below(100);
    x.write = 1'b0;
    x.data = 32'(rand64());
    case (apb_traffic)
      TRAFFIC_CKPT_READS: x.addr = 12'h100 + 12'(rand_below(64) * 4);
      TRAFFIC_HAMMER: begin
        hammer_count++;
        x.write = hammer_write;
        x.addr  = hammer_addr;
        x.data  = 32'h00b0_0000 | 32'(hammer_count);
      end
      default: begin
        if (pick < 30) begin
          x.addr  = 12'h100 + 12'(rand_below(64) * 4);
          x.write = rand_below(3) == 0;
        end else if (pick < 70) begin
          x.addr = 12'(rand_below(32) * 4);
        end else if (pick < 90) begin
          x.addr  = rand_below(2) == 0 ? A_CFG_MODE : A_CFG_DOMAIN;
          x.write = 1'b1;
        end else begin
          x.addr = 12'(rand64());
        end
      end
    endcase
    return x;
  endfunction

  // Drive APB and the stand-in for the cycle that has just begun
  task automatic drive_cycle();
    if (reset_request > 0) begin
      rst_top_n <= 1'b0;
      reset_request--;
    end else begin
      rst_top_n <= 1'b1;
    end

    if (apb_state == APB_ACCESS && apb_completes) apb_state = APB_IDLE;
    case (apb_state)
      APB_IDLE: begin
        if (apb_traffic != TRAFFIC_OFF && apb_queue.size() == 0) apb_queue.push_back(random_apb());
        if (apb_queue.size() > 0) begin
          apb_current = apb_queue.pop_front();
          apb_state   = APB_SETUP;
        end
      end
      APB_SETUP: apb_state = APB_ACCESS;
      default:   ;
    endcase
    psel <= apb_state != APB_IDLE;
    penable <= apb_state == APB_ACCESS;
    pwrite <= apb_current.write;
    paddr <= apb_current.addr;
    pwdata <= apb_current.data;

    port_in <= rst_n ? standin : '{default: '0};
    standin.sig_valid = 1'b0;

    // Counters move every cycle, with carries into the high word
    standin.run_cycles += 64'h0000_0000_2000_0001;
    standin.misr = {standin.misr[62:0], standin.misr[63]} ^ 64'h0000_0001_8000_0000;
  endtask

  // Model inputs of this cycle, with either the APB access or the TDR access
  function automatic cycle_in_t sample_inputs(bit tdr);
    cycle_in_t x;
    x = '{default: '0};
    x.rst_top_n = rst_top_n;
    x.psel = tdr ? 1'b1 : psel;
    x.penable = tdr ? 1'b1 : penable;
    x.pwrite = tdr ? u_dut.tdr_write : pwrite;
    x.paddr = tdr ? u_dut.tdr_addr : paddr;
    x.pwdata = tdr ? u_dut.tdr_wdata : pwdata;
    x.busy = port_in.busy;
    x.checking = port_in.checking;
    x.apply_pending = port_in.apply_pending;
    x.run_cycles = port_in.run_cycles;
    x.misr = port_in.misr;
    x.sig_valid = port_in.sig_valid;
    x.sig_index = port_in.sig_index;
    x.sig_value = port_in.sig_value;
    return x;
  endfunction

  function automatic void swap_holds();
    bit [31:0] value;
    value = model.hold_sig;
    model.hold_sig = tdr_hold_sig;
    tdr_hold_sig = value;
    value = model.hold_misr;
    model.hold_misr = tdr_hold_misr;
    tdr_hold_misr = value;
    value = model.hold_cycles;
    model.hold_cycles = tdr_hold_cycles;
    tdr_hold_cycles = value;
  endfunction

  // Compare the block with the model, then advance the model
  task automatic check_cycle();
    cycle_in_t x;
    expect_t e;
    bit apb_access;
    bit tdr_access;
    access_t a;

    apb_access = psel && penable && pready;
    tdr_access = u_dut.tdr_go;
    if (apb_access && tdr_access) fail("APB and TDR access in one cycle");

    // Arrival of a TDR request at the register file and its slot
    if (u_dut.tdr_valid && !tdr_valid_before) tdr_arrival_cycle = cycle;
    tdr_valid_before = u_dut.tdr_valid;
    if (tdr_access && u_dut.u_ckpt.tdr_fwd_r) cov_tdr_forward++;
    if (apb_access && u_dut.u_ckpt.apb_fwd_r) cov_apb_forward++;
    if (tdr_access) begin
      if (cycle - tdr_arrival_cycle > 2)
        fail($sformatf("TDR access %0d cycles after its arrival", cycle - tdr_arrival_cycle));
      if (cycle != tdr_arrival_cycle) cov_tdr_after_apb++;
    end

    x = sample_inputs(tdr_access);
    if (tdr_access) swap_holds();
    e = model.predict(x);

    if (pready !== e.pready) fail($sformatf("pready %b, expected %b", pready, e.pready));
    if (apb_access) begin
      cov_apb_access++;
      if (pslverr !== e.pslverr)
        fail($sformatf("APB 0x%03h pslverr %b, expected %b", paddr, pslverr, e.pslverr));
      if (e.rdata_known && prdata !== e.rdata)
        fail($sformatf("APB read 0x%03h data 0x%08h, expected 0x%08h", paddr, prdata, e.rdata));
      apb_last_rdata = prdata;
      apb_last_err = pslverr;
      apb_access_cycle = cycle;
    end else if (prdata !== '0 || pslverr !== 1'b0) begin
      fail("APB response outside an access phase");
    end
    if (tdr_access) begin
      a.write = x.pwrite;
      a.addr  = x.paddr;
      a.wdata = x.pwdata;
      a.err   = e.pslverr;
      a.known = e.rdata_known || x.pwrite;
      a.rdata = x.pwrite ? 32'h0 : e.rdata;
      a.cycle = cycle;
      tdr_log.push_back(a);
      if (!x.pwrite && kind_of(x.paddr) == KIND_CHECKPOINT) cov_tdr_ckpt_read++;
    end

    if (start_req !== e.start_req || abort_req !== e.abort_req || apply_req !== e.apply_req)
      fail($sformatf(
           "requests %b %b %b, expected %b %b %b",
           start_req,
           abort_req,
           apply_req,
           e.start_req,
           e.abort_req,
           e.apply_req
           ));
    if (start_req) start_pulses++;
    if (test_mode !== e.test_mode) fail("test mode output");
    if (irq !== e.irq) fail("irq output");
    if (staged_run !== e.staged_run || staged_pat !== e.staged_pat)
      fail("staged configuration outputs");

    apb_completes = apb_state == APB_ACCESS && pready;
    if (apb_completes) apb_done_count++;

    seen_cycles[port_in.run_cycles] = 1'b1;
    seen_misr[port_in.misr] = 1'b1;

    model.step(x);
    if (tdr_access) swap_holds();
    if (!x.rst_top_n) begin
      last_release_edge = cycle + 2;
      tdr_hold_sig = '0;
      tdr_hold_misr = '0;
      tdr_hold_cycles = '0;
    end
  endtask

  // Cycle loop
  initial begin
    wait (models_ready);
    forever begin
      @(posedge clk);
      cycle++;
      #(100ps);
      drive_cycle();
      #(2700ps);
      check_cycle();
      if (cycle > 64'(TIMEOUT_CYCLES)) $fatal(1, "TEST FAILED: time-out");
    end
  end

  // Tester side of the TAP: TMS and TDI change after the falling edge, TDO is sampled before the
  // rising edge
  int unsigned tck_half_ps = TCK_HALF_PS;
  longint unsigned tck_count = 0;

  task automatic tck_cycle(bit mode, bit data_in, output bit data_out);
    tms = mode;
    tdi = data_in;
    #(tck_half_ps * 1ps);
    data_out = tap_tdo;
    tck = 1'b1;
    tck_count++;
    #(tck_half_ps * 1ps);
    tck = 1'b0;
  endtask

  task automatic tck_idle(int unsigned count, bit mode = 1'b0);
    bit unused;
    repeat (count) tck_cycle(mode, 1'b0, unused);
  endtask

  // Stop TCK low for a while, which moves its phase against i_clk
  task automatic tck_pause(int unsigned ps);
    #(ps * 1ps);
  endtask

  task automatic tap_reset();
    tck_idle(5, 1'b1);
    tck_idle(1, 1'b0);
  endtask

  // From Run-Test/Idle through the IR path back to Run-Test/Idle
  task automatic load_ir(bit [IR_W-1:0] instruction);
    bit unused;
    tck_idle(2, 1'b1);
    tck_idle(2, 1'b0);
    for (int i = 0; i < IR_W; i++) tck_cycle(i == IR_W - 1, instruction[i], unused);
    tck_idle(1, 1'b1);
    tck_idle(1, 1'b0);
  endtask

  // Capture, shift the request in and the response out, and update. The scan starts in
  // Run-Test/Idle, or in Select-DR-Scan after a shortest path. It ends with rti cycles in
  // Run-Test/Idle, or with rti = 0 in Select-DR-Scan.
  typedef enum int {
    AT_IDLE,
    AT_SELECT,
    AT_CAPTURE
  } tap_entry_e;

  tap_entry_e tap_entry = AT_IDLE;

  function automatic bit [TDR_W-1:0] pack(request_t r);
    return {r.data, r.addr, r.tag, r.op};
  endfunction

  function automatic response_t unpack(bit [TDR_W-1:0] word);
    response_t r;
    r.done = word[0];
    r.error = word[1];
    r.busy = word[2];
    r.overrun = word[3];
    r.clk_reset = word[4];
    r.tag = word[5];
    r.zero = word[14:6];
    r.rdata = word[46:15];
    return r;
  endfunction

  task automatic scan_dr(request_t request, int unsigned rti, output response_t response);
    bit [TDR_W-1:0] word_in;
    bit [TDR_W-1:0] word_out;
    bit unused;
    word_in = pack(request);
    if (request.op == OP_READ || request.op == OP_WRITE) log_index_at_issue = tdr_log.size();
    if (tap_entry == AT_IDLE) tck_cycle(1'b1, 1'b0, unused);
    if (tap_entry != AT_CAPTURE) tck_cycle(1'b0, 1'b0, unused);
    tck_cycle(1'b0, 1'b0, unused);
    for (int i = 0; i < TDR_W; i++) tck_cycle(i == TDR_W - 1, word_in[i], word_out[i]);
    tck_cycle(1'b1, 1'b0, unused);
    tck_cycle(rti == 0, 1'b0, unused);
    if (rti > 1) tck_idle(rti - 1);
    tap_entry = rti == 0 ? AT_SELECT : AT_IDLE;
    response  = unpack(word_out);
    if (ir == IR_LBIST && response.zero != '0) fail("response bits 14:6 not zero");
  endtask

  // Scoreboard of the TCK side
  request_t last_request;
  bit request_open = 1'b0;
  int log_index_at_issue = 0;

  function automatic request_t make_request(bit [1:0] op, bit [11:0] addr, bit [31:0] data);
    request_t r;
    r.op   = op;
    r.tag  = 1'(rand64());
    r.addr = addr;
    r.data = data;
    return r;
  endfunction

  // Accesses that match the open request since it was issued
  function automatic int accesses_of(request_t r, output access_t found);
    int count = 0;
    for (int i = log_index_at_issue; i < tdr_log.size(); i++) begin
      if (tdr_log[i].write == (r.op == OP_WRITE) && tdr_log[i].addr == r.addr &&
          (!tdr_log[i].write || tdr_log[i].wdata == r.data)) begin
        count++;
        found = tdr_log[i];
      end
    end
    return count;
  endfunction

  // Check a response against the open request. A clock-side reset may have dropped it.
  task automatic check_response(response_t rsp, bit reset_possible, string what);
    access_t a;
    int count;
    if (!request_open) begin
      if (rsp.done || rsp.busy) fail($sformatf("%s: done or busy with no request", what));
      return;
    end
    count = accesses_of(last_request, a);
    if (count > 1) fail($sformatf("%s: request ran %0d times", what, count));
    if (rsp.done) begin
      if (rsp.busy) fail($sformatf("%s: done and busy together", what));
      if (count != 1) fail($sformatf("%s: done without an access", what));
      if (rsp.tag != last_request.tag) fail($sformatf("%s: tag %b", what, rsp.tag));
      if (count == 1 && rsp.error != a.err)
        fail($sformatf("%s: error %b, expected %b", what, rsp.error, a.err));
      if (count == 1 && a.known && rsp.rdata != a.rdata)
        fail($sformatf("%s: data 0x%08h, expected 0x%08h", what, rsp.rdata, a.rdata));
      request_open = 1'b0;
    end else begin
      if (rsp.error || rsp.tag || rsp.rdata != '0)
        fail($sformatf("%s: answer fields without done", what));
      if (!rsp.busy) begin
        if (!reset_possible || !rsp.clk_reset)
          fail($sformatf("%s: request neither done nor busy", what));
        request_open = 1'b0;
      end
    end
  endtask

  // One access with a given number of Run-Test/Idle cycles, polled until it is answered
  task automatic tdr_access(bit [1:0] op, bit [11:0] addr, bit [31:0] data, int unsigned rti,
                            output response_t rsp, input int unsigned max_polls = 8);
    response_t first;
    request_t  poll;
    last_request = make_request(op, addr, data);
    scan_dr(last_request, rti, first);
    check_response(first, 1'b0, "capture before the request");
    request_open = 1'b1;
    poll = make_request(OP_NOP, 12'(rand64()), 32'(rand64()));
    for (int i = 0; i < max_polls; i++) begin
      scan_dr(poll, rti, rsp);
      check_response(rsp, 1'b0, "poll");
      if (!request_open) return;
    end
    fail($sformatf("no answer after %0d polls", max_polls));
    request_open = 1'b0;
  endtask

  task automatic tdr_read_expect(bit [11:0] addr, bit [31:0] value, bit expect_err = 1'b0);
    response_t rsp;
    tdr_access(OP_READ, addr, 32'h0, SPEC_RTI, rsp);
    if (rsp.rdata != value || rsp.error != expect_err)
      fail($sformatf(
           "TDR read 0x%03h: 0x%08h err %b, expected 0x%08h err %b",
           addr,
           rsp.rdata,
           rsp.error,
           value,
           expect_err
           ));
  endtask

  task automatic tdr_write(bit [11:0] addr, bit [31:0] value, bit expect_err = 1'b0);
    response_t rsp;
    tdr_access(OP_WRITE, addr, value, SPEC_RTI, rsp);
    if (rsp.error != expect_err)
      fail($sformatf("TDR write 0x%03h: err %b, expected %b", addr, rsp.error, expect_err));
  endtask

  // APB helpers, checked by the cycle model
  task automatic apb(bit write, bit [11:0] addr, bit [31:0] data);
    int target;
    apb_xfer_t x;
    x.write = write;
    x.addr = addr;
    x.data = data;
    target = apb_done_count + apb_queue.size() + ((apb_state == APB_IDLE || apb_completes) ? 1 : 2);
    apb_queue.push_back(x);
    while (apb_done_count < target) @(posedge clk);
    #(3000ps);
  endtask

  task automatic apb_read_expect(bit [11:0] addr, bit [31:0] value);
    apb(1'b0, addr, 32'h0);
    if (apb_last_rdata != value)
      fail($sformatf("APB read 0x%03h: 0x%08h, expected 0x%08h", addr, apb_last_rdata, value));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(3000ps);
  endtask

  // First capture reports the power-on reset of the clock side, the second one does not
  task automatic test_power_on();
    response_t rsp;
    request_t  poll;
    $display("test: power-on flags");
    poll = make_request(OP_NOP, 12'h0, 32'h0);
    scan_dr(poll, 2, rsp);
    if (!rsp.clk_reset || rsp.done || rsp.busy || rsp.overrun)
      fail("first capture after power-on: clock-side reset flag expected alone");
    scan_dr(poll, 2, rsp);
    if (rsp.clk_reset || rsp.done || rsp.busy || rsp.overrun)
      fail("second capture after power-on: flags not clear");
  endtask

  // Reads and writes of every kind of register
  task automatic test_access_types();
    $display("test: register access through the TDR");
    tdr_read_expect(A_ID, 32'h504c_4253);
    tdr_read_expect(A_CAPABILITY, model.capability());
    if (model.capability() != 32'h2004_220f) fail("model capability value");
    tdr_read_expect(A_CFG_CHAIN, 32'h100);
    tdr_write(A_CFG_CHAIN, 32'hffff_ff37);
    tdr_read_expect(A_CFG_CHAIN, 32'h137);
    apb_read_expect(A_CFG_CHAIN, 32'h137);
    apb(1'b1, A_CFG_SEED_HI, 32'h1234_5678);
    tdr_read_expect(A_CFG_SEED_HI, 32'h1234_5678);
    tdr_write(A_ID, 32'h0, 1'b1);
    tdr_read_expect(A_ID, 32'h504c_4253);
    tdr_read_expect(12'h03c, 32'h0, 1'b1);
    tdr_write(12'h080, 32'h1, 1'b1);
    tdr_read_expect(12'h006, 32'h0, 1'b1);
    tdr_write(A_TEST_MODE, 32'h1);
    if (test_mode !== 1'b1) fail("test mode not set by the TDR");
    tdr_write(A_TEST_MODE, 32'h0);
    tdr_write(A_IRQ_ENABLE, 32'hf);
    tdr_read_expect(A_IRQ_ENABLE, 32'hf);
    tdr_write(A_IRQ_ENABLE, 32'h0);

    // Op 3 is a no-op too
    begin
      response_t rsp;
      request_t  r;
      r = make_request(OP_NOP3, A_CFG_CHAIN, 32'h55);
      scan_dr(r, SPEC_RTI, rsp);
      scan_dr(r, SPEC_RTI, rsp);
      if (rsp.done || rsp.busy) fail("op 3 started an access");
      apb_read_expect(A_CFG_CHAIN, 32'h137);
    end

    // Staged write while CHECKING
    standin.checking = 1'b1;
    tdr_write(A_CFG_PATTERNS, 32'h99, 1'b1);
    standin.checking = 1'b0;
    apb_read_expect(A_ERROR, 32'h04);
    tdr_read_expect(A_IRQ_STATUS, 32'h2);
    tdr_write(A_IRQ_STATUS, 32'h2);
    tdr_read_expect(A_ERROR, 32'h0);
    tdr_read_expect(A_CFG_PATTERNS, 32'h1);

    // Checkpoint table through both ports, with writes refused while BUSY
    for (int k = 0; k < 4; k++) begin
      tdr_write(A_CHECKPOINT + 12'(8 * k), 32'hc0de_0000 | 32'(k));
      apb(1'b1, A_CHECKPOINT + 12'(8 * k) + 12'h4, 32'hbeef_0000 | 32'(k));
    end
    for (int k = 0; k < 4; k++) begin
      tdr_read_expect(A_CHECKPOINT + 12'(8 * k) + 12'h4, 32'hbeef_0000 | 32'(k));
      apb_read_expect(A_CHECKPOINT + 12'(8 * k), 32'hc0de_0000 | 32'(k));
    end
    standin.busy = 1'b1;
    tdr_write(A_CHECKPOINT, 32'h5555_5555, 1'b1);
    standin.busy = 1'b0;
    tdr_read_expect(A_CHECKPOINT, 32'hc0de_0000);
  endtask

  // The shortest TAP path reports busy, and Run-Test/Idle cycles buy a done result
  task automatic test_round_trip();
    int done_count[MAX_RTI+1];
    int trials[MAX_RTI+1];
    int guaranteed;
    response_t first;
    response_t rsp;
    request_t poll;
    $display("test: round trip against Run-Test/Idle cycles");
    for (int n = 0; n <= MAX_RTI; n++) begin
      done_count[n] = 0;
      trials[n] = 0;
    end
    for (int t = 0; t < 1400; t++) begin
      int unsigned n;
      bit [11:0] addr;
      n = t % (MAX_RTI + 1);
      addr = (t % 3 == 0) ? A_CHECKPOINT + 12'(rand_below(64) * 4) : 12'(rand_below(32) * 4);
      apb_traffic = (t % 5 == 0) ? TRAFFIC_CKPT_READS : TRAFFIC_MIXED;
      tck_pause(rand_below(2 * CLK_HALF_PS * 8));
      last_request = make_request(OP_READ, addr, 32'h0);
      scan_dr(last_request, n, first);
      check_response(first, 1'b0, "capture before the request");
      request_open = 1'b1;
      poll = make_request(OP_NOP, 12'(rand64()), 32'(rand64()));
      scan_dr(poll, 2, rsp);
      check_response(rsp, 1'b0, "first capture after the request");
      trials[n]++;
      if (rsp.done) done_count[n]++;
      if (n == 0 && !rsp.busy) fail("shortest path did not report busy");
      if (n >= SPEC_RTI && !rsp.done)
        fail($sformatf("%0d Run-Test/Idle cycles did not report done", n));
      while (request_open) begin
        scan_dr(poll, 2, rsp);
        check_response(rsp, 1'b0, "poll");
      end
    end
    apb_traffic = TRAFFIC_OFF;
    guaranteed  = -1;
    for (int n = MAX_RTI; n >= 0; n--) begin
      $display("round trip: %0d Run-Test/Idle cycles, %0d of %0d captures done", n, done_count[n],
               trials[n]);
      if (done_count[n] == trials[n] && (n == MAX_RTI || guaranteed == n + 1)) guaranteed = n;
    end
    $display("round trip: done guaranteed from %0d Run-Test/Idle cycles (specification %0d)",
             guaranteed, SPEC_RTI);
    if (guaranteed < 0 || guaranteed > int'(SPEC_RTI)) fail("Run-Test/Idle rule not met");
  endtask

  // START through the TDR runs once, also when the word is repeated while it is pending
  task automatic test_start_once();
    response_t rsp;
    longint unsigned pulses_before;
    $display("test: START through the TDR runs once");
    pulses_before = start_pulses;
    tdr_write(A_CTRL, 32'h1);
    wait_cycles(4);
    if (start_pulses - pulses_before != 1) fail("START through the TDR did not pulse once");

    // With i_clk stopped the request stays pending, so the repeated word is dropped
    pulses_before = start_pulses;
    @(negedge clk);
    clk_run = 1'b0;
    last_request = make_request(OP_WRITE, A_CTRL, 32'h1);
    scan_dr(last_request, 0, rsp);
    check_response(rsp, 1'b0, "capture before START");
    request_open = 1'b1;
    scan_dr(last_request, 2, rsp);
    if (!rsp.busy || rsp.done || rsp.overrun) fail("START not busy while i_clk is stopped");
    clk_run = 1'b1;
    scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
    if (!rsp.overrun) fail("overrun not reported");
    check_response(rsp, 1'b0, "capture after the repeated START");
    while (request_open) begin
      scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
      check_response(rsp, 1'b0, "poll after START");
    end
    scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
    if (rsp.overrun || rsp.done || rsp.busy) fail("flags not clear after reporting");
    wait_cycles(20);
    if (start_pulses - pulses_before != 1)
      fail($sformatf("repeated START ran %0d times", start_pulses - pulses_before));
  endtask

  // APB and TDR writes to one register in one cycle
  task automatic test_same_cycle();
    response_t rsp;
    int collisions = 0;
    int rounds = 0;
    $display("test: APB and TDR writes to one register");
    while (collisions < 20 && rounds < 400) begin
      rounds++;
      tck_pause(rand_below(2 * CLK_HALF_PS * 4));
      hammer_addr  = A_CFG_PATTERNS;
      hammer_write = 1'b1;
      apb_traffic  = TRAFFIC_HAMMER;
      tdr_access(OP_WRITE, A_CFG_PATTERNS, 32'h00a0_0000 | 32'(rounds), 2, rsp);
      apb_traffic = TRAFFIC_OFF;
      if (tdr_log[$].cycle != tdr_arrival_cycle) collisions++;
    end
    while (apb_state != APB_IDLE) @(posedge clk);
    wait_cycles(2);
    $display("same register: %0d TDR writes behind an APB access in %0d rounds", collisions,
             rounds);
    if (collisions < 20) fail("too few APB and TDR collisions");
  endtask

  // One checkpoint word written by one port while the other reads it
  task automatic test_ckpt_collisions();
    response_t rsp;
    $display("test: checkpoint reads meeting writes of the other port");
    for (int round = 0; round < 240; round++) begin
      hammer_addr  = A_CHECKPOINT + 12'h40 + 12'(4 * (round % 4));
      hammer_write = round % 2 == 0;
      apb_traffic  = TRAFFIC_HAMMER;
      tck_pause(rand_below(2 * CLK_HALF_PS * 4));
      if (hammer_write) tdr_access(OP_READ, hammer_addr, 32'h0, 2, rsp);
      else tdr_access(OP_WRITE, hammer_addr, 32'h00c0_0000 | 32'(round), 2, rsp);
      apb_traffic = TRAFFIC_OFF;
      while (apb_state != APB_IDLE) @(posedge clk);
    end
    wait_cycles(2);
    $display("checkpoint: %0d forwarded TDR reads, %0d forwarded APB reads", cov_tdr_forward,
             cov_apb_forward);
    if (cov_tdr_forward < 5 || cov_apb_forward < 5) fail("too few forwarded checkpoint reads");
  endtask

  // A clock-side reset started by the TAP model, reset_hook cycles after the Update-DR edge. With
  // reset_end_hook it starts as the TAP leaves Shift-DR and ends near the Update-DR edge.
  int reset_hook = -1;
  int reset_length = 2;
  int reset_end_hook = -1;

  always @(posedge tck) begin
    if (tap_state == UPD_DR && tdr_select && reset_hook >= 0) begin
      automatic int delay = reset_hook;
      reset_hook = -1;
      fork
        begin
          repeat (delay) @(posedge clk);
          #(200ps);
          reset_request = reset_length;
        end
      join_none
    end
    if (tap_state == SH_DR && tms && tdr_select && reset_end_hook >= 0) begin
      reset_request  = reset_end_hook;
      reset_end_hook = -1;
    end
  end

  // Poll until the clock-side reset has been reported, then until the flag is clear
  task automatic expect_clk_reset_report(response_t last);
    response_t rsp;
    bit seen;
    seen = last.clk_reset;
    rsp  = last;
    for (int i = 0; i < 6 && !seen; i++) begin
      scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
      check_response(rsp, 1'b1, "capture after the clock reset");
      seen = rsp.clk_reset;
    end
    if (!seen) fail("clock-side reset not reported");
    for (int i = 0; i < 6 && rsp.clk_reset; i++) begin
      scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
      check_response(rsp, 1'b1, "capture after the reset report");
    end
    if (rsp.clk_reset || rsp.busy || rsp.done) fail("flags not clear after the reset report");
  endtask

  // Two-cycle i_clk reset right after a TDR request, at several offsets
  task automatic test_clk_reset_after_request();
    response_t rsp;
    longint unsigned pulses_before;
    $display("test: i_clk reset right after a TDR request");
    for (int round = 0; round < 64; round++) begin
      int offset;
      offset = round < 24 ? round : rand_below(8);
      pulses_before = start_pulses;
      apb(1'b1, A_TEST_MODE, 32'h1);
      last_request = make_request(
          OP_WRITE,
          (offset % 2 == 1) ? A_CTRL : A_CFG_PATTERNS,
          (offset % 2 == 1) ? 32'h1 : 32'h1234
      );
      reset_hook = offset;
      reset_length = 2;
      scan_dr(last_request, 0, rsp);
      check_response(rsp, 1'b0, "capture before the request");
      request_open = 1'b1;
      while (request_open) begin
        scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
        check_response(rsp, 1'b1, "capture after the clock reset");
      end
      if (rsp.done) cov_reset_done++;
      else cov_reset_dropped++;
      expect_clk_reset_report(rsp);
      wait_cycles(30);
      if (start_pulses - pulses_before > 1) fail("START ran twice around a clock reset");
      tdr_read_expect(A_CFG_PATTERNS, 32'h1);
      tdr_read_expect(A_TEST_MODE, 32'h0);
    end
  endtask

  // i_clk reset alone under traffic, and accesses right after it
  task automatic test_clk_reset_traffic();
    response_t rsp;
    $display("test: i_clk reset under traffic");
    for (int round = 0; round < 12; round++) begin
      apb_traffic = TRAFFIC_MIXED;
      tdr_write(A_CFG_INTERVAL, 32'h0000_0100 + 32'(round));
      last_request   = make_request(OP_WRITE, A_CFG_CHAIN, 32'h42 + 32'(round));
      reset_end_hook = 4 + round;
      scan_dr(last_request, 0, rsp);
      check_response(rsp, 1'b1, "capture before the request");
      request_open = 1'b1;
      while (request_open) begin
        scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
        check_response(rsp, 1'b1, "capture after the reset");
      end
      expect_clk_reset_report(rsp);
      apb_traffic = TRAFFIC_OFF;
      tdr_read_expect(A_CFG_INTERVAL, 32'h200);
    end
    while (apb_state != APB_IDLE) @(posedge clk);
    wait_cycles(2);

    // An APB transfer waits through the reset and completes in the first ready cycle
    reset_request = 2;
    wait_cycles(1);
    apb(1'b1, A_CFG_PATTERNS, 32'h77);
    if (apb_access_cycle != last_release_edge + 2)
      fail($sformatf(
           "APB access in cycle %0d after release edge %0d", apb_access_cycle, last_release_edge));
    tdr_read_expect(A_CFG_PATTERNS, 32'h77);
  endtask

  // i_trst_n alone: a started request finishes on the clock side and its answer is dropped. The
  // TAP model keeps its state and instruction, so the capture can follow the reset at once.
  task automatic test_tck_reset();
    response_t rsp;
    int count;
    access_t a;
    $display("test: i_trst_n alone under traffic");
    apb_traffic = TRAFFIC_MIXED;
    for (int round = 0; round < 6; round++) begin
      last_request = make_request(OP_WRITE, A_CFG_SEED_LO, 32'h5eed_0000 + 32'(round));
      scan_dr(last_request, 1, rsp);
      request_open = 1'b1;
      trst_n = 1'b0;
      tck_idle(1 + round % 3);

      // Select-DR and Capture-DR in reset, so the first edge after it is the capture
      tck_idle(1, 1'b1);
      tck_idle(1, 1'b0);
      trst_n = 1'b1;
      tap_entry = AT_CAPTURE;
      scan_dr(make_request(OP_NOP, 12'h0, 32'h0), 2, rsp);
      if (rsp.done || rsp.busy || rsp.overrun || rsp.clk_reset)
        fail("first capture after TCK reset not clear");
      wait_cycles(10);
      count = accesses_of(last_request, a);
      if (count != 1) fail($sformatf("started request ran %0d times around TCK reset", count));
      request_open = 1'b0;
      tdr_read_expect(A_CFG_SEED_LO, 32'h5eed_0000 + 32'(round));
    end
    apb_traffic = TRAFFIC_OFF;
  endtask

  // Coherent 64-bit reads through the TDR while the values change
  task automatic test_coherent();
    response_t lo;
    response_t hi;
    bit [31:0] apb_lo;
    bit [63:0] value;
    $display("test: coherent 64-bit reads through the TDR");
    for (int round = 0; round < 40; round++) begin
      tdr_access(OP_READ, A_CYCLES_LO, 32'h0, SPEC_RTI, lo);
      apb(1'b0, A_CYCLES_LO, 32'h0);
      apb_lo = apb_last_rdata;
      tdr_access(OP_READ, A_CYCLES_HI, 32'h0, SPEC_RTI, hi);
      value = {hi.rdata, lo.rdata};
      if (!seen_cycles.exists(value))
        fail($sformatf("CYCLES torn through the TDR: 0x%016h", value));
      apb(1'b0, A_CYCLES_HI, 32'h0);
      value = {apb_last_rdata, apb_lo};
      if (!seen_cycles.exists(value)) fail($sformatf("CYCLES torn through APB: 0x%016h", value));

      tdr_access(OP_READ, A_MISR_LO, 32'h0, SPEC_RTI, lo);
      tdr_access(OP_READ, A_MISR_HI, 32'h0, SPEC_RTI, hi);
      value = {hi.rdata, lo.rdata};
      if (!seen_misr.exists(value)) fail($sformatf("MISR torn through the TDR: 0x%016h", value));

      standin.sig_value = rand64();
      standin.sig_index = 5'(round);
      standin.sig_valid = 1'b1;
      tdr_access(OP_READ, A_SIG_LO, 32'h0, SPEC_RTI, lo);
      standin.sig_value = rand64();
      standin.sig_valid = 1'b1;
      tdr_access(OP_READ, A_SIG_HI, 32'h0, SPEC_RTI, hi);
    end
  endtask

  // BYPASS selected: DR scans do not touch the TDR
  task automatic test_deselected();
    response_t rsp;
    request_t r;
    bit [TDR_W-1:0] word_out;
    bit unused;
    $display("test: TDR not selected");
    load_ir(IR_BYPASS);
    r = make_request(OP_WRITE, A_CFG_CHAIN, 32'h12);
    scan_dr(r, SPEC_RTI, rsp);
    scan_dr(r, SPEC_RTI, rsp);
    load_ir(IR_LBIST);
    tdr_read_expect(A_CFG_CHAIN, 32'h137);
    if (tdr_log.size() == 0) fail("no TDR access logged");
  endtask

  initial begin
    longint unsigned seed;
    if ($value$plusargs("seed=%d", seed)) rng_state ^= 64'(seed);
    model = new(1'b1, 1'b1, 1'b1, 2, 2);
    standin = '{default: '0};
    standin.run_cycles = 64'h0000_0003_8000_0000;
    standin.misr = 64'h0123_4567_89ab_cdef;
    port_in = '{default: '0};
    rst_top_n = 1'b0;
    trst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    tap_state = TLR;
    ir = IR_BYPASS;
    reset_request = 5;
    models_ready = 1'b1;

    // Both sides leave reset, then the TAP selects the register
    tck_idle(3, 1'b1);
    trst_n = 1'b1;
    while (reset_request > 0) @(posedge clk);
    wait_cycles(4);
    tap_reset();
    load_ir(IR_LBIST);

    test_power_on();
    test_access_types();
    test_deselected();
    test_round_trip();
    test_start_once();
    test_same_cycle();
    test_ckpt_collisions();
    test_coherent();
    test_clk_reset_after_request();
    test_clk_reset_traffic();
    test_tck_reset();

    $display("coverage: %0d APB accesses, %0d TDR accesses, %0d behind APB, %0d checkpoint reads",
             cov_apb_access, tdr_log.size(), cov_tdr_after_apb, cov_tdr_ckpt_read);
    $display("coverage: clock reset after a request %0d done, %0d dropped", cov_reset_done,
             cov_reset_dropped);
    if (cov_tdr_after_apb < 20 || cov_tdr_ckpt_read < 100 || cov_reset_done < 2 ||
        cov_reset_dropped < 2)
      fail("coverage goals not reached");
    if (errors != 0) $fatal(1, "TEST FAILED: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
