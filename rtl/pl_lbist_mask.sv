// Mask unit: the per-pattern mask buffer, filled by the mask beats of a load, and the mask in
// force, which the compactor applies to every unload slice. In the first cycle of a capture event
// the mask in force takes the active static mask ORed with the buffer, before the boundary copy
// of an APPLY, so the unload of a response is masked as configured when it was captured.
module pl_lbist_mask
  import pl_lbist_pkg::*;
#(
    parameter bit MASK_EN   = 1'b1,
    parameter bit DECOMP_EN = 1'b1
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // The configuration struct is shared, and this unit reads only some fields. The other inputs
    // are unused in builds without the mask unit or the channels.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pat_cfg_t                    i_active_pat,
    input  logic                        i_run_start,
    input  logic                        i_cap_start,
    input  logic                        i_mask_beat_valid,
    input  logic     [  CKPT_IDX_W-1:0] i_mask_beat_index,
    input  logic     [NUM_CHANNELS-1:0] i_mask_beat_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [  NUM_CHAINS-1:0] o_chain_mask
);

  if (MASK_EN) begin : g_mask
    logic [NUM_CHAINS-1:0] pattern_part;
    logic [NUM_CHAINS-1:0] mask_r;

    // Per-pattern buffer
    if (DECOMP_EN) begin : g_pattern_mask
      logic [MASK_BEATS-1:0][NUM_CHANNELS-1:0] pattern_mask_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_run_start) begin
          pattern_mask_r <= '0;
        end else if (i_mask_beat_valid) begin
          pattern_mask_r[i_mask_beat_index] <= i_mask_beat_data;
        end
      end

      assign pattern_part = i_active_pat.ppm_en ? pattern_mask_r : '0;
    end else begin : g_static_only
      assign pattern_part = '0;
    end

    // Mask in force
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_run_start) begin
        mask_r <= '0;
      end else if (i_cap_start) begin
        mask_r <= i_active_pat.static_mask | pattern_part;
      end
    end

    assign o_chain_mask = mask_r;
  end else begin : g_no_mask
    assign o_chain_mask = '0;
  end

  // Assertions
`ifndef SYNTHESIS
  a_beat_not_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_mask_beat_valid && i_cap_start));

  if (!(MASK_EN && DECOMP_EN)) begin : g_no_beats
    a_no_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_mask_beat_valid);
  end
`endif

endmodule
