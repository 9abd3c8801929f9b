// Runs the scan network's proof harnesses in simulation, so that their SVA twins see traffic
module tb_formal;

  localparam int NUM_BENCHES = 5;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  bit done[NUM_BENCHES];
  int unexercised[NUM_BENCHES];

  // Scan nodes as in the proof tasks
  formal_node_bench #(
      .N_CH  (8),
      .CHECKS(1)
  ) u_bus8 (
      .clk        (clk),
      .done       (done[0]),
      .unexercised(unexercised[0])
  );

  formal_node_bench #(
      .N_CH  (16),
      .CHECKS(1)
  ) u_bus16 (
      .clk        (clk),
      .done       (done[1]),
      .unexercised(unexercised[1])
  );

  formal_node_bench #(
      .N_CH  (8),
      .CHECKS(2)
  ) u_settle8 (
      .clk        (clk),
      .done       (done[2]),
      .unexercised(unexercised[2])
  );

  // Hosts at the longest ring and at a random shorter one
  formal_host_bench #(
      .LATENCY(12)
  ) u_host_long (
      .clk        (clk),
      .done       (done[3]),
      .unexercised(unexercised[3])
  );

  formal_host_bench #(
      .LATENCY(0)
  ) u_host_short (
      .clk        (clk),
      .done       (done[4]),
      .unexercised(unexercised[4])
  );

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
