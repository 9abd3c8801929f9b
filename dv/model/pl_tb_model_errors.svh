// Refused requests and what ERROR and IRQ_STATUS.ERROR read after them
class pl_tb_model_errors;

  // Cycles from the access of a refused request to the first cycle in which ERROR shows its
  // code. CFG_LOCKED is latched at the end of its access. For the others the specification
  // gives a bound only (by a + 5, and a check result no earlier than the cycle after it is
  // known), so a kind without a measured latency is tried at every value of its bound.
  int latency[int];

  pl_tb_refusal_t refusals[$];
  longint clears[$];
  err_code_e error_before = ERR_NONE;
  bit irq_before = 1'b0;

  // Set when two refusals of one rank met in a cycle, which the specification does not order
  bit unordered = 1'b0;

  function void clear();
    refusals.delete();
    clears.delete();
    unordered = 1'b0;
  endfunction

  // An optional refusal is one the specification neither requires nor excludes
  function void add(pl_tb_refusal_e kind, longint access, err_code_e code, bit optional = 0);
    refusals.push_back('{kind, access, code, optional});
  endfunction

  // A write of 1 to IRQ_STATUS.ERROR
  function void add_clear(longint access);
    clears.push_back(access);
  endfunction

  // A check result is kept before the request errors, and those before CFG_LOCKED
  static function int rank(pl_tb_refusal_e kind);
    case (kind)
      REFUSE_CFG_LOCKED: return 0;
      REFUSE_START_CHECK, REFUSE_APPLY_CHECK: return 2;
      default: return 1;
    endcase
  endfunction

  function void bounds(pl_tb_refusal_e kind, output int low, output int high);
    if (latency.exists(int'(kind))) begin
      low  = latency[int'(kind)];
      high = latency[int'(kind)];
    end else begin
      case (kind)
        REFUSE_CFG_LOCKED: begin
          low  = 1;
          high = 1;
        end
        REFUSE_START_CHECK, REFUSE_APPLY_CHECK: begin
          low  = RUN_CHECK_CYCLES + 1;
          high = 5;
        end
        default: begin
          low  = 1;
          high = 5;
        end
      endcase
    end
  endfunction

  // ERROR and IRQ_STATUS.ERROR read in one cycle, every outcome the latency bounds and the
  // optional refusals allow. A single outcome in each queue means the read is predicted exactly.
  function void read(longint cycle, ref err_code_e codes[$], ref bit irqs[$]);
    pl_tb_refusal_e open[$];
    int low[$];
    int high[$];
    int pick[$];
    int chosen[int];
    int optional[$];
    codes.delete();
    irqs.delete();
    foreach (refusals[i]) if (refusals[i].optional) optional.push_back(i);

    foreach (refusals[i]) begin
      pl_tb_refusal_e kind = refusals[i].kind;
      int lo;
      int hi;
      bit seen = 1'b0;
      foreach (open[k]) if (open[k] == kind) seen = 1'b1;
      if (seen) continue;
      bounds(kind, lo, hi);
      open.push_back(kind);
      low.push_back(lo);
      high.push_back(hi);
      pick.push_back(lo);
    end

    // Every combination of latencies, with and without each optional refusal
    forever begin
      int k;
      foreach (open[i]) chosen[int'(open[i])] = pick[i];
      for (int unsigned present = 0; present < (1 << optional.size()); present++) begin
        err_code_e found[$];
        bit irq;
        bit skip[int];
        foreach (optional[i]) if (!present[i]) skip[optional[i]] = 1'b1;
        read_with(cycle, chosen, skip, found, irq);
        foreach (found[i]) if (!has_code(codes, found[i])) codes.push_back(found[i]);
        if (!has_bit(irqs, irq)) irqs.push_back(irq);
      end
      for (k = 0; k < open.size(); k++) begin
        if (pick[k] < high[k]) begin
          pick[k]++;
          break;
        end
        pick[k] = low[k];
      end
      if (k == open.size()) break;
    end
  endfunction

  static function bit has_code(err_code_e codes[$], err_code_e code);
    foreach (codes[i]) if (codes[i] == code) return 1'b1;
    return 1'b0;
  endfunction

  static function bit has_bit(bit values[$], bit value);
    foreach (values[i]) if (values[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  // One latency per kind. A clear takes effect the cycle after its access unless a refusal
  // shows in that same cycle, in which case the bit stays set and ERROR takes the new code.
  protected function void read_with(longint cycle, int chosen[int], bit skip[int],
                                    ref err_code_e codes[$], output bit irq);
    longint events[$];
    codes = '{error_before};
    irq   = irq_before;
    foreach (refusals[i]) begin
      if (!skip.exists(i)) events.push_back(refusals[i].access + chosen[int'(refusals[i].kind)]);
    end
    foreach (clears[i]) events.push_back(clears[i] + 1);
    events.sort();

    foreach (events[e]) begin
      longint v = events[e];
      int best = -1;
      err_code_e winners[$];
      if (v > cycle) break;
      if (e > 0 && events[e-1] == v) continue;
      foreach (clears[i]) begin
        if (clears[i] + 1 == v) begin
          codes = '{ERR_NONE};
          irq   = 1'b0;
        end
      end
      foreach (refusals[i]) begin
        int r = rank(refusals[i].kind);
        if (skip.exists(i) || refusals[i].access + chosen[int'(refusals[i].kind)] != v) continue;
        if (r > best) begin
          best = r;
          winners = '{refusals[i].code};
        end else if (r == best && !has_code(winners, refusals[i].code)) begin
          winners.push_back(refusals[i].code);
        end
      end
      if (best < 0) continue;
      if (winners.size() > 1) unordered = 1'b1;
      codes = winners;
      irq   = 1'b1;
    end
  endfunction

endclass
