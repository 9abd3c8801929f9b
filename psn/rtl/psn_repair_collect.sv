// Readback collector of the repair controller. It picks the payload of every recirculating LOAD
// out of the returned words, cuts each chain's bit stream into its memories' registers and keeps
// the nonzero ones as records in a staging RAM. The stream starts with the last memory, so a
// chain's records arrive backwards, and the copy into the buffer reads each chain's records in
// reverse. Staging keeps the buffer untouched until the record count is known to fit.
module psn_repair_collect
  import psn_pkg::*;
  import psn_repair_map_pkg::*;
#(
    parameter  int unsigned W         = 16,
    localparam int unsigned REC_IDX_W = $clog2(MAX_RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,

    // Returned words
    input logic         i_ret_vld,
    input logic         i_ret_sof,
    input logic [W-1:0] i_ret_data,

    output logic o_busy,
    output logic o_overflow,

    // Buffer write of the image
    input  logic                     i_write_start,
    output logic                     o_wr_en,
    output logic [BUFFER_ADDR_W-1:0] o_wr_addr,
    output logic [    WORD_BITS-1:0] o_wr_data,
    output logic                     o_write_done,
    output logic [    REC_IDX_W-1:0] o_count,
    output logic [    WORD_BITS-1:0] o_crc
);

  localparam int unsigned QUEUE_BITS = W + MAX_REG_BITS;
  localparam int unsigned FILL_W = $clog2(QUEUE_BITS + 1);
  localparam int unsigned LOAD_HDR_WORDS = LOAD_HDR_BITS / W;
  localparam int unsigned RET_IDX_W = $clog2(LOAD_HDR_WORDS + 1);
  localparam int unsigned STAGE_W = REC_CHAIN_W + REC_MEMORY_W + WORD_BITS;
  localparam int unsigned STAGE_ADDR_W = REC_IDX_W;
  localparam int unsigned KEY_PAD_W = WORD_BITS - REC_CHAIN_W - REC_MEMORY_W;

  typedef enum logic [2:0] {
    COPY_IDLE,
    COPY_MAGIC,
    COPY_COUNT,
    COPY_CHAIN,
    COPY_KEY,
    COPY_VALUE,
    COPY_CRC
  } copy_state_e;

  // Return parser
  logic                                           active_r;
  logic        [    RET_IDX_W-1:0]                ret_idx_r;
  logic                                           ret_recirc_r;
  logic        [  REC_CHAIN_W-1:0]                next_chain_r;
  logic                                           frame_recirc;
  logic                                           payload_word;

  // Unpacker
  logic                                           unpacking_r;
  logic        [  REC_CHAIN_W-1:0]                chain_r;
  logic        [ REC_MEMORY_W-1:0]                memory_r;
  logic        [   QUEUE_BITS-1:0]                queue_r;
  logic        [       FILL_W-1:0]                fill_r;
  logic        [    MAP_LEN_W-1:0]                pop_len;
  logic                                           pop;
  logic        [    WORD_BITS-1:0]                pop_reversed;
  logic        [    WORD_BITS-1:0]                pop_value;

  // Staging
  logic        [    REC_IDX_W-1:0]                stage_count_r;
  logic        [   MAX_CHAINS-1:0][REC_IDX_W-1:0] stage_end_r;
  logic                                           overflow_r;
  logic                                           stage_wr;
  logic                                           stage_rd;
  logic        [ STAGE_ADDR_W-1:0]                stage_rd_addr;
  logic        [      STAGE_W-1:0]                stage_rd_data;
  logic        [      STAGE_W-1:0]                stage_unused_b;

  // Copy
  copy_state_e                                    copy_state_r;
  copy_state_e                                    copy_state_nxt;
  logic        [  REC_CHAIN_W-1:0]                copy_chain_r;
  logic        [    REC_IDX_W-1:0]                copy_start_r;
  logic        [    REC_IDX_W-1:0]                copy_ptr_r;
  logic        [    WORD_BITS-1:0]                copy_value_r;
  logic        [BUFFER_ADDR_W-1:0]                copy_addr_r;
  logic        [    WORD_BITS-1:0]                crc_r;
  logic        [    WORD_BITS-1:0]                crc_nxt;
  logic                                           last_chain;
  logic        [    REC_IDX_W-1:0]                chain_end;

  // Return parser
  assign frame_recirc = (i_ret_data[HDR_TYPE_LSB+:HDR_TYPE_W] == FRAME_LOAD) &&
      i_ret_data[HDR_RECIRC_BIT];
  assign payload_word = active_r && i_ret_vld && !i_ret_sof && ret_recirc_r &&
      (32'(ret_idx_r) >= LOAD_HDR_WORDS);

  // Unpacker: one memory a cycle once its register is whole, held while a word comes in
  assign pop_len = MAP_REG_BITS[chain_r][memory_r];
  assign pop = unpacking_r && !payload_word && (fill_r >= FILL_W'(pop_len));
  assign pop_reversed = {<<{queue_r[WORD_BITS-1:0]}};
  assign pop_value = pop_reversed >> (WORD_BITS - 32'(pop_len));
  assign stage_wr = pop && (pop_value != '0) && (32'(stage_count_r) < MAX_RECORDS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      ret_idx_r <= '0;
      ret_recirc_r <= 1'b0;
      next_chain_r <= '0;
      unpacking_r <= 1'b0;
      chain_r <= '0;
      memory_r <= '0;
      queue_r <= '0;
      fill_r <= '0;
      stage_count_r <= '0;
      stage_end_r <= '0;
      overflow_r <= 1'b0;
    end else if (i_start) begin
      active_r <= 1'b1;
      ret_idx_r <= '0;
      ret_recirc_r <= 1'b0;
      next_chain_r <= '0;
      unpacking_r <= 1'b0;
      queue_r <= '0;
      fill_r <= '0;
      stage_count_r <= '0;
      stage_end_r <= '0;
      overflow_r <= 1'b0;
    end else begin
      if (o_write_done) begin
        active_r <= 1'b0;
      end

      // Frame position
      if (active_r && i_ret_vld) begin
        if (i_ret_sof) begin
          ret_idx_r <= RET_IDX_W'(1);
          ret_recirc_r <= frame_recirc;
        end else if (32'(ret_idx_r) < LOAD_HDR_WORDS) begin
          ret_idx_r <= ret_idx_r + 1'b1;
        end
      end

      // A recirculating LOAD starts the next chain
      if (active_r && i_ret_vld && i_ret_sof && frame_recirc) begin
        unpacking_r <= 1'b1;
        chain_r <= next_chain_r;
        memory_r <= REC_MEMORY_W'(MAP_MEMORIES[next_chain_r] - 1'b1);
        next_chain_r <= next_chain_r + 1'b1;
        queue_r <= '0;
        fill_r <= '0;
      end else if (payload_word) begin
        queue_r <= queue_r | (QUEUE_BITS'(i_ret_data) << fill_r);
        fill_r  <= fill_r + FILL_W'(W);
      end else if (pop) begin
        queue_r  <= queue_r >> pop_len;
        fill_r   <= fill_r - FILL_W'(pop_len);
        memory_r <= memory_r - 1'b1;
        if (memory_r == '0) begin
          unpacking_r <= 1'b0;
          stage_end_r[chain_r] <= stage_count_r + REC_IDX_W'(stage_wr);
        end
      end

      // Records
      if (stage_wr) begin
        stage_count_r <= stage_count_r + 1'b1;
      end
      if (pop && (pop_value != '0) && !stage_wr) begin
        overflow_r <= 1'b1;
      end
    end
  end

  pl_lbist_ram #(
      .WIDTH (STAGE_W),
      .DEPTH (MAX_RECORDS),
      .ADDR_W(STAGE_ADDR_W)
  ) u_stage (
      .i_clk      (i_clk),
      .i_wr_en    (stage_wr),
      .i_wr_addr  (stage_count_r),
      .i_wr_data  ({chain_r, memory_r, pop_value}),
      .i_rd_en_a  (stage_rd),
      .i_rd_addr_a(stage_rd_addr),
      .o_rd_data_a(stage_rd_data),
      .i_rd_en_b  (1'b0),
      .i_rd_addr_b('0),
      .o_rd_data_b(stage_unused_b)
  );

  // Copy: magic, count, each chain's records in reverse staging order, CRC
  assign last_chain = (32'(copy_chain_r) == MAP_CHAINS - 1);
  assign chain_end  = stage_end_r[copy_chain_r];

  always_comb begin
    copy_state_nxt = copy_state_r;
    stage_rd = 1'b0;
    stage_rd_addr = '0;
    o_wr_en = 1'b0;
    o_wr_data = '0;
    unique case (copy_state_r)
      COPY_IDLE: begin
        if (i_write_start) begin
          copy_state_nxt = COPY_MAGIC;
        end
      end
      COPY_MAGIC: begin
        o_wr_en = 1'b1;
        o_wr_data = IMAGE_MAGIC;
        copy_state_nxt = COPY_COUNT;
      end
      COPY_COUNT: begin
        o_wr_en = 1'b1;
        o_wr_data = WORD_BITS'(stage_count_r);
        copy_state_nxt = COPY_CHAIN;
      end
      COPY_CHAIN: begin
        if (chain_end != copy_start_r) begin
          stage_rd = 1'b1;
          stage_rd_addr = chain_end - 1'b1;
          copy_state_nxt = COPY_KEY;
        end else if (last_chain) begin
          copy_state_nxt = COPY_CRC;
        end
      end
      COPY_KEY: begin
        o_wr_en = 1'b1;
        o_wr_data = {
          KEY_PAD_W'(0),
          stage_rd_data[WORD_BITS+:REC_MEMORY_W],
          stage_rd_data[STAGE_W-1-:REC_CHAIN_W]
        };
        copy_state_nxt = COPY_VALUE;
      end
      COPY_VALUE: begin
        o_wr_en   = 1'b1;
        o_wr_data = copy_value_r;
        if (copy_ptr_r != copy_start_r) begin
          stage_rd = 1'b1;
          stage_rd_addr = copy_ptr_r - 1'b1;
          copy_state_nxt = COPY_KEY;
        end else if (last_chain) begin
          copy_state_nxt = COPY_CRC;
        end else begin
          copy_state_nxt = COPY_CHAIN;
        end
      end
      COPY_CRC: begin
        o_wr_en = 1'b1;
        o_wr_data = ~crc_r;
        copy_state_nxt = COPY_IDLE;
      end
      default: copy_state_nxt = COPY_IDLE;
    endcase
  end

  psn_repair_crc u_crc (
      .i_crc (crc_r),
      .i_word(o_wr_data),
      .o_crc (crc_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copy_state_r <= COPY_IDLE;
      copy_chain_r <= '0;
      copy_start_r <= '0;
      copy_ptr_r <= '0;
      copy_value_r <= '0;
      copy_addr_r <= '0;
      crc_r <= '1;
      o_count <= '0;
      o_crc <= '0;
    end else begin
      copy_state_r <= copy_state_nxt;
      if (copy_state_r == COPY_IDLE) begin
        copy_chain_r <= '0;
        copy_start_r <= '0;
        copy_addr_r <= '0;
        crc_r <= '1;
      end else if (o_wr_en) begin
        copy_addr_r <= copy_addr_r + 1'b1;
        crc_r <= crc_nxt;
      end

      if (stage_rd) begin
        copy_ptr_r <= stage_rd_addr;
      end
      if (copy_state_r == COPY_KEY) begin
        copy_value_r <= stage_rd_data[WORD_BITS-1:0];
      end

      // Next chain starts where this one ended
      if ((copy_state_r == COPY_CHAIN && chain_end == copy_start_r && !last_chain) ||
          (copy_state_r == COPY_VALUE && copy_ptr_r == copy_start_r && !last_chain)) begin
        copy_chain_r <= copy_chain_r + 1'b1;
        copy_start_r <= chain_end;
      end

      if (copy_state_r == COPY_CRC) begin
        o_count <= stage_count_r;
        o_crc   <= ~crc_r;
      end
    end
  end

  assign o_wr_addr = copy_addr_r;
  assign o_write_done = (copy_state_r == COPY_CRC);
  assign o_busy = unpacking_r;
  assign o_overflow = overflow_r;

  // The staging RAM's second read port is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_port_b;
  assign unused_port_b = ^stage_unused_b;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // verilog_format: off

  a_no_word_while_busy_queue_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      payload_word && unpacking_r |-> 32'(fill_r) + W <= QUEUE_BITS);

  a_copy_only_without_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_write_start |-> !overflow_r && !unpacking_r && copy_state_r == COPY_IDLE);

  a_image_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_en |-> 32'(copy_addr_r) < BUFFER_WORDS);

  // verilog_format: on
`endif

endmodule
