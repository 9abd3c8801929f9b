// Shared types and constants of the Passau scan network
package psn_pkg;

  // Every top imports the whole map of fields and codes, and each uses only its own part of it.
  /* verilator lint_off UNUSEDPARAM */

  // Frame types
  typedef enum logic [3:0] {
    FRAME_NONE    = 4'd0,
    FRAME_ENUM    = 4'd1,
    FRAME_WRITE   = 4'd2,
    FRAME_READ    = 4'd3,
    FRAME_LOAD    = 4'd4,
    FRAME_CAPTURE = 4'd5,
    FRAME_RESET   = 4'd6
  } frame_type_e;

  // Header fields, as bit positions of the header
  localparam int unsigned HDR_BITS = 32;
  localparam int unsigned LOAD_HDR_BITS = 64;
  localparam int unsigned HDR_TYPE_LSB = 0;
  localparam int unsigned HDR_TYPE_W = 4;
  localparam int unsigned HDR_ADDR_LSB = 4;
  localparam int unsigned HDR_ADDR_W = 6;
  localparam int unsigned HDR_REG_LSB = 10;
  localparam int unsigned HDR_REG_W = 8;
  localparam int unsigned HDR_GAP_LSB = 10;
  localparam int unsigned HDR_GAP_W = 16;
  localparam int unsigned HDR_FIRST_BIT = 10;
  localparam int unsigned HDR_LAST_BIT = 11;
  localparam int unsigned HDR_UPDATE_BIT = 12;
  localparam int unsigned HDR_RECIRC_BIT = 13;
  localparam int unsigned HDR_K_LSB = 14;
  localparam int unsigned HDR_K_W = 16;
  localparam int unsigned HDR_P_LSB = 32;
  localparam int unsigned HDR_P_W = 12;
  localparam int unsigned HDR_PARITY_BIT = 31;
  localparam int unsigned LOAD_HDR_PARITY_BIT = 63;

  // Payload of ENUM, WRITE and READ
  localparam int unsigned WORD_BITS = 32;
  localparam int unsigned ENUM_COUNT_W = 6;

  // Addresses
  localparam int unsigned ADDR_W = HDR_ADDR_W;
  localparam logic [ADDR_W-1:0] ADDR_BROADCAST = 6'd63;
  localparam logic [ADDR_W-1:0] ENUM_LAST_ADDR = 6'd61;
  localparam logic [ADDR_W-1:0] ENUM_OVERFLOW = 6'd63;

  // Node types and identity
  localparam logic [7:0] NODE_TYPE_SCAN = 8'd1;
  localparam logic [7:0] NODE_TYPE_REPAIR = 8'd2;
  localparam logic [15:0] NODE_ID_MAGIC = 16'h5053;

  // Node register indices
  localparam int unsigned REG_IDX_W = HDR_REG_W;
  localparam logic [REG_IDX_W-1:0] NREG_ID = 8'd0;
  localparam logic [REG_IDX_W-1:0] NREG_ADDR = 8'd1;
  localparam logic [REG_IDX_W-1:0] NREG_CTRL = 8'd2;
  localparam logic [REG_IDX_W-1:0] NREG_STATUS = 8'd3;
  localparam logic [REG_IDX_W-1:0] NREG_SLICE = 8'd4;
  localparam logic [REG_IDX_W-1:0] NREG_MODE = 8'd5;
  localparam logic [REG_IDX_W-1:0] NREG_FAIL_COUNT = 8'd6;
  localparam logic [REG_IDX_W-1:0] NREG_FIRST_FAIL = 8'd7;
  localparam logic [REG_IDX_W-1:0] NREG_LOAD_INDEX = 8'd8;
  localparam logic [REG_IDX_W-1:0] NREG_RCMD = 8'd4;

  // Node register fields
  localparam int unsigned CTRL_TEST_MODE_BIT = 0;
  localparam int unsigned CTRL_ENABLE_BIT = 1;
  localparam int unsigned ADDR_VALID_BIT = 8;

  localparam int unsigned NSTAT_HDR_ERR = 0;
  localparam int unsigned NSTAT_TRUNC = 1;
  localparam int unsigned NSTAT_CFG_ERR = 2;
  localparam int unsigned NSTAT_CAP_OVERRUN = 3;
  localparam int unsigned NSTAT_CAP_TIMEOUT = 4;
  localparam int unsigned NSTAT_BUSY_ERR = 5;
  localparam int unsigned NSTAT_FAIL = 6;
  localparam int unsigned NSTAT_SHIFT_OVERRUN = 7;
  localparam int unsigned NSTAT_W = 8;

  localparam int unsigned SLICE_OFFSET_LSB = 0;
  localparam int unsigned SLICE_OFFSET_W = 12;
  localparam int unsigned SLICE_NSI_LSB = 16;
  localparam int unsigned SLICE_NSO_LSB = 24;
  localparam int unsigned SLICE_COUNT_W = 5;

  localparam int unsigned MODE_RESP_LSB = 0;
  localparam int unsigned MODE_RESP_W = 2;
  localparam int unsigned MODE_CAP_HS_BIT = 4;
  localparam int unsigned MODE_SETTLE_LSB = 8;
  localparam int unsigned MODE_SETTLE_W = 3;

  typedef enum logic [1:0] {
    RESP_OFF      = 2'd0,
    RESP_COMPARE  = 2'd1,
    RESP_UNLOAD   = 2'd2,
    RESP_RESERVED = 2'd3
  } resp_mode_e;

  localparam int unsigned RCMD_CAPTURE_BIT = 0;
  localparam int unsigned RCMD_UPDATE_BIT = 1;

  localparam int unsigned COUNT16_W = 16;
  localparam int unsigned MAX_N_CH = 16;

  // Default cycles a scan node keeps the clock select stable, enough for a 100 MHz core clock
  localparam int unsigned MUX_SETTLE_DEFAULT = 12;

  // Quiet acknowledge cycles that end the wait after a timeout or RESET
  localparam int unsigned ACK_QUIET = 4;

  // Host sources
  typedef enum logic [1:0] {
    SRC_PINS   = 2'd0,
    SRC_STREAM = 2'd1,
    SRC_APB    = 2'd2,
    SRC_REPAIR = 2'd3
  } source_e;

  // Host buffers
  localparam int unsigned TX_DEPTH = 32;
  localparam int unsigned RX_DEPTH = 32;
  localparam int unsigned STREAM_RET_DEPTH = 128;
  localparam int unsigned ROUTE_DEPTH = 256;
  localparam int unsigned BUFFER_WORDS = 256;
  localparam int unsigned BUFFER_ADDR_W = 8;

  // Host registers, byte addresses
  localparam int unsigned APB_ADDR_W = 12;
  localparam logic [APB_ADDR_W-1:0] HREG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] HREG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] HREG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] HREG_ERR = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] HREG_ENUM = 12'h010;
  localparam logic [APB_ADDR_W-1:0] HREG_TX_DATA = 12'h014;
  localparam logic [APB_ADDR_W-1:0] HREG_TX_DATA_SOF = 12'h018;
  localparam logic [APB_ADDR_W-1:0] HREG_RX_DATA = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] HREG_FIFO_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] HREG_IRQ_STATUS = 12'h024;
  localparam logic [APB_ADDR_W-1:0] HREG_IRQ_ENABLE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] HREG_REPAIR_CMD = 12'h030;
  localparam logic [APB_ADDR_W-1:0] HREG_REPAIR_STATUS = 12'h034;
  localparam logic [APB_ADDR_W-1:0] HREG_FUSE_TIMEOUT = 12'h038;
  localparam logic [APB_ADDR_W-1:0] HREG_RB_COUNT = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] HREG_RB_CRC = 12'h040;
  localparam logic [APB_ADDR_W-1:0] HREG_RB_WINDOW = 12'h400;

  localparam logic [7:0] HOST_ID_MAGIC = 8'h50;

  // Host CTRL fields
  localparam int unsigned HCTRL_SRC_LSB = 0;
  localparam int unsigned HCTRL_FLUSH_BIT = 8;

  // Host STATUS fields
  localparam int unsigned HSTAT_ACTIVE_LSB = 0;
  localparam int unsigned HSTAT_PENDING = 2;
  localparam int unsigned HSTAT_FLUSHING = 3;
  localparam int unsigned HSTAT_IN_FRAME = 4;
  localparam int unsigned HSTAT_GAP = 5;
  localparam int unsigned HSTAT_RX_HELD = 6;
  localparam int unsigned HSTAT_REPAIR = 7;

  // Host ERR bits
  localparam int unsigned HERR_GAP = 0;
  localparam int unsigned HERR_NODE_OVERFLOW = 1;
  localparam int unsigned HERR_LATENCY = 2;
  localparam int unsigned HERR_HDR = 3;
  localparam int unsigned HERR_TRUNC = 4;
  localparam int unsigned HERR_FRAMING = 5;
  localparam int unsigned HERR_PIN_IGNORED = 6;
  localparam int unsigned HERR_TX_OVERFLOW = 7;
  localparam int unsigned HERR_W = 8;

  // Host interrupt causes
  localparam int unsigned IRQ_ENUM_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_REPAIR_DONE = 2;
  localparam int unsigned IRQ_REPAIR_ERR = 3;
  localparam int unsigned IRQ_W = 4;

  // Repair commands and states
  localparam int unsigned RCMD_FUSE_BIT = 0;
  localparam int unsigned RCMD_READBACK_BIT = 1;
  localparam int unsigned RCMD_SOFT_BIT = 2;

  typedef enum logic [1:0] {
    REPAIR_IDLE    = 2'd0,
    REPAIR_RUNNING = 2'd1,
    REPAIR_DONE    = 2'd2,
    REPAIR_FAILED  = 2'd3
  } repair_state_e;

  typedef enum logic [7:0] {
    RERR_NONE         = 8'd0,
    RERR_MAGIC        = 8'd1,
    RERR_COUNT        = 8'd2,
    RERR_CRC          = 8'd3,
    RERR_ORDER        = 8'd4,
    RERR_DUPLICATE    = 8'd5,
    RERR_RANGE        = 8'd6,
    RERR_FUSE_TIMEOUT = 8'd7,
    RERR_MISSING_NODE = 8'd8,
    RERR_NOT_REPAIR   = 8'd9,
    RERR_RB_OVERFLOW  = 8'd10,
    RERR_NOT_BUILT    = 8'd11,
    RERR_BUSY         = 8'd12,
    RERR_RETURN_LOST  = 8'd13,
    RERR_NODE_RESET   = 8'd14
  } repair_error_e;

  localparam int unsigned RSTAT_REFUSED_BIT = 2;

  // Repair image
  localparam logic [31:0] IMAGE_MAGIC = 32'h5250_5246;
  localparam int unsigned MAX_RECORDS = 126;
  localparam int unsigned REC_CHAIN_W = 4;
  localparam int unsigned REC_MEMORY_LSB = 4;
  localparam int unsigned REC_MEMORY_W = 6;
  localparam int unsigned MAX_CHAINS = 16;
  localparam int unsigned MAX_MEMORIES = 64;
  localparam int unsigned MIN_REG_BITS = 4;
  localparam int unsigned MAX_REG_BITS = 32;
  localparam logic [15:0] FUSE_TIMEOUT_RESET = 16'd1000;

  // Words of a 32-bit header or payload word at bus width W
  function automatic int unsigned words_of32(int unsigned width);
    return 32 / width;
  endfunction

  // Header parity: the XOR of every header bit must be 0
  function automatic logic header_parity_ok(logic [63:0] header, logic is_load);
    return is_load ? ~^header : ~^header[31:0];
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
