// Ports of the reference ring as the testbench sees them

interface psn_tb_if (
    input logic clk
);
  longint unsigned cycle;

  logic                rst_n;
  logic [ 5:0]         node_rst_n;

  logic                tp_vld_i;
  logic                tp_sof_i;
  logic [31:0]         tp_data_i;
  logic                tp_vld_o;
  logic                tp_sof_o;
  logic [31:0]         tp_data_o;

  logic                ring_vld;
  logic                ring_sof;
  logic [31:0]         ring_data;

  logic                st_tvalid;
  logic                st_tready;
  logic [31:0]         st_tdata;
  logic                st_tuser;
  logic                sr_tvalid;
  logic                sr_tready;
  logic [31:0]         sr_tdata;
  logic                sr_tuser;

  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [11:0]         paddr;
  logic [31:0]         pwdata;
  logic [ 3:0]         pstrb;
  logic [ 2:0]         pprot;
  logic                pready;
  logic [31:0]         prdata;
  logic                pslverr;

  logic                fuse_req;
  logic [ 7:0]         fuse_addr;
  logic                fuse_ack;
  logic [31:0]         fuse_data;
  logic                repair_auto;
  logic                repair_fail;
  logic                irq;

  logic [ 3:0][15:0]   si;
  logic [ 3:0][15:0]   so;
  logic [ 3:0]         se;
  logic [ 3:0]         clk_en;
  logic [ 3:0]         clk_sel_func;
  logic [ 3:0]         cap_req;
  logic [ 3:0]         cap_ack;
  logic [ 3:0]         test_mode;
  logic [ 1:0]         rep_shift;
  logic [ 1:0]         rep_si;
  logic [ 1:0]         rep_so;
  logic [ 1:0]         rep_update;
  logic [ 1:0]         rep_capture;
  logic [ 1:0]         rep_test_mode;
endinterface
