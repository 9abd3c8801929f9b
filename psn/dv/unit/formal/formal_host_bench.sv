// Random traffic into the host proof harness, with its assertions and SVA twins running
module formal_host_bench
  import psn_pkg::*;
#(
    parameter int unsigned W = 16,
    // Ring latency of the run, 0 for a random one below the harness's MAX_RING_LATENCY
    parameter int unsigned LATENCY = 12,
    parameter int unsigned CYCLES = 120_000
) (
    input  logic clk,
    output bit   done,
    output int   unexercised
);

  localparam int unsigned MAX_RING_LATENCY = 12;
  localparam int unsigned NUM_COUNTS = 8;

  logic                  rst_n = 1'b0;
  logic                  tp_vld = 1'b0;
  logic                  tp_sof = 1'b0;
  logic [         W-1:0] tp_data = '0;
  logic [           7:0] latency;
  logic [         W-1:0] ring_data = '0;
  logic                  st_tvalid = 1'b0;
  logic [         W-1:0] st_tdata = '0;
  logic                  st_tuser = 1'b0;
  logic                  sr_tready = 1'b0;
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [APB_ADDR_W-1:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic                  fuse_ack = 1'b0;
  logic [          31:0] fuse_data = '0;
  logic                  repair_auto = 1'b0;

  // The latency must hold from the first edge, because the harness assumes it fixed
  initial latency = LATENCY != 0 ? 8'(LATENCY) : 8'($urandom_range(1, MAX_RING_LATENCY - 1));

  psn_formal_host #(
      .W               (W),
      .MAX_RING_LATENCY(MAX_RING_LATENCY)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tp_vld     (tp_vld),
      .i_tp_sof     (tp_sof),
      .i_tp_data    (tp_data),
      .i_latency    (latency),
      .i_ring_data  (ring_data),
      .i_st_tvalid  (st_tvalid),
      .i_st_tdata   (st_tdata),
      .i_st_tuser   (st_tuser),
      .i_sr_tready  (sr_tready),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .i_fuse_ack   (fuse_ack),
      .i_fuse_data  (fuse_data),
      .i_repair_auto(repair_auto)
  );

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Frames as words, first word with sof
  typedef struct packed {
    logic         sof;
    logic [W-1:0] data;
  } word_t;

  function automatic void push_bits(inout logic bits[$], input logic [63:0] value, input int count);
    for (int i = 0; i < count; i++) bits.push_back(value[i]);
  endfunction

  // Short frames mostly, or a LOAD of up to max_bits payload bits
  function automatic void make_frame(output word_t words[$], input int max_bits);
    logic [63:0] header;
    logic bits[$];
    frame_type_e kind;
    int k;
    int p;
    kind = frame_type_e'($urandom_range(1, 6));
    if (chance(2)) kind = frame_type_e'($urandom_range(7, 15));
    header = '0;
    header[HDR_TYPE_LSB+:HDR_TYPE_W] = kind;
    header[HDR_ADDR_LSB+:HDR_ADDR_W] = HDR_ADDR_W'($urandom());
    if (kind == FRAME_LOAD) begin
      k = $urandom_range(1, 3);
      p = $urandom_range(1, max_bits / k);
      header[HDR_K_LSB+:HDR_K_W] = HDR_K_W'(k);
      header[HDR_P_LSB+:HDR_P_W] = HDR_P_W'(p);
      header[LOAD_HDR_PARITY_BIT] = ^header[62:0] ^ chance(2);
      push_bits(bits, header, LOAD_HDR_BITS);
      for (int i = 0; i < k * p; i++) bits.push_back(1'($urandom()));
    end else begin
      if (kind inside {FRAME_CAPTURE, FRAME_RESET})
        header[HDR_GAP_LSB+:HDR_GAP_W] = HDR_GAP_W'($urandom_range(0, 12));
      else header[HDR_REG_LSB+:HDR_REG_W] = HDR_REG_W'($urandom_range(0, 9));
      header[HDR_PARITY_BIT] = ^header[30:0] ^ chance(2);
      push_bits(bits, header, HDR_BITS);
      if (kind inside {FRAME_ENUM, FRAME_WRITE, FRAME_READ})
        push_bits(bits, 64'($urandom()), WORD_BITS);
    end
    words = {};
    for (int i = 0; i < (bits.size() + W - 1) / W; i++) begin
      word_t word;
      word.sof  = i == 0;
      word.data = '0;
      for (int b = 0; b < W; b++) if (i * W + b < bits.size()) word.data[b] = bits[i*W+b];
      words.push_back(word);
    end
    if (chance(3)) words = words[0:$urandom_range(0, words.size()-1)];
  endfunction

  // APB4 transfer, with the signals held through wait states
  task automatic apb(input logic write, input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value,
                     output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = value;
    pstrb   = chance(2) ? 4'($urandom()) : 4'hf;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!u_harness.pready) @(posedge clk);
    rdata = u_harness.prdata;
    error = u_harness.pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] value);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, value, rdata, error);
  endtask

  function automatic logic [APB_ADDR_W-1:0] any_register();
    logic [APB_ADDR_W-1:0] addresses[11] = '{
        HREG_ID,
        HREG_CTRL,
        HREG_STATUS,
        HREG_ERR,
        HREG_ENUM,
        HREG_FIFO_STATUS,
        HREG_IRQ_STATUS,
        HREG_IRQ_ENABLE,
        HREG_REPAIR_STATUS,
        HREG_FUSE_TIMEOUT,
        HREG_RB_COUNT
    };
    if (chance(5)) return APB_ADDR_W'($urandom());
    return addresses[$urandom_range(0, 10)];
  endfunction

  // TX frames with the RX FIFO left unread, so that its credit runs out
  task automatic tx_frames(input int frames, input bit drain);
    word_t words[$];
    logic [31:0] rdata;
    logic error;
    for (int f = 0; f < frames; f++) begin
      make_frame(words, 96);
      foreach (words[i]) begin
        int tries;
        tries = 0;
        do begin
          apb(1'b1, words[i].sof ? HREG_TX_DATA_SOF : HREG_TX_DATA,
              32'($urandom()) << W | 32'(words[i].data), rdata, error);
          tries++;
          if (drain) rx_drain();
        end while (error && tries < 4);
      end
    end
  endtask

  task automatic rx_drain();
    logic [31:0] rdata;
    logic error;
    apb(1'b0, HREG_FIFO_STATUS, '0, rdata, error);
    repeat (int'(rdata[7:0])) apb(1'b0, HREG_RX_DATA, '0, rdata, error);
  endtask

  task automatic register_traffic(input int accesses);
    logic [31:0] rdata;
    logic error;
    repeat (accesses) begin
      unique case ($urandom_range(
          0, 9
      ))
        0: apb_write(HREG_ERR, $urandom());
        1: apb_write(HREG_IRQ_STATUS, $urandom());
        2: apb_write(HREG_IRQ_ENABLE, $urandom());
        3: apb(1'b0, HREG_RX_DATA, '0, rdata, error);
        default: apb(1'b0, any_register(), '0, rdata, error);
      endcase
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
  endtask

  // Source phases driven over APB, with a flush now and then
  initial begin
    int source;
    repeat ($urandom_range(2, 4)) @(negedge clk);
    rst_n = 1'b1;
    while (!done) begin
      source = $urandom_range(0, 9) < 4 ? 1 : $urandom_range(0, 9) < 7 ? 2 : 0;
      apb_write(HREG_CTRL, 32'(source) | (chance(8) ? 32'(1) << HCTRL_FLUSH_BIT : '0));
      if (source == 2) begin
        tx_frames($urandom_range(4, 20), chance(40));
        if (chance(70)) rx_drain();
      end else begin
        register_traffic($urandom_range(10, 60));
      end
    end
  end

  // Host resets in mid-traffic
  initial begin
    forever begin
      repeat ($urandom_range(3000, 9000)) @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 3)) @(negedge clk);
      rst_n = 1'b1;
    end
  end

  // Stream in, held until taken
  initial begin
    word_t words[$];
    forever begin
      make_frame(words, 1200);
      foreach (words[i]) begin
        if (chance(20)) begin
          @(negedge clk);
          st_tvalid = 1'b0;
          repeat ($urandom_range(0, 4)) @(negedge clk);
        end
        @(negedge clk);
        st_tvalid = 1'b1;
        st_tuser  = words[i].sof;
        st_tdata  = words[i].data;
        @(posedge clk);
        while (!u_harness.st_tready) @(posedge clk);
      end
      @(negedge clk);
      st_tvalid = 1'b0;
      st_tuser  = 1'($urandom());
      st_tdata  = W'($urandom());
    end
  end

  // Stream return: long stalls that fill the buffer, then random and open phases
  initial begin
    forever begin
      sr_tready = 1'b0;
      repeat ($urandom_range(200, 900)) @(negedge clk);
      repeat ($urandom_range(
          100, 500
      )) begin
        @(negedge clk);
        sr_tready = chance(50);
      end
      sr_tready = 1'b1;
      repeat ($urandom_range(50, 300)) @(negedge clk);
    end
  end

  // Tester pins, with the host dropping what it cannot admit
  initial begin
    word_t words[$];
    forever begin
      make_frame(words, 64);
      foreach (words[i]) begin
        @(negedge clk);
        tp_vld  = 1'b1;
        tp_sof  = words[i].sof;
        tp_data = words[i].data;
        if (chance(30)) begin
          @(negedge clk);
          tp_vld = 1'b0;
        end
      end
      @(negedge clk);
      tp_vld = 1'b0;
      repeat ($urandom_range(0, 30)) @(negedge clk);
    end
  end

  // Ring data and the unused fuse port
  initial begin
    forever begin
      @(negedge clk);
      ring_data = W'($urandom());
      fuse_ack = chance(10);
      fuse_data = $urandom();
      repair_auto = chance(50);
    end
  end

  initial begin
    repeat (CYCLES) @(negedge clk);
    done = 1'b1;
  end

  // Cycles in which each property was checked with its antecedent true
  string names[NUM_COUNTS] = '{
      "a_stream_no_overflow (push)",
      "a_stream_no_overflow (push to last word)",
      "a_stream_no_overflow (full)",
      "a_rx_no_overflow (push)",
      "a_rx_no_overflow (push to last word)",
      "a_rx_no_overflow (full)",
      "flush with a word returning",
      "host reset"
  };
  int unsigned counts[NUM_COUNTS];

  initial for (int i = 0; i < NUM_COUNTS; i++) counts[i] = 0;

  always @(posedge clk) begin
    if (!u_harness.init_r && u_harness.rst_n && !done) begin
      if (u_harness.stream_push) counts[0]++;
      if (u_harness.stream_push && 32'(u_harness.u_dut.st_level) == STREAM_RET_DEPTH - 1)
        counts[1]++;
      if (u_harness.stream_full) counts[2]++;
      if (u_harness.rx_push) counts[3]++;
      if (u_harness.rx_push && 32'(u_harness.u_dut.rx_level) == RX_DEPTH - 1) counts[4]++;
      if (u_harness.rx_full) counts[5]++;
      if (u_harness.flushing && u_harness.return_vld) counts[6]++;
    end
    if (!rst_n && !done) counts[7]++;
  end

  always @(posedge done) begin
    unexercised = 0;
    for (int i = 0; i < NUM_COUNTS; i++) begin
      $display("host W=%0d latency %0d  %-42s %0d", W, latency, names[i], counts[i]);
      if (counts[i] == 0) unexercised++;
    end
  end

endmodule
