// Ring sequencer of the repair controller. It owns the ring for one run: ENUM, the identity READ
// of every mapped node with the node checks, then per chain the configuration WRITEs around one
// addressed LOAD, paced one payload word every W cycles, and a READ of the node's CTRL that shows
// whether the node kept its test mode through the load. The offered word is a register that moves
// on whenever the host takes it, and we count every word in flight, so the frame we wait for is
// the one whose last word brings that count to zero.
module psn_repair_seq
  import psn_pkg::*;
  import psn_repair_map_pkg::*;
#(
    parameter int unsigned W                = 16,
    parameter int unsigned MAX_RING_LATENCY = 96
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_start,
    input logic i_readback,

    // Ring
    output logic         o_ring_request,
    input  logic         i_ring_granted,
    output logic         o_word_vld,
    output logic         o_word_sof,
    output logic [W-1:0] o_word_data,
    input  logic         i_ret_vld,
    input  logic         i_ret_sof,
    input  logic [W-1:0] i_ret_data,

    // Expander
    output logic                   o_expand_start,
    output logic [REC_CHAIN_W-1:0] o_expand_chain,
    input  logic                   i_expand_vld,
    input  logic [          W-1:0] i_expand_word,
    output logic                   o_expand_take,

    // End of the run's ring part: every word admitted, or a node check failed
    output logic          o_done,
    output repair_error_e o_error,
    output logic          o_last_return,
    output logic          o_lost
);

  localparam int unsigned FRAME_BITS = LOAD_HDR_BITS;
  localparam int unsigned FRAME_WORDS = FRAME_BITS / W;
  localparam int unsigned WORD_IDX_W = $clog2(FRAME_WORDS);
  localparam int unsigned PACE_W = $clog2(W + 1);
  localparam int unsigned PAYLOAD_W = MAP_CELL_W;
  localparam int unsigned FLIGHT_W = $clog2(ROUTE_DEPTH + 1);
  localparam int unsigned W_SHIFT = $clog2(W);
  localparam int unsigned LOST_AFTER = 2 * MAX_RING_LATENCY + 1;
  localparam int unsigned TIMER_W = $clog2(LOST_AFTER + 1);
  localparam logic [WORD_BITS-1:0] REPAIR_ID = {NODE_ID_MAGIC, 8'd0, NODE_TYPE_REPAIR};
  localparam logic [WORD_BITS-1:0] CTRL_ON = WORD_BITS'(3);
  localparam logic [WORD_BITS-1:0] RCMD_CAPTURE = WORD_BITS'(1) << RCMD_CAPTURE_BIT;

  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_SEND,
    SEQ_WAIT,
    SEQ_PACE
  } seq_phase_e;

  typedef enum logic [2:0] {
    OP_ENUM,
    OP_READ,
    OP_CTRL_ON,
    OP_RCMD,
    OP_LOAD,
    OP_CTRL_READ,
    OP_CTRL_OFF
  } seq_op_e;

  seq_phase_e                      phase_r;
  seq_phase_e                      phase_nxt;
  seq_op_e                         op_r;
  seq_op_e                         op_nxt;
  logic          [REC_CHAIN_W-1:0] chain_r;
  logic          [REC_CHAIN_W-1:0] chain_nxt;
  logic          [ WORD_IDX_W-1:0] word_r;
  logic          [ WORD_IDX_W-1:0] word_nxt;
  logic          [     PACE_W-1:0] pace_r;
  logic          [     PACE_W-1:0] pace_nxt;
  logic          [  PAYLOAD_W-1:0] payload_r;
  logic          [  PAYLOAD_W-1:0] payload_nxt;
  logic                            readback_r;
  logic                            request_r;
  logic                            vld_r;
  logic                            sof_r;
  logic          [          W-1:0] data_r;
  logic                            emit_vld;
  logic                            emit_sof;
  logic          [          W-1:0] emit_data;
  logic                            finish;
  repair_error_e                   finish_err;

  // Words in flight and the last returned words
  logic          [   FLIGHT_W-1:0] flight_r;
  logic          [   FLIGHT_W-1:0] flight_nxt;
  logic          [          W-1:0] ret_prev_r;
  logic          [        2*W-1:0] ret_pair;
  logic          [  WORD_BITS-1:0] slot;
  logic          [     ADDR_W-1:0] node_count_r;
  logic                            wait_enum_r;
  logic                            wait_last_r;
  logic                            wait_ctrl_r;
  logic          [     ADDR_W-1:0] check_node_r;
  repair_error_e                   node_err_r;
  repair_error_e                   node_err;
  repair_error_e                   first_node_err;
  logic                            node_reset;

  logic          [    TIMER_W-1:0] timer_r;
  logic                            waiting;
  logic                            lost;
  logic                            take;
  logic                            advance;
  logic                            wait_done;
  logic                            last_chain;
  logic                            last_word;
  logic          [     ADDR_W-1:0] node;
  logic          [ FRAME_BITS-1:0] frame;
  logic          [  PAYLOAD_W-1:0] payload_words;

  function automatic logic [HDR_BITS-1:0] short_header(
      frame_type_e frame_type, logic [ADDR_W-1:0] addr, logic [REG_IDX_W-1:0] reg_idx);
    logic [HDR_BITS-1:0] header;
    header = '0;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = frame_type;
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    header[HDR_REG_LSB+:HDR_REG_W] = reg_idx;
    header[HDR_PARITY_BIT] = ^header;
    return header;
  endfunction

  function automatic logic [LOAD_HDR_BITS-1:0] load_header(logic [ADDR_W-1:0] addr, logic recirc,
                                                           logic [HDR_P_W-1:0] bits);
    logic [LOAD_HDR_BITS-1:0] header;
    header = '0;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = FRAME_LOAD;
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = addr;
    header[HDR_UPDATE_BIT] = !recirc;
    header[HDR_RECIRC_BIT] = recirc;
    header[HDR_K_LSB+:HDR_K_W] = HDR_K_W'(1);
    header[HDR_P_LSB+:HDR_P_W] = bits;
    header[LOAD_HDR_PARITY_BIT] = ^header;
    return header;
  endfunction

  localparam logic [HDR_BITS-1:0] ENUM_HEADER = short_header(FRAME_ENUM, '0, '0);

  // Frame of the current step
  assign node = MAP_NODE[chain_r];
  assign last_chain = (32'(chain_r) == MAP_CHAINS - 1);
  assign last_word = (word_r == WORD_IDX_W'(FRAME_WORDS - 1));
  assign payload_words = (MAP_CHAIN_BITS[chain_r] + PAYLOAD_W'(W - 1)) >> W_SHIFT;

  always_comb begin
    unique case (op_r)
      OP_ENUM: frame = {WORD_BITS'(0), ENUM_HEADER};
      OP_READ: frame = {WORD_BITS'(0), short_header(FRAME_READ, node, NREG_ID)};
      OP_CTRL_ON: frame = {CTRL_ON, short_header(FRAME_WRITE, node, NREG_CTRL)};
      OP_RCMD: frame = {RCMD_CAPTURE, short_header(FRAME_WRITE, node, NREG_RCMD)};
      OP_LOAD: frame = load_header(node, readback_r, MAP_CHAIN_BITS[chain_r]);
      OP_CTRL_READ: frame = {WORD_BITS'(0), short_header(FRAME_READ, node, NREG_CTRL)};
      default: frame = {WORD_BITS'(0), short_header(FRAME_WRITE, node, NREG_CTRL)};
    endcase
  end

  // Returns
  assign take = vld_r && i_ring_granted;
  assign advance = !vld_r || i_ring_granted;
  assign flight_nxt = flight_r + FLIGHT_W'(take) - FLIGHT_W'(i_ret_vld);
  assign wait_done = (phase_r == SEQ_WAIT) && i_ret_vld && (flight_nxt == '0);

  // A return we wait for must come within twice the longest ring after the last admitted word
  assign waiting = (phase_r == SEQ_WAIT) || ((phase_r == SEQ_IDLE) && (flight_r != '0));
  assign lost = waiting && !vld_r && (32'(timer_r) == LOST_AFTER) &&
      !(i_ret_vld && (flight_nxt == '0));
  assign ret_pair = {i_ret_data, ret_prev_r};
  assign slot = ret_pair[2*W-1-:WORD_BITS];

  // Node checks as each identity READ returns, the first failing chain wins
  always_comb begin
    if ((32'(check_node_r) >= 32'(node_count_r)) || (slot == '0)) begin
      node_err = RERR_MISSING_NODE;
    end else if (slot != REPAIR_ID) begin
      node_err = RERR_NOT_REPAIR;
    end else begin
      node_err = RERR_NONE;
    end
    first_node_err = (node_err_r != RERR_NONE) ? node_err_r : node_err;
  end

  // A node reset clears CTRL and the node's address, so the READ after the load comes back
  // without the 3 we wrote
  assign node_reset = wait_ctrl_r && (slot != CTRL_ON);

  // Producer. While we wait or pace, op_r and chain_r already name the frame that comes next, so
  // its first word can go out in the cycle the wait or the pace ends.
  always_comb begin
    phase_nxt = phase_r;
    op_nxt = op_r;
    chain_nxt = chain_r;
    word_nxt = word_r;
    pace_nxt = pace_r;
    payload_nxt = payload_r;
    emit_vld = 1'b0;
    emit_sof = 1'b0;
    emit_data = '0;
    o_expand_start = 1'b0;
    o_expand_take = 1'b0;
    finish = 1'b0;
    finish_err = RERR_NONE;

    unique case (phase_r)
      SEQ_SEND: begin
        emit_vld  = 1'b1;
        emit_sof  = (word_r == '0);
        emit_data = frame[word_r*W+:W];
        word_nxt  = word_r + 1'b1;
        if ((word_r == '0) && (op_r == OP_CTRL_ON) && !readback_r) begin
          o_expand_start = 1'b1;
        end
        if (last_word) begin
          word_nxt = '0;
          unique case (op_r)
            OP_ENUM: begin
              phase_nxt = SEQ_WAIT;
              op_nxt = OP_READ;
              chain_nxt = '0;
            end
            OP_READ: begin
              phase_nxt = SEQ_WAIT;
              if (last_chain) begin
                op_nxt = OP_CTRL_ON;
                chain_nxt = '0;
              end else begin
                chain_nxt = chain_r + 1'b1;
              end
            end
            OP_CTRL_ON: op_nxt = readback_r ? OP_RCMD : OP_LOAD;
            OP_RCMD: op_nxt = OP_LOAD;
            OP_LOAD: begin
              phase_nxt = SEQ_PACE;
              op_nxt = OP_CTRL_READ;
              pace_nxt = PACE_W'(W);
              payload_nxt = '0;
            end
            OP_CTRL_READ: begin
              phase_nxt = SEQ_WAIT;
              op_nxt = OP_CTRL_OFF;
            end
            default: begin
              if (last_chain) begin
                phase_nxt = SEQ_IDLE;
              end else begin
                op_nxt = OP_CTRL_ON;
                chain_nxt = chain_r + 1'b1;
              end
            end
          endcase
        end
      end

      SEQ_WAIT: begin
        if (wait_done && node_reset) begin
          phase_nxt = SEQ_IDLE;
          finish = 1'b1;
          finish_err = RERR_NODE_RESET;
        end else if (wait_done && wait_last_r && (first_node_err != RERR_NONE)) begin
          phase_nxt = SEQ_IDLE;
          finish = 1'b1;
          finish_err = first_node_err;
        end else if (wait_done) begin
          emit_vld = 1'b1;
          emit_sof = 1'b1;
          emit_data = frame[W-1:0];
          phase_nxt = SEQ_SEND;
          word_nxt = WORD_IDX_W'(1);
          o_expand_start = (op_r == OP_CTRL_ON) && !readback_r;
        end
      end

      SEQ_PACE: begin
        if (pace_r != '0) begin
          pace_nxt = pace_r - 1'b1;
        end else if (payload_r != payload_words) begin
          emit_vld = 1'b1;
          emit_data = readback_r ? '0 : i_expand_word;
          o_expand_take = !readback_r;
          payload_nxt = payload_r + 1'b1;
          pace_nxt = PACE_W'(W - 1);
        end else begin
          emit_vld  = 1'b1;
          emit_sof  = 1'b1;
          emit_data = frame[W-1:0];
          phase_nxt = SEQ_SEND;
          word_nxt  = WORD_IDX_W'(1);
        end
      end

      default: ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= SEQ_IDLE;
      op_r <= OP_ENUM;
      chain_r <= '0;
      word_r <= '0;
      pace_r <= '0;
      payload_r <= '0;
      readback_r <= 1'b0;
      request_r <= 1'b0;
      vld_r <= 1'b0;
      sof_r <= 1'b0;
      data_r <= '0;
      flight_r <= '0;
      timer_r <= '0;
      ret_prev_r <= '0;
      node_count_r <= '0;
      node_err_r <= RERR_NONE;
      wait_enum_r <= 1'b0;
      wait_last_r <= 1'b0;
      wait_ctrl_r <= 1'b0;
      check_node_r <= '0;
    end else begin
      flight_r <= flight_nxt;
      if (take) begin
        timer_r <= '0;
      end else if (32'(timer_r) < LOST_AFTER) begin
        timer_r <= timer_r + 1'b1;
      end
      if (i_ret_vld) begin
        ret_prev_r <= i_ret_data;
      end

      if (i_start) begin
        // ENUM's first word waits in the output register for the ring
        phase_r <= SEQ_SEND;
        op_r <= OP_ENUM;
        chain_r <= '0;
        word_r <= WORD_IDX_W'(1);
        readback_r <= i_readback;
        request_r <= 1'b1;
        vld_r <= 1'b1;
        sof_r <= 1'b1;
        data_r <= ENUM_HEADER[W-1:0];
        node_err_r <= RERR_NONE;
      end else if (lost) begin
        // The host flushes after a lost word, so nothing counted in flight comes back
        phase_r <= SEQ_IDLE;
        request_r <= 1'b0;
        vld_r <= 1'b0;
        flight_r <= '0;
      end else if (advance) begin
        phase_r <= phase_nxt;
        op_r <= op_nxt;
        chain_r <= chain_nxt;
        word_r <= word_nxt;
        pace_r <= pace_nxt;
        payload_r <= payload_nxt;
        vld_r <= emit_vld;
        sof_r <= emit_sof;
        data_r <= emit_data;
        if (finish || (take && phase_r == SEQ_IDLE)) begin
          request_r <= 1'b0;
        end

        // What the coming wait is for
        if (phase_r == SEQ_SEND && last_word) begin
          wait_enum_r  <= (op_r == OP_ENUM);
          wait_last_r  <= (op_r == OP_READ) && last_chain;
          wait_ctrl_r  <= (op_r == OP_CTRL_READ);
          check_node_r <= node;
        end

        if (wait_done && wait_enum_r) begin
          node_count_r <= ret_pair[2*W-WORD_BITS+:ADDR_W];
        end
        if (wait_done && !wait_enum_r && !wait_ctrl_r) begin
          node_err_r <= first_node_err;
        end
      end
    end
  end

  assign o_ring_request = request_r;
  assign o_word_vld = vld_r;
  assign o_word_sof = sof_r;
  assign o_word_data = data_r;
  assign o_expand_chain = chain_r;
  assign o_done = finish || (take && phase_r == SEQ_IDLE);
  assign o_error = finish_err;
  assign o_last_return = i_ret_vld && (flight_nxt == '0);
  assign o_lost = lost;

  // We find the awaited word by the count in flight, not by sof. At W = 32 the count word and the
  // slot are the last returned word alone, so the word before it goes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_ret;
  assign unused_ret = ^{i_ret_sof, ret_pair};
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // verilog_format: off

  // Once taken, the ring stays ours until the run lets it go
  a_granted_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_r && take |=> i_ring_granted || !request_r);

  a_word_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r && !i_ring_granted |=> vld_r && $stable(data_r) && $stable(sof_r));

  a_no_word_without_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      vld_r |-> request_r);

  a_payload_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_expand_take |-> i_expand_vld);

  a_flight_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ret_vld |-> flight_r != '0 || take);

  // verilog_format: on
`endif

endmodule
