// Proof harness for the enhanced-scan cells: hold-latch opacity and transparency
module pl_formal_cells #(
    parameter int unsigned WIDTH = 4,
    parameter bit HOLD_LATCH_EN = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_scan_en,
    input  logic             i_hold_update,
    input  logic [WIDTH-1:0] i_d,
    input  logic             i_si,
    output logic [WIDTH-1:0] o_q,
    output logic [WIDTH-1:0] o_func,
    output logic             o_so
);

  pl_lbist_scan_reg #(
      .WIDTH        (WIDTH),
      .HOLD_LATCH_EN(HOLD_LATCH_EN)
  ) u_reg (
      .i_clk        (i_clk),
      .i_scan_en    (i_scan_en),
      .i_hold_update(i_hold_update),
      .i_d          (i_d),
      .i_si         (i_si),
      .o_q          (o_q),
      .o_func       (o_func),
      .o_so         (o_so)
  );

  // The clock here is the domain's gated clock. Every cycle is a pulse, and a cycle without a pulse
  // looks the same as a pulse that loads the old value, which the free data inputs cover.

  // Previous cycle
  logic             past_valid_r = 1'b0;
  logic             hold_update_r;
  logic [WIDTH-1:0] func_r;

  always_ff @(posedge i_clk) begin
    past_valid_r  <= 1'b1;
    hold_update_r <= i_hold_update;
    func_r        <= o_func;
  end

  // Properties
  if (HOLD_LATCH_EN) begin : g_latch
    always_ff @(posedge i_clk) begin
      if (past_valid_r && !hold_update_r && !i_hold_update) begin
        a_opaque : assert (o_func == func_r);
      end
      if (i_hold_update) begin
        a_transparent : assert (o_func == o_q);
      end
    end

`ifndef FORMAL
    a_opaque_sva :
    assert property (@(posedge i_clk) !i_hold_update ##1 !i_hold_update |-> $stable(o_func));
    a_transparent_sva :
    assert property (@(posedge i_clk) i_hold_update |-> o_func == o_q);
`endif

    // Reachability
    always_ff @(posedge i_clk) begin
      if (past_valid_r && !hold_update_r && !i_hold_update) begin
        c_opaque_differs : cover (o_func != o_q);
      end
    end
  end else begin : g_no_latch
    always_ff @(posedge i_clk) begin
      a_plain_flop : assert (o_func == o_q);
    end

`ifndef FORMAL
    a_plain_flop_sva :
    assert property (@(posedge i_clk) o_func == o_q);
`endif

    always_ff @(posedge i_clk) begin
      c_plain_flop_hold_low : cover (!i_hold_update && o_q != '0);
    end
  end

  // Chain order
  always_ff @(posedge i_clk) begin
    a_scan_out : assert (o_so == o_q[WIDTH-1]);
  end

endmodule
