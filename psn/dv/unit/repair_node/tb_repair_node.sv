// Unit test of the repair node at both bus widths
module tb_repair_node;

  localparam int BENCHES = 2;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done  [BENCHES];
  int errors[BENCHES];
  int checks[BENCHES];

  repair_node_bench #(
      .W   (16),
      .SEED(31)
  ) u_w16 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  repair_node_bench #(
      .W   (32),
      .SEED(32)
  ) u_w32 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  initial begin
    int total_errors;
    int total_checks;
    wait (done[0] && done[1]);
    total_errors = errors[0] + errors[1];
    total_checks = checks[0] + checks[1];
    $display("%0d checks, %0d errors", total_checks, total_errors);
    if (total_errors != 0 || total_checks == 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * 2_000_000);
    $display("TEST FAILED");
    $fatal(1, "timeout");
  end

endmodule
