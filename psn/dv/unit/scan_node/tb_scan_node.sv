// Unit test of the scan node at both bus widths, three channel counts and two settle times
module tb_scan_node;

  localparam int BENCHES = 6;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bit done  [BENCHES];
  int errors[BENCHES];
  int checks[BENCHES];

  scan_node_bench #(
      .W   (16),
      .N_CH(1),
      .SEED(11)
  ) u_w16_ch1 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  scan_node_bench #(
      .W         (16),
      .N_CH      (8),
      .MUX_SETTLE(7),
      .SEED      (12)
  ) u_w16_ch8_settle7 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  scan_node_bench #(
      .W   (16),
      .N_CH(16),
      .SEED(13)
  ) u_w16_ch16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  scan_node_bench #(
      .W   (32),
      .N_CH(1),
      .SEED(21)
  ) u_w32_ch1 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  scan_node_bench #(
      .W   (32),
      .N_CH(8),
      .SEED(22)
  ) u_w32_ch8 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  scan_node_bench #(
      .W         (32),
      .N_CH      (16),
      .MUX_SETTLE(7),
      .SEED      (23)
  ) u_w32_ch16_settle7 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5]),
      .checks(checks[5])
  );

  initial begin
    int total_errors;
    int total_checks;
    bit all_done;
    all_done = 1'b0;
    while (!all_done) begin
      @(posedge clk);
      all_done = 1'b1;
      for (int i = 0; i < BENCHES; i++) all_done &= done[i];
    end
    total_errors = 0;
    total_checks = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
    end
    if (total_errors == 0 && total_checks > 0) begin
      $display("TEST PASSED (%0d checks)", total_checks);
    end else begin
      $display("TEST FAILED (%0d errors in %0d checks)", total_errors, total_checks);
    end
    $finish;
  end

endmodule
