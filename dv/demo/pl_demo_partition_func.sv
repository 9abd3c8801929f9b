// Demonstrator partition without scan: plain flops on the functional clock
module pl_demo_partition_func
  import pl_demo_pkg::*;
(
    input  logic   i_clk,
    input  logic   i_rst_n,
    input  logic   i_async_in,
    output issue_t o_dram_cmd
);

  demo_state_t                        state_r;
  logic        [  DEMO_NUM_CELLS-1:0] state_nxt;

  logic                               sram_rd_en;
  logic        [DEMO_SRAM_ADDR_W-1:0] sram_rd_addr;
  logic        [ DEMO_SRAM_WIDTH-1:0] sram_rd_data;
  logic                               sram_wr_en;
  logic        [DEMO_SRAM_ADDR_W-1:0] sram_wr_addr;
  logic        [ DEMO_SRAM_WIDTH-1:0] sram_wr_data;

  // Reset enters through the next-state logic, as in the scan cells
  always_ff @(posedge i_clk) begin
    state_r <= demo_state_t'(state_nxt);
  end

  pl_demo_logic u_logic (
      .i_rst_n       (i_rst_n),
      .i_state       (state_r),
      .i_sram_rd_data(sram_rd_data),
      .i_async_in    (i_async_in),
      .o_state_nxt   (state_nxt),
      .o_sram_rd_en  (sram_rd_en),
      .o_sram_rd_addr(sram_rd_addr),
      .o_sram_wr_en  (sram_wr_en),
      .o_sram_wr_addr(sram_wr_addr),
      .o_sram_wr_data(sram_wr_data)
  );

  pl_demo_sram u_sram (
      .i_clk    (i_clk),
      .i_wr_en  (sram_wr_en),
      .i_wr_addr(sram_wr_addr),
      .i_wr_data(sram_wr_data),
      .i_rd_addr(sram_rd_addr),
      .o_rd_data(sram_rd_data)
  );

  assign o_dram_cmd = state_r.d2.issue;

  logic unused_rd_en;
  assign unused_rd_en = sram_rd_en;

endmodule
