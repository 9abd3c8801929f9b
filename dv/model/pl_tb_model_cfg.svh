// Configuration decode, capture placement, overhead and the START/APPLY checks
class pl_tb_model_cfg;

  // Shortest load accepted at START. Only the model's own unit test lowers it, to work through
  // small timelines by hand.
  static int unsigned min_chain_len = MIN_CHAIN_LEN;

  static function pl_tb_run_t decode_run(bit [31:0] cfg_mode, bit [31:0] cfg_chain,
                                         bit [31:0] cfg_patterns, bit [31:0] cfg_interval,
                                         bit [31:0] seed_lo, bit [31:0] seed_hi);
    pl_tb_run_t run;
    run.chain_len = 32'(cfg_chain[8:0]);
    run.patterns = 32'(cfg_patterns[23:0]);
    run.interval = 32'(cfg_interval[15:0]);
    run.seed = {seed_hi, seed_lo};
    run.topup = cfg_mode[TOPUP_BIT];
    run.scanout = cfg_mode[SCANOUT_BIT];
    run.compare = cfg_mode[COMPARE_BIT];
    return run;
  endfunction

  static function pl_tb_pat_t decode_pat(bit [31:0] cfg_mode, bit [31:0] cfg_domain,
                                         bit [255:0] static_mask, bit mask_en);
    pl_tb_pat_t pat;
    pat.mode = launch_mode_e'(cfg_mode[MODE_LSB+:2]);
    pat.divider = 32'(cfg_mode[DIVIDER_LSB+:4]);
    pat.stagger = cfg_mode[STAGGER_BIT];
    pat.ppm = cfg_mode[PPM_BIT];
    pat.se_settle = 32'(cfg_mode[SE_SETTLE_LSB+:3]);
    pat.hu_settle = 32'(cfg_mode[HU_SETTLE_LSB+:3]);
    pat.domain_en = cfg_domain[DOMAIN_EN_LSB+:4];
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pat.spacing[d] = 32'(cfg_domain[SPACING_LSB+2*d+:2]) + 1;
    end
    pat.static_mask = mask_en ? static_mask : '0;
    place(pat.domain_en, pat.spacing, pat.stagger, pat.offset, pat.window);
    return pat;
  endfunction

  static function int unsigned distance(int unsigned a, int unsigned b);
    return (a > b) ? a - b : b - a;
  endfunction

  // Stagger placement in order of descending spacing, ties to the lower domain
  static function void place(bit [3:0] domain_en, int unsigned spacing[NUM_DOMAINS], bit stagger,
                             output int unsigned offset[NUM_DOMAINS], output int unsigned window);
    bit [3:0] placed;
    int unsigned span;
    placed = '0;
    window = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) offset[d] = 0;

    for (int p = 4; p >= 1; p--) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        bit fits;
        if (!domain_en[d] || spacing[d] != p) continue;
        if (stagger) begin
          for (int unsigned x = 0; x < 64; x++) begin
            fits = 1;
            for (int e = 0; e < NUM_DOMAINS; e++) begin
              int unsigned gap;
              if (!placed[e]) continue;
              gap = (spacing[d] > spacing[e]) ? spacing[d] : spacing[e];
              if (distance(
                      x, offset[e]
                  ) < gap || distance(
                      x, offset[e] + spacing[e]
                  ) < gap || distance(
                      x + spacing[d], offset[e]
                  ) < gap || distance(
                      x + spacing[d], offset[e] + spacing[e]
                  ) < gap)
                fits = 0;
            end
            if (fits) begin
              offset[d] = x;
              break;
            end
          end
        end
        placed[d] = 1;
      end
    end

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (!domain_en[d]) continue;
      span = offset[d] + spacing[d] + 1;
      if (span > window) window = span;
    end
  endfunction

  static function int unsigned pos(int value);
    return (value > 0) ? value : 0;
  endfunction

  static function int unsigned overhead(pl_tb_pat_t pat);
    int se = pat.se_settle;
    int hu = pat.hu_settle;
    int d = pat.divider;
    int w = pat.window;
    case (pat.mode)
      MODE_LOC: return pos(1 + se - d) + w + se;
      MODE_LOS: return pos(w + se - d);
      MODE_ES:  return pos(2 + hu - d) + pos(1 + se - d) + w + ((se > hu) ? se : hu);
      default:  return 0;
    endcase
  endfunction

  // Configuration checks, first failing one wins. APPLY runs the pattern-level ones only.
  static function err_code_e check(pl_tb_run_t run, pl_tb_pat_t pat, bit hold_latch_en,
                                   bit decomp_en, bit mask_en, bit is_apply,
                                   launch_mode_e active_mode = MODE_LOC);
    bit channels = run.topup || run.scanout || pat.ppm;
    bit [3:0] short_se = '0;
    bit [3:0] short_hu = '0;

    for (int d = 0; d < NUM_DOMAINS; d++) begin
      short_se[d] = pat.domain_en[d] && (pat.se_settle >= pat.spacing[d]);
      short_hu[d] = pat.domain_en[d] && (pat.hu_settle >= pat.spacing[d]);
    end

    if (pat.mode == MODE_RSV) return ERR_MODE_INVALID;
    if (is_apply && pat.mode != active_mode) return ERR_MODE_INVALID;
    if (pat.mode == MODE_ES && !hold_latch_en) return ERR_NO_HOLD_LATCH;
    if (channels && !decomp_en) return ERR_NO_DECOMP;
    if (pat.ppm && !mask_en) return ERR_NO_MASK;
    if (pat.divider == 0 || pat.divider > MAX_DIVIDER) return ERR_DIVIDER;
    if (pat.divider == 1 && channels) return ERR_CHAN_DIVIDER;
    if (!is_apply && (run.chain_len < min_chain_len || run.chain_len > MAX_CHAIN_LEN))
      return ERR_CHAIN_LEN;
    if ((pat.ppm && run.chain_len < MIN_LEN_PPM) || (run.topup && run.chain_len < MIN_LEN_SEED))
      return ERR_LEN_CHANNEL;
    if (!is_apply && run.patterns == 0) return ERR_PATTERN_COUNT;
    if (!is_apply && run.interval == 0) return ERR_INTERVAL_LEN;
    if (!is_apply && longint'(run.patterns) > 32 * longint'(run.interval))
      return ERR_INTERVAL_COUNT;
    if (pat.domain_en == 0) return ERR_DOMAIN_EMPTY;
    if (pat.mode == MODE_LOS && short_se != 0) return ERR_SE_SETTLE;
    if (pat.mode == MODE_ES && short_hu != 0) return ERR_HU_SETTLE;
    if (overhead(pat) > MAX_OVERHEAD) return ERR_OVERHEAD;
    return ERR_NONE;
  endfunction

endclass
