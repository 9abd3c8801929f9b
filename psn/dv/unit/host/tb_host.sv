// Unit test of the scan network host at both bus widths, with and without the repair controller
module tb_host;

  localparam int BENCHES = 4;

  bit done  [BENCHES];
  int errors[BENCHES];
  int checks[BENCHES];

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

  tb_host_repair_bench #(
      .W(16)
  ) u_repair_w16 (
      .o_done  (done[2]),
      .o_errors(errors[2]),
      .o_checks(checks[2])
  );

  tb_host_repair_bench #(
      .W(32)
  ) u_repair_w32 (
      .o_done  (done[3]),
      .o_errors(errors[3]),
      .o_checks(checks[3])
  );

  initial begin
    int total_errors;
    int total_checks;
    bit silent;
    wait (done[0] && done[1] && done[2] && done[3]);
    total_errors = 0;
    total_checks = 0;
    silent = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_errors += errors[i];
      total_checks += checks[i];
      if (checks[i] == 0) silent = 1;
    end
    $display("checks %0d, errors %0d", total_checks, total_errors);
    if (total_errors != 0) $fatal(1, "TEST FAILED: %0d errors", total_errors);
    if (silent) $fatal(1, "TEST FAILED: a bench checked nothing");
    $display("TEST PASSED");
    $finish;
  end

endmodule
