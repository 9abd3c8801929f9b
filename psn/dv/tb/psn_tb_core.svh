// Core models behind the nodes: scan chains, the capture handshake and repair chains

localparam int unsigned MAX_CHAIN = 64;

class psn_tb_core;
  int unsigned n_ch;
  int unsigned length[16];
  bit cells[16][MAX_CHAIN];
  bit x_flag[16][MAX_CHAIN];
  bit x_source[16][MAX_CHAIN];
  bit [31:0] salt;
  int unsigned shifts;
  int unsigned captures;

  function new(int unsigned n_ch, int unsigned min_length, int unsigned max_length,
               int unsigned x_permille);
    this.n_ch = n_ch;
    salt = $urandom;
    for (int c = 0; c < 16; c++) begin
      length[c] = (c < n_ch) ? $urandom_range(max_length, min_length) : 1;
      for (int i = 0; i < MAX_CHAIN; i++) begin
        cells[c][i] = 1'($urandom);
        x_flag[c][i] = 1'b0;
        x_source[c][i] = ($urandom_range(999, 0) < x_permille);
      end
    end
  endfunction

  function psn_tb_core clone();
    psn_tb_core copy = new(n_ch, 1, 1, 0);
    copy.length = length;
    copy.cells = cells;
    copy.x_flag = x_flag;
    copy.x_source = x_source;
    copy.salt = salt;
    return copy;
  endfunction

  function int unsigned longest();
    int unsigned best = 0;
    for (int c = 0; c < int'(n_ch); c++) if (length[c] > best) best = length[c];
    return best;
  endfunction

  function bit [15:0] so();
    bit [15:0] value = '0;
    for (int c = 0; c < int'(n_ch); c++) value[c] = cells[c][length[c]-1];
    return value;
  endfunction

  function bit [15:0] so_unknown();
    bit [15:0] value = '0;
    for (int c = 0; c < int'(n_ch); c++) value[c] = x_flag[c][length[c]-1];
    return value;
  endfunction

  function void shift(bit [15:0] si);
    for (int c = 0; c < int'(n_ch); c++) begin
      for (int i = int'(length[c]) - 1; i > 0; i--) begin
        cells[c][i] = cells[c][i-1];
        x_flag[c][i] = x_flag[c][i-1];
      end
      cells[c][0] = si[c];
      x_flag[c][0] = 1'b0;
    end
    shifts++;
  endfunction

  // Each cell takes its right neighbour, a cell of the next chain and a fixed salt bit. X sources
  // take a random value in the real core, and the prediction marks what depends on one.
  function void capture(bit predict);
    bit next_cells[16][MAX_CHAIN];
    bit next_x[16][MAX_CHAIN];
    int unsigned other;
    int unsigned i_right;
    int unsigned i_other;
    for (int c = 0; c < int'(n_ch); c++) begin
      other = (c + 1) % n_ch;
      for (int i = 0; i < int'(length[c]); i++) begin
        i_right = (i + 1) % length[c];
        i_other = i % length[other];
        next_cells[c][i] = cells[c][i_right] ^ cells[other][i_other] ^ salt[(c*7+i)%32];
        next_x[c][i] = x_flag[c][i_right] | x_flag[other][i_other];
        if (x_source[c][i]) begin
          next_x[c][i] = 1'b1;
          next_cells[c][i] = predict ? 1'b0 : 1'($urandom);
        end
      end
    end
    for (int c = 0; c < int'(n_ch); c++) begin
      for (int i = 0; i < int'(length[c]); i++) begin
        cells[c][i] = next_cells[c][i];
        x_flag[c][i] = next_x[c][i];
      end
    end
    captures++;
  endfunction
endclass

// The core's clock controller for a handshake capture. It raises the acknowledge only while it
// sees the request, after a delay, and drops it a few cycles after the request falls.
class psn_tb_responder;
  psn_tb_core core;
  psn_model_scan_node node;
  bit ack;
  bit counting;
  int unsigned count;
  int unsigned drop_count;
  bit dropping;
  int unsigned min_delay = 1;
  int unsigned max_delay = 6;
  int unsigned max_drop = 3;

  // A set offset raises the acknowledge so that the node sees it at its timeout cycle plus offset
  bit timed = 1'b0;
  int timed_offset = 0;
  longint rise_at = -1;
  int unsigned handshakes;

  function new(psn_tb_core core, psn_model_scan_node node);
    this.core = core;
    this.node = node;
  endfunction

  // Request of cycle n in, acknowledge of cycle n + 1 out
  function void tick(longint n, bit req);
    if (!req) begin
      counting = 1'b0;
      if (ack) begin
        if (!dropping) begin
          dropping = 1'b1;
          drop_count = $urandom_range(max_drop, 0);
        end
        if (drop_count == 0) begin
          ack = 1'b0;
          dropping = 1'b0;
        end else drop_count--;
      end
      return;
    end
    dropping = 1'b0;
    if (ack) return;
    if (!counting) begin
      counting = 1'b1;
      count = $urandom_range(max_delay, min_delay);
      rise_at = timed ? node.proc_t + timed_offset - 2 : -1;
    end
    if (timed ? (n + 1 >= rise_at) : (count == 0)) begin
      core.capture(1'b0);
      ack = 1'b1;
      counting = 1'b0;
      handshakes++;
    end else if (count != 0) count--;
  endfunction
endclass

class psn_tb_repair_chain;
  int unsigned length;
  bit cells[$];
  bit latches[$];
  bit analysis[$];
  int unsigned updates;

  function new(int unsigned length);
    this.length = length;
    for (int i = 0; i < int'(length); i++) begin
      cells.push_back(1'($urandom));
      latches.push_back(1'b0);
      analysis.push_back(1'($urandom));
    end
  endfunction

  function bit so();
    return cells[length-1];
  endfunction

  function void tick(bit shift, bit si, bit update, bit capture);
    if (update) begin
      latches = cells;
      updates++;
    end
    if (capture) cells = analysis;
    else if (shift) begin
      void'(cells.pop_back());
      cells.push_front(si);
    end
  endfunction
endclass
