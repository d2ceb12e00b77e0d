// =============================================================================
// jm_tb_report.svh : error collection and the results line
// =============================================================================

class jm_report;
  static int unsigned     errors;
  static string           first_error = "";
  static longint unsigned cycle;
  static int unsigned     shown_limit = 40;
  static bit              verbose;

  static function void error(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= shown_limit) $display("[%0d] ERROR %s", cycle, message);
    if (errors == shown_limit) $display("[%0d] further errors not shown", cycle);
  endfunction

  static function void info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  static function void debug(string message);
    if (verbose) $display("[%0d] %s", cycle, message);
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction

  // Prints the single results line
  static function void finish_line();
    if (errors == 0) $display("PASS");
    else $display("FAIL: %s (%0d errors)", first_error, errors);
  endfunction
endclass
