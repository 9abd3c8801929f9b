// Runs the scan network's proof harnesses in simulation, so that their SVA twins see traffic
module tb_formal;

  localparam int NUM_BENCHES = 10;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  bit done[NUM_BENCHES];
  int unexercised[NUM_BENCHES];

  // Scan nodes and hosts as in the proof tasks, at both bus widths
  for (genvar width = 0; width < 2; width++) begin : g_width
    localparam int unsigned W = width == 0 ? 16 : 32;
    localparam int FIRST = 5 * width;

    formal_node_bench #(
        .W     (W),
        .N_CH  (8),
        .CHECKS(1)
    ) u_bus8 (
        .clk        (clk),
        .done       (done[FIRST]),
        .unexercised(unexercised[FIRST])
    );

    formal_node_bench #(
        .W     (W),
        .N_CH  (16),
        .CHECKS(1)
    ) u_bus16 (
        .clk        (clk),
        .done       (done[FIRST+1]),
        .unexercised(unexercised[FIRST+1])
    );

    formal_node_bench #(
        .W     (W),
        .N_CH  (8),
        .CHECKS(2)
    ) u_settle8 (
        .clk        (clk),
        .done       (done[FIRST+2]),
        .unexercised(unexercised[FIRST+2])
    );

    // Hosts at the longest ring and at a random shorter one
    formal_host_bench #(
        .W      (W),
        .LATENCY(12)
    ) u_host_long (
        .clk        (clk),
        .done       (done[FIRST+3]),
        .unexercised(unexercised[FIRST+3])
    );

    formal_host_bench #(
        .W      (W),
        .LATENCY(0)
    ) u_host_short (
        .clk        (clk),
        .done       (done[FIRST+4]),
        .unexercised(unexercised[FIRST+4])
    );
  end

  initial begin
    int missing;
    for (int i = 0; i < NUM_BENCHES; i++) wait (done[i]);
    @(negedge clk);
    missing = 0;
    for (int i = 0; i < NUM_BENCHES; i++) missing += unexercised[i];
    if (missing != 0)
      $fatal(1, "TEST FAILED: %0d properties never had their antecedent true", missing);
    $display("TEST PASSED");
    $finish;
  end

endmodule
