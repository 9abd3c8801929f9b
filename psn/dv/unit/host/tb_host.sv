// Unit test of the scan network host at both bus widths, without the repair controller
module tb_host;

  bit done  [2];
  int errors[2];
  int checks[2];

  tb_host_bench #(
      .W(16)
  ) u_w16 (
      .o_done  (done[0]),
      .o_errors(errors[0]),
      .o_checks(checks[0])
  );

  tb_host_bench #(
      .W(32)
  ) u_w32 (
      .o_done  (done[1]),
      .o_errors(errors[1]),
      .o_checks(checks[1])
  );

  initial begin
    wait (done[0] && done[1]);
    $display("checks %0d, errors %0d", checks[0] + checks[1], errors[0] + errors[1]);
    if (errors[0] + errors[1] != 0) $fatal(1, "TEST FAILED: %0d errors", errors[0] + errors[1]);
    if (checks[0] == 0 || checks[1] == 0) $fatal(1, "TEST FAILED: a bench checked nothing");
    $display("TEST PASSED");
    $finish;
  end

endmodule
