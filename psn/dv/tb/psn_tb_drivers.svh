// Drivers of the tester pins, the stream port and APB

typedef struct {
  psn_word_t   word;
  int unsigned idle_before;
} psn_pin_item_t;

class psn_tb_pins;
  psn_pin_item_t queue[$];
  psn_word_t drive = PSN_IDLE;
  int unsigned max_idle = 0;
  int unsigned idle_left = 0;
  bit started = 1'b0;
  longint last_sent = -1;
  longint sent = 0;

  function bit busy();
    return queue.size() != 0;
  endfunction

  // A gapped header asks for at least its gap before the next word
  function void push_frame(psn_word_t frame[$], int unsigned gap_after = 0,
                           int unsigned first_idle = 0);
    foreach (frame[i]) begin
      int unsigned idle = $urandom_range(max_idle, 0);
      if (i == 0 && first_idle > idle) idle = first_idle;
      queue.push_back('{frame[i], idle});
    end
    if (gap_after != 0) queue.push_back('{PSN_IDLE, gap_after});
  endfunction

  function void next(longint n);
    drive = PSN_IDLE;
    while (queue.size() != 0) begin
      if (!started) begin
        started = 1'b1;
        idle_left = queue[0].idle_before;
      end
      if (idle_left != 0) begin
        idle_left--;
        return;
      end
      started = 1'b0;
      if (queue[0].word.vld) begin
        drive = queue[0].word;
        last_sent = n + 1;
        sent++;
        void'(queue.pop_front());
        return;
      end
      void'(queue.pop_front());
    end
  endfunction
endclass

class psn_tb_stream_source;
  psn_word_t queue[$];
  bit tvalid = 1'b0;
  psn_word_t current;
  int unsigned pause_percent = 0;
  int unsigned max_pause = 4;
  int unsigned pause_left = 0;
  longint taken = 0;
  longint take_cycles[$];

  function bit busy();
    return queue.size() != 0 || tvalid;
  endfunction

  function void push_frame(psn_word_t frame[$]);
    foreach (frame[i]) queue.push_back(frame[i]);
  endfunction

  // Called with the handshake of cycle n; sets tvalid and data of cycle n + 1
  function void next(longint n, bit tready);
    if (tvalid && tready) begin
      tvalid = 1'b0;
      taken++;
      take_cycles.push_back(n);
      if ($urandom_range(99, 0) < pause_percent) pause_left = $urandom_range(max_pause, 1);
    end
    if (tvalid) return;
    if (pause_left != 0) begin
      pause_left--;
      return;
    end
    if (queue.size() != 0) begin
      current = queue.pop_front();
      tvalid = 1'b1;
    end
  endfunction
endclass

class psn_tb_stream_sink;
  int unsigned ready_percent = 100;
  bit tready = 1'b1;

  function void next();
    tready = ($urandom_range(99, 0) < ready_percent);
  endfunction
endclass

class psn_tb_apb_op;
  bit write;
  bit [11:0] addr;
  bit [31:0] data;
  bit [3:0] strb = 4'hF;
  bit [31:0] rdata;
  bit slverr;
  bit done = 1'b0;
  longint cycle;

  function new(bit write, bit [11:0] addr, bit [31:0] data = 0);
    this.write = write;
    this.addr = addr;
    this.data = data;
  endfunction
endclass

class psn_tb_apb;
  psn_tb_apb_op queue[$];
  psn_tb_apb_op current;
  int unsigned phase = 0;
  bit psel = 1'b0;
  bit penable = 1'b0;

  function bit busy();
    return queue.size() != 0 || phase != 0;
  endfunction

  // Called with the bus of cycle n; sets the bus of cycle n + 1
  function void next(longint n, bit pready, bit [31:0] prdata, bit pslverr);
    if (phase == 2 && pready) begin
      current.rdata = prdata;
      current.slverr = pslverr;
      current.cycle = n;
      current.done = 1'b1;
      phase = 0;
    end
    if (phase == 1) phase = 2;
    else if (phase == 0 && queue.size() != 0) begin
      current = queue.pop_front();
      phase = 1;
    end
    psel = phase != 0;
    penable = phase == 2;
  endfunction
endclass
