// Test-mode entry and exit outside runs
class pl_tb_model_tm;

  int se_pipe;
  int hu_pipe;
  pl_tb_tm_switch_t switches[$];

  function new(int se_pipe_stages = 2, int hu_pipe_stages = 2);
    se_pipe = se_pipe_stages;
    hu_pipe = hu_pipe_stages;
  endfunction

  // A switch requested while the opposite one runs starts in the first cycle of the state that
  // one reaches, as if the request had changed in that cycle, so as if written one cycle earlier
  function void add(bit entry, longint cycle, int settle);
    pl_tb_tm_switch_t change;
    longint start = cycle;
    if (switches.size() > 0) begin
      pl_tb_tm_switch_t last = switches[switches.size()-1];
      longint reached = last.cycle + 2 + longint'(queue_depth()) + longint'(last.settle);
      if (start < reached - 1) start = reached - 1;
    end
    change.entry  = entry;
    change.cycle  = start;
    change.settle = settle;
    switches.push_back(change);
  endfunction

  // Exit requested while BUSY runs as if written two cycles before BUSY clears
  function void add_exit_after_run(longint busy_clear, int settle);
    add(0, busy_clear - 2, settle);
  endfunction

  function int queue_depth();
    return (se_pipe > hu_pipe) ? se_pipe : hu_pipe;
  endfunction

  // Latest switch whose step has been reached, taking an entry or exit at its late step if asked
  protected function int last_switch(longint cycle, bit entry_late, bit exit_late);
    int found = -1;
    foreach (switches[i]) begin
      longint from = switches[i].cycle + 2;
      bit late = switches[i].entry ? entry_late : exit_late;
      if (late) from += longint'(queue_depth()) + longint'(switches[i].settle);
      if (cycle >= from) found = i;
    end
    return found;
  endfunction

  function bit tm_active(longint cycle);
    int found = last_switch(cycle, 0, 1);
    return found >= 0 && switches[found].entry;
  endfunction

  function bit tm_ready(longint cycle);
    int found = last_switch(cycle, 1, 0);
    return found >= 0 && switches[found].entry;
  endfunction

  function bit [3:0] gate_en(longint cycle);
    return tm_active(cycle) ? 4'h0 : 4'hf;
  endfunction

  function bit [3:0] scan_en(longint cycle);
    int found = last_switch(cycle, 0, 0);
    return (found >= 0 && switches[found].entry) ? 4'hf : 4'h0;
  endfunction

  function bit [3:0] se_cell(longint cycle);
    return scan_en(cycle - longint'(se_pipe));
  endfunction

  // Hold update is high with test mode off and in test-mode idle
  function bit [3:0] hold_update(longint cycle);
    return 4'hf;
  endfunction

  // The request the last switch went to
  function bit target();
    return switches.size() > 0 && switches[switches.size()-1].entry;
  endfunction

endclass
