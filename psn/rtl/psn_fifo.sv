// Synchronous FIFO with the head word shown ahead. A large FIFO keeps its words in the RAM wrapper,
// whose read is registered, so we read the next word as the head is popped and take a word pushed
// into an empty FIFO through a bypass register. A small one is a flop array.
module psn_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 32,
    parameter bit USE_RAM = (WIDTH * DEPTH > 1024),
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop,

    output logic [  WIDTH-1:0] o_head,
    output logic               o_empty,
    output logic               o_full,
    output logic [LEVEL_W-1:0] o_level
);

  logic [ ADDR_W-1:0] wr_ptr_nxt;
  logic [ ADDR_W-1:0] wr_ptr_r;
  logic [ ADDR_W-1:0] rd_ptr_nxt;
  logic [ ADDR_W-1:0] rd_ptr_r;
  logic [LEVEL_W-1:0] level_nxt;
  logic [LEVEL_W-1:0] level_r;
  logic               push;
  logic               pop;

  function automatic logic [ADDR_W-1:0] next_ptr(logic [ADDR_W-1:0] pointer);
    return (32'(pointer) == DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign push = i_push && (32'(level_r) < DEPTH);
  assign pop  = i_pop && (level_r != '0);

  // Pointers and level
  always_comb begin
    wr_ptr_nxt = push ? next_ptr(wr_ptr_r) : wr_ptr_r;
    rd_ptr_nxt = pop ? next_ptr(rd_ptr_r) : rd_ptr_r;
    level_nxt  = level_r + LEVEL_W'(push) - LEVEL_W'(pop);
    if (i_clear) begin
      wr_ptr_nxt = '0;
      rd_ptr_nxt = '0;
      level_nxt  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      level_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      level_r  <= level_nxt;
    end
  end

  // Storage
  if (USE_RAM) begin : g_ram
    logic             head_load;
    logic             bypass_nxt;
    logic             bypass_sel_r;
    logic [WIDTH-1:0] bypass_data_r;
    logic [WIDTH-1:0] ram_data;
    logic [WIDTH-1:0] unused_port_b;

    // A new head comes from the RAM when it was pushed in an earlier cycle, and from the bypass
    // when it is the word pushed now, because the RAM would return the old word.
    always_comb begin
      head_load  = 1'b0;
      bypass_nxt = bypass_sel_r;
      if (pop && (level_r != LEVEL_W'(1))) begin
        head_load  = 1'b1;
        bypass_nxt = 1'b0;
      end else if (push && (level_r == LEVEL_W'(pop))) begin
        bypass_nxt = 1'b1;
      end
      if (i_clear) begin
        head_load  = 1'b0;
        bypass_nxt = 1'b0;
      end
    end

    pl_lbist_ram #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .ADDR_W(ADDR_W)
    ) u_ram (
        .i_clk      (i_clk),
        .i_wr_en    (push),
        .i_wr_addr  (wr_ptr_r),
        .i_wr_data  (i_push_data),
        .i_rd_en_a  (head_load),
        .i_rd_addr_a(rd_ptr_nxt),
        .o_rd_data_a(ram_data),
        .i_rd_en_b  (1'b0),
        .i_rd_addr_b('0),
        .o_rd_data_b(unused_port_b)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bypass_sel_r <= 1'b0;
      end else begin
        bypass_sel_r <= bypass_nxt;
      end
    end

    // Bypass word, data only
    always_ff @(posedge i_clk) begin
      if (push && (level_r == LEVEL_W'(pop))) begin
        bypass_data_r <= i_push_data;
      end
    end

    assign o_head = bypass_sel_r ? bypass_data_r : ram_data;

    // Port B is not used
    logic unused_ram;
    assign unused_ram = ^unused_port_b;
  end else begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_push_data;
      end
    end

    assign o_head = mem_r[rd_ptr_r];
  end

  assign o_empty = (level_r == '0);
  assign o_full  = (32'(level_r) == DEPTH);
  assign o_level = level_r;

`ifndef SYNTHESIS
  // verilog_format: off
  a_no_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push && !i_clear |-> !o_full);

  a_no_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_pop && !i_clear |-> !o_empty);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(level_r) <= DEPTH);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(wr_ptr_r) == (32'(rd_ptr_r) + 32'(level_r)) % DEPTH);

  // The head word stays put until it is popped
  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_empty && !i_pop && !i_clear |=> $stable(o_head));
  // verilog_format: on
`endif

endmodule
