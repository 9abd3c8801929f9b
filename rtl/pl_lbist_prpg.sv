// Pattern source: the 64-bit ring generator, the phase shifter to the chain scan-ins, the channel
// input register and the channel beat plan. The generator runs one step ahead of the scan-in
// register, so each strobe inside a load loads the next slice and steps the generator, even at
// D = 1. After the last strobe of a load the step waits for the end of the capture window (or one
// cycle after a V1 load), which holds the last slice for the staggered LOS shifts. Every beat is
// used from the channel input register in the cycle after its sample, so mask and seed beats are
// sampled with their strobe and data beats one cycle after it.
module pl_lbist_prpg
  import pl_lbist_pkg::*;
  import pl_lbist_tables_pkg::*;
#(
    parameter bit DECOMP_EN = 1'b1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // The configuration and tag structs are shared, and this unit reads only some fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  run_cfg_t                      i_active_run,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_run_start,
    input  logic                          i_seed_load,
    input  logic                          i_gen_fill,
    input  logic                          i_prologue_beat,
    input  logic                          i_strobe,
    input  logic                          i_strobe_last,
    input  logic       [ CHAIN_LEN_W-1:0] i_strobe_index,
    /* verilator lint_off UNUSEDSIGNAL */
    input  load_tag_t                     i_strobe_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          i_window_last,
    input  logic       [NUM_CHANNELS-1:0] i_chan_in,
    output logic                          o_chan_in_strobe,
    output beat_kind_e                    o_chan_in_kind,
    output logic                          o_mask_beat_valid,
    output logic       [  CKPT_IDX_W-1:0] o_mask_beat_index,
    output logic       [NUM_CHANNELS-1:0] o_mask_beat_data,
    output logic       [  NUM_CHAINS-1:0] o_chain_si
);

  localparam int unsigned SEED_IDX_W = $clog2(SEED_BEATS);
  localparam int unsigned SEED_LATE_FIRST = MASK_BEATS;

  // Table lookups for the generate loops below
  function automatic int feedback_source(input logic [PRPG_IDX_W-1:0] flop);
    feedback_source = -1;
    for (int unsigned k = 0; k < RING_FB_NUM; k++) begin
      if (RING_FB_DST[k] == flop) feedback_source = int'(RING_FB_SRC[k]);
    end
  endfunction

  function automatic int inject_channel(input logic [PRPG_IDX_W-1:0] flop);
    inject_channel = -1;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      if (INJECT_POS[k] == flop) inject_channel = int'(k);
    end
  endfunction

  logic                                      topup;
  logic                                      step;
  logic                                      boundary_r;
  logic                                      boundary_wait_r;
  logic                                      boundary_step;
  logic                                      boundary_seed_r;
  logic                                      seeded;
  logic [NUM_CHANNELS-1:0]                   held_beat_r;
  logic [  PRPG_WIDTH-1:0]                   gen_r;
  logic [  PRPG_WIDTH-1:0]                   gen_nxt;
  logic [  PRPG_WIDTH-1:0]                   ring_src;
  logic [  PRPG_WIDTH-1:0]                   ring_out;
  logic [NUM_CHANNELS-1:0]                   inject;
  logic [  NUM_CHAINS-1:0]                   shifter_out;
  logic [  NUM_CHAINS-1:0]                   si_r;
  logic [  NUM_CHAINS-1:0]                   si_nxt;
  logic [NUM_CHANNELS-1:0]                   data_beat_r;
  logic [NUM_CHANNELS-1:0]                   data_beat;

  // Channel beats
  logic [NUM_CHANNELS-1:0]                   chan_in_r;
  logic                                      data_sample_r;
  logic                                      data_use_r;
  logic                                      prologue_use_r;
  logic                                      out_of_reset_r;
  logic                                      side_beat_r;
  logic                                      side_seed_r;
  logic [  CKPT_IDX_W-1:0]                   side_index_r;
  logic                                      side_mask_nxt;
  logic                                      side_seed_nxt;
  logic [ CHAIN_LEN_W-1:0]                   seed_first;
  logic [ CHAIN_LEN_W-1:0]                   seed_offset;
  logic [  SEED_IDX_W-1:0]                   prologue_index_r;
  logic                                      seed_beat_now;
  logic [  SEED_IDX_W-1:0]                   seed_beat_index;
  logic [  SEED_BEATS-1:0][NUM_CHANNELS-1:0] seed_r;
  logic [  SEED_BEATS-1:0][NUM_CHANNELS-1:0] seed_nxt;
  logic                                      mask_valid_r;
  logic [  CKPT_IDX_W-1:0]                   mask_index_r;
  logic [NUM_CHANNELS-1:0]                   mask_data_r;

  assign topup = DECOMP_EN && i_active_run.topup_en;
  assign boundary_step = boundary_r && (!boundary_wait_r || i_window_last);
  assign step = (i_strobe && !i_strobe_last) || i_gen_fill || boundary_step;

  // Channel input register, tied to 0 without channels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chan_in_r <= '0;
    end else begin
      chan_in_r <= DECOMP_EN ? i_chan_in : '0;
    end
  end

  // Seed beats of the next load, and the prologue seed. A beat is marked at its sample and used
  // from the channel input register one cycle later.
  assign seed_first = i_strobe_tag.seed_late ? CHAIN_LEN_W'(SEED_LATE_FIRST) : '0;
  assign seed_offset = i_strobe_index - seed_first;
  assign side_mask_nxt = DECOMP_EN && i_strobe && i_strobe_tag.mask_beats &&
      (i_strobe_index < CHAIN_LEN_W'(MASK_BEATS));
  assign side_seed_nxt = DECOMP_EN && i_strobe && i_strobe_tag.seed_beats &&
      (i_strobe_index >= seed_first) && (seed_offset < CHAIN_LEN_W'(SEED_BEATS));

  assign seed_beat_now = DECOMP_EN && (prologue_use_r || (side_beat_r && side_seed_r));
  assign seed_beat_index = prologue_use_r ? prologue_index_r : side_index_r[SEED_IDX_W-1:0];

  always_comb begin
    seed_nxt = seed_r;
    if (seed_beat_now) seed_nxt[seed_beat_index] = chan_in_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_beat_r      <= 1'b0;
      side_seed_r      <= 1'b0;
      side_index_r     <= '0;
      prologue_use_r   <= 1'b0;
      prologue_index_r <= '0;
      seed_r           <= '0;
    end else begin
      side_beat_r    <= side_mask_nxt || side_seed_nxt;
      side_seed_r    <= side_seed_nxt;
      side_index_r   <= side_seed_nxt ? CKPT_IDX_W'(seed_offset) : CKPT_IDX_W'(i_strobe_index);
      prologue_use_r <= DECOMP_EN && i_prologue_beat;
      if (i_run_start) begin
        prologue_index_r <= '0;
      end else if (prologue_use_r) begin
        prologue_index_r <= prologue_index_r + 1'b1;
      end
      seed_r <= seed_nxt;
    end
  end

  // Data beats are sampled in the cycle after their strobe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_sample_r <= 1'b0;
      data_use_r    <= 1'b0;
    end else begin
      data_sample_r <= topup && i_strobe;
      data_use_r    <= data_sample_r;
    end
  end

  // The kind reads none between beats but 0 in reset, like every other output
  always_ff @(posedge i_clk) begin
    out_of_reset_r <= i_rst_n;
  end

  always_comb begin
    o_chan_in_strobe = 1'b0;
    o_chan_in_kind   = (DECOMP_EN && out_of_reset_r) ? BEAT_NONE : BEAT_DATA;
    if (data_sample_r) begin
      o_chan_in_strobe = 1'b1;
      o_chan_in_kind   = BEAT_DATA;
    end else if (DECOMP_EN && i_prologue_beat) begin
      o_chan_in_strobe = 1'b1;
      o_chan_in_kind   = BEAT_SEED;
    end else if (side_seed_nxt) begin
      o_chan_in_strobe = 1'b1;
      o_chan_in_kind   = BEAT_SEED;
    end else if (side_mask_nxt) begin
      o_chan_in_strobe = 1'b1;
      o_chan_in_kind   = BEAT_MASK;
    end
  end

  // Mask beats go to the mask unit two cycles after the sample
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_valid_r <= 1'b0;
      mask_index_r <= '0;
      mask_data_r  <= '0;
    end else begin
      mask_valid_r <= DECOMP_EN && side_beat_r && !side_seed_r;
      mask_index_r <= side_index_r;
      mask_data_r  <= chan_in_r;
    end
  end

  assign o_mask_beat_valid = mask_valid_r;
  assign o_mask_beat_index = mask_index_r;
  assign o_mask_beat_data = mask_data_r;

  // Data beats feed the injectors on the next step. At D = 2 that step comes in the cycle in which
  // the beat reaches the channel input register, so the register is bypassed there.
  assign data_beat = data_use_r ? chan_in_r : data_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      data_beat_r <= '0;
      held_beat_r <= '0;
    end else begin
      if (data_use_r) data_beat_r <= chan_in_r;
      if (i_strobe && i_strobe_last) held_beat_r <= data_beat;
    end
  end

  // Step after the last strobe of a load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_run_start) begin
      boundary_r      <= 1'b0;
      boundary_wait_r <= 1'b0;
      boundary_seed_r <= 1'b0;
    end else if (i_strobe && i_strobe_last) begin
      boundary_r      <= 1'b1;
      boundary_wait_r <= (i_strobe_tag.kind == LOAD_PATTERN) || (i_strobe_tag.kind == LOAD_V2);
      boundary_seed_r <= i_strobe_tag.seed_beats;
    end else if (boundary_step) begin
      boundary_r <= 1'b0;
    end
  end

  // Ring generator, seeded at the prologue fill and at every load boundary in top-up mode. The
  // last seed beat can reach the channel input register in that very cycle, so seed_nxt is used.
  assign seeded   = topup && (i_gen_fill || (boundary_step && boundary_seed_r));
  assign ring_src = seeded ? (gen_r ^ PRPG_WIDTH'(seed_nxt)) : gen_r;
  assign inject   = boundary_step ? held_beat_r : data_beat;

  for (genvar i = 0; i < PRPG_WIDTH; i++) begin : g_ring
    localparam int unsigned PRED = (i + PRPG_WIDTH - 1) % PRPG_WIDTH;
    localparam int FB_SOURCE = feedback_source(PRPG_IDX_W'(i));
    localparam int CHANNEL = inject_channel(PRPG_IDX_W'(i));

    if (FB_SOURCE >= 0) begin : g_feedback
      assign ring_out[i] = ring_src[PRED] ^ ring_src[FB_SOURCE];
    end else if (CHANNEL >= 0) begin : g_inject
      assign ring_out[i] = ring_src[PRED] ^ inject[CHANNEL];
    end else begin : g_plain
      assign ring_out[i] = ring_src[PRED];
    end
  end

  // Phase shifter
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_shifter
    assign shifter_out[c] = ring_src[PS_TAPS[c][0]] ^ ring_src[PS_TAPS[c][1]] ^
        ring_src[PS_TAPS[c][2]];
  end

  always_comb begin
    gen_nxt = gen_r;
    si_nxt  = si_r;
    if (i_seed_load) begin
      gen_nxt = i_active_run.seed;
    end else if (step) begin
      gen_nxt = ring_out;
      si_nxt  = shifter_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gen_r <= '0;
      si_r  <= '0;
    end else begin
      gen_r <= gen_nxt;
      si_r  <= si_nxt;
    end
  end

  assign o_chain_si = si_r;

  // Assertions
`ifndef SYNTHESIS
  a_step_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_strobe && (i_gen_fill || i_seed_load)) && !(i_gen_fill && i_seed_load));

  // After an abort before the capture window the step stays pending until the next run start
  a_boundary_before_next_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      boundary_r |-> !i_strobe && !i_gen_fill && (!i_seed_load || i_run_start));

  a_window_after_last_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_window_last |-> boundary_r && boundary_wait_r);

  // Mask and seed beats are used, and data beats sampled, in the second clock of a shift cycle,
  // so channels need D >= 2
  a_side_beat_no_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      side_beat_r |-> !i_strobe && !i_prologue_beat);

  a_one_sample :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {data_sample_r, i_prologue_beat, side_mask_nxt || side_seed_nxt}
  ));

  a_one_use :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {data_use_r, prologue_use_r, side_beat_r}
  ));

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_strobe && i_strobe_tag.mask_beats && i_strobe_tag.seed_beats |-> i_strobe_tag.seed_late);

  // Only the last seed beat can meet the boundary step or the prologue fill
  a_boundary_last_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (boundary_step || i_gen_fill) && seed_beat_now |->
      seed_beat_index == SEED_IDX_W'(SEED_BEATS - 1));

  a_prologue_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_prologue_beat |-> topup && !i_strobe && !i_gen_fill);
`endif

endmodule
