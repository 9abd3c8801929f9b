// Ring testbench top
module psn_tb_top
  import psn_pkg::*;
  import psn_model_pkg::*;
  import psn_tb_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1
);

  // Ring shapes: the reference ring, a ring at MAX_RING_LATENCY, one cycle longer, and 63 nodes
  localparam int unsigned SHAPES = 4;
  localparam int unsigned SHAPE_EXTRA_NODES[SHAPES] = '{0, 0, 0, 57};
  localparam int unsigned SHAPE_EXTRA_STAGES[SHAPES] = '{0, 84, 85, 0};
  localparam int unsigned SHAPE_MAX_LATENCY[SHAPES] = '{96, 96, 96, 96};

  logic clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = !clk;

  psn_tb_if dut (.clk(clk));

  initial dut.cycle = 0;
  always @(posedge clk) dut.cycle <= dut.cycle + 1;

  // Only the ring of the test gets a clock
  int unsigned shape = 0;
  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    shape = psn_tb_shape_of(name);
  end

  for (genvar g = 0; g < SHAPES; g++) begin : g_ring
    logic ring_clk;
    logic tp_vld;
    logic tp_sof;
    logic [W-1:0] tp_data;
    logic ring_vld;
    logic ring_sof;
    logic [W-1:0] ring_data;
    logic st_tready;
    logic sr_tvalid;
    logic [W-1:0] sr_tdata;
    logic sr_tuser;
    logic pready;
    logic [31:0] prdata;
    logic pslverr;
    logic fuse_req;
    logic [7:0] fuse_addr;
    logic repair_fail;
    logic irq;
    logic [3:0][15:0] si;
    logic [3:0] se;
    logic [3:0] clk_en;
    logic [3:0] clk_sel_func;
    logic [3:0] cap_req;
    logic [3:0] test_mode;
    logic [1:0] rep_shift;
    logic [1:0] rep_si;
    logic [1:0] rep_update;
    logic [1:0] rep_capture;
    logic [1:0] rep_test_mode;

    assign ring_clk = clk && (shape == g);

    psn_ring #(
        .W(W),
        .REPAIR_EN(REPAIR_EN),
        .MAX_RING_LATENCY(SHAPE_MAX_LATENCY[g]),
        .EXTRA_STAGES(SHAPE_EXTRA_STAGES[g]),
        .EXTRA_NODES(SHAPE_EXTRA_NODES[g])
    ) u_ring (
        .i_clk(ring_clk),
        .i_rst_n(dut.rst_n),
        .i_node_rst_n(dut.node_rst_n),
        .i_tp_vld(dut.tp_vld_i),
        .i_tp_sof(dut.tp_sof_i),
        .i_tp_data(dut.tp_data_i[W-1:0]),
        .o_tp_vld(tp_vld),
        .o_tp_sof(tp_sof),
        .o_tp_data(tp_data),
        .o_ring_vld(ring_vld),
        .o_ring_sof(ring_sof),
        .o_ring_data(ring_data),
        .i_st_tvalid(dut.st_tvalid),
        .o_st_tready(st_tready),
        .i_st_tdata(dut.st_tdata[W-1:0]),
        .i_st_tuser(dut.st_tuser),
        .o_sr_tvalid(sr_tvalid),
        .i_sr_tready(dut.sr_tready),
        .o_sr_tdata(sr_tdata),
        .o_sr_tuser(sr_tuser),
        .i_psel(dut.psel),
        .i_penable(dut.penable),
        .i_pwrite(dut.pwrite),
        .i_paddr(dut.paddr),
        .i_pwdata(dut.pwdata),
        .i_pstrb(dut.pstrb),
        .i_pprot(dut.pprot),
        .o_pready(pready),
        .o_prdata(prdata),
        .o_pslverr(pslverr),
        .o_fuse_req(fuse_req),
        .o_fuse_addr(fuse_addr),
        .i_fuse_ack(dut.fuse_ack),
        .i_fuse_data(dut.fuse_data),
        .i_repair_auto(dut.repair_auto),
        .o_repair_fail(repair_fail),
        .o_irq(irq),
        .o_si(si),
        .i_so(dut.so),
        .o_se(se),
        .o_clk_en(clk_en),
        .o_clk_sel_func(clk_sel_func),
        .o_cap_req(cap_req),
        .i_cap_ack(dut.cap_ack),
        .o_test_mode(test_mode),
        .o_rep_shift(rep_shift),
        .o_rep_si(rep_si),
        .i_rep_so(dut.rep_so),
        .o_rep_update(rep_update),
        .o_rep_capture(rep_capture),
        .o_rep_test_mode(rep_test_mode)
    );
  end

`define PSN_PICK(sig, name) \
  assign dut.sig = (shape == 0) ? g_ring[0].name : (shape == 1) ? g_ring[1].name : \
                   (shape == 2) ? g_ring[2].name : g_ring[3].name;

  `PSN_PICK(tp_vld_o, tp_vld)
  `PSN_PICK(tp_sof_o, tp_sof)
  `PSN_PICK(tp_data_o, tp_data)
  `PSN_PICK(ring_vld, ring_vld)
  `PSN_PICK(ring_sof, ring_sof)
  `PSN_PICK(ring_data, ring_data)
  `PSN_PICK(st_tready, st_tready)
  `PSN_PICK(sr_tvalid, sr_tvalid)
  `PSN_PICK(sr_tdata, sr_tdata)
  `PSN_PICK(sr_tuser, sr_tuser)
  `PSN_PICK(pready, pready)
  `PSN_PICK(prdata, prdata)
  `PSN_PICK(pslverr, pslverr)
  `PSN_PICK(fuse_req, fuse_req)
  `PSN_PICK(fuse_addr, fuse_addr)
  `PSN_PICK(repair_fail, repair_fail)
  `PSN_PICK(irq, irq)
  `PSN_PICK(si, si)
  `PSN_PICK(se, se)
  `PSN_PICK(clk_en, clk_en)
  `PSN_PICK(clk_sel_func, clk_sel_func)
  `PSN_PICK(cap_req, cap_req)
  `PSN_PICK(test_mode, test_mode)
  `PSN_PICK(rep_shift, rep_shift)
  `PSN_PICK(rep_si, rep_si)
  `PSN_PICK(rep_update, rep_update)
  `PSN_PICK(rep_capture, rep_capture)
  `PSN_PICK(rep_test_mode, rep_test_mode)
`undef PSN_PICK

  initial begin
    psn_tb_env env;
    string name;
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    #1;
    env = new(dut, W, REPAIR_EN, shape, SHAPE_EXTRA_NODES[shape], SHAPE_EXTRA_STAGES[shape],
              SHAPE_MAX_LATENCY[shape], seed);
    psn_tb_run_test(env, name);
  end

endmodule
