// =============================================================================
// hep_check.svh : check counting and mismatch reports
// =============================================================================

class hep_check;

  static int checks = 0;
  static int errors = 0;
  static int error_limit = 50;

  // While capture is set a self-test expects failures: they are counted in
  // caught and neither reported nor counted as errors
  static bit capture = 0;
  static int caught = 0;

  static function void fail(string what);
    if (capture) begin
      caught++;
      $display("  caught: %s", what);
      return;
    end
    errors++;
    if (errors <= error_limit) $error("%s", what);
  endfunction

  static function bit ok(bit condition, string what);
    checks++;
    if (!condition) fail(what);
    return condition;
  endfunction

  static function bit equal(longint unsigned seen, longint unsigned expected, string what);
    checks++;
    if (seen != expected) begin
      fail($sformatf("%s: seen %0h, expected %0h", what, seen, expected));
      return 0;
    end
    return 1;
  endfunction

  // Prints the closing line of a test
  static function void close(string test);
    if (errors == 0 && checks > 0)
      $display("TEST PASSED %s (%0d checks)", test, checks);
    else
      $display("TEST FAILED %s (%0d checks, %0d errors)", test, checks, errors);
  endfunction

endclass
