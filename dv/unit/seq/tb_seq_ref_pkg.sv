// Reference rules for the sequencer unit test, written from the interface specification
package tb_seq_ref_pkg;
  import pl_lbist_pkg::*;

  // Build options of a check instance
  typedef struct {
    bit hold_latch;
    bit decomp;
    bit mask;
  } build_t;

  typedef struct {
    int x[NUM_DOMAINS];
    int window;
  } place_t;

  function automatic int spacing_of(pat_cfg_t pat, int d);
    return int'(pat.spacing_m1[d]) + 1;
  endfunction

  function automatic int abs_diff(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Placement by plain search: descending spacing, ties to the lower index, smallest x whose two
  // edges keep max(P_d, P_e) away from both edges of every domain placed before
  function automatic place_t place(pat_cfg_t pat);
    place_t result;
    int order[$];
    int placed[$];
    int top;

    for (int d = 0; d < NUM_DOMAINS; d++) result.x[d] = 0;

    for (int p = 4; p >= 1; p--) begin
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        if (pat.domain_en[d] && spacing_of(pat, d) == p) order.push_back(d);
      end
    end

    if (pat.stagger_en) begin
      foreach (order[i]) begin
        int d = order[i];
        int pd = spacing_of(pat, d);
        for (int x = 0; x < 1000; x++) begin
          bit fits = 1'b1;
          foreach (placed[j]) begin
            int e = placed[j];
            int pe = spacing_of(pat, e);
            int gap = max2(pd, pe);
            int mine[2] = '{x, x + pd};
            int theirs[2] = '{result.x[e], result.x[e] + pe};
            foreach (mine[a]) begin
              foreach (theirs[b]) begin
                if (abs_diff(mine[a], theirs[b]) < gap) fits = 1'b0;
              end
            end
          end
          if (fits) begin
            result.x[d] = x;
            break;
          end
        end
        placed.push_back(d);
      end
    end

    top = 0;
    foreach (order[i]) top = max2(top, result.x[order[i]] + spacing_of(pat, order[i]));
    result.window = top + 1;
    return result;
  endfunction

  function automatic int overhead(pat_cfg_t pat);
    int w = place(pat).window;
    int d = int'(pat.divider);
    int se = int'(pat.se_settle);
    int hu = int'(pat.hu_settle);
    case (pat.mode)
      MODE_LOS: return max2(0, w + se - d);
      MODE_ES:  return max2(0, 2 + hu - d) + max2(0, 1 + se - d) + w + max2(se, hu);
      default:  return max2(0, 1 + se - d) + w + se;
    endcase
  endfunction

  // Check table in its order; at APPLY only the rows marked P, against the active run fields
  function automatic err_code_e expect_code(run_cfg_t run, pat_cfg_t pat, bit apply, bit tm_ready,
                                            build_t b, launch_mode_e active_mode);
    bit chan = run.topup_en || run.scanout_en || pat.ppm_en;
    int len = int'(run.chain_len);
    int d = int'(pat.divider);
    bit se_bad = 1'b0;
    bit hu_bad = 1'b0;

    for (int i = 0; i < NUM_DOMAINS; i++) begin
      if (pat.domain_en[i] && int'(pat.se_settle) >= spacing_of(pat, i)) se_bad = 1'b1;
      if (pat.domain_en[i] && int'(pat.hu_settle) >= spacing_of(pat, i)) hu_bad = 1'b1;
    end

    if (!apply && !tm_ready) return ERR_START_NO_TM;
    if (pat.mode == MODE_RSV) return ERR_MODE_INVALID;
    if (apply && pat.mode != active_mode) return ERR_MODE_INVALID;
    if (pat.mode == MODE_ES && !b.hold_latch) return ERR_NO_HOLD_LATCH;
    if (chan && !b.decomp) return ERR_NO_DECOMP;
    if (pat.ppm_en && !b.mask) return ERR_NO_MASK;
    if (d == 0 || d > 8) return ERR_DIVIDER;
    if (d == 1 && chan) return ERR_CHAN_DIVIDER;
    if (!apply && (len < 5 || len > 256)) return ERR_CHAIN_LEN;
    if ((pat.ppm_en && len < 40) || (run.topup_en && len < 8)) return ERR_LEN_CHANNEL;
    if (!apply && run.pattern_count == 0) return ERR_PATTERN_COUNT;
    if (!apply && run.interval_len == 0) return ERR_INTERVAL_LEN;
    if (!apply && longint'(run.pattern_count) > 32 * longint'(run.interval_len))
      return ERR_INTERVAL_COUNT;
    if (pat.domain_en == 0) return ERR_DOMAIN_EMPTY;
    if (pat.mode == MODE_LOS && se_bad) return ERR_SE_SETTLE;
    if (pat.mode == MODE_ES && hu_bad) return ERR_HU_SETTLE;
    if (overhead(pat) > 12) return ERR_OVERHEAD;
    return ERR_NONE;
  endfunction

  // Pattern length from one load's first shift to the next, per the Overhead section
  function automatic int pattern_cycles(run_cfg_t run, pat_cfg_t pat);
    int shift = int'(run.chain_len) * int'(pat.divider);
    if (pat.mode == MODE_ES) shift = 2 * shift;
    return shift + overhead(pat);
  endfunction

  // First shift pulse of the run
  function automatic int first_pulse(run_cfg_t run, pat_cfg_t pat);
    int f = run.topup_en ? 16 : 8;
    if (pat.mode == MODE_ES) f += int'(pat.hu_settle);
    return f;
  endfunction

endpackage
