// Node frame engine. It follows every frame on the bus from its header, checks the parity, knows
// where each frame ends and flags a sof that cuts one. It answers ENUM, WRITE and READ and the ID
// and ADDR registers itself, and for LOAD payload words it gives each word's packet index, bit
// position and bit count one word ahead, so that the node's slice logic works from registers.
module psn_frame_engine
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter logic [7:0] NODE_TYPE = NODE_TYPE_SCAN,
    parameter logic [7:0] ID_CHANNELS = 8'd0,
    localparam int unsigned PKT_W = HDR_K_W,
    localparam int unsigned POS_W = HDR_P_W,
    localparam int unsigned PAY_BITS_W = $clog2(W + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bus
    input  logic         i_bus_vld,
    input  logic         i_bus_sof,
    input  logic [W-1:0] i_bus_data,
    output logic         o_bus_vld,
    output logic         o_bus_sof,
    output logic [W-1:0] o_bus_data,

    // Frame starts and header decode, in the cycle of the word on the input
    output logic                        o_sof,
    output logic                        o_trunc,
    output logic                        o_hdr_vld,
    output logic                        o_hdr_err,
    output frame_type_e                 o_hdr_type,
    output logic                        o_hdr_mine,
    output logic                        o_hdr_bcast,
    output logic        [HDR_GAP_W-1:0] o_hdr_gap,
    output logic                        o_hdr_first,
    output logic                        o_hdr_last,
    output logic                        o_hdr_update,
    output logic                        o_hdr_recirc,
    output logic        [    PKT_W-1:0] o_hdr_k,
    output logic        [    POS_W-1:0] o_hdr_p,

    // LOAD payload words
    output logic                  o_pay_vld,
    output logic                  o_pay_first,
    output logic                  o_pay_last,
    output logic [PAY_BITS_W-1:0] o_pay_bits,
    output logic [     PKT_W-1:0] o_pay_pkt,
    output logic [     POS_W-1:0] o_pay_pos,
    output logic                  o_ahead_vld,
    output logic [     PKT_W-1:0] o_ahead_pkt,
    output logic [     POS_W-1:0] o_ahead_pos,
    input  logic [         W-1:0] i_ins_mask,
    input  logic [         W-1:0] i_ins_data,

    // Node registers
    output logic                 o_wr_en,
    output logic [REG_IDX_W-1:0] o_wr_idx,
    output logic [WORD_BITS-1:0] o_wr_data,
    output logic [REG_IDX_W-1:0] o_rd_idx,
    input  logic [WORD_BITS-1:0] i_rd_data,
    output logic [   ADDR_W-1:0] o_addr,
    output logic                 o_addr_vld
);

  localparam int unsigned HDR_WORDS = LOAD_HDR_BITS / W;
  localparam int unsigned HDR_IDX_W = $clog2(HDR_WORDS);
  localparam logic [HDR_IDX_W-1:0] LAST_HDR_WORD = HDR_IDX_W'(HDR_BITS / W - 1);
  localparam logic [HDR_IDX_W-1:0] LAST_LOAD_HDR_WORD = HDR_IDX_W'(HDR_WORDS - 1);
  localparam int unsigned LEFT_W = HDR_K_W + HDR_P_W;
  localparam logic [LEFT_W-1:0] WORD_LEFT = LEFT_W'(W);
  localparam logic [LEFT_W-1:0] SHORT_PAYLOAD_LEFT = LEFT_W'(WORD_BITS);
  localparam logic [POS_W:0] STEP = (POS_W + 1)'(W);
  localparam logic [WORD_BITS-1:0] ID_VALUE = {NODE_ID_MAGIC, ID_CHANNELS, NODE_TYPE};

  // Packet position of the word after a word at pos, for P of at least W
  function automatic logic [POS_W+PKT_W-1:0] step_position(
      input logic [POS_W-1:0] pos, input logic [PKT_W-1:0] pkt, input logic [POS_W-1:0] p);
    logic [POS_W:0] sum;
    sum = {1'b0, pos} + STEP;
    if (sum >= {1'b0, p}) return {POS_W'(sum - {1'b0, p}), pkt + PKT_W'(1)};
    else return {sum[POS_W-1:0], pkt};
  endfunction

  // Frame state
  logic                            in_hdr_r;
  logic                            in_pay_r;
  logic        [    HDR_IDX_W-1:0] hdr_idx_r;
  logic        [LOAD_HDR_BITS-1:0] hdr_r;
  logic                            parity_r;
  frame_type_e                     type_r;
  logic                            mine_r;
  logic                            bcast_r;
  logic        [    REG_IDX_W-1:0] reg_idx_r;
  logic        [       LEFT_W-1:0] left_r;
  logic                            pay_first_r;

  // LOAD word positions
  logic        [        POS_W-1:0] p_r;
  logic        [        POS_W-1:0] pos_r;
  logic        [        PKT_W-1:0] pkt_r;
  logic        [        POS_W-1:0] pos_after_r;
  logic        [        PKT_W-1:0] pkt_after_r;

  // Address and register words
  logic        [       ADDR_W-1:0] addr_r;
  logic                            addr_vld_r;
  logic        [    WORD_BITS-1:0] rd_value;
  logic        [            W-1:0] rd_word;
  logic        [            W-1:0] rd_high_r;

  // Bus output
  logic                            out_vld_r;
  logic                            out_sof_r;
  logic        [            W-1:0] out_data_r;
  logic        [            W-1:0] data_nxt;
  logic        [            W-1:0] changed_mask;

  // Header word decode
  logic                            sof_word;
  logic                            hdr_word;
  logic        [    HDR_IDX_W-1:0] hdr_idx;
  logic        [LOAD_HDR_BITS-1:0] hdr_view;
  frame_type_e                     hdr_type;
  logic                            hdr_is_load;
  logic                            hdr_done;
  logic                            parity_in;
  logic                            parity_ok;
  logic                            type_known;
  logic                            sizes_ok;
  logic                            hdr_good;
  logic                            has_payload;
  logic        [       ADDR_W-1:0] hdr_addr;
  logic        [        PKT_W-1:0] hdr_k;
  logic        [        POS_W-1:0] hdr_p;
  logic        [       LEFT_W-1:0] load_bits;
  logic        [  POS_W+PKT_W-1:0] first_after;

  // Payload word decode
  logic                            pay_word;
  logic                            pay_last;
  logic                            enum_word;
  logic        [ ENUM_COUNT_W-1:0] enum_count;
  logic                            enum_takes;
  logic        [ ENUM_COUNT_W-1:0] enum_next;
  logic                            read_word;
  logic        [  POS_W+PKT_W-1:0] next_after;

  // Header words
  assign sof_word = i_bus_vld && i_bus_sof;
  assign hdr_word = sof_word || (i_bus_vld && in_hdr_r);
  assign hdr_idx  = i_bus_sof ? '0 : hdr_idx_r;

  always_comb begin
    hdr_view = hdr_r;
    for (int unsigned j = 0; j < HDR_WORDS; j++) begin
      if (hdr_idx == HDR_IDX_W'(j)) hdr_view[j*W+:W] = i_bus_data;
    end
  end

  assign hdr_type = frame_type_e'(hdr_view[HDR_TYPE_LSB+:HDR_TYPE_W]);
  assign hdr_is_load = hdr_type == FRAME_LOAD;
  assign hdr_done = hdr_word && hdr_idx == (hdr_is_load ? LAST_LOAD_HDR_WORD : LAST_HDR_WORD);
  assign hdr_addr = hdr_view[HDR_ADDR_LSB+:HDR_ADDR_W];
  assign hdr_k = hdr_view[HDR_K_LSB+:HDR_K_W];
  assign hdr_p = hdr_view[HDR_P_LSB+:HDR_P_W];

  // Header checks
  assign parity_in = i_bus_sof ? 1'b0 : parity_r;
  assign parity_ok = !(parity_in ^ (^i_bus_data));

  always_comb begin
    unique case (hdr_type)
      FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD, FRAME_CAPTURE, FRAME_RESET:
      type_known = 1'b1;
      default: type_known = 1'b0;
    endcase
  end

  assign sizes_ok = !hdr_is_load || (hdr_k != '0 && hdr_p != '0);
  assign hdr_good = parity_ok && type_known && sizes_ok;
  assign has_payload = hdr_type inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD};

  // The one multiplier of the engine. At W = 32 the P field comes from the bus in the header's
  // last cycle, so this is the deepest input path of the node.
  assign load_bits = LEFT_W'(hdr_k) * LEFT_W'(hdr_p);
  assign first_after = step_position('0, '0, hdr_p);

  // Payload words
  assign pay_word = i_bus_vld && !i_bus_sof && in_pay_r;
  assign pay_last = left_r <= WORD_LEFT;
  assign next_after = step_position(pos_after_r, pkt_after_r, p_r);

  // Enumeration
  assign enum_word = pay_word && pay_first_r && type_r == FRAME_ENUM;
  assign enum_count = i_bus_data[ENUM_COUNT_W-1:0];
  assign enum_takes = enum_count <= ENUM_LAST_ADDR;
  assign enum_next = enum_takes ? enum_count + ENUM_COUNT_W'(1) : ENUM_OVERFLOW;

  // Read answer, taken in the first slot cycle
  always_comb begin
    unique case (reg_idx_r)
      NREG_ID: rd_value = ID_VALUE;
      NREG_ADDR: begin
        rd_value = '0;
        rd_value[ADDR_W-1:0] = addr_r;
        rd_value[ADDR_VALID_BIT] = addr_vld_r;
      end
      default: rd_value = i_rd_data;
    endcase
  end

  assign read_word = pay_word && type_r == FRAME_READ && mine_r && !bcast_r;
  assign rd_word   = pay_first_r ? rd_value[W-1:0] : rd_high_r;

  // Frame tracking
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_hdr_r <= 1'b0;
      in_pay_r <= 1'b0;
      hdr_idx_r <= '0;
      parity_r <= 1'b0;
      type_r <= FRAME_NONE;
      mine_r <= 1'b0;
      bcast_r <= 1'b0;
      reg_idx_r <= '0;
      pay_first_r <= 1'b0;
    end else begin
      if (hdr_word) begin
        in_hdr_r  <= !hdr_done;
        in_pay_r  <= hdr_done && hdr_good && has_payload;
        hdr_idx_r <= hdr_idx + HDR_IDX_W'(1);
        parity_r  <= parity_in ^ (^i_bus_data);
      end else if (pay_word && pay_last) begin
        in_pay_r <= 1'b0;
      end

      if (hdr_done) begin
        type_r <= hdr_type;
        mine_r <= hdr_addr == ADDR_BROADCAST || (addr_vld_r && hdr_addr == addr_r);
        bcast_r <= hdr_addr == ADDR_BROADCAST;
        reg_idx_r <= hdr_view[HDR_REG_LSB+:HDR_REG_W];
        pay_first_r <= 1'b1;
      end else if (pay_word) begin
        pay_first_r <= 1'b0;
      end
    end
  end

  // Header and payload data
  always_ff @(posedge i_clk) begin
    if (hdr_word) hdr_r[hdr_idx*W+:W] <= i_bus_data;

    if (hdr_done) begin
      left_r <= hdr_is_load ? load_bits : SHORT_PAYLOAD_LEFT;
      p_r <= hdr_p;
      pos_r <= '0;
      pkt_r <= '0;
      {pos_after_r, pkt_after_r} <= first_after;
    end else if (pay_word) begin
      left_r <= left_r - WORD_LEFT;
      pos_r <= pos_after_r;
      pkt_r <= pkt_after_r;
      {pos_after_r, pkt_after_r} <= next_after;
    end
  end

  // Address and register words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      addr_r <= '0;
      addr_vld_r <= 1'b0;
    end else if (enum_word) begin
      addr_r <= enum_takes ? enum_count : '0;
      addr_vld_r <= enum_takes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pay_word && pay_first_r) rd_high_r <= W'(rd_value >> (WORD_BITS - W));
  end

  // Write data, in halves at W = 16
  if (W == WORD_BITS) begin : g_write_word
    assign o_wr_data = i_bus_data;
  end else begin : g_write_halves
    logic [W-1:0] wr_low_r;

    always_ff @(posedge i_clk) begin
      if (pay_word && pay_first_r) wr_low_r <= i_bus_data;
    end

    assign o_wr_data = {i_bus_data, wr_low_r};
  end

  assign o_wr_en = pay_word && pay_last && type_r == FRAME_WRITE && mine_r;
  assign o_wr_idx = reg_idx_r;
  assign o_rd_idx = reg_idx_r;
  assign o_addr = addr_r;
  assign o_addr_vld = addr_vld_r;

  // Bus output
  always_comb begin
    data_nxt = i_bus_data;
    changed_mask = '0;
    if (o_pay_vld) begin
      data_nxt = (i_bus_data & ~i_ins_mask) | (i_ins_data & i_ins_mask);
      changed_mask = i_ins_mask;
    end
    if (enum_word) begin
      data_nxt[ENUM_COUNT_W-1:0] = enum_next;
      changed_mask[ENUM_COUNT_W-1:0] = '1;
    end
    if (read_word) begin
      data_nxt = rd_word;
      changed_mask = '1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_vld_r  <= 1'b0;
      out_sof_r  <= 1'b0;
      out_data_r <= '0;
    end else begin
      out_vld_r  <= i_bus_vld;
      out_sof_r  <= sof_word;
      out_data_r <= i_bus_vld ? data_nxt : '0;
    end
  end

  assign o_bus_vld = out_vld_r;
  assign o_bus_sof = out_sof_r;
  assign o_bus_data = out_data_r;

  // Header outputs
  assign o_sof = sof_word;
  assign o_trunc = sof_word && (in_hdr_r || in_pay_r);
  assign o_hdr_vld = hdr_done && hdr_good;
  assign o_hdr_err = hdr_done && !hdr_good;
  assign o_hdr_type = hdr_type;
  assign o_hdr_mine = hdr_addr == ADDR_BROADCAST || (addr_vld_r && hdr_addr == addr_r);
  assign o_hdr_bcast = hdr_addr == ADDR_BROADCAST;
  assign o_hdr_gap = hdr_view[HDR_GAP_LSB+:HDR_GAP_W];
  assign o_hdr_first = hdr_view[HDR_FIRST_BIT];
  assign o_hdr_last = hdr_view[HDR_LAST_BIT];
  assign o_hdr_update = hdr_view[HDR_UPDATE_BIT];
  assign o_hdr_recirc = hdr_view[HDR_RECIRC_BIT];
  assign o_hdr_k = hdr_k;
  assign o_hdr_p = hdr_p;

  // Payload outputs
  assign o_pay_vld = pay_word && type_r == FRAME_LOAD;
  assign o_pay_first = pay_first_r;
  assign o_pay_last = pay_last;
  assign o_pay_bits = pay_last ? PAY_BITS_W'(left_r) : PAY_BITS_W'(W);
  assign o_pay_pkt = pkt_r;
  assign o_pay_pos = pos_r;
  assign o_ahead_vld = o_pay_vld || (o_hdr_vld && hdr_is_load);
  assign o_ahead_pkt = hdr_done ? '0 : pkt_after_r;
  assign o_ahead_pos = hdr_done ? '0 : pos_after_r;

  // Assertions
`ifndef SYNTHESIS
  logic [W-1:0] changed_mask_r;
  logic [W-1:0] in_data_r;
  logic         checks_on_r;

  always_ff @(posedge i_clk) begin
    changed_mask_r <= changed_mask;
    in_data_r <= i_bus_data;
    checks_on_r <= i_rst_n;
  end

  // Only the slice, the ENUM count and the READ slot change
  a_bits_outside_unchanged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      checks_on_r && out_vld_r |-> ((out_data_r ^ in_data_r) & ~changed_mask_r) == '0);

  a_vld_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) checks_on_r |-> out_vld_r == $past(
      i_bus_vld
  ) && out_sof_r == $past(
      sof_word
  ));

  a_idle_is_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !out_vld_r |-> !out_sof_r && out_data_r == '0);

  a_mask_only_in_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_pay_vld |-> i_ins_mask == '0);

  a_one_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(in_hdr_r && in_pay_r));

  a_header_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) in_hdr_r |-> hdr_idx_r != '0);

  a_payload_bits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pay_vld |-> o_pay_bits != '0 && o_pay_bits <= PAY_BITS_W'(W));

  a_short_payload_whole_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pay_word && type_r != FRAME_LOAD |-> o_pay_bits == PAY_BITS_W'(W));

  a_position_in_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_pay_vld && p_r >= POS_W'(W) |-> pos_r < p_r);

  a_write_one_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_en |=> !o_wr_en);

  a_enum_address_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) addr_vld_r |-> addr_r <= ENUM_LAST_ADDR);
`endif

endmodule
