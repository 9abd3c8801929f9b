// Ring of the tops with node 5 chosen at run time: none, a scan node or a repair node
module psn_rtb_variant_ring
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [1:0]       i_shape,
    input  logic [5:0]       i_node_rst_n,
    input  logic             i_tp_vld,
    input  logic             i_tp_sof,
    input  logic [W-1:0]     i_tp_data,
    output logic             o_tp_vld,
    output logic             o_tp_sof,
    output logic [W-1:0]     o_tp_data,
    input  logic             i_psel,
    input  logic             i_penable,
    input  logic             i_pwrite,
    input  logic [11:0]      i_paddr,
    input  logic [31:0]      i_pwdata,
    input  logic [3:0]       i_pstrb,
    input  logic [2:0]       i_pprot,
    output logic             o_pready,
    output logic [31:0]      o_prdata,
    output logic             o_pslverr,
    output logic             o_fuse_req,
    output logic [7:0]       o_fuse_addr,
    input  logic             i_fuse_ack,
    input  logic [31:0]      i_fuse_data,
    input  logic             i_repair_auto,
    output logic             o_repair_fail,
    output logic             o_irq,
    output logic             o_ring_vld,
    output logic             o_ring_sof,
    output logic [W-1:0]     o_ring_data,
    output logic             o_ret_vld,
    output logic             o_ret_sof,
    output logic [W-1:0]     o_ret_data,
    output logic [3:0]       o_se,
    output logic [3:0]       o_clk_en,
    output logic [3:0]       o_test_mode,
    output logic [1:0]       o_rep_shift,
    output logic [1:0]       o_rep_si,
    output logic [1:0]       o_rep_update,
    output logic [1:0]       o_rep_capture,
    output logic [1:0]       o_rep_test_mode,
    input  logic [1:0]       i_rep_so
);

  // Bus after each part: node j drives node_*[j], its stage stage_*[j]
  logic [7:0] node_vld;
  logic [7:0] node_sof;
  logic [7:0][W-1:0] node_data;
  logic [7:0] stage_vld;
  logic [7:0] stage_sof;
  logic [7:0][W-1:0] stage_data;
  logic [7:0] in_vld;
  logic [7:0] in_sof;
  logic [7:0][W-1:0] in_data;
  logic [7:0] node_rst_n;
  logic ret_vld;
  logic ret_sof;
  logic [W-1:0] ret_data;

  // Slots 0 to 3 scan nodes, 4 a repair node, 5 a scan node and 6 a repair node; slots 5
  // and 6 both follow slot 4, and the shape picks which of them returns to the host
  always_comb begin
    in_vld[0] = o_ring_vld;
    in_sof[0] = o_ring_sof;
    in_data[0] = o_ring_data;
    for (int j = 1; j < 6; j++) begin
      in_vld[j] = stage_vld[j-1];
      in_sof[j] = stage_sof[j-1];
      in_data[j] = stage_data[j-1];
    end
    in_vld[6] = stage_vld[4];
    in_sof[6] = stage_sof[4];
    in_data[6] = stage_data[4];
    in_vld[7] = 1'b0;
    in_sof[7] = 1'b0;
    in_data[7] = '0;
    node_rst_n = {1'b1, i_node_rst_n[5], i_node_rst_n};
    case (i_shape)
      2'd1: {ret_vld, ret_sof, ret_data} = {stage_vld[5], stage_sof[5], stage_data[5]};
      2'd2: {ret_vld, ret_sof, ret_data} = {stage_vld[6], stage_sof[6], stage_data[6]};
      default: {ret_vld, ret_sof, ret_data} = {stage_vld[4], stage_sof[4], stage_data[4]};
    endcase
  end

  psn_host_top #(
      .W(W),
      .REPAIR_EN(REPAIR_EN)
  ) u_host (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_tp_vld(i_tp_vld),
      .i_tp_sof(i_tp_sof),
      .i_tp_data(i_tp_data),
      .o_tp_vld(o_tp_vld),
      .o_tp_sof(o_tp_sof),
      .o_tp_data(o_tp_data),
      .o_ring_vld(o_ring_vld),
      .o_ring_sof(o_ring_sof),
      .o_ring_data(o_ring_data),
      .i_ring_vld(ret_vld),
      .i_ring_sof(ret_sof),
      .i_ring_data(ret_data),
      .i_st_tvalid(1'b0),
      .o_st_tready(),
      .i_st_tdata('0),
      .i_st_tuser(1'b0),
      .o_sr_tvalid(),
      .i_sr_tready(1'b1),
      .o_sr_tdata(),
      .o_sr_tuser(),
      .i_psel(i_psel),
      .i_penable(i_penable),
      .i_pwrite(i_pwrite),
      .i_paddr(i_paddr),
      .i_pwdata(i_pwdata),
      .i_pstrb(i_pstrb),
      .i_pprot(i_pprot),
      .o_pready(o_pready),
      .o_prdata(o_prdata),
      .o_pslverr(o_pslverr),
      .o_fuse_req(o_fuse_req),
      .o_fuse_addr(o_fuse_addr),
      .i_fuse_ack(i_fuse_ack),
      .i_fuse_data(i_fuse_data),
      .i_repair_auto(i_repair_auto),
      .o_repair_fail(o_repair_fail),
      .o_irq(o_irq)
  );

  logic [4:0] scan_se;
  logic [4:0] scan_clk_en;
  logic [4:0] scan_test_mode;

  for (genvar j = 0; j < 7; j++) begin : g_slot
    logic slot_rst_n;
    assign slot_rst_n = i_rst_n && node_rst_n[j];

    if (j == 4 || j == 6) begin : g_repair
      localparam int unsigned PORT = j == 4 ? 0 : 1;
      psn_repair_node #(
          .W(W)
      ) u_node (
          .i_clk(i_clk),
          .i_rst_n(slot_rst_n),
          .i_bus_vld(in_vld[j]),
          .i_bus_sof(in_sof[j]),
          .i_bus_data(in_data[j]),
          .o_bus_vld(node_vld[j]),
          .o_bus_sof(node_sof[j]),
          .o_bus_data(node_data[j]),
          .o_rep_shift(o_rep_shift[PORT]),
          .o_rep_si(o_rep_si[PORT]),
          .i_rep_so(i_rep_so[PORT]),
          .o_rep_update(o_rep_update[PORT]),
          .o_rep_capture(o_rep_capture[PORT]),
          .o_test_mode(o_rep_test_mode[PORT])
      );
    end else begin : g_scan
      localparam int unsigned INDEX = j == 5 ? 4 : j;
      psn_scan_node #(
          .W(W),
          .N_CH(1)
      ) u_node (
          .i_clk(i_clk),
          .i_rst_n(slot_rst_n),
          .i_bus_vld(in_vld[j]),
          .i_bus_sof(in_sof[j]),
          .i_bus_data(in_data[j]),
          .o_bus_vld(node_vld[j]),
          .o_bus_sof(node_sof[j]),
          .o_bus_data(node_data[j]),
          .o_si(),
          .i_so(1'b0),
          .o_se(scan_se[INDEX]),
          .o_clk_en(scan_clk_en[INDEX]),
          .o_clk_sel_func(),
          .o_cap_req(),
          .i_cap_ack(1'b0),
          .o_test_mode(scan_test_mode[INDEX])
      );
    end

    psn_bus_stage #(
        .W(W)
    ) u_stage (
        .i_clk(i_clk),
        .i_rst_n(slot_rst_n),
        .i_bus_vld(node_vld[j]),
        .i_bus_sof(node_sof[j]),
        .i_bus_data(node_data[j]),
        .o_bus_vld(stage_vld[j]),
        .o_bus_sof(stage_sof[j]),
        .o_bus_data(stage_data[j])
    );
  end

  assign o_ret_vld = ret_vld;
  assign o_ret_sof = ret_sof;
  assign o_ret_data = ret_data;

  assign o_se = scan_se[3:0];
  assign o_clk_en = scan_clk_en[3:0];
  assign o_test_mode = scan_test_mode[3:0];

  assign node_vld[7] = 1'b0;
  assign node_sof[7] = 1'b0;
  assign node_data[7] = '0;
  assign stage_vld[7] = 1'b0;
  assign stage_sof[7] = 1'b0;
  assign stage_data[7] = '0;

endmodule
