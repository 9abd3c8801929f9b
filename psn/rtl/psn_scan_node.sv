// Scan node: the frame engine on the bus, the node's registers, the slice that loads and compares
// the scan chains, and the capture control that drives scan enable and the test clock cell.
module psn_scan_node
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned N_CH = 8,
    parameter int unsigned MUX_SETTLE = MUX_SETTLE_DEFAULT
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

    // Core
    output logic [N_CH-1:0] o_si,
    input  logic [N_CH-1:0] i_so,
    output logic            o_se,
    output logic            o_clk_en,
    output logic            o_clk_sel_func,
    output logic            o_cap_req,
    input  logic            i_cap_ack,
    output logic            o_test_mode
);

  localparam int unsigned PKT_W = HDR_K_W;
  localparam int unsigned POS_W = HDR_P_W;

  logic rst_n;

  // Frame engine
  logic sof;
  logic trunc;
  logic hdr_vld;
  logic hdr_err;
  frame_type_e hdr_type;
  logic hdr_mine;
  logic [HDR_GAP_W-1:0] hdr_gap;
  logic hdr_first;
  logic [PKT_W-1:0] hdr_k;
  logic [POS_W-1:0] hdr_p;
  logic pay_vld;
  logic pay_last;
  logic [PKT_W-1:0] pay_pkt;
  logic ahead_vld;
  logic [PKT_W-1:0] ahead_pkt;
  logic [POS_W-1:0] ahead_pos;
  logic [W-1:0] ins_mask;
  logic [W-1:0] ins_data;
  logic wr_en;
  logic [REG_IDX_W-1:0] wr_idx;
  logic [WORD_BITS-1:0] wr_data;
  logic [REG_IDX_W-1:0] rd_idx;
  logic [WORD_BITS-1:0] rd_data;

  // Registers
  logic test_mode_r;
  logic enable_r;
  logic [NSTAT_W-1:0] status_r;
  logic [NSTAT_W-1:0] status_set;
  logic [SLICE_OFFSET_W-1:0] offset_r;
  logic [SLICE_COUNT_W-1:0] n_si_r;
  logic [SLICE_COUNT_W-1:0] n_so_r;
  resp_mode_e resp_r;
  logic cap_hs_r;
  logic [MODE_SETTLE_W-1:0] settle_r;
  logic ctrl_wr;
  logic status_wr;
  logic leave;
  logic fail_kept;

  // Parts
  logic load_cfg_ok;
  logic load_take;
  logic shift;
  logic cfg_err;
  logic cap_overrun;
  logic cap_timeout;
  logic busy_err;
  logic fail;
  logic [COUNT16_W-1:0] fail_count;
  logic [COUNT16_W-1:0] first_fail_load;
  logic [PKT_W-1:0] first_fail_packet;
  logic [COUNT16_W-1:0] load_index;
  logic load_active;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // The engine's other decode outputs serve the repair node
  /* verilator lint_off PINCONNECTEMPTY */
  psn_frame_engine #(
      .W          (W),
      .NODE_TYPE  (NODE_TYPE_SCAN),
      .ID_CHANNELS(8'(N_CH))
  ) u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (rst_n),
      .i_bus_vld   (i_bus_vld),
      .i_bus_sof   (i_bus_sof),
      .i_bus_data  (i_bus_data),
      .o_bus_vld   (o_bus_vld),
      .o_bus_sof   (o_bus_sof),
      .o_bus_data  (o_bus_data),
      .o_sof       (sof),
      .o_trunc     (trunc),
      .o_hdr_vld   (hdr_vld),
      .o_hdr_err   (hdr_err),
      .o_hdr_type  (hdr_type),
      .o_hdr_mine  (hdr_mine),
      .o_hdr_bcast (),
      .o_hdr_gap   (hdr_gap),
      .o_hdr_first (hdr_first),
      .o_hdr_last  (),
      .o_hdr_update(),
      .o_hdr_recirc(),
      .o_hdr_k     (hdr_k),
      .o_hdr_p     (hdr_p),
      .o_pay_vld   (pay_vld),
      .o_pay_first (),
      .o_pay_last  (pay_last),
      .o_pay_bits  (),
      .o_pay_pkt   (pay_pkt),
      .o_pay_pos   (),
      .o_ahead_vld (ahead_vld),
      .o_ahead_pkt (ahead_pkt),
      .o_ahead_pos (ahead_pos),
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

  // Register writes
  assign ctrl_wr = wr_en && wr_idx == NREG_CTRL;
  assign status_wr = wr_en && wr_idx == NREG_STATUS;
  assign leave = ctrl_wr && !wr_data[CTRL_TEST_MODE_BIT] && test_mode_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      test_mode_r <= 1'b0;
      enable_r <= 1'b0;
      offset_r <= '0;
      n_si_r <= '0;
      n_so_r <= '0;
      resp_r <= RESP_OFF;
      cap_hs_r <= 1'b0;
      settle_r <= '0;
    end else if (wr_en) begin
      unique case (wr_idx)
        NREG_CTRL: begin
          test_mode_r <= wr_data[CTRL_TEST_MODE_BIT];
          enable_r <= wr_data[CTRL_ENABLE_BIT];
        end
        NREG_SLICE: begin
          offset_r <= wr_data[SLICE_OFFSET_LSB+:SLICE_OFFSET_W];
          n_si_r   <= wr_data[SLICE_NSI_LSB+:SLICE_COUNT_W];
          n_so_r   <= wr_data[SLICE_NSO_LSB+:SLICE_COUNT_W];
        end
        NREG_MODE: begin
          resp_r   <= resp_mode_e'(wr_data[MODE_RESP_LSB+:MODE_RESP_W]);
          cap_hs_r <= wr_data[MODE_CAP_HS_BIT];
          settle_r <= wr_data[MODE_SETTLE_LSB+:MODE_SETTLE_W];
        end
        default: ;
      endcase
    end
  end

  // Sticky status, a set in the cycle of its clear wins
  always_comb begin
    status_set = '0;
    status_set[NSTAT_HDR_ERR] = hdr_err;
    status_set[NSTAT_TRUNC] = trunc;
    status_set[NSTAT_CFG_ERR] = cfg_err;
    status_set[NSTAT_CAP_OVERRUN] = cap_overrun;
    status_set[NSTAT_CAP_TIMEOUT] = cap_timeout;
    status_set[NSTAT_BUSY_ERR] = busy_err;
    status_set[NSTAT_FAIL] = fail;
  end

  always_ff @(posedge i_clk) begin
    if (!rst_n) status_r <= '0;
    else if (status_wr) status_r <= (status_r & ~wr_data[NSTAT_W-1:0]) | status_set;
    else status_r <= status_r | status_set;
  end

  // Register reads
  always_comb begin
    rd_data = '0;
    unique case (rd_idx)
      NREG_CTRL: begin
        rd_data[CTRL_TEST_MODE_BIT] = test_mode_r;
        rd_data[CTRL_ENABLE_BIT] = enable_r;
      end
      NREG_STATUS: rd_data[NSTAT_W-1:0] = status_r;
      NREG_SLICE: begin
        rd_data[SLICE_OFFSET_LSB+:SLICE_OFFSET_W] = offset_r;
        rd_data[SLICE_NSI_LSB+:SLICE_COUNT_W] = n_si_r;
        rd_data[SLICE_NSO_LSB+:SLICE_COUNT_W] = n_so_r;
      end
      NREG_MODE: begin
        rd_data[MODE_RESP_LSB+:MODE_RESP_W] = resp_r;
        rd_data[MODE_CAP_HS_BIT] = cap_hs_r;
        rd_data[MODE_SETTLE_LSB+:MODE_SETTLE_W] = settle_r;
      end
      NREG_FAIL_COUNT: rd_data[COUNT16_W-1:0] = fail_count;
      NREG_FIRST_FAIL: rd_data = {first_fail_packet, first_fail_load};
      NREG_LOAD_INDEX: rd_data[COUNT16_W-1:0] = load_index;
      default: ;
    endcase
  end

  // A fail in the cycle that clears FAIL is a first fail again
  assign fail_kept = status_r[NSTAT_FAIL] && !(status_wr && wr_data[NSTAT_FAIL]);

  psn_scan_slice #(
      .W   (W),
      .N_CH(N_CH)
  ) u_slice (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_offset           (offset_r),
      .i_n_si             (n_si_r),
      .i_n_so             (n_so_r),
      .i_resp             (resp_r),
      .i_hdr_first        (hdr_first),
      .i_hdr_k            (hdr_k),
      .i_hdr_p            (hdr_p),
      .o_cfg_ok           (load_cfg_ok),
      .i_load_take        (load_take),
      .i_trunc            (trunc),
      .i_pay_vld          (pay_vld),
      .i_pay_last         (pay_last),
      .i_pay_pkt          (pay_pkt),
      .i_ahead_vld        (ahead_vld),
      .i_ahead_pkt        (ahead_pkt),
      .i_ahead_pos        (ahead_pos),
      .i_bus_data         (i_bus_data),
      .o_ins_mask         (ins_mask),
      .o_ins_data         (ins_data),
      .i_test_mode_off    (leave),
      .i_so               (i_so),
      .o_si               (o_si),
      .o_shift            (shift),
      .i_fail_count_clear (wr_en && wr_idx == NREG_FAIL_COUNT),
      .i_fail_kept        (fail_kept),
      .o_fail             (fail),
      .o_fail_count       (fail_count),
      .o_first_fail_load  (first_fail_load),
      .o_first_fail_packet(first_fail_packet),
      .o_load_index       (load_index),
      .o_load_active      (load_active)
  );

  psn_scan_capture #(
      .MUX_SETTLE(MUX_SETTLE)
  ) u_capture (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_sof              (sof),
      .i_hdr_vld          (hdr_vld),
      .i_hdr_type         (hdr_type),
      .i_hdr_mine         (hdr_mine),
      .i_hdr_gap          (hdr_gap),
      .i_load_cfg_ok      (load_cfg_ok),
      .o_load_take        (load_take),
      .i_ctrl_wr          (ctrl_wr),
      .i_ctrl_wr_test_mode(wr_data[CTRL_TEST_MODE_BIT]),
      .i_ctrl_wr_enable   (wr_data[CTRL_ENABLE_BIT]),
      .i_test_mode        (test_mode_r),
      .i_enable           (enable_r),
      .i_cap_hs           (cap_hs_r),
      .i_settle           (settle_r),
      .i_shift            (shift),
      .i_cap_ack          (i_cap_ack),
      .o_se               (o_se),
      .o_clk_en           (o_clk_en),
      .o_clk_sel_func     (o_clk_sel_func),
      .o_cap_req          (o_cap_req),
      .o_cfg_err          (cfg_err),
      .o_cap_overrun      (cap_overrun),
      .o_cap_timeout      (cap_timeout),
      .o_busy_err         (busy_err)
  );

  assign o_test_mode = test_mode_r;

  // Assertions
`ifndef SYNTHESIS
  a_shift_in_load :
  assert property (@(posedge i_clk) disable iff (!rst_n) shift |-> load_active && pay_vld);

  a_no_pulse_outside_test_mode :
  assert property (@(posedge i_clk) disable iff (!rst_n) shift |-> test_mode_r);

  a_load_header_good :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      load_take |-> hdr_vld && hdr_type == FRAME_LOAD && hdr_k != '0);

  // Every WRITE cuts an open LOAD first, so a load sees SLICE and MODE as they were at its header
  a_no_write_in_load :
  assert property (@(posedge i_clk) disable iff (!rst_n) wr_en |-> !load_active);

  a_no_repair_status :
  assert property (@(posedge i_clk) disable iff (!rst_n) !status_r[NSTAT_SHIFT_OVERRUN]);
`endif

endmodule
