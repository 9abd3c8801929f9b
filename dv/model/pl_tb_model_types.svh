// Types and constants of the reference model

// Chain map of the testbench partition
localparam int unsigned DEMO_CHAINS = 16;
localparam int unsigned DEMO_CHAIN_LEN = 250;

// Shortest load the specification accepts (Checks, CHAIN_LEN)
localparam int unsigned MIN_CHAIN_LEN = 5;

typedef enum int {
  DEMO_ORACLE,
  DEMO_UNKNOWN
} demo_mode_e;

// Run-level fields, taken at START
typedef struct {
  int unsigned chain_len;
  int unsigned patterns;
  int unsigned interval;
  bit [63:0]   seed;
  bit          topup;
  bit          scanout;
  bit          compare;
} pl_tb_run_t;

// Pattern-level fields with the capture schedule derived from them
typedef struct {
  launch_mode_e mode;
  int unsigned  divider;
  bit [3:0]     domain_en;
  int unsigned  spacing[NUM_DOMAINS];
  int unsigned  se_settle;
  int unsigned  hu_settle;
  bit           stagger;
  bit           ppm;
  bit [255:0]   static_mask;
  int unsigned  offset[NUM_DOMAINS];
  int unsigned  window;
} pl_tb_pat_t;

// One load of the run, in run cycles
typedef struct {
  int unsigned p;
  load_kind_e  kind;
  int          pattern;
  int          start;
  int unsigned divider;
  bit          compact;
  int          response;
  bit          close;
  int unsigned interval;
  bit          mask_beats;
  bit          seed_beats;
  int unsigned seed_first;
} pl_tb_load_t;

// One capture event, in run cycles
typedef struct {
  int unsigned  pattern;
  int           boundary;
  int           window_start;
  int unsigned  window;
  int           commit;
  int unsigned  offset[NUM_DOMAINS];
  launch_mode_e mode;
  bit [3:0]     domain_en;
  int           next_load;
  int unsigned  cfg;
} pl_tb_event_t;

// One data-path step, in absolute cycles
typedef struct {
  longint      cycle;
  int unsigned index;
  int unsigned load;
  int unsigned shift;
  load_kind_e  kind;
  bit          compact;
  bit          close;
  int unsigned interval;
  bit [255:0]  slice;
  bit [255:0]  so;
  bit [255:0]  so_x;
  bit [255:0]  mask;
  bit [15:0]   y;
  bit [15:0]   y_x;
  bit [63:0]   misr;
  bit [63:0]   misr_x;
} pl_tb_strobe_t;

typedef struct {
  longint      cycle;
  int unsigned index;
  bit [63:0]   value;
  bit [63:0]   value_x;
  bit          mismatch;
} pl_tb_sig_t;

typedef struct {
  longint    cycle;
  bit [31:0] cfg_mode;
  bit [31:0] cfg_domain;
  bit [255:0] static_mask;
  err_code_e error;
  longint    pending_from;
  longint    copy_cycle;
  longint    pending_clear;
} pl_tb_apply_t;

// Tester channel input, driven by the testbench from the same function
class pl_tb_chan_source;
  virtual function bit [7:0] value(longint cycle);
    return 8'h00;
  endfunction
endclass

// One test-mode request change at the access cycle of the TEST_MODE write
typedef struct {
  bit     entry;
  longint cycle;
  int     settle;
} pl_tb_tm_switch_t;

// One TEST_MODE write at its access cycle
typedef struct {
  longint cycle;
  bit     value;
} pl_tb_tm_write_t;

// Kinds of refused request, each with its own latch cycle
typedef enum int {
  REFUSE_CFG_LOCKED,
  REFUSE_START_BUSY,
  REFUSE_START_NO_TM,
  REFUSE_APPLY_PENDING,
  REFUSE_START_CHECK,
  REFUSE_APPLY_CHECK
} pl_tb_refusal_e;

// One write of IRQ_STATUS at its access cycle, with the bits it clears
typedef struct {
  longint access;
  bit [IRQ_W-1:0] bits;
} pl_tb_irq_clear_t;

// One refused request at the access cycle of its write
typedef struct {
  pl_tb_refusal_e kind;
  longint access;
  err_code_e      code;
} pl_tb_refusal_t;
