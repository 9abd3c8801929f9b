// Return side of the host. Every valid word back from the ring pops the oldest route tag and goes
// to the source that sent it: the output pins, the stream return buffer, the RX FIFO or the repair
// controller. A flush starts in the cycle after its command, which takes no word and clears the
// route FIFO and the ENUM latency count, and from the next cycle on we discard every return until
// the ring has been idle for MAX_RING_LATENCY cycles. Marks in the route tag find the first word and
// the count word of each ENUM, which give the ring latency and the node count.
module psn_host_return
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter int unsigned MAX_RING_LATENCY = 96,
    localparam int unsigned ST_LEVEL_W = $clog2(STREAM_RET_DEPTH + 1),
    localparam int unsigned RX_LEVEL_W = $clog2(RX_DEPTH + 1),
    localparam int unsigned LATENCY_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Bus back from the last node
    input logic         i_ring_vld,
    input logic         i_ring_sof,
    input logic [W-1:0] i_ring_data,

    // Route tag of each admitted word
    input logic    i_route_push,
    input source_e i_route_src,
    input logic    i_route_enum_first,
    input logic    i_route_enum_count,
    input logic    i_route_enum_done,

    // Tester pins out
    output logic         o_tp_vld,
    output logic         o_tp_sof,
    output logic [W-1:0] o_tp_data,

    // Stream return
    output logic                  o_sr_tvalid,
    input  logic                  i_sr_tready,
    output logic [         W-1:0] o_sr_tdata,
    output logic                  o_sr_tuser,
    output logic [ST_LEVEL_W-1:0] o_st_level,
    output logic                  o_st_push,
    output logic                  o_st_pop,

    // RX FIFO
    input  logic                  i_rx_pop,
    output logic                  o_rx_vld,
    output logic                  o_rx_sof,
    output logic [         W-1:0] o_rx_data,
    output logic [RX_LEVEL_W-1:0] o_rx_level,
    output logic                  o_rx_push,

    // Returns to the repair controller
    output logic         o_rep_ret_vld,
    output logic         o_rep_ret_sof,
    output logic [W-1:0] o_rep_ret_data,

    // Flush
    input  logic i_flush_cmd,
    input  logic i_flush_now,
    input  logic i_repair_auto,
    output logic o_flush_start,
    output logic o_flushing,
    output logic o_flushing_nxt,
    output logic o_auto_start,

    // ENUM result
    output logic                    o_enum_valid,
    output logic [ENUM_COUNT_W-1:0] o_enum_nodes,
    output logic [   LATENCY_W-1:0] o_enum_latency,
    output logic                    o_enum_done,
    output logic                    o_node_overflow,
    output logic                    o_latency_err
);

  localparam int unsigned ROUTE_W = 5;
  localparam int unsigned IDLE_W = 8;
  localparam int unsigned COUNT_W = 9;
  localparam int unsigned ROUTE_LEVEL_W = $clog2(ROUTE_DEPTH + 1);

  if (MAX_RING_LATENCY < 1 || MAX_RING_LATENCY > 255) begin : g_bad_latency
    $error("psn_host_return: MAX_RING_LATENCY must be 1 to 255");
  end

  typedef struct packed {
    source_e src;
    logic    enum_first;
    logic    enum_count;
    logic    enum_done;
  } route_t;

  // Flush
  logic flush_req_r;
  logic flush_start;
  logic flushing_nxt, flushing_r;
  logic [IDLE_W-1:0] idle_nxt, idle_r;
  logic flush_end;
  logic first_flush_r;
  logic auto_start_r;

  // Routing
  route_t route_in;
  route_t route_head;
  logic route_empty;
  logic route_full;
  logic [ROUTE_LEVEL_W-1:0] route_level;
  logic ret;
  logic route_pop;
  logic to_pins;
  logic to_stream;
  logic to_apb;
  logic to_repair;

  logic tp_vld_r;
  logic tp_sof_r;
  logic [W-1:0] tp_data_r;
  logic rep_vld_r;
  logic rep_sof_r;
  logic [W-1:0] rep_data_r;

  // Return buffers
  logic [W:0] st_head;
  logic st_empty;
  logic st_full;
  logic st_pop;
  logic [W:0] rx_head;
  logic rx_empty;
  logic rx_full;

  // ENUM result
  logic lat_run_nxt, lat_run_r;
  logic [COUNT_W-1:0] lat_count_nxt, lat_count_r;
  logic [COUNT_W-1:0] latency_nxt, latency_r;
  logic [ENUM_COUNT_W-1:0] count_hold_nxt, count_hold_r;
  logic enum_stop;
  logic enum_start;
  logic enum_done;
  logic [ENUM_COUNT_W-1:0] enum_nodes;
  logic enum_valid_r;
  logic [ENUM_COUNT_W-1:0] enum_nodes_r;
  logic [LATENCY_W-1:0] enum_latency_r;

  // Flush
  // A lost return starts the flush at once, because the controller has dropped the ring and no
  // other source owns it yet.
  always_comb begin
    flush_start = flush_req_r || i_flush_now;
    flush_end = flushing_r && !i_ring_vld && (32'(idle_r) + 1 == MAX_RING_LATENCY);
    flushing_nxt = flush_start || (flushing_r && !flush_end);
    idle_nxt = '0;
    if (flushing_r && !i_ring_vld && !flush_end) begin
      idle_nxt = idle_r + 1'b1;
    end
    if (flush_start) begin
      idle_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_req_r <= 1'b0;
      flushing_r <= 1'b1;
      idle_r <= '0;
      first_flush_r <= 1'b1;
      auto_start_r <= 1'b0;
    end else begin
      flush_req_r <= i_flush_cmd;
      flushing_r <= flushing_nxt;
      idle_r <= idle_nxt;
      if (flush_end && !flush_start) begin
        first_flush_r <= 1'b0;
      end
      auto_start_r <= flush_end && !flush_start && first_flush_r && i_repair_auto;
    end
  end

  // Route FIFO
  always_comb begin
    route_in.src = i_route_src;
    route_in.enum_first = i_route_enum_first;
    route_in.enum_count = i_route_enum_count;
    route_in.enum_done = i_route_enum_done;
  end

  psn_fifo #(
      .WIDTH(ROUTE_W),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (flush_start),
      .i_push     (i_route_push),
      .i_push_data(route_in),
      .i_pop      (route_pop),
      .o_head     (route_head),
      .o_empty    (route_empty),
      .o_full     (route_full),
      .o_level    (route_level)
  );

  // Routing
  // A return with no tag left can only be a word of an older frame that came back after the
  // flush, so it is dropped like the returns inside the flush.
  always_comb begin
    ret = i_ring_vld && !flushing_r;
    route_pop = ret && !route_empty;
    to_pins = route_pop && (route_head.src == SRC_PINS);
    to_stream = route_pop && (route_head.src == SRC_STREAM);
    to_apb = route_pop && (route_head.src == SRC_APB);
    to_repair = route_pop && (route_head.src == SRC_REPAIR);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tp_vld_r   <= 1'b0;
      tp_sof_r   <= 1'b0;
      tp_data_r  <= '0;
      rep_vld_r  <= 1'b0;
      rep_sof_r  <= 1'b0;
      rep_data_r <= '0;
    end else begin
      tp_vld_r   <= to_pins;
      tp_sof_r   <= to_pins && i_ring_sof;
      tp_data_r  <= to_pins ? i_ring_data : '0;
      rep_vld_r  <= to_repair;
      rep_sof_r  <= to_repair && i_ring_sof;
      rep_data_r <= to_repair ? i_ring_data : '0;
    end
  end

  // Stream return buffer
  assign st_pop = !st_empty && i_sr_tready;

  psn_fifo #(
      .WIDTH(W + 1),
      .DEPTH(STREAM_RET_DEPTH)
  ) u_stream_buffer (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_push     (to_stream),
      .i_push_data({i_ring_sof, i_ring_data}),
      .i_pop      (st_pop),
      .o_head     (st_head),
      .o_empty    (st_empty),
      .o_full     (st_full),
      .o_level    (o_st_level)
  );

  // RX FIFO
  psn_fifo #(
      .WIDTH(W + 1),
      .DEPTH(RX_DEPTH)
  ) u_rx_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_push     (to_apb),
      .i_push_data({i_ring_sof, i_ring_data}),
      .i_pop      (i_rx_pop),
      .o_head     (rx_head),
      .o_empty    (rx_empty),
      .o_full     (rx_full),
      .o_level    (o_rx_level)
  );

  // ENUM latency
  // A second ENUM admitted while the first is still out does not restart the count, because
  // both see the same ring and the first one returns first.
  always_comb begin
    enum_start = i_route_push && i_route_enum_first;
    enum_stop = route_pop && route_head.enum_first && lat_run_r;
    lat_run_nxt = enum_start || (lat_run_r && !enum_stop);
    lat_count_nxt = lat_count_r;
    if (enum_start && (!lat_run_r || enum_stop)) begin
      lat_count_nxt = '0;
    end else if (lat_run_r && (lat_count_r != '1)) begin
      lat_count_nxt = lat_count_r + 1'b1;
    end
    if (flush_start) begin
      lat_run_nxt = 1'b0;
    end
    latency_nxt = enum_stop ? lat_count_r : latency_r;
  end

  // ENUM count word
  always_comb begin
    count_hold_nxt = count_hold_r;
    if (route_pop && route_head.enum_count) begin
      count_hold_nxt = i_ring_data[ENUM_COUNT_W-1:0];
    end
    enum_done  = route_pop && route_head.enum_done;
    enum_nodes = route_head.enum_count ? i_ring_data[ENUM_COUNT_W-1:0] : count_hold_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lat_run_r <= 1'b0;
      lat_count_r <= '0;
      latency_r <= '0;
      count_hold_r <= '0;
      enum_valid_r <= 1'b0;
      enum_nodes_r <= '0;
      enum_latency_r <= '0;
    end else begin
      lat_run_r <= lat_run_nxt;
      lat_count_r <= lat_count_nxt;
      latency_r <= latency_nxt;
      count_hold_r <= count_hold_nxt;
      if (enum_done) begin
        enum_valid_r   <= 1'b1;
        enum_nodes_r   <= enum_nodes;
        enum_latency_r <= (latency_r > COUNT_W'(255)) ? '1 : latency_r[LATENCY_W-1:0];
      end
    end
  end

  // Outputs
  assign o_tp_vld = tp_vld_r;
  assign o_tp_sof = tp_sof_r;
  assign o_tp_data = tp_data_r;

  assign o_sr_tvalid = !st_empty;
  assign o_sr_tdata = st_head[W-1:0];
  assign o_sr_tuser = st_head[W];
  assign o_st_push = to_stream;
  assign o_st_pop = st_pop;

  assign o_rx_vld = !rx_empty;
  assign o_rx_sof = rx_head[W];
  assign o_rx_data = rx_head[W-1:0];
  assign o_rx_push = to_apb;

  assign o_rep_ret_vld = rep_vld_r;
  assign o_rep_ret_sof = rep_sof_r;
  assign o_rep_ret_data = rep_data_r;

  assign o_flush_start = flush_start;
  assign o_flushing = flushing_r;
  assign o_flushing_nxt = flushing_nxt;
  assign o_auto_start = auto_start_r;

  assign o_enum_valid = enum_valid_r;
  assign o_enum_nodes = enum_nodes_r;
  assign o_enum_latency = enum_latency_r;
  assign o_enum_done = enum_done;
  assign o_node_overflow = enum_done && (enum_nodes == ENUM_OVERFLOW);
  assign o_latency_err = enum_done && (32'(latency_r) > MAX_RING_LATENCY);

  // The route FIFO's level is not needed
  logic unused_level;
  assign unused_level = ^route_level;

`ifndef SYNTHESIS
  // verilog_format: off
  // No return is ever dropped for lack of room
  a_no_stream_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      to_stream |-> !st_full);

  a_no_rx_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      to_apb |-> !rx_full);

  a_route_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_route_push |-> !route_full);

  // Only a pin word taken in the last flushing cycle gets a route tag during a flush
  a_no_push_flushing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_route_push |-> !flushing_nxt);

  // Nothing of an older frame is left once a flush has started
  a_flush_clears_routes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flush_start |=> route_empty && !lat_run_r);

  a_flush_discards :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flushing_r |-> !to_pins && !to_stream && !to_apb && !to_repair);

  a_one_destination :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({to_pins, to_stream, to_apb, to_repair}));

  a_rx_pop_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rx_pop |-> !rx_empty);

  // AXI stream return: a word offered and not taken stays
  a_sr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_sr_tvalid && !i_sr_tready |=> o_sr_tvalid && $stable(o_sr_tdata) && $stable(o_sr_tuser));

  a_flush_idle_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(idle_r) < MAX_RING_LATENCY);
  // verilog_format: on
`endif

endmodule
