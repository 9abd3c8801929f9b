// Compactor: the masked chain scan-out register, the XOR network to sixteen outputs, the MISR
// and the channel scan-out. A strobe in cycle t samples the scan-outs, the output register is
// loaded at the end of t + 1 and the MISR at the end of t + 2, so a closing strobe gives its
// interval signature in t + 3. The load tag travels down the same pipeline.
module pl_lbist_compactor
  import pl_lbist_pkg::*;
  import pl_lbist_tables_pkg::*;
#(
    parameter bit DECOMP_EN = 1'b1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // The configuration and tag structs are shared, and this unit reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                     i_active_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_run_start,
    input  logic      [  NUM_CHAINS-1:0] i_chain_so,
    input  logic      [  NUM_CHAINS-1:0] i_chain_mask,
    input  logic                         i_strobe,
    input  logic                         i_strobe_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_tag_t                    i_strobe_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      [NUM_CHANNELS-1:0] o_chan_out,
    output logic                         o_chan_out_valid,
    output logic      [  MISR_WIDTH-1:0] o_misr,
    output logic                         o_sig_valid,
    output logic      [  CKPT_IDX_W-1:0] o_sig_index,
    output logic      [  MISR_WIDTH-1:0] o_sig_value
);

  localparam int unsigned SPREAD_STEP = MISR_WIDTH / COMPACT_WIDTH;
  localparam int unsigned OUT_IDX_W = $clog2(COMPACT_WIDTH);

  // Chains that feed compactor output o
  function automatic logic [NUM_CHAINS-1:0] output_chains(input logic [OUT_IDX_W-1:0] o);
    for (int unsigned c = 0; c < NUM_CHAINS; c++) output_chains[c] = COMPACT_COLS[c][o];
  endfunction

  function automatic logic [MISR_WIDTH-1:0] misr_shift(input logic [MISR_WIDTH-1:0] state);
    misr_shift[0] = state[MISR_WIDTH-1];
    for (int unsigned i = 1; i < MISR_WIDTH; i++) begin
      misr_shift[i] = state[i-1] ^ (MISR_POLY[i] & state[MISR_WIDTH-1]);
    end
  endfunction

  function automatic logic [MISR_WIDTH-1:0] spread(input logic [COMPACT_WIDTH-1:0] outputs);
    spread = '0;
    for (int unsigned o = 0; o < COMPACT_WIDTH; o++) spread[SPREAD_STEP*o] = outputs[o];
  endfunction

  // Scan-out stage
  logic [   NUM_CHAINS-1:0] so_r;
  logic                     so_valid_r;
  logic                     so_compact_r;
  logic                     so_close_r;
  logic [   CKPT_IDX_W-1:0] so_interval_r;

  // Output stage
  logic [COMPACT_WIDTH-1:0] xor_out;
  logic [COMPACT_WIDTH-1:0] out_r;
  logic                     out_valid_r;
  logic                     out_compact_r;
  logic                     out_close_r;
  logic [   CKPT_IDX_W-1:0] out_interval_r;

  // MISR stage
  logic                     misr_update;
  logic [   MISR_WIDTH-1:0] misr_base;
  logic [   MISR_WIDTH-1:0] misr_r;
  logic                     sig_valid_r;
  logic [   CKPT_IDX_W-1:0] sig_index_r;

  // Channel scan-out
  logic                     scanout;
  logic [ NUM_CHANNELS-1:0] chan_out_r;
  logic                     chan_valid_r;
  logic [ NUM_CHANNELS-1:0] chan_high_r;
  logic                     chan_high_pending_r;

  // Masked chains are cleared on the way in, so an X on them never enters the block
  always_ff @(posedge i_clk) begin
    if (i_strobe) so_r <= i_chain_so & ~i_chain_mask;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      so_valid_r    <= 1'b0;
      so_compact_r  <= 1'b0;
      so_close_r    <= 1'b0;
      so_interval_r <= '0;
    end else begin
      so_valid_r    <= i_strobe;
      so_compact_r  <= i_strobe && i_strobe_tag.compact;
      so_close_r    <= i_strobe && i_strobe_last && i_strobe_tag.compact && i_strobe_tag.close;
      so_interval_r <= i_strobe_tag.interval;
    end
  end

  // XOR network, 48 chains per output
  for (genvar o = 0; o < COMPACT_WIDTH; o++) begin : g_xor
    localparam logic [NUM_CHAINS-1:0] CHAINS = output_chains(OUT_IDX_W'(o));
    assign xor_out[o] = ^(so_r & CHAINS);
  end

  always_ff @(posedge i_clk) begin
    if (so_valid_r) out_r <= xor_out;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      out_valid_r    <= 1'b0;
      out_compact_r  <= 1'b0;
      out_close_r    <= 1'b0;
      out_interval_r <= '0;
    end else begin
      out_valid_r    <= so_valid_r;
      out_compact_r  <= so_compact_r;
      out_close_r    <= so_close_r;
      out_interval_r <= so_interval_r;
    end
  end

  // MISR, cleared in the cycle after each signature
  assign misr_update = out_valid_r && out_compact_r;
  assign misr_base   = sig_valid_r ? '0 : misr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      misr_r      <= '0;
      sig_valid_r <= 1'b0;
      sig_index_r <= '0;
    end else begin
      misr_r      <= misr_update ? (misr_shift(misr_base) ^ spread(out_r)) : misr_base;
      sig_valid_r <= misr_update && out_close_r;
      if (misr_update && out_close_r) sig_index_r <= out_interval_r;
    end
  end

  assign o_misr      = misr_r;
  assign o_sig_valid = sig_valid_r;
  assign o_sig_index = sig_index_r;
  assign o_sig_value = misr_r;

  // Channel scan-out, low half then high half
  assign scanout     = DECOMP_EN && i_active_run.scanout_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      chan_out_r          <= '0;
      chan_valid_r        <= 1'b0;
      chan_high_r         <= '0;
      chan_high_pending_r <= 1'b0;
    end else if (scanout && misr_update) begin
      chan_out_r          <= out_r[NUM_CHANNELS-1:0];
      chan_valid_r        <= 1'b1;
      chan_high_r         <= out_r[COMPACT_WIDTH-1:NUM_CHANNELS];
      chan_high_pending_r <= 1'b1;
    end else if (chan_high_pending_r) begin
      chan_out_r          <= chan_high_r;
      chan_valid_r        <= 1'b1;
      chan_high_pending_r <= 1'b0;
    end else begin
      chan_out_r   <= '0;
      chan_valid_r <= 1'b0;
    end
  end

  assign o_chan_out       = chan_out_r;
  assign o_chan_out_valid = chan_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_close_is_compacted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_strobe && i_strobe_tag.close && i_strobe_last |-> i_strobe_tag.compact);

  // The MISR restart needs one free cycle after a close
  a_restart_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sig_valid_r |-> !misr_update);

  a_sig_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_run_start)
      i_strobe && i_strobe_last && i_strobe_tag.compact && i_strobe_tag.close
      |-> ##SIG_LATENCY o_sig_valid);

  a_sig_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sig_valid_r |=> !sig_valid_r);

  // Two beats per compacted strobe need D >= 2
  a_scanout_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scanout && misr_update |-> !chan_high_pending_r);

  if (!DECOMP_EN) begin : g_no_channels
    a_no_scanout :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_chan_out_valid && o_chan_out == '0);
  end
`endif

endmodule
