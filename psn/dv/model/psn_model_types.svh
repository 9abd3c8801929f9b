// Bus words and the per-cycle inputs and outputs of the ring

typedef struct packed {
  bit        vld;
  bit        sof;
  bit [31:0] data;
} psn_word_t;

localparam psn_word_t PSN_IDLE = '0;

localparam int unsigned PSN_SCAN_NODES = 4;
localparam int unsigned PSN_REPAIR_NODES = 2;
localparam int unsigned PSN_NODES = PSN_SCAN_NODES + PSN_REPAIR_NODES;

typedef struct {
  bit        rst_n;
  bit [5:0]  node_rst_n;
  psn_word_t tp;
  bit        st_tvalid;
  bit [31:0] st_tdata;
  bit        st_tuser;
  bit        sr_tready;
  bit        psel;
  bit        penable;
  bit        pwrite;
  bit [11:0] paddr;
  bit [31:0] pwdata;
  bit [3:0]  pstrb;
  bit        fuse_ack;
  bit [31:0] fuse_data;
  bit        repair_auto;
  bit [15:0] so[PSN_SCAN_NODES];
  bit        cap_ack[PSN_SCAN_NODES];
  bit        rep_so[PSN_REPAIR_NODES];
} psn_ring_in_t;

typedef struct {
  psn_word_t tp;
  psn_word_t ring;
  bit        st_tready;
  bit        sr_tvalid;
  bit [31:0] sr_tdata;
  bit        sr_tuser;
  bit        pready;
  bit [31:0] prdata;
  bit        pslverr;
  bit        fuse_req;
  bit        repair_fail;
  bit        irq;
  bit [15:0] si[PSN_SCAN_NODES];
  bit        se[PSN_SCAN_NODES];
  bit        clk_en[PSN_SCAN_NODES];
  bit        clk_sel_func[PSN_SCAN_NODES];
  bit        cap_req[PSN_SCAN_NODES];
  bit        test_mode[PSN_SCAN_NODES];
  bit        rep_shift[PSN_REPAIR_NODES];
  bit        rep_si[PSN_REPAIR_NODES];
  bit        rep_update[PSN_REPAIR_NODES];
  bit        rep_capture[PSN_REPAIR_NODES];
  bit        rep_test_mode[PSN_REPAIR_NODES];
} psn_ring_out_t;

// Reset synchronizer of one top: in reset while i_rst_n is low and two cycles after
class psn_model_reset;
  bit seen_1 = 1'b0;
  bit seen_2 = 1'b0;

  function bit in_reset(bit rst_n);
    return !rst_n || !seen_1 || !seen_2;
  endfunction

  function void advance(bit rst_n);
    seen_2 = seen_1;
    seen_1 = rst_n;
  endfunction
endclass
