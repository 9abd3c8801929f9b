// Register block of Passau-LBIST. The APB4 slave has no wait states. We decode the address in the
// setup phase into a registered one-hot select, so the access phase reads and writes straight from
// flops. The test data register is a second requester: its access goes in a cycle without an APB
// access phase (pl_lbist_regs_arb), through the same checks. The staged configuration is copied
// into the active one when the sequencer says so, and the checkpoint table has its own module.
module pl_lbist_regs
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

    // Configuration
    output run_cfg_t o_staged_run,
    output pat_cfg_t o_staged_pat,
    input  sched_t   i_staged_sched,
    input  logic     i_copy_run,
    input  logic     i_copy_pat,
    output run_cfg_t o_active_run,
    output pat_cfg_t o_active_pat,
    output sched_t   o_active_sched,

    // Requests to the sequencer
    output logic o_start_req,
    output logic o_abort_req,
    output logic o_apply_req,
    output logic o_test_mode,

    // Run status from the sequencer and clock controller
    input logic                         i_busy,
    input logic                         i_checking,
    input logic                         i_apply_pending,
    input logic                         i_done,
    input logic                         i_pass,
    input logic                         i_fail,
    input logic                         i_aborted,
    input logic                         i_err_valid,
    input err_code_e                    i_err_code,
    input logic      [     CYCLE_W-1:0] i_run_cycles,
    input logic      [   PATTERN_W-1:0] i_pattern_index,
    input logic      [FAIL_COUNT_W-1:0] i_fail_count,
    input logic      [  CKPT_IDX_W-1:0] i_first_fail,
    input logic                         i_first_fail_valid,
    input logic                         i_tm_active,
    input logic                         i_tm_ready,

    // Signatures
    input logic [MISR_WIDTH-1:0] i_misr,
    input logic                  i_sig_valid,
    input logic [CKPT_IDX_W-1:0] i_sig_index,
    input logic [MISR_WIDTH-1:0] i_sig_value,

    // Checkpoint table read for the compare
    input  logic                  i_ckpt_rd_en,
    input  logic [CKPT_IDX_W-1:0] i_ckpt_rd_addr,
    output logic [MISR_WIDTH-1:0] o_ckpt_rd_data,

    output logic o_irq
);

  localparam bit TDR_PRESENT = 1'b1;

  // Register slots, one per word below 0x080
  localparam int unsigned NUM_SLOTS = 32;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned HALF_W = MISR_WIDTH / 2;

  function automatic int unsigned slot_of(logic [ADDR_W-1:0] address);
    return 32'(address) >> 2;
  endfunction

  localparam int unsigned SLOT_ID = slot_of(REG_ID);
  localparam int unsigned SLOT_CAPABILITY = slot_of(REG_CAPABILITY);
  localparam int unsigned SLOT_CTRL = slot_of(REG_CTRL);
  localparam int unsigned SLOT_TEST_MODE = slot_of(REG_TEST_MODE);
  localparam int unsigned SLOT_STATUS = slot_of(REG_STATUS);
  localparam int unsigned SLOT_ERROR = slot_of(REG_ERROR);
  localparam int unsigned SLOT_IRQ_STATUS = slot_of(REG_IRQ_STATUS);
  localparam int unsigned SLOT_IRQ_ENABLE = slot_of(REG_IRQ_ENABLE);
  localparam int unsigned SLOT_CFG_MODE = slot_of(REG_CFG_MODE);
  localparam int unsigned SLOT_CFG_DOMAIN = slot_of(REG_CFG_DOMAIN);
  localparam int unsigned SLOT_CFG_CHAIN = slot_of(REG_CFG_CHAIN);
  localparam int unsigned SLOT_CFG_PATTERNS = slot_of(REG_CFG_PATTERNS);
  localparam int unsigned SLOT_CFG_INTERVAL = slot_of(REG_CFG_INTERVAL);
  localparam int unsigned SLOT_CFG_SEED_LO = slot_of(REG_CFG_SEED_LO);
  localparam int unsigned SLOT_CFG_SEED_HI = slot_of(REG_CFG_SEED_HI);
  localparam int unsigned SLOT_STATIC_MASK0 = slot_of(REG_STATIC_MASK0);
  localparam int unsigned SLOT_SIG_LO = slot_of(REG_SIG_LO);
  localparam int unsigned SLOT_SIG_HI = slot_of(REG_SIG_HI);
  localparam int unsigned SLOT_MISR_LO = slot_of(REG_MISR_LO);
  localparam int unsigned SLOT_MISR_HI = slot_of(REG_MISR_HI);
  localparam int unsigned SLOT_CYCLES_LO = slot_of(REG_CYCLES_LO);
  localparam int unsigned SLOT_CYCLES_HI = slot_of(REG_CYCLES_HI);
  localparam int unsigned SLOT_PATTERN = slot_of(REG_PATTERN);
  localparam int unsigned SLOT_RESULT = slot_of(REG_RESULT);

  localparam logic [NUM_SLOTS-1:0] SLOT_STAGED =
      (NUM_SLOTS'(1) << SLOT_CFG_MODE) |
      (NUM_SLOTS'(1) << SLOT_CFG_DOMAIN) |
      (NUM_SLOTS'(1) << SLOT_CFG_CHAIN) |
      (NUM_SLOTS'(1) << SLOT_CFG_PATTERNS) |
      (NUM_SLOTS'(1) << SLOT_CFG_INTERVAL) |
      (NUM_SLOTS'(1) << SLOT_CFG_SEED_LO) |
      (NUM_SLOTS'(1) << SLOT_CFG_SEED_HI) |
      (NUM_SLOTS'({STATIC_MASK_WORDS{1'b1}}) << SLOT_STATIC_MASK0);
  localparam logic [NUM_SLOTS-1:0] SLOT_READ_ONLY =
      (NUM_SLOTS'(1) << SLOT_ID) |
      (NUM_SLOTS'(1) << SLOT_CAPABILITY) |
      (NUM_SLOTS'(1) << SLOT_STATUS) |
      (NUM_SLOTS'(1) << SLOT_ERROR) |
      (NUM_SLOTS'(1) << SLOT_SIG_LO) |
      (NUM_SLOTS'(1) << SLOT_SIG_HI) |
      (NUM_SLOTS'(1) << SLOT_MISR_LO) |
      (NUM_SLOTS'(1) << SLOT_MISR_HI) |
      (NUM_SLOTS'(1) << SLOT_CYCLES_LO) |
      (NUM_SLOTS'(1) << SLOT_CYCLES_HI) |
      (NUM_SLOTS'(1) << SLOT_PATTERN) |
      (NUM_SLOTS'(1) << SLOT_RESULT);
  localparam logic [NUM_SLOTS-1:0] SLOT_MAPPED =
      SLOT_STAGED | SLOT_READ_ONLY |
      (NUM_SLOTS'(1) << SLOT_CTRL) |
      (NUM_SLOTS'(1) << SLOT_TEST_MODE) |
      (NUM_SLOTS'(1) << SLOT_IRQ_STATUS) |
      (NUM_SLOTS'(1) << SLOT_IRQ_ENABLE);

  // Reset values of the staged configuration
  localparam run_cfg_t RUN_CFG_RESET = '{
      chain_len: CHAIN_LEN_W'(MAX_CHAIN_LEN),
      pattern_count: PATTERN_W'(1),
      interval_len: INTERVAL_W'(512),
      seed: PRPG_WIDTH'(1),
      topup_en: 1'b0,
      scanout_en: 1'b0,
      compare_en: 1'b0
  };
  localparam pat_cfg_t PAT_CFG_RESET = '{
      mode: MODE_LOC,
      divider: DIV_W'(1),
      domain_en: '1,
      spacing_m1: '0,
      se_settle: '0,
      hu_settle: '0,
      stagger_en: 1'b0,
      ppm_en: 1'b0,
      static_mask: '0
  };

  localparam logic [DATA_W-1:0] CAPABILITY_VALUE = DATA_W'(
      (DATA_W'(HOLD_LATCH_EN) << CAP_HOLD_LATCH) |
      (DATA_W'(DECOMP_EN) << CAP_DECOMP) |
      (DATA_W'(MASK_EN) << CAP_MASK) |
      (DATA_W'(TDR_PRESENT) << CAP_TDR) |
      (DATA_W'(SE_PIPE_STAGES) << CAP_SE_PIPE_LSB) |
      (DATA_W'(HU_PIPE_STAGES) << CAP_HU_PIPE_LSB) |
      (DATA_W'(NUM_DOMAINS) << CAP_DOMAINS_LSB) |
      (DATA_W'(CHECKPOINT_DEPTH) << CAP_DEPTH_LSB));

  // APB select, decoded in the setup phase
  logic                  pready_r;
  logic                  apb_setup;
  logic                  low_page;
  logic                  ckpt_page;
  logic                  access_nxt;
  logic                  access_r;
  logic                  write_nxt;
  logic                  write_r;
  logic [ NUM_SLOTS-1:0] slot_nxt;
  logic [ NUM_SLOTS-1:0] slot_r;
  logic                  ckpt_sel_nxt;
  logic                  ckpt_sel_r;
  logic                  ckpt_high_nxt;
  logic                  ckpt_high_r;
  logic [CKPT_IDX_W-1:0] ckpt_entry_nxt;
  logic [CKPT_IDX_W-1:0] ckpt_entry_r;

  // TDR request
  logic                  tdr_valid;
  logic                  tdr_write;
  logic [    ADDR_W-1:0] tdr_addr;
  logic [    DATA_W-1:0] tdr_wdata;
  logic [ NUM_SLOTS-1:0] tdr_slot;
  logic                  tdr_ckpt_sel;
  logic                  tdr_go;
  logic                  tdr_fetch;
  logic                  tdr_fwd_nxt;

  // Access phase of either port
  logic                  access;
  logic                  access_write;
  logic [ NUM_SLOTS-1:0] access_slot;
  logic                  access_ckpt;
  logic                  access_ckpt_high;
  logic [CKPT_IDX_W-1:0] access_ckpt_entry;
  logic                  unmapped;
  logic                  read_only_write;
  logic                  cfg_locked;
  logic                  ckpt_locked;
  logic                  slave_error;
  logic                  write_ok;
  logic                  read_ok;
  logic [ NUM_SLOTS-1:0] write_slot;
  logic [ NUM_SLOTS-1:0] read_slot;
  logic [    DATA_W-1:0] read_word         [NUM_SLOTS];
  logic [    DATA_W-1:0] read_data;
  logic [    DATA_W-1:0] write_data;
  logic [ NUM_SLOTS-1:0] apb_read_slot;
  logic [ NUM_SLOTS-1:0] tdr_read_slot;

  // Register state
  run_cfg_t staged_run_nxt, staged_run_r;
  pat_cfg_t staged_pat_nxt, staged_pat_r;
  run_cfg_t active_run_nxt, active_run_r;
  pat_cfg_t active_pat_nxt, active_pat_r;
  sched_t active_sched_nxt, active_sched_r;
  logic start_req_nxt, start_req_r;
  logic abort_req_nxt, abort_req_r;
  logic apply_req_nxt, apply_req_r;
  logic test_mode_nxt, test_mode_r;
  err_code_e error_nxt, error_r;
  logic [IRQ_W-1:0] irq_status_nxt, irq_status_r;
  logic [IRQ_W-1:0] irq_enable_nxt, irq_enable_r;
  logic [IRQ_W-1:0] irq_status_now;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic irq_nxt, irq_r;
  logic done_seen_r;
  logic aborted_seen_r;
  logic interval_event_r;
  logic [MISR_WIDTH-1:0] sig_nxt, sig_r;
  logic [CKPT_IDX_W-1:0] sig_index_nxt, sig_index_r;

  // Holding registers, one set per port
  logic [HALF_W-1:0] hold_sig_nxt, hold_sig_r;
  logic [HALF_W-1:0] hold_misr_nxt, hold_misr_r;
  logic [HALF_W-1:0] hold_cycles_nxt, hold_cycles_r;
  logic [HALF_W-1:0] tdr_hold_sig_nxt, tdr_hold_sig_r;
  logic [HALF_W-1:0] tdr_hold_misr_nxt, tdr_hold_misr_r;
  logic [HALF_W-1:0] tdr_hold_cycles_nxt, tdr_hold_cycles_r;

  // Checkpoint table
  logic              ckpt_apb_read;
  logic              apb_fwd_nxt;
  logic [HALF_W-1:0] ckpt_word;

  // Setup-phase decode
  // A transfer that waited through reset is still in its access phase when o_pready rises, so the
  // select is loaded in every cycle that will be followed by an access phase, not only in setup.
  assign apb_setup = i_psel && !(i_penable && pready_r);
  assign low_page = (i_paddr[ADDR_W-1:SLOT_W+2] == '0) && (i_paddr[1:0] == 2'b00);
  assign ckpt_page = (i_paddr[ADDR_W-1:8] == REG_CHECKPOINT0[ADDR_W-1:8]) &&
      (i_paddr[1:0] == 2'b00);

  always_comb begin
    access_nxt = apb_setup;
    write_nxt  = apb_setup && i_pwrite;
    slot_nxt   = '0;
    if (apb_setup && low_page) begin
      slot_nxt = (NUM_SLOTS'(1) << i_paddr[SLOT_W+1:2]) & SLOT_MAPPED;
    end
    ckpt_sel_nxt   = apb_setup && ckpt_page;
    ckpt_high_nxt  = i_paddr[2];
    ckpt_entry_nxt = i_paddr[CKPT_IDX_W+2:3];
  end

  // Test data register
  pl_lbist_tdr u_tdr (
      .i_tck        (i_tck),
      .i_trst_n     (i_trst_n),
      .i_tdr_select (i_tdr_select),
      .i_tdr_capture(i_tdr_capture),
      .i_tdr_shift  (i_tdr_shift),
      .i_tdr_update (i_tdr_update),
      .i_tdi        (i_tdi),
      .o_tdo        (o_tdo),
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_req_valid  (tdr_valid),
      .o_req_write  (tdr_write),
      .o_req_addr   (tdr_addr),
      .o_req_wdata  (tdr_wdata),
      .i_req_done   (tdr_go),
      .i_rsp_rdata  (read_data),
      .i_rsp_error  (slave_error)
  );

  // TDR arbitration
  pl_lbist_regs_arb #(
      .NUM_SLOTS  (NUM_SLOTS),
      .SLOT_W     (SLOT_W),
      .SLOT_MAPPED(SLOT_MAPPED)
  ) u_arb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_apb_access   (access_r),
      .i_apb_ckpt_read(ckpt_apb_read),
      .i_tdr_valid    (tdr_valid),
      .i_tdr_write    (tdr_write),
      .i_tdr_addr     (tdr_addr),
      .o_tdr_go       (tdr_go),
      .o_tdr_fetch    (tdr_fetch),
      .o_tdr_slot     (tdr_slot),
      .o_tdr_ckpt_sel (tdr_ckpt_sel)
  );

  // Access of either port
  always_comb begin
    access = access_r || tdr_go;
    access_write = access_r ? write_r : tdr_write;
    access_slot = '0;
    if (access_r) begin
      access_slot = slot_r;
    end else if (tdr_go) begin
      access_slot = tdr_slot;
    end
    access_ckpt = access_r ? ckpt_sel_r : tdr_go && tdr_ckpt_sel;
    access_ckpt_high = access_r ? ckpt_high_r : tdr_addr[2];
    access_ckpt_entry = access_r ? ckpt_entry_r : tdr_addr[CKPT_IDX_W+2:3];
  end

  // Access checks
  always_comb begin
    unmapped = access && (access_slot == '0) && !access_ckpt;
    read_only_write = access && access_write && ((access_slot & SLOT_READ_ONLY) != '0);
    cfg_locked = access && access_write && ((access_slot & SLOT_STAGED) != '0) &&
        (i_checking || i_apply_pending);
    ckpt_locked = access && access_write && access_ckpt && (i_busy || i_checking);
    slave_error = unmapped || read_only_write || cfg_locked || ckpt_locked;
    write_ok = access && access_write && !slave_error;
    read_ok = access && !access_write && !slave_error;
    write_slot = write_ok ? access_slot : '0;
    read_slot = read_ok ? access_slot : '0;
    apb_read_slot = access_r ? read_slot : '0;
    tdr_read_slot = access_r ? '0 : read_slot;
  end

  assign write_data = access_r ? i_pwdata : tdr_wdata;

  // Checkpoint table
  // Port B read of the APB setup phase
  always_comb begin
    ckpt_apb_read = apb_setup && ckpt_page;
  end

  // A TDR write in the APB setup cycle lands before the APB access phase, so the APB read of that
  // word takes the write data instead of the old RAM output. An APB write in a TDR fetch cycle is
  // forwarded in the same way.
  assign apb_fwd_nxt = ckpt_apb_read && write_ok && access_ckpt &&
      (access_ckpt_entry == ckpt_entry_nxt) && (access_ckpt_high == i_paddr[2]);
  assign tdr_fwd_nxt = tdr_fetch && write_ok && access_ckpt &&
      (access_ckpt_entry == tdr_addr[CKPT_IDX_W+2:3]) && (access_ckpt_high == tdr_addr[2]);

  pl_lbist_regs_ckpt u_ckpt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_apb_access  (access_r),
      .i_access_high (access_ckpt_high),
      .i_access_entry(access_ckpt_entry),
      .i_wr_en       (write_ok && access_ckpt),
      .i_wr_data     (write_data),
      .i_apb_read    (ckpt_apb_read),
      .i_apb_entry   (ckpt_entry_nxt),
      .i_apb_high    (i_paddr[2]),
      .i_tdr_fetch   (tdr_fetch),
      .i_tdr_entry   (tdr_addr[CKPT_IDX_W+2:3]),
      .i_tdr_high    (tdr_addr[2]),
      .i_apb_fwd     (apb_fwd_nxt),
      .i_tdr_fwd     (tdr_fwd_nxt),
      .o_word        (ckpt_word),
      .i_rd_en       (i_ckpt_rd_en),
      .i_rd_addr     (i_ckpt_rd_addr),
      .o_rd_data     (o_ckpt_rd_data)
  );

  // Interrupt status
  // DONE, ABORTED and INTERVAL count from the cycle in which they first read 1 (DONE and ABORTED
  // with STATUS, INTERVAL with SIG), so a clearing write in that cycle keeps them. The flop only
  // takes them at the end of that cycle.
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_DONE] = i_done && !done_seen_r;
    irq_event[IRQ_ABORTED] = i_aborted && !aborted_seen_r;
    irq_event[IRQ_ERROR] = i_err_valid || cfg_locked;
    irq_event[IRQ_INTERVAL] = interval_event_r;

    irq_status_now = irq_status_r;
    irq_status_now[IRQ_DONE] = irq_status_r[IRQ_DONE] || irq_event[IRQ_DONE];
    irq_status_now[IRQ_ABORTED] = irq_status_r[IRQ_ABORTED] || irq_event[IRQ_ABORTED];
    irq_status_now[IRQ_INTERVAL] = irq_status_r[IRQ_INTERVAL] || irq_event[IRQ_INTERVAL];

    irq_clear = write_slot[SLOT_IRQ_STATUS] ? write_data[IRQ_W-1:0] : '0;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
    irq_nxt = (irq_status_now & irq_enable_r) != '0;
  end

  // Error code
  always_comb begin
    error_nxt = error_r;
    if (i_err_valid) begin
      error_nxt = i_err_code;
    end else if (cfg_locked) begin
      error_nxt = ERR_CFG_LOCKED;
    end else if (irq_clear[IRQ_ERROR]) begin
      error_nxt = ERR_NONE;
    end
  end

  // Register writes
  always_comb begin
    staged_run_nxt = staged_run_r;
    staged_pat_nxt = staged_pat_r;
    test_mode_nxt  = test_mode_r;
    irq_enable_nxt = irq_enable_r;

    if (write_slot[SLOT_CFG_MODE]) begin
      staged_pat_nxt.mode = launch_mode_e'(write_data[MODE_LSB+:2]);
      staged_pat_nxt.divider = write_data[DIVIDER_LSB+:DIV_W];
      staged_pat_nxt.stagger_en = write_data[STAGGER_BIT];
      staged_pat_nxt.ppm_en = write_data[PPM_BIT];
      staged_pat_nxt.se_settle = write_data[SE_SETTLE_LSB+:SETTLE_W];
      staged_pat_nxt.hu_settle = write_data[HU_SETTLE_LSB+:SETTLE_W];
      staged_run_nxt.topup_en = write_data[TOPUP_BIT];
      staged_run_nxt.scanout_en = write_data[SCANOUT_BIT];
      staged_run_nxt.compare_en = write_data[COMPARE_BIT];
    end
    if (write_slot[SLOT_CFG_DOMAIN]) begin
      staged_pat_nxt.domain_en  = write_data[DOMAIN_EN_LSB+:NUM_DOMAINS];
      staged_pat_nxt.spacing_m1 = write_data[SPACING_LSB+:NUM_DOMAINS*SPACING_W];
    end
    if (write_slot[SLOT_CFG_CHAIN]) begin
      staged_run_nxt.chain_len = write_data[CHAIN_LEN_W-1:0];
    end
    if (write_slot[SLOT_CFG_PATTERNS]) begin
      staged_run_nxt.pattern_count = write_data[PATTERN_W-1:0];
    end
    if (write_slot[SLOT_CFG_INTERVAL]) begin
      staged_run_nxt.interval_len = write_data[INTERVAL_W-1:0];
    end
    if (write_slot[SLOT_CFG_SEED_LO]) begin
      staged_run_nxt.seed[0+:DATA_W] = write_data;
    end
    if (write_slot[SLOT_CFG_SEED_HI]) begin
      staged_run_nxt.seed[DATA_W+:DATA_W] = write_data;
    end
    for (int word = 0; word < STATIC_MASK_WORDS; word++) begin
      if (MASK_EN && write_slot[SLOT_STATIC_MASK0+word]) begin
        staged_pat_nxt.static_mask[word*DATA_W+:DATA_W] = write_data;
      end
    end

    if (write_slot[SLOT_TEST_MODE]) begin
      test_mode_nxt = write_data[0];
    end
    if (write_slot[SLOT_IRQ_ENABLE]) begin
      irq_enable_nxt = write_data[IRQ_W-1:0];
    end
  end

  // Control pulses
  always_comb begin
    start_req_nxt = write_slot[SLOT_CTRL] && write_data[CTRL_START] && !write_data[CTRL_ABORT];
    abort_req_nxt = write_slot[SLOT_CTRL] && write_data[CTRL_ABORT];
    apply_req_nxt = write_slot[SLOT_CTRL] && write_data[CTRL_APPLY] && !write_data[CTRL_ABORT];
  end

  // Active copy
  always_comb begin
    active_run_nxt   = active_run_r;
    active_pat_nxt   = active_pat_r;
    active_sched_nxt = active_sched_r;
    if (i_copy_run) begin
      active_run_nxt = staged_run_r;
    end
    if (i_copy_run || i_copy_pat) begin
      active_pat_nxt   = staged_pat_r;
      active_sched_nxt = i_staged_sched;
    end
  end

  // Snapshot and holding registers
  always_comb begin
    sig_nxt = sig_r;
    sig_index_nxt = sig_index_r;
    if (i_sig_valid) begin
      sig_nxt = i_sig_value;
      sig_index_nxt = i_sig_index;
    end

    hold_sig_nxt = apb_read_slot[SLOT_SIG_LO] ? sig_r[HALF_W+:HALF_W] : hold_sig_r;
    hold_misr_nxt = apb_read_slot[SLOT_MISR_LO] ? i_misr[HALF_W+:HALF_W] : hold_misr_r;
    hold_cycles_nxt = apb_read_slot[SLOT_CYCLES_LO] ? i_run_cycles[HALF_W+:HALF_W] : hold_cycles_r;

    tdr_hold_sig_nxt = tdr_read_slot[SLOT_SIG_LO] ? sig_r[HALF_W+:HALF_W] : tdr_hold_sig_r;
    tdr_hold_misr_nxt = tdr_read_slot[SLOT_MISR_LO] ? i_misr[HALF_W+:HALF_W] : tdr_hold_misr_r;
    tdr_hold_cycles_nxt =
        tdr_read_slot[SLOT_CYCLES_LO] ? i_run_cycles[HALF_W+:HALF_W] : tdr_hold_cycles_r;
  end

  // Read mux
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      read_word[slot] = '0;
    end

    read_word[SLOT_ID] = BLOCK_ID;
    read_word[SLOT_CAPABILITY] = CAPABILITY_VALUE;
    read_word[SLOT_TEST_MODE][0] = test_mode_r;

    read_word[SLOT_STATUS][STAT_BUSY] = i_busy;
    read_word[SLOT_STATUS][STAT_DONE] = i_done;
    read_word[SLOT_STATUS][STAT_PASS] = i_pass;
    read_word[SLOT_STATUS][STAT_FAIL] = i_fail;
    read_word[SLOT_STATUS][STAT_ABORTED] = i_aborted;
    read_word[SLOT_STATUS][STAT_TM_ACTIVE] = i_tm_active;
    read_word[SLOT_STATUS][STAT_TM_READY] = i_tm_ready;
    read_word[SLOT_STATUS][STAT_APPLY_PENDING] = i_apply_pending;
    read_word[SLOT_STATUS][STAT_CHECKING] = i_checking;

    read_word[SLOT_ERROR][ERR_W-1:0] = error_r;
    read_word[SLOT_IRQ_STATUS][IRQ_W-1:0] = irq_status_now;
    read_word[SLOT_IRQ_ENABLE][IRQ_W-1:0] = irq_enable_r;

    read_word[SLOT_CFG_MODE][MODE_LSB+:2] = staged_pat_r.mode;
    read_word[SLOT_CFG_MODE][DIVIDER_LSB+:DIV_W] = staged_pat_r.divider;
    read_word[SLOT_CFG_MODE][STAGGER_BIT] = staged_pat_r.stagger_en;
    read_word[SLOT_CFG_MODE][PPM_BIT] = staged_pat_r.ppm_en;
    read_word[SLOT_CFG_MODE][TOPUP_BIT] = staged_run_r.topup_en;
    read_word[SLOT_CFG_MODE][SCANOUT_BIT] = staged_run_r.scanout_en;
    read_word[SLOT_CFG_MODE][COMPARE_BIT] = staged_run_r.compare_en;
    read_word[SLOT_CFG_MODE][SE_SETTLE_LSB+:SETTLE_W] = staged_pat_r.se_settle;
    read_word[SLOT_CFG_MODE][HU_SETTLE_LSB+:SETTLE_W] = staged_pat_r.hu_settle;
    read_word[SLOT_CFG_DOMAIN][DOMAIN_EN_LSB+:NUM_DOMAINS] = staged_pat_r.domain_en;
    read_word[SLOT_CFG_DOMAIN][SPACING_LSB+:NUM_DOMAINS*SPACING_W] = staged_pat_r.spacing_m1;
    read_word[SLOT_CFG_CHAIN][CHAIN_LEN_W-1:0] = staged_run_r.chain_len;
    read_word[SLOT_CFG_PATTERNS][PATTERN_W-1:0] = staged_run_r.pattern_count;
    read_word[SLOT_CFG_INTERVAL][INTERVAL_W-1:0] = staged_run_r.interval_len;
    read_word[SLOT_CFG_SEED_LO] = staged_run_r.seed[0+:DATA_W];
    read_word[SLOT_CFG_SEED_HI] = staged_run_r.seed[DATA_W+:DATA_W];
    for (int word = 0; word < STATIC_MASK_WORDS; word++) begin
      read_word[SLOT_STATIC_MASK0+word] = staged_pat_r.static_mask[word*DATA_W+:DATA_W];
    end

    read_word[SLOT_SIG_LO] = sig_r[0+:HALF_W];
    read_word[SLOT_SIG_HI] = access_r ? hold_sig_r : tdr_hold_sig_r;
    read_word[SLOT_MISR_LO] = i_misr[0+:HALF_W];
    read_word[SLOT_MISR_HI] = access_r ? hold_misr_r : tdr_hold_misr_r;
    read_word[SLOT_CYCLES_LO] = i_run_cycles[0+:HALF_W];
    read_word[SLOT_CYCLES_HI] = access_r ? hold_cycles_r : tdr_hold_cycles_r;
    read_word[SLOT_PATTERN][PATTERN_W-1:0] = i_pattern_index;

    read_word[SLOT_RESULT][RES_FAIL_COUNT_LSB+:FAIL_COUNT_W] = i_fail_count;
    read_word[SLOT_RESULT][RES_FIRST_FAIL_LSB+:CKPT_IDX_W] = i_first_fail;
    read_word[SLOT_RESULT][RES_FIRST_FAIL_VALID] = i_first_fail_valid;
    read_word[SLOT_RESULT][RES_INTERVAL_LSB+:CKPT_IDX_W] = sig_index_r;
  end

  always_comb begin
    read_data = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (read_slot[slot]) begin
        read_data = read_data | read_word[slot];
      end
    end
    if (read_ok && access_ckpt) begin
      read_data = read_data | ckpt_word;
    end
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r <= 1'b0;
      access_r <= 1'b0;
      write_r <= 1'b0;
      slot_r <= '0;
      ckpt_sel_r <= 1'b0;
      ckpt_high_r <= 1'b0;
      ckpt_entry_r <= '0;
      staged_run_r <= RUN_CFG_RESET;
      staged_pat_r <= PAT_CFG_RESET;
      active_run_r <= RUN_CFG_RESET;
      active_pat_r <= PAT_CFG_RESET;
      active_sched_r <= '0;
      start_req_r <= 1'b0;
      abort_req_r <= 1'b0;
      apply_req_r <= 1'b0;
      test_mode_r <= 1'b0;
      error_r <= ERR_NONE;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      done_seen_r <= 1'b0;
      aborted_seen_r <= 1'b0;
      interval_event_r <= 1'b0;
      sig_r <= '0;
      sig_index_r <= '0;
      hold_sig_r <= '0;
      hold_misr_r <= '0;
      hold_cycles_r <= '0;
      tdr_hold_sig_r <= '0;
      tdr_hold_misr_r <= '0;
      tdr_hold_cycles_r <= '0;
    end else begin
      pready_r <= 1'b1;
      access_r <= access_nxt;
      write_r <= write_nxt;
      slot_r <= slot_nxt;
      ckpt_sel_r <= ckpt_sel_nxt;
      ckpt_high_r <= ckpt_high_nxt;
      ckpt_entry_r <= ckpt_entry_nxt;
      staged_run_r <= staged_run_nxt;
      staged_pat_r <= staged_pat_nxt;
      active_run_r <= active_run_nxt;
      active_pat_r <= active_pat_nxt;
      active_sched_r <= active_sched_nxt;
      start_req_r <= start_req_nxt;
      abort_req_r <= abort_req_nxt;
      apply_req_r <= apply_req_nxt;
      test_mode_r <= test_mode_nxt;
      error_r <= error_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= irq_nxt;
      done_seen_r <= i_done;
      aborted_seen_r <= i_aborted;
      interval_event_r <= i_sig_valid;
      sig_r <= sig_nxt;
      sig_index_r <= sig_index_nxt;
      hold_sig_r <= hold_sig_nxt;
      hold_misr_r <= hold_misr_nxt;
      hold_cycles_r <= hold_cycles_nxt;
      tdr_hold_sig_r <= tdr_hold_sig_nxt;
      tdr_hold_misr_r <= tdr_hold_misr_nxt;
      tdr_hold_cycles_r <= tdr_hold_cycles_nxt;
    end
  end

  // Outputs
  assign o_pready = pready_r;
  assign o_prdata = access_r ? read_data : '0;
  assign o_pslverr = access_r && slave_error;
  assign o_staged_run = staged_run_r;
  assign o_staged_pat = staged_pat_r;
  assign o_active_run = active_run_r;
  assign o_active_pat = active_pat_r;
  assign o_active_sched = active_sched_r;
  assign o_start_req = start_req_r;
  assign o_abort_req = abort_req_r;
  assign o_apply_req = apply_req_r;
  assign o_test_mode = test_mode_r;
  assign o_irq = irq_r;

  // Ignored inputs
  // The APB strobes and protection are ignored by definition. Lint would otherwise flag them.
  logic unused_inputs;
  assign unused_inputs = ^{i_pstrb, i_pprot};

`ifndef SYNTHESIS
  logic slot_valid;
  assign slot_valid = $onehot({slot_r, ckpt_sel_r});

  // Verible breaks sampled-value calls over several lines, so this block keeps its own layout.
  // verilog_format: off

  // APB protocol seen at the slave
  a_apb_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_penable |-> i_psel);

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);

  a_apb_address_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_setup |=> $stable(i_paddr) && $stable(i_pwrite));

  a_apb_write_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_setup && i_pwrite |=> $stable(i_pwdata));

  a_select_is_access_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> i_psel && i_penable && pready_r);

  a_select_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (slot_r == '0 && !ckpt_sel_r) || (access_r && slot_valid));

  a_response_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pslverr || o_prdata != '0) |-> access_r);

  // Request pulses
  a_abort_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_abort_req |-> !o_start_req && !o_apply_req);

  // The two ports can serve CTRL writes in consecutive cycles, so pulses may follow each other,
  // but each one belongs to exactly one write served in the cycle before.
  a_requests_follow_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_start_req || o_abort_req || o_apply_req) |-> $past(write_slot[SLOT_CTRL]));

  // Refused writes leave no trace
  a_locked_write_ignored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cfg_locked |=> $stable(staged_run_r) && $stable(staged_pat_r));

  a_ckpt_write_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_ok && access_ckpt |-> !(i_busy || i_checking));

  // Holding registers take the high word seen by the low-word read
  a_hold_sig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_read_slot[SLOT_SIG_LO] |=> hold_sig_r == $past(sig_r[HALF_W+:HALF_W]));

  a_hold_misr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_read_slot[SLOT_MISR_LO] |=> hold_misr_r == $past(i_misr[HALF_W+:HALF_W]));

  a_hold_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_read_slot[SLOT_CYCLES_LO] |=> hold_cycles_r == $past(i_run_cycles[HALF_W+:HALF_W]));

  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !apb_read_slot[SLOT_SIG_LO] && !apb_read_slot[SLOT_MISR_LO] &&
      !apb_read_slot[SLOT_CYCLES_LO] |=>
      $stable(hold_sig_r) && $stable(hold_misr_r) && $stable(hold_cycles_r));

  a_tdr_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tdr_read_slot[SLOT_SIG_LO] && !tdr_read_slot[SLOT_MISR_LO] &&
      !tdr_read_slot[SLOT_CYCLES_LO] |=>
      $stable(tdr_hold_sig_r) && $stable(tdr_hold_misr_r) && $stable(tdr_hold_cycles_r));

  // ERROR holds a code exactly while IRQ_STATUS.ERROR is set
  a_error_code_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_err_valid |-> i_err_code != ERR_NONE);

  a_error_matches_irq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (error_r != ERR_NONE) == irq_status_r[IRQ_ERROR]);

  // Copies only while the staged registers are locked
  a_copy_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_copy_run || i_copy_pat) |-> (i_checking || i_apply_pending));

  // verilog_format: on
`endif

endmodule
