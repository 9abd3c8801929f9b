// Interfaces of the repair testbench

interface psn_rtb_apb_if (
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

interface psn_rtb_fuse_if (
    input logic clk
);
  logic        req;
  logic [ 7:0] addr;
  logic        ack;
  logic [31:0] data;
endinterface

interface psn_rtb_probe_if (
    input logic clk
);
  localparam int unsigned MAX_CELLS = 256;

  longint unsigned cycle;

  // Resets and straps
  logic rst_n;
  logic [5:0] node_rst_n;
  logic repair_auto;
  logic [1:0] variant;

  // Tester pins
  logic tp_in_vld;
  logic tp_in_sof;
  logic [31:0] tp_in_data;
  logic tp_out_vld;
  logic tp_out_sof;
  logic [31:0] tp_out_data;

  // Host ring output and return
  logic ring_vld;
  logic ring_sof;
  logic [31:0] ring_data;
  logic ret_vld;
  logic ret_sof;
  logic [31:0] ret_data;

  logic irq;
  logic repair_fail;

  // Scan node outputs
  logic [3:0] se;
  logic [3:0] clk_en;
  logic [3:0] test_mode;

  // Repair node outputs
  logic [1:0] rep_shift;
  logic [1:0] rep_si;
  logic [1:0] rep_update;
  logic [1:0] rep_capture;
  logic [1:0] rep_test_mode;

  // Repair chain models
  int unsigned chain_length[2];
  logic [1:0][MAX_CELLS-1:0] cells;
  logic [1:0][MAX_CELLS-1:0] latches;
  logic [1:0][MAX_CELLS-1:0] results;
  logic [1:0] preset;
  logic [1:0][MAX_CELLS-1:0] preset_cells;
endinterface
