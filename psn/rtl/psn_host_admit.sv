// Admission of the host. In every cycle we pick at most one word from the source that will own the
// ring in the next cycle, register it onto o_ring and push its route tag. The frame decoder runs on
// that committed word, so source changes, gaps and the registered stream ready all know where the
// frame ends one cycle ahead of the ring. A LOAD's length comes from a registered K times P, and the
// first payload word, which can come before that product, is judged by a small multiply instead.
module psn_host_admit
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    localparam int unsigned ST_LEVEL_W = $clog2(STREAM_RET_DEPTH + 1),
    localparam int unsigned RX_LEVEL_W = $clog2(RX_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tester pins
    input logic         i_tp_vld,
    input logic         i_tp_sof,
    input logic [W-1:0] i_tp_data,

    // Stream in
    input  logic         i_st_tvalid,
    output logic         o_st_tready,
    input  logic [W-1:0] i_st_tdata,
    input  logic         i_st_tuser,

    // TX FIFO head
    input  logic         i_tx_vld,
    input  logic         i_tx_sof,
    input  logic [W-1:0] i_tx_data,
    output logic         o_tx_pop,

    // Repair controller
    input  logic         i_rep_request,
    input  logic         i_rep_word_vld,
    input  logic         i_rep_word_sof,
    input  logic [W-1:0] i_rep_word_data,
    output logic         o_rep_granted,

    // Control
    input logic [1:0] i_ctrl_src,
    input logic [1:0] i_ctrl_src_nxt,
    input logic       i_flush_cmd,
    input logic       i_flush_start,
    input logic       i_flushing,
    input logic       i_flushing_nxt,

    // Return occupancy
    input logic [ST_LEVEL_W-1:0] i_st_level,
    input logic                  i_st_push,
    input logic                  i_st_pop,
    input logic [RX_LEVEL_W-1:0] i_rx_level,
    input logic                  i_rx_push,
    input logic                  i_rx_pop,

    // Bus to the first node
    output logic         o_ring_vld,
    output logic         o_ring_sof,
    output logic [W-1:0] o_ring_data,

    // Route tag of the committed word
    output logic    o_route_push,
    output source_e o_route_src,
    output logic    o_route_enum_first,
    output logic    o_route_enum_count,
    output logic    o_route_enum_done,

    // Status
    output source_e o_active,
    output logic    o_repair_owns,
    output logic    o_pending,
    output logic    o_frame_open,
    output logic    o_gap_running,
    output logic    o_rx_held,

    // Error events
    output logic o_gap_err,
    output logic o_hdr_err,
    output logic o_trunc,
    output logic o_framing_err,
    output logic o_pin_ignored
);

  localparam int unsigned HDR_WORDS = HDR_BITS / W;
  localparam int unsigned LOAD_HDR_WORDS = LOAD_HDR_BITS / W;
  localparam int unsigned PAYLOAD_WORDS = WORD_BITS / W;
  localparam int unsigned WORD_IDX_W = 3;
  localparam int unsigned LEFT_W = 2;
  localparam int unsigned PRODUCT_W = HDR_K_W + HDR_P_W;
  localparam int unsigned END_BITS_W = PRODUCT_W + 1;
  localparam int unsigned SMALL_W = 6;

  if (W != 16 && W != 32) begin : g_bad_width
    $error("psn_host_admit: W must be 16 or 32");
  end

  // Pin input register
  logic tp_vld_r;
  logic tp_sof_r;
  logic [W-1:0] tp_data_r;

  // Source selection
  logic rep_request_r;
  source_e req;
  source_e req_ahead;
  source_e active_nxt, active_r;
  source_e active_ahead;
  logic switch_now;
  logic switch_ahead;

  // Commit
  logic taking;
  logic taking_ahead;
  logic pin_commit;
  logic st_take;
  logic tx_take;
  logic rep_granted;
  logic rep_take;
  logic commit_vld;
  logic commit_sof;
  logic [W-1:0] commit_data;

  // Frame decoder
  logic frame_open_nxt, frame_open_r;
  logic in_payload_nxt, in_payload_r;
  logic [WORD_IDX_W-1:0] word_idx_nxt, word_idx_r;
  frame_type_e type_nxt, type_r;
  logic [LOAD_HDR_BITS-1:0] hdr_nxt, hdr_r;
  logic parity_nxt, parity_r;
  logic [LEFT_W-1:0] left_nxt, left_r;
  logic first_payload_nxt, first_payload_r;
  logic small_last_nxt, small_last_r;
  logic [END_BITS_W-1:0] end_bits_nxt, end_bits_r;
  logic [PRODUCT_W-1:0] product_r;

  logic starting;
  logic continuing;
  logic stray;
  logic in_header;
  logic in_payload;
  logic [WORD_IDX_W-1:0] word_idx;
  frame_type_e cur_type;
  logic [WORD_IDX_W-1:0] hdr_words;
  logic last_hdr_word;
  logic [LOAD_HDR_BITS-1:0] hdr_now;
  logic parity_now;
  logic type_known;
  logic is_load;
  logic [HDR_K_W-1:0] k_field;
  logic [HDR_P_W-1:0] p_field;
  logic [HDR_GAP_W-1:0] gap_field;
  logic hdr_good;
  logic has_payload;
  logic small_fits;
  logic [2*SMALL_W-1:0] small_product;
  logic payload_last;

  // Gap
  logic [HDR_GAP_W-1:0] gap_left_nxt, gap_left_r;
  logic gap_active;
  logic gap_status_nxt, gap_status_r;

  // Credits
  logic [ST_LEVEL_W-1:0] st_used_nxt, st_used_r;
  logic [RX_LEVEL_W-1:0] rx_used_nxt, rx_used_r;
  logic tready_nxt, tready_r;
  logic tx_ok_nxt, tx_ok_r;
  logic rx_wait_nxt, rx_wait_r;
  logic open_ahead;
  logic apb_ahead;

  // Pin input register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tp_vld_r  <= 1'b0;
      tp_sof_r  <= 1'b0;
      tp_data_r <= '0;
    end else begin
      tp_vld_r  <= i_tp_vld;
      tp_sof_r  <= i_tp_vld && i_tp_sof;
      tp_data_r <= i_tp_vld ? i_tp_data : '0;
    end
  end

  // Source change
  // The repair controller's request is registered and CTRL.SRC comes from its register, so both
  // are known one cycle ahead for the registered stream ready. A change to the pins waits for the
  // end of a gap, since the pins are never held back by one.
  function automatic source_e requested(logic repair, logic [1:0] src);
    if (repair) begin
      return SRC_REPAIR;
    end else if (src == SRC_REPAIR) begin
      return SRC_PINS;
    end else begin
      return source_e'(src);
    end
  endfunction

  always_comb begin
    req = requested(rep_request_r, i_ctrl_src);
    req_ahead = requested(i_rep_request, i_ctrl_src_nxt);
    switch_now = (req != active_r) && !frame_open_r && !((req == SRC_PINS) && gap_status_r);
    active_nxt = switch_now ? req : active_r;
  end

  // Commit
  // A flush takes nothing from the cycle after its command. A pin word is judged by the flush
  // state of its admission cycle, so the last flushing cycle still takes one.
  assign gap_active = (gap_left_r != '0);
  assign taking = !i_flushing && !i_flush_start;
  assign pin_commit = tp_vld_r && (active_nxt == SRC_PINS) && !i_flushing_nxt;
  assign st_take = i_st_tvalid && tready_r;
  assign tx_take = tx_ok_r && i_tx_vld;
  assign rep_granted = (active_nxt == SRC_REPAIR) && taking && !gap_active;
  assign rep_take = i_rep_word_vld && rep_granted;

  always_comb begin
    commit_vld  = 1'b0;
    commit_sof  = 1'b0;
    commit_data = '0;
    unique case (active_nxt)
      SRC_PINS: begin
        commit_vld  = pin_commit;
        commit_sof  = tp_sof_r;
        commit_data = tp_data_r;
      end
      SRC_STREAM: begin
        commit_vld  = st_take;
        commit_sof  = i_st_tuser;
        commit_data = i_st_tdata;
      end
      SRC_APB: begin
        commit_vld  = tx_take;
        commit_sof  = i_tx_sof;
        commit_data = i_tx_data;
      end
      default: begin
        commit_vld  = rep_take;
        commit_sof  = i_rep_word_sof;
        commit_data = i_rep_word_data;
      end
    endcase
  end

  // Frame decode of the committed word
  always_comb begin
    starting = commit_vld && commit_sof;
    continuing = commit_vld && !commit_sof && frame_open_r;
    stray = commit_vld && !commit_sof && !frame_open_r;
    in_header = starting || (continuing && !in_payload_r);
    in_payload = continuing && in_payload_r;
    word_idx = starting ? '0 : word_idx_r;
    cur_type = starting ? frame_type_e'(commit_data[HDR_TYPE_LSB+:HDR_TYPE_W]) : type_r;
    is_load = (cur_type == FRAME_LOAD);
    hdr_words = is_load ? WORD_IDX_W'(LOAD_HDR_WORDS) : WORD_IDX_W'(HDR_WORDS);
    last_hdr_word = in_header && (word_idx == hdr_words - 1'b1);

    hdr_now = hdr_r;
    for (int word = 0; word < LOAD_HDR_WORDS; word++) begin
      if (word_idx == WORD_IDX_W'(word)) begin
        hdr_now[word*W+:W] = commit_data;
      end
    end
    parity_now = (starting ? 1'b0 : parity_r) ^ (^commit_data);

    k_field = hdr_now[HDR_K_LSB+:HDR_K_W];
    p_field = hdr_now[HDR_P_LSB+:HDR_P_W];
    gap_field = hdr_now[HDR_GAP_LSB+:HDR_GAP_W];
    type_known = (cur_type inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD,
                                   FRAME_CAPTURE, FRAME_RESET});
    hdr_good = !parity_now && type_known && !(is_load && (k_field == '0 || p_field == '0));
    has_payload = (cur_type inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD});

    // K times P of at most W, for the first payload word
    small_fits = (k_field < HDR_K_W'(1 << SMALL_W)) && (p_field < HDR_P_W'(1 << SMALL_W));
    small_product = k_field[SMALL_W-1:0] * p_field[SMALL_W-1:0];

    payload_last = 1'b0;
    if (!is_load) begin
      payload_last = (left_r == LEFT_W'(1));
    end else if (first_payload_r) begin
      payload_last = small_last_r;
    end else begin
      payload_last = (end_bits_r >= END_BITS_W'(product_r));
    end
  end

  // Frame state
  always_comb begin
    frame_open_nxt = frame_open_r;
    in_payload_nxt = in_payload_r;
    word_idx_nxt = word_idx_r;
    type_nxt = type_r;
    hdr_nxt = hdr_r;
    parity_nxt = parity_r;
    left_nxt = left_r;
    first_payload_nxt = first_payload_r;
    small_last_nxt = small_last_r;
    end_bits_nxt = end_bits_r;

    if (i_flush_start) begin
      frame_open_nxt = 1'b0;
      in_payload_nxt = 1'b0;
    end else if (in_header) begin
      type_nxt = cur_type;
      hdr_nxt = hdr_now;
      parity_nxt = parity_now;
      word_idx_nxt = word_idx + 1'b1;
      frame_open_nxt = 1'b1;
      in_payload_nxt = 1'b0;
      if (last_hdr_word) begin
        frame_open_nxt = hdr_good && has_payload;
        in_payload_nxt = hdr_good && has_payload;
        left_nxt = LEFT_W'(PAYLOAD_WORDS);
        first_payload_nxt = 1'b1;
        small_last_nxt = small_fits && (small_product <= (2 * SMALL_W)'(W));
        end_bits_nxt = END_BITS_W'(2 * W);
      end
    end else if (in_payload) begin
      left_nxt = left_r - 1'b1;
      first_payload_nxt = 1'b0;
      if (!first_payload_r) begin
        end_bits_nxt = end_bits_r + END_BITS_W'(W);
      end
      if (payload_last) begin
        frame_open_nxt = 1'b0;
        in_payload_nxt = 1'b0;
      end
    end
  end

  // Gap
  always_comb begin
    gap_left_nxt = gap_active ? gap_left_r - 1'b1 : '0;
    if (last_hdr_word && hdr_good && (cur_type inside {FRAME_CAPTURE, FRAME_RESET})) begin
      gap_left_nxt = gap_field;
    end
    gap_status_nxt = gap_active;
    if (i_flush_start) begin
      gap_left_nxt   = '0;
      gap_status_nxt = 1'b0;
    end
  end

  // Credits, counted as words in flight plus words held by the return
  // A flush drops every word in flight, so the credits fall back to the buffers' own levels.
  always_comb begin
    if (i_flushing || i_flush_start) begin
      st_used_nxt = i_st_level + ST_LEVEL_W'(i_st_push) - ST_LEVEL_W'(i_st_pop);
      rx_used_nxt = i_rx_level + RX_LEVEL_W'(i_rx_push) - RX_LEVEL_W'(i_rx_pop);
    end else begin
      st_used_nxt = st_used_r + ST_LEVEL_W'(st_take) - ST_LEVEL_W'(i_st_pop);
      rx_used_nxt = rx_used_r + RX_LEVEL_W'(tx_take) - RX_LEVEL_W'(i_rx_pop);
    end
  end

  // Ready for the next cycle, from the state that this cycle leaves
  always_comb begin
    open_ahead = frame_open_nxt;
    switch_ahead = (req_ahead != active_nxt) && !open_ahead &&
        !((req_ahead == SRC_PINS) && gap_status_nxt);
    active_ahead = switch_ahead ? req_ahead : active_nxt;
    taking_ahead = !i_flushing_nxt && !i_flush_cmd;
    tready_nxt = (active_ahead == SRC_STREAM) && taking_ahead && (gap_left_nxt == '0) &&
        (32'(st_used_nxt) < STREAM_RET_DEPTH);
    apb_ahead = (active_ahead == SRC_APB) && taking_ahead && (gap_left_nxt == '0);
    tx_ok_nxt = apb_ahead && (32'(rx_used_nxt) < RX_DEPTH);
    rx_wait_nxt = apb_ahead && !tx_ok_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_request_r <= 1'b0;
      active_r <= SRC_PINS;
      frame_open_r <= 1'b0;
      in_payload_r <= 1'b0;
      word_idx_r <= '0;
      type_r <= FRAME_NONE;
      hdr_r <= '0;
      parity_r <= 1'b0;
      left_r <= '0;
      first_payload_r <= 1'b0;
      small_last_r <= 1'b0;
      end_bits_r <= '0;
      product_r <= '0;
      gap_left_r <= '0;
      gap_status_r <= 1'b0;
      st_used_r <= '0;
      rx_used_r <= '0;
      tready_r <= 1'b0;
      tx_ok_r <= 1'b0;
      rx_wait_r <= 1'b0;
      o_ring_vld <= 1'b0;
      o_ring_sof <= 1'b0;
      o_ring_data <= '0;
    end else begin
      rep_request_r <= i_rep_request;
      active_r <= active_nxt;
      frame_open_r <= frame_open_nxt;
      in_payload_r <= in_payload_nxt;
      word_idx_r <= word_idx_nxt;
      type_r <= type_nxt;
      hdr_r <= hdr_nxt;
      parity_r <= parity_nxt;
      left_r <= left_nxt;
      first_payload_r <= first_payload_nxt;
      small_last_r <= small_last_nxt;
      end_bits_r <= end_bits_nxt;
      product_r <= hdr_r[HDR_K_LSB+:HDR_K_W] * hdr_r[HDR_P_LSB+:HDR_P_W];
      gap_left_r <= gap_left_nxt;
      gap_status_r <= gap_status_nxt;
      st_used_r <= st_used_nxt;
      rx_used_r <= rx_used_nxt;
      tready_r <= tready_nxt;
      tx_ok_r <= tx_ok_nxt;
      rx_wait_r <= rx_wait_nxt;
      o_ring_vld <= commit_vld;
      o_ring_sof <= commit_vld && commit_sof;
      o_ring_data <= commit_vld ? commit_data : '0;
    end
  end

  // Outputs
  assign o_st_tready = tready_r;
  assign o_tx_pop = tx_take;
  assign o_rep_granted = rep_granted;

  assign o_route_push = commit_vld;
  assign o_route_src = active_nxt;
  assign o_route_enum_first = starting && (cur_type == FRAME_ENUM);
  assign o_route_enum_count = in_payload && (type_r == FRAME_ENUM) && first_payload_r;
  assign o_route_enum_done = in_payload && (type_r == FRAME_ENUM) && payload_last;

  assign o_active = active_r;
  assign o_repair_owns = (active_nxt == SRC_REPAIR);
  assign o_pending = (req != active_r);
  assign o_frame_open = frame_open_r;
  assign o_gap_running = gap_status_r;
  assign o_rx_held = rx_wait_r && i_tx_vld;

  assign o_gap_err = pin_commit && gap_active;
  assign o_hdr_err = last_hdr_word && !hdr_good;
  assign o_trunc = starting && frame_open_r;
  assign o_framing_err = stray;
  assign o_pin_ignored = tp_vld_r && !pin_commit;

`ifndef SYNTHESIS
  // verilog_format: off
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({pin_commit, st_take, tx_take, rep_take}));

  // The registered readies were predicted for the source that owns this cycle
  a_tready_predicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tready_r |-> active_nxt == SRC_STREAM && taking && !gap_active &&
      32'(st_used_r) < STREAM_RET_DEPTH);

  a_tx_predicted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_ok_r |-> active_nxt == SRC_APB && taking && !gap_active &&
      32'(rx_used_r) < RX_DEPTH);

  a_no_commit_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flushing_nxt |-> !commit_vld);

  a_flush_closes_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_flush_start |=> !frame_open_r && !gap_active && !o_gap_running);

  // The pins never take the ring while a gap runs
  a_no_pin_change_in_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_nxt == SRC_PINS && active_r != SRC_PINS |-> !gap_status_r);

  a_no_internal_commit_in_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gap_active |-> !(st_take || tx_take || rep_take));

  a_tx_pop_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tx_pop |-> i_tx_vld);

  // Words in flight never go negative, and never above the return's depth
  a_stream_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      st_used_r >= i_st_level && 32'(st_used_r) <= STREAM_RET_DEPTH);

  a_rx_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rx_used_r >= i_rx_level && 32'(rx_used_r) <= RX_DEPTH);

  // The source changes only between frames
  a_change_at_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      active_nxt != active_r |-> !frame_open_r);

  a_ring_idle_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_ring_vld |-> !o_ring_sof && o_ring_data == '0);
  // verilog_format: on
`endif

endmodule
