// Image checks of the repair controller. The words of an image come in order from word 0, at most
// one per cycle, and each is judged in the cycle it arrives: the magic and the count end the image
// at once, every record is checked for range, duplicate and order, and the CRC word ends it.
// A record error waits for the CRC, which takes precedence. We also note where each chain's
// records end in the image, which the expander needs to walk them backwards.
module psn_repair_check
  import psn_pkg::*;
  import psn_repair_map_pkg::*;
#(
    localparam int unsigned REC_IDX_W = $clog2(MAX_RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                 i_start,
    input logic                 i_word_vld,
    input logic [WORD_BITS-1:0] i_word,

    // Verdict, with the word that ends the image
    output logic          o_end,
    output repair_error_e o_error,

    // Records of the image, valid once it passed
    output logic [ REC_IDX_W-1:0]                o_count,
    output logic [MAX_CHAINS-1:0][REC_IDX_W-1:0] o_chain_end,
    output logic [MAX_CHAINS-1:0][REC_IDX_W-1:0] o_chain_count
);

  localparam int unsigned KEY_W = REC_CHAIN_W + REC_MEMORY_W;
  localparam int unsigned CHAIN_IDX_W = REC_CHAIN_W;

  logic                                             active_r;
  logic          [BUFFER_ADDR_W-1:0]                idx_r;
  logic          [BUFFER_ADDR_W-1:0]                crc_idx_r;
  logic          [    REC_IDX_W-1:0]                count_r;
  logic          [    REC_IDX_W-1:0]                rec_idx_r;
  logic          [    WORD_BITS-1:0]                crc_r;
  logic          [    WORD_BITS-1:0]                crc_nxt;
  logic          [        KEY_W-1:0]                key_r;
  logic                                             key_bad_r;
  logic          [    MAP_LEN_W-1:0]                len_r;
  logic          [        KEY_W-1:0]                prev_key_r;
  logic                                             have_prev_r;
  repair_error_e                                    rec_err_r;
  logic          [   MAX_CHAINS-1:0][REC_IDX_W-1:0] chain_end_r;
  logic          [   MAX_CHAINS-1:0][REC_IDX_W-1:0] chain_count_r;

  logic                                             take;
  logic                                             is_magic;
  logic                                             is_count;
  logic                                             is_crc;
  logic                                             is_key;
  logic                                             is_value;
  logic          [  CHAIN_IDX_W-1:0]                word_chain;
  logic          [ REC_MEMORY_W-1:0]                word_memory;
  logic                                             word_key_bad;
  logic          [  CHAIN_IDX_W-1:0]                key_chain;
  logic                                             too_wide;
  logic                                             range_err;
  logic                                             dup_err;
  logic                                             order_err;
  repair_error_e                                    this_err;
  logic                                             count_bad;

  // Word kind
  assign take = active_r && i_word_vld;
  assign is_magic = (idx_r == 8'd0);
  assign is_count = (idx_r == 8'd1);
  assign is_crc = !is_magic && !is_count && (idx_r == crc_idx_r);
  assign is_key = !is_magic && !is_count && !is_crc && !idx_r[0];
  assign is_value = !is_magic && !is_count && !is_crc && idx_r[0];
  assign count_bad = (i_word > WORD_BITS'(MAX_RECORDS));

  psn_repair_crc u_crc (
      .i_crc (crc_r),
      .i_word(i_word),
      .o_crc (crc_nxt)
  );

  // Key word, looked up in the map one word ahead of its value
  assign word_chain = i_word[REC_CHAIN_W-1:0];
  assign word_memory = i_word[REC_MEMORY_LSB+:REC_MEMORY_W];
  assign word_key_bad = (i_word[WORD_BITS-1:KEY_W] != '0) || (32'(word_chain) >= MAP_CHAINS) ||
      ({1'b0, word_memory} >= MAP_MEMORIES[word_chain]);

  // Record checks on the value word, in the order range, duplicate, order
  assign key_chain = key_r[REC_MEMORY_W+:CHAIN_IDX_W];
  assign too_wide = ((i_word >> len_r) != '0);
  assign range_err = key_bad_r || too_wide;
  assign dup_err = have_prev_r && (key_r == prev_key_r);
  assign order_err = have_prev_r && (key_r < prev_key_r);

  always_comb begin
    if (range_err) begin
      this_err = RERR_RANGE;
    end else if (dup_err) begin
      this_err = RERR_DUPLICATE;
    end else if (order_err) begin
      this_err = RERR_ORDER;
    end else begin
      this_err = RERR_NONE;
    end
  end

  // Verdict
  always_comb begin
    o_end   = 1'b0;
    o_error = RERR_NONE;
    if (take && is_magic && (i_word != IMAGE_MAGIC)) begin
      o_end   = 1'b1;
      o_error = RERR_MAGIC;
    end else if (take && is_count && count_bad) begin
      o_end   = 1'b1;
      o_error = RERR_COUNT;
    end else if (take && is_crc) begin
      o_end   = 1'b1;
      o_error = (i_word != ~crc_r) ? RERR_CRC : rec_err_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      idx_r <= '0;
      crc_idx_r <= '0;
      count_r <= '0;
      rec_idx_r <= '0;
      crc_r <= '1;
      key_r <= '0;
      key_bad_r <= 1'b0;
      len_r <= '0;
      prev_key_r <= '0;
      have_prev_r <= 1'b0;
      rec_err_r <= RERR_NONE;
      chain_end_r <= '0;
      chain_count_r <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      idx_r <= '0;
      crc_idx_r <= '0;
      count_r <= '0;
      rec_idx_r <= '0;
      crc_r <= '1;
      have_prev_r <= 1'b0;
      rec_err_r <= RERR_NONE;
      chain_end_r <= '0;
      chain_count_r <= '0;
    end else if (take) begin
      idx_r <= idx_r + 1'b1;
      crc_r <= crc_nxt;
      if (o_end) begin
        active_r <= 1'b0;
      end

      if (is_count) begin
        count_r   <= i_word[REC_IDX_W-1:0];
        crc_idx_r <= {i_word[REC_IDX_W-1:0], 1'b0} + 8'd2;
      end

      if (is_key) begin
        key_r <= {word_chain, word_memory};
        key_bad_r <= word_key_bad;
        len_r <= MAP_REG_BITS[word_chain][word_memory];
      end

      if (is_value) begin
        prev_key_r  <= key_r;
        have_prev_r <= 1'b1;
        rec_idx_r   <= rec_idx_r + 1'b1;
        if (rec_err_r == RERR_NONE) begin
          rec_err_r <= this_err;
        end
        chain_end_r[key_chain]   <= rec_idx_r + 1'b1;
        chain_count_r[key_chain] <= chain_count_r[key_chain] + 1'b1;
      end
    end
  end

  assign o_count = count_r;
  assign o_chain_end = chain_end_r;
  assign o_chain_count = chain_count_r;

`ifndef SYNTHESIS
  // verilog_format: off

  a_end_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end && !i_start |=> !o_end);

  a_word_index_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> 32'(idx_r) < BUFFER_WORDS);

  // verilog_format: on
`endif

endmodule
