// Cell-side pulse, settle and hold-latch invariants
module pl_tb_cell_checkers
  import pl_lbist_pkg::*;
  import pl_tb_pkg::pl_tb_report;
#(
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic         [NUM_DOMAINS-1:0]                i_gate_en,
    input logic         [NUM_DOMAINS-1:0]                i_scan_en,
    input logic         [NUM_DOMAINS-1:0]                i_hold_update,
    input logic         [NUM_DOMAINS-1:0]                i_se_cell,
    input logic         [NUM_DOMAINS-1:0]                i_hu_cell,
    input logic         [NUM_DOMAINS-1:0]                i_demo_se_cell,
    input logic         [NUM_DOMAINS-1:0]                i_demo_hu_cell,
    input logic                                          i_tm_functional,
    input logic                                          i_tm_on,
    input logic                                          i_abort_seen,
    input launch_mode_e                                  i_mode,
    input logic         [NUM_DOMAINS-1:0][SPACING_W-1:0] i_spacing_m1,
    input logic         [   SETTLE_W-1:0]                i_se_settle,
    input logic         [   SETTLE_W-1:0]                i_hu_settle
);

  localparam int unsigned RESET_QUIET = 16;
  localparam int unsigned PIPE_DEPTH = (SE_PIPE_STAGES > HU_PIPE_STAGES) ?
      SE_PIPE_STAGES : HU_PIPE_STAGES;

  int unsigned after_reset_r;
  logic [NUM_DOMAINS-1:0] se_prev_r;
  logic [NUM_DOMAINS-1:0] hu_prev_r;
  logic rst_prev_n_r;
  logic armed_r = 1'b0;
  int unsigned se_quiet_r[NUM_DOMAINS];
  int unsigned hu_quiet_r[NUM_DOMAINS];
  int unsigned func_count_r[NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] period_valid_r;
  int unsigned since_launch_r[NUM_DOMAINS];
  int unsigned since_shift_r[NUM_DOMAINS];
  int unsigned since_hu_rise_r[NUM_DOMAINS];
  logic [NUM_DOMAINS-1:0] se_fall;
  logic [NUM_DOMAINS-1:0] se_rise;
  logic [NUM_DOMAINS-1:0] hu_change;
  logic [NUM_DOMAINS-1:0] func_pulse;
  logic [NUM_DOMAINS-1:0] shift_pulse;
  logic checking;
  logic [NUM_DOMAINS-1:0] scan_en_r[PIPE_DEPTH];
  logic [NUM_DOMAINS-1:0] hold_update_r[PIPE_DEPTH];
  int unsigned since_reset_r = 0;

  // Settle windows are not promised in the cycles right after a reset in test mode
  always_ff @(posedge i_clk) begin
    rst_prev_n_r <= i_rst_n;
    armed_r <= armed_r || !rst_prev_n_r;
    if (!i_rst_n) begin
      after_reset_r <= RESET_QUIET;
    end else if (after_reset_r != 0) begin
      after_reset_r <= after_reset_r - 1;
    end
  end

  assign checking = armed_r && i_rst_n && (after_reset_r == 0);

  // Block outputs delayed by the partition's pipeline depths
  always_ff @(posedge i_clk) begin
    scan_en_r[0] <= i_scan_en;
    hold_update_r[0] <= i_hold_update;
    for (int stage = 1; stage < PIPE_DEPTH; stage++) begin
      scan_en_r[stage] <= scan_en_r[stage-1];
      hold_update_r[stage] <= hold_update_r[stage-1];
    end
    if (!i_rst_n) since_reset_r <= 0;
    else if (since_reset_r < PIPE_DEPTH) since_reset_r <= since_reset_r + 1;
  end
  assign se_fall = se_prev_r & ~i_se_cell;
  assign se_rise = ~se_prev_r & i_se_cell;
  assign hu_change = hu_prev_r ^ i_hu_cell;
  assign func_pulse = i_gate_en & ~i_se_cell;
  assign shift_pulse = i_gate_en & i_se_cell;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom
    int unsigned spacing;
    int unsigned expected;
    assign spacing  = int'(i_spacing_m1[d]) + 1;
    assign expected = (i_mode == MODE_LOC) ? 2 : 1;

    // Settle counters: cycles left in the window opened by the last change
    always_ff @(posedge i_clk) begin
      se_prev_r[d] <= i_se_cell[d];
      hu_prev_r[d] <= i_hu_cell[d];
      if (se_fall[d] || se_rise[d]) begin
        se_quiet_r[d] <= (i_se_settle == 0) ? 0 : int'(i_se_settle) - 1;
      end else if (se_quiet_r[d] != 0) begin
        se_quiet_r[d] <= se_quiet_r[d] - 1;
      end
      if (hu_change[d]) begin
        hu_quiet_r[d] <= (i_hu_settle == 0) ? 0 : int'(i_hu_settle) - 1;
      end else if (hu_quiet_r[d] != 0) begin
        hu_quiet_r[d] <= hu_quiet_r[d] - 1;
      end
    end

    // Capture event bookkeeping within one scan-enable low period
    always_ff @(posedge i_clk) begin
      // Only a scan-enable low period that began in test mode is a capture event
      if (!i_rst_n || !i_tm_on || se_rise[d]) begin
        period_valid_r[d] <= 1'b0;
      end else if (se_fall[d]) begin
        period_valid_r[d] <= 1'b1;
      end
      if (!i_rst_n || !i_tm_on || se_rise[d]) begin
        func_count_r[d] <= 0;
      end else if (func_pulse[d]) begin
        func_count_r[d] <= func_count_r[d] + 1;
      end
      if (func_pulse[d] && func_count_r[d] == 0) begin
        since_launch_r[d] <= 1;
      end else if (since_launch_r[d] < 1000) begin
        since_launch_r[d] <= since_launch_r[d] + 1;
      end
      if (shift_pulse[d]) begin
        since_shift_r[d] <= 1;
      end else if (since_shift_r[d] < 1000) begin
        since_shift_r[d] <= since_shift_r[d] + 1;
      end
      if (!hu_prev_r[d] && i_hu_cell[d]) begin
        since_hu_rise_r[d] <= 1;
      end else if (since_hu_rise_r[d] < 1000) begin
        since_hu_rise_r[d] <= since_hu_rise_r[d] + 1;
      end
    end

    // No pulse inside a settle window
    a_se_settle :
    assert property (@(posedge i_clk) disable iff (!checking)
        (se_fall[d] || se_rise[d]) && i_se_settle != 0 |-> !i_gate_en[d])
    else
      pl_tb_report::error($sformatf(
                          "domain %0d pulses in the cycle scan enable changes at the cells", d));

    a_se_settle_tail :
    assert property (@(posedge i_clk) disable iff (!checking)
        se_quiet_r[d] != 0 && !(se_fall[d] || se_rise[d]) |-> !i_gate_en[d])
    else
      pl_tb_report::error($sformatf("domain %0d pulses inside its scan-enable settle window", d));

    a_hu_settle :
    assert property (@(posedge i_clk) disable iff (!checking)
        hu_change[d] && i_hu_settle != 0 |-> !i_gate_en[d])
    else
      pl_tb_report::error($sformatf(
                          "domain %0d pulses in the cycle hold update changes at the cells", d));

    a_hu_settle_tail :
    assert property (@(posedge i_clk) disable iff (!checking)
        hu_quiet_r[d] != 0 && !hu_change[d] |-> !i_gate_en[d])
    else
      pl_tb_report::error($sformatf("domain %0d pulses inside its hold-update settle window", d));

    // One launch and one capture per capture event
    a_event_count :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        se_rise[d] && period_valid_r[d] |->
        func_count_r[d] == expected || (func_count_r[d] == 0 && i_abort_seen))
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: %0d functional pulses in one capture event, expected %0d",
                          d,
                          func_count_r[d],
                          expected
                          ));

    a_event_extra :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        func_pulse[d] && period_valid_r[d] |-> func_count_r[d] < expected)
    else
      pl_tb_report::error(
          $sformatf("domain %0d: more than %0d functional pulses in one capture event", d, expected
          ));

    // Capture exactly P after the launch, counted edge to edge
    a_spacing_loc :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        i_mode == MODE_LOC && func_pulse[d] && func_count_r[d] == 1 |-> since_launch_r[d] == spacing)
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: LOC capture %0d cycles after the launch, spacing %0d",
                          d,
                          since_launch_r[d],
                          spacing
                          ));

    a_spacing_los :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        i_mode == MODE_LOS && func_pulse[d] |-> since_shift_r[d] == spacing)
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: LOS capture %0d cycles after the last shift, spacing %0d",
                          d,
                          since_shift_r[d],
                          spacing
                          ));

    a_spacing_es :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        i_mode == MODE_ES && func_pulse[d] |->
        ((!hu_prev_r[d] && i_hu_cell[d]) ? spacing == 1 : since_hu_rise_r[d] + 1 == spacing))
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: ES capture %0d cycles after the hold-update rise, spacing %0d",
                          d,
                          since_hu_rise_r[d],
                          spacing
                          ));

    // Hold latches opaque through every ES shift
    a_es_opaque :
    assert property (@(posedge i_clk) disable iff (!checking || !i_tm_on)
        i_mode == MODE_ES && shift_pulse[d] |-> !i_hu_cell[d])
    else
      pl_tb_report::error($sformatf("domain %0d shifts with its hold latches transparent in ES", d
                          ));

    // Functional values with test mode off and in the first reset cycle
    a_functional :
    assert property (@(posedge i_clk) disable iff (!armed_r) i_rst_n && i_tm_functional |->
        i_gate_en[d] && !i_se_cell[d] && i_hu_cell[d])
    else
      pl_tb_report::error($sformatf("domain %0d not at functional values with test mode off", d));

    a_reset_values :
    assert property (@(posedge i_clk) disable iff (!armed_r) !rst_prev_n_r |->
        i_gate_en[d] && !i_se_cell[d] && i_hu_cell[d])
    else
      pl_tb_report::error($sformatf("domain %0d not at functional values after a reset edge", d));

    // The cells see the block outputs exactly SE_PIPE_STAGES and HU_PIPE_STAGES cycles late,
    // once the pipelines hold no reset value
    a_se_depth :
    assert property (@(posedge i_clk) disable iff (!armed_r || !i_rst_n)
        since_reset_r >= SE_PIPE_STAGES |-> i_se_cell[d] == scan_en_r[SE_PIPE_STAGES-1][d])
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: scan enable at the cells is not o_scan_en of %0d cycles before",
                          d,
                          SE_PIPE_STAGES
                          ));

    a_hu_depth :
    assert property (@(posedge i_clk) disable iff (!armed_r || !i_rst_n)
        since_reset_r >= HU_PIPE_STAGES |-> i_hu_cell[d] == hold_update_r[HU_PIPE_STAGES-1][d])
    else
      pl_tb_report::error($sformatf(
                          "domain %0d: hold update at the cells is not o_hold_update of %0d cycles before",
                          d,
                          HU_PIPE_STAGES
                          ));

    // Both partitions see the same pipelines
    a_pipes_agree :
    assert property (@(posedge i_clk) disable iff (!armed_r)
        i_se_cell[d] == i_demo_se_cell[d] && i_hu_cell[d] == i_demo_hu_cell[d])
    else
      pl_tb_report::error(
          $sformatf("domain %0d: demonstrator and model chains disagree on se/hu at the cells", d));
  end

endmodule
