// Fuse array with random latency on the host's request and acknowledge port

class psn_rtb_fuse;

  virtual psn_rtb_fuse_if vif;
  virtual psn_rtb_probe_if probe;

  bit [31:0] image[BUFFER_WORDS];
  int unsigned min_latency = 1;
  int unsigned max_latency = 6;
  bit hold_ack = 1'b1;
  int timeout_word = -1;
  int stuck_word = -1;
  int unsigned stuck_cycles = 0;
  // Answered at its latency even when the request has dropped before
  int late_word = -1;
  longint unsigned release_at = 0;

  // Latencies of each word, drawn at load so that the model can take them
  int unsigned ack_latency[BUFFER_WORDS];
  int unsigned low_delay[BUFFER_WORDS];

  psn_rtb_fuse_read_t reads[$];

  function new(virtual psn_rtb_fuse_if vif, virtual psn_rtb_probe_if probe);
    this.vif = vif;
    this.probe = probe;
    vif.ack = 1'b0;
    vif.data = '0;
    draw_latencies();
  endfunction

  // Unused words hold random data, so that a read past the image shows
  function void load(bit [31:0] words[$]);
    foreach (image[i]) image[i] = i < words.size() ? words[i] : $urandom;
    hold_ack = 1'($urandom);
    max_latency = $urandom_range(12, 1);
    draw_latencies();
    reads.delete();
  endfunction

  // The acknowledge falls in the cycle after it rose, or with hold_ack one or two cycles
  // after the request has dropped
  function void draw_latencies();
    foreach (ack_latency[i]) begin
      ack_latency[i] = $urandom_range(max_latency, min_latency);
      low_delay[i] = hold_ack ? 2 + $urandom_range(1, 0) : 1;
    end
  endfunction

  task automatic run();
    enum {IDLE, WAIT, ACK} state = IDLE;
    psn_rtb_fuse_read_t read;
    int unsigned latency = 0;
    longint unsigned low_at = 0;
    bit held = 1'b0;
    int unsigned entry = 0;
    forever begin
      @(posedge vif.clk);
      #(DRIVE_DELAY);
      if (!probe.rst_n) begin
        state = IDLE;
        vif.ack = 1'b0;
        continue;
      end
      case (state)
        IDLE: begin
          vif.ack = 1'b0;
          vif.data = $urandom;
          if (vif.req) begin
            read.request = probe.cycle;
            read.addr = vif.addr;
            read.answered = 1'b0;
            latency = ack_latency[read.addr];
            state = WAIT;
          end
        end
        WAIT: begin
          vif.data = $urandom;
          if (!vif.req && int'(read.addr) != late_word) begin
            psn_rtb_report::check(int'(read.addr) == timeout_word, $sformatf(
                                  "fuse request of word %0d dropped before its acknowledge",
                                  read.addr));
            reads.push_back(read);
            state = IDLE;
          end else begin
            psn_rtb_report::check(!vif.req || vif.addr == read.addr, $sformatf(
                                  "fuse address changed from %0d to %0d within a request",
                                  read.addr, vif.addr));
            if (int'(read.addr) != timeout_word && probe.cycle - read.request == latency) begin
              vif.ack = 1'b1;
              vif.data = image[read.addr];
              read.ack = probe.cycle;
              read.answered = 1'b1;
              read.ack_low = 0;
              low_at = 0;
              held = int'(read.addr) == stuck_word;
              entry = reads.size();
              reads.push_back(read);
              state = ACK;
            end
          end
        end
        ACK: begin
          vif.data = $urandom;
          if (held && vif.req)
            psn_rtb_report::error($sformatf(
                                  "fuse request raised while the acknowledge of word %0d is still high",
                                  read.addr));
          if (probe.cycle == read.ack + 1)
            psn_rtb_report::check(!vif.req, $sformatf(
                                  "fuse request of word %0d not dropped in the cycle after its acknowledge",
                                  read.addr));
          if (held) low_at = release_at != 0 ? release_at : read.ack + stuck_cycles;
          else if (!hold_ack) low_at = read.ack + 1;
          else if (low_at == 0 && !vif.req) low_at = probe.cycle + low_delay[read.addr] - 1;
          else if (low_at != 0 && vif.req)
            psn_rtb_report::error("fuse request raised again before the acknowledge fell");
          if (low_at != 0 && probe.cycle == low_at) begin
            vif.ack = 1'b0;
            if (entry < reads.size() && reads[entry].request == read.request)
              reads[entry].ack_low = probe.cycle;
            if (held) release_at = 0;
            state = IDLE;
          end
        end
      endcase
    end
  endtask

endclass
