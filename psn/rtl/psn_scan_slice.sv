// Scan node slice. For every LOAD payload word it takes the node's scan-in, expected and care bits
// out of the word, loads the scan-in register and asks for a shift pulse when a packet's scan-in
// field is complete, and writes the unload response bits into the word. Each field is located by
// shift amounts and channel masks computed one word ahead from the frame engine's next position.
// Compare results are applied in t + 3, or once the care field is complete, from a short token
// pipeline and a FIFO of complete fields.
module psn_scan_slice
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned N_CH = 8,
    localparam int unsigned PKT_W = HDR_K_W,
    localparam int unsigned POS_W = HDR_P_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Configuration
    input logic       [SLICE_OFFSET_W-1:0] i_offset,
    input logic       [ SLICE_COUNT_W-1:0] i_n_si,
    input logic       [ SLICE_COUNT_W-1:0] i_n_so,
    input resp_mode_e                      i_resp,

    // LOAD header, in cycle h
    input  logic             i_hdr_first,
    input  logic [PKT_W-1:0] i_hdr_k,
    input  logic [POS_W-1:0] i_hdr_p,
    output logic             o_cfg_ok,
    input  logic             i_load_take,

    // Payload words
    input  logic             i_trunc,
    input  logic             i_pay_vld,
    input  logic             i_pay_last,
    input  logic [PKT_W-1:0] i_pay_pkt,
    input  logic             i_ahead_vld,
    input  logic [PKT_W-1:0] i_ahead_pkt,
    input  logic [POS_W-1:0] i_ahead_pos,
    input  logic [    W-1:0] i_bus_data,
    output logic [    W-1:0] o_ins_mask,
    output logic [    W-1:0] o_ins_data,

    // Core
    input  logic            i_test_mode_off,
    input  logic [N_CH-1:0] i_so,
    output logic [N_CH-1:0] o_si,
    output logic            o_shift,

    // Results
    input  logic                 i_fail_count_clear,
    input  logic                 i_fail_kept,
    output logic                 o_fail,
    output logic [COUNT16_W-1:0] o_fail_count,
    output logic [COUNT16_W-1:0] o_first_fail_load,
    output logic [    PKT_W-1:0] o_first_fail_packet,
    output logic [COUNT16_W-1:0] o_load_index,
    output logic                 o_load_active
);

  localparam int unsigned FIELDS = 3;
  localparam int unsigned F_SI = 0;
  localparam int unsigned F_EX = 1;
  localparam int unsigned F_CARE = 2;
  localparam int unsigned DIST_W = POS_W + 3;
  localparam int unsigned SH_W = $clog2(W + N_CH);
  localparam int unsigned EXT_W = W + N_CH;
  localparam int unsigned LEN_W = SLICE_COUNT_W + 2;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam logic [COUNT16_W-1:0] COUNT_MAX = '1;
  localparam logic [POS_W-1:0] P_LEAST = POS_W'(W);
  localparam logic [POS_W-1:0] P_LEAST_UNLOAD = POS_W'(3 * W - 1);
  localparam logic [SLICE_COUNT_W-1:0] CHANNELS = SLICE_COUNT_W'(N_CH);

  typedef logic signed [DIST_W-1:0] dist_t;

  // Channel i of a field at distance d takes word bit d + i
  function automatic logic [N_CH-1:0] field_bits(input logic [W-1:0] word,
                                                 input logic [SH_W-1:0] shift);
    return N_CH'({word, {N_CH{1'b0}}} >> shift);
  endfunction

  // Word bit d + i takes channel i
  function automatic logic [W-1:0] word_bits(input logic [N_CH-1:0] channels,
                                             input logic [SH_W-1:0] shift);
    return W'((EXT_W'(channels) << shift) >> N_CH);
  endfunction

  function automatic logic [N_CH-1:0] channel_hits(input dist_t start,
                                                   input logic [SLICE_COUNT_W-1:0] len);
    for (int i = 0; i < N_CH; i++) begin
      channel_hits[i] = i < int'(len) && start + dist_t'(i) >= 0 && start + dist_t'(i) < dist_t'(W);
    end
  endfunction

  function automatic logic [W-1:0] bit_hits(input dist_t start,
                                            input logic [SLICE_COUNT_W-1:0] len);
    for (int b = 0; b < W; b++) begin
      bit_hits[b] = dist_t'(b) >= start && dist_t'(b) < start + dist_t'(len);
    end
  endfunction

  function automatic logic field_ends(input dist_t start, input logic [SLICE_COUNT_W-1:0] len);
    dist_t last;
    last = start + dist_t'(len) - dist_t'(1);
    return len != '0 && last >= 0 && last < dist_t'(W);
  endfunction

  // Configuration
  logic  [        LEN_W-1:0] resp_len;
  logic  [        LEN_W-1:0] slice_len;
  logic  [       DIST_W-1:0] field_start    [    FIELDS];
  logic  [SLICE_COUNT_W-1:0] field_len      [    FIELDS];
  logic  [         N_CH-1:0] si_channels;
  logic  [         N_CH-1:0] so_channels;
  logic                      compare;

  // Load state
  logic                      active_r;
  logic                      compare_r;
  logic                      unload_r;
  logic  [        POS_W-1:0] p_r;
  logic  [        PKT_W-1:0] last_pkt_r;
  logic                      nxt_in_load;
  logic  [    COUNT16_W-1:0] load_index_r;
  logic                      word_on;

  // Field positions of the next word
  dist_t                     dist_cur       [    FIELDS];
  dist_t                     dist_nxt       [    FIELDS];
  logic  [         N_CH-1:0] hit_cur_r      [    FIELDS];
  logic  [         N_CH-1:0] hit_nxt_r      [    FIELDS];
  logic  [         SH_W-1:0] shift_cur_r    [    FIELDS];
  logic  [         SH_W-1:0] shift_nxt_r    [    FIELDS];
  logic                      end_cur_r      [    FIELDS];
  logic                      end_nxt_r      [    FIELDS];
  logic  [            W-1:0] ins_cur_r;
  logic  [            W-1:0] ins_nxt_r;

  // Field bits of the word on the input
  logic  [         N_CH-1:0] acc_r          [    FIELDS];
  logic  [         N_CH-1:0] bits_cur       [    FIELDS];
  logic  [         N_CH-1:0] bits_nxt       [    FIELDS];
  logic  [         N_CH-1:0] field_done     [    FIELDS];
  logic                      done_cur       [    FIELDS];
  logic                      field_end      [    FIELDS];
  logic  [         N_CH-1:0] si_r;
  logic  [         N_CH-1:0] so_r;
  logic                      pulse_r;
  logic                      resp_end;
  logic                      resp_wait_r;
  logic  [        PKT_W-1:0] end_pkt;

  // Compare pipeline
  logic                      tok1_vld_r;
  logic  [        PKT_W-1:0] tok1_pkt_r;
  logic                      tok2_vld_r;
  logic  [        PKT_W-1:0] tok2_pkt_r;
  logic                      cmp_vld_r;
  logic  [        PKT_W-1:0] cmp_pkt_r;
  logic  [         N_CH-1:0] cmp_resp_r;
  logic  [    COUNT16_W-1:0] cmp_load_r;
  logic  [         N_CH-1:0] fifo_exp_r     [FIFO_DEPTH];
  logic  [         N_CH-1:0] fifo_care_r    [FIFO_DEPTH];
  logic  [   FIFO_PTR_W-1:0] fifo_wr_r;
  logic  [   FIFO_PTR_W-1:0] fifo_rd_r;
  logic  [     FIFO_PTR_W:0] fifo_count_r;
  logic                      token_new;
  logic                      fifo_push;
  logic                      fifo_pop;
  logic                      compare_now;
  logic                      mismatch;
  logic                      keep1;
  logic                      keep2;
  logic                      keep_cmp;

  // Results
  logic  [    COUNT16_W-1:0] fail_count_r;
  logic  [    COUNT16_W-1:0] first_load_r;
  logic  [        PKT_W-1:0] first_packet_r;

  // Slice layout
  assign compare = i_resp == RESP_COMPARE;
  always_comb begin
    unique case (i_resp)
      RESP_COMPARE: resp_len = LEN_W'(i_n_so) << 1;
      RESP_UNLOAD: resp_len = LEN_W'(i_n_so);
      default: resp_len = '0;
    endcase
  end

  assign slice_len = LEN_W'(i_n_si) + resp_len;
  assign field_start[F_SI] = DIST_W'(i_offset);
  assign field_start[F_EX] = DIST_W'(i_offset) + DIST_W'(i_n_si);
  assign field_start[F_CARE] = DIST_W'(i_offset) + DIST_W'(i_n_si) + DIST_W'(i_n_so);
  assign field_len[F_SI] = i_n_si;
  assign field_len[F_EX] = i_resp inside {RESP_COMPARE, RESP_UNLOAD} ? i_n_so : '0;
  assign field_len[F_CARE] = compare ? i_n_so : '0;

  always_comb begin
    for (int i = 0; i < N_CH; i++) begin
      si_channels[i] = i < int'(i_n_si);
      so_channels[i] = i < int'(i_n_so);
    end
  end

  // LOAD checks
  assign o_cfg_ok = i_n_si != '0 && i_n_si <= CHANNELS && i_n_so <= CHANNELS &&
      i_resp != RESP_RESERVED && DIST_W'(i_offset) + DIST_W'(slice_len) <= DIST_W'(i_hdr_p) &&
      i_hdr_p >= P_LEAST && !(i_resp == RESP_UNLOAD && i_hdr_p < P_LEAST_UNLOAD);

  // Load state
  assign word_on = active_r && i_pay_vld;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      compare_r <= 1'b0;
      unload_r <= 1'b0;
      load_index_r <= '0;
    end else begin
      if (i_load_take) begin
        active_r  <= 1'b1;
        compare_r <= compare && i_n_so != '0;
        unload_r  <= i_resp == RESP_UNLOAD && i_n_so != '0;
        if (i_hdr_first) load_index_r <= '0;
        else if (load_index_r != COUNT_MAX) load_index_r <= load_index_r + COUNT16_W'(1);
      end else if (i_trunc || (word_on && i_pay_last)) begin
        active_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load_take) begin
      p_r <= i_hdr_p;
      last_pkt_r <= i_hdr_k - PKT_W'(1);
    end
  end

  // The padding of the last word holds no packet
  assign nxt_in_load = !i_load_take && i_ahead_pkt < last_pkt_r;

  // Field positions, one word ahead. Word 0 starts a packet, so it holds no bit of the next one.
  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      dist_cur[f] = dist_t'(field_start[f]) - dist_t'(i_ahead_pos);
      dist_nxt[f] = dist_cur[f] + dist_t'(p_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int f = 0; f < FIELDS; f++) begin
        hit_cur_r[f] <= '0;
        hit_nxt_r[f] <= '0;
        end_cur_r[f] <= 1'b0;
        end_nxt_r[f] <= 1'b0;
      end
      ins_cur_r <= '0;
      ins_nxt_r <= '0;
    end else if (i_ahead_vld) begin
      for (int f = 0; f < FIELDS; f++) begin
        hit_cur_r[f] <= channel_hits(dist_cur[f], field_len[f]);
        end_cur_r[f] <= field_ends(dist_cur[f], field_len[f]);
        hit_nxt_r[f] <= nxt_in_load ? channel_hits(dist_nxt[f], field_len[f]) : '0;
        end_nxt_r[f] <= nxt_in_load && field_ends(dist_nxt[f], field_len[f]);
      end
      ins_cur_r <= i_resp == RESP_UNLOAD ? bit_hits(dist_cur[F_EX], i_n_so) : '0;
      ins_nxt_r <= i_resp == RESP_UNLOAD && nxt_in_load ? bit_hits(dist_nxt[F_EX], i_n_so) : '0;
    end
  end

  // Shift amounts are only used where a channel hits, so their wrap does not matter
  always_ff @(posedge i_clk) begin
    if (i_ahead_vld) begin
      for (int f = 0; f < FIELDS; f++) begin
        shift_cur_r[f] <= SH_W'(dist_cur[f] + dist_t'(N_CH));
        shift_nxt_r[f] <= SH_W'(dist_nxt[f] + dist_t'(N_CH));
      end
    end
  end

  // Field bits of the word. A channel's bit belongs to the word's current packet or to the next
  // one, never to both, because P is at least W.
  // The expected field is taken with the care field, so it follows the care field's packet. Its
  // own end flag would pick the next packet when that packet's expected bits start in the word
  // that ends this packet's care field.
  always_comb begin
    done_cur[F_SI]   = end_cur_r[F_SI];
    done_cur[F_EX]   = end_cur_r[F_CARE];
    done_cur[F_CARE] = end_cur_r[F_CARE];
    for (int f = 0; f < FIELDS; f++) begin
      bits_cur[f] = field_bits(i_bus_data, shift_cur_r[f]) & hit_cur_r[f];
      bits_nxt[f] = field_bits(i_bus_data, shift_nxt_r[f]) & hit_nxt_r[f];
      field_end[f] = word_on && (end_cur_r[f] || end_nxt_r[f]);
      field_done[f] = done_cur[f] ? (acc_r[f] & ~hit_cur_r[f]) | bits_cur[f]
                                  : (acc_r[f] & ~hit_nxt_r[f]) | bits_nxt[f];
    end
  end

  always_ff @(posedge i_clk) begin
    if (word_on) begin
      for (int f = 0; f < FIELDS; f++) begin
        acc_r[f] <= (acc_r[f] & ~(hit_cur_r[f] | hit_nxt_r[f])) | bits_cur[f] | bits_nxt[f];
      end
    end
  end

  assign end_pkt = i_pay_pkt + PKT_W'(end_nxt_r[F_SI]);

  // Scan-in register and shift pulse
  assign o_shift = field_end[F_SI];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_test_mode_off) si_r <= '0;
    else if (o_shift) si_r <= field_done[F_SI] & si_channels;
  end

  assign o_si = si_r;

  // Unload responses still to go out after their pulse. A word holds response bits of one packet
  // at most, and packet k's response ends no later than packet k + 1's scan-in.
  assign resp_end = field_end[F_EX] && unload_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pulse_r <= 1'b0;
      resp_wait_r <= 1'b0;
    end else begin
      pulse_r <= o_shift;
      if (i_load_take || i_trunc) resp_wait_r <= 1'b0;
      else if (o_shift && unload_r) resp_wait_r <= resp_wait_r || !resp_end;
      else if (resp_end) resp_wait_r <= 1'b0;
    end
  end

  // Chain scan-outs of the last cycle. After a pulse we keep those of the pulse cycle until the
  // packet's response has gone out, because idle cycles can delay its words past the pulse.
  always_ff @(posedge i_clk) begin
    if (!resp_wait_r || pulse_r) so_r <= i_so;
  end

  // Unload insertion
  assign o_ins_mask = word_on && unload_r ? ins_cur_r | ins_nxt_r : '0;
  assign o_ins_data = (word_bits(
      so_r, shift_cur_r[F_EX]
  ) & ins_cur_r) | (word_bits(
      so_r, shift_nxt_r[F_EX]
  ) & ins_nxt_r);

  // Compare tokens, one per pulse: t + 1, t + 2, then the compare stage from t + 3
  assign token_new = o_shift && compare_r;
  assign fifo_push = field_end[F_CARE] && compare_r;
  assign compare_now = cmp_vld_r && fifo_count_r != '0;
  assign fifo_pop = compare_now;
  assign mismatch = |((fifo_exp_r[fifo_rd_r] ^ cmp_resp_r) & fifo_care_r[fifo_rd_r]);

  // A cut keeps only the oldest tokens whose fields came whole
  always_comb begin
    keep_cmp = 1'b1;
    keep2 = 1'b1;
    keep1 = 1'b1;
    if (i_trunc) begin
      keep_cmp = fifo_count_r >= (FIFO_PTR_W + 1)'(1);
      keep2 = fifo_count_r >= (FIFO_PTR_W + 1)'(cmp_vld_r) + (FIFO_PTR_W + 1)'(1);
      keep1 = fifo_count_r >= (FIFO_PTR_W + 1)'(cmp_vld_r) + (FIFO_PTR_W + 1)'(tok2_vld_r) +
          (FIFO_PTR_W + 1)'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tok1_vld_r <= 1'b0;
      tok2_vld_r <= 1'b0;
      cmp_vld_r  <= 1'b0;
    end else begin
      tok1_vld_r <= token_new;
      tok2_vld_r <= tok1_vld_r && keep1;
      if (tok2_vld_r && keep2) cmp_vld_r <= 1'b1;
      else if (compare_now || !keep_cmp) cmp_vld_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    tok1_pkt_r <= end_pkt;
    tok2_pkt_r <= tok1_pkt_r;
    if (tok2_vld_r) begin
      cmp_pkt_r  <= tok2_pkt_r;
      cmp_resp_r <= so_r;
      cmp_load_r <= load_index_r;
    end
  end

  // Complete expected and care fields, in packet order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r <= '0;
      fifo_rd_r <= '0;
      fifo_count_r <= '0;
    end else begin
      if (fifo_push) fifo_wr_r <= fifo_wr_r + FIFO_PTR_W'(1);
      if (fifo_pop) fifo_rd_r <= fifo_rd_r + FIFO_PTR_W'(1);
      fifo_count_r <= fifo_count_r + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_exp_r[fifo_wr_r]  <= field_done[F_EX] & so_channels;
      fifo_care_r[fifo_wr_r] <= field_done[F_CARE] & so_channels;
    end
  end

  // Fail count and first fail
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_count_r   <= '0;
      first_load_r   <= '0;
      first_packet_r <= '0;
    end else begin
      if (i_fail_count_clear) fail_count_r <= '0;
      else if (o_fail && fail_count_r != COUNT_MAX) fail_count_r <= fail_count_r + COUNT16_W'(1);

      if (o_fail && !i_fail_kept) begin
        first_load_r   <= cmp_load_r;
        first_packet_r <= cmp_pkt_r;
      end
    end
  end

  assign o_fail = compare_now && mismatch;
  assign o_fail_count = fail_count_r;
  assign o_first_fail_load = first_load_r;
  assign o_first_fail_packet = first_packet_r;
  assign o_load_index = load_index_r;
  assign o_load_active = active_r;

  // Assertions
