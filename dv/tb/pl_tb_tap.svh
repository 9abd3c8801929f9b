// IEEE 1149.1 TAP controller in front of the block's test data register

typedef enum int {
  TAP_RESET,
  TAP_IDLE,
  TAP_SELECT_DR,
  TAP_CAPTURE_DR,
  TAP_SHIFT_DR,
  TAP_EXIT1_DR,
  TAP_PAUSE_DR,
  TAP_EXIT2_DR,
  TAP_UPDATE_DR,
  TAP_SELECT_IR,
  TAP_CAPTURE_IR,
  TAP_SHIFT_IR,
  TAP_EXIT1_IR,
  TAP_PAUSE_IR,
  TAP_EXIT2_IR,
  TAP_UPDATE_IR
} pl_tb_tap_state_e;

// Request word fields
localparam bit [1:0] TDR_NOP = 2'd0;
localparam bit [1:0] TDR_READ = 2'd1;
localparam bit [1:0] TDR_WRITE = 2'd2;
localparam bit [1:0] TDR_NOP3 = 2'd3;

// Instruction register of the chip's TAP; the block's register is one private instruction
localparam int unsigned TAP_IR_WIDTH = 4;
localparam bit [TAP_IR_WIDTH-1:0] TAP_IR_LBIST = 4'b1010;
localparam bit [TAP_IR_WIDTH-1:0] TAP_IR_BYPASS = 4'b1111;

// Decoded state outputs follow the rising TCK edge by this much, in ps
localparam int unsigned TAP_OUTPUT_DELAY = 900;

// i_clk cycles from leaving Pause-DR to the edge that leaves Update-DR (five TCK periods)
localparam int unsigned TAP_PAUSE_LEAD = 40;

typedef struct {
  bit        done;
  bit        error;
  bit        busy;
  bit        overrun;
  bit        clk_reset;
  bit        tag;
  bit [8:0]  zero;
  bit [31:0] rdata;
} pl_tb_tdr_rsp_t;

