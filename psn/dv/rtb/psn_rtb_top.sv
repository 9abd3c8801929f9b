// Repair testbench top
module psn_rtb_top
  import psn_pkg::*;
  import psn_rtb_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit RING_VARIANT = 1'b0
);

  localparam int unsigned MAX_RING_LATENCY = 96;

  logic clk = 1'b0;
  always #(CLK_PERIOD / 2) clk = !clk;

  psn_rtb_apb_if apb (.clk(clk));
  psn_rtb_fuse_if fuse (.clk(clk));
  psn_rtb_probe_if probe (.clk(clk));

  initial probe.cycle = 0;
  always @(posedge clk) probe.cycle <= probe.cycle + 1;

  logic [W-1:0] tp_out_data;
  logic [W-1:0] ring_data;
  logic [W-1:0] ret_data;
  logic [1:0] rep_so;

  // Scan node cores are tied off; the repair chains are modelled
  if (!RING_VARIANT) begin : g_reference
    logic [3:0][15:0] si;
    logic [3:0] clk_sel_func;
    logic [3:0] cap_req;

    psn_ring #(
        .W(W),
        .REPAIR_EN(REPAIR_EN),
        .MAX_RING_LATENCY(MAX_RING_LATENCY)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(probe.rst_n),
        .i_node_rst_n(probe.node_rst_n),
        .i_tp_vld(probe.tp_in_vld),
        .i_tp_sof(probe.tp_in_sof),
        .i_tp_data(probe.tp_in_data[W-1:0]),
        .o_tp_vld(probe.tp_out_vld),
        .o_tp_sof(probe.tp_out_sof),
        .o_tp_data(tp_out_data),
        .i_st_tvalid(1'b0),
        .o_st_tready(),
        .i_st_tdata('0),
        .i_st_tuser(1'b0),
        .o_sr_tvalid(),
        .i_sr_tready(1'b1),
        .o_sr_tdata(),
        .o_sr_tuser(),
        .i_psel(apb.psel),
        .i_penable(apb.penable),
        .i_pwrite(apb.pwrite),
        .i_paddr(apb.paddr),
        .i_pwdata(apb.pwdata),
        .i_pstrb(apb.pstrb),
        .i_pprot(apb.pprot),
        .o_pready(apb.pready),
        .o_prdata(apb.prdata),
        .o_pslverr(apb.pslverr),
        .o_fuse_req(fuse.req),
        .o_fuse_addr(fuse.addr),
        .i_fuse_ack(fuse.ack),
        .i_fuse_data(fuse.data),
        .i_repair_auto(probe.repair_auto),
        .o_repair_fail(probe.repair_fail),
        .o_irq(probe.irq),
        .o_ring_vld(probe.ring_vld),
        .o_ring_sof(probe.ring_sof),
        .o_ring_data(ring_data),
        .o_si(si),
        .i_so('0),
        .o_se(probe.se),
        .o_clk_en(probe.clk_en),
        .o_clk_sel_func(clk_sel_func),
        .o_cap_req(cap_req),
        .i_cap_ack('0),
        .o_test_mode(probe.test_mode),
        .o_rep_shift(probe.rep_shift),
        .o_rep_si(probe.rep_si),
        .i_rep_so(rep_so),
        .o_rep_update(probe.rep_update),
        .o_rep_capture(probe.rep_capture),
        .o_rep_test_mode(probe.rep_test_mode)
    );

    // The reference ring closes its return inside
    assign probe.ret_vld = 1'b0;
    assign probe.ret_sof = 1'b0;
    assign ret_data = '0;
  end else begin : g_variant
    psn_rtb_variant_ring #(
        .W(W),
        .REPAIR_EN(REPAIR_EN)
    ) u_dut (
        .i_clk(clk),
        .i_rst_n(probe.rst_n),
        .i_shape(probe.variant),
        .i_node_rst_n(probe.node_rst_n),
        .i_tp_vld(probe.tp_in_vld),
        .i_tp_sof(probe.tp_in_sof),
        .i_tp_data(probe.tp_in_data[W-1:0]),
        .o_tp_vld(probe.tp_out_vld),
        .o_tp_sof(probe.tp_out_sof),
        .o_tp_data(tp_out_data),
        .i_psel(apb.psel),
        .i_penable(apb.penable),
        .i_pwrite(apb.pwrite),
        .i_paddr(apb.paddr),
        .i_pwdata(apb.pwdata),
        .i_pstrb(apb.pstrb),
        .i_pprot(apb.pprot),
        .o_pready(apb.pready),
        .o_prdata(apb.prdata),
        .o_pslverr(apb.pslverr),
        .o_fuse_req(fuse.req),
        .o_fuse_addr(fuse.addr),
        .i_fuse_ack(fuse.ack),
        .i_fuse_data(fuse.data),
        .i_repair_auto(probe.repair_auto),
        .o_repair_fail(probe.repair_fail),
        .o_irq(probe.irq),
        .o_ring_vld(probe.ring_vld),
        .o_ring_sof(probe.ring_sof),
        .o_ring_data(ring_data),
        .o_ret_vld(probe.ret_vld),
        .o_ret_sof(probe.ret_sof),
        .o_ret_data(ret_data),
        .o_se(probe.se),
        .o_clk_en(probe.clk_en),
        .o_test_mode(probe.test_mode),
        .o_rep_shift(probe.rep_shift),
        .o_rep_si(probe.rep_si),
        .o_rep_update(probe.rep_update),
        .o_rep_capture(probe.rep_capture),
        .o_rep_test_mode(probe.rep_test_mode),
        .i_rep_so(rep_so)
    );
  end

  assign probe.tp_out_data = 32'(tp_out_data);
  assign probe.ring_data = 32'(ring_data);
  assign probe.ret_data = 32'(ret_data);

  for (genvar r = 0; r < 2; r++) begin : g_chain
    psn_rtb_repair_chain #(
        .MAX_CELLS(MAX_CELLS)
    ) u_chain (
        .i_clk(clk),
        .i_chip_rst_n(probe.rst_n),
        .i_shift(probe.rep_shift[r]),
        .i_si(probe.rep_si[r]),
        .i_update(probe.rep_update[r]),
        .i_capture(probe.rep_capture[r]),
        .o_so(rep_so[r]),
        .i_length(probe.chain_length[r]),
        .i_results(probe.results[r]),
        .i_preset(probe.preset[r]),
        .i_preset_cells(probe.preset_cells[r]),
        .o_cells(probe.cells[r]),
        .o_latches(probe.latches[r])
    );
  end

  // The parts' own reset assertions look at registers that are still random in the first
  // cycles from time zero, so they are held off until the first reset has taken hold
  initial begin
    $assertoff;
    #(CLK_PERIOD * 3);
    $asserton;
  end

  initial begin
    psn_rtb_env env;
    psn_rtb_tests tests;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "poweron";
    env = new(probe, apb, fuse, W, REPAIR_EN, RING_VARIANT, MAX_RING_LATENCY);
    tests = new(env);
    env.start();
    tests.run(name);
  end

  // Guard against a hang
  initial begin
    #(64'(CLK_PERIOD) * 400_000);
    $display("ERROR simulation did not finish in 400000 cycles");
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
