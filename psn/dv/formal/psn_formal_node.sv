// Proof harness for one scan node: bus transparency, ENUM, shift pulses and settle windows
module psn_formal_node
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned N_CH = 8,
    parameter int unsigned MUX_SETTLE = MUX_SETTLE_DEFAULT,
    // 1: bus, ENUM and shift-pulse properties, 2: settle windows, 0: none
    parameter int unsigned CHECKS = 1,
    // Event whose trace a reach task must find: 1 an unload bit and a second pulse in one LOAD,
    // 2 a single-pulse capture with a settle value of 2, 3 a handshake request
    parameter int unsigned REACH = 0
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_bus_vld,
    input logic            i_bus_sof,
    input logic [   W-1:0] i_bus_data,
    input logic [N_CH-1:0] i_so,
    input logic            i_cap_ack
);

  localparam int unsigned HDR_WORDS = LOAD_HDR_BITS / W;
  localparam int unsigned IDX_W = $clog2(HDR_WORDS);
  localparam int unsigned LEFT_W = HDR_K_W + HDR_P_W;
  localparam int unsigned POS_W = HDR_P_W;
  localparam int unsigned PKT_W = HDR_K_W;
  localparam int unsigned SUM_W = POS_W + 2;
  localparam int unsigned AGE_W = 5;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // Encodings of the capture control's states. Its enum constants cannot be reached from here
  // through the hierarchy, so the values are given, and a wrong one makes a lemma fail.
  localparam logic [4:0] CAPTURE_EXIT_GATE = 5'd2;
  localparam logic [4:0] CAPTURE_ENTRY = 5'd3;
  localparam logic [4:0] CAPTURE_IDLE = 5'd4;
  localparam logic [4:0] CAPTURE_SP_PRE = 5'd5;
  localparam logic [4:0] CAPTURE_SP_PULSE = 5'd6;
  localparam logic [4:0] CAPTURE_SP_POST = 5'd7;
  localparam logic [4:0] CAPTURE_HS_PRE = 5'd8;
  localparam logic [4:0] CAPTURE_HS_SWITCH = 5'd9;
  localparam logic [4:0] CAPTURE_HS_WAIT = 5'd10;
  localparam logic [4:0] CAPTURE_HS_REQ = 5'd11;
  localparam logic [4:0] CAPTURE_HS_ACK = 5'd12;
  localparam logic [4:0] CAPTURE_POST = 5'd15;
  localparam logic [4:0] CAPTURE_SETTLE = 5'd16;

  logic            bus_vld;
  logic            bus_sof;
  logic [   W-1:0] bus_data;
  logic [N_CH-1:0] si;
  logic            se;
  logic            clk_en;
  logic            clk_sel_func;
  logic            cap_req;
  logic            test_mode;

  psn_scan_node #(
      .W         (W),
      .N_CH      (N_CH),
      .MUX_SETTLE(MUX_SETTLE)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bus_vld     (i_bus_vld),
      .i_bus_sof     (i_bus_sof),
      .i_bus_data    (i_bus_data),
      .o_bus_vld     (bus_vld),
      .o_bus_sof     (bus_sof),
      .o_bus_data    (bus_data),
      .o_si          (si),
      .i_so          (i_so),
      .o_se          (se),
      .o_clk_en      (clk_en),
      .o_clk_sel_func(clk_sel_func),
      .o_cap_req     (cap_req),
      .i_cap_ack     (i_cap_ack),
      .o_test_mode   (test_mode)
  );

  // Node state seen by the harness
  logic                      rst_n;
  logic [SLICE_OFFSET_W-1:0] cfg_offset;
  logic [ SLICE_COUNT_W-1:0] cfg_n_si;
  logic [ SLICE_COUNT_W-1:0] cfg_n_so;
  resp_mode_e                cfg_resp;
  logic [ MODE_SETTLE_W-1:0] cfg_settle;
  logic                      load_take;

  assign rst_n      = u_dut.rst_n;
  assign cfg_offset = u_dut.offset_r;
  assign cfg_n_si   = u_dut.n_si_r;
  assign cfg_n_so   = u_dut.n_so_r;
  assign cfg_resp   = u_dut.resp_r;
  assign cfg_settle = u_dut.settle_r;
  assign load_take  = u_dut.load_take;

  // Reference frame tracker
  logic                     in_hdr_r;
  logic                     in_pay_r;
  logic [        IDX_W-1:0] idx_r;
  logic [LOAD_HDR_BITS-1:0] hdr_r;
  frame_type_e              type_r;
  logic                     mine_r;
  logic                     bcast_r;
  logic                     first_r;
  logic [       LEFT_W-1:0] left_r;
  logic [        PKT_W-1:0] k_r;
  logic [        POS_W-1:0] p_r;
  logic [        POS_W-1:0] pos_r;
  logic [        PKT_W-1:0] pkt_r;
  logic [       ADDR_W-1:0] addr_r;
  logic                     addr_vld_r;

  // Slice of the LOAD that the node takes
  logic                     taken_r;
  logic [SLICE_OFFSET_W-1:0] slice_offset_r;
  logic [ SLICE_COUNT_W-1:0] slice_n_si_r;
  logic [ SLICE_COUNT_W-1:0] slice_n_so_r;
  resp_mode_e               slice_resp_r;
  logic [        SUM_W-1:0] si_end_r;
  logic [        POS_W-1:0] pos_next;
  logic [        PKT_W-1:0] pkt_next;

  logic                     sof_word;
  logic                     hdr_word;
  logic [        IDX_W-1:0] idx;
  logic [LOAD_HDR_BITS-1:0] hdr;
  frame_type_e              hdr_type;
  logic                     hdr_last;
  logic                     hdr_good;
  logic [       ADDR_W-1:0] hdr_addr;
  logic [        PKT_W-1:0] hdr_k;
  logic [        POS_W-1:0] hdr_p;
  logic                     pay_word;
  logic                     last_word;
  logic [ ENUM_COUNT_W-1:0] count_in;
  logic [ ENUM_COUNT_W-1:0] count_out;
  logic [         SUM_W-1:0] resp_bits;
  logic                     cfg_legal;

  assign sof_word = i_bus_vld && i_bus_sof;
  assign hdr_word = sof_word || (i_bus_vld && in_hdr_r);
  assign idx = sof_word ? '0 : idx_r;

  always_comb begin
    hdr = hdr_r;
    hdr[idx*W+:W] = i_bus_data;
  end

  assign hdr_type = frame_type_e'(hdr[HDR_TYPE_LSB+:HDR_TYPE_W]);
  assign hdr_last = hdr_word && 32'(idx) == (hdr_type == FRAME_LOAD ? LOAD_HDR_BITS : HDR_BITS) / W - 1;
  assign hdr_addr = hdr[HDR_ADDR_LSB+:HDR_ADDR_W];
  assign hdr_k = hdr[HDR_K_LSB+:HDR_K_W];
  assign hdr_p = hdr[HDR_P_LSB+:HDR_P_W];

  always_comb begin
    hdr_good = hdr_type inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ, FRAME_LOAD, FRAME_CAPTURE,
        FRAME_RESET};
    if (hdr_type == FRAME_LOAD) hdr_good = hdr_good && !(^hdr) && hdr_k != '0 && hdr_p != '0;
    else hdr_good = hdr_good && !(^hdr[HDR_BITS-1:0]);
  end

  // The LOAD length K P is taken from the node's own multiplier, so that the solver never has to
  // prove two multipliers equal. l_fields checks that its operands are the header's K and P.
  logic [LEFT_W-1:0] load_bits;

  assign load_bits = u_dut.u_engine.load_bits;

  assign pay_word  = i_bus_vld && !i_bus_sof && in_pay_r;
  assign last_word = left_r <= LEFT_W'(W);
  assign count_in  = i_bus_data[ENUM_COUNT_W-1:0];
  assign count_out = count_in <= 6'd61 ? count_in + 6'd1 : 6'd63;

  // The LOAD rules of the slice, with the configuration of the cycle h
  always_comb begin
    unique case (cfg_resp)
      RESP_COMPARE: resp_bits = SUM_W'(cfg_n_so) << 1;
      RESP_UNLOAD:  resp_bits = SUM_W'(cfg_n_so);
      default:      resp_bits = '0;
    endcase
    cfg_legal = cfg_n_si != '0 && 32'(cfg_n_si) <= N_CH && 32'(cfg_n_so) <= N_CH &&
        cfg_resp != RESP_RESERVED && SUM_W'(cfg_offset) + SUM_W'(cfg_n_si) + resp_bits <=
        SUM_W'(hdr_p) && 32'(hdr_p) >= W && !(cfg_resp == RESP_UNLOAD && 32'(hdr_p) < 3 * W - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      in_hdr_r   <= 1'b0;
      in_pay_r   <= 1'b0;
      idx_r      <= '0;
      type_r     <= FRAME_NONE;
      addr_r     <= '0;
      addr_vld_r <= 1'b0;
      taken_r    <= 1'b0;
    end else begin
      if (hdr_word) begin
        in_hdr_r <= !hdr_last;
        in_pay_r <= hdr_last && hdr_good && hdr_type inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ,
            FRAME_LOAD};
        idx_r    <= idx + 1'b1;
      end else if (pay_word && last_word) begin
        in_pay_r <= 1'b0;
      end

      if (hdr_last) begin
        type_r  <= hdr_type;
        taken_r <= load_take;
      end

      if (pay_word && first_r && type_r == FRAME_ENUM) begin
        addr_r     <= count_in <= 6'd61 ? count_in : '0;
        addr_vld_r <= count_in <= 6'd61;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (hdr_word) hdr_r <= hdr;
    if (hdr_last) begin
      mine_r     <= hdr_addr == ADDR_BROADCAST || (addr_vld_r && hdr_addr == addr_r);
      bcast_r    <= hdr_addr == ADDR_BROADCAST;
      first_r    <= 1'b1;
      left_r     <= hdr_type == FRAME_LOAD ? load_bits : LEFT_W'(WORD_BITS);
      k_r        <= hdr_k;
      p_r        <= hdr_p;
      pos_r      <= '0;
      pkt_r      <= '0;
      slice_offset_r <= cfg_offset;
      slice_n_si_r <= cfg_n_si;
      slice_n_so_r <= cfg_n_so;
      slice_resp_r <= cfg_resp;
      si_end_r   <= SUM_W'(cfg_offset) + SUM_W'(cfg_n_si) - 1'b1;
    end else if (pay_word) begin
      first_r <= 1'b0;
      left_r  <= left_r - LEFT_W'(W);
      pos_r   <= pos_next;
      pkt_r   <= pkt_next;
    end
  end

  // Position of the word after the next one
  always_comb begin
    pos_next = pos_r + POS_W'(W);
    pkt_next = pkt_r;
    if (SUM_W'(pos_r) + SUM_W'(W) >= SUM_W'(p_r)) begin
      pos_next = POS_W'(SUM_W'(pos_r) + SUM_W'(W) - SUM_W'(p_r));
      pkt_next = pkt_r + 1'b1;
    end
  end

  // Slice of a payload word. Word bit b is packet bit pos + b of packet pkt, or packet bit
  // pos + b - P of the next one. The slice is its three fields in a row from O: scan-in, then
  // the expected or response bits, then the care bits, each field given by its start as a signed
  // distance from word bit 0. Bits of packet K or later are padding.
  localparam int unsigned DIST_W = POS_W + 3;

  typedef logic signed [DIST_W-1:0] distance_t;

  function automatic logic [W-1:0] field_bits(input distance_t start,
                                              input logic [SLICE_COUNT_W-1:0] len);
    for (int b = 0; b < W; b++) begin
      field_bits[b] = distance_t'(b) >= start && distance_t'(b) < start + distance_t'(len);
    end
  endfunction

  function automatic logic [W-1:0] slice_fields(input distance_t start, input distance_t resp_start,
                                                input logic [SLICE_COUNT_W-1:0] n_si,
                                                input logic [SLICE_COUNT_W-1:0] n_so,
                                                input resp_mode_e resp);
    slice_fields = field_bits(start, n_si);
    if (resp inside {RESP_COMPARE, RESP_UNLOAD}) slice_fields |= field_bits(resp_start, n_so);
    if (resp == RESP_COMPARE) slice_fields |= field_bits(resp_start + distance_t'(n_so), n_so);
  endfunction

  distance_t    slice_start;
  distance_t    resp_start;
  logic [W-1:0] slice_next;
  logic         next_in_load;
  logic [W-1:0] unload_this;
  logic [W-1:0] unload_next;

  assign slice_start = distance_t'(slice_offset_r) - distance_t'(pos_r);
  assign resp_start = distance_t'(slice_offset_r) + distance_t'(slice_n_si_r) - distance_t'(pos_r);
  assign next_in_load = 17'(pkt_r) + 17'd1 < 17'(k_r);
  assign slice_next = slice_fields(slice_start, resp_start, slice_n_si_r, slice_n_so_r,
                                   slice_resp_r) | (next_in_load ? slice_fields(
      slice_start + distance_t'(p_r), resp_start + distance_t'(p_r), slice_n_si_r, slice_n_so_r,
      slice_resp_r) : '0);

  // What the node's unload insertion must hold, in the same terms
  assign unload_this = slice_resp_r == RESP_UNLOAD ? field_bits(resp_start, slice_n_so_r) : '0;
  assign unload_next = slice_resp_r == RESP_UNLOAD && next_in_load ?
      field_bits(resp_start + distance_t'(p_r), slice_n_so_r) : '0;

  // The word holds the last scan-in bit of a packet
  function automatic logic holds_si_end(
      input logic [POS_W-1:0] pos, input logic [PKT_W-1:0] pkt, input logic [POS_W-1:0] p,
      input logic [PKT_W-1:0] k, input logic [SUM_W-1:0] last);
    logic this_packet;
    logic next_packet;
    this_packet = last >= SUM_W'(pos) && last < SUM_W'(pos) + SUM_W'(W);
    next_packet = 17'(pkt) + 17'd1 < 17'(k) && last + SUM_W'(p) < SUM_W'(pos) + SUM_W'(W);
    return this_packet || next_packet;
  endfunction

  // Bits that the node may change in the word on the input
  logic [W-1:0] allowed;
  logic         si_end_next;
  logic         pulse_due;

  assign si_end_next = holds_si_end(pos_r, pkt_r, p_r, k_r, si_end_r);
  assign pulse_due   = pay_word && type_r == FRAME_LOAD && taken_r && si_end_next;

  always_comb begin
    allowed = '0;
    if (pay_word) begin
      unique case (type_r)
        FRAME_ENUM: if (first_r) allowed[ENUM_COUNT_W-1:0] = '1;
        FRAME_READ: if (mine_r && !bcast_r) allowed = '1;
        FRAME_LOAD: if (taken_r) allowed = slice_next;
        default: ;
      endcase
    end
  end

  // Previous cycle
  logic                    init_r = 1'b1;
  logic                    checks_r;
  logic                    vld_r;
  logic                    sof_r;
  logic [         W-1:0]   data_r;
  logic [         W-1:0]   allowed_r;
  logic                    enum_word_r;
  logic [ENUM_COUNT_W-1:0] count_out_r;
  logic                    pulse_due_r;
  logic                    load_word_r;
  logic [           1:0]   pulses_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n || load_take) pulses_r <= '0;
    else if (pulse_due && pulses_r != 2'd3) pulses_r <= pulses_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    load_word_r <= pay_word && type_r == FRAME_LOAD && taken_r;
    init_r      <= 1'b0;
    checks_r    <= rst_n;
    vld_r       <= i_bus_vld;
    sof_r       <= sof_word;
    data_r      <= i_bus_vld ? i_bus_data : '0;
    allowed_r   <= allowed;
    enum_word_r <= pay_word && first_r && type_r == FRAME_ENUM;
    count_out_r <= count_out;
    pulse_due_r <= rst_n && pulse_due;
  end

  // Settle windows. A change that ends a capture keeps the settle value of that capture, and
  // every other change takes the MODE register of its cycle.
  logic             se_r;
  logic             test_mode_r;
  logic             test_mode_rr;
  logic             se_change;
  logic [AGE_W-1:0] se_age_r;
  logic [AGE_W-1:0] se_age;
  logic [MODE_SETTLE_W-1:0] settle_ref_r;
  logic [MODE_SETTLE_W-1:0] settle_ref;
  logic             pulse;
  logic             shift_pulse;

  assign se_change = se != se_r;
  assign se_age = se_change ? '0 : se_age_r;
  assign settle_ref = se_change && (!se || (test_mode_r && !test_mode_rr)) ? cfg_settle :
      settle_ref_r;
  assign pulse = clk_en && test_mode;
  assign shift_pulse = pulse && se;

  always_ff @(posedge i_clk) begin
    se_r         <= se;
    test_mode_r  <= test_mode;
    test_mode_rr <= test_mode_r;
    se_age_r     <= se_age == AGE_MAX ? AGE_MAX : se_age + 1'b1;
    settle_ref_r <= settle_ref;
  end

  // Environment
  always_ff @(posedge i_clk) begin
    if (init_r) begin
      m_reset_first : assume (!i_rst_n);
    end
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (CHECKS == 1 && !init_r && checks_r && rst_n) begin
      a_vld_sof_pass : assert (bus_vld == vld_r && bus_sof == sof_r);
      a_idle_zero : assert (bus_vld || bus_data == '0);
      a_outside_slice : assert (((bus_data ^ data_r) & ~allowed_r) == '0);
      if (enum_word_r) begin
        a_enum_count : assert (bus_data[ENUM_COUNT_W-1:0] == count_out_r);
      end
      a_pulse_per_packet : assert (shift_pulse == pulse_due_r);
    end
    if (CHECKS == 2 && !init_r && rst_n) begin
      a_settle : assert (!pulse || 32'(se_age) >= 32'(settle_ref));
    end
    if (CHECKS == 1 && rst_n && load_take) begin
      a_take_legal : assert (hdr_last && hdr_good && hdr_type == FRAME_LOAD && test_mode &&
          u_dut.enable_r && (hdr_addr == ADDR_BROADCAST || (addr_vld_r && hdr_addr == addr_r)) &&
          cfg_legal);
    end
  end

  // Header bits received so far
  logic [LOAD_HDR_BITS-1:0] received;

  assign received = (LOAD_HDR_BITS'(1) << (idx_r * W)) - 1'b1;

  // Invariants that tie the node's state to the tracker, so that k-induction closes
  always_ff @(posedge i_clk) begin
    if (CHECKS != 0 && !init_r && rst_n) begin
      a_enum_address : assert (u_dut.u_engine.addr_vld_r == addr_vld_r &&
          (!addr_vld_r || u_dut.u_engine.addr_r == addr_r));
      l_frame : assert (u_dut.u_engine.in_hdr_r == in_hdr_r && u_dut.u_engine.in_pay_r == in_pay_r &&
          !(in_hdr_r && in_pay_r));
      if (hdr_last && hdr_type == FRAME_LOAD) begin
        l_fields : assert (u_dut.u_engine.hdr_k == hdr_k && u_dut.u_engine.hdr_p == hdr_p);
      end
      if (in_hdr_r) begin
        l_header : assert (u_dut.u_engine.hdr_idx_r == idx_r && idx_r != '0 &&
            32'(idx_r) < (hdr_r[HDR_TYPE_LSB+:HDR_TYPE_W] == FRAME_LOAD ? LOAD_HDR_BITS : HDR_BITS) / W &&
            u_dut.u_engine.parity_r == ^(hdr_r & received) &&
            ((u_dut.u_engine.hdr_r ^ hdr_r) & received) == '0);
      end
      if (in_pay_r) begin
        l_payload : assert (u_dut.u_engine.type_r == type_r && u_dut.u_engine.mine_r == mine_r &&
            u_dut.u_engine.bcast_r == bcast_r && u_dut.u_engine.pay_first_r == first_r &&
            u_dut.u_engine.left_r == left_r && type_r inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ,
            FRAME_LOAD} && left_r != '0);
        if (type_r != FRAME_LOAD) begin
          l_short : assert (left_r == (first_r ? LEFT_W'(WORD_BITS) : LEFT_W'(WORD_BITS - W)));
        end
      end
      l_capture_mode : assert (test_mode == (u_dut.u_capture.state_r > CAPTURE_EXIT_GATE) &&
          (u_dut.u_capture.state_r != CAPTURE_IDLE || (se && !clk_sel_func)) &&
          (!clk_en || !test_mode || u_dut.u_capture.state_r inside {CAPTURE_IDLE,
          CAPTURE_SP_PULSE}) && (u_dut.u_capture.state_r != CAPTURE_SP_PULSE || !se));
      l_slice_active : assert (u_dut.u_slice.active_r == (in_pay_r && type_r == FRAME_LOAD &&
          taken_r));
      if (in_pay_r && type_r == FRAME_LOAD && taken_r) begin
        l_position : assert (u_dut.u_engine.p_r == p_r && u_dut.u_slice.p_r == p_r &&
            32'(p_r) >= W && u_dut.u_engine.pos_r == pos_r && u_dut.u_engine.pkt_r == pkt_r &&
            u_dut.u_engine.pos_after_r == pos_next && u_dut.u_engine.pkt_after_r == pkt_next &&
            pos_r < p_r && u_dut.u_slice.last_pkt_r == k_r - 1'b1 && k_r != '0);
        l_config : assert (slice_offset_r == cfg_offset && slice_n_si_r == cfg_n_si &&
            slice_n_so_r == cfg_n_so && slice_resp_r == cfg_resp && si_end_r == SUM_W'(cfg_offset) +
            SUM_W'(cfg_n_si) - 1'b1 && SUM_W'(p_r) >= SUM_W'(cfg_offset) + SUM_W'(cfg_n_si) +
            resp_bits && cfg_n_si != '0 && u_dut.u_slice.unload_r == (
            cfg_resp == RESP_UNLOAD && cfg_n_so != '0) && test_mode && u_dut.enable_r);
        l_insert : assert (u_dut.u_slice.ins_cur_r == unload_this &&
            u_dut.u_slice.ins_nxt_r == unload_next);
        l_shift : assert ((u_dut.u_slice.end_cur_r[0] || u_dut.u_slice.end_nxt_r[0]) ==
            si_end_next);
        l_capture_idle : assert (u_dut.u_capture.state_r == CAPTURE_IDLE &&
            u_dut.u_capture.window_r == '0 && u_dut.u_capture.se_r);
      end
    end
  end

  // Scan enable, age and settle value in each capture state
  logic [          4:0] capture_state;
  int                   age;
  int                   step;
  int                   settle;

  assign capture_state = u_dut.u_capture.state_r;
  assign age = 32'(se_age);
  assign step = 32'(u_dut.u_capture.step_r);
  assign settle = 32'(u_dut.u_capture.settle_r);

  always_ff @(posedge i_clk) begin
    if (CHECKS == 2 && !init_r && rst_n && test_mode) begin
      if (capture_state == CAPTURE_ENTRY) begin
        l_settle_entry : assert (32'(u_dut.u_capture.window_r) == MUX_SETTLE + 2 + 32'(cfg_settle));
      end
      if (capture_state == CAPTURE_IDLE) begin
        l_settle_idle : assert (se && age + 32'(u_dut.u_capture.window_r) >= 32'(settle_ref));
      end
      if (capture_state != CAPTURE_IDLE && capture_state > 5'd3) begin
        l_settle_value : assert (settle_ref == u_dut.u_capture.settle_r);
      end
      if (capture_state inside {CAPTURE_SP_PRE, CAPTURE_HS_PRE}) begin
        l_settle_pre : assert (!se && age + step == settle - 1);
      end
      if (capture_state == CAPTURE_SP_PULSE) begin
        l_settle_pulse : assert (!se && age == settle);
      end
      if (capture_state inside {CAPTURE_SP_POST, CAPTURE_POST}) begin
        l_settle_post : assert (se && age + step >= settle - 1 && step < settle);
      end
      if (capture_state == CAPTURE_SETTLE) begin
        l_settle_reset : assert (se && age + step >= settle - 1 && step < settle);
      end
      if (capture_state == CAPTURE_HS_SWITCH) begin
        l_settle_switch : assert (!se && age + step == settle + MUX_SETTLE - 1);
      end
      if (capture_state inside {CAPTURE_HS_WAIT, CAPTURE_HS_REQ, CAPTURE_HS_ACK}) begin
        l_settle_handshake : assert (!se && age >= settle + MUX_SETTLE);
      end
    end
  end

`ifndef FORMAL
  a_vld_sof_pass_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r |-> bus_vld == vld_r && bus_sof == sof_r);
  a_idle_zero_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r && !bus_vld |-> bus_data == '0);
  a_outside_slice_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r |-> ((bus_data ^ data_r) & ~allowed_r) == '0);
  a_enum_count_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r && enum_word_r |-> bus_data[ENUM_COUNT_W-1:0] == count_out_r);
  a_enum_address_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r |-> u_dut.u_engine.addr_vld_r == addr_vld_r &&
      (!addr_vld_r || u_dut.u_engine.addr_r == addr_r));
  a_pulse_per_packet_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      checks_r |-> shift_pulse == pulse_due_r);
  a_settle_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n)
      pulse |-> 32'(se_age) >= 32'(settle_ref));
  a_take_legal_sva :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      load_take |-> hdr_last && hdr_good && hdr_type == FRAME_LOAD && cfg_legal);
`endif

  // Reachability
  always_ff @(posedge i_clk) begin
    if (!init_r && checks_r && rst_n) begin
      c_enum_count : cover (enum_word_r && bus_data[ENUM_COUNT_W-1:0] == 6'd3);
      c_read_answer : cover (allowed_r == '1 && bus_data != data_r);
    end
  end

  // Deep events, each found by its own reach task, where a bit-level engine is much faster
  logic unload_seen_r = 1'b0;
  logic reach_event;

  always_ff @(posedge i_clk) begin
    if (!init_r && checks_r && rst_n && load_word_r && (bus_data ^ data_r) != '0) begin
      unload_seen_r <= 1'b1;
    end
  end

  always_comb begin
    unique case (REACH)
      1: reach_event = unload_seen_r && shift_pulse && pulses_r == 2'd2;
      2: reach_event = pulse && !se && !clk_sel_func && settle_ref == 3'd2;
      3: reach_event = cap_req && !se && clk_sel_func;
      default: reach_event = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (REACH != 0 && !init_r && rst_n) begin
      a_reach : assert (!reach_event);
    end
  end

endmodule
