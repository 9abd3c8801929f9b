// Passau-LBIST shared types, sizes and configuration
package pl_lbist_pkg;

  // Sizes
  localparam int unsigned NUM_CHAINS = 256;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned MAX_CHAIN_LEN = 256;
  localparam int unsigned PRPG_WIDTH = 64;
  localparam int unsigned PRPG_IDX_W = 6;
  localparam int unsigned NUM_CHANNELS = 8;
  localparam int unsigned COMPACT_WIDTH = 16;
  localparam int unsigned MISR_WIDTH = 64;
  localparam int unsigned CHECKPOINT_DEPTH = 32;
  localparam int unsigned CKPT_IDX_W = 5;
  localparam int unsigned MASK_BEATS = NUM_CHAINS / NUM_CHANNELS;
  localparam int unsigned SEED_BEATS = PRPG_WIDTH / NUM_CHANNELS;

  // Field widths
  localparam int unsigned CHAIN_LEN_W = 9;
  localparam int unsigned DIV_W = 4;
  localparam int unsigned SETTLE_W = 3;
  localparam int unsigned SPACING_W = 2;
  localparam int unsigned OFFSET_W = 5;
  localparam int unsigned WINDOW_W = 5;
  localparam int unsigned PATTERN_W = 24;
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned FAIL_COUNT_W = 6;
  localparam int unsigned CYCLE_W = 64;
  localparam int unsigned ERR_W = 8;

  // Limits
  localparam int unsigned MAX_DIVIDER = 8;
  localparam int unsigned MIN_LOAD_LEN = 5;
  localparam int unsigned MAX_OVERHEAD = 12;
  localparam int unsigned MIN_LEN_PPM = 40;
  localparam int unsigned MIN_LEN_SEED = 8;

  // Run timeline constants, in run cycles (run cycle 0 follows the START access)
  localparam int unsigned RUN_CHECK_CYCLES = 3;
  localparam int unsigned RUN_FIRST_PULSE = 8;
  localparam int unsigned RUN_FIRST_PULSE_TOPUP = 16;
  // The reference model reads the timeline constants too, and the RTL does not need this one.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned RUN_SEED_BEAT_CYCLE = 4;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned SIG_LATENCY = 3;
  localparam int unsigned DONE_LATENCY = 6;

  typedef enum logic [1:0] {
    MODE_LOC = 2'd0,
    MODE_LOS = 2'd1,
    MODE_ES  = 2'd2,
    MODE_RSV = 2'd3
  } launch_mode_e;

  // Run-level fields, taken at START only
  typedef struct packed {
    logic [CHAIN_LEN_W-1:0] chain_len;
    logic [PATTERN_W-1:0]   pattern_count;
    logic [INTERVAL_W-1:0]  interval_len;
    logic [PRPG_WIDTH-1:0]  seed;
    logic                   topup_en;
    logic                   scanout_en;
    logic                   compare_en;
  } run_cfg_t;

  // Pattern-level fields, taken at START and at an APPLY boundary
  typedef struct packed {
    launch_mode_e                          mode;
    logic [DIV_W-1:0]                      divider;
    logic [NUM_DOMAINS-1:0]                domain_en;
    logic [NUM_DOMAINS-1:0][SPACING_W-1:0] spacing_m1;
    logic [SETTLE_W-1:0]                   se_settle;
    logic [SETTLE_W-1:0]                   hu_settle;
    logic                                  stagger_en;
    logic                                  ppm_en;
    logic [NUM_CHAINS-1:0]                 static_mask;
  } pat_cfg_t;

  // Capture schedule derived from the pattern-level fields, copied with them
  typedef struct packed {
    logic [NUM_DOMAINS-1:0][OFFSET_W-1:0] launch_offset;
    logic [WINDOW_W-1:0]                  window;
  } sched_t;

  // Error codes
  typedef enum logic [ERR_W-1:0] {
    ERR_NONE           = 8'h00,
    ERR_START_BUSY     = 8'h01,
    ERR_START_NO_TM    = 8'h02,
    ERR_APPLY_PENDING  = 8'h03,
    ERR_CFG_LOCKED     = 8'h04,
    ERR_MODE_INVALID   = 8'h10,
    ERR_NO_HOLD_LATCH  = 8'h11,
    ERR_NO_DECOMP      = 8'h12,
    ERR_NO_MASK        = 8'h13,
    ERR_DIVIDER        = 8'h20,
    ERR_CHAN_DIVIDER   = 8'h21,
    ERR_CHAIN_LEN      = 8'h22,
    ERR_LEN_CHANNEL    = 8'h23,
    ERR_PATTERN_COUNT  = 8'h24,
    ERR_INTERVAL_LEN   = 8'h25,
    ERR_INTERVAL_COUNT = 8'h26,
    ERR_DOMAIN_EMPTY   = 8'h27,
    ERR_SE_SETTLE      = 8'h28,
    ERR_HU_SETTLE      = 8'h29,
    ERR_OVERHEAD       = 8'h2a
  } err_code_e;

  // Sequencer to clock controller commands
  typedef enum logic [1:0] {
    CMD_SHIFT   = 2'd0,
    CMD_UPDATE  = 2'd1,
    CMD_CAPTURE = 2'd2,
    CMD_RSV     = 2'd3
  } cmd_kind_e;

  typedef enum logic [1:0] {
    LOAD_PATTERN = 2'd0,
    LOAD_V1      = 2'd1,
    LOAD_V2      = 2'd2,
    LOAD_FINAL   = 2'd3
  } load_kind_e;

  // Per-load tag, echoed by the clock controller with every strobe of the load
  typedef struct packed {
    load_kind_e            kind;
    logic                  compact;
    logic                  close;
    logic [CKPT_IDX_W-1:0] interval;
    logic                  mask_beats;
    logic                  seed_beats;
    logic                  seed_late;
  } load_tag_t;

  // One event for the clock controller; every parameter it needs travels with the command
  typedef struct packed {
    cmd_kind_e                             kind;
    logic [CHAIN_LEN_W-1:0]                strobes;
    logic [DIV_W-1:0]                      divider;
    launch_mode_e                          mode;
    logic [NUM_DOMAINS-1:0]                domain_en;
    logic [NUM_DOMAINS-1:0][SPACING_W-1:0] spacing_m1;
    logic [NUM_DOMAINS-1:0][OFFSET_W-1:0]  launch_offset;
    logic [WINDOW_W-1:0]                   window;
    logic [SETTLE_W-1:0]                   se_settle;
    logic [SETTLE_W-1:0]                   hu_settle;
    load_tag_t                             tag;
  } clk_cmd_t;

  // Clock controller parts: test-mode and gate engine states, and a command with its event ages
  localparam int unsigned CLK_AGE_W = 12;

  typedef enum logic [2:0] {
    TM_OFF,
    TM_ENTER,
    TM_ON,
    TM_RUN,
    TM_EXIT
  } clk_tm_state_e;

  typedef enum logic [2:0] {
    G_IDLE,
    G_PROLOGUE,
    G_SHIFT,
    G_CAPTURE,
    G_TAIL,
    G_WAIT
  } clk_gate_state_e;

  typedef struct packed {
    clk_cmd_t             cmd;
    logic [CLK_AGE_W-1:0] mark;
    logic [CLK_AGE_W-1:0] last;
  } clk_event_t;

  // Channel input beat kinds
  typedef enum logic [1:0] {
    BEAT_DATA = 2'd0,
    BEAT_MASK = 2'd1,
    BEAT_SEED = 2'd2,
    BEAT_NONE = 2'd3
  } beat_kind_e;

endpackage
