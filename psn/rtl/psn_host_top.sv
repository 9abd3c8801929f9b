// Host of the Passau scan network: admission, return routing, registers and, with REPAIR_EN, the
// repair controller. The bus output to the ring is a register that goes idle from the cycle after
// i_rst_n falls, and every other output is held idle from the first cycle of a reset.
module psn_host_top
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1,
    parameter int unsigned MAX_RING_LATENCY = 96,
    localparam int unsigned DATA_W = 32,
    localparam int unsigned FUSE_ADDR_W = BUFFER_ADDR_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Tester pins
    input  logic         i_tp_vld,
    input  logic         i_tp_sof,
    input  logic [W-1:0] i_tp_data,
    output logic         o_tp_vld,
    output logic         o_tp_sof,
    output logic [W-1:0] o_tp_data,

    // Ring
    output logic         o_ring_vld,
    output logic         o_ring_sof,
    output logic [W-1:0] o_ring_data,
    input  logic         i_ring_vld,
    input  logic         i_ring_sof,
    input  logic [W-1:0] i_ring_data,

    // Stream in
    input  logic         i_st_tvalid,
    output logic         o_st_tready,
    input  logic [W-1:0] i_st_tdata,
    input  logic         i_st_tuser,

    // Stream return
    output logic         o_sr_tvalid,
    input  logic         i_sr_tready,
    output logic [W-1:0] o_sr_tdata,
    output logic         o_sr_tuser,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [    DATA_W-1:0] i_pwdata,
    input  logic [  DATA_W/8-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [    DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Fuse array
    output logic                   o_fuse_req,
    output logic [FUSE_ADDR_W-1:0] o_fuse_addr,
    input  logic                   i_fuse_ack,
    input  logic [     DATA_W-1:0] i_fuse_data,

    input  logic i_repair_auto,
    output logic o_repair_fail,
    output logic o_irq
);

  localparam int unsigned ST_LEVEL_W = $clog2(STREAM_RET_DEPTH + 1);
  localparam int unsigned RX_LEVEL_W = $clog2(RX_DEPTH + 1);
  localparam int unsigned LATENCY_W = 8;
  localparam int unsigned RECORDS_W = 16;
  localparam int unsigned TIMEOUT_W = 16;

  logic rst_n;

  // Admission
  logic st_tready;
  logic ring_vld;
  logic ring_sof;
  logic [W-1:0] ring_data;
  logic route_push;
  source_e route_src;
  logic route_enum_first;
  logic route_enum_count;
  logic route_enum_done;
  source_e active;
  logic repair_owns;
  logic pending;
  logic frame_open;
  logic gap_running;
  logic rx_held;
  logic gap_err;
  logic hdr_err;
  logic trunc;
  logic framing_err;
  logic pin_ignored;

  // Return
  logic tp_vld;
  logic tp_sof;
  logic [W-1:0] tp_data;
  logic sr_tvalid;
  logic [W-1:0] sr_tdata;
  logic sr_tuser;
  logic [ST_LEVEL_W-1:0] st_level;
  logic st_push;
  logic st_pop;
  logic rx_vld;
  logic rx_sof;
  logic [W-1:0] rx_data;
  logic [RX_LEVEL_W-1:0] rx_level;
  logic rx_push;
  logic rx_pop;
  logic flushing;
  logic flushing_nxt;
  logic flush_start;
  logic flush_cmd;
  logic auto_start;
  logic enum_valid;
  logic [ENUM_COUNT_W-1:0] enum_nodes;
  logic [LATENCY_W-1:0] enum_latency;
  logic enum_done;
  logic node_overflow;
  logic latency_err;

  // Registers
  logic pready;
  logic [DATA_W-1:0] prdata;
  logic pslverr;
  logic [1:0] ctrl_src;
  logic [1:0] ctrl_src_nxt;
  logic tx_vld;
  logic tx_sof;
  logic [W-1:0] tx_data;
  logic tx_pop;
  logic irq;

  // Repair controller
  logic rep_request;
  logic rep_granted;
  logic rep_word_vld;
  logic rep_word_sof;
  logic [W-1:0] rep_word_data;
  logic rep_ret_vld;
  logic rep_ret_sof;
  logic [W-1:0] rep_ret_data;
  logic cmd_fuse;
  logic cmd_readback;
  logic cmd_soft;
  logic cmd_write;
  logic [TIMEOUT_W-1:0] fuse_timeout;
  logic fuse_req;
  logic [FUSE_ADDR_W-1:0] fuse_addr;
  logic buf_rd_en;
  logic [BUFFER_ADDR_W-1:0] buf_rd_addr;
  logic [DATA_W-1:0] buf_rd_data;
  repair_state_e repair_state;
  repair_error_e repair_error;
  logic [RECORDS_W-1:0] records;
  logic [DATA_W-1:0] rb_count;
  logic [DATA_W-1:0] rb_crc;
  logic repair_done;
  logic repair_err;
  logic repair_fail;
  logic repair_refused;
  logic repair_lost;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  psn_host_admit #(
      .W(W)
  ) u_admit (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_tp_vld          (i_tp_vld),
      .i_tp_sof          (i_tp_sof),
      .i_tp_data         (i_tp_data),
      .i_st_tvalid       (i_st_tvalid),
      .o_st_tready       (st_tready),
      .i_st_tdata        (i_st_tdata),
      .i_st_tuser        (i_st_tuser),
      .i_tx_vld          (tx_vld),
      .i_tx_sof          (tx_sof),
      .i_tx_data         (tx_data),
      .o_tx_pop          (tx_pop),
      .i_rep_request     (rep_request),
      .i_rep_word_vld    (rep_word_vld),
      .i_rep_word_sof    (rep_word_sof),
      .i_rep_word_data   (rep_word_data),
      .o_rep_granted     (rep_granted),
      .i_ctrl_src        (ctrl_src),
      .i_ctrl_src_nxt    (ctrl_src_nxt),
      .i_flush_cmd       (flush_cmd),
      .i_flush_start     (flush_start),
      .i_flushing        (flushing),
      .i_flushing_nxt    (flushing_nxt),
      .i_st_level        (st_level),
      .i_st_push         (st_push),
      .i_st_pop          (st_pop),
      .i_rx_level        (rx_level),
      .i_rx_push         (rx_push),
      .i_rx_pop          (rx_pop),
      .o_ring_vld        (ring_vld),
      .o_ring_sof        (ring_sof),
      .o_ring_data       (ring_data),
      .o_route_push      (route_push),
      .o_route_src       (route_src),
      .o_route_enum_first(route_enum_first),
      .o_route_enum_count(route_enum_count),
      .o_route_enum_done (route_enum_done),
      .o_active          (active),
      .o_repair_owns     (repair_owns),
      .o_pending         (pending),
      .o_frame_open      (frame_open),
      .o_gap_running     (gap_running),
      .o_rx_held         (rx_held),
      .o_gap_err         (gap_err),
      .o_hdr_err         (hdr_err),
      .o_trunc           (trunc),
      .o_framing_err     (framing_err),
      .o_pin_ignored     (pin_ignored)
  );

  psn_host_return #(
      .W               (W),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_return (
      .i_clk             (i_clk),
      .i_rst_n           (rst_n),
      .i_ring_vld        (i_ring_vld),
      .i_ring_sof        (i_ring_sof),
      .i_ring_data       (i_ring_data),
      .i_route_push      (route_push),
      .i_route_src       (route_src),
      .i_route_enum_first(route_enum_first),
      .i_route_enum_count(route_enum_count),
      .i_route_enum_done (route_enum_done),
      .o_tp_vld          (tp_vld),
      .o_tp_sof          (tp_sof),
      .o_tp_data         (tp_data),
      .o_sr_tvalid       (sr_tvalid),
      .i_sr_tready       (i_sr_tready && rst_n),
      .o_sr_tdata        (sr_tdata),
      .o_sr_tuser        (sr_tuser),
      .o_st_level        (st_level),
      .o_st_push         (st_push),
      .o_st_pop          (st_pop),
      .i_rx_pop          (rx_pop),
      .o_rx_vld          (rx_vld),
      .o_rx_sof          (rx_sof),
      .o_rx_data         (rx_data),
      .o_rx_level        (rx_level),
      .o_rx_push         (rx_push),
      .o_rep_ret_vld     (rep_ret_vld),
      .o_rep_ret_sof     (rep_ret_sof),
      .o_rep_ret_data    (rep_ret_data),
      .i_flush_cmd       (flush_cmd),
      .i_flush_now       (repair_lost),
      .i_repair_auto     (i_repair_auto && REPAIR_EN),
      .o_flush_start     (flush_start),
      .o_flushing        (flushing),
      .o_flushing_nxt    (flushing_nxt),
      .o_auto_start      (auto_start),
      .o_enum_valid      (enum_valid),
      .o_enum_nodes      (enum_nodes),
      .o_enum_latency    (enum_latency),
      .o_enum_done       (enum_done),
      .o_node_overflow   (node_overflow),
      .o_latency_err     (latency_err)
  );

  psn_host_regs #(
      .W               (W),
      .REPAIR_EN       (REPAIR_EN),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_pready        (pready),
      .o_prdata        (prdata),
      .o_pslverr       (pslverr),
      .o_ctrl_src      (ctrl_src),
      .o_ctrl_src_nxt  (ctrl_src_nxt),
      .o_flush_cmd     (flush_cmd),
      .i_repair_owns   (repair_owns),
      .o_tx_vld        (tx_vld),
      .o_tx_sof        (tx_sof),
      .o_tx_data       (tx_data),
      .i_tx_pop        (tx_pop),
      .i_rx_vld        (rx_vld),
      .i_rx_sof        (rx_sof),
      .i_rx_data       (rx_data),
      .i_rx_level      (rx_level),
      .o_rx_pop        (rx_pop),
      .i_active        (active),
      .i_pending       (pending),
      .i_flushing      (flushing),
      .i_frame_open    (frame_open),
      .i_gap_running   (gap_running),
      .i_rx_held       (rx_held),
      .i_gap_err       (gap_err),
      .i_hdr_err       (hdr_err),
      .i_trunc         (trunc),
      .i_framing_err   (framing_err),
      .i_pin_ignored   (pin_ignored),
      .i_node_overflow (node_overflow),
      .i_latency_err   (latency_err),
      .i_enum_valid    (enum_valid),
      .i_enum_nodes    (enum_nodes),
      .i_enum_latency  (enum_latency),
      .i_enum_done     (enum_done),
      .o_cmd_fuse      (cmd_fuse),
      .o_cmd_readback  (cmd_readback),
      .o_cmd_soft      (cmd_soft),
      .o_cmd_write     (cmd_write),
      .o_fuse_timeout  (fuse_timeout),
      .i_repair_state  (repair_state),
      .i_repair_error  (repair_error),
      .i_records       (records),
      .i_rb_count      (rb_count),
      .i_rb_crc        (rb_crc),
      .i_repair_refused(repair_refused),
      .i_repair_done   (repair_done),
      .i_repair_err    (repair_err),
      .o_buf_rd_en     (buf_rd_en),
      .o_buf_rd_addr   (buf_rd_addr),
      .i_buf_rd_data   (buf_rd_data),
      .o_irq           (irq)
  );

  // Repair controller
  if (REPAIR_EN) begin : g_repair
    logic unused_cmd_write;
    assign unused_cmd_write = cmd_write;

    psn_repair_ctrl #(
        .W               (W),
        .MAX_RING_LATENCY(MAX_RING_LATENCY)
    ) u_repair (
        .i_clk         (i_clk),
        .i_rst_n       (rst_n),
        .o_ring_request(rep_request),
        .i_ring_granted(rep_granted),
        .o_word_vld    (rep_word_vld),
        .o_word_sof    (rep_word_sof),
        .o_word_data   (rep_word_data),
        .i_ret_vld     (rep_ret_vld),
        .i_ret_sof     (rep_ret_sof),
        .i_ret_data    (rep_ret_data),
        .i_cmd_fuse    (cmd_fuse),
        .i_cmd_readback(cmd_readback),
        .i_cmd_soft    (cmd_soft),
        .i_auto_start  (auto_start),
        .i_fuse_timeout(fuse_timeout),
        .o_fuse_req    (fuse_req),
        .o_fuse_addr   (fuse_addr),
        .i_fuse_ack    (i_fuse_ack),
        .i_fuse_data   (i_fuse_data),
        .i_buf_rd_en   (buf_rd_en),
        .i_buf_rd_addr (buf_rd_addr),
        .o_buf_rd_data (buf_rd_data),
        .o_state       (repair_state),
        .o_error       (repair_error),
        .o_records     (records),
        .o_rb_count    (rb_count),
        .o_rb_crc      (rb_crc),
        .o_refused     (repair_refused),
        .o_done_pulse  (repair_done),
        .o_error_pulse (repair_err),
        .o_repair_fail (repair_fail)
    );
  end else begin : g_no_repair
    // Any REPAIR_CMD write fails with the not-built code
    logic failed_r;
    logic error_pulse_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        failed_r <= 1'b0;
        error_pulse_r <= 1'b0;
      end else begin
        if (cmd_write) begin
          failed_r <= 1'b1;
        end
        error_pulse_r <= cmd_write;
      end
    end

    assign rep_request = 1'b0;
    assign rep_word_vld = 1'b0;
    assign rep_word_sof = 1'b0;
    assign rep_word_data = '0;
    assign fuse_req = 1'b0;
    assign fuse_addr = '0;
    assign buf_rd_data = '0;
    assign repair_state = failed_r ? REPAIR_FAILED : REPAIR_IDLE;
    assign repair_error = failed_r ? RERR_NOT_BUILT : RERR_NONE;
    assign records = '0;
    assign rb_count = '0;
    assign rb_crc = '0;
    assign repair_done = 1'b0;
    assign repair_err = error_pulse_r;
    assign repair_fail = failed_r;
    assign repair_refused = 1'b0;

    // Inputs of the missing controller
    logic unused_repair;
    assign unused_repair = ^{
      rep_granted,
      rep_ret_vld,
      rep_ret_sof,
      rep_ret_data,
      cmd_fuse,
      cmd_readback,
      cmd_soft,
      auto_start,
      fuse_timeout,
      i_fuse_ack,
      i_fuse_data,
      buf_rd_en,
      buf_rd_addr
    };
  end

  // A run that lost a return leaves stale route tags behind, so we flush. The failure shows as
  // the error pulse with state failed and code 13, one cycle after the controller dropped its
  // request.
  assign repair_lost = REPAIR_EN && repair_err && (repair_state == REPAIR_FAILED) &&
      (repair_error == RERR_RETURN_LOST);

  // Bus output, idle from the cycle after the reset starts
  assign o_ring_vld = ring_vld;
  assign o_ring_sof = ring_sof;
  assign o_ring_data = ring_data;

  // Other outputs, idle from the first cycle of a reset
  assign o_tp_vld = tp_vld && rst_n;
  assign o_tp_sof = tp_sof && rst_n;
  assign o_tp_data = rst_n ? tp_data : '0;
  assign o_st_tready = st_tready && rst_n;
  assign o_sr_tvalid = sr_tvalid && rst_n;
  assign o_sr_tdata = rst_n ? sr_tdata : '0;
  assign o_sr_tuser = sr_tuser && rst_n;
  assign o_pready = pready && rst_n;
  assign o_prdata = rst_n ? prdata : '0;
  assign o_pslverr = pslverr && rst_n;
  assign o_fuse_req = fuse_req && rst_n;
  assign o_fuse_addr = rst_n ? fuse_addr : '0;
  assign o_repair_fail = repair_fail && rst_n;
  assign o_irq = irq && rst_n;


endmodule
