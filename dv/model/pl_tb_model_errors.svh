// Refused requests and what ERROR and IRQ_STATUS.ERROR read after them
class pl_tb_model_errors;

  pl_tb_refusal_t refusals[$];
  longint clears[$];
  err_code_e error_before = ERR_NONE;
  bit irq_before = 1'b0;

  function void clear();
    refusals.delete();
    clears.delete();
  endfunction

  function void add(pl_tb_refusal_e kind, longint access, err_code_e code);
    refusals.push_back('{kind, access, code});
  endfunction

  // A write of 1 to IRQ_STATUS.ERROR
  function void add_clear(longint access);
    clears.push_back(access);
  endfunction

  static function bit check_result(pl_tb_refusal_e kind);
    return kind == REFUSE_START_CHECK || kind == REFUSE_APPLY_CHECK || kind == REFUSE_START_NO_TM;
  endfunction

  // Cycles from the access of a refused request to the first cycle in which ERROR shows its code
  static function int latency(pl_tb_refusal_e kind);
    if (kind == REFUSE_CFG_LOCKED) return 1;
    if (check_result(kind)) return 5;
    return 3;
  endfunction

  // The code kept when two refusals are latched in one cycle
  static function int rank(pl_tb_refusal_e kind);
    if (check_result(kind)) return 3;
    case (kind)
      REFUSE_START_BUSY:    return 2;
      REFUSE_APPLY_PENDING: return 1;
      default:              return 0;
    endcase
  endfunction

  // ERROR and IRQ_STATUS.ERROR read in one cycle. A clear takes effect the cycle after its access
  // unless a refusal shows in that same cycle, in which case the bit stays set and ERROR takes
  // the new code.
  function void read(longint cycle, output err_code_e code, output bit irq);
    longint events[$];
    code = error_before;
    irq  = irq_before;
    foreach (refusals[i]) events.push_back(refusals[i].access + latency(refusals[i].kind));
    foreach (clears[i]) events.push_back(clears[i] + 1);
    events.sort();

    foreach (events[e]) begin
      longint v = events[e];
      int best = -1;
      err_code_e winner;
      if (v > cycle) break;
      if (e > 0 && events[e-1] == v) continue;
      foreach (clears[i]) begin
        if (clears[i] + 1 == v) begin
          code = ERR_NONE;
          irq  = 1'b0;
        end
      end
      foreach (refusals[i]) begin
        int r = rank(refusals[i].kind);
        if (refusals[i].access + latency(refusals[i].kind) != v) continue;
        if (r == best && refusals[i].code != winner)
          $fatal(
              1,
              "model: refusals %s and %s of one rank shown in cycle %0d",
              winner.name(),
              refusals[i].code.name(),
              v
          );
        if (r > best) begin
          best   = r;
          winner = refusals[i].code;
        end
      end
      if (best < 0) continue;
      code = winner;
      irq  = 1'b1;
    end
  endfunction

endclass