`ifndef SYNTHESIS
  logic             shifted_r;
  logic [PKT_W-1:0] shift_pkt_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_load_take) shifted_r <= 1'b0;
    else if (o_shift) shifted_r <= 1'b1;
    if (o_shift) shift_pkt_r <= end_pkt;
  end

  // One shift pulse per packet, in packet order
  a_one_pulse_per_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_shift && shifted_r |-> end_pkt == shift_pkt_r + PKT_W'(1));

  a_first_pulse_packet_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_shift && !shifted_r |-> end_pkt == '0);

  a_one_end_per_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      word_on |-> !(end_cur_r[F_SI] && end_nxt_r[F_SI]) && !(end_cur_r[F_CARE] && end_nxt_r[F_CARE]));

  a_compare_stage_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tok2_vld_r && keep2 |-> !cmp_vld_r || compare_now);

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r <= (FIFO_PTR_W + 1)'(FIFO_DEPTH) && !(fifo_count_r == (FIFO_PTR_W + 1)'(FIFO_DEPTH) && fifo_push && !fifo_pop));

  // Every field belongs to a token in flight
  a_field_has_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fifo_count_r <= (FIFO_PTR_W + 1)'(tok1_vld_r) + (FIFO_PTR_W + 1)'(tok2_vld_r) +
      (FIFO_PTR_W + 1)'(cmp_vld_r));

  a_insert_only_unload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ins_mask != '0 |-> unload_r && word_on);

  a_load_not_while_active :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_take |-> !active_r || i_trunc);
`endif

endmodule
