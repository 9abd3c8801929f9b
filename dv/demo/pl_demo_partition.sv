// Scan-wrapped demonstrator partition: 16 chains of 250 enhanced-scan cells over four domains
module pl_demo_partition
  import pl_demo_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic   [DEMO_NUM_DOMAINS-1:0] i_clk_gate_en,
    input  logic   [DEMO_NUM_DOMAINS-1:0] i_scan_en,
    input  logic   [DEMO_NUM_DOMAINS-1:0] i_hold_update,
    input  logic   [ DEMO_NUM_CHAINS-1:0] i_chain_si,
    output logic   [ DEMO_NUM_CHAINS-1:0] o_chain_so,
    input  logic                          i_async_in,
    output logic   [DEMO_NUM_DOMAINS-1:0] o_se_cell,
    output logic   [DEMO_NUM_DOMAINS-1:0] o_hu_cell,
    output issue_t                        o_dram_cmd
);

  logic        [DEMO_NUM_DOMAINS-1:0] domain_clk;
  logic        [DEMO_NUM_DOMAINS-1:0] se_cell;
  logic        [DEMO_NUM_DOMAINS-1:0] hu_cell;
  logic        [  DEMO_NUM_CELLS-1:0] state_q;
  demo_state_t                        state_func;
  logic        [  DEMO_NUM_CELLS-1:0] state_nxt;

  logic                               sram_rd_en;
  logic        [DEMO_SRAM_ADDR_W-1:0] sram_rd_addr;
  logic        [ DEMO_SRAM_WIDTH-1:0] sram_rd_data;
  logic                               sram_wr_en;
  logic        [DEMO_SRAM_ADDR_W-1:0] sram_wr_addr;
  logic        [ DEMO_SRAM_WIDTH-1:0] sram_wr_data;

  // Domain roots
  for (genvar d = 0; d < DEMO_NUM_DOMAINS; d++) begin : g_domain
    pl_lbist_clk_gate u_clk_gate (
        .i_clk (i_clk),
        .i_en  (i_clk_gate_en[d]),
        .o_gclk(domain_clk[d])
    );

    pl_lbist_dist_pipe #(
        .STAGES     (SE_PIPE_STAGES),
        .RESET_VALUE(1'b0)
    ) u_se_pipe (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_scan_en[d]),
        .o_q    (se_cell[d])
    );

    pl_lbist_dist_pipe #(
        .STAGES     (HU_PIPE_STAGES),
        .RESET_VALUE(1'b1)
    ) u_hu_pipe (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_d    (i_hold_update[d]),
        .o_q    (hu_cell[d])
    );
  end

  assign o_se_cell = se_cell;
  assign o_hu_cell = hu_cell;

  // Chains
  for (genvar c = 0; c < DEMO_NUM_CHAINS; c++) begin : g_chain
    localparam int unsigned DOMAIN = c / DEMO_CHAINS_PER_DOMAIN;

    pl_lbist_scan_reg #(
        .WIDTH        (DEMO_CHAIN_LEN),
        .HOLD_LATCH_EN(HOLD_LATCH_EN)
    ) u_chain (
        .i_clk        (domain_clk[DOMAIN]),
        .i_scan_en    (se_cell[DOMAIN]),
        .i_hold_update(hu_cell[DOMAIN]),
        .i_d          (state_nxt[c*DEMO_CHAIN_LEN+:DEMO_CHAIN_LEN]),
        .i_si         (i_chain_si[c]),
        .o_q          (state_q[c*DEMO_CHAIN_LEN+:DEMO_CHAIN_LEN]),
        .o_func       (state_func[c*DEMO_CHAIN_LEN+:DEMO_CHAIN_LEN]),
        .o_so         (o_chain_so[c])
    );
  end

  // Functional logic
  pl_demo_logic u_logic (
      .i_rst_n       (i_rst_n),
      .i_state       (state_func),
      .i_sram_rd_data(sram_rd_data),
      .i_async_in    (i_async_in),
      .o_state_nxt   (state_nxt),
      .o_sram_rd_en  (sram_rd_en),
      .o_sram_rd_addr(sram_rd_addr),
      .o_sram_wr_en  (sram_wr_en),
      .o_sram_wr_addr(sram_wr_addr),
      .o_sram_wr_data(sram_wr_data)
  );

  // Writes are blocked while domain 3 shifts, so scan data never lands in the memory
  pl_demo_sram u_sram (
      .i_clk    (domain_clk[3]),
      .i_wr_en  (sram_wr_en && !se_cell[3]),
      .i_wr_addr(sram_wr_addr),
      .i_wr_data(sram_wr_data),
      .i_rd_addr(sram_rd_addr),
      .o_rd_data(sram_rd_data)
  );

  assign o_dram_cmd = state_func.d2.issue;

  logic unused_state;
  assign unused_state = ^{state_q, sram_rd_en};

  // Chain layout
  if ($bits(
          group_state_t
      ) != DEMO_DOMAIN_CELLS || $bits(
          sched_state_t
      ) != DEMO_DOMAIN_CELLS || $bits(
          front_state_t
      ) != DEMO_DOMAIN_CELLS) begin : g_bad_domain_size
    $error("pl_demo_partition: a domain does not fill its four chains");
  end
  if ($bits(
          xside_state_t
      ) != DEMO_X_CELLS || $bits(
          demo_state_t
      ) - $bits(
          xside_state_t
      ) != DEMO_X_CHAIN_FIRST * DEMO_CHAIN_LEN || DEMO_X_CHAIN_MASK !=
          ((1 << DEMO_X_CHAIN_COUNT) - 1) << DEMO_X_CHAIN_FIRST) begin : g_bad_x_chains
    $error("pl_demo_partition: X-side state does not sit exactly on the X chains");
  end

endmodule
