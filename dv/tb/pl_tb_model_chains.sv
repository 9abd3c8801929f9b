// Shift-register model chains 16 to 255 of the testbench partition
module pl_tb_model_chains
  import pl_lbist_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2,
    parameter int unsigned FIRST_CHAIN = 16
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [NUM_DOMAINS-1:0] i_clk_gate_en,
    input  logic [NUM_DOMAINS-1:0] i_scan_en,
    input  logic [NUM_DOMAINS-1:0] i_hold_update,
    input  logic [ NUM_CHAINS-1:0] i_chain_si,
    output logic [ NUM_CHAINS-1:0] o_chain_so,
    output logic [NUM_DOMAINS-1:0] o_se_cell,
    output logic [NUM_DOMAINS-1:0] o_hu_cell,

    // Planted wrong response: flip one cell at a counted functional pulse
    input  logic              i_flip_armed,
    input  logic        [7:0] i_flip_chain,
    input  logic        [7:0] i_flip_cell,
    input  int unsigned       i_flip_pulse,
    output logic              o_flip_done
);

  logic [NUM_DOMAINS-1:0] se_cell;
  logic [NUM_DOMAINS-1:0] hu_cell;
  logic [NUM_DOMAINS-1:0] func_pulse;
  int unsigned func_count_r[NUM_DOMAINS];
  logic flip_done_r;

  // Distribution pipelines
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dist
    pl_lbist_dist_pipe #(
        .STAGES(SE_PIPE_STAGES),
        .RESET_VALUE(1'b0)
    ) u_se_pipe (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_d(i_scan_en[d]),
        .o_q(se_cell[d])
    );

    pl_lbist_dist_pipe #(
        .STAGES(HU_PIPE_STAGES),
        .RESET_VALUE(1'b1)
    ) u_hu_pipe (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_d(i_hold_update[d]),
        .o_q(hu_cell[d])
    );

    assign func_pulse[d] = i_clk_gate_en[d] && !se_cell[d];

    always_ff @(posedge i_clk) begin
      if (!i_flip_armed) begin
        func_count_r[d] <= 0;
      end else if (func_pulse[d]) begin
        func_count_r[d] <= func_count_r[d] + 1;
      end
    end
  end

  assign o_se_cell = se_cell;
  assign o_hu_cell = hu_cell;

  // Chains, one loop over packed rows to keep the model cheap to build and run
  logic [MAX_CHAIN_LEN-1:0] q_r[NUM_CHAINS];
  logic [MAX_CHAIN_LEN-1:0] latch_r[NUM_CHAINS];

  always_ff @(posedge i_clk) begin
    for (int c = FIRST_CHAIN; c < NUM_CHAINS; c++) begin
      automatic int unsigned dom = c % NUM_DOMAINS;
      automatic logic [MAX_CHAIN_LEN-1:0] used = {MAX_CHAIN_LEN{1'b1}} >> (c % 8);
      automatic logic [MAX_CHAIN_LEN-1:0] seen;
      automatic logic [MAX_CHAIN_LEN-1:0] q_nxt;

      // Without hold latches the logic sees the flops
      seen  = (!HOLD_LATCH_EN || hu_cell[dom]) ? q_r[c] : latch_r[c];
      q_nxt = q_r[c];
      if (i_clk_gate_en[dom]) begin
        if (se_cell[dom]) q_nxt = {q_r[c][MAX_CHAIN_LEN-2:0], i_chain_si[c]} & used;
        else q_nxt = (seen ^ {seen[MAX_CHAIN_LEN-2:0], 1'b1}) & used;
      end
      if (i_flip_armed && !flip_done_r && i_flip_chain == 8'(c) && func_pulse[dom]
          && func_count_r[dom] == i_flip_pulse) begin
        q_nxt[i_flip_cell] = !q_nxt[i_flip_cell];
      end

      // Scan flops have no reset; the latch closes on the value taken at this edge
      q_r[c] <= q_nxt;
      latch_r[c] <= hu_cell[dom] ? q_nxt : seen;
    end
  end

  always_comb begin
    o_chain_so = '0;
    for (int c = FIRST_CHAIN; c < NUM_CHAINS; c++) begin
      o_chain_so[c] = q_r[c][MAX_CHAIN_LEN-1-(c%8)];
    end
  end

  // Flip bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_flip_armed) begin
      flip_done_r <= 1'b0;
    end else if (func_pulse[i_flip_chain[1:0]] && func_count_r[i_flip_chain[1:0]] == i_flip_pulse)
    begin
      flip_done_r <= 1'b1;
    end
  end

  assign o_flip_done = flip_done_r;

endmodule
