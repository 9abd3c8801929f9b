// Repair node: the frame engine on the bus, the node's registers, and the shifter of one repair
// chain. A normal LOAD shifts each payload word into the chain one bit per cycle after the word
// has passed, and a recirculating LOAD shifts the chain onto itself for K*P cycles from the header
// while the bits that come out are kept in a two-word buffer and written into the payload words
// as they pass. Update and capture pulses come from the LOAD's UPDATE flag and from RCMD.
module psn_repair_node
  import psn_pkg::*;
#(
    parameter int unsigned W = 16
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

    // Repair chain
    output logic o_rep_shift,
    output logic o_rep_si,
    input  logic i_rep_so,
    output logic o_rep_update,
    output logic o_rep_capture,
    output logic o_test_mode
);

  localparam int unsigned PKT_W = HDR_K_W;
  localparam int unsigned POS_W = HDR_P_W;
  localparam int unsigned PAY_BITS_W = $clog2(W + 1);

  // Cycle and bit counts of a recirculating load. K*P fits in PKT_W + POS_W bits, and one more
  // bit covers the word deadlines past its end.
  localparam int unsigned COUNT_W = PKT_W + POS_W + 1;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam logic [COUNT_W-1:0] WORD_STEP = COUNT_W'(W);

  // The recirculated bits of two payload words
  localparam int unsigned BUF_BITS = 2 * W;
  localparam int unsigned BUF_IDX_W = $clog2(BUF_BITS);

  localparam logic [PAY_BITS_W-1:0] FULL_GAP = PAY_BITS_W'(W);

  logic rst_n;

  // Frame engine
  logic trunc;
  logic hdr_vld;
  logic hdr_err;
  frame_type_e hdr_type;
  logic hdr_mine;
  logic hdr_bcast;
  logic hdr_update;
  logic hdr_recirc;
  logic [PKT_W-1:0] hdr_k;
  logic [POS_W-1:0] hdr_p;
  logic pay_vld;
  logic pay_last;
  logic [PAY_BITS_W-1:0] pay_bits;
  logic [W-1:0] ins_mask;
  logic [W-1:0] ins_data;
  logic wr_en;
  logic [REG_IDX_W-1:0] wr_idx;
  logic [WORD_BITS-1:0] wr_data;
  logic [REG_IDX_W-1:0] rd_idx;
  logic [WORD_BITS-1:0] rd_data;

  // Registers
  logic test_mode_r;
  logic test_mode_nxt;
  logic enable_r;
  logic [NSTAT_W-1:0] status_r;
  logic [NSTAT_W-1:0] status_set;
  logic rcmd_wr;

  // Load control
  logic load_hdr;
  logic load_take;
  logic load_refuse;
  logic reset_hdr;
  logic load_on_r;
  logic load_recirc_r;
  logic load_update_r;
  logic load_overrun_r;
  logic load_word;
  logic overrun;

  // Normal shifter
  logic [W-1:0] shift_data_r;
  logic [PAY_BITS_W-1:0] shift_left_r;
  logic [PAY_BITS_W-1:0] gap_r;
  logic update_after_r;
  logic word_take;
  logic word_overrun;
  logic shift_more;
  logic shift_last;

  // Recirculation
  logic recirc_r;
  logic recirc_update_r;
  logic [POS_W-1:0] recirc_bit_left_r;
  logic [PKT_W-1:0] recirc_pkt_left_r;
  logic [POS_W-1:0] recirc_p_last_r;
  logic [COUNT_W-1:0] elapsed_r;
  logic [COUNT_W-1:0] captured_r;
  logic [COUNT_W-1:0] due_r;
  logic slot_r;
  logic [BUF_BITS-1:0] buffer_r;
  logic recirc_done;
  logic recirc_more;
  logic recirc_word;
  logic recirc_stop;
  logic recirc_overrun;
  logic word_early;
  logic word_late;
  logic [W-1:0] bits_mask;

  // Chain outputs
  logic shift_nxt;
  logic si_nxt;
  logic recirc_nxt;
  logic update_nxt;
  logic capture_nxt;
  logic shift_r;
  logic shift_out_r;
  logic si_r;
  logic recirc_si_r;
  logic update_r;
  logic capture_r;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // The engine's packet positions and capture fields serve the scan node
  /* verilator lint_off PINCONNECTEMPTY */
  psn_frame_engine #(
      .W          (W),
      .NODE_TYPE  (NODE_TYPE_REPAIR),
      .ID_CHANNELS(8'd0)
  ) u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_bus_vld   (i_bus_vld),
      .i_bus_sof   (i_bus_sof),
      .i_bus_data  (i_bus_data),
      .o_bus_vld   (o_bus_vld),
      .o_bus_sof   (o_bus_sof),
      .o_bus_data  (o_bus_data),
      .o_sof       (),
      .o_trunc     (trunc),
      .o_hdr_vld   (hdr_vld),
      .o_hdr_err   (hdr_err),
      .o_hdr_type  (hdr_type),
      .o_hdr_mine  (hdr_mine),
      .o_hdr_bcast (hdr_bcast),
      .o_hdr_gap   (),
      .o_hdr_first (),
      .o_hdr_last  (),
      .o_hdr_update(hdr_update),
      .o_hdr_recirc(hdr_recirc),
      .o_hdr_k     (hdr_k),
      .o_hdr_p     (hdr_p),
      .o_pay_vld   (pay_vld),
      .o_pay_first (),
      .o_pay_last  (pay_last),
      .o_pay_bits  (pay_bits),
      .o_pay_pkt   (),
      .o_pay_pos   (),
      .o_ahead_vld (),
      .o_ahead_pkt (),
      .o_ahead_pos (),
      .i_ins_mask  (ins_mask),
      .i_ins_data  (ins_data),
      .o_wr_en     (wr_en),
      .o_wr_idx    (wr_idx),
      .o_wr_data   (wr_data),
      .o_rd_idx    (rd_idx),
      .i_rd_data   (rd_data),
      .o_addr      (),
      .o_addr_vld  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Registers
  always_comb begin
    test_mode_nxt = test_mode_r;
    if (wr_en && wr_idx == NREG_CTRL) test_mode_nxt = wr_data[CTRL_TEST_MODE_BIT];
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      test_mode_r <= 1'b0;
      enable_r <= 1'b0;
    end else begin
      test_mode_r <= test_mode_nxt;
      if (wr_en && wr_idx == NREG_CTRL) enable_r <= wr_data[CTRL_ENABLE_BIT];
    end
  end

  assign rcmd_wr = wr_en && wr_idx == NREG_RCMD;

  // Sticky status, a set in the cycle of its clear wins
  always_comb begin
    status_set = '0;
    status_set[NSTAT_HDR_ERR] = hdr_err;
    status_set[NSTAT_TRUNC] = trunc;
    status_set[NSTAT_SHIFT_OVERRUN] = overrun;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) status_r <= '0;
    else if (wr_en && wr_idx == NREG_STATUS)
      status_r <= (status_r & ~wr_data[NSTAT_W-1:0]) | status_set;
    else status_r <= status_r | status_set;
  end

  always_comb begin
    rd_data = '0;
    unique case (rd_idx)
      NREG_CTRL: begin
        rd_data[CTRL_TEST_MODE_BIT] = test_mode_r;
        rd_data[CTRL_ENABLE_BIT] = enable_r;
      end
      NREG_STATUS: rd_data[NSTAT_W-1:0] = status_r;
      default: ;
    endcase
  end

  // Frames. A repair node takes only LOADs addressed to it, never broadcast ones.
  assign load_hdr = hdr_vld && hdr_type == FRAME_LOAD && hdr_mine && !hdr_bcast && test_mode_r
      && enable_r;
  assign reset_hdr = hdr_vld && hdr_type == FRAME_RESET;

  // A recirculating LOAD must start its shift in h + 1, so it is refused while the chain is
  // still shifting for an earlier one.
  assign load_refuse = load_hdr && hdr_recirc && (shift_more || recirc_more);
  assign load_take = load_hdr && !load_refuse;
  assign load_word = pay_vld && load_on_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      load_on_r <= 1'b0;
      load_recirc_r <= 1'b0;
      load_update_r <= 1'b0;
      load_overrun_r <= 1'b0;
    end else begin
      if (load_take) begin
        load_on_r <= 1'b1;
        load_recirc_r <= hdr_recirc;
        load_update_r <= hdr_update;
        load_overrun_r <= 1'b0;
      end else begin
        if (trunc || (load_word && pay_last)) load_on_r <= 1'b0;
        if (overrun) load_overrun_r <= 1'b1;
      end
    end
  end

  // Normal shifter. A word that comes less than W cycles after the node's previous payload word,
  // or while a recirculation still runs, is not shifted.
  assign shift_more = shift_r && !recirc_r && shift_left_r != '0;
  assign shift_last = shift_r && !recirc_r && shift_left_r == '0;
  assign word_overrun = load_word && !load_recirc_r && (gap_r != FULL_GAP || recirc_more);
  assign word_take = load_word && !load_recirc_r && !word_overrun;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      shift_data_r <= '0;
      shift_left_r <= '0;
      gap_r <= FULL_GAP;
      update_after_r <= 1'b0;
    end else begin
      if (load_word && !load_recirc_r) gap_r <= PAY_BITS_W'(1);
      else if (gap_r != FULL_GAP) gap_r <= gap_r + 1'b1;

      if (reset_hdr) begin
        shift_left_r <= '0;
      end else if (word_take) begin
        shift_data_r <= i_bus_data >> 1;
        shift_left_r <= pay_bits - 1'b1;
      end else if (shift_more) begin
        shift_data_r <= shift_data_r >> 1;
        shift_left_r <= shift_left_r - 1'b1;
      end

      if (reset_hdr) update_after_r <= 1'b0;
      else if (word_take && pay_last) update_after_r <= load_update_r && !load_overrun_r;
      else if (shift_last) update_after_r <= 1'b0;
    end
  end

  // Recirculation, K*P shifts from h + 1, counted as packets of P bits. A RESET, or a sof that
  // cuts the LOAD, stops it from the next cycle. A cut in the last shift cycle still drops the
  // update.
  assign recirc_done = recirc_bit_left_r == '0 && recirc_pkt_left_r == '0;
  assign recirc_stop = reset_hdr || (trunc && load_on_r && load_recirc_r);
  assign recirc_more = recirc_r && !recirc_done;
  assign recirc_word = load_word && load_recirc_r;
  assign recirc_overrun = recirc_word && (word_early || word_late);

  // Word n must come from h + 1 + (n + 1) W on, when all its bits are out, and before bit
  // (n + 2) W has been captured over its slot
  assign word_early = elapsed_r < due_r;
  assign word_late = captured_r > due_r + WORD_STEP;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      recirc_r <= 1'b0;
      recirc_update_r <= 1'b0;
      recirc_bit_left_r <= '0;
      recirc_pkt_left_r <= '0;
      recirc_p_last_r <= '0;
      elapsed_r <= '0;
      captured_r <= '0;
      due_r <= '0;
      slot_r <= 1'b0;
    end else begin
      if (load_take && hdr_recirc) begin
        recirc_r <= 1'b1;
        recirc_update_r <= hdr_update;
        recirc_bit_left_r <= hdr_p - 1'b1;
        recirc_pkt_left_r <= hdr_k - 1'b1;
        recirc_p_last_r <= hdr_p - 1'b1;
      end else if (recirc_stop) begin
        recirc_r <= 1'b0;
      end else if (recirc_r) begin
        if (recirc_done) begin
          recirc_r <= 1'b0;
        end else if (recirc_bit_left_r == '0) begin
          recirc_bit_left_r <= recirc_p_last_r;
          recirc_pkt_left_r <= recirc_pkt_left_r - 1'b1;
        end else begin
          recirc_bit_left_r <= recirc_bit_left_r - 1'b1;
        end
      end

      if (load_take && hdr_recirc) begin
        elapsed_r <= '0;
        captured_r <= '0;
        due_r <= WORD_STEP;
        slot_r <= 1'b0;
      end else begin
        if (recirc_overrun) recirc_update_r <= 1'b0;
        if (load_on_r && load_recirc_r && elapsed_r != COUNT_MAX) elapsed_r <= elapsed_r + 1'b1;
        if (recirc_r) captured_r <= captured_r + 1'b1;
        if (recirc_word) begin
          due_r  <= due_r + WORD_STEP;
          slot_r <= ~slot_r;
        end
      end
    end
  end

  // Bit i of the recirculation goes to buffer bit i mod 2W
  always_ff @(posedge i_clk) begin
    if (recirc_r) buffer_r[elapsed_r[BUF_IDX_W-1:0]] <= i_rep_so;
  end

  always_comb begin
    for (int unsigned i = 0; i < W; i++) bits_mask[i] = PAY_BITS_W'(i) < pay_bits;
  end

  assign ins_mask = (recirc_word && !word_early && !word_late) ? bits_mask : '0;
  assign ins_data = slot_r ? buffer_r[BUF_BITS-1:W] : buffer_r[W-1:0];

  assign overrun  = word_overrun || recirc_overrun || load_refuse;

  // Chain outputs, registered and forced to 0 out of test mode
  always_comb begin
    shift_nxt = 1'b0;
    si_nxt = 1'b0;
    recirc_nxt = 1'b0;
    update_nxt = 1'b0;

    if (reset_hdr) begin
      shift_nxt = 1'b0;
    end else if (word_take) begin
      shift_nxt = 1'b1;
      si_nxt = i_bus_data[0];
    end else if (shift_more) begin
      shift_nxt = 1'b1;
      si_nxt = shift_data_r[0];
    end else if (load_take && hdr_recirc) begin
      shift_nxt  = 1'b1;
      recirc_nxt = 1'b1;
    end else if (recirc_more && !recirc_stop) begin
      shift_nxt  = 1'b1;
      recirc_nxt = 1'b1;
    end

    if (!reset_hdr) begin
      if (shift_last && update_after_r) update_nxt = 1'b1;
      if (recirc_r && recirc_done && recirc_update_r && !recirc_overrun && !recirc_stop) begin
        update_nxt = 1'b1;
      end
    end
    if (rcmd_wr && wr_data[RCMD_UPDATE_BIT]) update_nxt = 1'b1;
    capture_nxt = rcmd_wr && wr_data[RCMD_CAPTURE_BIT];
  end

  // The shifter keeps its count out of test mode, and only the chain sees the gated copies
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      shift_r <= 1'b0;
      shift_out_r <= 1'b0;
      si_r <= 1'b0;
      recirc_si_r <= 1'b0;
      update_r <= 1'b0;
      capture_r <= 1'b0;
    end else begin
      shift_r <= shift_nxt;
      shift_out_r <= shift_nxt && test_mode_nxt;
      si_r <= si_nxt && test_mode_nxt;
      recirc_si_r <= recirc_nxt && test_mode_nxt;
      update_r <= update_nxt && test_mode_nxt;
      capture_r <= capture_nxt && test_mode_nxt;
    end
  end

  // While recirculating, the chain's scan-out goes straight back to its scan-in
  assign o_rep_shift = shift_out_r;
  assign o_rep_si = recirc_si_r ? i_rep_so : si_r;
  assign o_rep_update = update_r;
  assign o_rep_capture = capture_r;
  assign o_test_mode = test_mode_r;

  // Assertions
`ifndef SYNTHESIS
  a_one_shifter :
  assert property (@(posedge i_clk) disable iff (!rst_n) !(word_take && (shift_more || recirc_more))
  );

  a_recirc_shifts :
  assert property (@(posedge i_clk) disable iff (!rst_n) recirc_r |-> shift_r);

  a_functional_values :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !test_mode_r |-> !o_rep_shift && !o_rep_si && !o_rep_update && !o_rep_capture);

  a_insert_only_in_load :
  assert property (@(posedge i_clk) disable iff (!rst_n) ins_mask != '0 |-> recirc_word);

  a_capture_behind_time :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      load_on_r && load_recirc_r && recirc_r |-> captured_r <= elapsed_r);

  a_update_after_shift :
  assert property (@(posedge i_clk) disable iff (!rst_n) update_after_r |-> shift_r && !recirc_r);

  a_no_repair_status :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      !status_r[NSTAT_CFG_ERR] && !status_r[NSTAT_CAP_OVERRUN] && !status_r[NSTAT_CAP_TIMEOUT]
      && !status_r[NSTAT_BUSY_ERR] && !status_r[NSTAT_FAIL]);
`endif

endmodule
