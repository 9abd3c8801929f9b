// Command queue, arbiter and data-bus timing of the DRAM slice
// Sixteen request entries wait for their bank, each with a row-hit flag that follows the activates
// and precharges of that bank. Every cycle each entry is checked against its bank's registered
// readiness flags and the shared activate, turnaround and refresh limits, and a comparison tree picks
// one command: row hits first, then the oldest request, then the lower entry. Refresh draining and
// page close come in when the queue has nothing legal to send.
module pl_demo_sched
  import pl_demo_pkg::*;
(
    input  logic                         i_rst_n,
    input  sched_state_t                 i_state,
    input  bank_t        [NUM_BANKS-1:0] i_banks,
    // Only the refresh state, activate windows and skid head are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_state_t                  i_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    output sched_state_t                 o_state_nxt,
    output logic                         o_push_ready,
    output logic                         o_queue_empty
);

  localparam int unsigned KEY_W = 1 + AGE_W + QUEUE_IDX_W;
  localparam int unsigned TREE_NODES = 2 * QUEUE_DEPTH - 1;

  // Column and tag of the last command do not matter to the arbiter
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t issue;
  /* verilator lint_on UNUSEDSIGNAL */
  entry_t [QUEUE_DEPTH-1:0] entries;

  // Shared limits
  logic issue_column;
  logic refresh_idle;
  logic act_allowed;
  logic col_allowed;
  logic pre_allowed;

  assign issue = i_state.issue;
  assign entries = i_state.entries;
  assign issue_column = issue.cmd == DRAM_RD || issue.cmd == DRAM_WR;

  // The unused state encoding counts as idle, as in the refresh state machine
  assign refresh_idle = i_ctrl.ref_state != REF_DRAIN && i_ctrl.ref_state != REF_BUSY;

  // The issue register is applied to the banks one cycle later, so its own limits are added here
  assign act_allowed = refresh_idle && i_ctrl.rrd_done && i_ctrl.faw_free &&
      issue.cmd != DRAM_ACT && issue.cmd != DRAM_REF;
  assign col_allowed = i_ctrl.ref_state != REF_BUSY && i_state.ccd_done && !issue_column &&
      issue.cmd != DRAM_REF;
  assign pre_allowed = i_ctrl.ref_state != REF_BUSY && issue.cmd != DRAM_REF;

  // Bank readiness
  logic [NUM_BANKS-1:0] bank_busy;
  logic [NUM_BANKS-1:0] bank_col;
  logic [NUM_BANKS-1:0] bank_act;
  logic [NUM_BANKS-1:0] bank_closable;
  logic [NUM_BANKS-1:0] bank_page_timeout;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_busy[b] = issue.cmd != DRAM_NOP && issue.cmd != DRAM_REF && issue.bank == BANK_W'(b);
      bank_col[b] = i_banks[b].col_ok && !bank_busy[b];
      bank_act[b] = i_banks[b].act_ok && !bank_busy[b];
      bank_closable[b] = i_banks[b].pre_ok && !bank_busy[b];
      bank_page_timeout[b] = bank_closable[b] && i_banks[b].expired;
    end
  end

  // Entry candidates
  logic [QUEUE_DEPTH-1:0]            entry_col;
  logic [QUEUE_DEPTH-1:0]            entry_pre;
  logic [QUEUE_DEPTH-1:0]            entry_act;
  logic [QUEUE_DEPTH-1:0]            entry_ready;
  logic [QUEUE_DEPTH-1:0][KEY_W-1:0] entry_key;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      logic turnaround_ok;
      turnaround_ok = entries[e].write ? i_state.rtw_done : i_state.wtr_done;
      entry_col[e] = entries[e].valid && entries[e].hit && bank_col[entries[e].bank] &&
          turnaround_ok && col_allowed;
      entry_pre[e] = entries[e].valid && !entries[e].hit && bank_closable[entries[e].bank] &&
          pre_allowed && refresh_idle;
      entry_act[e] = entries[e].valid && bank_act[entries[e].bank] && act_allowed;
      entry_ready[e] = entry_col[e] || entry_pre[e] || entry_act[e];
      entry_key[e] = {entry_col[e], entries[e].age, ~QUEUE_IDX_W'(e)};
    end
  end

  // Comparison tree, leaves at QUEUE_DEPTH - 1 and up
  logic [ TREE_NODES-1:0]                  node_valid;
  logic [ TREE_NODES-1:0][      KEY_W-1:0] node_key;
  logic [ TREE_NODES-1:0][QUEUE_IDX_W-1:0] node_index;
  logic                                    winner_valid;
  logic [QUEUE_IDX_W-1:0]                  winner;

  always_comb begin
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      node_valid[QUEUE_DEPTH-1+e] = entry_ready[e];
      node_key[QUEUE_DEPTH-1+e]   = entry_key[e];
      node_index[QUEUE_DEPTH-1+e] = QUEUE_IDX_W'(e);
    end
    for (int n = QUEUE_DEPTH - 2; n >= 0; n--) begin
      if (node_valid[2*n+2] && (!node_valid[2*n+1] || node_key[2*n+2] > node_key[2*n+1])) begin
        node_valid[n] = 1'b1;
        node_key[n]   = node_key[2*n+2];
        node_index[n] = node_index[2*n+2];
      end else begin
        node_valid[n] = node_valid[2*n+1];
        node_key[n]   = node_key[2*n+1];
        node_index[n] = node_index[2*n+1];
      end
    end
    winner_valid = node_valid[0];
    winner = node_index[0];
  end

  // Refresh and page-close picks, lowest bank first
  logic              refresh_pre_valid;
  logic [BANK_W-1:0] refresh_pre_bank;
  logic              refresh_ready;
  logic              timeout_valid;
  logic [BANK_W-1:0] timeout_bank;

  always_comb begin
    refresh_pre_valid = 1'b0;
    refresh_pre_bank = '0;
    timeout_valid = 1'b0;
    timeout_bank = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (bank_closable[b]) begin
        refresh_pre_valid = 1'b1;
        refresh_pre_bank  = BANK_W'(b);
      end
      if (bank_page_timeout[b]) begin
        timeout_valid = 1'b1;
        timeout_bank  = BANK_W'(b);
      end
    end
    refresh_ready = &bank_act && issue.cmd != DRAM_PRE && issue.cmd != DRAM_REF;
  end

  // Next command
  logic   draining;
  issue_t issue_nxt;
  logic   column_issue;
  // The winner is valid by construction
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t winner_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign draining = i_ctrl.ref_state == REF_DRAIN;
  assign winner_entry = entries[winner];

  always_comb begin
    issue_nxt = '{cmd: DRAM_NOP, bank: '0, row: '0, col: '0, tag: '0};
    column_issue = 1'b0;
    if (draining && refresh_pre_valid && pre_allowed) begin
      issue_nxt.cmd  = DRAM_PRE;
      issue_nxt.bank = refresh_pre_bank;
    end else if (draining && refresh_ready) begin
      issue_nxt.cmd = DRAM_REF;
    end else if (winner_valid) begin
      issue_nxt.bank = winner_entry.bank;
      issue_nxt.row  = winner_entry.row;
      issue_nxt.col  = winner_entry.col;
      issue_nxt.tag  = winner_entry.tag;
      if (entry_col[winner]) begin
        issue_nxt.cmd = winner_entry.write ? DRAM_WR : DRAM_RD;
        column_issue  = 1'b1;
      end else if (entry_pre[winner]) begin
        issue_nxt.cmd = DRAM_PRE;
      end else begin
        issue_nxt.cmd = DRAM_ACT;
      end
    end else if (!draining && timeout_valid && pre_allowed) begin
      issue_nxt.cmd  = DRAM_PRE;
      issue_nxt.bank = timeout_bank;
    end
  end

  // Queue fill
  logic                    free_valid;
  logic  [QUEUE_IDX_W-1:0] free_index;
  logic  [  QUEUE_IDX_W:0] occupancy;
  // Parity was checked before the skid buffer
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t                   push_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    free_valid = 1'b0;
    free_index = '0;
    occupancy  = '0;
    for (int e = QUEUE_DEPTH - 1; e >= 0; e--) begin
      occupancy = occupancy + (QUEUE_IDX_W + 1)'(entries[e].valid);
      if (!entries[e].valid) begin
        free_valid = 1'b1;
        free_index = QUEUE_IDX_W'(e);
      end
    end
  end

  assign push_desc = i_ctrl.skid[0];
  assign o_push_ready = push_desc.valid && free_valid;
  assign o_queue_empty = occupancy == 0;

  // Row hit of a new request, with an activate or precharge of its bank still in flight
  logic push_hit;

  always_comb begin
    push_hit = i_banks[push_desc.bank].open && i_banks[push_desc.bank].row == push_desc.row;
    if (issue.bank == push_desc.bank && issue.cmd == DRAM_ACT)
      push_hit = issue.row == push_desc.row;
    if (issue.bank == push_desc.bank && issue.cmd == DRAM_PRE) push_hit = 1'b0;
  end

  // Next state
  always_comb begin
    o_state_nxt = i_state;

    // Entries age until issued
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (entries[e].valid && entries[e].age != '1) begin
        o_state_nxt.entries[e].age = entries[e].age + 1'b1;
      end
    end

    // Row hits follow the activates and precharges of their bank
    for (int e = 0; e < QUEUE_DEPTH; e++) begin
      if (issue.bank == entries[e].bank && issue.cmd == DRAM_ACT) begin
        o_state_nxt.entries[e].hit = issue.row == entries[e].row;
      end
      if (issue.bank == entries[e].bank && issue.cmd == DRAM_PRE) begin
        o_state_nxt.entries[e].hit = 1'b0;
      end
    end

    if (column_issue) o_state_nxt.entries[winner].valid = 1'b0;
    if (o_push_ready) begin
      o_state_nxt.entries[free_index] = '{
          valid: 1'b1,
          write: push_desc.write,
          bank: push_desc.bank,
          row: push_desc.row,
          col: push_desc.col,
          tag: push_desc.tag,
          age: '0,
          hit: push_hit
      };
    end

    // Command bus and turnaround
    o_state_nxt.issue = issue_nxt;
    o_state_nxt.t_ccd = column_issue ? 3'(T_CCD - 1) : i_state.t_ccd - 3'(i_state.t_ccd != 0);
    o_state_nxt.t_wtr = issue_nxt.cmd == DRAM_WR ? 4'(T_WTR - 1) :
        i_state.t_wtr - 4'(i_state.t_wtr != 0);
    o_state_nxt.t_rtw = issue_nxt.cmd == DRAM_RD ? 4'(T_RTW - 1) :
        i_state.t_rtw - 4'(i_state.t_rtw != 0);
    o_state_nxt.ccd_done = o_state_nxt.t_ccd == 0;
    o_state_nxt.wtr_done = o_state_nxt.t_wtr == 0;
    o_state_nxt.rtw_done = o_state_nxt.t_rtw == 0;

    // Data bursts follow their column command
    o_state_nxt.read_pipe[0] = '{valid: issue.cmd == DRAM_RD, tag: issue.tag};
    o_state_nxt.write_pipe[0] = '{valid: issue.cmd == DRAM_WR, tag: issue.tag};
    for (int s = 1; s < READ_LATENCY; s++) o_state_nxt.read_pipe[s] = i_state.read_pipe[s-1];
    for (int s = 1; s < WRITE_LATENCY; s++) o_state_nxt.write_pipe[s] = i_state.write_pipe[s-1];
    o_state_nxt.read_done =
        24'(stat_count(32'(i_state.read_done), 24, i_state.read_pipe[READ_LATENCY-1].valid));
    o_state_nxt.write_done =
        24'(stat_count(32'(i_state.write_done), 24, i_state.write_pipe[WRITE_LATENCY-1].valid));

    // Statistics
    o_state_nxt.cycle_count = 32'(stat_count(32'(i_state.cycle_count), 32, 1'b1));
    o_state_nxt.bus_idle = 16'(stat_count(32'(i_state.bus_idle), 16, issue_nxt.cmd == DRAM_NOP));
    o_state_nxt.act_total = 24'(stat_count(32'(i_state.act_total), 24, issue.cmd == DRAM_ACT));
    o_state_nxt.col_total = 24'(stat_count(32'(i_state.col_total), 24, issue_column));
    o_state_nxt.pre_total = 24'(stat_count(32'(i_state.pre_total), 24, issue.cmd == DRAM_PRE));
    o_state_nxt.latency_sum = i_state.latency_sum + (column_issue ? 32'(winner_entry.age) : '0);
    o_state_nxt.starve_count =
        16'(stat_count(32'(i_state.starve_count), 16, column_issue && winner_entry.age == '1));
    o_state_nxt.full_count = 13'(stat_count(32'(i_state.full_count), 13, !free_valid));
    if (occupancy > i_state.watermark) o_state_nxt.watermark = occupancy;

    if (!i_rst_n) begin
      for (int e = 0; e < QUEUE_DEPTH; e++) o_state_nxt.entries[e].valid = 1'b0;
      o_state_nxt.issue.cmd = DRAM_NOP;
      o_state_nxt.t_ccd = '0;
      o_state_nxt.t_wtr = '0;
      o_state_nxt.t_rtw = '0;
      o_state_nxt.ccd_done = 1'b1;
      o_state_nxt.wtr_done = 1'b1;
      o_state_nxt.rtw_done = 1'b1;
      for (int s = 0; s < READ_LATENCY; s++) o_state_nxt.read_pipe[s].valid = 1'b0;
      for (int s = 0; s < WRITE_LATENCY; s++) o_state_nxt.write_pipe[s].valid = 1'b0;
      o_state_nxt.read_done = '0;
      o_state_nxt.write_done = '0;
      o_state_nxt.cycle_count = '0;
      o_state_nxt.bus_idle = '0;
      o_state_nxt.act_total = '0;
      o_state_nxt.col_total = '0;
      o_state_nxt.pre_total = '0;
      o_state_nxt.latency_sum = '0;
      o_state_nxt.starve_count = '0;
      o_state_nxt.full_count = '0;
      o_state_nxt.watermark = '0;
    end
  end

endmodule
