// Cycle model of the register block, written from the interface specification
package tb_regs_model_pkg;

  import pl_lbist_pkg::*;

  // Register addresses and values as the specification lists them
  localparam bit [11:0] A_ID = 12'h000;
  localparam bit [11:0] A_CAPABILITY = 12'h004;
  localparam bit [11:0] A_CTRL = 12'h008;
  localparam bit [11:0] A_TEST_MODE = 12'h00c;
  localparam bit [11:0] A_STATUS = 12'h010;
  localparam bit [11:0] A_ERROR = 12'h014;
  localparam bit [11:0] A_IRQ_STATUS = 12'h018;
  localparam bit [11:0] A_IRQ_ENABLE = 12'h01c;
  localparam bit [11:0] A_CFG_MODE = 12'h020;
  localparam bit [11:0] A_CFG_DOMAIN = 12'h024;
  localparam bit [11:0] A_CFG_CHAIN = 12'h028;
  localparam bit [11:0] A_CFG_PATTERNS = 12'h02c;
  localparam bit [11:0] A_CFG_INTERVAL = 12'h030;
  localparam bit [11:0] A_CFG_SEED_LO = 12'h034;
  localparam bit [11:0] A_CFG_SEED_HI = 12'h038;
  localparam bit [11:0] A_STATIC_MASK0 = 12'h040;
  localparam bit [11:0] A_SIG_LO = 12'h060;
  localparam bit [11:0] A_SIG_HI = 12'h064;
  localparam bit [11:0] A_MISR_LO = 12'h068;
  localparam bit [11:0] A_MISR_HI = 12'h06c;
  localparam bit [11:0] A_CYCLES_LO = 12'h070;
  localparam bit [11:0] A_CYCLES_HI = 12'h074;
  localparam bit [11:0] A_PATTERN = 12'h078;
  localparam bit [11:0] A_RESULT = 12'h07c;
  localparam bit [11:0] A_CHECKPOINT = 12'h100;

  localparam bit [31:0] ID_VALUE = 32'h504c_4253;

  // Staged registers: word index 8 to 14 and 16 to 23, with reset values and writable bits
  localparam int unsigned W_MODE = 8;
  localparam int unsigned W_DOMAIN = 9;
  localparam int unsigned W_CHAIN = 10;
  localparam int unsigned W_PATTERNS = 11;
  localparam int unsigned W_INTERVAL = 12;
  localparam int unsigned W_SEED_LO = 13;
  localparam int unsigned W_SEED_HI = 14;
  localparam int unsigned W_MASK0 = 16;

  localparam bit [31:0] MODE_BITS = 32'h0077_73f3;
  localparam bit [31:0] DOMAIN_BITS = 32'h0000_ff0f;
  localparam bit [31:0] CHAIN_BITS = 32'h0000_01ff;
  localparam bit [31:0] PATTERNS_BITS = 32'h00ff_ffff;
  localparam bit [31:0] INTERVAL_BITS = 32'h0000_ffff;

  localparam bit [31:0] MODE_RESET = 32'h0000_0010;
  localparam bit [31:0] DOMAIN_RESET = 32'h0000_000f;
  localparam bit [31:0] CHAIN_RESET = 32'h0000_0100;
  localparam bit [31:0] PATTERNS_RESET = 32'h0000_0001;
  localparam bit [31:0] INTERVAL_RESET = 32'h0000_0200;
  localparam bit [31:0] SEED_LO_RESET = 32'h0000_0001;

  localparam int unsigned IRQ_BIT_DONE = 0;
  localparam int unsigned IRQ_BIT_ERROR = 1;
  localparam int unsigned IRQ_BIT_ABORTED = 2;
  localparam int unsigned IRQ_BIT_INTERVAL = 3;

  localparam bit [7:0] CODE_CFG_LOCKED = 8'h04;

  typedef enum int {
    KIND_UNMAPPED,
    KIND_READ_ONLY,
    KIND_PLAIN,
    KIND_STAGED,
    KIND_CHECKPOINT
  } reg_kind_e;

  // Everything the block sees in one cycle
  typedef struct {
    bit        rst_top_n;
    bit        psel;
    bit        penable;
    bit        pwrite;
    bit [11:0] paddr;
    bit [31:0] pwdata;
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
  } cycle_in_t;

  // What the block must show in one cycle
  typedef struct {
    bit         in_reset;
    bit         pready;
    bit access;
    bit         pslverr;
    bit         rdata_known;
    bit [31:0]  rdata;
    bit         start_req;
    bit         abort_req;
    bit         apply_req;
    bit         test_mode;
    bit         irq;
    bit         outputs_known;
    run_cfg_t   staged_run;
    pat_cfg_t   staged_pat;
    bit         active_known;
    run_cfg_t   active_run;
    pat_cfg_t   active_pat;
    sched_t     active_sched;
    bit         ckpt_a_known;
    bit [63:0]  ckpt_a;
  } expect_t;

  function automatic reg_kind_e kind_of(bit [11:0] addr);
    if (addr[1:0] != 2'b00) return KIND_UNMAPPED;
    if (addr >= 12'h100 && addr <= 12'h1fc) return KIND_CHECKPOINT;
    if (addr >= 12'h080) return KIND_UNMAPPED;
    case (addr)
      A_ID, A_CAPABILITY, A_STATUS, A_ERROR, A_SIG_LO, A_SIG_HI, A_MISR_LO, A_MISR_HI, A_CYCLES_LO,
      A_CYCLES_HI, A_PATTERN, A_RESULT:
      return KIND_READ_ONLY;
      A_CTRL, A_TEST_MODE, A_IRQ_STATUS, A_IRQ_ENABLE: return KIND_PLAIN;
      12'h03c: return KIND_UNMAPPED;
      default: return KIND_STAGED;
    endcase
  endfunction

  class regs_model;
    // Build
    bit hold_latch_en;
    bit decomp_en;
    bit mask_en;
    int unsigned se_pipe;
    int unsigned hu_pipe;

    // Edges in a row that sampled the top-level reset high
    int unsigned high_edges;

    // Register state
    bit [31:0] word[32];
    bit test_mode;
    bit [3:0] irq_status;
    bit [3:0] irq_enable;
    bit [7:0] error;
    bit irq;
    bit [63:0] sig;
    bit [4:0] last_interval;
    bit [31:0] hold_sig;
    bit [31:0] hold_misr;
    bit [31:0] hold_cycles;
    bit start_req;
    bit abort_req;
    bit apply_req;
    bit done_before;
    bit aborted_before;
    bit sig_valid_before;
    bit active_known;
    run_cfg_t active_run;
    pat_cfg_t active_pat;
    sched_t active_sched;

    // TDR port. An access lands somewhere in the window after its request is taken, so the
    // model commits it at the end of the window and treats what it may change as unknown until
    // then. The tests keep everything the access reads still during the window. A test that
    // pins the serve cycle instead passes it as the window and marks the access exact, and the
    // model then checks every cycle.
    bit [31:0] tdr_hold_sig;
    bit [31:0] tdr_hold_misr;
    bit [31:0] tdr_hold_cycles;
    bit tdr_open;
    bit tdr_exact;
    int unsigned tdr_left;
    bit tdr_write;
    bit [11:0] tdr_addr;
    bit [31:0] tdr_wdata;
    bit tdr_overlap;
    bit tdr_answered;
    bit tdr_err;
    bit tdr_known;
    bit [31:0] tdr_rdata;
    int unsigned quiet_left;

    // Checkpoint table, never reset
    bit [31:0] ckpt_low[32];
    bit [31:0] ckpt_high[32];
    bit ckpt_low_known[32];
    bit ckpt_high_known[32];
    bit ckpt_a_valid;
    bit ckpt_a_known;
    bit [63:0] ckpt_a;

    function new(bit with_hold_latch, bit with_decomp, bit with_mask, int unsigned se_stages,
                 int unsigned hu_stages);
      hold_latch_en = with_hold_latch;
      decomp_en = with_decomp;
      mask_en = with_mask;
      se_pipe = se_stages;
      hu_pipe = hu_stages;
      high_edges = 0;
      for (int k = 0; k < 32; k++) begin
        ckpt_low_known[k]  = 1'b0;
        ckpt_high_known[k] = 1'b0;
      end
      ckpt_a_valid = 1'b0;
      tdr_open = 1'b0;
      tdr_exact = 1'b0;
      tdr_answered = 1'b0;
      quiet_left = 0;
      reset_state();
    endfunction

    function bit in_reset();
      return high_edges < 3;
    endfunction

    function bit [31:0] capability();
      return {
        8'd32, 4'd0, 4'd4, 4'(hu_pipe), 4'(se_pipe), 4'd0, 1'b1, mask_en, decomp_en, hold_latch_en
      };
    endfunction

    function void reset_state();
      for (int w = 0; w < 32; w++) word[w] = '0;
      word[W_MODE] = MODE_RESET;
      word[W_DOMAIN] = DOMAIN_RESET;
      word[W_CHAIN] = CHAIN_RESET;
      word[W_PATTERNS] = PATTERNS_RESET;
      word[W_INTERVAL] = INTERVAL_RESET;
      word[W_SEED_LO] = SEED_LO_RESET;
      test_mode = 1'b0;
      irq_status = '0;
      irq_enable = '0;
      error = '0;
      irq = 1'b0;
      sig = '0;
      last_interval = '0;
      hold_sig = '0;
      hold_misr = '0;
      hold_cycles = '0;
      tdr_hold_sig = '0;
      tdr_hold_misr = '0;
      tdr_hold_cycles = '0;
      start_req = 1'b0;
      abort_req = 1'b0;
      apply_req = 1'b0;
      done_before = 1'b0;
      aborted_before = 1'b0;
      sig_valid_before = 1'b0;
      active_known = 1'b0;
    endfunction

    function bit [31:0] writable_bits(int unsigned w);
      case (w)
        W_MODE: return MODE_BITS;
        W_DOMAIN: return DOMAIN_BITS;
        W_CHAIN: return CHAIN_BITS;
        W_PATTERNS: return PATTERNS_BITS;
        W_INTERVAL: return INTERVAL_BITS;
        W_SEED_LO, W_SEED_HI: return '1;
        default: return (w >= W_MASK0 && w < W_MASK0 + 8 && mask_en) ? '1 : '0;
      endcase
    endfunction

    function run_cfg_t run_of();
      run_cfg_t r;
      r.chain_len = word[W_CHAIN][8:0];
      r.pattern_count = word[W_PATTERNS][23:0];
      r.interval_len = word[W_INTERVAL][15:0];
      r.seed = {word[W_SEED_HI], word[W_SEED_LO]};
      r.topup_en = word[W_MODE][12];
      r.scanout_en = word[W_MODE][13];
      r.compare_en = word[W_MODE][14];
      return r;
    endfunction

    function pat_cfg_t pat_of();
      pat_cfg_t p;
      p.mode = launch_mode_e'(word[W_MODE][1:0]);
      p.divider = word[W_MODE][7:4];
      p.stagger_en = word[W_MODE][8];
      p.ppm_en = word[W_MODE][9];
      p.se_settle = word[W_MODE][18:16];
      p.hu_settle = word[W_MODE][22:20];
      p.domain_en = word[W_DOMAIN][3:0];
      for (int d = 0; d < 4; d++) p.spacing_m1[d] = word[W_DOMAIN][8+2*d+:2];
      for (int m = 0; m < 8; m++) p.static_mask[32*m+:32] = word[W_MASK0+m];
      return p;
    endfunction

    function bit access_now(const ref cycle_in_t x);
      return !in_reset() && x.psel && x.penable;
    endfunction

    // INTERVAL is set in the cycle after o_sig_valid (t + 4), when SIG shows the new value
    function bit [3:0] irq_events_now(const ref cycle_in_t x);
      bit [3:0] e;
      e = '0;
      e[IRQ_BIT_DONE] = x.done && !done_before;
      e[IRQ_BIT_ABORTED] = x.aborted && !aborted_before;
      e[IRQ_BIT_INTERVAL] = sig_valid_before;
      return e;
    endfunction

    // Outcome of an access in this cycle
    function void outcome(const ref cycle_in_t x, output bit err, output bit known,
                          output bit [31:0] data, input bit tdr_port = 1'b0);
      reg_kind_e kind;
      int unsigned w;
      bit [4:0] entry;
      kind = kind_of(x.paddr);
      w = int'(x.paddr[6:2]);
      entry = x.paddr[7:3];
      err = 1'b0;
      known = 1'b1;
      data = '0;
      case (kind)
        KIND_UNMAPPED: err = 1'b1;
        KIND_READ_ONLY: err = x.pwrite;
        KIND_STAGED: err = x.pwrite && (x.checking || x.apply_pending);
        KIND_CHECKPOINT: err = x.pwrite && (x.busy || x.checking);
        default: err = 1'b0;
      endcase
      if (x.pwrite) begin
        // Read data of a write is only defined for a refused one
        known = err;
        return;
      end
      if (err) return;
      if (!tdr_port && tdr_may_change(x.paddr)) known = 1'b0;
      case (kind)
        KIND_CHECKPOINT: begin
          if (x.paddr[2]) begin
            known = known && ckpt_high_known[entry];
            data  = ckpt_high[entry];
          end else begin
            known = known && ckpt_low_known[entry];
            data  = ckpt_low[entry];
          end
        end
        KIND_STAGED: data = word[w];
        default: begin
          case (x.paddr)
            A_ID: data = ID_VALUE;
            A_CAPABILITY: data = capability();
            A_CTRL: data = '0;
            A_TEST_MODE: data = 32'(test_mode);
            A_STATUS:
            data = 32'({
              x.checking,
              x.apply_pending,
              x.tm_ready,
              x.tm_active,
              x.aborted,
              x.fail,
              x.pass,
              x.done,
              x.busy
            });
            A_ERROR: data = 32'(error);
            A_IRQ_STATUS: data = 32'(irq_status | irq_events_now(x));
            A_IRQ_ENABLE: data = 32'(irq_enable);
            A_SIG_LO: data = sig[31:0];
            A_SIG_HI: data = tdr_port ? tdr_hold_sig : hold_sig;
            A_MISR_LO: data = x.misr[31:0];
            A_MISR_HI: data = tdr_port ? tdr_hold_misr : hold_misr;
            A_CYCLES_LO: data = x.run_cycles[31:0];
            A_CYCLES_HI: data = tdr_port ? tdr_hold_cycles : hold_cycles;
            A_PATTERN: data = 32'(x.pattern_index);
            A_RESULT:
            data = {
              11'd0, last_interval, x.first_fail_valid, 2'd0, x.first_fail, 2'd0, x.fail_count
            };
            default: data = '0;
          endcase
        end
      endcase
    endfunction

    // Words whose APB read the open TDR write can change
    function bit tdr_may_change(bit [11:0] addr);
      reg_kind_e kind;
      if (!tdr_open || !tdr_write || tdr_exact) return 1'b0;
      kind = kind_of(tdr_addr);
      if (addr == tdr_addr) return 1'b1;
      if (addr == A_ERROR || addr == A_IRQ_STATUS)
        return kind == KIND_STAGED || tdr_addr == A_IRQ_STATUS;
      return 1'b0;
    endfunction

    // Request taken at the TCK edge that leaves Update-DR
    function void tdr_begin(bit write, bit [11:0] addr, bit [31:0] wdata, int unsigned window,
                            bit exact = 1'b0);
      tdr_open = 1'b1;
      tdr_exact = exact;
      tdr_left = window;
      tdr_write = write;
      tdr_addr = addr;
      tdr_wdata = wdata;
      tdr_overlap = 1'b0;
      tdr_answered = 1'b0;
    endfunction

    function expect_t predict(const ref cycle_in_t x);
      expect_t e;
      e.in_reset = in_reset();
      e.pready = !in_reset();
      e.access = access_now(x);
      e.pslverr = 1'b0;
      e.rdata_known = 1'b0;
      e.rdata = '0;
      if (e.access) outcome(x, e.pslverr, e.rdata_known, e.rdata);
      e.start_req = start_req;
      e.abort_req = abort_req;
      e.apply_req = apply_req;
      e.test_mode = test_mode;
      e.irq = irq;
      e.outputs_known = !(tdr_open && tdr_write && !tdr_exact) && quiet_left == 0;
      e.staged_run = run_of();
      e.staged_pat = pat_of();
      e.active_known = active_known;
      e.active_run = active_run;
      e.active_pat = active_pat;
      e.active_sched = active_sched;
      e.ckpt_a_known = ckpt_a_valid && ckpt_a_known;
      e.ckpt_a = ckpt_a;
      return e;
    endfunction

    // Advance over the clock edge at the end of the cycle
    function void step(const ref cycle_in_t x);
      bit access;
      bit err;
      bit known;
      bit [31:0] data;
      reg_kind_e kind;
      int unsigned w;
      bit [4:0] entry;
      bit [3:0] events_now;
      bit [3:0] clear;
      bit locked_error;
      cycle_in_t tdr_in;
      bit tdr_err_now;
      bit tdr_known_now;
      bit [31:0] tdr_data_now;
      reg_kind_e tdr_kind;
      int unsigned tdr_word;
      bit [4:0] tdr_entry;
      bit tdr_now;

      access = access_now(x);
      kind = kind_of(x.paddr);
      w = int'(x.paddr[6:2]);
      entry = x.paddr[7:3];
      err = 1'b0;
      if (access) outcome(x, err, known, data);

      // Checkpoint table: port A reads the old data, a completed write lands even if reset follows
      ckpt_a_valid = x.ckpt_rd_en;
      if (x.ckpt_rd_en) begin
        ckpt_a_known = ckpt_low_known[x.ckpt_rd_addr] && ckpt_high_known[x.ckpt_rd_addr];
        ckpt_a = {ckpt_high[x.ckpt_rd_addr], ckpt_low[x.ckpt_rd_addr]};
      end
      if (tdr_open && tdr_write && !tdr_exact && access && x.pwrite && x.paddr == tdr_addr)
        tdr_overlap = 1'b1;
      if (quiet_left > 0) quiet_left--;

      if (access && x.pwrite && !err && kind == KIND_CHECKPOINT) begin
        if (x.paddr[2]) begin
          ckpt_high[entry] = x.pwdata;
          ckpt_high_known[entry] = 1'b1;
        end else begin
          ckpt_low[entry] = x.pwdata;
          ckpt_low_known[entry] = 1'b1;
        end
      end

      // Reset
      if (!x.rst_top_n) begin
        high_edges = 0;
        reset_state();
        if (tdr_open) $error("TDR access open across an i_clk reset");
        tdr_open = 1'b0;
        return;
      end
      if (high_edges < 3) high_edges++;
      if (high_edges < 3) begin
        reset_state();
        return;
      end

      events_now = irq_events_now(x);
      clear = '0;
      locked_error = access && x.pwrite && err && kind == KIND_STAGED;

      // Next interrupt output from this cycle's status
      irq = ((irq_status | events_now) & irq_enable) != '0;

      start_req = 1'b0;
      abort_req = 1'b0;
      apply_req = 1'b0;

      // Active copy takes the staged registers as they are in this cycle
      if (x.copy_run) begin
        active_run = run_of();
      end
      if (x.copy_run || x.copy_pat) begin
        active_pat   = pat_of();
        active_sched = x.staged_sched;
      end
      if (x.copy_run) active_known = 1'b1;

      if (access && !err) begin
        if (x.pwrite) begin
          case (kind)
            KIND_STAGED: word[w] = x.pwdata & writable_bits(w);
            KIND_PLAIN: begin
              case (x.paddr)
                A_CTRL: begin
                  abort_req = x.pwdata[1];
                  start_req = x.pwdata[0] && !x.pwdata[1];
                  apply_req = x.pwdata[2] && !x.pwdata[1];
                end
                A_TEST_MODE: test_mode = x.pwdata[0];
                A_IRQ_STATUS: clear = x.pwdata[3:0];
                A_IRQ_ENABLE: irq_enable = x.pwdata[3:0];
                default: ;
              endcase
            end
            default: ;
          endcase
        end else begin
          case (x.paddr)
            A_SIG_LO: hold_sig = sig[63:32];
            A_MISR_LO: hold_misr = x.misr[63:32];
            A_CYCLES_LO: hold_cycles = x.run_cycles[63:32];
            default: ;
          endcase
        end
      end

      // TDR access at the end of its window, after the APB access of this cycle
      tdr_now = tdr_open && tdr_left == 0;
      if (tdr_open && tdr_left > 0) tdr_left--;
      if (tdr_now) begin
        tdr_in = x;
        tdr_in.pwrite = tdr_write;
        tdr_in.paddr = tdr_addr;
        tdr_in.pwdata = tdr_wdata;
        tdr_kind = kind_of(tdr_addr);
        tdr_word = int'(tdr_addr[6:2]);
        tdr_entry = tdr_addr[7:3];
        tdr_open = 1'b0;
        outcome(tdr_in, tdr_err_now, tdr_known_now, tdr_data_now, 1'b1);
        tdr_answered = 1'b1;
        tdr_err = tdr_err_now;
        tdr_known = tdr_write || tdr_known_now;
        tdr_rdata = tdr_write ? 32'h0 : tdr_data_now;
        quiet_left = tdr_exact ? 0 : 3;
        if (tdr_overlap && tdr_kind != KIND_CHECKPOINT)
          $error("APB and TDR writes to 0x%03h meet outside the checkpoint table", tdr_addr);
        if (tdr_write && tdr_err_now && tdr_kind == KIND_STAGED) locked_error = 1'b1;
        if (tdr_write && !tdr_err_now) begin
          case (tdr_kind)
            KIND_CHECKPOINT: begin
              // Order against an APB write in the window is unknown
              if (tdr_addr[2]) begin
                ckpt_high[tdr_entry] = tdr_wdata;
                ckpt_high_known[tdr_entry] = !tdr_overlap;
              end else begin
                ckpt_low[tdr_entry] = tdr_wdata;
                ckpt_low_known[tdr_entry] = !tdr_overlap;
              end
            end
            KIND_STAGED: word[tdr_word] = tdr_wdata & writable_bits(tdr_word);
            KIND_PLAIN: begin
              case (tdr_addr)
                A_CTRL: begin
                  abort_req = tdr_wdata[1];
                  start_req = tdr_wdata[0] && !tdr_wdata[1];
                  apply_req = tdr_wdata[2] && !tdr_wdata[1];
                end
                A_TEST_MODE: test_mode = tdr_wdata[0];
                A_IRQ_STATUS: clear |= tdr_wdata[3:0];
                A_IRQ_ENABLE: irq_enable = tdr_wdata[3:0];
                default: ;
              endcase
            end
            default: ;
          endcase
        end else if (!tdr_write && !tdr_err_now) begin
          case (tdr_addr)
            A_SIG_LO: tdr_hold_sig = sig[63:32];
            A_MISR_LO: tdr_hold_misr = x.misr[63:32];
            A_CYCLES_LO: tdr_hold_cycles = x.run_cycles[63:32];
            default: ;
          endcase
        end
      end

      // Interrupt status and error code
      irq_status = irq_status & ~clear;
      irq_status |= events_now;
      if (x.err_valid || locked_error) irq_status[IRQ_BIT_ERROR] = 1'b1;
      if (x.err_valid) error = x.err_code;
      else if (locked_error) error = CODE_CFG_LOCKED;
      else if (clear[IRQ_BIT_ERROR]) error = '0;

      // Interval snapshot
      if (x.sig_valid) begin
        sig = x.sig_value;
        last_interval = x.sig_index;
      end

      done_before = x.done;
      aborted_before = x.aborted;
      sig_valid_before = x.sig_valid;
    endfunction

  endclass

endpackage
