// Behavioural clock controller for the sequencer unit test: runs the events of the commands it
// takes with the event lengths of the run timeline and reports every command it misses.
module tb_seq_clkctl
  import pl_lbist_pkg::*;
#(
    parameter int Q = 2
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  int        i_cycle,
    input  run_cfg_t  i_active_run,
    input  logic      i_run_start,
    input  logic      i_run_abort,
    input  logic      i_cmd_valid,
    input  clk_cmd_t  i_cmd,
    output logic      o_cmd_ready,
    output logic      o_abort_done,
    output logic      o_strobe,
    output logic      o_strobe_last,
    output load_tag_t o_strobe_tag,
    output logic      o_cap_start,
    output logic      o_window_last,
    output int        o_underruns,
    output int        o_abort_y
);

  function automatic int max2(int a, int b);
    return (a > b) ? a : b;
  endfunction

  // Cycles between the last shift cycle and the capture window (LOC and ES)
  function automatic int pre_gap(clk_cmd_t c);
    return max2(int'(c.divider), 1 + int'(c.se_settle)) - int'(c.divider);
  endfunction

  function automatic int event_len(clk_cmd_t c);
    int d = int'(c.divider);
    int se = int'(c.se_settle);
    int hu = int'(c.hu_settle);
    int w = int'(c.window);
    case (c.kind)
      CMD_SHIFT: return int'(c.strobes) * d;
      CMD_UPDATE: return max2(d, 2 + hu) - d;
      CMD_CAPTURE: begin
        if (c.mode == MODE_LOS) return max2(d, w + se);
        if (c.mode == MODE_ES) return pre_gap(c) + w + max2(se, hu);
        return pre_gap(c) + w + se;
      end
      default: return 0;
    endcase
  endfunction

  // Cycle of B relative to the start of the capture event
  function automatic int window_start(clk_cmd_t c);
    return (c.mode == MODE_LOS) ? 0 : pre_gap(c);
  endfunction

  // First shift pulse, in run cycles
  function automatic int first_pulse(clk_cmd_t c);
    return (i_active_run.topup_en ? 16 : 8) + ((c.mode == MODE_ES) ? int'(c.hu_settle) : 0);
  endfunction

  bit running;
  bit started;
  int start_cycle;
  bit exec_valid;
  clk_cmd_t exec_cmd;
  int exec_pos;
  int exec_len;
  int exec_start;
  bit slot_valid;
  clk_cmd_t slot_cmd;
  bit stopping;
  int stop_after;
  int abort_y;
  int underruns;

  logic ends_now;
  int now_stop_after;
  int now_abort_y;
  logic first_now;

  assign o_underruns = underruns;
  assign o_abort_y   = abort_y;

  // Event outputs
  always_comb begin
    int d;
    o_strobe = 1'b0;
    o_strobe_last = 1'b0;
    o_cap_start = 1'b0;
    o_window_last = 1'b0;
    o_strobe_tag = exec_cmd.tag;
    d = int'(exec_cmd.divider);
    if (exec_valid && (!stopping || i_cycle <= stop_after)) begin
      case (exec_cmd.kind)
        CMD_SHIFT: begin
          o_strobe = (exec_pos % d) == 0;
          o_strobe_last = o_strobe && (exec_pos / d) == int'(exec_cmd.strobes) - 1
              && !(exec_cmd.mode == MODE_LOS && exec_cmd.tag.kind != LOAD_FINAL);
        end
        CMD_CAPTURE: begin
          o_cap_start   = exec_pos == 0;
          o_window_last = exec_pos == window_start(exec_cmd) + int'(exec_cmd.window) - 1;
          if (exec_cmd.mode == MODE_LOS) begin
            o_strobe = exec_pos == 0;
            o_strobe_last = exec_pos == 0;
          end
        end
        default: ;
      endcase
    end

    // Abort with the commit-point rule
    begin
      clk_cmd_t cap;
      clk_cmd_t ref_cmd;
      bit has_cap;
      int k;
      int s;
      has_cap = 1'b0;
      k = 0;
      cap = '0;
      if (exec_valid && exec_cmd.kind == CMD_CAPTURE) begin
        cap = exec_cmd;
        has_cap = 1'b1;
        k = exec_start;
      end else if (exec_valid && exec_cmd.kind == CMD_SHIFT
                   && exec_cmd.tag.kind inside {LOAD_PATTERN, LOAD_V2} && slot_valid
                   && slot_cmd.kind == CMD_CAPTURE) begin
        cap = slot_cmd;
        has_cap = 1'b1;
        k = exec_start + exec_len;
      end
      if (has_cap && i_cycle >= k + window_start(
              cap
          ) - 1 && i_cycle < k + window_start(
              cap
          ) + int'(cap.window)) begin
        s = max2(int'(cap.se_settle), int'(cap.hu_settle));
        now_stop_after = k + window_start(cap) + int'(cap.window) - 1;
        now_abort_y = now_stop_after + 1 + s;
      end else begin
        ref_cmd = exec_valid ? exec_cmd : slot_cmd;
        s = (exec_valid || slot_valid) ? max2(int'(ref_cmd.se_settle), int'(ref_cmd.hu_settle)) : 0;
        now_stop_after = i_cycle;
        now_abort_y = i_cycle + 1 + Q + s;
      end
    end

    ends_now = exec_valid && exec_pos == exec_len - 1;
    first_now = running && !started && slot_valid &&
        i_cycle == start_cycle + first_pulse(slot_cmd) - 1;
    o_cmd_ready = running && !stopping && (!slot_valid || ends_now || first_now);
    o_abort_done = (stopping && i_cycle == abort_y - 1)
        || (i_run_abort && !stopping && i_cycle == now_abort_y - 1);
  end

  always @(posedge i_clk) begin
    clk_cmd_t queue[$];
    bit need_next;
    bit n_exec_valid;
    clk_cmd_t n_exec_cmd;
    int n_exec_pos;
    int n_exec_len;
    int n_exec_start;
    bit n_running;
    bit n_started;
    bit n_stopping;
    int n_stop_after;
    int n_abort_y;
    int n_underruns;

    queue.delete();
    n_exec_valid = exec_valid;
    n_exec_cmd = exec_cmd;
    n_exec_pos = exec_pos;
    n_exec_len = exec_len;
    n_exec_start = exec_start;
    n_running = running;
    n_started = started;
    n_stopping = stopping;
    n_stop_after = stop_after;
    n_abort_y = abort_y;
    n_underruns = underruns;

    if (!i_rst_n) begin
      running <= 1'b0;
      started <= 1'b0;
      exec_valid <= 1'b0;
      slot_valid <= 1'b0;
      stopping <= 1'b0;
      underruns <= 0;
      abort_y <= 0;
      stop_after <= 0;
      start_cycle <= 0;
      exec_pos <= 0;
      exec_len <= 0;
      exec_start <= 0;
    end else begin
      if (slot_valid) queue.push_back(slot_cmd);
      if (i_cmd_valid && o_cmd_ready) queue.push_back(i_cmd);

      if (i_run_abort && !stopping) begin
        n_stopping = 1'b1;
        n_stop_after = now_stop_after;
        n_abort_y = now_abort_y;
      end

      if (i_run_abort && !stopping) begin
        $display("%0d clkctl stand-in: abort, y = %0d, last pulse %0d", i_cycle, n_abort_y,
                 n_stop_after);
      end

      // Event sequencing
      need_next = (exec_valid && exec_pos == exec_len - 1) || first_now;
      if (i_run_start) begin
        n_running = 1'b1;
        n_started = 1'b0;
        start_cycle <= i_cycle - 3;
        queue.delete();
      end
      if (running && !started && !slot_valid && i_cycle == start_cycle + 7) begin
        n_underruns++;
        $display("%0d clkctl stand-in: no first command by run cycle 7", i_cycle);
      end

      if (need_next) begin
        bit final_done;
        final_done = exec_valid && exec_cmd.kind == CMD_SHIFT && exec_cmd.tag.kind == LOAD_FINAL;
        n_exec_valid = 1'b0;
        n_started = 1'b1;
        while (queue.size() > 0) begin
          n_exec_cmd   = queue.pop_front();
          n_exec_len   = event_len(n_exec_cmd);
          n_exec_pos   = 0;
          n_exec_start = i_cycle + 1;
          if (n_exec_len > 0) begin
            n_exec_valid = 1'b1;
            break;
          end
        end
        if (!n_exec_valid && !final_done && !stopping && !n_stopping) begin
          n_underruns++;
          $display("%0d clkctl stand-in: no command to run", i_cycle);
        end
        if (final_done && !n_exec_valid) n_running = 1'b0;
      end else if (exec_valid) begin
        n_exec_pos = exec_pos + 1;
      end

      if (n_stopping && i_cycle >= n_abort_y - 1) begin
        n_running = 1'b0;
        n_stopping = 1'b0;
        n_exec_valid = 1'b0;
        queue.delete();
      end

      if (queue.size() > 1) begin
        n_underruns++;
        $display("%0d clkctl stand-in: command taken with a full slot", i_cycle);
      end

      running <= n_running;
      started <= n_started;
      exec_valid <= n_exec_valid;
      exec_cmd <= n_exec_cmd;
      exec_pos <= n_exec_pos;
      exec_len <= n_exec_len;
      exec_start <= n_exec_start;
      stopping <= n_stopping;
      stop_after <= n_stop_after;
      abort_y <= n_abort_y;
      underruns <= n_underruns;
      slot_valid <= queue.size() > 0;
      if (queue.size() > 0) slot_cmd <= queue[0];
    end
  end

endmodule
