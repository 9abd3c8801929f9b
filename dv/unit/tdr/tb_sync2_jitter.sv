// Simulation model of the two-flop synchronizer with metastability injection. It replaces the
// wrapper in this unit test only. A bit that changed less than 1 ns before the sampling edge takes
// its new value at that edge or, at random, one edge later, so bits that change together can
// cross one cycle apart.
module pl_lbist_sync2 #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  localparam longint JITTER_WINDOW_FS = 1_000_000;

  // Times are taken in whole femtoseconds, because the model runs in the time unit of its compile,
  // and real times carry rounding errors that would decide a change right at the window's edge.
  function automatic longint now_fs();
    return longint'($realtime * (1.0e15 / 1s));
  endfunction

  logic   [WIDTH-1:0] meta_r;
  logic   [WIDTH-1:0] sync_r;
  logic   [WIDTH-1:0] last_d;
  longint             changed_at[WIDTH];

  initial begin
    last_d = i_d;
    for (int b = 0; b < WIDTH; b++) changed_at[b] = 0;
  end

  // Time of the last change of each bit
  always @(i_d) begin
    for (int b = 0; b < WIDTH; b++) begin
      if (i_d[b] !== last_d[b]) changed_at[b] = now_fs();
    end
    last_d = i_d;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VALUE;
      sync_r <= RESET_VALUE;
    end else begin
      for (int b = 0; b < WIDTH; b++) begin
        if (i_d[b] !== meta_r[b] && now_fs() - changed_at[b] < JITTER_WINDOW_FS && $urandom_range(
                1
            ) == 1) begin
          meta_r[b] <= meta_r[b];
        end else begin
          meta_r[b] <= i_d[b];
        end
      end
      sync_r <= meta_r;
    end
  end

  assign o_q = sync_r;

endmodule
