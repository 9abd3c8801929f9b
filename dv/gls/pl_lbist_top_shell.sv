// Gate-level stand-in for pl_lbist_top, so the top-level testbench runs on the synthesized netlist
module pl_lbist_top
  import pl_lbist_pkg::*;
  import pl_lbist_regmap_pkg::*;
#(
    parameter bit HOLD_LATCH_EN = 1'b1,
    parameter bit DECOMP_EN = 1'b1,
    parameter bit MASK_EN = 1'b1,
    parameter int unsigned SE_PIPE_STAGES = 2,
    parameter int unsigned HU_PIPE_STAGES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                i_psel,
    input  logic                i_penable,
    input  logic                i_pwrite,
    input  logic [  ADDR_W-1:0] i_paddr,
    input  logic [  DATA_W-1:0] i_pwdata,
    input  logic [DATA_W/8-1:0] i_pstrb,
    input  logic [         2:0] i_pprot,
    output logic                o_pready,
    output logic [  DATA_W-1:0] o_prdata,
    output logic                o_pslverr,

    // TAP-side test data register
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tdr_select,
    input  logic i_tdr_capture,
    input  logic i_tdr_shift,
    input  logic i_tdr_update,
    input  logic i_tdi,
    output logic o_tdo,

    // Tester channels
    input  logic       [NUM_CHANNELS-1:0] i_chan_in,
    output logic                          o_chan_in_strobe,
    output beat_kind_e                    o_chan_in_kind,
    output logic       [NUM_CHANNELS-1:0] o_chan_out,
    output logic                          o_chan_out_valid,

    // Scan chains
    output logic [NUM_CHAINS-1:0] o_chain_si,
    input  logic [NUM_CHAINS-1:0] i_chain_so,

    // Per-domain controls
    output logic [NUM_DOMAINS-1:0] o_scan_en,
    output logic [NUM_DOMAINS-1:0] o_hold_update,
    output logic [NUM_DOMAINS-1:0] o_clk_gate_en,

    // Status
    output logic o_done,
    output logic o_pass,
    output logic o_fail,
    output logic o_irq,

    // Interval signatures
    output logic                  o_sig_valid,
    output logic [CKPT_IDX_W-1:0] o_sig_index,
    output logic [MISR_WIDTH-1:0] o_sig_value
);

  // The netlist carries no enum type on its ports
  logic [$bits(beat_kind_e)-1:0] chan_in_kind;

  pl_lbist_top_gates u_gates (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_psel          (i_psel),
      .i_penable       (i_penable),
      .i_pwrite        (i_pwrite),
      .i_paddr         (i_paddr),
      .i_pwdata        (i_pwdata),
      .i_pstrb         (i_pstrb),
      .i_pprot         (i_pprot),
      .o_pready        (o_pready),
      .o_prdata        (o_prdata),
      .o_pslverr       (o_pslverr),
      .i_tck           (i_tck),
      .i_trst_n        (i_trst_n),
      .i_tdr_select    (i_tdr_select),
      .i_tdr_capture   (i_tdr_capture),
      .i_tdr_shift     (i_tdr_shift),
      .i_tdr_update    (i_tdr_update),
      .i_tdi           (i_tdi),
      .o_tdo           (o_tdo),
      .i_chan_in       (i_chan_in),
      .o_chan_in_strobe(o_chan_in_strobe),
      .o_chan_in_kind  (chan_in_kind),
      .o_chan_out      (o_chan_out),
      .o_chan_out_valid(o_chan_out_valid),
      .o_chain_si      (o_chain_si),
      .i_chain_so      (i_chain_so),
      .o_scan_en       (o_scan_en),
      .o_hold_update   (o_hold_update),
      .o_clk_gate_en   (o_clk_gate_en),
      .o_done          (o_done),
      .o_pass          (o_pass),
      .o_fail          (o_fail),
      .o_irq           (o_irq),
      .o_sig_valid     (o_sig_valid),
      .o_sig_index     (o_sig_index),
      .o_sig_value     (o_sig_value)
  );

  assign o_chan_in_kind = beat_kind_e'(chan_in_kind);

  // The netlist is synthesized with the default build, so any other build must stop here
  initial begin
    if (!HOLD_LATCH_EN || !DECOMP_EN || !MASK_EN || SE_PIPE_STAGES != 2 || HU_PIPE_STAGES != 2) begin
      $fatal(1, "the gate-level netlist is the default build only");
    end
  end

endmodule
