// Error counting shared by every checker.
class tb_report;
  static int unsigned errors;
  static int unsigned shown_limit = 25;

  static function void error(string message);
    errors++;
    if (errors <= shown_limit) $error("%s", message);
    else if (errors == shown_limit + 1) $display("[report] further errors are counted only");
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction

  static function void final_result(string test_name);
    if (errors == 0) $display("RESULT: PASS (%s)", test_name);
    else $error("RESULT: FAIL (%s, %0d errors)", test_name, errors);
  endfunction
endclass
