// Test data register and its crossing to i_clk. Update-DR of a read or write raises a request
// level beside a held request bus, and the i_clk side answers with an acknowledge level and its
// own held answer bus; both levels pass two-flop synchronizers and return to zero (four phases).
// After its reset the i_clk side stays down until it sees the request line idle and the TCK
// side's epoch bit toggle, which the TCK side does only while it sees the clock side down, so
// even a reset far shorter than a TCK period is reported and a held request never runs twice.
module pl_lbist_tdr
  import pl_lbist_regmap_pkg::*;
(
    // TAP side
    input  logic i_tck,
    input  logic i_trst_n,
    input  logic i_tdr_select,
    input  logic i_tdr_capture,
    input  logic i_tdr_shift,
    input  logic i_tdr_update,
    input  logic i_tdi,
    output logic o_tdo,

    // Register file side
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_req_valid,
    output logic              o_req_write,
    output logic [ADDR_W-1:0] o_req_addr,
    output logic [DATA_W-1:0] o_req_wdata,
    input  logic              i_req_done,
    input  logic [DATA_W-1:0] i_rsp_rdata,
    input  logic              i_rsp_error
);

  // Word layout
  localparam int unsigned TDR_W = 47;
  localparam int unsigned OP_LSB = 0;
  localparam int unsigned OP_W = 2;
  localparam int unsigned TAG_BIT = 2;
  localparam int unsigned ADDR_LSB = 3;
  localparam int unsigned WDATA_LSB = 15;

  localparam logic [OP_W-1:0] OP_READ = 2'd1;
  localparam logic [OP_W-1:0] OP_WRITE = 2'd2;

  localparam int unsigned RSP_DONE = 0;
  localparam int unsigned RSP_ERROR = 1;
  localparam int unsigned RSP_BUSY = 2;
  localparam int unsigned RSP_OVERRUN = 3;
  localparam int unsigned RSP_CLK_RESET = 4;
  localparam int unsigned RSP_TAG = 5;
  localparam int unsigned RSP_RDATA_LSB = 15;

  // Clock side settle count: the synchronizer outputs are valid two cycles after reset
  localparam logic [1:0] SETTLED = 2'd3;

  // TCK side state
  logic [TDR_W-1:0] shift_nxt, shift_r;
  logic pend_nxt, pend_r;
  logic req_nxt, req_r;
  logic answer_nxt, answer_r;
  logic overrun_nxt, overrun_r;
  logic clk_reset_nxt, clk_reset_r;
  logic epoch_nxt, epoch_r;
  logic bus_write_nxt, bus_write_r;
  logic bus_tag_nxt, bus_tag_r;
  logic [ADDR_W-1:0] bus_addr_nxt, bus_addr_r;
  logic [DATA_W-1:0] bus_wdata_nxt, bus_wdata_r;
  logic ans_error_nxt, ans_error_r;
  logic ans_tag_nxt, ans_tag_r;
  logic [DATA_W-1:0] ans_rdata_nxt, ans_rdata_r;

  // TCK side decode
  logic              capture_en;
  logic              shift_en;
  logic              update_en;
  logic [  OP_W-1:0] update_op;
  logic              update_access;
  logic              clk_down;
  logic              answer_now;
  logic              accept;
  logic              overrun_set;
  logic              done_now;
  logic              rsp_error;
  logic              rsp_tag;
  logic [DATA_W-1:0] rsp_rdata;
  logic [ TDR_W-1:0] response;
  logic              ack_tck;
  logic              up_tck;

  // Clock side state
  logic [1:0] settle_nxt, settle_r;
  logic epoch_base_nxt, epoch_base_r;
  logic up_nxt, up_r;
  logic valid_nxt, valid_r;
  logic write_nxt, write_r;
  logic tag_nxt, tag_r;
  logic [ADDR_W-1:0] addr_nxt, addr_r;
  logic [DATA_W-1:0] wdata_nxt, wdata_r;
  logic ack_nxt, ack_r;
  logic rsp_error_nxt, rsp_error_r;
  logic rsp_tag_nxt, rsp_tag_r;
  logic [DATA_W-1:0] rsp_rdata_nxt, rsp_rdata_r;
  logic req_clk;
  logic epoch_clk;
  logic take;

  // Level crossings
  pl_lbist_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b00)
  ) u_sync_to_clk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    ({epoch_r, req_r}),
      .o_q    ({epoch_clk, req_clk})
  );

  // The up bit resets to 1 on the TCK side, so a TCK reset alone does not report a clock reset.
  pl_lbist_sync2 #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_sync_to_tck (
      .i_clk  (i_tck),
      .i_rst_n(i_trst_n),
      .i_d    ({up_r, ack_r}),
      .o_q    ({up_tck, ack_tck})
  );

  // TAP decode
  always_comb begin
    capture_en = i_tdr_select && i_tdr_capture;
    shift_en = i_tdr_select && i_tdr_shift;
    update_en = i_tdr_select && i_tdr_update;
    update_op = shift_r[OP_LSB+:OP_W];
    update_access = update_en && (update_op == OP_READ || update_op == OP_WRITE);

    clk_down = !up_tck;
    answer_now = req_r && ack_tck;
    accept = update_access && !pend_r && !clk_down;
    overrun_set = update_access && pend_r && !clk_down;
  end

  // Response word
  // Error, tag and read data are only shown with done, so a stale answer never looks fresh.
  always_comb begin
    done_now  = answer_r || answer_now;
    rsp_error = 1'b0;
    rsp_tag   = 1'b0;
    rsp_rdata = '0;
    if (answer_now) begin
      rsp_error = rsp_error_r;
      rsp_tag   = rsp_tag_r;
      rsp_rdata = rsp_rdata_r;
    end else if (answer_r) begin
      rsp_error = ans_error_r;
      rsp_tag   = ans_tag_r;
      rsp_rdata = ans_rdata_r;
    end

    response = '0;
    response[RSP_DONE] = done_now;
    response[RSP_ERROR] = rsp_error;
    response[RSP_BUSY] = pend_r && !answer_now && !clk_down;
    response[RSP_OVERRUN] = overrun_r;
    response[RSP_CLK_RESET] = clk_reset_r || clk_down;
    response[RSP_TAG] = rsp_tag;
    response[RSP_RDATA_LSB+:DATA_W] = rsp_rdata;
  end

  // TCK side next state
  always_comb begin
    shift_nxt = shift_r;
    pend_nxt = pend_r;
    req_nxt = req_r;
    answer_nxt = answer_r;
    overrun_nxt = overrun_r || overrun_set;
    clk_reset_nxt = clk_reset_r || clk_down;
    epoch_nxt = epoch_r ^ clk_down;
    bus_write_nxt = bus_write_r;
    bus_tag_nxt = bus_tag_r;
    bus_addr_nxt = bus_addr_r;
    bus_wdata_nxt = bus_wdata_r;
    ans_error_nxt = ans_error_r;
    ans_tag_nxt = ans_tag_r;
    ans_rdata_nxt = ans_rdata_r;

    // Answer, or drop while the clock side is down
    if (answer_now) begin
      pend_nxt = 1'b0;
      req_nxt = 1'b0;
      answer_nxt = 1'b1;
      ans_error_nxt = rsp_error_r;
      ans_tag_nxt = rsp_tag_r;
      ans_rdata_nxt = rsp_rdata_r;
    end else if (clk_down) begin
      pend_nxt = 1'b0;
      req_nxt  = 1'b0;
    end else if (pend_r && !ack_tck) begin
      req_nxt = 1'b1;
    end

    // New request
    // The request line rises with the bus unless the last answer has not yet returned to zero.
    if (accept) begin
      pend_nxt = 1'b1;
      req_nxt = !ack_tck;
      bus_write_nxt = update_op == OP_WRITE;
      bus_tag_nxt = shift_r[TAG_BIT];
      bus_addr_nxt = shift_r[ADDR_LSB+:ADDR_W];
      bus_wdata_nxt = shift_r[WDATA_LSB+:DATA_W];
    end

    // Shift register
    if (capture_en) begin
      shift_nxt = response;
      answer_nxt = 1'b0;
      overrun_nxt = 1'b0;
      clk_reset_nxt = clk_down;
    end else if (shift_en) begin
      shift_nxt = {i_tdi, shift_r[TDR_W-1:1]};
    end
  end

  always_ff @(posedge i_tck) begin
    if (!i_trst_n) begin
      shift_r <= '0;
      pend_r <= 1'b0;
      req_r <= 1'b0;
      answer_r <= 1'b0;
      overrun_r <= 1'b0;
      clk_reset_r <= 1'b0;
      epoch_r <= 1'b0;
      ans_error_r <= 1'b0;
      ans_tag_r <= 1'b0;
      ans_rdata_r <= '0;
    end else begin
      shift_r <= shift_nxt;
      pend_r <= pend_nxt;
      req_r <= req_nxt;
      answer_r <= answer_nxt;
      overrun_r <= overrun_nxt;
      clk_reset_r <= clk_reset_nxt;
      epoch_r <= epoch_nxt;
      ans_error_r <= ans_error_nxt;
      ans_tag_r <= ans_tag_nxt;
      ans_rdata_r <= ans_rdata_nxt;
    end
  end

  // Held buses
  // The buses take no reset. A reset on one side must not change a bus that the other side may
  // still be sampling behind a level that has not yet crossed.
  always_ff @(posedge i_tck) begin
    bus_write_r <= bus_write_nxt;
    bus_tag_r   <= bus_tag_nxt;
    bus_addr_r  <= bus_addr_nxt;
    bus_wdata_r <= bus_wdata_nxt;
  end

  always_ff @(posedge i_clk) begin
    rsp_error_r <= rsp_error_nxt;
    rsp_tag_r   <= rsp_tag_nxt;
    rsp_rdata_r <= rsp_rdata_nxt;
  end

  assign o_tdo = shift_r[0];

  // Clock side coming up
  always_comb begin
    settle_nxt = settle_r;
    epoch_base_nxt = epoch_base_r;
    up_nxt = up_r;
    if (!up_r) begin
      if (settle_r != SETTLED) begin
        settle_nxt = settle_r + 2'd1;
        epoch_base_nxt = epoch_clk;
      end else if (epoch_clk != epoch_base_r && !req_clk) begin
        up_nxt = 1'b1;
      end
    end
  end

  // Clock side request and answer
  // The bus is sampled once the request level has crossed, so it has been stable for two cycles.
  always_comb begin
    take = up_r && req_clk && !ack_r && !valid_r;

    valid_nxt = valid_r;
    write_nxt = write_r;
    tag_nxt = tag_r;
    addr_nxt = addr_r;
    wdata_nxt = wdata_r;
    ack_nxt = ack_r && req_clk;
    rsp_error_nxt = rsp_error_r;
    rsp_tag_nxt = rsp_tag_r;
    rsp_rdata_nxt = rsp_rdata_r;

    if (take) begin
      valid_nxt = 1'b1;
      write_nxt = bus_write_r;
      tag_nxt   = bus_tag_r;
      addr_nxt  = bus_addr_r;
      wdata_nxt = bus_wdata_r;
    end

    // An answer to a request line that has already dropped is not raised
    if (i_req_done) begin
      valid_nxt = 1'b0;
      ack_nxt = req_clk;
      rsp_error_nxt = i_rsp_error;
      rsp_tag_nxt = tag_r;
      rsp_rdata_nxt = i_rsp_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_r <= '0;
      epoch_base_r <= 1'b0;
      up_r <= 1'b0;
      valid_r <= 1'b0;
      write_r <= 1'b0;
      tag_r <= 1'b0;
      addr_r <= '0;
      wdata_r <= '0;
      ack_r <= 1'b0;
    end else begin
      settle_r <= settle_nxt;
      epoch_base_r <= epoch_base_nxt;
      up_r <= up_nxt;
      valid_r <= valid_nxt;
      write_r <= write_nxt;
      tag_r <= tag_nxt;
      addr_r <= addr_nxt;
      wdata_r <= wdata_nxt;
      ack_r <= ack_nxt;
    end
  end

  assign o_req_valid = valid_r;
  assign o_req_write = write_r;
  assign o_req_addr  = addr_r;
  assign o_req_wdata = wdata_r;

