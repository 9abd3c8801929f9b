// Next-state logic of the demonstrator, a GDDR7 bank-timer and command-arbiter slice
// Every flop of the partition is a scan cell, so this module is purely combinational: it maps the
// values seen by the logic to the next value of every cell. Domains 0 and 1 each track eight banks,
// domain 2 queues requests and picks the next DRAM command, and domain 3 runs refresh, the activate
// windows and the front end that fetches requests from the command memory.
module pl_demo_logic
  import pl_demo_pkg::*;
(
    input  logic                        i_rst_n,
    input  logic [  DEMO_NUM_CELLS-1:0] i_state,
    input  logic [ DEMO_SRAM_WIDTH-1:0] i_sram_rd_data,
    input  logic                        i_async_in,
    output logic [  DEMO_NUM_CELLS-1:0] o_state_nxt,
    output logic                        o_sram_rd_en,
    output logic [DEMO_SRAM_ADDR_W-1:0] o_sram_rd_addr,
    output logic                        o_sram_wr_en,
    output logic [DEMO_SRAM_ADDR_W-1:0] o_sram_wr_addr,
    output logic [ DEMO_SRAM_WIDTH-1:0] o_sram_wr_data
);

  demo_state_t                 state;
  demo_state_t                 state_nxt;
  bank_t       [NUM_BANKS-1:0] banks;
  logic                        push_ready;
  logic                        queue_empty;

  assign state = demo_state_t'(i_state);
  assign banks = {state.d1.bank, state.d0.bank};
  assign o_state_nxt = state_nxt;

  // Banks 0 to 7
  pl_demo_bank_group #(
      .FIRST_BANK(0)
  ) u_group_low (
      .i_rst_n    (i_rst_n),
      .i_state    (state.d0),
      .i_issue    (state.d2.issue),
      .o_state_nxt(state_nxt.d0)
  );

  // Banks 8 to 15
  pl_demo_bank_group #(
      .FIRST_BANK(GROUP_BANKS)
  ) u_group_high (
      .i_rst_n    (i_rst_n),
      .i_state    (state.d1),
      .i_issue    (state.d2.issue),
      .o_state_nxt(state_nxt.d1)
  );

  // Queue and arbiter
  pl_demo_sched u_sched (
      .i_rst_n      (i_rst_n),
      .i_state      (state.d2),
      .i_banks      (banks),
      .i_ctrl       (state.d3.ctrl),
      .o_state_nxt  (state_nxt.d2),
      .o_push_ready (push_ready),
      .o_queue_empty(queue_empty)
  );

  // Refresh and front end
  pl_demo_front u_front (
      .i_rst_n       (i_rst_n),
      .i_state       (state.d3),
      .i_issue       (state.d2.issue),
      .i_push_ready  (push_ready),
      .i_queue_empty (queue_empty),
      .i_cycle       (state.d2.cycle_count[15:0]),
      .i_sram_rd_data(i_sram_rd_data),
      .i_async_in    (i_async_in),
      .o_state_nxt   (state_nxt.d3),
      .o_sram_rd_en  (o_sram_rd_en),
      .o_sram_rd_addr(o_sram_rd_addr),
      .o_sram_wr_en  (o_sram_wr_en),
      .o_sram_wr_addr(o_sram_wr_addr),
      .o_sram_wr_data(o_sram_wr_data)
  );

endmodule
