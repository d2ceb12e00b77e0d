// =============================================================================
// tb_csr.sv : register block test against the register map
// =============================================================================

module tb_csr;

  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_FULL;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NC = CFG.num_classes;
  localparam int unsigned NT = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned TPE = CFG.threads_per_engine;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BURST = 24;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Addresses and bits of the register map used by name below
  localparam logic [15:0] STATUS = 16'h0008;
  localparam logic [15:0] COMMAND = 16'h000C;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] ENTRY_INDEX = 16'h0200;
  localparam logic [15:0] ENTRY_COMMAND = 16'h0230;
  localparam int unsigned STATUS_ENTRY_BUSY = 4;
  localparam int unsigned STATUS_SWAP_PENDING = 7;
  localparam int unsigned STATUS_SWAP_DONE = 8;
  localparam int unsigned STATUS_ACTIVE_BANK = 9;
  localparam logic [31:0] COMMAND_CLEAR = 32'h1;
  localparam logic [31:0] COMMAND_FLUSH = 32'h2;
  localparam logic [31:0] COMMAND_BARRIER = 32'h4;
  localparam logic [31:0] COMMAND_SWAP = 32'h8;
  localparam logic [31:0] IRQ_SWAP_DONE = 32'h80;
  localparam logic [31:0] IRQ_SWAP_REJECTED = 32'h100;
  localparam logic [31:0] IRQ_BANK_REJECTED = 32'h200;
  localparam logic [31:0] COMMAND_WRITE = 32'h1;
  localparam logic [31:0] COMMAND_INVALIDATE = 32'h2;

  typedef logic [15:0] addr_t;
  typedef logic [31:0] word_t;

  // Register kinds of the map
  typedef enum int unsigned {
    KIND_RW,
    KIND_RO,
    KIND_WO,
    KIND_W1C
  } kind_e;

  typedef struct {
    addr_t addr;
    kind_e kind;
    word_t reset_value;
    word_t writable;
    string name;
  } register_t;

  // The reset is driven from the initial block and starts with a falling
  // edge, because neither a declaration initializer nor a random start value
  // makes an edge for the asynchronous reset to see.
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  addr_t                                          awaddr;
  logic                                           awvalid;
  logic                                           awready;
  word_t                                          wdata;
  logic          [                   3:0]         wstrb;
  logic                                           wvalid;
  logic                                           wready;
  logic          [                   1:0]         bresp;
  logic                                           bvalid;
  logic                                           bready;
  addr_t                                          araddr;
  logic                                           arvalid;
  logic                                           arready;
  word_t                                          rdata;
  logic          [                   1:0]         rresp;
  logic                                           rvalid;
  logic                                           rready;

  block_cfg_t                                     cfg;
  class_start_t  [     PROGRAM_BANKS-1:0][NC-1:0] class_start;
  program_cfg_t  [     PROGRAM_BANKS-1:0]         programs;
  bank_t                                          active_bank;
  bank_t         [                NE-1:0]         engine_bank;
  logic          [                NT-1:0]         thread_busy;
  bank_t         [                NT-1:0]         thread_bank;
  reg_t          [NUM_SHARED_GLOBALS-1:0]         shared_globals;
  time_t                                          block_time;
  logic                                           update_valid;
  logic                                           update_ready;
  entry_update_t                                  update;
  logic                                           update_done;
  logic                                           barrier_request;
  logic                                           barrier_busy;
  logic                                           barrier_done;
  logic                                           table_clear;
  logic                                           cache_flush;
  logic                                           clear_busy;
  logic                                           clear_done;
  logic                                           flush_busy;
  logic                                           flush_done;
  logic                                           ingress_idle;
  logic                                           flow_idle;
  ring_cfg_t     [                NR-1:0]         ring_cfg;
  ring_status_t  [                NR-1:0]         ring_status;
  logic          [                NR-1:0]         ring_irq;
  logic          [                NR-1:0]         ring_irq_clear;
  port_stats_t   [                NP-1:0]         port_stats;
  engine_stats_t [                NE-1:0]         engine_stats;
  slice_stats_t  [                NS-1:0]         slice_stats;
  ring_stats_t   [                NR-1:0]         ring_stats;
  misc_stats_t                                    misc_stats;
  logic                                           flow_bus_error;
  logic                                           host_bus_error;
  logic                                           irq_block;

  jm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_csr_awaddr   (awaddr),
      .s_csr_awvalid  (awvalid),
      .s_csr_awready  (awready),
      .s_csr_wdata    (wdata),
      .s_csr_wstrb    (wstrb),
      .s_csr_wvalid   (wvalid),
      .s_csr_wready   (wready),
      .s_csr_bresp    (bresp),
      .s_csr_bvalid   (bvalid),
      .s_csr_bready   (bready),
      .s_csr_araddr   (araddr),
      .s_csr_arvalid  (arvalid),
      .s_csr_arready  (arready),
      .s_csr_rdata    (rdata),
      .s_csr_rresp    (rresp),
      .s_csr_rvalid   (rvalid),
      .s_csr_rready   (rready),
      .cfg            (cfg),
      .class_start    (class_start),
      .programs       (programs),
      .active_bank    (active_bank),
      .engine_bank    (engine_bank),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .shared_globals (shared_globals),
      .block_time     (block_time),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done),
      .table_clear    (table_clear),
      .cache_flush    (cache_flush),
      .clear_busy     (clear_busy),
      .clear_done     (clear_done),
      .flush_busy     (flush_busy),
      .flush_done     (flush_done),
      .ingress_idle   (ingress_idle),
      .flow_idle      (flow_idle),
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .ring_irq       (ring_irq),
      .ring_irq_clear (ring_irq_clear),
      .port_stats     (port_stats),
      .engine_stats   (engine_stats),
      .slice_stats    (slice_stats),
      .ring_stats     (ring_stats),
      .misc_stats     (misc_stats),
      .flow_bus_error (flow_bus_error),
      .host_bus_error (host_bus_error),
      .irq_block      (irq_block)
  );

  // ===========================================================================
  // Register map, as the interface specification gives it
  // ===========================================================================

  register_t map[$];
  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  function automatic void add(addr_t addr, kind_e kind, word_t reset_value, word_t writable,
                              string name);
    register_t entry;
    entry.addr        = addr;
    entry.kind        = kind;
    entry.reset_value = reset_value;
    entry.writable    = writable;
    entry.name        = name;
    map.push_back(entry);
  endfunction

  function automatic addr_t program_addr(int unsigned bank);
    return 16'h0400 + addr_t'(16'h0200 * bank);
  endfunction

  function automatic addr_t budget_addr(int unsigned bank);
    return 16'h0404 + addr_t'(16'h0200 * bank);
  endfunction

  function automatic addr_t class_entry_addr(int unsigned bank, int unsigned index);
    return 16'h0480 + addr_t'(16'h0200 * bank) + addr_t'(8 * index);
  endfunction

  function automatic addr_t class_new_flow_addr(int unsigned bank, int unsigned index);
    return 16'h0484 + addr_t'(16'h0200 * bank) + addr_t'(8 * index);
  endfunction

  function automatic void build_map();
    add(16'h0000, KIND_RO, 32'h4A4D_0100, '0, "ID");
    add(16'h0004, KIND_RW, '0, 32'h0000_0001, "CTRL");
    add(16'h000C, KIND_WO, '0, '0, "COMMAND");
    add(16'h0014, KIND_RW, '0, 32'h0000_03FF, "IRQ_ENABLE");
    add(16'h001C, KIND_RW, '0, 32'h0000_0F0F, "RING_SELECT");
    add(16'h0020, KIND_RW, '0, '1, "SCAN_INTERVAL");
    add(16'h0024, KIND_RW, '0, '1, "BLOCK_IDLE");
    add(16'h0028, KIND_RW, '0, '1, "DEFAULT_TIMEOUT_LO");
    add(16'h002C, KIND_RW, '0, 32'h0000_FFFF, "DEFAULT_TIMEOUT_HI");
    add(16'h0030, KIND_RW, 32'h0215_5555, '1, "TIME_INCREMENT");
    add(16'h0040, KIND_RW, '0, 32'hFFFF_FF00, "TABLE_BASE_LO");
    add(16'h0044, KIND_RW, '0, '1, "TABLE_BASE_HI");
    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      add(program_addr(bank), KIND_RW, '0, 32'h0000_010F, $sformatf("PROGRAM[%0d]", bank));
      add(budget_addr(bank), KIND_RW, '0, 32'h0000_FFFF, $sformatf("SEARCH_BUDGET[%0d]", bank));
      for (int unsigned index = 0; index < NC; index++) begin
        add(class_entry_addr(bank, index), KIND_RW, '0, 32'h00FF_FFFF, $sformatf(
            "CLASS_ENTRY[%0d][%0d]", bank, index));
        add(class_new_flow_addr(bank, index), KIND_RW, '0, 32'h00FF_FFFF, $sformatf(
            "CLASS_NEW_FLOW[%0d][%0d]", bank, index));
      end
    end
    for (int unsigned number = 4; number < 16; number++) begin
      add(16'h0110 + addr_t'(4 * (number - 4)), KIND_RW, '0, '1, $sformatf("GLOBAL[%0d]", number));
    end
    add(16'h0200, KIND_RW, '0, 32'h0001_01FF, "ENTRY_INDEX");
    for (int unsigned word = 0; word < 4; word++) begin
      add(16'h0204 + addr_t'(4 * word), KIND_RW, '0, (word == 3) ? 32'h0000_FFFF : '1, $sformatf(
          "ENTRY_VALUE[%0d]", word));
      add(16'h0214 + addr_t'(4 * word), KIND_RW, '0, (word == 3) ? 32'h0000_FFFF : '1, $sformatf(
          "ENTRY_MASK[%0d]", word));
    end
    for (int unsigned word = 0; word < 3; word++) begin
      add(16'h0224 + addr_t'(4 * word), KIND_RW, '0, '1, $sformatf("ENTRY_ACTION[%0d]", word));
    end
    add(16'h0230, KIND_WO, '0, '0, "ENTRY_COMMAND");
    for (int unsigned ring = 0; ring < NR; ring++) begin
      addr_t base;
      base = 16'h1000 + addr_t'(64 * ring);
      add(base + 16'h00, KIND_RW, '0, 32'h0000_0001, $sformatf("RING_CTRL[%0d]", ring));
      add(base + 16'h08, KIND_RW, '0, '1, $sformatf("DATA_BASE_LO[%0d]", ring));
      add(base + 16'h0C, KIND_RW, '0, '1, $sformatf("DATA_BASE_HI[%0d]", ring));
      add(base + 16'h14, KIND_RW, '0, '1, $sformatf("DESC_BASE_LO[%0d]", ring));
      add(base + 16'h18, KIND_RW, '0, '1, $sformatf("DESC_BASE_HI[%0d]", ring));
      add(base + 16'h20, KIND_RW, '0, '1, $sformatf("DATA_READ[%0d]", ring));
      add(base + 16'h24, KIND_RW, '0, '1, $sformatf("DESC_READ[%0d]", ring));
      add(base + 16'h28, KIND_RO, '0, '0, $sformatf("DATA_WRITE[%0d]", ring));
      add(base + 16'h2C, KIND_RO, '0, '0, $sformatf("DESC_WRITE[%0d]", ring));
      add(base + 16'h30, KIND_RW, '0, 32'h0000_FFFF, $sformatf("IRQ_COUNT[%0d]", ring));
      add(base + 16'h34, KIND_RW, '0, '1, $sformatf("IRQ_TIMER[%0d]", ring));
    end
  endfunction

  function automatic word_t strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // ===========================================================================
  // Bus tasks
  // ===========================================================================

  task automatic axi_write(input addr_t addr, input word_t data, input logic [3:0] strobe,
                           output logic [1:0] response);
    bit address_done;
    bit data_done;
    @(negedge clk);
    awaddr       = addr;
    awvalid      = 1'b1;
    wdata        = data;
    wstrb        = strobe;
    wvalid       = 1'b1;
    bready       = 1'b1;
    address_done = 1'b0;
    data_done    = 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (awvalid && awready) address_done = 1'b1;
      if (wvalid && wready) data_done = 1'b1;
      @(negedge clk);
      if (address_done) awvalid = 1'b0;
      if (data_done) wvalid = 1'b0;
    end
    do @(posedge clk); while (!bvalid);
    response = bresp;
  endtask

  task automatic axi_read(input addr_t addr, output word_t data, output logic [1:0] response);
    @(negedge clk);
    araddr  = addr;
    arvalid = 1'b1;
    rready  = 1'b1;
    do @(posedge clk); while (!arready);
    @(negedge clk);
    arvalid = 1'b0;
    do @(posedge clk); while (!rvalid);
    data     = rdata;
    response = rresp;
  endtask

  task automatic write_expect(input addr_t addr, input word_t data, input logic [1:0] expected,
                              input string what);
    logic [1:0] response;
    axi_write(addr, data, 4'hF, response);
    if (response !== expected) begin
      fail($sformatf("%s: write to %h gave response %b, expected %b", what, addr, response, expected
           ));
    end
  endtask

  task automatic read_expect(input addr_t addr, input word_t expected, input logic [1:0] response,
                             input string what);
    word_t       data;
    logic  [1:0] actual;
    axi_read(addr, data, actual);
    if (actual !== response || data !== expected) begin
      fail($sformatf(
           "%s: read of %h gave %h/%b, expected %h/%b", what, addr, data, actual, expected, response
           ));
    end
  endtask

  task automatic read_masked(input addr_t addr, input word_t expected, input word_t mask,
                             input string what);
    word_t       data;
    logic  [1:0] response;
    axi_read(addr, data, response);
    if (response !== OKAY || (data & mask) !== expected) begin
      fail(
          $sformatf(
          "%s: read of %h gave %h/%b, expected %h in %h", what, addr, data, response, expected, mask
          ));
    end
  endtask

  // ===========================================================================
  // Unit models around the register block
  // ===========================================================================

  entry_update_t accepted_updates[ $];
  int unsigned   table_clears;
  int unsigned   cache_flushes;
  int unsigned   barriers;
  int unsigned   irq_clears      [NR];
  bit            count_events;
  int unsigned   port_count      [NP] [8];
  int unsigned   engine_count    [NE] [8];
  int unsigned   slice_count     [NS] [8];
  int unsigned   ring_count      [NR] [4];
  int unsigned   misc_count      [ 5];

  // Program store: takes an update after a few cycles and reports it done
  // later. In manual mode it takes an update at once and the test reports
  // it done.
  bit            store_manual;
  logic          store_ready;
  logic          store_done;
  logic          manual_done;

  assign update_ready = store_manual || store_ready;
  assign update_done  = store_done || manual_done;

  initial begin
    store_ready = 1'b0;
    store_done  = 1'b0;
    forever begin
      @(negedge clk);
      store_done = 1'b0;
      if (update_valid && !store_manual) begin
        repeat ($urandom % 4) @(negedge clk);
        store_ready = 1'b1;
        @(negedge clk);
        store_ready = 1'b0;
        repeat (20 + $urandom % 8) @(negedge clk);
        store_done = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && update_valid && update_ready) accepted_updates.push_back(update);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (table_clear) table_clears++;
      if (cache_flush) cache_flushes++;
      if (barrier_request) barriers++;
      for (int unsigned ring = 0; ring < NR; ring++) begin
        if (ring_irq_clear[ring]) irq_clears[ring]++;
      end
    end
  end

  // Statistics events, counted by the model as they are sent
  always @(negedge clk) begin
    if (count_events) begin
      for (int unsigned unit = 0; unit < NP; unit++) port_stats[unit] = 8'($urandom);
      for (int unsigned unit = 0; unit < NE; unit++) engine_stats[unit] = 8'($urandom);
      for (int unsigned unit = 0; unit < NS; unit++) slice_stats[unit] = 8'($urandom);
      for (int unsigned unit = 0; unit < NR; unit++) ring_stats[unit] = ring_stats_t'($urandom);
      misc_stats = misc_stats_t'($urandom);
    end else begin
      port_stats   = '0;
      engine_stats = '0;
      slice_stats  = '0;
      ring_stats   = '0;
      misc_stats   = '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned unit = 0; unit < NP; unit++)
      for (int unsigned field = 0; field < 8; field++)
      port_count[unit][field] += port_stats[unit][7-field];
      for (int unsigned unit = 0; unit < NE; unit++)
      for (int unsigned field = 0; field < 8; field++)
      engine_count[unit][field] += engine_stats[unit][7-field];
      for (int unsigned unit = 0; unit < NS; unit++)
      for (int unsigned field = 0; field < 8; field++)
      slice_count[unit][field] += slice_stats[unit][7-field];
      for (int unsigned unit = 0; unit < NR; unit++)
      for (int unsigned field = 0; field < 4; field++)
      ring_count[unit][field] += ring_stats[unit][STAT_COUNT_W*(3-field)+:STAT_COUNT_W];
      misc_count[0] += misc_stats.flow_bus_error;
      misc_count[1] += misc_stats.host_bus_error;
      misc_count[2] += misc_stats.fill_error_verdict;
      misc_count[3] += misc_stats.no_flow;
      misc_count[4] += misc_stats.ring_unknown;
    end
  end

  // Responses as they are taken
  bit          write_seen;
  logic  [1:0] write_seen_resp;
  bit          read_seen;
  logic  [1:0] read_seen_resp;
  word_t       read_seen_data;

  always @(posedge clk) begin
    if (rst_n && bvalid && bready) begin
      write_seen      = 1'b1;
      write_seen_resp = bresp;
    end
    if (rst_n && rvalid && rready) begin
      read_seen      = 1'b1;
      read_seen_resp = rresp;
      read_seen_data = rdata;
    end
  end

  // ===========================================================================
  // Engines and threads around the register block
  // ===========================================================================

  // Each engine's bank register takes the active bank a set number of
  // cycles late. A thread takes its engine's bank when it takes a packet.
  localparam int unsigned HISTORY = 256;

  int unsigned engine_lag [     NE];
  bank_t       active_ring[HISTORY];

  always @(negedge clk) begin
    for (int unsigned engine = 0; engine < NE; engine++) begin
      engine_bank[engine] = active_ring[(cycle+HISTORY-engine_lag[engine])%HISTORY];
    end
  end

  task automatic handoff(input int unsigned thread);
    @(negedge clk);
    #1;
    thread_busy[thread] = 1'b1;
    thread_bank[thread] = engine_bank[thread/TPE];
  endtask

  task automatic retire(input int unsigned thread);
    @(negedge clk);
    #1;
    thread_busy[thread] = 1'b0;
  endtask

  // ===========================================================================
  // Cycle record
  // ===========================================================================

  // A register access is performed in the cycle before its response is
  // presented, so a response seen in cycle k gives the state of cycle k-1.
  // STATUS is read in every cycle while the poller runs.
  bit                   recording;
  bit                   polling;
  bank_t                active_seen     [int unsigned];
  logic        [NE-1:0] engines_seen    [int unsigned];
  logic        [NT-1:0] busy_seen       [int unsigned];
  logic        [NT-1:0] bank_seen       [int unsigned];
  word_t                status_seen     [int unsigned];
  logic        [   1:0] response_seen   [int unsigned];
  bit                   entry_start_seen[int unsigned];
  int unsigned          done_seen       [$];
  int unsigned          last_response;

  always @(posedge clk) begin
    active_ring[cycle%HISTORY] = active_bank;
    if (rst_n && bvalid && bready) last_response = cycle;
    if (rst_n && recording) begin
      active_seen[cycle]  = active_bank;
      engines_seen[cycle] = engine_bank;
      busy_seen[cycle]    = thread_busy;
      bank_seen[cycle]    = thread_bank;
      if (update_done) done_seen.push_back(cycle);
      if (bvalid && bready) response_seen[cycle] = bresp;
      if (polling && rvalid && rready) status_seen[cycle-1] = rdata;
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic test_reset_values();
    foreach (map[index]) begin
      if (map[index].kind inside {KIND_RW, KIND_RO}) begin
        read_expect(map[index].addr, map[index].reset_value, OKAY, map[index].name);
      end else begin
        read_expect(map[index].addr, '0, OKAY, map[index].name);
      end
    end
    read_expect(16'h0008, 32'h0000_0001, OKAY, "STATUS after reset");
    read_expect(16'h0010, '0, OKAY, "IRQ_STATUS after reset");
    read_expect(16'h0048, 32'd16, OKAY, "TABLE_SIZE after reset");
    for (int unsigned ring = 0; ring < NR; ring++) begin
      read_expect(16'h1000 + addr_t'(64 * ring) + 16'h04, 32'h1, OKAY, "RING_STATUS idle");
      read_expect(16'h1000 + addr_t'(64 * ring) + 16'h10, 32'd12, OKAY, "DATA_SIZE reset");
      read_expect(16'h1000 + addr_t'(64 * ring) + 16'h1C, 32'd8, OKAY, "DESC_SIZE reset");
    end
  endtask

  task automatic test_read_write();
    foreach (map[index]) begin
      word_t       value;
      word_t       expected;
      logic  [3:0] strobe;
      logic  [1:0] response;
      if (map[index].kind != KIND_RW) continue;
      value  = $urandom;
      strobe = 4'($urandom);
      axi_write(map[index].addr, value, 4'hF, response);
      if (response !== OKAY) fail($sformatf("%s: write refused", map[index].name));
      expected = value & map[index].writable;
      read_expect(map[index].addr, expected, OKAY, map[index].name);
      value = $urandom;
      axi_write(map[index].addr, value, strobe, response);
      expected = ((expected & ~strobe_mask(strobe)) | (value & strobe_mask(strobe))) &
          map[index].writable;
      read_expect(map[index].addr, expected, OKAY, {map[index].name, " with strobes"});
      // Leave CTRL disabled and the rings off for the later tests
      if (map[index].name == "CTRL" || map[index].name.substr(0, 8) == "RING_CTRL") begin
        write_expect(map[index].addr, '0, OKAY, "restore");
      end
      if (map[index].name == "TIME_INCREMENT") begin
        write_expect(map[index].addr, map[index].reset_value, OKAY, "restore");
      end
    end
  endtask

  task automatic test_read_only_and_undefined();
    addr_t undefined[] = '{
        16'h0018,
        16'h003C,
        16'h004C,
        16'h0080,
        16'h00FC,
        16'h0408,
        16'h047C,
        16'h0500,
        16'h05FC,
        16'h0608,
        16'h067C,
        16'h0700,
        16'h07FC,
        16'h0800,
        16'h0482,
        16'h0601,
        16'h0100,
        16'h0140,
        16'h0234,
        16'h0FFC,
        16'h1000 + addr_t'(64 * NR),
        16'h103C,
        16'h2180,
        16'h2318,
        16'h3000,
        16'hFFFC,
        16'h0005,
        16'h0082,
        16'h0113,
        16'h1001,
        16'h2001
    };
    foreach (map[index]) begin
      if (map[index].kind == KIND_RO) begin
        write_expect(map[index].addr, '1, SLVERR, map[index].name);
        read_expect(map[index].addr, map[index].reset_value, OKAY, {map[index].name, " kept"});
      end
    end
    write_expect(16'h0008, '1, SLVERR, "STATUS");
    write_expect(16'h1004, '1, SLVERR, "RING_STATUS");
    write_expect(16'h2000, '1, SLVERR, "counter");
    foreach (undefined[index]) begin
      read_expect(undefined[index], '0, SLVERR, "undefined");
      write_expect(undefined[index], '1, SLVERR, "undefined");
    end
    write_expect(16'h0048, 32'd23, SLVERR, "TABLE_SIZE 23");
    write_expect(16'h0048, 32'd15, SLVERR, "TABLE_SIZE 15");
    read_expect(16'h0048, 32'd16, OKAY, "TABLE_SIZE kept");
    write_expect(16'h0048, 32'd22, OKAY, "TABLE_SIZE 22");
    read_expect(16'h0048, 32'd22, OKAY, "TABLE_SIZE 22");
    if (cfg.table_size_log2 != 5'd22) fail("table size not on its output");
    write_expect(16'h1010, 32'd11, SLVERR, "DATA_SIZE 11");
    write_expect(16'h1010, 32'd31, SLVERR, "DATA_SIZE 31");
    write_expect(16'h101C, 32'd25, SLVERR, "DESC_SIZE 25");
    write_expect(16'h1010, 32'd30, OKAY, "DATA_SIZE 30");
    write_expect(16'h101C, 32'd24, OKAY, "DESC_SIZE 24");
    if (ring_cfg[0].data_size_log2 != 5'd30 || ring_cfg[0].desc_size_log2 != 5'd24) begin
      fail("ring sizes not on their outputs");
    end
  endtask

  task automatic test_commands();
    int unsigned clears;
    clears = table_clears;
    write_expect(16'h000C, 32'h1, OKAY, "TABLE_CLEAR disabled");
    clear_busy = 1'b1;
    repeat (2) @(posedge clk);
    read_expect(16'h0008, 32'h0000_0020, OKAY, "STATUS clear busy");
    @(negedge clk);
    clear_busy = 1'b0;
    clear_done = 1'b1;
    @(negedge clk);
    clear_done = 1'b0;
    read_expect(16'h0008, 32'h0000_0003, OKAY, "STATUS clear done");
    read_expect(16'h0010, 32'h0000_0001, OKAY, "IRQ_STATUS clear done");
    write_expect(16'h0010, 32'h1, OKAY, "IRQ_STATUS clear");
    read_expect(16'h0010, '0, OKAY, "IRQ_STATUS cleared");

    write_expect(16'h0004, 32'h1, OKAY, "enable");
    read_expect(16'h0008, 32'h0000_0002, OKAY, "STATUS not ready when enabled");
    write_expect(16'h000C, 32'h1, SLVERR, "TABLE_CLEAR enabled");
    write_expect(16'h0040, 32'h1000_0000, SLVERR, "TABLE_BASE_LO enabled");
    write_expect(16'h0048, 32'd18, SLVERR, "TABLE_SIZE enabled");
    write_expect(16'h0004, 32'h0, OKAY, "disable");
    write_expect(16'h000C, 32'h3, SLVERR, "TABLE_CLEAR with CACHE_FLUSH");
    @(negedge clk);
    clear_busy = 1'b1;
    write_expect(16'h000C, 32'h2, SLVERR, "CACHE_FLUSH while clearing");
    write_expect(16'h0004, 32'h1, SLVERR, "ENABLE while clearing");
    write_expect(16'h0044, 32'h1, SLVERR, "TABLE_BASE_HI while clearing");
    @(negedge clk);
    clear_busy = 1'b0;
    read_expect(16'h0004, 32'h0, OKAY, "CTRL kept");
    @(posedge clk);
    if (table_clears != clears + 1) fail("table clear pulses");

    write_expect(16'h000C, 32'h6, OKAY, "flush and barrier");
    @(posedge clk);
    if (cache_flushes != 1 || barriers != 1) fail("flush or barrier pulse missing");
    @(negedge clk);
    flush_done   = 1'b1;
    barrier_done = 1'b1;
    @(negedge clk);
    flush_done   = 1'b0;
    barrier_done = 1'b0;
    read_expect(16'h0008, 32'h0000_000F, OKAY, "STATUS flush and barrier done");

    // Interrupt line follows the enabled status bits
    write_expect(16'h0014, 32'h0000_0004, OKAY, "IRQ_ENABLE barrier");
    repeat (2) @(posedge clk);
    if (irq_block !== 1'b1) fail("irq_block not raised");
    write_expect(16'h0010, 32'h0000_0006, OKAY, "IRQ_STATUS clear");
    repeat (2) @(posedge clk);
    if (irq_block !== 1'b0) fail("irq_block not lowered");
    @(negedge clk);
    flow_bus_error = 1'b1;
    host_bus_error = 1'b1;
    @(negedge clk);
    flow_bus_error = 1'b0;
    host_bus_error = 1'b0;
    read_expect(16'h0010, 32'h0000_0018, OKAY, "bus error interrupts");
    write_expect(16'h0010, '1, OKAY, "IRQ_STATUS clear all");
    write_expect(16'h0014, '0, OKAY, "IRQ_ENABLE off");
  endtask

  // READY needs ENABLE at 0 and both units quiet. While it is 0 a table
  // clear and a table change are refused.
  task automatic test_ready();
    int unsigned       clears;
    word_t             table_size;
    logic        [1:0] response;
    clears = table_clears;
    axi_read(16'h0048, table_size, response);
    for (int unsigned step = 0; step < 4; step++) begin
      @(negedge clk);
      ingress_idle = !step[0];
      flow_idle    = !step[1];
      repeat (4) @(posedge clk);
      if (step == 0) begin
        read_masked(16'h0008, 32'h0000_0001, 32'h1, "STATUS ready with the units quiet");
        continue;
      end
      read_masked(16'h0008, 32'h0000_0000, 32'h1, $sformatf("STATUS busy units %0d", step));
      write_expect(16'h000C, 32'h1, SLVERR, $sformatf("TABLE_CLEAR busy units %0d", step));
      write_expect(16'h0048, 32'd20, SLVERR, $sformatf("TABLE_SIZE busy units %0d", step));
      write_expect(16'h0040, 32'h2000_0000, SLVERR, $sformatf("TABLE_BASE_LO busy units %0d", step
                   ));
      read_expect(16'h0048, table_size, OKAY, "TABLE_SIZE kept while busy");
    end
    @(negedge clk);
    ingress_idle = 1'b1;
    flow_idle    = 1'b1;
    repeat (2) @(posedge clk);
    read_masked(16'h0008, 32'h0000_0001, 32'h1, "STATUS ready again");
    write_expect(16'h0048, 32'd20, OKAY, "TABLE_SIZE when ready");
    write_expect(16'h0048, table_size, OKAY, "TABLE_SIZE restore");
    write_expect(16'h000C, 32'h1, OKAY, "TABLE_CLEAR when ready");
    @(posedge clk);
    if (table_clears != clears + 1) fail("table clear pulses with READY changes");

    // Quiet units with ENABLE at 1 are still not ready
    write_expect(16'h0004, 32'h1, OKAY, "enable");
    read_masked(16'h0008, 32'h0000_0000, 32'h1, "STATUS enabled with the units quiet");
    @(negedge clk);
    ingress_idle = 1'b0;
    write_expect(16'h0004, 32'h0, OKAY, "disable");
    repeat (4) @(posedge clk);
    read_masked(16'h0008, 32'h0000_0000, 32'h1, "STATUS disabled with a packet held");
    @(negedge clk);
    ingress_idle = 1'b1;
    repeat (2) @(posedge clk);
    read_masked(16'h0008, 32'h0000_0001, 32'h1, "STATUS disabled and drained");
  endtask

  task automatic test_entry_update();
    word_t               value    [4];
    word_t               mask     [4];
    word_t               action   [3];
    entry_update_t       expected;
    entry_update_t       actual;
    logic          [8:0] index;
    index = 9'($urandom);
    for (int unsigned word = 0; word < 4; word++) begin
      value[word] = $urandom;
      mask[word]  = $urandom;
      if (word == 3) begin
        value[word] &= 32'h0000_FFFF;
        mask[word] &= 32'h0000_FFFF;
      end
      write_expect(16'h0204 + addr_t'(4 * word), value[word], OKAY, "ENTRY_VALUE");
      write_expect(16'h0214 + addr_t'(4 * word), mask[word], OKAY, "ENTRY_MASK");
    end
    for (int unsigned word = 0; word < 3; word++) begin
      action[word] = $urandom;
      write_expect(16'h0224 + addr_t'(4 * word), action[word], OKAY, "ENTRY_ACTION");
    end
    write_expect(16'h0200, 32'(index), OKAY, "ENTRY_INDEX");
    write_expect(16'h0230, 32'h3, SLVERR, "ENTRY_COMMAND both");
    write_expect(16'h0230, 32'h0, OKAY, "ENTRY_COMMAND none");
    write_expect(16'h0230, 32'h1, OKAY, "ENTRY_COMMAND write");
    write_expect(16'h0230, 32'h2, SLVERR, "ENTRY_COMMAND while busy");
    read_masked(16'h0008, 32'h0000_0010, 32'h0000_0010, "STATUS entry busy");
    while (accepted_updates.size() == 0) @(posedge clk);
    repeat (40) @(posedge clk);
    read_masked(16'h0008, 32'h0000_0000, 32'h0000_0010, "STATUS entry done");
    expected.op          = ENTRY_WRITE;
    expected.bank        = 1'b0;
    expected.ordered     = 1'b1;
    expected.index       = index;
    expected.entry.value = {value[3][15:0], value[2], value[1], value[0]};
    expected.entry.mask  = {mask[3][15:0], mask[2], mask[1], mask[0]};
    expected.action      = {action[2], action[1], action[0]};
    actual               = accepted_updates.pop_front();
    if (actual !== expected) fail("program store update fields");
    write_expect(16'h0230, 32'h2, OKAY, "ENTRY_COMMAND invalidate");
    while (accepted_updates.size() == 0) @(posedge clk);
    actual = accepted_updates.pop_front();
    if (actual.op !== ENTRY_INVALIDATE || actual.index !== index) fail("invalidate fields");
    repeat (40) @(posedge clk);
  endtask

  task automatic test_rings();
    addr_t       base;
    word_t       old_value;
    logic  [1:0] response;
    base = 16'h1000 + addr_t'(64 * 3);
    write_expect(base + 16'h08, 32'h1234_5000, OKAY, "DATA_BASE_LO disabled");
    write_expect(base + 16'h20, 32'h0000_1240, OKAY, "DATA_READ disabled");
    write_expect(base + 16'h24, 32'h0000_0060, OKAY, "DESC_READ disabled");
    write_expect(base + 16'h00, 32'h1, OKAY, "RING_CTRL enable");

    // Read pointers restart at 0 with the enable
    read_expect(base + 16'h20, 32'h0, OKAY, "DATA_READ after enable");
    read_expect(base + 16'h24, 32'h0, OKAY, "DESC_READ after enable");
    if (ring_cfg[3].data_read != '0 || ring_cfg[3].desc_read != '0) fail("read pointers after enable");
    write_expect(base + 16'h08, 32'hFFFF_F000, SLVERR, "DATA_BASE_LO enabled");
    read_expect(base + 16'h08, 32'h1234_5000, OKAY, "DATA_BASE_LO kept");
    read_expect(base + 16'h04, 32'h3, OKAY, "RING_STATUS rejected");
    read_expect(16'h0010, 32'h0000_0020, OKAY, "IRQ_STATUS rejected");
    read_expect(16'h2310, 32'h1, OKAY, "config_rejected counter");
    write_expect(base + 16'h20, 32'h0000_0400, OKAY, "DATA_READ enabled");
    read_expect(base + 16'h20, 32'h0000_0400, OKAY, "DATA_READ taken");
    if (ring_cfg[3].data_read != 32'h400 || !ring_cfg[3].enable) fail("ring output");
    write_expect(base + 16'h00, 32'h1, OKAY, "RING_CTRL enable while enabled");
    read_expect(base + 16'h20, 32'h0000_0400, OKAY, "DATA_READ kept by a second enable");
    write_expect(base + 16'h00, 32'h0, OKAY, "RING_CTRL disable");

    // Not idle: still locked after disable
    @(negedge clk);
    ring_status[3].idle = 1'b0;
    axi_read(base + 16'h14, old_value, response);
    write_expect(base + 16'h14, ~old_value, SLVERR, "DESC_BASE_LO busy");
    write_expect(base + 16'h00, 32'h1, SLVERR, "RING_CTRL enable while busy");
    read_expect(base + 16'h00, 32'h0, OKAY, "RING_CTRL kept");
    read_expect(16'h2310, 32'h3, OKAY, "config_rejected counter");
    read_expect(base + 16'h14, old_value, OKAY, "DESC_BASE_LO kept");
    @(negedge clk);
    ring_status[3].idle = 1'b1;
    repeat (2) @(posedge clk);
    read_expect(16'h0010, 32'h0000_0060, OKAY, "IRQ_STATUS ring idle");
    write_expect(base + 16'h00, 32'h1, OKAY, "RING_CTRL enable again");
    read_expect(base + 16'h04, 32'h1, OKAY, "RING_STATUS cleared by enable");
    write_expect(base + 16'h00, 32'h0, OKAY, "RING_CTRL disable again");
    write_expect(16'h0010, '1, OKAY, "IRQ_STATUS clear all");

    // Ring status and interrupt inputs
    @(negedge clk);
    ring_status[5].data_write = 32'hCAFE_0040;
    ring_status[5].desc_write = 32'h0000_0330;
    ring_irq[5]               = 1'b1;
    read_expect(16'h1000 + 16'd320 + 16'h28, 32'hCAFE_0040, OKAY, "DATA_WRITE");
    read_expect(16'h1000 + 16'd320 + 16'h2C, 32'h0000_0330, OKAY, "DESC_WRITE");
    read_expect(16'h1000 + 16'd320 + 16'h38, 32'h1, OKAY, "RING_IRQ pending");
    write_expect(16'h1000 + 16'd320 + 16'h38, 32'h1, OKAY, "RING_IRQ clear");
    @(posedge clk);
    if (irq_clears[5] != 1) fail("ring interrupt clear pulse");
  endtask

  task automatic test_counters();
    @(negedge clk);
    count_events = 1'b1;
    repeat (300) @(negedge clk);
    count_events = 1'b0;
    repeat (2) @(negedge clk);
    for (int unsigned unit = 0; unit < NP; unit++)
      for (int unsigned field = 0; field < 8; field++)
        read_expect(16'h2000 + addr_t'(32 * unit + 4 * field), port_count[unit][field], OKAY,
                    "port counter");
    for (int unsigned unit = 0; unit < NE; unit++)
      for (int unsigned field = 0; field < 8; field++)
        read_expect(16'h2080 + addr_t'(32 * unit + 4 * field), engine_count[unit][field], OKAY,
                    "engine counter");
    for (int unsigned unit = 0; unit < NS; unit++)
      for (int unsigned field = 0; field < 8; field++)
        read_expect(16'h2100 + addr_t'(32 * unit + 4 * field), slice_count[unit][field], OKAY,
                    "slice counter");
    for (int unsigned unit = 0; unit < NR; unit++)
      for (int unsigned field = 0; field < 4; field++)
        read_expect(16'h2200 + addr_t'(16 * unit + 4 * field), ring_count[unit][field], OKAY,
                    "ring counter");
    for (int unsigned field = 0; field < 4; field++) begin
      read_expect(16'h2300 + addr_t'(4 * field), misc_count[field], OKAY, "block counter");
    end
    read_expect(16'h2314, misc_count[4], OKAY, "unknown ring counter");
  endtask

  task automatic test_time();
    word_t             first;
    word_t             second;
    word_t             high;
    logic        [1:0] response;
    int unsigned       start_cycle;
    longint            expected;
    longint            measured;
    axi_read(16'h0034, first, response);
    start_cycle = cycle;
    repeat (1000) @(posedge clk);
    axi_read(16'h0034, second, response);
    expected = longint'(cycle - start_cycle) * 64'd2083 / 64'd1000;
    measured = longint'(second - first);
    if (measured < expected - 2 || measured > expected + 2) begin
      fail($sformatf("time advanced %0d ns in %0d cycles", measured, cycle - start_cycle));
    end

    // Atomic load, then TIME_LO latches the high word for TIME_HI
    write_expect(16'h0034, 32'hFFFF_FF00, OKAY, "TIME_LO stage");
    write_expect(16'h0038, 32'h0000_0012, OKAY, "TIME_HI load");
    axi_read(16'h0034, first, response);
    axi_read(16'h0038, high, response);
    if (high != 32'h12 || first < 32'hFFFF_FF00) fail("time load");
    repeat (200) @(posedge clk);
    axi_read(16'h0034, first, response);
    axi_read(16'h0038, high, response);
    if (high != 32'h13) fail($sformatf("time high word %h after the carry", high));
    if (block_time[63:32] != 32'h13) fail("block_time output");

    // Increment of 1 ns exactly
    write_expect(16'h0030, 32'h0100_0000, OKAY, "TIME_INCREMENT 1 ns");
    axi_read(16'h0034, first, response);
    axi_read(16'h0034, second, response);
    if (second - first < 3 || second - first > 8) fail("time at 1 ns per cycle");
  endtask

  // Writes and reads on every cycle, the responses taken at once
  task automatic test_back_to_back();
    int unsigned accepted;
    int unsigned responses;
    int unsigned first_cycle;
    int unsigned last_cycle;
    word_t       values      [BURST];
    foreach (values[index]) values[index] = $urandom;

    @(negedge clk);
    bready    = 1'b1;
    rready    = 1'b1;
    accepted  = 0;
    responses = 0;
    awvalid   = 1'b1;
    wvalid    = 1'b1;
    wstrb     = 4'hF;
    awaddr    = 16'h0110;
    wdata     = values[0];
    while (accepted < BURST) begin
      @(posedge clk);
      if (bvalid) begin
        responses++;
        if (bresp !== OKAY) fail("back-to-back write response");
      end
      if (awready && wready) begin
        if (accepted == 0) first_cycle = cycle;
        last_cycle = cycle;
        accepted++;
      end else if (!(awready && wready)) begin
        fail("back-to-back write not taken");
      end
      @(negedge clk);
      awaddr = 16'h0110 + addr_t'(4 * (accepted % 12));
      wdata  = values[accepted%BURST];
      if (accepted == BURST) begin
        awvalid = 1'b0;
        wvalid  = 1'b0;
      end
    end
    while (responses < BURST) begin
      @(posedge clk);
      if (bvalid) responses++;
    end
    if (last_cycle - first_cycle != BURST - 1) fail("writes not one per cycle");

    accepted  = 0;
    responses = 0;
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = 16'h0110;
    while (responses < BURST) begin
      @(posedge clk);
      if (rvalid) begin
        if (rresp !== OKAY || rdata !== values[BURST-12+responses%12]) begin
          fail($sformatf("back-to-back read %0d gave %h", responses, rdata));
        end
        responses++;
      end
      if (arvalid && arready) accepted++;
      else if (arvalid) fail("back-to-back read not taken");
      @(negedge clk);
      araddr = 16'h0110 + addr_t'(4 * (accepted % 12));
      if (accepted == BURST) arvalid = 1'b0;
    end
    foreach (shared_globals[index]) begin
      if (shared_globals[index] !== values[BURST-12+index]) fail("shared globals output");
    end
  endtask

  // Reset during traffic, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    @(negedge clk);
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = 16'h0020;
    araddr  = 16'h0020;
    wdata   = 32'h5555_AAAA;
    wstrb   = 4'hF;
    bready  = 1'b0;
    rready  = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    rst_n = 1'b0;
    #1;
    if (awready || wready || arready || bvalid || rvalid) fail("handshake high in reset");
    repeat (3) begin
      @(posedge clk);
      if (awready || wready || arready) fail("ready in reset");
    end
    @(negedge clk);
    awaddr     = 16'h0024;
    wdata      = 32'h0000_1234;
    araddr     = 16'h0020;
    rst_n      = 1'b1;
    bready     = 1'b1;
    rready     = 1'b1;
    write_seen = 1'b0;
    read_seen  = 1'b0;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("access not taken in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    wait (read_seen && write_seen);
    if (read_seen_data !== 32'h0 || read_seen_resp !== OKAY) fail("first read after reset");
    if (write_seen_resp !== OKAY) fail("first write after reset");
    read_expect(16'h0024, 32'h0000_1234, OKAY, "first write after reset");
    read_expect(16'h0020, 32'h0, OKAY, "reset in traffic");
  endtask

  // ===========================================================================
  // Program banks and the swap
  // ===========================================================================

  task automatic start_record();
    active_seen.delete();
    engines_seen.delete();
    busy_seen.delete();
    bank_seen.delete();
    status_seen.delete();
    response_seen.delete();
    entry_start_seen.delete();
    done_seen.delete();
    accepted_updates.delete();
    recording = 1'b1;
  endtask

  task automatic start_polling();
    @(negedge clk);
    araddr  = STATUS;
    arvalid = 1'b1;
    rready  = 1'b1;
    polling = 1'b1;
  endtask

  task automatic stop_polling();
    @(negedge clk);
    arvalid = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    polling = 1'b0;
  endtask

  task automatic write_performed(input addr_t addr, input word_t data, input logic [1:0] expected,
                                 input string what, output int unsigned performed);
    write_expect(addr, data, expected, what);
    @(negedge clk);
    performed = last_response - 1;
  endtask

  function automatic word_t entry_index_word(bank_t bank, int unsigned index);
    return {15'd0, bank, 7'd0, 9'(index)};
  endfunction

  task automatic entry_command(input bank_t bank, input int unsigned index, input word_t op,
                               input logic [1:0] expected, input string what);
    int unsigned performed;
    write_expect(ENTRY_INDEX, entry_index_word(bank, index), OKAY, "ENTRY_INDEX");
    write_performed(ENTRY_COMMAND, op, expected, what, performed);
    if (expected == OKAY) entry_start_seen[performed] = 1'b1;
  endtask

  task automatic expect_update(input entry_op_e op, input bank_t bank, input logic ordered,
                               input int unsigned index, input string what);
    entry_update_t actual;
    repeat (4) @(posedge clk);
    if (accepted_updates.size() != 1) begin
      fail($sformatf("%s: %0d updates taken, expected one", what, accepted_updates.size()));
      accepted_updates.delete();
      return;
    end
    actual = accepted_updates.pop_front();
    if (actual.op !== op || actual.bank !== bank || actual.ordered !== ordered
        || actual.index !== 9'(index)) begin
      fail($sformatf(
           "%s: update op %0d bank %0d ordered %0d index %0d, expected %0d %0d %0d %0d",
           what,
           actual.op,
           actual.bank,
           actual.ordered,
           actual.index,
           op,
           bank,
           ordered,
           index
           ));
    end
  endtask

  task automatic expect_no_update(input string what);
    repeat (4) @(posedge clk);
    if (accepted_updates.size() != 0) begin
      fail($sformatf("%s: refused command reached the program store", what));
      accepted_updates.delete();
    end
  endtask

  task automatic finish_update(output int unsigned done_cycle);
    @(negedge clk);
    manual_done = 1'b1;
    done_cycle  = cycle;
    @(negedge clk);
    manual_done = 1'b0;
  endtask

  task automatic retire_at(input int unsigned thread, output int unsigned idle_cycle);
    retire(thread);
    idle_cycle = cycle;
  endtask

  // ENTRY_BUSY is set by an accepted entry command and cleared by the
  // program store's report of the update done, each from the next cycle
  function automatic bit entry_busy_expected(int unsigned at);
    int unsigned next;
    int unsigned finish;
    next = 0;
    foreach (entry_start_seen[start]) begin
      while (next < done_seen.size() && done_seen[next] <= start) next++;
      if (next < done_seen.size()) begin
        finish = done_seen[next];
        next++;
      end else begin
        finish = '1;
      end
      if (at > start && at <= finish) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit old_bank_held(int unsigned at, bank_t old_bank);
    for (int unsigned thread = 0; thread < NT; thread++) begin
      if (busy_seen[at][thread] && bank_seen[at][thread] == old_bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One swap against the record. The flip falls in the first cycle from the
  // accepting one with ENTRY_BUSY 0 and no entry command accepted, and shows
  // from the next cycle. SWAP_DONE is set in the cycle after the first one
  // in which every engine holds the new bank and no busy thread the old one.
  task automatic check_swap(input int unsigned accepted, input bank_t old_bank, input string what,
                            output int unsigned done_cycle);
    bank_t       new_bank;
    int unsigned last;
    int unsigned flip;
    bit          found;
    new_bank   = !old_bank;
    last       = cycle - 2;
    done_cycle = 0;

    found      = 1'b0;
    for (int unsigned at = accepted; at <= last; at++) begin
      if (!status_seen.exists(at)) begin
        fail($sformatf("%s: no STATUS sample at cycle %0d before the flip", what, at));
        return;
      end
      if (status_seen[at][STATUS_ENTRY_BUSY] !== entry_busy_expected(at)) begin
        fail($sformatf(
             "%s: ENTRY_BUSY %0d at cycle %0d", what, status_seen[at][STATUS_ENTRY_BUSY], at));
      end
      if (!status_seen[at][STATUS_ENTRY_BUSY] && !entry_start_seen.exists(at)) begin
        flip  = at;
        found = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf("%s: no cycle for the flip in the record", what));
      return;
    end
    for (int unsigned at = accepted; at <= flip; at++) begin
      if (active_seen[at] !== old_bank)
        fail($sformatf("%s: bank flipped early, cycle %0d", what, at));
    end

    found = 1'b0;
    for (int unsigned at = flip + 1; at <= last; at++) begin
      if (engines_seen[at] == {NE{new_bank}} && !old_bank_held(at, old_bank)) begin
        done_cycle = at + 1;
        found      = 1'b1;
        break;
      end
    end
    if (!found) begin
      fail($sformatf("%s: swap never settles in the record", what));
      return;
    end
    if (!status_seen.exists(done_cycle) || !status_seen.exists(done_cycle - 1)) begin
      fail($sformatf("%s: no STATUS sample around cycle %0d", what, done_cycle));
      return;
    end

    if (status_seen.exists(accepted) && status_seen[accepted][STATUS_SWAP_PENDING] !== 1'b0) begin
      fail($sformatf("%s: swap pending before it was written", what));
    end
    for (int unsigned at = accepted + 1; at <= done_cycle; at++) begin
      bank_t expected_bank;
      expected_bank = (at <= flip) ? old_bank : new_bank;
      if (active_seen[at] !== expected_bank) begin
        fail($sformatf("%s: active bank %0d at cycle %0d", what, active_seen[at], at));
      end
      if (!status_seen.exists(at)) continue;
      if (status_seen[at][STATUS_ACTIVE_BANK] !== expected_bank
          || status_seen[at][STATUS_SWAP_PENDING] !== (at < done_cycle)
          || status_seen[at][STATUS_SWAP_DONE] !== (at == done_cycle)) begin
        fail($sformatf(
             "%s: STATUS %h at cycle %0d (flip %0d, done %0d)",
             what,
             status_seen[at],
             at,
             flip,
             done_cycle
             ));
      end
    end
  endtask

  task automatic clear_interrupts();
    write_expect(IRQ_STATUS, '1, OKAY, "IRQ_STATUS clear all");
    read_expect(IRQ_STATUS, '0, OKAY, "IRQ_STATUS clear");
  endtask

  // Swap with no entry update: the flip shows with the write's response
  task automatic test_swap_idle();
    int unsigned accepted;
    int unsigned done_cycle;
    for (int unsigned engine = 0; engine < NE; engine++) engine_lag[engine] = engine + 1;
    clear_interrupts();
    start_record();
    start_polling();
    repeat (4) @(posedge clk);
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP", accepted);
    repeat (16) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b0, "swap with no update", done_cycle);
    if (active_seen[accepted] !== 1'b0 || active_seen[accepted+1] !== 1'b1) begin
      fail("swap with no update: flip not in the cycle of the write");
    end
    read_masked(STATUS, 32'h0000_0300, 32'h0000_0380, "STATUS after the swap");
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE, OKAY, "IRQ_STATUS after the swap");
    clear_interrupts();
    recording = 1'b0;
  endtask

  // Swap from bank 1 while an update of bank 0 is in progress, and another
  // entry command in the first cycle with ENTRY_BUSY 0
  task automatic test_swap_with_update();
    int unsigned       accepted;
    int unsigned       first_done;
    int unsigned       second_done;
    int unsigned       other_done;
    int unsigned       done_cycle;
    word_t             old_program;
    word_t             old_class;
    logic        [1:0] response;
    clear_interrupts();
    start_record();
    axi_read(program_addr(1), old_program, response);
    axi_read(class_new_flow_addr(1, 15), old_class, response);
    handoff(7);
    if (thread_bank[7] !== 1'b1) fail("thread 7 did not take bank 1");

    entry_command(1'b0, 5, COMMAND_WRITE, OKAY, "standby entry write");
    expect_update(ENTRY_WRITE, 1'b0, 1'b0, 5, "standby entry write");
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP with an update in progress", accepted);
    write_expect(program_addr(1), 32'h0000_0105, SLVERR, "PROGRAM of the old bank before the flip");
    write_expect(class_entry_addr(1, 3), 32'h0012_3456, SLVERR,
                 "CLASS_ENTRY of the old bank before the flip");
    write_expect(budget_addr(1), 32'd77, OKAY, "SEARCH_BUDGET of the old bank before the flip");
    write_expect(ENTRY_COMMAND, COMMAND_INVALIDATE, SLVERR, "entry command while busy");
    write_expect(COMMAND, COMMAND_SWAP, OKAY, "second SWAP");
    write_expect(ENTRY_INDEX, entry_index_word(1'b0, 9), OKAY, "ENTRY_INDEX while busy");
    repeat (8) @(posedge clk);
    if (active_bank !== 1'b1) fail("bank flipped with an update in progress");

    // The store reports the update done while the next entry command is
    // presented, so that the command is performed in the first cycle with
    // ENTRY_BUSY 0
    @(negedge clk);
    manual_done = 1'b1;
    first_done  = cycle;
    awaddr      = ENTRY_COMMAND;
    wdata       = COMMAND_WRITE;
    wstrb       = 4'hF;
    awvalid     = 1'b1;
    wvalid      = 1'b1;
    bready      = 1'b1;
    @(posedge clk);
    if (!(awready && wready)) fail("entry command not taken at once");
    @(negedge clk);
    manual_done = 1'b0;
    awvalid     = 1'b0;
    wvalid      = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    if (!response_seen.exists(first_done + 2) || response_seen[first_done+2] !== OKAY) begin
      fail("entry command not performed in the cycle after the update was done");
    end
    entry_start_seen[first_done+1] = 1'b1;
    expect_update(ENTRY_WRITE, 1'b0, 1'b0, 9, "entry write of the new bank before the flip");
    repeat (8) @(posedge clk);
    if (active_bank !== 1'b1) fail("bank flipped with the second update in progress");
    finish_update(second_done);
    repeat (8) @(posedge clk);
    stop_polling();
    if (active_seen[second_done+1] !== 1'b1 || active_seen[second_done+2] !== 1'b0) begin
      fail("flip not in the first cycle with ENTRY_BUSY 0");
    end

    // Old bank after the flip, held by thread 7
    read_masked(STATUS, 32'h0000_0080, 32'h0000_0390, "STATUS pending after the flip");
    entry_command(1'b1, 11, COMMAND_WRITE, SLVERR, "entry write of the old bank");
    expect_no_update("entry write of the old bank");
    entry_command(1'b1, 11, COMMAND_INVALIDATE, OKAY, "entry invalidate of the old bank");
    expect_update(ENTRY_INVALIDATE, 1'b1, 1'b1, 11, "entry invalidate of the old bank");
    finish_update(other_done);
    entry_command(1'b0, 12, COMMAND_WRITE, OKAY, "entry write of the new active bank");
    expect_update(ENTRY_WRITE, 1'b0, 1'b1, 12, "entry write of the new active bank");
    finish_update(other_done);
    write_expect(program_addr(1), 32'h0000_0107, SLVERR, "PROGRAM of the old bank");
    write_expect(class_new_flow_addr(1, 15), 32'h00AB_CDEF, SLVERR,
                 "CLASS_NEW_FLOW of the old bank");
    write_expect(class_entry_addr(1, 0), 32'h0000_0001, SLVERR, "CLASS_ENTRY of the old bank");
    write_expect(budget_addr(1), 32'd99, OKAY, "SEARCH_BUDGET of the old bank");
    read_expect(program_addr(1), old_program, OKAY, "PROGRAM of the old bank kept");
    read_expect(class_new_flow_addr(1, 15), old_class, OKAY, "CLASS_NEW_FLOW of the old bank kept");
    read_expect(budget_addr(1), 32'd99, OKAY, "SEARCH_BUDGET of the old bank written");
    if (programs[1].search_budget !== 16'd99 || programs[1].number !== old_program[3:0]
        || class_start[1][15].new_flow !== old_class[23:0]) begin
      fail("old bank outputs");
    end
    write_expect(program_addr(0), 32'h0000_0103, OKAY, "PROGRAM of the new active bank");
    if (programs[0].number !== 4'd3 || programs[0].default_keep !== 1'b1)
      fail("active bank output");
    read_expect(IRQ_STATUS, IRQ_SWAP_REJECTED | IRQ_BANK_REJECTED, OKAY,
                "IRQ_STATUS while pending");

    start_polling();
    retire(7);
    repeat (8) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b1, "swap behind two updates", done_cycle);
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE | IRQ_SWAP_REJECTED | IRQ_BANK_REJECTED, OKAY,
                "IRQ_STATUS after the swap");
    clear_interrupts();
    recording = 1'b0;
  endtask

  // A second SWAP while one is pending, with other commands in the same
  // write, and a barrier beside the swap
  task automatic test_swap_rejected();
    int unsigned accepted;
    int unsigned done_cycle;
    int unsigned barrier_count;
    int unsigned flush_count;
    int unsigned clear_count;
    clear_interrupts();
    write_expect(COMMAND, COMMAND_SWAP | COMMAND_CLEAR | COMMAND_FLUSH, SLVERR,
                 "SWAP with a refused command");
    repeat (2) @(posedge clk);
    if (active_bank !== 1'b0) fail("refused write swapped the banks");
    read_masked(STATUS, 32'h0000_0100, 32'h0000_0380, "STATUS after a refused SWAP write");
    read_expect(IRQ_STATUS, '0, OKAY, "IRQ_STATUS after a refused SWAP write");
    start_record();
    handoff(20);
    barrier_count = barriers;
    flush_count   = cache_flushes;
    clear_count   = table_clears;
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP", accepted);
    repeat (6) @(posedge clk);
    stop_polling();

    write_expect(COMMAND, COMMAND_SWAP | COMMAND_BARRIER, OKAY, "SWAP and BARRIER while pending");
    read_expect(IRQ_STATUS, IRQ_SWAP_REJECTED, OKAY, "SWAP and BARRIER flag");
    clear_interrupts();
    write_expect(COMMAND, COMMAND_SWAP | COMMAND_FLUSH, OKAY, "SWAP and CACHE_FLUSH while pending");
    read_expect(IRQ_STATUS, IRQ_SWAP_REJECTED, OKAY, "SWAP and CACHE_FLUSH flag");
    clear_interrupts();
    write_expect(COMMAND, COMMAND_SWAP | COMMAND_CLEAR | COMMAND_FLUSH, SLVERR,
                 "SWAP with a refused command while pending");
    read_expect(IRQ_STATUS, IRQ_SWAP_REJECTED, OKAY, "SWAP with a refused command flag");
    repeat (2) @(posedge clk);
    if (barriers != barrier_count + 1) fail("barrier beside a pending swap not requested");
    if (cache_flushes != flush_count + 1) fail("flush beside a pending swap not requested");
    if (table_clears != clear_count) fail("refused write issued a table clear");
    if (active_bank !== 1'b1) fail("rejected swap changed the active bank");

    @(negedge clk);
    barrier_done = 1'b1;
    @(negedge clk);
    barrier_done = 1'b0;
    read_masked(STATUS, 32'h0000_0288, 32'h0000_0388, "barrier done beside a pending swap");

    start_polling();
    retire(20);
    repeat (8) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b0, "swap with rejected swaps", done_cycle);
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE | IRQ_SWAP_REJECTED | 32'h4, OKAY,
                "IRQ_STATUS after the swap");
    clear_interrupts();
    recording = 1'b0;
  endtask

  // SWAP_DONE waits for the threads on the old bank, including one that a
  // late engine gave the old bank after the flip, and for the late engine
  task automatic test_swap_done_timing();
    int unsigned accepted;
    int unsigned done_cycle;
    int unsigned idle_cycle;
    int unsigned unused;

    // Last thread on the old bank retires after the late engine moves
    engine_lag = '{1, 2, 40, 3};
    clear_interrupts();
    start_record();
    handoff(3);
    handoff(17);
    handoff(50);
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP from bank 1", accepted);
    repeat (5) @(posedge clk);
    handoff(34);
    if (thread_bank[34] !== 1'b1) fail("late engine did not give the old bank");
    retire_at(3, unused);
    repeat (3) @(posedge clk);
    retire_at(17, unused);
    repeat (5) @(posedge clk);
    retire_at(50, unused);
    while (engine_bank[2] !== 1'b0) @(posedge clk);
    handoff(41);
    if (thread_bank[41] !== 1'b0) fail("engine 2 did not give the new bank");
    repeat (6) @(posedge clk);
    retire_at(34, idle_cycle);
    repeat (8) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b1, "swap with threads on the old bank", done_cycle);
    if (done_cycle != idle_cycle + 1) begin
      fail($sformatf(
           "swap done at %0d, expected the cycle after the last thread, %0d",
           done_cycle,
           idle_cycle + 1
           ));
    end
    retire(41);

    // Threads on the old bank retire before the late engine moves
    engine_lag = '{1, 2, 3, 60};
    handoff(5);
    start_record();
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP from bank 0", accepted);
    repeat (8) @(posedge clk);
    retire(5);
    repeat (70) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b0, "swap with a late engine", done_cycle);
    if (done_cycle != accepted + 62) begin
      fail($sformatf(
           "swap done at %0d, expected two cycles after the late engine, %0d",
           done_cycle,
           accepted + 62
           ));
    end
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE, OKAY, "IRQ_STATUS after the swaps");
    clear_interrupts();
    for (int unsigned engine = 0; engine < NE; engine++) engine_lag[engine] = engine + 1;
    recording = 1'b0;
  endtask

  // A SWAP in the last cycle of a pending swap is refused, and one in the
  // next cycle, with SWAP_DONE set, is accepted
  task automatic test_swap_back_to_back();
    int unsigned first;
    int unsigned second;
    int unsigned last_busy;
    int unsigned done_cycle;
    clear_interrupts();
    start_record();
    handoff(9);
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "first SWAP", first);
    repeat (12) @(posedge clk);

    @(negedge clk);
    awaddr  = COMMAND;
    wdata   = COMMAND_SWAP;
    wstrb   = 4'hF;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    bready  = 1'b1;
    @(posedge clk);
    if (!(awready && wready)) fail("SWAP not taken at once");
    @(negedge clk);
    #1;
    thread_busy[9] = 1'b0;
    last_busy      = cycle;
    @(posedge clk);
    if (!(awready && wready)) fail("back-to-back SWAP not taken");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    repeat (16) @(posedge clk);
    stop_polling();

    check_swap(first, 1'b1, "first of back-to-back swaps", done_cycle);
    if (done_cycle != last_busy + 1) fail("first swap not done in the cycle after its last thread");
    if (!response_seen.exists(
            last_busy + 1
        ) || !response_seen.exists(
            last_busy + 2
        ) || response_seen[last_busy+1] !== OKAY || response_seen[last_busy+2] !== OKAY) begin
      fail("back-to-back SWAP writes not performed in consecutive cycles with OKAY");
    end
    second = last_busy + 1;
    check_swap(second, 1'b0, "second of back-to-back swaps", done_cycle);
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE | IRQ_SWAP_REJECTED, OKAY, "IRQ_STATUS back to back");
    clear_interrupts();
    recording = 1'b0;
  endtask

  // With no thread on the old bank, the swap still waits for the update in
  // progress before it flips and completes
  task automatic test_swap_waits_for_update();
    int unsigned accepted;
    int unsigned update_done_cycle;
    int unsigned done_cycle;
    clear_interrupts();
    start_record();
    entry_command(1'b0, 200, COMMAND_WRITE, OKAY, "standby entry write");
    expect_update(ENTRY_WRITE, 1'b0, 1'b0, 200, "standby entry write");
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP behind an update", accepted);
    repeat (20) @(posedge clk);
    finish_update(update_done_cycle);
    repeat (12) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b1, "swap behind an update with no thread", done_cycle);
    if (active_seen[update_done_cycle+1] !== 1'b1 || active_seen[update_done_cycle+2] !== 1'b0) begin
      fail("swap behind an update with no thread: flip not after the update");
    end

    start_record();
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP back to bank 1", accepted);
    repeat (12) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b0, "swap back to bank 1", done_cycle);
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE, OKAY, "IRQ_STATUS after the swaps");
    clear_interrupts();
    recording = 1'b0;
  endtask

  // Standby writes are unordered, active writes ordered, and the settings of
  // both banks take effect with the write's response
  task automatic test_bank_writes();
    int unsigned unused;
    word_t       value;
    int unsigned index;
    start_record();
    entry_command(1'b0, 100, COMMAND_WRITE, OKAY, "standby entry write");
    expect_update(ENTRY_WRITE, 1'b0, 1'b0, 100, "standby entry write");
    finish_update(unused);
    entry_command(1'b1, 101, COMMAND_WRITE, OKAY, "active entry write");
    expect_update(ENTRY_WRITE, 1'b1, 1'b1, 101, "active entry write");
    finish_update(unused);
    entry_command(1'b0, 102, COMMAND_INVALIDATE, OKAY, "standby entry invalidate");
    expect_update(ENTRY_INVALIDATE, 1'b0, 1'b0, 102, "standby entry invalidate");
    finish_update(unused);
    entry_command(1'b1, 103, COMMAND_INVALIDATE, OKAY, "active entry invalidate");
    expect_update(ENTRY_INVALIDATE, 1'b1, 1'b1, 103, "active entry invalidate");
    finish_update(unused);
    write_expect(ENTRY_INDEX, entry_index_word(1'b1, 104), OKAY, "ENTRY_INDEX");
    read_expect(ENTRY_INDEX, 32'h0001_0068, OKAY, "ENTRY_INDEX with the bank bit");

    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      program_cfg_t other;
      other = programs[1-bank];
      value = $urandom;
      write_expect(program_addr(bank), value, OKAY, "PROGRAM");
      if (programs[bank].number !== value[3:0] || programs[bank].default_keep !== value[8]) begin
        fail($sformatf("PROGRAM[%0d] not on its output with the response", bank));
      end
      value = $urandom;
      write_expect(budget_addr(bank), value, OKAY, "SEARCH_BUDGET");
      if (programs[bank].search_budget !== value[15:0]) begin
        fail($sformatf("SEARCH_BUDGET[%0d] not on its output with the response", bank));
      end
      if (programs[1-bank] !== other) fail("settings written into the other bank");
      index = $urandom % NC;
      value = $urandom;
      write_expect(class_entry_addr(bank, index), value, OKAY, "CLASS_ENTRY");
      if (class_start[bank][index].entry.channel !== value[23:12]
          || class_start[bank][index].entry.state !== value[11:0]) begin
        fail($sformatf("CLASS_ENTRY[%0d][%0d] not on its output with the response", bank, index));
      end
      value = $urandom;
      write_expect(class_new_flow_addr(bank, index), value, OKAY, "CLASS_NEW_FLOW");
      if (class_start[bank][index].new_flow.channel !== value[23:12]
          || class_start[bank][index].new_flow.state !== value[11:0]) begin
        fail($sformatf("CLASS_NEW_FLOW[%0d][%0d] not on its output with the response", bank, index
             ));
      end
    end

    // Every class word of both banks on its own output
    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      for (int unsigned index = 0; index < NC; index++) begin
        write_expect(class_entry_addr(bank, index), 32'(1000 * bank + 2 * index), OKAY,
                     "CLASS_ENTRY");
        write_expect(class_new_flow_addr(bank, index), 32'(1000 * bank + 2 * index + 1), OKAY,
                     "CLASS_NEW_FLOW");
      end
    end
    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      for (int unsigned index = 0; index < NC; index++) begin
        if (class_start[bank][index].entry !== 24'(1000 * bank + 2 * index)
            || class_start[bank][index].new_flow !== 24'(1000 * bank + 2 * index + 1)) begin
          fail($sformatf("class outputs of bank %0d class %0d", bank, index));
        end
      end
    end
    recording = 1'b0;
  endtask

  // Reset with a swap pending and an update in progress
  task automatic test_reset_with_swap();
    int unsigned accepted;
    int unsigned done_cycle;
    clear_interrupts();
    start_record();
    write_expect(program_addr(1), 32'h0000_010F, OKAY, "PROGRAM of bank 1");
    write_expect(budget_addr(1), 32'd12, OKAY, "SEARCH_BUDGET of bank 1");
    write_expect(class_entry_addr(1, 4), 32'h00FF_FFFF, OKAY, "CLASS_ENTRY of bank 1");
    handoff(2);
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP before reset", accepted);
    entry_command(1'b1, 7, COMMAND_WRITE, OKAY, "entry write before reset");
    repeat (4) @(posedge clk);
    read_masked(STATUS, 32'h0000_0290, 32'h0000_0390, "STATUS before reset");

    @(negedge clk);
    rst_n       = 1'b0;
    thread_busy = '0;
    #1;
    if (active_bank !== 1'b0) fail("active bank not 0 in reset");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (active_bank !== 1'b0) fail("active bank not 0 in the first cycle after reset");
    accepted_updates.delete();
    read_expect(STATUS, 32'h0000_0001, OKAY, "STATUS after reset with a swap pending");
    read_expect(IRQ_STATUS, '0, OKAY, "IRQ_STATUS after reset with a swap pending");
    for (int unsigned bank = 0; bank < PROGRAM_BANKS; bank++) begin
      read_expect(program_addr(bank), '0, OKAY, "PROGRAM after reset");
      read_expect(budget_addr(bank), '0, OKAY, "SEARCH_BUDGET after reset");
      read_expect(class_entry_addr(bank, 4), '0, OKAY, "CLASS_ENTRY after reset");
    end
    if (programs !== '0 || class_start !== '0) fail("bank outputs after reset");

    start_record();
    start_polling();
    write_performed(COMMAND, COMMAND_SWAP, OKAY, "SWAP after reset", accepted);
    repeat (12) @(posedge clk);
    stop_polling();
    check_swap(accepted, 1'b0, "swap after reset", done_cycle);
    read_expect(IRQ_STATUS, IRQ_SWAP_DONE, OKAY, "IRQ_STATUS swap after reset");
    expect_no_update("swap after reset");
    recording = 1'b0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    rst_n          = 1'b1;
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b0;
    rready         = 1'b0;
    awaddr         = '0;
    araddr         = '0;
    wdata          = '0;
    wstrb          = '0;
    barrier_busy   = 1'b0;
    barrier_done   = 1'b0;
    clear_busy     = 1'b0;
    clear_done     = 1'b0;
    flush_busy     = 1'b0;
    flush_done     = 1'b0;
    ingress_idle   = 1'b1;
    flow_idle      = 1'b1;
    flow_bus_error = 1'b0;
    host_bus_error = 1'b0;
    ring_irq       = '0;
    count_events   = 1'b0;
    write_seen     = 1'b0;
    read_seen      = 1'b0;
    errors         = 0;
    cycle          = 0;
    table_clears   = 0;
    cache_flushes  = 0;
    barriers       = 0;
    irq_clears     = '{default: 0};
    port_count     = '{default: '{default: 0}};
    engine_count   = '{default: '{default: 0}};
    slice_count    = '{default: '{default: 0}};
    ring_count     = '{default: '{default: 0}};
    misc_count     = '{default: 0};
    for (int unsigned ring = 0; ring < NR; ring++) begin
      ring_status[ring] = '{data_write: '0, desc_write: '0, idle: 1'b1};
    end
    store_manual  = 1'b0;
    manual_done   = 1'b0;
    recording     = 1'b0;
    polling       = 1'b0;
    last_response = 0;
    engine_bank   = '0;
    thread_busy   = '0;
    thread_bank   = '0;
    for (int unsigned engine = 0; engine < NE; engine++) engine_lag[engine] = engine + 1;
    foreach (active_ring[index]) active_ring[index] = 1'b0;
    build_map();
    #1;
    rst_n   = 1'b0;

    // Valid held through reset, taken in the first cycle after it
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = 16'h0404;
    wdata   = 32'h0000_0042;
    wstrb   = 4'hF;
    araddr  = 16'h0000;
    bready  = 1'b1;
    rready  = 1'b1;
    repeat (4) begin
      @(posedge clk);
      if (awready || wready || arready) fail("ready in reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    if (!(awready && wready && arready)) fail("access not taken in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    wait (read_seen && write_seen);
    if (read_seen_data !== 32'h4A4D_0100 || read_seen_resp !== OKAY) fail("first read after reset");
    if (write_seen_resp !== OKAY) fail("first write after reset");
    read_expect(16'h0404, 32'h0000_0042, OKAY, "first write after reset");
    write_expect(16'h0404, 32'h0, OKAY, "SEARCH_BUDGET restore");

    test_reset_values();
    test_read_write();
    test_read_only_and_undefined();
    test_commands();
    test_ready();
    test_entry_update();
    test_rings();
    test_counters();
    test_time();
    test_back_to_back();
    store_manual = 1'b1;
    test_swap_idle();
    test_swap_with_update();
    test_swap_rejected();
    test_swap_done_timing();
    test_swap_back_to_back();
    test_swap_waits_for_update();
    test_bank_writes();
    test_reset_in_traffic();
    test_reset_with_swap();

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
