// Memory repair controller of the host. A run reads a repair image from the fuses into the buffer,
// or takes the buffer as it is, checks it one word a cycle, and only then takes the ring to load
// every mapped repair chain from the records. A readback instead captures every chain, shifts it
// round through its node and writes the nonzero registers back into the buffer as a new image.
module psn_repair_ctrl
  import psn_pkg::*;
  import psn_repair_map_pkg::*;
#(
    parameter  int unsigned W                = 16,
    parameter  int unsigned MAX_RING_LATENCY = 96,
    localparam int unsigned REC_IDX_W        = $clog2(MAX_RECORDS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Ring, through the host's admission and return routing
    output logic         o_ring_request,
    input  logic         i_ring_granted,
    output logic         o_word_vld,
    output logic         o_word_sof,
    output logic [W-1:0] o_word_data,
    input  logic         i_ret_vld,
    input  logic         i_ret_sof,
    input  logic [W-1:0] i_ret_data,

    // Commands
    input logic                 i_cmd_fuse,
    input logic                 i_cmd_readback,
    input logic                 i_cmd_soft,
    input logic                 i_auto_start,
    input logic [COUNT16_W-1:0] i_fuse_timeout,

    // Fuse array
    output logic                     o_fuse_req,
    output logic [BUFFER_ADDR_W-1:0] o_fuse_addr,
    input  logic                     i_fuse_ack,
    input  logic [    WORD_BITS-1:0] i_fuse_data,

    // Buffer window
    input  logic                     i_buf_rd_en,
    input  logic [BUFFER_ADDR_W-1:0] i_buf_rd_addr,
    output logic [    WORD_BITS-1:0] o_buf_rd_data,

    // Status
    output repair_state_e                 o_state,
    output repair_error_e                 o_error,
    output logic          [COUNT16_W-1:0] o_records,
    output logic          [WORD_BITS-1:0] o_rb_count,
    output logic          [WORD_BITS-1:0] o_rb_crc,
    output logic                          o_refused,
    output logic                          o_done_pulse,
    output logic                          o_error_pulse,
    output logic                          o_repair_fail
);

  typedef enum logic [2:0] {
    RUN_IDLE,
    RUN_FUSE,
    RUN_SOFT,
    RUN_RING,
    RUN_DRAIN,
    RUN_WRITE
  } run_e;

  typedef enum logic [1:0] {
    FUSE_IDLE,
    FUSE_REQ,
    FUSE_GAP
  } fuse_e;

  // Run
  run_e                                             run_r;
  logic                                             readback_r;
  logic                                             cmd_any;
  logic                                             cmd_refused;
  logic                                             run_start;
  logic                                             start_fuse;
  logic                                             start_readback;
  logic                                             start_soft;
  logic                                             finish_ok;
  logic                                             finish_fail;
  repair_error_e                                    finish_err;

  // Status
  repair_state_e                                    state_r;
  repair_error_e                                    error_r;
  logic          [    COUNT16_W-1:0]                records_r;
  logic                                             done_pulse_r;
  logic                                             error_pulse_r;
  logic                                             fail_r;

  // Fuse reader
  fuse_e                                            fuse_r;
  logic                                             fuse_req_r;
  logic          [BUFFER_ADDR_W-1:0]                fuse_addr_r;
  logic          [    COUNT16_W-1:0]                fuse_wait_r;
  logic                                             fuse_word_vld_r;
  logic          [    WORD_BITS-1:0]                fuse_word_r;
  logic                                             fuse_timeout;

  // Soft reader
  logic                                             soft_rd_r;
  logic          [BUFFER_ADDR_W-1:0]                soft_addr_r;
  logic                                             soft_vld_r;

  // Image checks
  logic                                             check_start;
  logic                                             check_vld;
  logic          [    WORD_BITS-1:0]                check_word;
  logic                                             check_end;
  repair_error_e                                    check_err;
  logic          [    REC_IDX_W-1:0]                check_count;
  logic          [   MAX_CHAINS-1:0][REC_IDX_W-1:0] chain_end;
  logic          [   MAX_CHAINS-1:0][REC_IDX_W-1:0] chain_count;

  // Buffer
  logic                                             buf_wr_en;
  logic          [BUFFER_ADDR_W-1:0]                buf_wr_addr;
  logic          [    WORD_BITS-1:0]                buf_wr_data;
  logic                                             buf_rd_en;
  logic          [BUFFER_ADDR_W-1:0]                buf_rd_addr;
  logic          [    WORD_BITS-1:0]                buf_rd_data;
  logic          [    WORD_BITS-1:0]                buf_window_data;

  // Sequencer, expander, collector
  logic                                             seq_start;
  logic                                             seq_done;
  repair_error_e                                    seq_err;
  logic                                             seq_last_return;
  logic                                             seq_lost;
  logic                                             refused_r;
  logic          [  BUFFER_ADDR_W:0]                written_r;
  logic                                             read_valid_r;
  logic                                             window_valid_r;
  logic          [    WORD_BITS-1:0]                buf_read_word;
  logic                                             seq_request;
  logic          [    WORD_BITS-1:0]                soft_image;
  logic                                             expand_start;
  logic          [  REC_CHAIN_W-1:0]                expand_chain;
  logic                                             expand_vld;
  logic          [            W-1:0]                expand_word;
  logic                                             expand_take;
  logic                                             expand_rd_en;
  logic          [BUFFER_ADDR_W-1:0]                expand_rd_addr;
  logic                                             collect_busy;
  logic                                             collect_overflow;
  logic                                             collect_write;
  logic                                             collect_wr_en;
  logic          [BUFFER_ADDR_W-1:0]                collect_wr_addr;
  logic          [    WORD_BITS-1:0]                collect_wr_data;
  logic                                             collect_done;
  logic          [    REC_IDX_W-1:0]                rb_count;

  // Commands in the order automatic start, fuse, readback, soft
  // Only the first one of a cycle may start a run. Every other one is refused as if that run were
  // already active, so that software learns of it.
  assign cmd_any = i_cmd_fuse || i_cmd_readback || i_cmd_soft || i_auto_start;
  assign start_fuse = (run_r == RUN_IDLE) && (i_cmd_fuse || i_auto_start);
  assign start_readback = (run_r == RUN_IDLE) && !start_fuse && i_cmd_readback;
  assign start_soft = (run_r == RUN_IDLE) && !start_fuse && !i_cmd_readback && i_cmd_soft;
  assign run_start = start_fuse || start_readback || start_soft;
  assign cmd_refused = (cmd_any && (run_r != RUN_IDLE)) ||
      (i_auto_start && (i_cmd_fuse || i_cmd_readback || i_cmd_soft)) ||
      (i_cmd_fuse && (i_cmd_readback || i_cmd_soft)) || (i_cmd_readback && i_cmd_soft);

  // Image check input and verdict
  assign check_start = start_fuse || start_soft;
  assign check_vld = (run_r == RUN_FUSE) ? fuse_word_vld_r : soft_vld_r;
  assign soft_image = buf_read_word;
  assign check_word = (run_r == RUN_FUSE) ? fuse_word_r : soft_image;
  assign seq_start = start_readback ||
      (check_end && (check_err == RERR_NONE) && (run_r inside {RUN_FUSE, RUN_SOFT}));

  // Fuse reader: one word per request, the next request only after the acknowledge is seen low
  assign fuse_timeout = (fuse_wait_r == i_fuse_timeout) &&
      (((fuse_r == FUSE_REQ) && !i_fuse_ack) ||
       ((fuse_r == FUSE_GAP) && i_fuse_ack && !(fuse_word_vld_r && check_end)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fuse_r <= FUSE_IDLE;
      fuse_req_r <= 1'b0;
      fuse_addr_r <= '0;
      fuse_wait_r <= '0;
      fuse_word_vld_r <= 1'b0;
      fuse_word_r <= '0;
    end else begin
      fuse_word_vld_r <= 1'b0;
      unique case (fuse_r)
        FUSE_IDLE: begin
          if (start_fuse) begin
            fuse_addr_r <= '0;
            fuse_wait_r <= '0;
            fuse_r <= i_fuse_ack ? FUSE_GAP : FUSE_REQ;
            fuse_wait_r <= '0;
            fuse_req_r <= !i_fuse_ack;
          end
        end
        FUSE_REQ: begin
          if (i_fuse_ack) begin
            fuse_req_r <= 1'b0;
            fuse_word_vld_r <= 1'b1;
            fuse_word_r <= i_fuse_data;
            fuse_wait_r <= '0;
            fuse_r <= FUSE_GAP;
          end else if (fuse_timeout) begin
            fuse_req_r <= 1'b0;
            fuse_r <= FUSE_IDLE;
          end else begin
            fuse_wait_r <= fuse_wait_r + 1'b1;
          end
        end
        FUSE_GAP: begin
          if (fuse_word_vld_r) begin
            fuse_addr_r <= fuse_addr_r + 1'b1;
          end
          if (fuse_word_vld_r && check_end) begin
            fuse_r <= FUSE_IDLE;
          end else if (fuse_timeout) begin
            fuse_r <= FUSE_IDLE;
          end else if (i_fuse_ack) begin
            fuse_wait_r <= fuse_wait_r + 1'b1;
          end else begin
            fuse_req_r <= 1'b1;
            fuse_wait_r <= '0;
            fuse_r <= FUSE_REQ;
          end
        end
        default: fuse_r <= FUSE_IDLE;
      endcase
    end
  end

  // Soft reader: a word a cycle until the checks end the image
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      soft_rd_r   <= 1'b0;
      soft_addr_r <= '0;
      soft_vld_r  <= 1'b0;
    end else begin
      soft_vld_r <= soft_rd_r;
      if (start_soft) begin
        soft_rd_r   <= 1'b1;
        soft_addr_r <= '0;
      end else if (check_end || (run_r != RUN_SOFT)) begin
        soft_rd_r <= 1'b0;
      end else if (soft_rd_r) begin
        soft_addr_r <= soft_addr_r + 1'b1;
      end
    end
  end

  psn_repair_check u_check (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (check_start),
      .i_word_vld   (check_vld),
      .i_word       (check_word),
      .o_end        (check_end),
      .o_error      (check_err),
      .o_count      (check_count),
      .o_chain_end  (chain_end),
      .o_chain_count(chain_count)
  );

  // Buffer: the fuse reader or the readback writes, the checks or the expander read
  assign buf_wr_en   = fuse_word_vld_r || collect_wr_en;
  assign buf_wr_addr = fuse_word_vld_r ? fuse_addr_r : collect_wr_addr;
  assign buf_wr_data = fuse_word_vld_r ? fuse_word_r : collect_wr_data;
  assign buf_rd_en   = soft_rd_r || expand_rd_en;
  assign buf_rd_addr = soft_rd_r ? soft_addr_r : expand_rd_addr;

  pl_lbist_ram #(
      .WIDTH (WORD_BITS),
      .DEPTH (BUFFER_WORDS),
      .ADDR_W(BUFFER_ADDR_W)
  ) u_buffer (
      .i_clk      (i_clk),
      .i_wr_en    (buf_wr_en),
      .i_wr_addr  (buf_wr_addr),
      .i_wr_data  (buf_wr_data),
      .i_rd_en_a  (buf_rd_en),
      .i_rd_addr_a(buf_rd_addr),
      .o_rd_data_a(buf_rd_data),
      .i_rd_en_b  (i_buf_rd_en),
      .i_rd_addr_b(i_buf_rd_addr),
      .o_rd_data_b(buf_window_data)
  );

  psn_repair_seq #(
      .W               (W),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (seq_start),
      .i_readback    (start_readback),
      .o_ring_request(seq_request),
      .i_ring_granted(i_ring_granted),
      .o_word_vld    (o_word_vld),
      .o_word_sof    (o_word_sof),
      .o_word_data   (o_word_data),
      .i_ret_vld     (i_ret_vld),
      .i_ret_sof     (i_ret_sof),
      .i_ret_data    (i_ret_data),
      .o_expand_start(expand_start),
      .o_expand_chain(expand_chain),
      .i_expand_vld  (expand_vld),
      .i_expand_word (expand_word),
      .o_expand_take (expand_take),
      .o_done        (seq_done),
      .o_error       (seq_err),
      .o_last_return (seq_last_return),
      .o_lost        (seq_lost)
  );

  psn_repair_expand #(
      .W(W)
  ) u_expand (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (expand_start),
      .i_chain    (expand_chain),
      .i_rec_end  (chain_end[expand_chain]),
      .i_rec_count(chain_count[expand_chain]),
      .o_rd_en    (expand_rd_en),
      .o_rd_addr  (expand_rd_addr),
      .i_rd_data  (buf_read_word),
      .o_word_vld (expand_vld),
      .o_word     (expand_word),
      .i_word_take(expand_take)
  );

  psn_repair_collect #(
      .W(W)
  ) u_collect (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start_readback),
      .i_ret_vld    (i_ret_vld),
      .i_ret_sof    (i_ret_sof),
      .i_ret_data   (i_ret_data),
      .o_busy       (collect_busy),
      .o_overflow   (collect_overflow),
      .i_write_start(collect_write),
      .o_wr_en      (collect_wr_en),
      .o_wr_addr    (collect_wr_addr),
      .o_wr_data    (collect_wr_data),
      .o_write_done (collect_done),
      .o_count      (rb_count),
      .o_crc        (o_rb_crc)
  );

  // Run end
  assign collect_write = (run_r == RUN_DRAIN) && readback_r && seq_last_return && !collect_overflow;

  always_comb begin
    finish_ok   = 1'b0;
    finish_fail = 1'b0;
    finish_err  = RERR_NONE;
    unique case (run_r)
      RUN_FUSE: begin
        if (fuse_timeout) begin
          finish_fail = 1'b1;
          finish_err  = RERR_FUSE_TIMEOUT;
        end else if (check_end && (check_err != RERR_NONE)) begin
          finish_fail = 1'b1;
          finish_err  = check_err;
        end
      end
      RUN_SOFT: begin
        if (check_end && (check_err != RERR_NONE)) begin
          finish_fail = 1'b1;
          finish_err  = check_err;
        end
      end
      RUN_RING: begin
        if (seq_lost) begin
          finish_fail = 1'b1;
          finish_err  = RERR_RETURN_LOST;
        end else if (seq_done && (seq_err != RERR_NONE)) begin
          finish_fail = 1'b1;
          finish_err  = seq_err;
        end
      end
      RUN_DRAIN: begin
        if (seq_lost) begin
          finish_fail = 1'b1;
          finish_err  = RERR_RETURN_LOST;
        end else if (seq_last_return && readback_r && collect_overflow) begin
          finish_fail = 1'b1;
          finish_err  = RERR_RB_OVERFLOW;
        end else if (seq_last_return && !readback_r) begin
          finish_ok = 1'b1;
        end
      end
      RUN_WRITE: finish_ok = collect_done;
      default:   ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= RUN_IDLE;
      readback_r <= 1'b0;
      state_r <= REPAIR_IDLE;
      error_r <= RERR_NONE;
      records_r <= '0;
      done_pulse_r <= 1'b0;
      error_pulse_r <= 1'b0;
      fail_r <= 1'b0;
      refused_r <= 1'b0;
    end else begin
      done_pulse_r  <= finish_ok;
      error_pulse_r <= finish_fail || cmd_refused;

      // Run
      if (start_fuse) begin
        run_r <= RUN_FUSE;
        readback_r <= 1'b0;
      end else if (start_soft) begin
        run_r <= RUN_SOFT;
        readback_r <= 1'b0;
      end else if (start_readback) begin
        run_r <= RUN_RING;
        readback_r <= 1'b1;
      end else if (finish_ok || finish_fail) begin
        run_r <= RUN_IDLE;
      end else if (seq_start) begin
        run_r <= RUN_RING;
      end else if ((run_r == RUN_RING) && seq_done) begin
        run_r <= RUN_DRAIN;
      end else if (collect_write) begin
        run_r <= RUN_WRITE;
      end

      // Status
      if (cmd_refused) begin
        refused_r <= 1'b1;
      end else if (run_start) begin
        refused_r <= 1'b0;
      end

      if (run_start) begin
        state_r <= REPAIR_RUNNING;
        error_r <= RERR_NONE;
      end else if (finish_ok) begin
        state_r <= REPAIR_DONE;
        error_r <= RERR_NONE;
        fail_r  <= 1'b0;
        if (!readback_r) begin
          records_r <= COUNT16_W'(check_count);
        end
      end else if (finish_fail) begin
        state_r <= REPAIR_FAILED;
        error_r <= finish_err;
        fail_r  <= 1'b1;
        if (!readback_r) begin
          records_r <= '0;
        end
      end
    end
  end

  // The ring stays ours until the last word is back
  assign o_ring_request = seq_request || (run_r == RUN_DRAIN);

  // Words not written since reset read 0. Every run writes the buffer upwards from word 0, so
  // the written words are always one prefix and one count tracks them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
      read_valid_r <= 1'b0;
      window_valid_r <= 1'b0;
    end else begin
      if (buf_wr_en && ((BUFFER_ADDR_W + 1)'(buf_wr_addr) == written_r)) begin
        written_r <= written_r + 1'b1;
      end
      if (buf_rd_en) begin
        read_valid_r <= (BUFFER_ADDR_W + 1)'(buf_rd_addr) < written_r;
      end
      if (i_buf_rd_en) begin
        window_valid_r <= (BUFFER_ADDR_W + 1)'(i_buf_rd_addr) < written_r;
      end
    end
  end

  assign buf_read_word = read_valid_r ? buf_rd_data : '0;
  assign o_buf_rd_data = window_valid_r ? buf_window_data : '0;

  assign o_fuse_req = fuse_req_r;
  assign o_fuse_addr = fuse_addr_r;
  assign o_state = state_r;
  assign o_error = error_r;
  assign o_records = records_r;
  assign o_refused = refused_r;
  assign o_rb_count = WORD_BITS'(rb_count);
  assign o_done_pulse = done_pulse_r;
  assign o_error_pulse = error_pulse_r;
  assign o_repair_fail = fail_r;

`ifndef SYNTHESIS
  // verilog_format: off

  // Fuse handshake
  a_fuse_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fuse_req && !i_fuse_ack && !fuse_timeout |=> o_fuse_req);

  a_fuse_req_drops_after_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fuse_req && i_fuse_ack |=> !o_fuse_req);

  a_fuse_req_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_fuse_req ##1 o_fuse_req |-> !$past(i_fuse_ack));

  a_fuse_addr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fuse_req |=> !o_fuse_req || $stable(o_fuse_addr));

  a_fuse_wait_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fuse_req |-> fuse_wait_r <= i_fuse_timeout || $changed(i_fuse_timeout));

  // A LOAD only goes out in a run whose image and node checks passed
  a_no_load_after_failed_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_vld && o_word_sof && (o_word_data[HDR_TYPE_LSB+:HDR_TYPE_W] == FRAME_LOAD) |->
      run_r == RUN_RING && state_r == REPAIR_RUNNING);

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(fuse_word_vld_r && collect_wr_en));

  a_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(soft_rd_r && expand_rd_en));

  // A command that does not start a run is never lost
  a_command_started_or_refused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $countones({i_auto_start, i_cmd_fuse, i_cmd_readback, i_cmd_soft}) > 32'(run_start) |->
      cmd_refused);

  a_refusal_sets_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_refused |=> refused_r && error_pulse_r);

  a_running_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r != RUN_IDLE |-> state_r == REPAIR_RUNNING);

  a_ring_only_in_ring_phase :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ring_request |-> run_r inside {RUN_RING, RUN_DRAIN});

  // Every chain's payload is cut up before the last return
  a_collect_idle_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      collect_write |-> !collect_busy);

  a_buffer_kept_on_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      collect_overflow |-> !collect_wr_en);

  // verilog_format: on
`endif

endmodule
