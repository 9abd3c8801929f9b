// Repair chain of one repair node: scan cells, repair latches and analysis results
module psn_rtb_repair_chain #(
    parameter int unsigned MAX_CELLS = 256
) (
    input  logic                 i_clk,
    input  logic                 i_chip_rst_n,
    input  logic                 i_shift,
    input  logic                 i_si,
    input  logic                 i_update,
    input  logic                 i_capture,
    output logic                 o_so,
    input  int unsigned          i_length,
    input  logic [MAX_CELLS-1:0] i_results,
    input  logic                 i_preset,
    input  logic [MAX_CELLS-1:0] i_preset_cells,
    output logic [MAX_CELLS-1:0] o_cells,
    output logic [MAX_CELLS-1:0] o_latches
);

  logic [MAX_CELLS-1:0] mask;

  always_comb begin
    mask = '0;
    for (int index = 0; index < MAX_CELLS; index++) mask[index] = index < i_length;
  end

  // Cell 0 sits next to the scan-in, the last cell drives the scan-out
  always @(posedge i_clk) begin
    if (i_preset) o_cells <= i_preset_cells & mask;
    else if (i_capture) o_cells <= i_results & mask;
    else if (i_shift) o_cells <= {o_cells[MAX_CELLS-2:0], i_si} & mask;

    // The latches are cleared by a chip reset only, never by a node reset
    if (!i_chip_rst_n) o_latches <= '0;
    else if (i_update) o_latches <= o_cells;
  end

  assign o_so = i_length == 0 ? 1'b0 : o_cells[i_length-1];

endmodule
