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

// Search-to-search times of one thread, split by the seek of the first result
class jm_search_stats;
  static int unsigned     far_from = 256;
  static longint unsigned far_count, far_sum, far_max;
  static longint unsigned near_count, near_sum, near_max;

  static function void add(bit is_far, longint unsigned cycles);
    if (is_far) begin
      far_count++;
      far_sum += cycles;
      if (cycles > far_max) far_max = cycles;
    end else begin
      near_count++;
      near_sum += cycles;
      if (cycles > near_max) near_max = cycles;
    end
  endfunction

  static function void clear();
    far_count = 0;
    far_sum = 0;
    far_max = 0;
    near_count = 0;
    near_sum = 0;
    near_max = 0;
  endfunction
endclass
