// Reference ring: the host, four scan nodes, two repair nodes and a bus stage after each node,
// with optional extra scan nodes, which have no stage of their own, and bus stages before the
// return to make long rings
module psn_ring
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1,
    parameter int unsigned MAX_RING_LATENCY = 96,
    parameter int unsigned EXTRA_STAGES = 0,
    parameter int unsigned EXTRA_NODES = 0,
    parameter int unsigned MUX_SETTLE = MUX_SETTLE_DEFAULT,
    localparam int unsigned DATA_W = 32,
    localparam int unsigned FUSE_ADDR_W = 8,
    localparam int unsigned SCAN_NODES = 4,
    localparam int unsigned REPAIR_NODES = 2,
    localparam int unsigned NODES = SCAN_NODES + REPAIR_NODES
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

    // Words the host admits into the ring
    output logic         o_ring_vld,
    output logic         o_ring_sof,
    output logic [W-1:0] o_ring_data,

    // Stream in and return
    input  logic         i_st_tvalid,
    output logic         o_st_tready,
    input  logic [W-1:0] i_st_tdata,
    input  logic         i_st_tuser,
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
    output logic o_irq,

    // Scan node cores
    output logic [SCAN_NODES-1:0][MAX_N_CH-1:0] o_si,
    input  logic [SCAN_NODES-1:0][MAX_N_CH-1:0] i_so,
    output logic [SCAN_NODES-1:0]               o_se,
    output logic [SCAN_NODES-1:0]               o_clk_en,
    output logic [SCAN_NODES-1:0]               o_clk_sel_func,
    output logic [SCAN_NODES-1:0]               o_cap_req,
    input  logic [SCAN_NODES-1:0]               i_cap_ack,
    output logic [SCAN_NODES-1:0]               o_test_mode,

    // Repair chains
    output logic [REPAIR_NODES-1:0] o_rep_shift,
    output logic [REPAIR_NODES-1:0] o_rep_si,
    input  logic [REPAIR_NODES-1:0] i_rep_so,
    output logic [REPAIR_NODES-1:0] o_rep_update,
    output logic [REPAIR_NODES-1:0] o_rep_capture,
    output logic [REPAIR_NODES-1:0] o_rep_test_mode,

    // Resets of each node and the stage after it
    input logic [NODES-1:0] i_node_rst_n
);

  localparam int unsigned SCAN_CHANNELS[SCAN_NODES] = '{8, 8, 1, 16};
  localparam int unsigned EXTRA_CHANNELS = 1;

  // Bus points: 0 is the host's output, and each node and each stage drives the next one. The
  // reference nodes and their stages take points 1 to 2 NODES, the extra nodes follow, and the
  // extra stages come last before the return.
  localparam int unsigned EXTRA_FIRST = 2 * NODES;
  localparam int unsigned STAGES_FIRST = EXTRA_FIRST + EXTRA_NODES;
  localparam int unsigned POINTS = STAGES_FIRST + EXTRA_STAGES + 1;

  logic [POINTS-1:0] bus_vld;
  logic [POINTS-1:0] bus_sof;
  logic [POINTS-1:0][W-1:0] bus_data;
  logic [NODES-1:0] node_rst_n;

  assign node_rst_n = i_node_rst_n & {NODES{i_rst_n}};

  // Host
  psn_host_top #(
      .W               (W),
      .REPAIR_EN       (REPAIR_EN),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_host (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tp_vld     (i_tp_vld),
      .i_tp_sof     (i_tp_sof),
      .i_tp_data    (i_tp_data),
      .o_tp_vld     (o_tp_vld),
      .o_tp_sof     (o_tp_sof),
      .o_tp_data    (o_tp_data),
      .o_ring_vld   (bus_vld[0]),
      .o_ring_sof   (bus_sof[0]),
      .o_ring_data  (bus_data[0]),
      .i_ring_vld   (bus_vld[POINTS-1]),
      .i_ring_sof   (bus_sof[POINTS-1]),
      .i_ring_data  (bus_data[POINTS-1]),
      .i_st_tvalid  (i_st_tvalid),
      .o_st_tready  (o_st_tready),
      .i_st_tdata   (i_st_tdata),
      .i_st_tuser   (i_st_tuser),
      .o_sr_tvalid  (o_sr_tvalid),
      .i_sr_tready  (i_sr_tready),
      .o_sr_tdata   (o_sr_tdata),
      .o_sr_tuser   (o_sr_tuser),
      .i_psel       (i_psel),
      .i_penable    (i_penable),
      .i_pwrite     (i_pwrite),
      .i_paddr      (i_paddr),
      .i_pwdata     (i_pwdata),
      .i_pstrb      (i_pstrb),
      .i_pprot      (i_pprot),
      .o_pready     (o_pready),
      .o_prdata     (o_prdata),
      .o_pslverr    (o_pslverr),
      .o_fuse_req   (o_fuse_req),
      .o_fuse_addr  (o_fuse_addr),
      .i_fuse_ack   (i_fuse_ack),
      .i_fuse_data  (i_fuse_data),
      .i_repair_auto(i_repair_auto),
      .o_repair_fail(o_repair_fail),
      .o_irq        (o_irq)
  );

  assign o_ring_vld  = bus_vld[0];
  assign o_ring_sof  = bus_sof[0];
  assign o_ring_data = bus_data[0];

  // Scan nodes 0 to 3. Scan-out bits at and above a node's N_CH are not used.
  for (genvar j = 0; j < SCAN_NODES; j++) begin : g_scan
    localparam int unsigned CHANNELS = SCAN_CHANNELS[j];

    logic [CHANNELS-1:0] si;

    psn_scan_node #(
        .W         (W),
        .N_CH      (CHANNELS),
        .MUX_SETTLE(MUX_SETTLE)
    ) u_node (
        .i_clk         (i_clk),
        .i_rst_n       (node_rst_n[j]),
        .i_bus_vld     (bus_vld[2*j]),
        .i_bus_sof     (bus_sof[2*j]),
        .i_bus_data    (bus_data[2*j]),
        .o_bus_vld     (bus_vld[2*j+1]),
        .o_bus_sof     (bus_sof[2*j+1]),
        .o_bus_data    (bus_data[2*j+1]),
        .o_si          (si),
        .i_so          (i_so[j][CHANNELS-1:0]),
        .o_se          (o_se[j]),
        .o_clk_en      (o_clk_en[j]),
        .o_clk_sel_func(o_clk_sel_func[j]),
        .o_cap_req     (o_cap_req[j]),
        .i_cap_ack     (i_cap_ack[j]),
        .o_test_mode   (o_test_mode[j])
    );

    assign o_si[j] = MAX_N_CH'(si);

    psn_bus_stage #(
        .W(W)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (node_rst_n[j]),
        .i_bus_vld (bus_vld[2*j+1]),
        .i_bus_sof (bus_sof[2*j+1]),
        .i_bus_data(bus_data[2*j+1]),
        .o_bus_vld (bus_vld[2*j+2]),
        .o_bus_sof (bus_sof[2*j+2]),
        .o_bus_data(bus_data[2*j+2])
    );
  end

  // Repair nodes 4 and 5
  for (genvar r = 0; r < REPAIR_NODES; r++) begin : g_repair
    localparam int unsigned INDEX = SCAN_NODES + r;

    psn_repair_node #(
        .W(W)
    ) u_node (
        .i_clk        (i_clk),
        .i_rst_n      (node_rst_n[INDEX]),
        .i_bus_vld    (bus_vld[2*INDEX]),
        .i_bus_sof    (bus_sof[2*INDEX]),
        .i_bus_data   (bus_data[2*INDEX]),
        .o_bus_vld    (bus_vld[2*INDEX+1]),
        .o_bus_sof    (bus_sof[2*INDEX+1]),
        .o_bus_data   (bus_data[2*INDEX+1]),
        .o_rep_shift  (o_rep_shift[r]),
        .o_rep_si     (o_rep_si[r]),
        .i_rep_so     (i_rep_so[r]),
        .o_rep_update (o_rep_update[r]),
        .o_rep_capture(o_rep_capture[r]),
        .o_test_mode  (o_rep_test_mode[r])
    );

    psn_bus_stage #(
        .W(W)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (node_rst_n[INDEX]),
        .i_bus_vld (bus_vld[2*INDEX+1]),
        .i_bus_sof (bus_sof[2*INDEX+1]),
        .i_bus_data(bus_data[2*INDEX+1]),
        .o_bus_vld (bus_vld[2*INDEX+2]),
        .o_bus_sof (bus_sof[2*INDEX+2]),
        .o_bus_data(bus_data[2*INDEX+2])
    );
  end

  // Extra scan nodes with their core inputs tied to 0 and their core outputs left open
  for (genvar e = 0; e < EXTRA_NODES; e++) begin : g_extra_node
    localparam int unsigned POINT = EXTRA_FIRST + e;

    /* verilator lint_off PINCONNECTEMPTY */
    psn_scan_node #(
        .W         (W),
        .N_CH      (EXTRA_CHANNELS),
        .MUX_SETTLE(MUX_SETTLE)
    ) u_node (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_bus_vld     (bus_vld[POINT]),
        .i_bus_sof     (bus_sof[POINT]),
        .i_bus_data    (bus_data[POINT]),
        .o_bus_vld     (bus_vld[POINT+1]),
        .o_bus_sof     (bus_sof[POINT+1]),
        .o_bus_data    (bus_data[POINT+1]),
        .o_si          (),
        .i_so          ('0),
        .o_se          (),
        .o_clk_en      (),
        .o_clk_sel_func(),
        .o_cap_req     (),
        .i_cap_ack     (1'b0),
        .o_test_mode   ()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // Extra stages before the return
  for (genvar s = 0; s < EXTRA_STAGES; s++) begin : g_extra_stage
    localparam int unsigned POINT = STAGES_FIRST + s;

    psn_bus_stage #(
        .W(W)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_bus_vld (bus_vld[POINT]),
        .i_bus_sof (bus_sof[POINT]),
        .i_bus_data(bus_data[POINT]),
        .o_bus_vld (bus_vld[POINT+1]),
        .o_bus_sof (bus_sof[POINT+1]),
        .o_bus_data(bus_data[POINT+1])
    );
  end

  // Assertions
`ifndef SYNTHESIS
  // Every word comes back with its vld and sof after the ring latency, once every part has been
  // out of reset for longer than that
  localparam int unsigned LATENCY = POINTS - 1;
  localparam int unsigned QUIET_W = $clog2(LATENCY + 4);
  localparam logic [QUIET_W-1:0] QUIET_DONE = QUIET_W'(LATENCY + 3);

  logic [QUIET_W-1:0] quiet_r;
  logic [LATENCY-1:0] sent_vld_r;
  logic [LATENCY-1:0] sent_sof_r;

  // The check samples the resets on the clock, which is not a second flop on them
  /* verilator lint_off SYNCASYNCNET */
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || node_rst_n != '1) quiet_r <= '0;
    else if (quiet_r != QUIET_DONE) quiet_r <= quiet_r + 1'b1;
  end
  /* verilator lint_on SYNCASYNCNET */

  if (LATENCY == 1) begin : g_short
    always_ff @(posedge i_clk) begin
      sent_vld_r <= bus_vld[0];
      sent_sof_r <= bus_sof[0];
    end
  end else begin : g_long
    always_ff @(posedge i_clk) begin
      sent_vld_r <= {sent_vld_r[LATENCY-2:0], bus_vld[0]};
      sent_sof_r <= {sent_sof_r[LATENCY-2:0], bus_sof[0]};
    end
  end

  // The count has no value before the first edge in reset, so the check waits for that edge
  a_ring_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) quiet_r == QUIET_DONE
      |-> bus_vld[POINTS-1] == sent_vld_r[LATENCY-1] && bus_sof[POINTS-1] == sent_sof_r[LATENCY-1]);
`endif

endmodule
