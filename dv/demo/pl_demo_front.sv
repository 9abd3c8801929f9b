// Refresh, activate windows and request front end of the DRAM slice
// Requests are fetched from the command memory into a read data register, checked for parity one
// cycle later and parked in a two-entry skid buffer until the queue takes them. The memory read data
// and the unsynchronized alert input are the partition's X sources, so everything that sees them
// within two clocks lives in the xside part of the state.
module pl_demo_front
  import pl_demo_pkg::*;
(
    input  logic                                i_rst_n,
    input  front_state_t                        i_state,
    input  issue_t                              i_issue,
    input  logic                                i_push_ready,
    input  logic                                i_queue_empty,
    input  logic         [                15:0] i_cycle,
    input  logic         [ DEMO_SRAM_WIDTH-1:0] i_sram_rd_data,
    input  logic                                i_async_in,
    output front_state_t                        o_state_nxt,
    output logic                                o_sram_rd_en,
    output logic         [DEMO_SRAM_ADDR_W-1:0] o_sram_rd_addr,
    output logic                                o_sram_wr_en,
    output logic         [DEMO_SRAM_ADDR_W-1:0] o_sram_wr_addr,
    output logic         [ DEMO_SRAM_WIDTH-1:0] o_sram_wr_data
);

  ctrl_state_t  ctrl;
  xside_state_t xside;
  ctrl_state_t  ctrl_nxt;
  xside_state_t xside_nxt;

  assign ctrl = i_state.ctrl;
  assign xside = i_state.xside;
  assign o_state_nxt = '{xside: xside_nxt, ctrl: ctrl_nxt};

  // Issued command
  logic issue_act;
  logic issue_ref;
  logic issue_column;

  assign issue_act = i_issue.cmd == DRAM_ACT;
  assign issue_ref = i_issue.cmd == DRAM_REF;
  assign issue_column = i_issue.cmd == DRAM_RD || i_issue.cmd == DRAM_WR;

  // Refresh management
  logic                 rfm_urgent;
  logic [NUM_BANKS-1:0] raa_full;
  logic [          7:0] raa_max;
  logic                 faw_busy;

  always_comb begin
    raa_max = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      raa_full[b] = ctrl.raa[b] >= 8'(RAA_MAX);
      if (ctrl.raa[b] > raa_max) raa_max = ctrl.raa[b];
    end
    rfm_urgent = |raa_full;
    faw_busy   = 1'b1;
    for (int s = 0; s < FAW_SLOTS; s++) faw_busy &= ctrl.faw[s] != 0;
  end

  // Request fetch, credited against the skid buffer
  desc_t [SKID_DEPTH-1:0] skid_popped;
  logic  [           1:0] skid_count;
  logic  [           1:0] in_flight;
  logic                   desc_parity_ok;
  logic                   desc_push;
  logic                   alert_rise;

  always_comb begin
    skid_popped = ctrl.skid;
    if (i_push_ready) begin
      skid_popped[0] = ctrl.skid[1];
      skid_popped[1].valid = 1'b0;
    end
  end

  assign skid_count = 2'(skid_popped[0].valid) + 2'(skid_popped[1].valid);
  assign in_flight = 2'(xside.rdata_valid) + 2'(xside.desc.valid);
  assign o_sram_rd_en = skid_count + in_flight < 2'(SKID_DEPTH);
  assign o_sram_rd_addr = ctrl.rd_ptr;

  assign desc_parity_ok = ~^xside.desc;
  assign desc_push = xside.desc.valid && desc_parity_ok;
  assign alert_rise = xside.alert_sync && !ctrl.alert_prev;

  // Completed requests go back into the memory, which keeps the traffic running
  desc_t loop_desc;

  always_comb begin
    loop_desc = '{
        parity: 1'b0,
        tag: i_issue.tag,
        col: i_issue.col,
        row: i_issue.row,
        bank: i_issue.bank,
        write: i_issue.cmd == DRAM_WR,
        valid: 1'b1
    };
    loop_desc.parity = ^loop_desc;
  end

  assign o_sram_wr_en   = issue_column;
  assign o_sram_wr_addr = ctrl.wr_ptr;
  assign o_sram_wr_data = loop_desc;

  // Controller state
  logic faw_slot_found;

  always_comb begin
    ctrl_nxt = ctrl;

    // Refresh interval and postponed refreshes
    if (ctrl.refi == 0) begin
      ctrl_nxt.refi = ctrl.hot ? 10'(T_REFI_HOT - 1) : 10'(T_REFI - 1);
    end else begin
      ctrl_nxt.refi = ctrl.refi - 1'b1;
    end
    ctrl_nxt.ref_pending = ctrl.ref_pending + 4'(ctrl.refi == 0 && ctrl.ref_pending != 4'(REF_PENDING_MAX))
        - 4'(issue_ref && ctrl.ref_pending != 0);

    unique case (ctrl.ref_state)
      REF_IDLE: begin
        if (ctrl.ref_pending >= 4'(REF_URGENT) || rfm_urgent ||
            (ctrl.ref_pending != 0 && i_queue_empty)) begin
          ctrl_nxt.ref_state = REF_DRAIN;
        end
      end
      REF_DRAIN: begin
        if (issue_ref) begin
          ctrl_nxt.ref_state = REF_BUSY;
          ctrl_nxt.rfc = 7'(T_RFC - 1);
        end
      end
      REF_BUSY: begin
        if (ctrl.rfc == 0) ctrl_nxt.ref_state = REF_IDLE;
        else ctrl_nxt.rfc = ctrl.rfc - 1'b1;
      end
      default: ctrl_nxt.ref_state = REF_IDLE;
    endcase

    // Rolling activate counts
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (issue_ref) begin
        ctrl_nxt.raa[b] = ctrl.raa[b] > 8'(RAA_REF_DEC) ? ctrl.raa[b] - 8'(RAA_REF_DEC) : '0;
      end else if (issue_act && i_issue.bank == BANK_W'(b) && ctrl.raa[b] != '1) begin
        ctrl_nxt.raa[b] = ctrl.raa[b] + 1'b1;
      end
    end

    // Four-activate window and activate spacing
    faw_slot_found = 1'b0;
    for (int s = 0; s < FAW_SLOTS; s++) begin
      if (ctrl.faw[s] != 0) begin
        ctrl_nxt.faw[s] = ctrl.faw[s] - 1'b1;
      end else if (issue_act && !faw_slot_found) begin
        ctrl_nxt.faw[s] = 5'(T_FAW - 1);
        faw_slot_found  = 1'b1;
      end
    end
    ctrl_nxt.t_rrd = issue_act ? 3'(T_RRD - 1) : ctrl.t_rrd - 3'(ctrl.t_rrd != 0);
    ctrl_nxt.rrd_done = ctrl_nxt.t_rrd == 0;
    ctrl_nxt.faw_free = 1'b0;
    for (int s = 0; s < FAW_SLOTS; s++) ctrl_nxt.faw_free |= ctrl_nxt.faw[s] == 0;

    // Memory pointers and skid buffer
    ctrl_nxt.rd_ptr = ctrl.rd_ptr + DEMO_SRAM_ADDR_W'(o_sram_rd_en);
    ctrl_nxt.wr_ptr = ctrl.wr_ptr + DEMO_SRAM_ADDR_W'(o_sram_wr_en);
    ctrl_nxt.skid   = skid_popped;
    if (desc_push) begin
      if (skid_popped[0].valid) ctrl_nxt.skid[1] = xside.desc;
      else ctrl_nxt.skid[0] = xside.desc;
    end

    // Thermal alert doubles the refresh rate for a while
    ctrl_nxt.alert_prev = xside.alert_sync;
    if (alert_rise) begin
      ctrl_nxt.hot = 1'b1;
      ctrl_nxt.hot_timer = 8'(HOT_HOLD);
    end else if (ctrl.hot_timer != 0) begin
      ctrl_nxt.hot_timer = ctrl.hot_timer - 1'b1;
    end else begin
      ctrl_nxt.hot = 1'b0;
    end

    // Statistics
    ctrl_nxt.ref_count = 24'(stat_count(32'(ctrl.ref_count), 24, issue_ref));
    ctrl_nxt.faw_stall = 24'(stat_count(32'(ctrl.faw_stall), 24, faw_busy));
    ctrl_nxt.rrd_stall = 24'(stat_count(32'(ctrl.rrd_stall), 24, ctrl.t_rrd != 0));
    ctrl_nxt.fetch_count = 24'(stat_count(32'(ctrl.fetch_count), 24, o_sram_rd_en));
    ctrl_nxt.alert_count = 16'(stat_count(32'(ctrl.alert_count), 16, alert_rise));
    ctrl_nxt.hot_cycles = 32'(stat_count(32'(ctrl.hot_cycles), 32, ctrl.hot));
    ctrl_nxt.drain_cycles =
        24'(stat_count(32'(ctrl.drain_cycles), 24, ctrl.ref_state == REF_DRAIN));
    ctrl_nxt.rfm_urgent_count = 16'(stat_count(32'(ctrl.rfm_urgent_count), 16, rfm_urgent));
    ctrl_nxt.ref_busy_cycles =
        32'(stat_count(32'(ctrl.ref_busy_cycles), 32, ctrl.ref_state == REF_BUSY));
    ctrl_nxt.backpressure =
        12'(stat_count(32'(ctrl.backpressure), 12, ctrl.skid[0].valid && !i_push_ready));
    if (raa_max > ctrl.raa_peak) ctrl_nxt.raa_peak = raa_max;
    if (ctrl.ref_pending > ctrl.pending_peak) ctrl_nxt.pending_peak = ctrl.ref_pending;

    if (!i_rst_n) begin
      ctrl_nxt = '0;
      ctrl_nxt.refi = 10'(T_REFI - 1);
      ctrl_nxt.rrd_done = 1'b1;
      ctrl_nxt.faw_free = 1'b1;
    end
  end

  // Read data register, synchronizer and their direct loads
  always_comb begin
    xside_nxt = xside;

    xside_nxt.rdata_valid = o_sram_rd_en;
    if (o_sram_rd_en) xside_nxt.rdata = i_sram_rd_data;
    xside_nxt.desc = desc_t'(xside.rdata);
    xside_nxt.desc.valid = xside.rdata_valid && xside.rdata[0];

    xside_nxt.alert_meta = i_async_in;
    xside_nxt.alert_sync = xside.alert_meta;

    if (xside.desc.valid) begin
      xside_nxt.trace[xside.trace_ptr] = {i_cycle, xside.desc};
      xside_nxt.trace_ptr = xside.trace_ptr + 1'b1;
    end
    xside_nxt.parity_errors =
        16'(stat_count(32'(xside.parity_errors), 16, xside.desc.valid && !desc_parity_ok));
    xside_nxt.alert_cycles = 16'(stat_count(32'(xside.alert_cycles), 16, xside.alert_sync));
    if (alert_rise) xside_nxt.alert_stamp = i_cycle[13:0];

    if (!i_rst_n) begin
      xside_nxt.rdata_valid = 1'b0;
      xside_nxt.desc.valid = 1'b0;
      xside_nxt.alert_meta = 1'b0;
      xside_nxt.alert_sync = 1'b0;
      xside_nxt.trace_ptr = '0;
      xside_nxt.parity_errors = '0;
      xside_nxt.alert_cycles = '0;
      xside_nxt.alert_stamp = '0;
    end
  end

endmodule
