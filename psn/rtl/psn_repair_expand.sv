// Record expander of the repair controller. It turns the records of one chain into the chain's
// LOAD payload, W bits a word. The payload starts with the last bit of the last memory, so we walk
// the memories from the last one down and read the chain's records from the buffer backwards, two
// words each, into a short queue. Every memory gives its register, or zeros without a record,
// bit-reversed into a bit queue, and the sequencer takes a word from it whenever one is whole.
module psn_repair_expand
  import psn_pkg::*;
  import psn_repair_map_pkg::*;
#(
    parameter  int unsigned W         = 16,
    localparam int unsigned REC_IDX_W = $clog2(MAX_RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Chain to expand, with where its records end in the image and how many there are
    input logic                   i_start,
    input logic [REC_CHAIN_W-1:0] i_chain,
    input logic [  REC_IDX_W-1:0] i_rec_end,
    input logic [  REC_IDX_W-1:0] i_rec_count,

    // Buffer read port, data in the next cycle
    output logic                     o_rd_en,
    output logic [BUFFER_ADDR_W-1:0] o_rd_addr,
    input  logic [    WORD_BITS-1:0] i_rd_data,

    // Payload words
    output logic         o_word_vld,
    output logic [W-1:0] o_word,
    input  logic         i_word_take
);

  localparam int unsigned QUEUE_BITS = W + MAX_REG_BITS;
  localparam int unsigned FILL_W = $clog2(QUEUE_BITS + 1);
  localparam int unsigned REC_SLOTS = 2;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_VALUE,
    READ_PUSH
  } read_state_e;

  // Record reader
  read_state_e                                      read_state_r;
  read_state_e                                      read_state_nxt;
  logic        [   REC_IDX_W-1:0]                   read_rec_r;
  logic        [   REC_IDX_W-1:0]                   read_left_r;
  logic        [REC_MEMORY_W-1:0]                   read_memory_r;
  logic                                             read_issue;
  logic                                             read_push;

  // Record queue, entry 0 is the head
  logic        [   REC_SLOTS-1:0][REC_MEMORY_W-1:0] slot_memory_r;
  logic        [   REC_SLOTS-1:0][   WORD_BITS-1:0] slot_value_r;
  logic        [             1:0]                   slot_count_r;
  logic                                             slot_pop;

  // Memory walk
  logic        [ REC_CHAIN_W-1:0]                   chain_r;
  logic        [REC_MEMORY_W-1:0]                   memory_r;
  logic                                             walking_r;
  logic                                             records_done;
  logic                                             head_match;
  logic                                             walk_step;
  logic        [   MAP_LEN_W-1:0]                   walk_len;
  logic        [   WORD_BITS-1:0]                   walk_value;
  logic        [   WORD_BITS-1:0]                   walk_reversed;

  // Segment, the register of one memory bit-reversed, first payload bit in bit 0
  logic                                             seg_vld_r;
  logic        [   WORD_BITS-1:0]                   seg_r;
  logic        [   MAP_LEN_W-1:0]                   seg_len_r;
  logic                                             seg_push;

  // Bit queue
  logic        [  QUEUE_BITS-1:0]                   queue_r;
  logic        [      FILL_W-1:0]                   fill_r;

  // Reader: key word, then value word, then the record enters the queue
  assign read_push = (read_state_r == READ_PUSH);
  assign read_issue = (read_left_r != '0) && (read_state_r != READ_VALUE) &&
      (32'(slot_count_r) + (read_push ? 1 : 0) < REC_SLOTS) &&
      !(read_push && read_left_r == REC_IDX_W'(1));

  always_comb begin
    read_state_nxt = read_state_r;
    o_rd_en = 1'b0;
    o_rd_addr = '0;
    if (read_state_r == READ_VALUE) begin
      o_rd_en = 1'b1;
      o_rd_addr = {read_rec_r, 1'b1} + 8'd2;
      read_state_nxt = READ_PUSH;
    end else if (read_issue) begin
      o_rd_en = 1'b1;
      o_rd_addr = {read_rec_r - REC_IDX_W'(read_push), 1'b0} + 8'd2;
      read_state_nxt = READ_VALUE;
    end else begin
      read_state_nxt = READ_IDLE;
    end
  end

  // Walk the memories from the last one down
  assign records_done = (read_left_r == '0) && (read_state_r == READ_IDLE) && (slot_count_r == '0);
  assign head_match = (slot_count_r != '0) && (slot_memory_r[0] == memory_r);
  assign walk_step = walking_r && (!seg_vld_r || seg_push) &&
      ((slot_count_r != '0) || records_done);
  assign slot_pop = walk_step && head_match;
  assign walk_len = MAP_REG_BITS[chain_r][memory_r];
  assign walk_value = head_match ? slot_value_r[0] : '0;
  assign walk_reversed = {<<{walk_value}};

  // Packing, one memory at a time while less than a word waits
  assign seg_push = seg_vld_r && (fill_r < FILL_W'(W)) && !i_word_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= READ_IDLE;
      read_rec_r <= '0;
      read_left_r <= '0;
      read_memory_r <= '0;
      slot_memory_r <= '0;
      slot_value_r <= '0;
      slot_count_r <= '0;
      chain_r <= '0;
      memory_r <= '0;
      walking_r <= 1'b0;
      seg_vld_r <= 1'b0;
      seg_r <= '0;
      seg_len_r <= '0;
      queue_r <= '0;
      fill_r <= '0;
    end else if (i_start) begin
      read_state_r <= READ_IDLE;
      read_rec_r <= i_rec_end - 1'b1;
      read_left_r <= i_rec_count;
      slot_count_r <= '0;
      chain_r <= i_chain;
      memory_r <= REC_MEMORY_W'(MAP_MEMORIES[i_chain] - 1'b1);
      walking_r <= 1'b1;
      seg_vld_r <= 1'b0;
      queue_r <= '0;
      fill_r <= '0;
    end else begin
      read_state_r <= read_state_nxt;

      // Record reader
      if (read_state_r == READ_VALUE) begin
        read_memory_r <= i_rd_data[REC_MEMORY_LSB+:REC_MEMORY_W];
      end
      if (read_push) begin
        read_left_r <= read_left_r - 1'b1;
        read_rec_r  <= read_rec_r - 1'b1;
      end

      // Record queue
      unique case ({
        read_push, slot_pop
      })
        2'b10: begin
          slot_memory_r[slot_count_r[0]] <= read_memory_r;
          slot_value_r[slot_count_r[0]] <= i_rd_data;
          slot_count_r <= slot_count_r + 1'b1;
        end
        2'b01: begin
          slot_memory_r[0] <= slot_memory_r[1];
          slot_value_r[0] <= slot_value_r[1];
          slot_count_r <= slot_count_r - 1'b1;
        end
        2'b11: begin
          if (slot_count_r == 2'd1) begin
            slot_memory_r[0] <= read_memory_r;
            slot_value_r[0]  <= i_rd_data;
          end else begin
            slot_memory_r[0] <= slot_memory_r[1];
            slot_value_r[0]  <= slot_value_r[1];
            slot_memory_r[1] <= read_memory_r;
            slot_value_r[1]  <= i_rd_data;
          end
        end
        default: ;
      endcase

      // Memory walk
      if (walk_step) begin
        seg_vld_r <= 1'b1;
        seg_r <= walk_reversed >> (WORD_BITS - 32'(walk_len));
        seg_len_r <= walk_len;
        memory_r <= memory_r - 1'b1;
        if (memory_r == '0) begin
          walking_r <= 1'b0;
        end
      end else if (seg_push) begin
        seg_vld_r <= 1'b0;
      end

      // Bit queue
      if (i_word_take) begin
        queue_r <= queue_r >> W;
        fill_r  <= (fill_r > FILL_W'(W)) ? fill_r - FILL_W'(W) : '0;
      end else if (seg_push) begin
        queue_r <= queue_r | (QUEUE_BITS'(seg_r) << fill_r);
        fill_r  <= fill_r + FILL_W'(seg_len_r);
      end
    end
  end

  // A whole word, or the padded rest of the chain
  assign o_word_vld = (fill_r >= FILL_W'(W)) || ((fill_r != '0) && !walking_r && !seg_vld_r);
  assign o_word = queue_r[W-1:0];

`ifndef SYNTHESIS
  // verilog_format: off

  a_take_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_take |-> o_word_vld);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_push |-> 32'(fill_r) + 32'(seg_len_r) <= QUEUE_BITS);

  a_record_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      walking_r && slot_count_r != '0 |-> slot_memory_r[0] <= memory_r);

  a_slots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(slot_count_r) <= REC_SLOTS);

  // verilog_format: on
`endif

endmodule
