// APB4 register file of the host. We decode the address in every cycle that precedes an access
// phase, so the access phase reads and writes from flops and completes at once. A read of the
// buffer window is the one exception: its first access cycle sends the read to the repair
// controller and holds o_pready low, and the data is returned in the next cycle.
module psn_host_regs
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    parameter bit REPAIR_EN = 1'b1,
    parameter int unsigned MAX_RING_LATENCY = 96,
    localparam int unsigned RX_LEVEL_W = $clog2(RX_DEPTH + 1),
    localparam int unsigned DATA_W = 32,
    localparam int unsigned LATENCY_W = 8,
    localparam int unsigned RECORDS_W = 16,
    localparam int unsigned TIMEOUT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [    DATA_W-1:0] i_pwdata,
    input  logic [  DATA_W/8-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [    DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // Control
    output logic [1:0] o_ctrl_src,
    output logic [1:0] o_ctrl_src_nxt,
    output logic       o_flush_cmd,
    input  logic       i_repair_owns,

    // TX FIFO head
    output logic         o_tx_vld,
    output logic         o_tx_sof,
    output logic [W-1:0] o_tx_data,
    input  logic         i_tx_pop,

    // RX FIFO head
    input  logic                  i_rx_vld,
    input  logic                  i_rx_sof,
    input  logic [         W-1:0] i_rx_data,
    input  logic [RX_LEVEL_W-1:0] i_rx_level,
    output logic                  o_rx_pop,

    // Status
    input source_e i_active,
    input logic    i_pending,
    input logic    i_flushing,
    input logic    i_frame_open,
    input logic    i_gap_running,
    input logic    i_rx_held,

    // Error events
    input logic i_gap_err,
    input logic i_hdr_err,
    input logic i_trunc,
    input logic i_framing_err,
    input logic i_pin_ignored,
    input logic i_node_overflow,
    input logic i_latency_err,

    // ENUM result
    input logic                    i_enum_valid,
    input logic [ENUM_COUNT_W-1:0] i_enum_nodes,
    input logic [   LATENCY_W-1:0] i_enum_latency,
    input logic                    i_enum_done,

    // Repair controller
    output logic                              o_cmd_fuse,
    output logic                              o_cmd_readback,
    output logic                              o_cmd_soft,
    output logic                              o_cmd_write,
    output logic          [    TIMEOUT_W-1:0] o_fuse_timeout,
    input  repair_state_e                     i_repair_state,
    input  repair_error_e                     i_repair_error,
    input  logic          [    RECORDS_W-1:0] i_records,
    input  logic          [       DATA_W-1:0] i_rb_count,
    input  logic          [       DATA_W-1:0] i_rb_crc,
    input  logic                              i_repair_refused,
    input  logic                              i_repair_done,
    input  logic                              i_repair_err,
    output logic                              o_buf_rd_en,
    output logic          [BUFFER_ADDR_W-1:0] o_buf_rd_addr,
    input  logic          [       DATA_W-1:0] i_buf_rd_data,

    output logic o_irq
);

  localparam int unsigned TX_LEVEL_W = $clog2(TX_DEPTH + 1);
  localparam int unsigned NUM_SLOTS = 17;
  localparam int unsigned SLOT_W = 5;
  localparam int unsigned LOW_PAGE_BITS = SLOT_W + 2;
  localparam int unsigned WINDOW_LSB = 10;

  function automatic int unsigned slot_of(logic [APB_ADDR_W-1:0] address);
    return 32'(address) >> 2;
  endfunction

  localparam int unsigned SLOT_ID = slot_of(HREG_ID);
  localparam int unsigned SLOT_CTRL = slot_of(HREG_CTRL);
  localparam int unsigned SLOT_STATUS = slot_of(HREG_STATUS);
  localparam int unsigned SLOT_ERR = slot_of(HREG_ERR);
  localparam int unsigned SLOT_ENUM = slot_of(HREG_ENUM);
  localparam int unsigned SLOT_TX_DATA = slot_of(HREG_TX_DATA);
  localparam int unsigned SLOT_TX_DATA_SOF = slot_of(HREG_TX_DATA_SOF);
  localparam int unsigned SLOT_RX_DATA = slot_of(HREG_RX_DATA);
  localparam int unsigned SLOT_FIFO_STATUS = slot_of(HREG_FIFO_STATUS);
  localparam int unsigned SLOT_IRQ_STATUS = slot_of(HREG_IRQ_STATUS);
  localparam int unsigned SLOT_IRQ_ENABLE = slot_of(HREG_IRQ_ENABLE);
  localparam int unsigned SLOT_REPAIR_CMD = slot_of(HREG_REPAIR_CMD);
  localparam int unsigned SLOT_REPAIR_STATUS = slot_of(HREG_REPAIR_STATUS);
  localparam int unsigned SLOT_FUSE_TIMEOUT = slot_of(HREG_FUSE_TIMEOUT);
  localparam int unsigned SLOT_RB_COUNT = slot_of(HREG_RB_COUNT);
  localparam int unsigned SLOT_RB_CRC = slot_of(HREG_RB_CRC);

  localparam logic [NUM_SLOTS-1:0] SLOT_READ_ONLY =
      (NUM_SLOTS'(1) << SLOT_ID) |
      (NUM_SLOTS'(1) << SLOT_STATUS) |
      (NUM_SLOTS'(1) << SLOT_ENUM) |
      (NUM_SLOTS'(1) << SLOT_RX_DATA) |
      (NUM_SLOTS'(1) << SLOT_FIFO_STATUS) |
      (NUM_SLOTS'(1) << SLOT_REPAIR_STATUS) |
      (NUM_SLOTS'(1) << SLOT_RB_COUNT) |
      (NUM_SLOTS'(1) << SLOT_RB_CRC);
  localparam logic [NUM_SLOTS-1:0] SLOT_MAPPED =
      SLOT_READ_ONLY |
      (NUM_SLOTS'(1) << SLOT_CTRL) |
      (NUM_SLOTS'(1) << SLOT_ERR) |
      (NUM_SLOTS'(1) << SLOT_TX_DATA) |
      (NUM_SLOTS'(1) << SLOT_TX_DATA_SOF) |
      (NUM_SLOTS'(1) << SLOT_IRQ_STATUS) |
      (NUM_SLOTS'(1) << SLOT_IRQ_ENABLE) |
      (NUM_SLOTS'(1) << SLOT_REPAIR_CMD) |
      (NUM_SLOTS'(1) << SLOT_FUSE_TIMEOUT);

  localparam logic [DATA_W-1:0] ID_VALUE = {
    HOST_ID_MAGIC, 8'(MAX_RING_LATENCY), 7'd0, REPAIR_EN, 8'(W)
  };

  // Bit fields
  localparam int unsigned ENUM_LATENCY_LSB = 8;
  localparam int unsigned ENUM_VALID_BIT = 16;
  localparam int unsigned FIFO_RX_SOF_BIT = 8;
  localparam int unsigned FIFO_TX_LEVEL_LSB = 16;
  localparam int unsigned RSTAT_STATE_LSB = 0;
  localparam int unsigned RSTAT_ERROR_LSB = 8;
  localparam int unsigned RSTAT_RECORDS_LSB = 16;

  // Address decode
  logic apb_setup;
  logic low_page;
  logic window_page;
  logic access_nxt, access_r;
  logic write_nxt, write_r;
  logic [NUM_SLOTS-1:0] slot_nxt, slot_r;
  logic window_nxt, window_r;
  logic [BUFFER_ADDR_W-1:0] word_nxt, word_r;
  logic waited_r;
  logic strobe_bad_nxt, strobe_bad_r;
  logic [1:0] src_data_nxt, src_data_r;
  logic flush_data_nxt, flush_data_r;
  logic window_wait;

  // Access
  logic done;
  logic strobe_bad;
  logic unmapped;
  logic read_only_write;
  logic tx_write;
  logic tx_refused;
  logic rx_refused;
  logic flush_refused;
  logic slave_error;
  logic [NUM_SLOTS-1:0] write_slot;
  logic [NUM_SLOTS-1:0] read_slot;
  logic [DATA_W-1:0] read_word[NUM_SLOTS];
  logic [DATA_W-1:0] read_data;

  // Register state
  logic [1:0] src_r;
  logic [HERR_W-1:0] err_nxt, err_r;
  logic [HERR_W-1:0] err_event;
  logic err_event_r;
  logic [IRQ_W-1:0] irq_status_nxt, irq_status_r;
  logic [IRQ_W-1:0] irq_enable_nxt, irq_enable_r;
  logic [IRQ_W-1:0] irq_event;
  logic irq_r;
  logic [TIMEOUT_W-1:0] timeout_r;
  logic cmd_fuse_r;
  logic cmd_readback_r;
  logic cmd_soft_r;
  logic cmd_write_r;

  // TX FIFO
  logic [W:0] tx_head;
  logic tx_empty;
  logic tx_full;
  logic [TX_LEVEL_W-1:0] tx_level;

  // Setup-phase decode
  // A transfer that waited through reset or a wait state is still in its access phase, so the
  // decode is loaded in every cycle that will be followed by an access phase.
  always_comb begin
    apb_setup = i_psel && !(i_penable && o_pready);
    low_page = (i_paddr[APB_ADDR_W-1:LOW_PAGE_BITS] == '0) && (i_paddr[1:0] == 2'b00);
    window_page = (i_paddr[APB_ADDR_W-1:WINDOW_LSB] == HREG_RB_WINDOW[APB_ADDR_W-1:WINDOW_LSB]) &&
        (i_paddr[1:0] == 2'b00);
    access_nxt = apb_setup;
    write_nxt = apb_setup && i_pwrite;
    slot_nxt = '0;
    if (apb_setup && low_page && (32'(i_paddr[LOW_PAGE_BITS-1:2]) < NUM_SLOTS)) begin
      slot_nxt = (NUM_SLOTS'(1) << i_paddr[LOW_PAGE_BITS-1:2]) & SLOT_MAPPED;
    end
    window_nxt = apb_setup && window_page;
    strobe_bad_nxt = (i_pstrb != '1);
    word_nxt = i_paddr[BUFFER_ADDR_W+1:2];
    src_data_nxt = i_pwdata[HCTRL_SRC_LSB+:2];
    flush_data_nxt = i_pwdata[HCTRL_FLUSH_BIT];
  end

  // Window reads wait one cycle for the buffer
  assign window_wait = i_rst_n && access_r && window_r && !write_r && !waited_r;
  assign done = access_r && o_pready;

  // Access checks
  always_comb begin
    strobe_bad = write_r && strobe_bad_r;
    unmapped = (slot_r == '0) && !window_r;
    read_only_write = write_r && (((slot_r & SLOT_READ_ONLY) != '0) || window_r);
    tx_write = write_r && (slot_r[SLOT_TX_DATA] || slot_r[SLOT_TX_DATA_SOF]);
    tx_refused = tx_write && tx_full;
    rx_refused = !write_r && slot_r[SLOT_RX_DATA] && !i_rx_vld;
    flush_refused = write_r && slot_r[SLOT_CTRL] && flush_data_r && i_repair_owns;
    slave_error = unmapped || read_only_write || strobe_bad || tx_refused || rx_refused ||
        flush_refused;
    write_slot = (done && write_r && !slave_error) ? slot_r : '0;
    read_slot = (done && !write_r && !slave_error) ? slot_r : '0;
  end

  // Error register
  always_comb begin
    err_event = '0;
    err_event[HERR_GAP] = i_gap_err;
    err_event[HERR_NODE_OVERFLOW] = i_node_overflow;
    err_event[HERR_LATENCY] = i_latency_err;
    err_event[HERR_HDR] = i_hdr_err;
    err_event[HERR_TRUNC] = i_trunc;
    err_event[HERR_FRAMING] = i_framing_err;
    err_event[HERR_PIN_IGNORED] = i_pin_ignored;
    err_event[HERR_TX_OVERFLOW] = done && tx_refused && !strobe_bad;
    err_nxt = err_r & ~(write_slot[SLOT_ERR] ? i_pwdata[HERR_W-1:0] : '0);
    err_nxt = err_nxt | err_event;
  end

  // Interrupts
  // The error cause follows the ERR bit by one cycle, because it is raised from the registered
  // error events.
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_ENUM_DONE] = i_enum_done;
    irq_event[IRQ_ERROR] = err_event_r;
    irq_event[IRQ_REPAIR_DONE] = i_repair_done;
    irq_event[IRQ_REPAIR_ERR] = i_repair_err;
    irq_status_nxt = irq_status_r & ~(write_slot[SLOT_IRQ_STATUS] ? i_pwdata[IRQ_W-1:0] : '0);
    irq_status_nxt = irq_status_nxt | irq_event;
    irq_enable_nxt = write_slot[SLOT_IRQ_ENABLE] ? i_pwdata[IRQ_W-1:0] : irq_enable_r;
  end

  // TX FIFO
  psn_fifo #(
      .WIDTH(W + 1),
      .DEPTH(TX_DEPTH)
  ) u_tx_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (1'b0),
      .i_push     (write_slot[SLOT_TX_DATA] || write_slot[SLOT_TX_DATA_SOF]),
      .i_push_data({write_slot[SLOT_TX_DATA_SOF], i_pwdata[W-1:0]}),
      .i_pop      (i_tx_pop),
      .o_head     (tx_head),
      .o_empty    (tx_empty),
      .o_full     (tx_full),
      .o_level    (tx_level)
  );

  // Read mux
  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      read_word[slot] = '0;
    end

    read_word[SLOT_ID] = ID_VALUE;
    read_word[SLOT_CTRL][HCTRL_SRC_LSB+:2] = src_r;

    read_word[SLOT_STATUS][HSTAT_ACTIVE_LSB+:2] = i_active;
    read_word[SLOT_STATUS][HSTAT_PENDING] = i_pending;
    read_word[SLOT_STATUS][HSTAT_FLUSHING] = i_flushing;
    read_word[SLOT_STATUS][HSTAT_IN_FRAME] = i_frame_open;
    read_word[SLOT_STATUS][HSTAT_GAP] = i_gap_running;
    read_word[SLOT_STATUS][HSTAT_RX_HELD] = i_rx_held;
    read_word[SLOT_STATUS][HSTAT_REPAIR] = (i_repair_state == REPAIR_RUNNING);

    read_word[SLOT_ERR][HERR_W-1:0] = err_r;

    read_word[SLOT_ENUM][ENUM_COUNT_W-1:0] = i_enum_nodes;
    read_word[SLOT_ENUM][ENUM_LATENCY_LSB+:LATENCY_W] = i_enum_latency;
    read_word[SLOT_ENUM][ENUM_VALID_BIT] = i_enum_valid;

    read_word[SLOT_RX_DATA][W-1:0] = i_rx_data;

    read_word[SLOT_FIFO_STATUS][RX_LEVEL_W-1:0] = i_rx_level;
    read_word[SLOT_FIFO_STATUS][FIFO_RX_SOF_BIT] = i_rx_vld && i_rx_sof;
    read_word[SLOT_FIFO_STATUS][FIFO_TX_LEVEL_LSB+:TX_LEVEL_W] = tx_level;

    read_word[SLOT_IRQ_STATUS][IRQ_W-1:0] = irq_status_r;
    read_word[SLOT_IRQ_ENABLE][IRQ_W-1:0] = irq_enable_r;

    read_word[SLOT_REPAIR_STATUS][RSTAT_STATE_LSB+:2] = i_repair_state;
    read_word[SLOT_REPAIR_STATUS][RSTAT_REFUSED_BIT] = i_repair_refused;
    read_word[SLOT_REPAIR_STATUS][RSTAT_ERROR_LSB+:8] = i_repair_error;
    read_word[SLOT_REPAIR_STATUS][RSTAT_RECORDS_LSB+:RECORDS_W] = i_records;
    read_word[SLOT_FUSE_TIMEOUT][TIMEOUT_W-1:0] = timeout_r;
    read_word[SLOT_RB_COUNT] = i_rb_count;
    read_word[SLOT_RB_CRC] = i_rb_crc;
  end

  always_comb begin
    read_data = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (read_slot[slot]) begin
        read_data = read_data | read_word[slot];
      end
    end
    if (done && !write_r && window_r) begin
      read_data = i_buf_rd_data;
    end
  end

  // Setup-phase decode, loaded also in reset
  // The first access phase after a reset can come in the first cycle out of reset, and its setup
  // phase is then still in reset. These flops only hold the decode of the bus inputs, and every
  // use of them is gated by the reset.
  always_ff @(posedge i_clk) begin
    access_r <= access_nxt;
    write_r <= write_nxt;
    slot_r <= slot_nxt;
    window_r <= window_nxt;
    word_r <= word_nxt;
    strobe_bad_r <= strobe_bad_nxt;
    src_data_r <= src_data_nxt;
    flush_data_r <= flush_data_nxt;
  end

  // Registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waited_r <= 1'b0;
      src_r <= '0;
      err_r <= '0;
      err_event_r <= 1'b0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      timeout_r <= FUSE_TIMEOUT_RESET;
      cmd_fuse_r <= 1'b0;
      cmd_readback_r <= 1'b0;
      cmd_soft_r <= 1'b0;
      cmd_write_r <= 1'b0;
    end else begin
      waited_r <= window_wait;
      src_r <= o_ctrl_src_nxt;
      err_r <= err_nxt;
      err_event_r <= (err_event != '0);
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= (irq_status_nxt & irq_enable_nxt) != '0;
      if (write_slot[SLOT_FUSE_TIMEOUT]) begin
        timeout_r <= i_pwdata[TIMEOUT_W-1:0];
      end
      cmd_fuse_r <= write_slot[SLOT_REPAIR_CMD] && i_pwdata[RCMD_FUSE_BIT];
      cmd_readback_r <= write_slot[SLOT_REPAIR_CMD] && i_pwdata[RCMD_READBACK_BIT];
      cmd_soft_r <= write_slot[SLOT_REPAIR_CMD] && i_pwdata[RCMD_SOFT_BIT];
      cmd_write_r <= write_slot[SLOT_REPAIR_CMD];
    end
  end

  // Outputs
  assign o_pready = i_rst_n && !window_wait;
  assign o_prdata = done ? read_data : '0;
  assign o_pslverr = done && slave_error;

  assign o_ctrl_src = src_r;
  assign o_ctrl_src_nxt = write_slot[SLOT_CTRL] ? src_data_r : src_r;
  assign o_flush_cmd = write_slot[SLOT_CTRL] && flush_data_r;

  assign o_tx_vld = !tx_empty;
  assign o_tx_sof = tx_head[W];
  assign o_tx_data = tx_head[W-1:0];
  assign o_rx_pop = read_slot[SLOT_RX_DATA];

  assign o_cmd_fuse = cmd_fuse_r;
  assign o_cmd_readback = cmd_readback_r;
  assign o_cmd_soft = cmd_soft_r;
  assign o_cmd_write = cmd_write_r;
  assign o_fuse_timeout = timeout_r;
  assign o_buf_rd_en = window_wait;
  assign o_buf_rd_addr = word_r;

  assign o_irq = irq_r;

  // The protection bits are ignored by definition
  logic unused_inputs;
  assign unused_inputs = ^i_pprot;

`ifndef SYNTHESIS
  // verilog_format: off
  a_apb_enable_needs_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_penable |-> i_psel);

  a_apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && !i_penable |=> i_psel && i_penable);

  a_apb_held_while_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !o_pready |=>
      i_psel && i_penable && $stable(i_paddr) && $stable(i_pwrite));

  a_access_decoded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      access_r |-> i_psel && i_penable);

  a_select_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({slot_r, window_r}));

  a_one_wait_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      window_wait |=> o_pready);

  a_response_only_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pslverr || o_prdata != '0) |-> done);

  a_refused_write_leaves_no_trace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done && write_r && strobe_bad |=> $stable(src_r) && $stable(irq_enable_r) &&
      $stable(timeout_r) && !cmd_fuse_r && !cmd_readback_r && !cmd_soft_r);

  a_flush_refused_while_repair_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_flush_cmd |-> !i_repair_owns);

  a_commands_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cmd_fuse || o_cmd_readback || o_cmd_soft) |=>
      !(o_cmd_fuse || o_cmd_readback || o_cmd_soft));

  a_tx_pop_has_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tx_pop |-> !tx_empty);
  // verilog_format: on
`endif

endmodule
