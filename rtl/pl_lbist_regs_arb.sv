// TDR arbitration of the register block. APB always wins, and the TDR request goes in a cycle
// without an APB access phase. A TDR checkpoint read first fetches its word through read port B
// in a cycle in which the APB setup phase does not use the port, and goes once the fetched word
// is there, so it waits at most one cycle behind APB like any other request.
module pl_lbist_regs_arb
  import pl_lbist_regmap_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32,
    parameter int unsigned SLOT_W = 5,
    parameter logic [NUM_SLOTS-1:0] SLOT_MAPPED = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB access phase and setup-phase checkpoint read
    input logic i_apb_access,
    input logic i_apb_ckpt_read,

    // TDR request
    input logic              i_tdr_valid,
    input logic              i_tdr_write,
    input logic [ADDR_W-1:0] i_tdr_addr,

    // Grant and decoded select
    output logic                 o_tdr_go,
    output logic                 o_tdr_fetch,
    output logic [NUM_SLOTS-1:0] o_tdr_slot,
    output logic                 o_tdr_ckpt_sel
);

  logic tdr_ckpt_read;
  logic tdr_fetched_r;

  // TDR request decode
  always_comb begin
    o_tdr_slot = '0;
    if ((i_tdr_addr[ADDR_W-1:SLOT_W+2] == '0) && (i_tdr_addr[1:0] == 2'b00)) begin
      o_tdr_slot = (NUM_SLOTS'(1) << i_tdr_addr[SLOT_W+1:2]) & SLOT_MAPPED;
    end
    o_tdr_ckpt_sel = (i_tdr_addr[ADDR_W-1:8] == REG_CHECKPOINT0[ADDR_W-1:8]) &&
        (i_tdr_addr[1:0] == 2'b00);
    tdr_ckpt_read = i_tdr_valid && !i_tdr_write && o_tdr_ckpt_sel;
  end

  // Grant and checkpoint fetch
  always_comb begin
    o_tdr_go = i_tdr_valid && !i_apb_access && (!tdr_ckpt_read || tdr_fetched_r);
    o_tdr_fetch = tdr_ckpt_read && !o_tdr_go && !i_apb_ckpt_read;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tdr_fetched_r <= 1'b0;
    end else begin
      tdr_fetched_r <= o_tdr_fetch;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off

  a_tdr_after_apb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tdr_go |-> !i_apb_access);

  a_tdr_not_starved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tdr_valid |-> ##[0:2] o_tdr_go);

  a_tdr_fetch_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tdr_fetch |-> !i_apb_ckpt_read);

  // The request stays until it goes, so a new one arrives with a rising valid
  a_tdr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tdr_valid && !o_tdr_go |=> i_tdr_valid && $stable(i_tdr_write) && $stable(i_tdr_addr));

  // Exact wait: a register goes in its arrival cycle, or in the next one behind an APB access
  // phase. A checkpoint read goes one cycle later, again one more behind APB.
  a_tdr_go_at_arrival :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_tdr_valid) && !tdr_ckpt_read && !i_apb_access |-> o_tdr_go);

  a_tdr_go_after_apb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_tdr_valid) && !tdr_ckpt_read && i_apb_access |=> o_tdr_go);

  a_tdr_ckpt_go :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_tdr_valid) && tdr_ckpt_read ##1 !i_apb_access |-> o_tdr_go);

  a_tdr_ckpt_go_after_apb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(i_tdr_valid) && tdr_ckpt_read ##1 i_apb_access |=> o_tdr_go);

  // verilog_format: on
`endif

endmodule
