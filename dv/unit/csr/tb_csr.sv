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
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned BURST = 24;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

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

  addr_t                                  awaddr;
  logic                                   awvalid;
  logic                                   awready;
  word_t                                  wdata;
  logic          [                   3:0] wstrb;
  logic                                   wvalid;
  logic                                   wready;
  logic          [                   1:0] bresp;
  logic                                   bvalid;
  logic                                   bready;
  addr_t                                  araddr;
  logic                                   arvalid;
  logic                                   arready;
  word_t                                  rdata;
  logic          [                   1:0] rresp;
  logic                                   rvalid;
  logic                                   rready;

  block_cfg_t                             cfg;
  class_start_t  [                NC-1:0] class_start;
  reg_t          [NUM_SHARED_GLOBALS-1:0] shared_globals;
  time_t                                  block_time;
  logic                                   update_valid;
  logic                                   update_ready;
  entry_update_t                          update;
  logic                                   update_done;
  logic                                   barrier_request;
  logic                                   barrier_busy;
  logic                                   barrier_done;
  logic                                   table_clear;
  logic                                   cache_flush;
  logic                                   clear_busy;
  logic                                   clear_done;
  logic                                   flush_busy;
  logic                                   flush_done;
  logic                                   ingress_idle;
  logic                                   flow_idle;
  ring_cfg_t     [                NR-1:0] ring_cfg;
  ring_status_t  [                NR-1:0] ring_status;
  logic          [                NR-1:0] ring_irq;
  logic          [                NR-1:0] ring_irq_clear;
  port_stats_t   [                NP-1:0] port_stats;
  engine_stats_t [                NE-1:0] engine_stats;
  slice_stats_t  [                NS-1:0] slice_stats;
  ring_stats_t   [                NR-1:0] ring_stats;
  misc_stats_t                            misc_stats;
  logic                                   flow_bus_error;
  logic                                   host_bus_error;
  logic                                   irq_block;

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

  function automatic void build_map();
    add(16'h0000, KIND_RO, 32'h4A4D_0100, '0, "ID");
    add(16'h0004, KIND_RW, '0, 32'h0000_0003, "CTRL");
    add(16'h000C, KIND_WO, '0, '0, "COMMAND");
    add(16'h0014, KIND_RW, '0, 32'h0000_007F, "IRQ_ENABLE");
    add(16'h0018, KIND_RW, '0, 32'h0000_FFFF, "SEARCH_BUDGET");
    add(16'h001C, KIND_RW, '0, 32'h0000_0F0F, "RING_SELECT");
    add(16'h0020, KIND_RW, '0, '1, "SCAN_INTERVAL");
    add(16'h0024, KIND_RW, '0, '1, "BLOCK_IDLE");
    add(16'h0028, KIND_RW, '0, '1, "DEFAULT_TIMEOUT_LO");
    add(16'h002C, KIND_RW, '0, 32'h0000_FFFF, "DEFAULT_TIMEOUT_HI");
    add(16'h0030, KIND_RW, 32'h0215_5555, '1, "TIME_INCREMENT");
    add(16'h0040, KIND_RW, '0, 32'hFFFF_FF00, "TABLE_BASE_LO");
    add(16'h0044, KIND_RW, '0, '1, "TABLE_BASE_HI");
    for (int unsigned index = 0; index < NC; index++) begin
      add(16'h0080 + addr_t'(8 * index), KIND_RW, '0, 32'h00FF_FFFF, $sformatf(
          "CLASS_ENTRY[%0d]", index));
      add(16'h0084 + addr_t'(8 * index), KIND_RW, '0, 32'h00FF_FFFF, $sformatf(
          "CLASS_NEW_FLOW[%0d]", index));
    end
    for (int unsigned number = 4; number < 16; number++) begin
      add(16'h0110 + addr_t'(4 * (number - 4)), KIND_RW, '0, '1, $sformatf("GLOBAL[%0d]", number));
    end
    add(16'h0200, KIND_RW, '0, 32'h0000_01FF, "ENTRY_INDEX");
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

  // Program store: takes an update after a few cycles and reports it done later
  initial begin
    update_ready = 1'b0;
    update_done  = 1'b0;
    forever begin
      @(negedge clk);
      update_done = 1'b0;
      if (update_valid) begin
        repeat ($urandom % 4) @(negedge clk);
        update_ready = 1'b1;
        @(posedge clk);
        accepted_updates.push_back(update);
        @(negedge clk);
        update_ready = 1'b0;
        repeat (20 + $urandom % 8) @(negedge clk);
        update_done = 1'b1;
      end
    end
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

  always @(posedge clk) begin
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
        16'h003C,
        16'h004C,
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
    int unsigned clears;
    word_t       table_size;
    logic  [1:0] response;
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
      write_expect(16'h0040, 32'h2000_0000, SLVERR, $sformatf("TABLE_BASE_LO busy units %0d", step));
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
    write_expect(base + 16'h00, 32'h1, OKAY, "RING_CTRL enable");
    write_expect(base + 16'h08, 32'hFFFF_F000, SLVERR, "DATA_BASE_LO enabled");
    read_expect(base + 16'h08, 32'h1234_5000, OKAY, "DATA_BASE_LO kept");
    read_expect(base + 16'h04, 32'h3, OKAY, "RING_STATUS rejected");
    read_expect(16'h0010, 32'h0000_0020, OKAY, "IRQ_STATUS rejected");
    read_expect(16'h2310, 32'h1, OKAY, "config_rejected counter");
    write_expect(base + 16'h20, 32'h0000_0400, OKAY, "DATA_READ enabled");
    read_expect(base + 16'h20, 32'h0000_0400, OKAY, "DATA_READ taken");
    if (ring_cfg[3].data_read != 32'h400 || !ring_cfg[3].enable) fail("ring output");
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
    build_map();
    #1;
    rst_n   = 1'b0;

    // Valid held through reset, taken in the first cycle after it
    awvalid = 1'b1;
    wvalid  = 1'b1;
    arvalid = 1'b1;
    awaddr  = 16'h0018;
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
    read_expect(16'h0018, 32'h0000_0042, OKAY, "first write after reset");
    write_expect(16'h0018, 32'h0, OKAY, "SEARCH_BUDGET restore");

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
    test_reset_in_traffic();

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
