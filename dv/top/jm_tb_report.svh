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

// Window reads and bank writes seen at the packet buffer pins
class jm_bank_stats;
  static int unsigned     latency_limit = 47;
  static longint unsigned reads, alone_reads, over_limit;
  static longint unsigned latency_max, alone_latency_max;
  static longint unsigned run_max, run_max_cycle;
  static int unsigned     run_max_bank;

  static function void clear();
    reads = 0;
    alone_reads = 0;
    over_limit = 0;
    latency_max = 0;
    alone_latency_max = 0;
    run_max = 0;
    run_max_cycle = 0;
    run_max_bank = 0;
  endfunction

  static function void add_read(bit alone, longint unsigned latency);
    reads++;
    if (latency > latency_max) latency_max = latency;
    if (!alone) return;
    alone_reads++;
    if (latency > alone_latency_max) alone_latency_max = latency;
    if (latency > latency_limit) begin
      over_limit++;
      if (over_limit <= 10)
        jm_report::error($sformatf("window read alone took %0d cycles, above the %0d-cycle bound", latency,
                                   latency_limit));
    end
  endfunction

  static function void add_run(int unsigned bank, longint unsigned cycles, longint unsigned cycle);
    if (cycles <= run_max) return;
    run_max = cycles;
    run_max_bank = bank;
    run_max_cycle = cycle;
  endfunction
endclass

// Swap situations the tests reach, as the ports show them, for the cover
// points of the program banks
typedef enum int {
  BANK_SWAP_LINE_RATE,
  BANK_RESTART,
  BANK_CONTINUE,
  BANK_STANDBY_WRITE,
  BANK_SWAP_REFUSED,
  BANK_SWAP_WITH_COMMAND,
  BANK_OLD_WRITE_REFUSED,
  BANK_OLD_BUDGET_TAKEN,
  BANK_OLD_INVALIDATE_TAKEN,
  BANK_RUNAWAY_STOPPED,
  BANK_SWAP_ENTRY_BUSY,
  BANK_RESET_PENDING,
  BANK_SWAP_AFTER_DONE,
  BANK_SWAP_RING_FULL,
  BANK_LOOP_MIXED,
  BANK_SWAP_AFTER_LOAD
} bank_situation_e;

class jm_bank_cover;
  static bank_situation_e seen[$];

  static function void note(bank_situation_e situation);
    seen.push_back(situation);
  endfunction
endclass