`ifndef SYNTHESIS
  // verilog_format: off

  // TAP states
  a_tap_states_exclusive :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      i_tdr_select |-> $onehot0({i_tdr_capture, i_tdr_shift, i_tdr_update}));

  // TCK side handshake
  a_req_only_pending :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      req_r |-> pend_r);

  a_req_rises_idle :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      !req_r ##1 req_r |-> $past(!ack_tck));

  a_req_bus_held :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      pend_r ##1 pend_r |->
      $stable(bus_write_r) && $stable(bus_tag_r) && $stable(bus_addr_r) && $stable(bus_wdata_r));

  a_bus_set_only_idle :
  assert property (@(posedge i_tck) disable iff (!i_trst_n)
      accept |-> !pend_r && !req_r);

  // Clock side handshake
  a_take_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> !valid_r && !ack_r);

  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r && !i_req_done |=>
      valid_r && $stable(write_r) && $stable(addr_r) && $stable(wdata_r) && $stable(tag_r));

  a_done_only_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_done |-> valid_r);

  a_ack_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !ack_r ##1 ack_r |-> $past(i_req_done));

  a_answer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ack_r ##1 ack_r |->
      $stable(rsp_error_r) && $stable(rsp_tag_r) && $stable(rsp_rdata_r));

  a_up_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      up_r |=> up_r);

  a_no_request_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !up_r |-> !valid_r && !ack_r);

  // verilog_format: on
`endif

endmodule
