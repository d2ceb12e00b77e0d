// =============================================================================
// tb_tcam.sv : random test of the program store
// =============================================================================

module tb_tcam;
  import jm_pkg::*;

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned THREADS = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned SEED = 32'h7C3A_0001;
  localparam int unsigned SEARCH_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_LATENCY = 6;
  localparam int unsigned HOLD_LIMIT = 16;
  localparam int unsigned BARRIER_LIMIT = 2;
  localparam int unsigned MIN_HITS = 4000 * NE;
  localparam int unsigned MIN_UPDATES = 400;
  localparam int unsigned MIN_BARRIERS = 50;

  typedef logic [KEY_W-1:0] key_bits_t;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic          [     NE-1:0]              search_valid;
  search_key_t   [     NE-1:0]              search_key;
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

  logic      model_valid [ENTRIES];
  key_bits_t model_value [ENTRIES];
  key_bits_t model_mask  [ENTRIES];
  action_t   model_action[ENTRIES];

  typedef struct {
    longint unsigned cycle;
    thread_t         tag;
    logic            hit;
    int unsigned     index;
    action_t         action;
  } expect_t;

  expect_t expected[NE][$];

  function automatic void model_search(input key_bits_t key, output logic hit,
                                       output int unsigned index);
    hit   = 1'b0;
    index = 0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (model_valid[entry] && (((key ^ model_value[entry]) & model_mask[entry]) == '0)) begin
        hit   = 1'b1;
        index = entry;
        return;
      end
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

  function automatic key_bits_t key_near_entry();
    int unsigned entry;
    key_bits_t   key;
    entry = $urandom_range(0, ENTRIES - 1);
    key   = (model_value[entry] & model_mask[entry]) | (random_key_bits() & ~model_mask[entry]);
    if ($urandom_range(0, 7) == 0) begin
      key[$urandom_range(0, KEY_W-1)] ^= 1'b1;
    end
    return key;
  endfunction

  function automatic entry_update_t random_update(input logic allow_invalidate);
    entry_update_t item;
    item = '0;
    item.op = (allow_invalidate && ($urandom_range(0, 4) == 0)) ? ENTRY_INVALIDATE : ENTRY_WRITE;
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
  int unsigned                   searches;
  int unsigned                   hits;
  int unsigned                   updates;
  int unsigned                   barriers;
  int unsigned                   hold_cycles;
  logic                          searching;
  logic                          updating;
  logic                          barrier_enable;
  logic                          update_taken;
  entry_update_t                 load_queue           [$];

  // Barrier model
  logic                          barrier_open;
  logic            [THREADS-1:0] barrier_waiting;
  int unsigned                   barrier_clear_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if (cycle > longint'(WATCHDOG_CYCLES)) begin
        $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
      end

      // Searches of this cycle see the model before a same-cycle update
      if (search_hold && (search_valid != '0)) begin
        $fatal(1, "FAIL: testbench searched under hold");
      end
      for (int unsigned port = 0; port < NE; port++) begin
        if (search_valid[port]) begin
          expect_t item;
          logic hit;
          int unsigned index;
          model_search(KEY_W'(search_key[port]), hit, index);
          item.cycle  = cycle;
          item.tag    = search_tag[port];
          item.hit    = hit;
          item.index  = index;
          item.action = hit ? model_action[index] : action_t'('0);
          expected[port].push_back(item);
          searches++;
        end
      end

      if (update_valid && update_ready) begin
        int unsigned index;
        update_taken = 1'b1;
        index = int'(update.index);
        if (update.op == ENTRY_WRITE) begin
          model_valid[index]  = 1'b1;
          model_value[index]  = update.entry.value;
          model_mask[index]   = update.entry.mask;
          model_action[index] = update.action;
        end else begin
          model_valid[index] = 1'b0;
        end
        updates++;
      end

      // Results
      for (int unsigned port = 0; port < NE; port++) begin
        if (result_valid[port]) begin
          expect_t item;
          if (expected[port].size() == 0) begin
            $fatal(1, "FAIL: port %0d result without a search", port);
          end
          item = expected[port].pop_front();
          if (cycle - item.cycle > longint'(MAX_LATENCY)) begin
            $fatal(1, "FAIL: port %0d result after %0d cycles", port, cycle - item.cycle);
          end
          if (result_tag[port] !== item.tag || result_hit[port] !== item.hit
              || (item.hit && (result_index[port] !== ENTRY_W'(item.index)
              || result_action[port] !== item.action))) begin
            $fatal(
                1,
                "FAIL: port %0d tag %0d hit %0b index %0d action %h, expected tag %0d hit %0b index %0d action %h",
                port, result_tag[port], result_hit[port], result_index[port], result_action[port],
                item.tag, item.hit, item.index, item.action);
          end
          if (item.hit) begin
            hits++;
          end
        end
        if (expected[port].size() > 0 && (cycle - expected[port][0].cycle > longint'(MAX_LATENCY))) begin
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
    end
  end

  // ===========================================================================
  // Drivers
  // ===========================================================================

  always @(negedge clk) begin
    if (!rst_n) begin
      search_valid    <= '0;
      update_valid    <= 1'b0;
      barrier_request <= 1'b0;
      thread_busy     <= '0;
    end else begin
      for (int unsigned port = 0; port < NE; port++) begin
        search_valid[port] <= searching && !search_hold;
        search_key[port] <= search_key_t'(($urandom_range(
            0, 5
        ) == 0) ? random_key_bits() : key_near_entry());
        search_tag[port] <= thread_t'($urandom);
      end
      if (update_taken) begin
        update_valid <= 1'b0;
        update_taken = 1'b0;
      end else if (!update_valid) begin
        if (load_queue.size() != 0) begin
          update_valid <= 1'b1;
          update       <= load_queue.pop_front();
        end else if (updating && ($urandom_range(0, 15) == 0)) begin
          update_valid <= 1'b1;
          update       <= random_update(1'b1);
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

  initial begin
    void'($urandom(SEED));
    cycle                = 0;
    searches             = 0;
    hits                 = 0;
    updates              = 0;
    barriers             = 0;
    hold_cycles          = 0;
    searching            = 1'b0;
    updating             = 1'b0;
    barrier_enable       = 1'b0;
    update_taken         = 1'b0;
    barrier_open         = 1'b0;
    barrier_waiting      = '0;
    barrier_clear_cycles = 0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      model_valid[entry] = 1'b0;
    end
    // Reset falls after time zero so that every register sees the edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Load every entry, the last one a catch-all until it is overwritten
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      entry_update_t item;
      item       = random_update(1'b0);
      item.index = ENTRY_W'(entry);
      if (entry == ENTRIES - 1) begin
        item.entry.mask = '0;
      end
      load_queue.push_back(item);
    end
    wait (load_queue.size() == 0);
    repeat (20) @(posedge clk);

    // Searches on all ports every cycle, with updates and barriers under them
    searching      = 1'b1;
    updating       = 1'b1;
    barrier_enable = 1'b1;
    repeat (SEARCH_CYCLES) @(posedge clk);
    searching      = 1'b0;
    updating       = 1'b0;
    barrier_enable = 1'b0;
    repeat (40) @(posedge clk);

    for (int unsigned port = 0; port < NE; port++) begin
      if (expected[port].size() != 0) begin
        $fatal(1, "FAIL: port %0d has %0d results missing", port, expected[port].size());
      end
    end
    if (hits < MIN_HITS || searches == hits) begin
      $fatal(1, "FAIL: %0d hits of %0d searches", hits, searches);
    end
    if (updates < MIN_UPDATES + ENTRIES) begin
      $fatal(1, "FAIL: only %0d updates", updates);
    end
    if (barriers < MIN_BARRIERS) begin
      $fatal(1, "FAIL: only %0d barriers completed", barriers);
    end
    $display("tb_tcam: %0d searches, %0d hits, %0d updates, %0d barriers", searches, hits, updates,
             barriers);
    $display("PASS");
    $finish;
  end

endmodule
