// Checkpoint table of the register block, in two 32-bit RAMs (low and high words) so that each
// word is written alone. Read port A serves the sequencer's compare. Read port B is shared by the
// APB setup phase and the TDR fetch, so the word is there in the cycle of the access. The RAM
// returns old data when a write meets a read of the same word, so we keep the write data and
// return it instead when the register block flags that collision.
module pl_lbist_regs_ckpt
  import pl_lbist_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Register access in progress
    input logic                    i_apb_access,
    input logic                    i_access_high,
    input logic [  CKPT_IDX_W-1:0] i_access_entry,
    input logic                    i_wr_en,
    input logic [MISR_WIDTH/2-1:0] i_wr_data,

    // Read port B requests
    input logic                  i_apb_read,
    input logic [CKPT_IDX_W-1:0] i_apb_entry,
    input logic                  i_apb_high,
    input logic                  i_tdr_fetch,
    input logic [CKPT_IDX_W-1:0] i_tdr_entry,
    input logic                  i_tdr_high,

    // Write meeting the port B read of the same word
    input logic i_apb_fwd,
    input logic i_tdr_fwd,

    output logic [MISR_WIDTH/2-1:0] o_word,

    // Compare read
    input  logic                  i_rd_en,
    input  logic [CKPT_IDX_W-1:0] i_rd_addr,
    output logic [MISR_WIDTH-1:0] o_rd_data
);

  localparam int unsigned HALF_W = MISR_WIDTH / 2;

  logic                  wr_low;
  logic                  wr_high;
  logic                  rd_low;
  logic                  rd_high;
  logic [CKPT_IDX_W-1:0] rd_entry;
  logic                  apb_fwd_r;
  logic                  tdr_fwd_r;
  logic [    HALF_W-1:0] apb_fwd_data_r;
  logic [    HALF_W-1:0] tdr_fwd_data_r;
  logic [    HALF_W-1:0] low_a;
  logic [    HALF_W-1:0] high_a;
  logic [    HALF_W-1:0] low_b;
  logic [    HALF_W-1:0] high_b;
  logic [    HALF_W-1:0] word_b;
  logic [    HALF_W-1:0] tdr_word;

  // Port use
  assign wr_low   = i_wr_en && !i_access_high;
  assign wr_high  = i_wr_en && i_access_high;
  assign rd_entry = i_apb_read ? i_apb_entry : i_tdr_entry;
  assign rd_low   = i_apb_read ? !i_apb_high : i_tdr_fetch && !i_tdr_high;
  assign rd_high  = i_apb_read ? i_apb_high : i_tdr_fetch && i_tdr_high;

  pl_lbist_ram #(
      .WIDTH (HALF_W),
      .DEPTH (CHECKPOINT_DEPTH),
      .ADDR_W(CKPT_IDX_W)
  ) u_low (
      .i_clk      (i_clk),
      .i_wr_en    (wr_low),
      .i_wr_addr  (i_access_entry),
      .i_wr_data  (i_wr_data),
      .i_rd_en_a  (i_rd_en),
      .i_rd_addr_a(i_rd_addr),
      .o_rd_data_a(low_a),
      .i_rd_en_b  (rd_low),
      .i_rd_addr_b(rd_entry),
      .o_rd_data_b(low_b)
  );

  pl_lbist_ram #(
      .WIDTH (HALF_W),
      .DEPTH (CHECKPOINT_DEPTH),
      .ADDR_W(CKPT_IDX_W)
  ) u_high (
      .i_clk      (i_clk),
      .i_wr_en    (wr_high),
      .i_wr_addr  (i_access_entry),
      .i_wr_data  (i_wr_data),
      .i_rd_en_a  (i_rd_en),
      .i_rd_addr_a(i_rd_addr),
      .o_rd_data_a(high_a),
      .i_rd_en_b  (rd_high),
      .i_rd_addr_b(rd_entry),
      .o_rd_data_b(high_b)
  );

  // Forwarded writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_fwd_r <= 1'b0;
      apb_fwd_data_r <= '0;
      tdr_fwd_r <= 1'b0;
      tdr_fwd_data_r <= '0;
    end else begin
      apb_fwd_r <= i_apb_fwd;
      apb_fwd_data_r <= i_wr_data;
      tdr_fwd_r <= i_tdr_fwd;
      tdr_fwd_data_r <= i_wr_data;
    end
  end

  // Word of the access
  assign o_rd_data = {high_a, low_a};
  assign word_b = i_access_high ? high_b : low_b;
  assign tdr_word = tdr_fwd_r ? tdr_fwd_data_r : word_b;
  assign o_word = i_apb_access ? (apb_fwd_r ? apb_fwd_data_r : word_b) : tdr_word;

`ifndef SYNTHESIS
  // verilog_format: off

  a_port_b_one_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_apb_read && i_tdr_fetch));

  a_apb_fwd_needs_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_fwd |-> i_apb_read && i_wr_en && i_access_entry == i_apb_entry &&
      i_access_high == i_apb_high);

  a_tdr_fwd_needs_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tdr_fwd |-> i_tdr_fetch && i_wr_en && i_access_entry == i_tdr_entry &&
      i_access_high == i_tdr_high);

  // An APB read of the table takes its word from the setup-phase read
  a_apb_word_from_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_apb_read |=> i_apb_access);

  // verilog_format: on
`endif

endmodule
