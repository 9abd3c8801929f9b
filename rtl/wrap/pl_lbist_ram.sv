// Flop RAM with one write port and two registered read ports
module pl_lbist_ram #(
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned DEPTH  = 32,
    parameter int unsigned ADDR_W = 5
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic              i_rd_en_a,
    input  logic [ADDR_W-1:0] i_rd_addr_a,
    output logic [ WIDTH-1:0] o_rd_data_a,
    input  logic              i_rd_en_b,
    input  logic [ADDR_W-1:0] i_rd_addr_b,
    output logic [ WIDTH-1:0] o_rd_data_b
);

  if (DEPTH > (1 << ADDR_W)) begin : g_bad_depth
    $error("pl_lbist_ram: DEPTH does not fit in ADDR_W bits");
  end

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Storage, not reset
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

  // Read ports, old data on a collision
  always_ff @(posedge i_clk) begin
    if (i_rd_en_a) begin
      o_rd_data_a <= mem_r[i_rd_addr_a];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en_b) begin
      o_rd_data_b <= mem_r[i_rd_addr_b];
    end
  end

  // Addresses in range
`ifndef SYNTHESIS
  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> 32'(i_wr_addr) < DEPTH);
  a_rd_addr_a_range :
  assert property (@(posedge i_clk) i_rd_en_a |-> 32'(i_rd_addr_a) < DEPTH);
  a_rd_addr_b_range :
  assert property (@(posedge i_clk) i_rd_en_b |-> 32'(i_rd_addr_b) < DEPTH);
`endif

endmodule
