// =============================================================================
// tb_tcam.sv : random test of the program store and its two banks
// =============================================================================

module tb_tcam;
  import jm_pkg::*;

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned BANKS = PROGRAM_BANKS;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned THREADS = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned DEFAULT_SEED = 32'h7C3A_0001;
  localparam int unsigned MIXED_CYCLES = 20000;
  localparam int unsigned STANDBY_CYCLES = 10000;
  localparam int unsigned CHECK_CYCLES = 2000;
  localparam int unsigned RESET_CHECK_CYCLES = 1000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SEARCH_LATENCY = 5;
  localparam int unsigned HOLD_LIMIT = 16;
  localparam int unsigned UPDATE_LIMIT = 16;
  localparam int unsigned BARRIER_LIMIT = 2;
  localparam int unsigned MIN_HITS = 2000 * NE;
  localparam int unsigned MIN_MISSES = 1000 * NE;
  localparam int unsigned MIN_ORDERED = 400;
  localparam int unsigned MIN_STANDBY = 2000;
  localparam int unsigned MIN_BARRIERS = 50;
  localparam int unsigned EVERY_PORT_CYCLES = 4000;
  localparam int unsigned MIN_HELD_ONE = 100;
  localparam int unsigned MIN_HELD_SEVERAL = 2000;
  localparam int unsigned MIN_EVERY_PORT_HOLDS = 100;

  typedef logic [KEY_W-1:0] key_bits_t;
  typedef logic [SEARCH_LATENCY:0] hold_history_t;

  typedef enum logic [2:0] {
    MODE_IDLE,
    MODE_MIXED,
    MODE_STANDBY,
    MODE_CHECK
  } mode_e;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          [     NE-1:0]              search_valid;
  search_key_t   [     NE-1:0]              search_key;
  bank_t         [     NE-1:0]              search_bank;
  thread_t       [     NE-1:0]              search_tag;
  logic                                     search_hold;
  logic          [     NE-1:0]              result_valid;
  thread_t       [     NE-1:0]              result_tag;
  logic          [     NE-1:0]              result_hit;
  logic          [     NE-1:0][ENTRY_W-1:0] result_index;
  action_t       [     NE-1:0]              result_action;
  logic                                     update_valid;
  logic                                     update_ready;
  entry_update_t                            update;
  logic                                     update_done;
  logic                                     barrier_request;
  logic          [THREADS-1:0]              thread_busy;
  logic                                     barrier_busy;
  logic                                     barrier_done;

  jm_tcam #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .search_valid   (search_valid),
      .search_key     (search_key),
      .search_bank    (search_bank),
      .search_tag     (search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (result_index),
      .result_action  (result_action),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .thread_busy    (thread_busy),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // Each bank is a separate program: a search sees only the bank it names.
  logic      model_valid [BANKS][ENTRIES];
  key_bits_t model_value [BANKS][ENTRIES];
  key_bits_t model_mask  [BANKS][ENTRIES];
  action_t   model_action[BANKS][ENTRIES];

  typedef struct {
    longint unsigned cycle;
    thread_t         tag;
    bank_t           bank;
    logic            hit;
    int unsigned     index;
    action_t         action;
  } expect_t;

  expect_t expected[NE][$];

  function automatic void model_search(input bank_t bank, input key_bits_t key, output logic hit,
                                       output int unsigned index);
    hit   = 1'b0;
    index = 0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (model_valid[bank][entry]
          && (((key ^ model_value[bank][entry]) & model_mask[bank][entry]) == '0)) begin
        hit   = 1'b1;
        index = entry;
        return;
      end
    end
  endfunction

  function automatic void model_apply(input entry_update_t item);
    int unsigned index;
    index = int'(item.index);
    if (item.op == ENTRY_WRITE) begin
      model_valid[item.bank][index]  = 1'b1;
      model_value[item.bank][index]  = item.entry.value;
      model_mask[item.bank][index]   = item.entry.mask;
      model_action[item.bank][index] = item.action;
    end else begin
      model_valid[item.bank][index] = 1'b0;
    end
  endfunction

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  function automatic key_bits_t random_key_bits();
    key_bits_t bits;
    for (int unsigned word = 0; word < (KEY_W + 31) / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return bits;
  endfunction

  // Mask densities from loose to nearly exact, so entries overlap
  function automatic key_bits_t random_mask();
    int unsigned kind;
    kind = $urandom_range(0, 255);
    if (kind < 4) begin
      return random_key_bits() & random_key_bits() & random_key_bits() & random_key_bits();
    end else if (kind < 90) begin
      return random_key_bits() & random_key_bits();
    end else if (kind < 180) begin
      return random_key_bits();
    end
    return random_key_bits() | random_key_bits();
  endfunction

  function automatic action_t random_action();
    action_t action;
    action = action_t'({$urandom, $urandom, $urandom});
    return action;
  endfunction

  // Keys are drawn near an entry of either bank, so a search of one bank
  // often carries a key that the other bank would answer differently.
  function automatic key_bits_t key_near_entry();
    int unsigned entry;
    int unsigned bank;
    key_bits_t   key;
    bank = $urandom_range(0, BANKS - 1);
    entry = $urandom_range(0, ENTRIES - 1);
    key   = (model_value[bank][entry] & model_mask[bank][entry])
        | (random_key_bits() & ~model_mask[bank][entry]);
    if ($urandom_range(0, 7) == 0) begin
      key[$urandom_range(0, KEY_W-1)] ^= 1'b1;
    end
    return key;
  endfunction

  function automatic entry_update_t random_update(input logic allow_invalidate, input bank_t bank,
                                                  input logic ordered);
    entry_update_t item;
    item = '0;
    item.op = (allow_invalidate && ($urandom_range(0, 4) == 0)) ? ENTRY_INVALIDATE : ENTRY_WRITE;
    item.bank = bank;
    item.ordered = ordered;
    item.index = ENTRY_W'($urandom_range(0, ENTRIES - 1));
    item.entry.mask = random_mask();
    item.entry.value = random_key_bits();
    item.action = random_action();
    return item;
  endfunction

  // ===========================================================================
  // Checker
  // ===========================================================================

  longint unsigned               cycle;
  mode_e                         mode;
  bank_t                         active;
  int unsigned                   searches             [BANKS];
  int unsigned                   hits                 [BANKS];
  int unsigned                   ordered_updates;
  int unsigned                   standby_updates;
  int unsigned                   standby_under_search;
  int unsigned                   barriers;
  int unsigned                   hold_cycles;
  int unsigned                   reset_hits;
  logic                          checking_reset;
  logic                          barrier_enable;
  logic                          update_taken;
  entry_update_t                 load_queue           [    $];

  // Searches offered under the hold, and how long each has waited
  logic                          hold_every;
  logic            [     NE-1:0] search_waiting;
  search_key_t     [     NE-1:0] waiting_key;
  bank_t           [     NE-1:0] waiting_bank;
  thread_t         [     NE-1:0] waiting_tag;
  int unsigned                   waiting_cycles       [   NE];
  hold_history_t                 under_hold           [   NE];
  int unsigned                   held_one;
  int unsigned                   held_several;
  int unsigned                   every_port_holds;

  // Update in progress, from acceptance to done
  logic                          update_open;
  entry_update_t                 update_open_item;
  int unsigned                   update_age;
  longint unsigned               last_search          [BANKS];

  // Barrier model
  logic                          barrier_open;
  logic            [THREADS-1:0] barrier_waiting;
  int unsigned                   barrier_clear_cycles;

  function automatic void clear_waiting();
    search_waiting = '0;
    for (int unsigned port = 0; port < NE; port++) begin
      waiting_cycles[port] = 0;
      under_hold[port]     = '0;
    end
  endfunction

  function automatic logic results_pending();
    for (int unsigned port = 0; port < NE; port++) begin
      if (expected[port].size() != 0) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > longint'(WATCHDOG_CYCLES)) begin
        $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
      end

      // Hold only while an ordered update is open
      if (search_hold && !(update_open && update_open_item.ordered)) begin
        $fatal(1, "FAIL: hold up without an ordered update");
      end

      // A search offered under the hold stays, unchanged, until it is taken
      for (int unsigned port = 0; port < NE; port++) begin
        if (search_waiting[port] && (search_valid[port] !== 1'b1)) begin
          $fatal(1, "FAIL: testbench withdrew the search of port %0d under the hold", port);
        end
        if (search_waiting[port] && (search_key[port] !== waiting_key[port]
            || search_bank[port] !== waiting_bank[port] || search_tag[port] !== waiting_tag[port])) begin
          $fatal(1, "FAIL: testbench changed the search of port %0d under the hold", port);
        end
      end

      // Every port kept the search it offered in the first cycle of the hold
      if (!search_hold && (hold_cycles != 0)) begin
        logic every;
        every = 1'b1;
        for (int unsigned port = 0; port < NE; port++) begin
          if (!search_valid[port] || (waiting_cycles[port] != hold_cycles)) every = 1'b0;
        end
        if (every) every_port_holds++;
      end

      // Searches of this cycle see the model before a same-cycle update.
      // The store takes a search only while its hold is low.
      for (int unsigned port = 0; port < NE; port++) begin
        under_hold[port] = {
          under_hold[port][SEARCH_LATENCY-1:0], search_valid[port] && search_hold
        };
        if (search_valid[port]) begin
          if (update_open && !update_open_item.ordered && (search_bank[port] == update_open_item.bank)) begin
            $fatal(1, "FAIL: testbench searched bank %0d during its standby update",
                   search_bank[port]);
          end
          last_search[search_bank[port]] = cycle;
        end
        if (search_valid[port] && search_hold) begin
          waiting_cycles[port]++;
        end else if (search_valid[port]) begin
          expect_t item;
          logic hit;
          int unsigned index;
          if (waiting_cycles[port] == 1) held_one++;
          if (waiting_cycles[port] > 1) held_several++;
          waiting_cycles[port] = 0;
          model_search(search_bank[port], KEY_W'(search_key[port]), hit, index);
          item.cycle  = cycle;
          item.tag    = search_tag[port];
          item.bank   = search_bank[port];
          item.hit    = hit;
          item.index  = index;
          item.action = hit ? model_action[search_bank[port]][index] : action_t'('0);
          expected[port].push_back(item);
          searches[search_bank[port]]++;
        end
        search_waiting[port] = search_valid[port] && search_hold;
        waiting_key[port]    = search_key[port];
        waiting_bank[port]   = search_bank[port];
        waiting_tag[port]    = search_tag[port];
      end

      // Update done closes the open update
      if (update_done) begin
        if (!update_open) begin
          $fatal(1, "FAIL: update done without an update");
        end
        update_open = 1'b0;
      end
      if (update_open) begin
        update_age++;
        if (update_age > UPDATE_LIMIT) begin
          $fatal(1, "FAIL: update not done after %0d cycles", update_age);
        end
      end

      if (update_valid && update_ready) begin
        if (update_open) begin
          $fatal(1, "FAIL: update taken before the last one was done");
        end
        update_taken     = 1'b1;
        update_open      = 1'b1;
        update_open_item = update;
        update_age       = 0;
        model_apply(update);
        if (update.ordered) begin
          ordered_updates++;
        end else begin
          if (cycle - last_search[update.bank] <= longint'(SEARCH_LATENCY)) begin
            $fatal(1, "FAIL: testbench wrote standby bank %0d under its searches", update.bank);
          end
          standby_updates++;
          if (search_valid != '0) begin
            standby_under_search++;
          end
        end
      end

      // Results, in order per port and exactly SEARCH_LATENCY cycles late
      for (int unsigned port = 0; port < NE; port++) begin
        if (result_valid[port]) begin
          expect_t item;
          if (under_hold[port][SEARCH_LATENCY]) begin
            $fatal(1, "FAIL: port %0d result for the search offered under the hold at cycle %0d",
                   port, cycle - SEARCH_LATENCY);
          end
          if (expected[port].size() == 0) begin
            $fatal(1, "FAIL: port %0d result without a search", port);
          end
          item = expected[port].pop_front();
          if (cycle - item.cycle != longint'(SEARCH_LATENCY)) begin
            $fatal(1, "FAIL: port %0d result after %0d cycles", port, cycle - item.cycle);
          end
          if (result_tag[port] !== item.tag || result_hit[port] !== item.hit
              || (item.hit && (result_index[port] !== ENTRY_W'(item.index)
              || result_action[port] !== item.action))) begin
            $fatal(
                1,
                "FAIL: port %0d bank %0d tag %0d hit %0b index %0d action %h, expected tag %0d hit %0b index %0d action %h",
                port, item.bank, result_tag[port], result_hit[port], result_index[port],
                result_action[port], item.tag, item.hit, item.index, item.action);
          end
          if (item.hit) begin
            hits[item.bank]++;
            if (checking_reset) begin
              reset_hits++;
            end
          end
        end
        if (expected[port].size() > 0
            && (cycle - expected[port][0].cycle > longint'(SEARCH_LATENCY))) begin
          $fatal(1, "FAIL: port %0d result missing", port);
        end
      end

      // Hold never lasts long
      hold_cycles = search_hold ? hold_cycles + 1 : 0;
      if (hold_cycles > HOLD_LIMIT) begin
        $fatal(1, "FAIL: hold up for %0d cycles", hold_cycles);
      end

      // Barrier: done only once every snapshot thread has been seen idle
      if (barrier_done) begin
        if (!barrier_open || (barrier_waiting != '0)) begin
          $fatal(1, "FAIL: barrier done with threads %h still waiting", barrier_waiting);
        end
        barrier_open = 1'b0;
        barriers++;
      end
      if (barrier_open) begin
        if (barrier_waiting == '0) begin
          barrier_clear_cycles++;
          if (barrier_clear_cycles > BARRIER_LIMIT) begin
            $fatal(1, "FAIL: barrier not done %0d cycles after the last thread retired",
                   barrier_clear_cycles);
          end
        end
        if (!barrier_busy && !barrier_done) begin
          $fatal(1, "FAIL: barrier open but not busy");
        end
        barrier_waiting &= thread_busy;
      end
      if (barrier_request) begin
        barrier_waiting      = (barrier_open ? barrier_waiting : '0) | thread_busy;
        barrier_open         = 1'b1;
        barrier_clear_cycles = 0;
      end
    end else begin
      clear_waiting();
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  // Mixed: every port searches a random bank, ordered updates of either bank.
  // Standby: every port searches the active bank, ordered updates of it and
  // standby updates of the other bank. Check: random banks, no updates.
  // Under the hold a port offers a search at random, or with hold_every set,
  // every port offers one in the first cycle of the hold. A search offered
  // under the hold is kept until the store takes it.
  always @(negedge clk) begin
    if (!rst_n) begin
      search_valid    <= '0;
      update_valid    <= 1'b0;
      barrier_request <= 1'b0;
      thread_busy     <= '0;
      update_taken = 1'b0;
    end else begin
      for (int unsigned port = 0; port < NE; port++) begin
        if (!search_waiting[port]) begin
          logic offer;
          offer = !search_hold || (hold_every ? (hold_cycles == 0) : ($urandom_range(0, 2) == 0));
          search_valid[port] <= (mode != MODE_IDLE) && offer;
          search_bank[port] <= (mode == MODE_STANDBY) ? active : bank_t'($urandom_range(0, 1));
          search_key[port] <= search_key_t'(($urandom_range(
              0, 5
          ) == 0) ? random_key_bits() : key_near_entry());
          search_tag[port] <= thread_t'($urandom);
        end
      end
      if (update_taken) begin
        update_valid <= 1'b0;
        update_taken = 1'b0;
      end else if (!update_valid) begin
        if (load_queue.size() != 0) begin
          update_valid <= 1'b1;
          update       <= load_queue.pop_front();
        end else if (mode == MODE_MIXED && ($urandom_range(0, 15) == 0)) begin
          update_valid <= 1'b1;
          update       <= random_update(1'b1, bank_t'($urandom_range(0, 1)), 1'b1);
        end else if (mode == MODE_STANDBY && ($urandom_range(0, 23) == 0)) begin
          update_valid <= 1'b1;
          update       <= random_update(1'b1, active, 1'b1);
        end else if (mode == MODE_STANDBY && ($urandom_range(0, 1) == 0)) begin
          update_valid <= 1'b1;
          update       <= random_update(1'b1, !active, 1'b0);
        end
      end
      barrier_request <= barrier_enable && ($urandom_range(0, 40) == 0);
      for (int unsigned thread = 0; thread < THREADS; thread++) begin
        if ($urandom_range(0, 11) == 0) begin
          thread_busy[thread] <= !thread_busy[thread];
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  // Stop searches and updates, and wait until every result is back
  task automatic quiesce();
    mode = MODE_IDLE;
    do begin
      @(posedge clk);
    end while (update_valid || update_open || results_pending() || (load_queue.size() != 0));
    repeat (SEARCH_LATENCY + 4) @(posedge clk);
  endtask

  task automatic run(input mode_e next_mode, input int unsigned cycles);
    mode = next_mode;
    repeat (cycles) @(posedge clk);
    quiesce();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        model_valid[bank][entry] = 1'b0;
      end
      last_search[bank] = 0;
    end
    for (int unsigned port = 0; port < NE; port++) begin
      expected[port].delete();
    end
    update_open  = 1'b0;
    barrier_open = 1'b0;
    hold_cycles  = 0;
    clear_waiting();
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) begin
      seed = DEFAULT_SEED;
    end
    void'($urandom(seed));
    cycle                = 0;
    mode                 = MODE_IDLE;
    active               = 1'b0;
    ordered_updates      = 0;
    standby_updates      = 0;
    standby_under_search = 0;
    barriers             = 0;
    hold_cycles          = 0;
    reset_hits           = 0;
    checking_reset       = 1'b0;
    barrier_enable       = 1'b0;
    update_taken         = 1'b0;
    update_open          = 1'b0;
    update_age           = 0;
    barrier_open         = 1'b0;
    barrier_waiting      = '0;
    barrier_clear_cycles = 0;
    hold_every           = 1'b0;
    held_one             = 0;
    held_several         = 0;
    every_port_holds     = 0;
    clear_waiting();
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      searches[bank]    = 0;
      hits[bank]        = 0;
      last_search[bank] = 0;
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        model_valid[bank][entry] = 1'b0;
      end
    end
    // Reset falls after time zero so that every register sees the edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Load every entry of both banks, bank 0 ordered and bank 1 standby.
    // The last entry of each bank is a catch-all until it is overwritten.
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        entry_update_t item;
        item       = random_update(1'b0, bank_t'(bank), bank == 0);
        item.index = ENTRY_W'(entry);
        if (entry == ENTRIES - 1) begin
          item.entry.mask = '0;
        end
        load_queue.push_back(item);
      end
    end
    quiesce();

    // Random banks on every port, ordered updates and barriers under them.
    // The catch-alls are invalidated halfway, so both banks also miss.
    barrier_enable = 1'b1;
    mode           = MODE_MIXED;
    repeat (MIXED_CYCLES / 2) @(posedge clk);
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      entry_update_t item;
      item       = random_update(1'b0, bank_t'(bank), 1'b1);
      item.op    = ENTRY_INVALIDATE;
      item.index = ENTRY_W'(ENTRIES - 1);
      load_queue.push_back(item);
    end
    run(MODE_MIXED, MIXED_CYCLES / 2);

    // Every port offers a search in the first cycle of each hold
    hold_every = 1'b1;
    run(MODE_MIXED, EVERY_PORT_CYCLES);
    hold_every = 1'b0;

    // Bank 0 searched while bank 1 is rewritten, then both checked, then the
    // roles swapped
    for (int unsigned round = 0; round < BANKS; round++) begin
      active = bank_t'(round);
      run(MODE_STANDBY, STANDBY_CYCLES);
      run(MODE_CHECK, CHECK_CYCLES);
    end
    barrier_enable = 1'b0;
    quiesce();

    // Reset under traffic clears both banks
    mode = MODE_CHECK;
    repeat (100) @(posedge clk);
    apply_reset();
    checking_reset = 1'b1;
    run(MODE_CHECK, RESET_CHECK_CYCLES);
    checking_reset = 1'b0;

    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (hits[bank] < MIN_HITS || searches[bank] - hits[bank] < MIN_MISSES) begin
        $fatal(1, "FAIL: bank %0d has %0d hits of %0d searches", bank, hits[bank], searches[bank]);
      end
    end
    if (reset_hits != 0) begin
      $fatal(1, "FAIL: %0d hits after reset", reset_hits);
    end
    if (ordered_updates < MIN_ORDERED + ENTRIES) begin
      $fatal(1, "FAIL: only %0d ordered updates", ordered_updates);
    end
    if (standby_under_search < MIN_STANDBY) begin
      $fatal(1, "FAIL: only %0d standby updates under searches", standby_under_search);
    end
    if (barriers < MIN_BARRIERS) begin
      $fatal(1, "FAIL: only %0d barriers completed", barriers);
    end
    if (held_one < MIN_HELD_ONE || held_several < MIN_HELD_SEVERAL) begin
      $fatal(1, "FAIL: only %0d searches held for one hold cycle and %0d for several", held_one,
             held_several);
    end
    if (every_port_holds < MIN_EVERY_PORT_HOLDS) begin
      $fatal(1, "FAIL: only %0d holds with a search kept on every port", every_port_holds);
    end
    $display("tb_tcam: searches %0d/%0d, hits %0d/%0d by bank", searches[0], searches[1], hits[0],
             hits[1]);
    $display("tb_tcam: %0d ordered updates, %0d standby updates (%0d under searches), %0d barriers",
             ordered_updates, standby_updates, standby_under_search, barriers);
    $display(
        "tb_tcam: searches held %0d for one hold cycle, %0d for several, %0d holds on every port",
        held_one, held_several, every_port_holds);
    $display("PASS");
    $finish;
  end

endmodule
