// Error and check counting shared by every checker

class psn_tb_report;

  static int unsigned errors = 0;
  static int unsigned checks = 0;
  static int unsigned max_printed = 40;
  static longint cycle = 0;

  static function void error(string message);
    errors++;
    if (errors <= max_printed) $display("ERROR [cycle %0d] %s", cycle, message);
    else if (errors == max_printed + 1) $display("ERROR further errors not printed");
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) error(message);
  endfunction

  static function void check_eq(longint unsigned seen, longint unsigned expected, string what);
    checks++;
    if (seen != expected) error($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  static function void info(string message);
    $display("INFO  [cycle %0d] %s", cycle, message);
  endfunction

  // A test that checked nothing fails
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
