// Passau-LBIST register map: byte addresses and field positions
package pl_lbist_regmap_pkg;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;

  localparam logic [31:0] BLOCK_ID = 32'h504c_4253;

  // Addresses
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CAPABILITY = 12'h004;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [ADDR_W-1:0] REG_TEST_MODE = 12'h00c;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h010;
  localparam logic [ADDR_W-1:0] REG_ERROR = 12'h014;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h01c;
  localparam logic [ADDR_W-1:0] REG_CFG_MODE = 12'h020;
  localparam logic [ADDR_W-1:0] REG_CFG_DOMAIN = 12'h024;
  localparam logic [ADDR_W-1:0] REG_CFG_CHAIN = 12'h028;
  localparam logic [ADDR_W-1:0] REG_CFG_PATTERNS = 12'h02c;
  localparam logic [ADDR_W-1:0] REG_CFG_INTERVAL = 12'h030;
  localparam logic [ADDR_W-1:0] REG_CFG_SEED_LO = 12'h034;
  localparam logic [ADDR_W-1:0] REG_CFG_SEED_HI = 12'h038;
  localparam logic [ADDR_W-1:0] REG_STATIC_MASK0 = 12'h040;  // eight words to 0x05c
  localparam logic [ADDR_W-1:0] REG_SIG_LO = 12'h060;
  localparam logic [ADDR_W-1:0] REG_SIG_HI = 12'h064;
  localparam logic [ADDR_W-1:0] REG_MISR_LO = 12'h068;
  localparam logic [ADDR_W-1:0] REG_MISR_HI = 12'h06c;
  localparam logic [ADDR_W-1:0] REG_CYCLES_LO = 12'h070;
  localparam logic [ADDR_W-1:0] REG_CYCLES_HI = 12'h074;
  localparam logic [ADDR_W-1:0] REG_PATTERN = 12'h078;
  localparam logic [ADDR_W-1:0] REG_RESULT = 12'h07c;
  localparam logic [ADDR_W-1:0] REG_CHECKPOINT0 = 12'h100;  // 32 entries of two words to 0x1fc

  localparam int unsigned STATIC_MASK_WORDS = 8;

  // CAPABILITY
  localparam int unsigned CAP_HOLD_LATCH = 0;
  localparam int unsigned CAP_DECOMP = 1;
  localparam int unsigned CAP_MASK = 2;
  localparam int unsigned CAP_TDR = 3;
  localparam int unsigned CAP_SE_PIPE_LSB = 8;  // 4 bits
  localparam int unsigned CAP_HU_PIPE_LSB = 12;  // 4 bits
  localparam int unsigned CAP_DOMAINS_LSB = 16;  // 4 bits
  localparam int unsigned CAP_DEPTH_LSB = 24;  // 8 bits

  // CTRL, write-one pulses
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_APPLY = 2;

  // STATUS
  localparam int unsigned STAT_BUSY = 0;
  localparam int unsigned STAT_DONE = 1;
  localparam int unsigned STAT_PASS = 2;
  localparam int unsigned STAT_FAIL = 3;
  localparam int unsigned STAT_ABORTED = 4;
  localparam int unsigned STAT_TM_ACTIVE = 5;
  localparam int unsigned STAT_TM_READY = 6;
  localparam int unsigned STAT_APPLY_PENDING = 7;
  localparam int unsigned STAT_CHECKING = 8;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ABORTED = 2;
  localparam int unsigned IRQ_INTERVAL = 3;
  localparam int unsigned IRQ_W = 4;

  // CFG_MODE
  localparam int unsigned MODE_LSB = 0;  // 2 bits
  localparam int unsigned DIVIDER_LSB = 4;  // 4 bits
  localparam int unsigned STAGGER_BIT = 8;
  localparam int unsigned PPM_BIT = 9;
  localparam int unsigned TOPUP_BIT = 12;
  localparam int unsigned SCANOUT_BIT = 13;
  localparam int unsigned COMPARE_BIT = 14;
  localparam int unsigned SE_SETTLE_LSB = 16;  // 3 bits
  localparam int unsigned HU_SETTLE_LSB = 20;  // 3 bits

  // CFG_DOMAIN
  localparam int unsigned DOMAIN_EN_LSB = 0;  // 4 bits
  localparam int unsigned SPACING_LSB = 8;  // 2 bits per domain, P - 1

  // RESULT
  localparam int unsigned RES_FAIL_COUNT_LSB = 0;  // 6 bits
  localparam int unsigned RES_FIRST_FAIL_LSB = 8;  // 5 bits
  localparam int unsigned RES_FIRST_FAIL_VALID = 15;
  localparam int unsigned RES_INTERVAL_LSB = 16;  // 5 bits, index of the last signature

endpackage
