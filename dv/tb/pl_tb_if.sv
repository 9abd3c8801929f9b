// Testbench interfaces of the LBIST top

interface pl_tb_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
endinterface

interface pl_tb_tdr_if;
  logic tck;
  logic trst_n;
  logic select;
  logic capture;
  logic shift;
  logic update;
  logic tdi;
  logic tdo;
endinterface

interface pl_tb_chan_if (
    input logic clk
);
  logic [7:0] chan_in;
  logic       in_strobe;
  logic [1:0] in_kind;
  logic [7:0] chan_out;
  logic       out_valid;
endinterface

// Everything the monitors observe, plus the few knobs a test turns directly
interface pl_tb_probe_if (
    input logic clk
);
  longint unsigned                    cycle;
  logic                               clk_stop;
  logic                               rst_n;
  logic                               async_in;

  logic                       [  3:0] gate_en;
  logic                       [  3:0] scan_en;
  logic                       [  3:0] hold_update;
  logic                       [  3:0] se_cell;
  logic                       [  3:0] hu_cell;
  logic                       [  3:0] demo_se_cell;
  logic                       [  3:0] demo_hu_cell;
  logic                       [255:0] chain_si;
  logic                       [255:0] chain_so;

  logic                               done;
  logic                               pass;
  logic                               fail;
  logic                               irq;
  logic                               sig_valid;
  logic                       [  4:0] sig_index;
  logic                       [ 63:0] sig_value;

  // What the cell-side checkers need to know of the block's state
  logic                               tm_functional;
  logic                               tm_on;
  logic                               abort_seen;
  pl_lbist_pkg::launch_mode_e         mode;
  logic                       [  7:0] spacing_m1;
  logic                       [  2:0] se_settle;
  logic                       [  2:0] hu_settle;

  longint unsigned                    deadline;

  // Planted wrong response on one model chain
  logic                               flip_armed;
  logic                       [  7:0] flip_chain;
  logic                       [  7:0] flip_cell;
  int unsigned                        flip_pulse;
  logic                               flip_done;
endinterface
