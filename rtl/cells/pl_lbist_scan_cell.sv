// Mux-D scan flop with optional hold latch
module pl_lbist_scan_cell #(
    parameter bit HOLD_LATCH_EN = 1'b1
) (
    input  logic i_clk,
    input  logic i_scan_en,
    input  logic i_hold_update,
    input  logic i_d,
    input  logic i_si,
    output logic o_q,
    output logic o_func
);

  logic q_r;

  // Scan flop, reset comes in through i_d
  always_ff @(posedge i_clk) begin
    q_r <= i_scan_en ? i_si : i_d;
  end

  assign o_q = q_r;

  if (HOLD_LATCH_EN) begin : g_hold_latch
    logic hold_latched;

    always_latch begin
      if (i_hold_update) begin
        hold_latched = q_r;
      end
    end

    assign o_func = hold_latched;
  end else begin : g_no_hold_latch
    logic unused_hold_update;

    assign unused_hold_update = i_hold_update;
    assign o_func = q_r;
  end

endmodule
