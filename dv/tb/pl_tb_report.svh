// Error counting shared by every checker

class pl_tb_report;

  static int unsigned errors = 0;
  static int unsigned checks = 0;
  static int unsigned max_printed = 40;

  // A checker self-test collects the errors it provokes instead of failing
  static bit collecting = 1'b0;
  static int unsigned collected = 0;

  // Cycle n begins at rising edge n, the first edge being half a period after time zero
  static function longint unsigned now();
    return ($time < CLK_PERIOD / 2) ? 0 : ($time - CLK_PERIOD / 2) / CLK_PERIOD + 1;
  endfunction

  static function void error(string message);
    if (collecting) begin
      collected++;
      if (collected <= 3) $display("INFO  [cycle %0d] provoked: %s", now(), message);
      return;
    end
    errors++;
    if (errors <= max_printed) $display("ERROR [cycle %0d] %s", now(), message);
    else if (errors == max_printed + 1) $display("ERROR further errors not printed");
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void info(string message);
    $display("INFO  [cycle %0d] %s", now(), message);
  endfunction

  // The final verdict; a test that checked nothing fails
  static function void finish(string test_name);
    if (checks == 0) error($sformatf("test %s ran no checks", test_name));
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

endclass
