// Proof harness for the compactor detection rule: two compactors that differ only in the probed strobe
module pl_formal_compactor
  import pl_lbist_pkg::*;
#(
    // 0: the probe flips one, two or an odd number of unmasked chains among 0 to 15, plus any
    // masked chains. 1: the probe flips masked chains only.
    parameter bit MASKED_ONLY = 1'b0,
    parameter int unsigned PROBE_CHAINS = 16
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_run_start,
    input logic                       i_scanout_en,
    input logic                       i_strobe,
    input logic                       i_strobe_last,
    input load_tag_t                  i_strobe_tag,
    input logic      [NUM_CHAINS-1:0] i_chain_so,
    input logic      [NUM_CHAINS-1:0] i_chain_mask,
    input logic                       i_probe,
    input logic      [NUM_CHAINS-1:0] i_flip
);

  localparam int unsigned COPIES = 2;
  localparam int unsigned PROBE_W = $clog2(PROBE_CHAINS + 1);

  run_cfg_t                    active_run;
  logic     [  NUM_CHAINS-1:0] chain_so      [COPIES];
  logic     [NUM_CHANNELS-1:0] chan_out      [COPIES];
  logic                        chan_out_valid[COPIES];
  logic     [  MISR_WIDTH-1:0] misr          [COPIES];
  logic                        sig_valid     [COPIES];
  logic     [  CKPT_IDX_W-1:0] sig_index     [COPIES];
  logic     [  MISR_WIDTH-1:0] sig_value     [COPIES];

  always_comb begin
    active_run            = '0;
    active_run.scanout_en = i_scanout_en;
  end

  assign chain_so[0] = i_chain_so;
  assign chain_so[1] = i_chain_so ^ (i_probe ? i_flip : '0);

  for (genvar i = 0; i < COPIES; i++) begin : g_copy
    pl_lbist_compactor #(
        .DECOMP_EN(1'b1)
    ) u_compactor (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_active_run    (active_run),
        .i_run_start     (i_run_start),
        .i_chain_so      (chain_so[i]),
        .i_chain_mask    (i_chain_mask),
        .i_strobe        (i_strobe),
        .i_strobe_last   (i_strobe_last),
        .i_strobe_tag    (i_strobe_tag),
        .o_chan_out      (chan_out[i]),
        .o_chan_out_valid(chan_out_valid[i]),
        .o_misr          (misr[i]),
        .o_sig_valid     (sig_valid[i]),
        .o_sig_index     (sig_index[i]),
        .o_sig_value     (sig_value[i])
    );
  end

  // Flipped chains
  logic [NUM_CHAINS-1:0] flip_unmasked;
  logic [NUM_CHAINS-1:0] flip_masked;
  logic [   PROBE_W-1:0] flip_count;
  logic                  flip_legal;

  assign flip_unmasked = i_flip & ~i_chain_mask;
  assign flip_masked   = i_flip & i_chain_mask;

  always_comb begin
    flip_count = '0;
    for (int c = 0; c < PROBE_CHAINS; c++) flip_count += PROBE_W'(flip_unmasked[c]);
  end

  always_comb begin
    if (MASKED_ONLY) begin
      flip_legal = flip_unmasked == '0;
    end else begin
      flip_legal = (flip_unmasked >> PROBE_CHAINS) == '0
          && (flip_count == PROBE_W'(1) || flip_count == PROBE_W'(2) || flip_count[0]);
    end
  end

  // Probe tracking. The flipped strobe reaches the MISR three cycles later, and a reset or a run
  // start makes both copies equal again.
  logic                  init_r = 1'b1;
  logic [           2:0] probe_age_r = 3'b000;
  logic                  probe_seen_r = 1'b0;
  logic [NUM_CHAINS-1:0] flip_masked_r;
  logic [   PROBE_W-1:0] flip_count_r;

  always_ff @(posedge i_clk) begin
    init_r       <= 1'b0;
    probe_age_r  <= {probe_age_r[1:0], i_probe};
    probe_seen_r <= (probe_seen_r || i_probe) && !init_r && i_rst_n && !i_run_start;
    if (i_probe) begin
      flip_masked_r <= flip_masked;
      flip_count_r  <= flip_count;
    end
  end

  // Environment
  always_ff @(posedge i_clk) begin
    if (init_r) begin
      m_reset_first : assume (!i_rst_n);
    end
    if (i_probe) begin
      m_probe_once : assume (!probe_seen_r);
      m_probe_strobe : assume (i_strobe && i_strobe_tag.compact && i_rst_n && !i_run_start);
      m_probe_flip : assume (flip_legal);
    end
    if (probe_age_r[1:0] != '0) begin
      m_probe_no_restart : assume (i_rst_n && !i_run_start);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (!init_r && (!probe_seen_r || MASKED_ONLY)) begin
      a_copies_equal : assert (misr[0] == misr[1] && chan_out[0] == chan_out[1]);
    end
    if (!MASKED_ONLY && probe_age_r[2]) begin
      a_detected : assert (misr[0] != misr[1]);
    end
  end

`ifndef FORMAL
  a_copies_equal_sva :
  assert property (@(posedge i_clk) disable iff (init_r)
      !probe_seen_r || MASKED_ONLY |-> misr[0] == misr[1] && chan_out[0] == chan_out[1]);
  if (!MASKED_ONLY) begin : g_detect_sva
    a_detected_sva :
    assert property (@(posedge i_clk) disable iff (init_r) i_probe |-> ##3 misr[0] != misr[1]);
  end
`endif

  // Reachability
  always_ff @(posedge i_clk) begin
    if (probe_age_r[2]) begin
      c_probe_masked : cover (flip_masked_r != '0);
    end
  end

  if (!MASKED_ONLY) begin : g_detect_cover
    always_ff @(posedge i_clk) begin
      if (probe_age_r[2]) begin
        c_probe_three : cover (flip_count_r == PROBE_W'(3));
      end
    end
  end

endmodule
