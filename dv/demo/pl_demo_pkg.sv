// Demonstrator partition constants, DRAM timing and state layout
package pl_demo_pkg;

  // Scan structure, read by the testbench and by elaboration checks only
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned DEMO_NUM_CHAINS = 16;
  localparam int unsigned DEMO_CHAIN_LEN = 250;
  localparam int unsigned DEMO_NUM_DOMAINS = 4;
  localparam int unsigned DEMO_CHAINS_PER_DOMAIN = DEMO_NUM_CHAINS / DEMO_NUM_DOMAINS;
  localparam int unsigned DEMO_DOMAIN_CELLS = DEMO_CHAINS_PER_DOMAIN * DEMO_CHAIN_LEN;
  localparam int unsigned DEMO_NUM_CELLS = DEMO_NUM_CHAINS * DEMO_CHAIN_LEN;

  // Every cell that can capture an X sits on these two chains of domain 3
  localparam int unsigned DEMO_X_CHAIN_FIRST = 14;
  localparam int unsigned DEMO_X_CHAIN_COUNT = 2;
  localparam logic [DEMO_NUM_CHAINS-1:0] DEMO_X_CHAIN_MASK = 16'hC000;
  localparam int unsigned DEMO_X_CELLS = DEMO_X_CHAIN_COUNT * DEMO_CHAIN_LEN;
  /* verilator lint_on UNUSEDPARAM */

  // Command memory
  localparam int unsigned DEMO_SRAM_DEPTH = 32;
  localparam int unsigned DEMO_SRAM_ADDR_W = 5;
  localparam int unsigned DEMO_SRAM_WIDTH = 32;

  // Chain c belongs to domain c / 4, and its cell i is bit c * DEMO_CHAIN_LEN + i of the state
  function automatic int unsigned demo_chain_domain(int unsigned chain);
    return chain / DEMO_CHAINS_PER_DOMAIN;
  endfunction

  function automatic int unsigned demo_cell_index(int unsigned chain, int unsigned position);
    return chain * DEMO_CHAIN_LEN + position;
  endfunction

  // Statistics step in LFSR order, so a counter needs no carry chain. Software turns a value back
  // into a count with a lookup. XNOR feedback keeps the reset value 0 on the sequence.
  function automatic logic [31:0] stat_count(logic [31:0] value, int unsigned width,
                                             logic count_en);
    logic [31:0] taps;
    logic [31:0] next;
    unique case (width)
      8: taps = 32'h0000_00b8;
      12: taps = 32'h0000_0829;
      13: taps = 32'h0000_100d;
      16: taps = 32'h0000_d008;
      24: taps = 32'h00e1_0000;
      32: taps = 32'h8020_0003;
      default: taps = '0;
    endcase
    next = (value << 1) | 32'(~^(value & taps));
    next &= 32'((64'd1 << width) - 1);
    return count_en ? next : value;
  endfunction

  // DRAM slice sizes
  localparam int unsigned NUM_BANKS = 16;
  localparam int unsigned BANK_W = 4;
  localparam int unsigned GROUP_BANKS = 8;
  localparam int unsigned ROW_W = 14;
  localparam int unsigned COL_W = 6;
  localparam int unsigned TAG_W = 5;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned QUEUE_IDX_W = 4;
  localparam int unsigned AGE_W = 4;
  localparam int unsigned SKID_DEPTH = 2;
  localparam int unsigned TRACE_DEPTH = 8;
  localparam int unsigned TRACE_IDX_W = 3;
  localparam int unsigned FAW_SLOTS = 4;
  localparam int unsigned READ_LATENCY = 16;
  localparam int unsigned WRITE_LATENCY = 8;

  // DRAM timing in controller clocks, each loaded as value - 1 into a down-counter
  localparam int unsigned T_RCD = 18;
  localparam int unsigned T_RP = 18;
  localparam int unsigned T_RAS = 40;
  localparam int unsigned T_RC = 58;
  localparam int unsigned T_WR = 20;
  localparam int unsigned T_RTP = 8;
  localparam int unsigned T_RRD = 6;
  localparam int unsigned T_FAW = 24;
  localparam int unsigned T_CCD = 4;
  localparam int unsigned T_WTR = 10;
  localparam int unsigned T_RTW = 12;
  localparam int unsigned T_RFC = 120;
  localparam int unsigned T_REFI = 780;
  localparam int unsigned T_REFI_HOT = 390;
  localparam int unsigned PAGE_IDLE = 48;
  localparam int unsigned HOT_HOLD = 255;

  // Refresh policy
  localparam int unsigned REF_PENDING_MAX = 8;
  localparam int unsigned REF_URGENT = 6;
  localparam int unsigned RAA_MAX = 200;
  localparam int unsigned RAA_REF_DEC = 64;

  typedef enum logic [2:0] {
    DRAM_NOP = 3'd0,
    DRAM_ACT = 3'd1,
    DRAM_RD  = 3'd2,
    DRAM_WR  = 3'd3,
    DRAM_PRE = 3'd4,
    DRAM_REF = 3'd5
  } dram_cmd_e;

  typedef enum logic [1:0] {
    REF_IDLE  = 2'd0,
    REF_DRAIN = 2'd1,
    REF_BUSY  = 2'd2
  } ref_state_e;

  // Request descriptor, one command memory word, even parity over the whole word
  typedef struct packed {
    logic              parity;
    logic [TAG_W-1:0]  tag;
    logic [COL_W-1:0]  col;
    logic [ROW_W-1:0]  row;
    logic [BANK_W-1:0] bank;
    logic              write;
    logic              valid;
  } desc_t;

  // Command on the DRAM command bus
  typedef struct packed {
    dram_cmd_e         cmd;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [TAG_W-1:0]  tag;
  } issue_t;

  // Domains 0 and 1: eight banks each
  typedef struct packed {
    logic             open;
    logic [ROW_W-1:0] row;
    logic [4:0]       t_rcd;
    logic [5:0]       t_ras;
    logic [5:0]       t_rc;
    logic [4:0]       t_rp;
    logic [4:0]       t_wr;
    logic [3:0]       t_rtp;
    logic [5:0]       idle;
    logic             col_ok;
    logic             act_ok;
    logic             pre_ok;
    logic             expired;
  } bank_t;

  typedef struct packed {
    logic [15:0] act;
    logic [15:0] rd;
    logic [15:0] wr;
    logic [15:0] hit;
  } bank_stats_t;

  typedef struct packed {
    logic [15:0]                   open_cycles;
    logic [15:0]                   miss_count;
    logic [7:0]                    pre_count;
    bank_stats_t [GROUP_BANKS-1:0] stats;
    bank_t [GROUP_BANKS-1:0]       bank;
  } group_state_t;

  // Domain 2: command queue, arbiter and data bus
  typedef struct packed {
    logic              valid;
    logic              write;
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
    logic [COL_W-1:0]  col;
    logic [TAG_W-1:0]  tag;
    logic [AGE_W-1:0]  age;
    logic              hit;
  } entry_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } burst_t;

  typedef struct packed {
    logic [15:0]                bus_idle;
    logic [QUEUE_IDX_W:0]       watermark;
    logic [23:0]                act_total;
    logic [23:0]                col_total;
    logic [23:0]                pre_total;
    logic [31:0]                cycle_count;
    logic [31:0]                latency_sum;
    logic [15:0]                starve_count;
    logic [12:0]                full_count;
    logic [23:0]                read_done;
    logic [23:0]                write_done;
    burst_t [WRITE_LATENCY-1:0] write_pipe;
    burst_t [READ_LATENCY-1:0]  read_pipe;
    logic [3:0]                 t_rtw;
    logic [3:0]                 t_wtr;
    logic [2:0]                 t_ccd;
    logic                       ccd_done;
    logic                       wtr_done;
    logic                       rtw_done;
    issue_t                     issue;
    entry_t [QUEUE_DEPTH-1:0]   entries;
  } sched_state_t;

  // Domain 3, chains 12 and 13: refresh, activate windows, front end
  typedef struct packed {
    logic [11:0]                 backpressure;
    logic [3:0]                  pending_peak;
    logic [7:0]                  raa_peak;
    logic [31:0]                 ref_busy_cycles;
    logic [15:0]                 rfm_urgent_count;
    logic [23:0]                 drain_cycles;
    logic [31:0]                 hot_cycles;
    logic [15:0]                 alert_count;
    logic [23:0]                 fetch_count;
    logic [23:0]                 rrd_stall;
    logic [23:0]                 faw_stall;
    logic [23:0]                 ref_count;
    logic [NUM_BANKS-1:0][7:0]   raa;
    logic [7:0]                  hot_timer;
    logic                        hot;
    logic                        alert_prev;
    desc_t [SKID_DEPTH-1:0]      skid;
    logic [DEMO_SRAM_ADDR_W-1:0] wr_ptr;
    logic [DEMO_SRAM_ADDR_W-1:0] rd_ptr;
    logic [2:0]                  t_rrd;
    logic                        rrd_done;
    logic                        faw_free;
    logic [FAW_SLOTS-1:0][4:0]   faw;
    ref_state_e                  ref_state;
    logic [6:0]                  rfc;
    logic [3:0]                  ref_pending;
    logic [9:0]                  refi;
  } ctrl_state_t;

  // Domain 3, chains 14 and 15: read data register, synchronizer and what they feed
  typedef struct packed {
    logic [13:0]                  alert_stamp;
    logic [15:0]                  alert_cycles;
    logic [15:0]                  parity_errors;
    logic [TRACE_IDX_W-1:0]       trace_ptr;
    logic [TRACE_DEPTH-1:0][47:0] trace;
    logic                         alert_sync;
    logic                         alert_meta;
    desc_t                        desc;
    logic                         rdata_valid;
    logic [DEMO_SRAM_WIDTH-1:0]   rdata;
  } xside_state_t;

  typedef struct packed {
    xside_state_t xside;
    ctrl_state_t  ctrl;
  } front_state_t;

  // Whole partition, domain 0 in the low bits
  typedef struct packed {
    front_state_t d3;
    sched_state_t d2;
    group_state_t d1;
    group_state_t d0;
  } demo_state_t;

  // Cells whose D is the unsynchronized input, so that D can change at their clock edge
  function automatic logic [DEMO_NUM_CELLS-1:0] demo_async_cells();
    demo_state_t cells = '0;
    cells.d3.xside.alert_meta = 1'b1;
    return cells;
  endfunction

  // Position just after the first occurrence of key in text, or -1
  function automatic int demo_path_after(string text, string key);
    for (int i = 0; i + key.len() <= text.len(); i++) begin
      if (text.substr(i, i + key.len() - 1) == key) return i + key.len();
    end
    return -1;
  endfunction

  // Those cells of one chain, from an instance path inside its register (g_chain[c].u_chain)
  function automatic logic [DEMO_CHAIN_LEN-1:0] demo_async_mask(string path);
    logic [DEMO_NUM_CELLS-1:0] cells;
    int after;
    int chain;
    cells = demo_async_cells();
    after = demo_path_after(path, "g_chain[");
    if (after < 0 || demo_path_after(path, "].u_chain.") < 0) return '0;
    chain = path.substr(after, path.len() - 1).atoi();
    if (chain >= DEMO_NUM_CHAINS) return '0;
    return cells[demo_cell_index(chain, 0)+:DEMO_CHAIN_LEN];
  endfunction

endpackage
