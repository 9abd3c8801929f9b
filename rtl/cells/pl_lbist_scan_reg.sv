// Scan register built from a chain of enhanced-scan cells
module pl_lbist_scan_reg #(
    parameter int unsigned WIDTH = 8,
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

  logic [WIDTH-1:0] scan_in;

  for (genvar i = 0; i < WIDTH; i++) begin : g_cell
    if (i == 0) begin : g_first
      assign scan_in[i] = i_si;
    end else begin : g_next
      assign scan_in[i] = o_q[i-1];
    end

    pl_lbist_scan_cell #(
        .HOLD_LATCH_EN(HOLD_LATCH_EN)
    ) u_cell (
        .i_clk        (i_clk),
        .i_scan_en    (i_scan_en),
        .i_hold_update(i_hold_update),
        .i_d          (i_d[i]),
        .i_si         (scan_in[i]),
        .o_q          (o_q[i]),
        .o_func       (o_func[i])
    );
  end

  assign o_so = o_q[WIDTH-1];

  // Chain order
`ifndef SYNTHESIS
  a_chain_shift :
  assert property (@(posedge i_clk) i_scan_en |=> o_q == WIDTH'($past({o_q, i_si})));
`endif

endmodule
