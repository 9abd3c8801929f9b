// One register stage of the bus, with its own reset synchronizer
module psn_bus_stage #(
    parameter int unsigned W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_bus_vld,
    input  logic         i_bus_sof,
    input  logic [W-1:0] i_bus_data,
    output logic         o_bus_vld,
    output logic         o_bus_sof,
    output logic [W-1:0] o_bus_data
);

  logic         rst_n;
  logic         vld_r;
  logic         sof_r;
  logic [W-1:0] data_r;

  pl_lbist_rst_sync u_rst_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Idle words carry zeros
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      vld_r  <= 1'b0;
      sof_r  <= 1'b0;
      data_r <= '0;
    end else begin
      vld_r  <= i_bus_vld;
      sof_r  <= i_bus_vld && i_bus_sof;
      data_r <= i_bus_vld ? i_bus_data : '0;
    end
  end

  assign o_bus_vld  = vld_r;
  assign o_bus_sof  = sof_r;
  assign o_bus_data = data_r;

  // Assertions
`ifndef SYNTHESIS
  logic running_r;

  always_ff @(posedge i_clk) running_r <= rst_n;

  a_word_passes :
  assert property (@(posedge i_clk) disable iff (!rst_n) running_r |-> o_bus_vld == $past(
      i_bus_vld
  ) && (!o_bus_vld || (o_bus_sof == $past(
      i_bus_sof
  ) && o_bus_data == $past(
      i_bus_data
  ))));

  a_idle_is_zero :
  assert property (@(posedge i_clk) disable iff (!rst_n) !o_bus_vld |-> !o_bus_sof && o_bus_data == '0);

  a_idle_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> !o_bus_vld);
`endif

endmodule