class pl_tb_tap;

  virtual pl_tb_tdr_if vif;
  virtual pl_tb_probe_if probe;

  pl_tb_tap_state_e state = TAP_RESET;
  bit [TAP_IR_WIDTH-1:0] ir = TAP_IR_BYPASS;
  bit [TAP_IR_WIDTH-1:0] ir_shift = '0;
  bit bypass = 1'b0;
  bit tms = 1'b1;

  // Every Update-DR that hands a word to the block, with the i_clk cycle of its leaving edge
  longint unsigned takes[$];
  bit ready = 1'b0;

  // Tag of the next read or write, toggled by every request
  bit tag = 1'b0;

  function new(virtual pl_tb_tdr_if vif, virtual pl_tb_probe_if probe);
    this.vif   = vif;
    this.probe = probe;
  endfunction

  static function pl_tb_tap_state_e next_state(pl_tb_tap_state_e now, bit mode);
    case (now)
      TAP_RESET: return mode ? TAP_RESET : TAP_IDLE;
      TAP_IDLE: return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR: return mode ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR: return mode ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR: return mode ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR: return mode ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR: return mode ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR: return mode ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR: return mode ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR: return mode ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR: return mode ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR: return mode ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR: return mode ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      default: return mode ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  endfunction

  task automatic idle();
    tms = 1'b1;
    vif.trst_n = 1'b0;
    drive();
    vif.tdi = 1'b0;
  endtask

  function void drive();
    vif.select  = ir == TAP_IR_LBIST;
    vif.capture = state == TAP_CAPTURE_DR;
    vif.shift   = state == TAP_SHIFT_DR;
    vif.update  = state == TAP_UPDATE_DR;
  endfunction

  // The controller runs on every TCK edge, whether a scan is in progress or not
  task automatic run();
    forever begin
      @(posedge vif.tck or negedge vif.trst_n);
      if (!vif.trst_n) begin
        state = TAP_RESET;
        ir = TAP_IR_BYPASS;
      end else begin
        case (state)
          TAP_RESET: ir = TAP_IR_BYPASS;
          TAP_CAPTURE_IR: ir_shift = TAP_IR_WIDTH'(1);
          TAP_SHIFT_IR: ir_shift = {vif.tdi, ir_shift[TAP_IR_WIDTH-1:1]};
          TAP_UPDATE_IR: ir = ir_shift;
          TAP_CAPTURE_DR: bypass = 1'b0;
          TAP_SHIFT_DR: bypass = vif.tdi;
          TAP_UPDATE_DR: begin
            if (ir == TAP_IR_LBIST) takes.push_back(probe.cycle);
          end
          default: ;
        endcase
        state = next_state(state, tms);
      end
      #(TAP_OUTPUT_DELAY);
      drive();
    end
  endtask

  // One TCK cycle: TMS and TDI change on the falling edge, where the TAP also retimes TDO
  task automatic step(bit mode, bit data, output bit data_out);
    @(negedge vif.tck);
    if (state == TAP_SHIFT_DR) data_out = (ir == TAP_IR_LBIST) ? vif.tdo : bypass;
    else if (state == TAP_SHIFT_IR) data_out = ir_shift[0];
    else data_out = 1'b0;
    tms = mode;
    vif.tdi = data;
    @(posedge vif.tck);
  endtask

  task automatic steps(bit mode, int unsigned count);
    bit unused;
    repeat (count) step(mode, 1'b0, unused);
  endtask

  // TRST at once, whatever TCK is doing, released on a falling edge
  task automatic trst_reset(int unsigned cycles = 3);
    vif.trst_n = 1'b0;
    tms = 1'b1;
    repeat (cycles) @(negedge vif.tck);
    vif.trst_n = 1'b1;
  endtask

  // Five TMS ones reach Test-Logic-Reset from any state
  task automatic tms_reset();
    steps(1'b1, 5);
  endtask

  // From Test-Logic-Reset or Run-Test/Idle, load an instruction and park in Run-Test/Idle
  task automatic load_ir(bit [TAP_IR_WIDTH-1:0] instruction = TAP_IR_LBIST);
    bit unused;
    if (state == TAP_RESET) step(1'b0, 1'b0, unused);
    steps(1'b1, 2);
    steps(1'b0, 2);
    for (int i = 0; i < TAP_IR_WIDTH; i++) step(i == TAP_IR_WIDTH - 1, instruction[i], unused);
    step(1'b1, 1'b0, unused);
    step(1'b0, 1'b0, unused);
  endtask

  // Reset at power-on, then select the block's register
  task automatic tap_reset();
    vif.trst_n = 1'b0;
    repeat (3) @(negedge vif.tck);
    vif.trst_n = 1'b1;
    load_ir();
    ready = 1'b1;
  endtask

  // One DR scan from Run-Test/Idle or Update-DR. With rti 0 the scan stops in Update-DR and the
  // caller must start the next scan at once, because TMS stays high and a free-running TCK would
  // walk the controller on to Test-Logic-Reset. A pause of nonzero length parks in Pause-DR
  // after bit pause_after. A nonzero release cycle parks in Pause-DR before the last bit until
  // the Update-DR that follows falls at or just after that i_clk cycle. TRST can be asserted
  // after bit trst_at, which ends the scan there.
  task automatic scan(input bit [TDR_WIDTH-1:0] request, output bit [TDR_WIDTH-1:0] response,
                      input int unsigned rti = 1, input int pause_after = -1,
                      input int unsigned pause_cycles = 0, input longint unsigned release_at = 0,
                      input int trst_at = -1);
    bit unused;
    if (state != TAP_IDLE && state != TAP_UPDATE_DR)
      $fatal(1, "DR scan started in TAP state %s", state.name());
    if (release_at != 0) begin
      pause_after  = TDR_WIDTH - 2;
      pause_cycles = 1;
    end
    step(1'b1, 1'b0, unused);
    step(1'b0, 1'b0, unused);
    step(1'b0, 1'b0, unused);
    for (int i = 0; i < TDR_WIDTH; i++) begin
      bit leave = i == TDR_WIDTH - 1 || (i == pause_after && pause_cycles != 0);
      step(leave, request[i], response[i]);
      if (i == trst_at) begin
        trst_reset();
        return;
      end
      if (leave && i != TDR_WIDTH - 1) begin
        steps(1'b0, pause_cycles);
        while (release_at != 0 && probe.cycle + TAP_PAUSE_LEAD < release_at) steps(1'b0, 1);
        step(1'b1, 1'b0, unused);
        step(1'b0, 1'b0, unused);
      end
    end
    step(1'b1, 1'b0, unused);
    if (rti != 0) steps(1'b0, rti);
  endtask

  static function bit [TDR_WIDTH-1:0] word(bit [1:0] op, bit [11:0] addr, bit [31:0] data,
                                           bit request_tag);
    return {data, addr, request_tag, op};
  endfunction

  static function pl_tb_tdr_rsp_t decode(bit [TDR_WIDTH-1:0] response);
    pl_tb_tdr_rsp_t rsp;
    rsp.done = response[0];
    rsp.error = response[1];
    rsp.busy = response[2];
    rsp.overrun = response[3];
    rsp.clk_reset = response[4];
    rsp.tag = response[5];
    rsp.zero = response[14:6];
    rsp.rdata = response[46:15];
    return rsp;
  endfunction

  static function string show(pl_tb_tdr_rsp_t rsp);
    return $sformatf(
        "done %0d error %0d busy %0d overrun %0d clk_reset %0d tag %0d zero %h rdata %h",
        rsp.done,
        rsp.error,
        rsp.busy,
        rsp.overrun,
        rsp.clk_reset,
        rsp.tag,
        rsp.zero,
        rsp.rdata
    );
  endfunction

  // A read or write with its own tag; the response is that of the previous request
  task automatic request(input bit [1:0] op, input bit [11:0] addr, input bit [31:0] data,
                         output pl_tb_tdr_rsp_t previous, input int unsigned rti = 1,
                         input int pause_after = -1, input int unsigned pause_cycles = 0,
                         input longint unsigned release_at = 0, input int trst_at = -1);
    bit [TDR_WIDTH-1:0] response;
    scan(word(op, addr, data, tag), response, rti, pause_after, pause_cycles, release_at, trst_at);
    if (op == TDR_READ || op == TDR_WRITE) tag = !tag;
    previous = decode(response);
  endtask

endclass
