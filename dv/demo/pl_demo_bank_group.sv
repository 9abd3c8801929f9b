// Open row, timing counters and statistics of eight DRAM banks
module pl_demo_bank_group
  import pl_demo_pkg::*;
#(
    parameter int unsigned FIRST_BANK = 0
) (
    input  logic         i_rst_n,
    input  group_state_t i_state,
    // The column and tag of the command are not needed by the banks
    /* verilator lint_off UNUSEDSIGNAL */
    input  issue_t       i_issue,
    /* verilator lint_on UNUSEDSIGNAL */
    output group_state_t o_state_nxt
);

  bank_t       [GROUP_BANKS-1:0] bank_nxt;
  bank_stats_t [GROUP_BANKS-1:0] stats_nxt;
  logic        [GROUP_BANKS-1:0] selected;
  logic        [GROUP_BANKS-1:0] open;
  logic                          group_selected;
  logic                          conflict_close;

  assign group_selected = i_issue.cmd != DRAM_NOP && i_issue.cmd != DRAM_REF &&
      i_issue.bank[BANK_W-1] == FIRST_BANK[BANK_W-1];

  always_comb begin
    for (int b = 0; b < GROUP_BANKS; b++) begin
      selected[b] = group_selected && i_issue.bank[BANK_W-2:0] == (BANK_W - 1)'(b);
      open[b] = i_state.bank[b].open;
      bank_nxt[b] = i_state.bank[b];
      stats_nxt[b] = i_state.stats[b];

      // Timers run down to zero
      if (i_state.bank[b].t_rcd != 0) bank_nxt[b].t_rcd = i_state.bank[b].t_rcd - 1'b1;
      if (i_state.bank[b].t_ras != 0) bank_nxt[b].t_ras = i_state.bank[b].t_ras - 1'b1;
      if (i_state.bank[b].t_rc != 0) bank_nxt[b].t_rc = i_state.bank[b].t_rc - 1'b1;
      if (i_state.bank[b].t_rp != 0) bank_nxt[b].t_rp = i_state.bank[b].t_rp - 1'b1;
      if (i_state.bank[b].t_wr != 0) bank_nxt[b].t_wr = i_state.bank[b].t_wr - 1'b1;
      if (i_state.bank[b].t_rtp != 0) bank_nxt[b].t_rtp = i_state.bank[b].t_rtp - 1'b1;
      if (i_state.bank[b].idle != 0) bank_nxt[b].idle = i_state.bank[b].idle - 1'b1;

      // Command issued last cycle
      if (selected[b]) begin
        unique case (i_issue.cmd)
          DRAM_ACT: begin
            bank_nxt[b].open  = 1'b1;
            bank_nxt[b].row   = i_issue.row;
            bank_nxt[b].t_rcd = 5'(T_RCD - 1);
            bank_nxt[b].t_ras = 6'(T_RAS - 1);
            bank_nxt[b].t_rc  = 6'(T_RC - 1);
            bank_nxt[b].idle  = 6'(PAGE_IDLE - 1);
            stats_nxt[b].act  = 16'(stat_count(32'(i_state.stats[b].act), 16, 1'b1));
          end
          DRAM_RD: begin
            bank_nxt[b].t_rtp = 4'(T_RTP - 1);
            bank_nxt[b].idle = 6'(PAGE_IDLE - 1);
            stats_nxt[b].rd = 16'(stat_count(32'(i_state.stats[b].rd), 16, 1'b1));
            stats_nxt[b].hit =
                16'(stat_count(32'(i_state.stats[b].hit), 16, i_state.bank[b].idle != 0));
          end
          DRAM_WR: begin
            bank_nxt[b].t_wr = 5'(T_WR - 1);
            bank_nxt[b].idle = 6'(PAGE_IDLE - 1);
            stats_nxt[b].wr = 16'(stat_count(32'(i_state.stats[b].wr), 16, 1'b1));
            stats_nxt[b].hit =
                16'(stat_count(32'(i_state.stats[b].hit), 16, i_state.bank[b].idle != 0));
          end
          DRAM_PRE: begin
            bank_nxt[b].open = 1'b0;
            bank_nxt[b].t_rp = 5'(T_RP - 1);
            bank_nxt[b].idle = '0;
          end
          default: ;
        endcase
      end

      // Readiness flags follow the timers by one register, so the arbiter never decodes a counter
      bank_nxt[b].col_ok = bank_nxt[b].open && bank_nxt[b].t_rcd == 0;
      bank_nxt[b].act_ok = !bank_nxt[b].open && bank_nxt[b].t_rp == 0 && bank_nxt[b].t_rc == 0;
      bank_nxt[b].pre_ok = bank_nxt[b].open && bank_nxt[b].t_ras == 0 && bank_nxt[b].t_wr == 0 &&
          bank_nxt[b].t_rtp == 0;
      bank_nxt[b].expired = bank_nxt[b].open && bank_nxt[b].idle == 0;

      if (!i_rst_n) begin
        bank_nxt[b].open = 1'b0;
        bank_nxt[b].t_rcd = '0;
        bank_nxt[b].t_ras = '0;
        bank_nxt[b].t_rc = '0;
        bank_nxt[b].t_rp = '0;
        bank_nxt[b].t_wr = '0;
        bank_nxt[b].t_rtp = '0;
        bank_nxt[b].idle = '0;
        bank_nxt[b].col_ok = 1'b0;
        bank_nxt[b].act_ok = 1'b1;
        bank_nxt[b].pre_ok = 1'b0;
        bank_nxt[b].expired = 1'b0;
        stats_nxt[b] = '0;
      end
    end
  end

  // A precharge before the page timed out closes a row that another request needs
  assign conflict_close = group_selected && i_issue.cmd == DRAM_PRE &&
      i_state.bank[i_issue.bank[BANK_W-2:0]].idle != 0;

  always_comb begin
    o_state_nxt.bank = bank_nxt;
    o_state_nxt.stats = stats_nxt;
    o_state_nxt.open_cycles = 16'(stat_count(32'(i_state.open_cycles), 16, |open));
    o_state_nxt.miss_count = 16'(stat_count(32'(i_state.miss_count), 16, conflict_close));
    o_state_nxt.pre_count =
        8'(stat_count(32'(i_state.pre_count), 8, group_selected && i_issue.cmd == DRAM_PRE));
    if (!i_rst_n) begin
      o_state_nxt.open_cycles = '0;
      o_state_nxt.miss_count  = '0;
      o_state_nxt.pre_count   = '0;
    end
  end

endmodule
