// Behavioural command memory, contents never initialized
module pl_demo_sram
  import pl_demo_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_wr_en,
    input  logic [DEMO_SRAM_ADDR_W-1:0] i_wr_addr,
    input  logic [ DEMO_SRAM_WIDTH-1:0] i_wr_data,
    input  logic [DEMO_SRAM_ADDR_W-1:0] i_rd_addr,
    output logic [ DEMO_SRAM_WIDTH-1:0] o_rd_data
);

  logic [DEMO_SRAM_WIDTH-1:0] mem[DEMO_SRAM_DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  // Read port is asynchronous, the read data register is a scan cell outside
  assign o_rd_data = mem[i_rd_addr];

endmodule
