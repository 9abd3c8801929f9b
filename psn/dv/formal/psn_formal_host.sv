// Proof harness for the host: no return is dropped for lack of room in the RX FIFO or the stream
// return buffer
module psn_formal_host
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned MAX_RING_LATENCY = 12
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_tp_vld,
    input logic                  i_tp_sof,
    input logic [         W-1:0] i_tp_data,
    input logic [           7:0] i_latency,
    input logic [         W-1:0] i_ring_data,
    input logic                  i_st_tvalid,
    input logic [         W-1:0] i_st_tdata,
    input logic                  i_st_tuser,
    input logic                  i_sr_tready,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic [APB_ADDR_W-1:0] i_paddr,
    input logic [          31:0] i_pwdata,
    input logic [           3:0] i_pstrb,
    input logic [           2:0] i_pprot,
    input logic                  i_fuse_ack,
    input logic [          31:0] i_fuse_data,
    input logic                  i_repair_auto
);

  localparam int unsigned ROUTE_PTR_W = $clog2(ROUTE_DEPTH);
  localparam int unsigned ROUTE_LEVEL_W = $clog2(ROUTE_DEPTH + 1);
  localparam int unsigned COUNT_W = ROUTE_LEVEL_W + 1;
  localparam int unsigned SRC_LSB = 3;

  logic         return_vld;
  logic         return_sof;
  logic         tp_vld;
  logic         tp_sof;
  logic [W-1:0] tp_data;
  logic         ring_vld;
  logic         ring_sof;
  logic [W-1:0] ring_data;
  logic         st_tready;
  logic         sr_tvalid;
  logic [W-1:0] sr_tdata;
  logic         sr_tuser;
  logic         pready;
  logic [ 31:0] prdata;
  logic         pslverr;
  logic         fuse_req;
  logic [  7:0] fuse_addr;
  logic         repair_fail;
  logic         irq;

  psn_host_top #(
      .W               (W),
      .REPAIR_EN       (1'b0),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tp_vld     (i_tp_vld),
      .i_tp_sof     (i_tp_sof),
      .i_tp_data    (i_tp_data),
      .o_tp_vld     (tp_vld),
      .o_tp_sof     (tp_sof),
      .o_tp_data    (tp_data),
      .o_ring_vld   (ring_vld),
      .o_ring_sof   (ring_sof),
      .o_ring_data  (ring_data),
      .i_ring_vld   (return_vld),
      .i_ring_sof   (return_sof),
      .i_ring_data  (i_ring_data),
      .i_st_tvalid  (i_st_tvalid),
      .o_st_tready  (st_tready),
      .i_st_tdata   (i_st_tdata),
      .i_st_tuser   (i_st_tuser),
      .o_sr_tvalid  (sr_tvalid),
      .i_sr_tready  (i_sr_tready),
      .o_sr_tdata   (sr_tdata),
      .o_sr_tuser   (sr_tuser),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_fuse_req   (fuse_req),
      .o_fuse_addr  (fuse_addr),
      .i_fuse_ack   (i_fuse_ack),
      .i_fuse_data  (i_fuse_data),
      .i_repair_auto(i_repair_auto),
      .o_repair_fail(repair_fail),
      .o_irq        (irq)
  );

  // Host state seen by the harness
  logic                     rst_n;
  logic                     stream_push;
  logic                     stream_full;
  logic                     rx_push;
  logic                     rx_full;
  logic                     route_push;
  logic                     route_pop;
  logic                     route_clear;
  logic [  ROUTE_PTR_W-1:0] route_wr;
  logic [  ROUTE_PTR_W-1:0] route_rd;
  logic [ROUTE_LEVEL_W-1:0] route_level;
  source_e                  route_src;

  assign rst_n       = u_dut.rst_n;
  assign stream_push = u_dut.u_return.u_stream_buffer.i_push;
  assign stream_full = u_dut.u_return.u_stream_buffer.o_full;
  assign rx_push     = u_dut.u_return.u_rx_fifo.i_push;
  assign rx_full     = u_dut.u_return.u_rx_fifo.o_full;
  assign route_push  = u_dut.u_return.u_route.push;
  assign route_pop   = u_dut.u_return.u_route.pop;
  assign route_clear = u_dut.u_return.u_route.i_clear;
  assign route_wr    = u_dut.u_return.u_route.wr_ptr_r;
  assign route_rd    = u_dut.u_return.u_route.rd_ptr_r;
  assign route_level = u_dut.u_return.u_route.level_r;
  assign route_src   = u_dut.u_return.i_route_src;

  // Ring model. Every word on o_ring comes back on i_ring exactly i_latency cycles later, with
  // its sof and with any data, because the nodes may change data bits only.
  localparam int unsigned LINE = MAX_RING_LATENCY;

  logic [LINE-1:0] line_vld_r;
  logic [LINE-1:0] line_sof_r;
  logic [LINE-1:0] line_tag_r;
  logic [     7:0] latency_r;
  logic [     7:0] in_ring;

  always_ff @(posedge i_clk) begin
    line_vld_r <= {line_vld_r[LINE-2:0], ring_vld};
    line_sof_r <= {line_sof_r[LINE-2:0], ring_sof};
    latency_r  <= i_latency;
  end

  // Words whose route tag is still in the route FIFO. A flush or a host reset clears the FIFO, so
  // the words then in the ring come back without a tag.
  always_ff @(posedge i_clk) begin
    if (!rst_n || route_clear) line_tag_r <= '0;
    else line_tag_r <= {line_tag_r[LINE-2:0], ring_vld};
  end

  assign return_vld = line_vld_r[i_latency-1'b1];
  assign return_sof = line_sof_r[i_latency-1'b1];

  always_comb begin
    in_ring = 8'(ring_vld);
    for (int i = 0; i < LINE; i++) begin
      if (i < 32'(i_latency)) in_ring += 8'(line_tag_r[i]);
    end
  end

  // Stream and APB tags among the first LINE + 1 route entries, which hold every tag in flight
  logic [    COUNT_W-1:0] stream_tags;
  logic [    COUNT_W-1:0] apb_tags;
  logic [ROUTE_PTR_W-1:0] entry;
  source_e                entry_src;

  always_comb begin
    stream_tags = '0;
    apb_tags = '0;
    for (int i = 0; i <= LINE; i++) begin
      entry = route_rd + ROUTE_PTR_W'(i);
      entry_src = source_e'(u_dut.u_return.u_route.g_ram.u_ram.mem_r[entry][SRC_LSB+:2]);
      if (i < 32'(route_level)) begin
        stream_tags += COUNT_W'(entry_src == SRC_STREAM);
        apb_tags += COUNT_W'(entry_src == SRC_APB);
      end
    end
  end

  // Flush state. Nothing is admitted while flushing, and a word still in the ring has seen no more
  // quiet cycles than its position on the line, so it comes back before the count ends the flush.
  logic       flushing;
  logic [7:0] idle;
  logic       line_after_idle;
  logic       line_tagged;

  assign flushing = u_dut.u_return.flushing_r;
  assign idle = 8'(u_dut.u_return.idle_r);

  always_comb begin
    line_after_idle = 1'b1;
    line_tagged = 1'b1;
    for (int i = 0; i < LINE; i++) begin
      if (i < 32'(i_latency) && line_vld_r[i] && 32'(idle) > i) line_after_idle = 1'b0;
      if (line_tag_r[i] && !line_vld_r[i]) line_tagged = 1'b0;
      if (i + 1 < 32'(i_latency) && line_vld_r[i] && !line_tag_r[i]) line_tagged = 1'b0;
    end
  end

  logic init_r = 1'b1;

  always_ff @(posedge i_clk) init_r <= 1'b0;

  // Environment
  always_ff @(posedge i_clk) begin
    if (init_r) begin
      m_reset_first : assume (!i_rst_n);
    end else begin
      m_latency_fixed : assume (i_latency == latency_r);
    end
    m_latency_range : assume (i_latency != '0 && 32'(i_latency) <= MAX_RING_LATENCY);
  end

  // Properties
  always_ff @(posedge i_clk) begin
    if (!init_r && rst_n) begin
      a_stream_no_overflow : assert (!(stream_push && stream_full));
      a_rx_no_overflow : assert (!(rx_push && rx_full));
    end
  end

  // Invariants for k-induction: the route FIFO holds one tag per word in the ring, and every tag
  // holds one credit of its return
  always_ff @(posedge i_clk) begin
    if (!init_r && rst_n) begin
      l_route_pointers : assert (32'(route_level) <= ROUTE_DEPTH &&
          route_wr == route_rd + ROUTE_PTR_W'(route_level));
      l_route_head : assert (route_level == '0 || u_dut.u_return.u_route.o_head ==
          u_dut.u_return.u_route.g_ram.u_ram.mem_r[route_rd]);
      l_route_in_ring : assert (32'(route_level) <= LINE + 1 &&
          (flushing || route_level == ROUTE_LEVEL_W'(in_ring)));
      if (flushing) begin
        l_flush_ring : assert (line_after_idle && !ring_vld);
        l_flush_empty : assert (route_level == '0 && line_tag_r == '0);
      end else begin
        l_ring_tags : assert (line_tagged && (!return_vld || line_tag_r[i_latency-1'b1] ||
            route_level == '0));
      end
      l_stream_credit : assert (32'(u_dut.u_admit.st_used_r) >= 32'(u_dut.st_level) +
          32'(stream_tags) && 32'(u_dut.u_admit.st_used_r) <= STREAM_RET_DEPTH &&
          (!u_dut.u_admit.tready_r || 32'(u_dut.u_admit.st_used_r) < STREAM_RET_DEPTH));
      l_rx_credit : assert (32'(u_dut.u_admit.rx_used_r) >= 32'(u_dut.rx_level) + 32'(apb_tags) &&
          32'(u_dut.u_admit.rx_used_r) <= RX_DEPTH &&
          (!u_dut.u_admit.tx_ok_r || 32'(u_dut.u_admit.rx_used_r) < RX_DEPTH));
    end
  end

`ifndef FORMAL
  a_stream_no_overflow_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n) !(stream_push && stream_full));
  a_rx_no_overflow_sva :
  assert property (@(posedge i_clk) disable iff (init_r || !rst_n) !(rx_push && rx_full));
`endif

  // Reachability
  always_ff @(posedge i_clk) begin
    if (!init_r && rst_n) begin
      c_stream_return : cover (stream_push && u_dut.u_admit.st_used_r == 8'd2);
      c_rx_return : cover (rx_push && u_dut.u_admit.rx_used_r == 6'd2);
      c_stream_held : cover (u_dut.st_level == 8'd1 && !st_tready && u_dut.u_admit.active_r ==
          SRC_STREAM && u_dut.u_admit.st_used_r == 8'd2);
    end
  end

endmodule
