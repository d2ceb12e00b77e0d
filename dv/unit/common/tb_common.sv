// =============================================================================
// tb_common.sv : random test of the generic blocks
// =============================================================================

module tb_common;

  localparam int unsigned CYCLES = 20000;
  localparam int unsigned PHASE_CYCLES = 2000;
  localparam int unsigned SMALL_DEPTH = 5;
  localparam int unsigned LARGE_DEPTH = 200;
  localparam int unsigned REQUESTERS = 5;
  localparam int unsigned SP_DEPTH = 600;
  localparam int unsigned SP_WIDTH = 70;
  localparam int unsigned RF_DEPTH = 150;
  localparam int unsigned RF_WIDTH = 100;
  localparam int unsigned MIN_TRANSFERS = 1000;

  typedef logic [39:0] word_t;

  // Traffic phases: random, slow producer, slow consumer, full rate
  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_SLOW_IN,
    PHASE_SLOW_OUT,
    PHASE_FULL_RATE
  } phase_t;

  // Resets are driven from the initial block, because a declaration
  // initializer makes no edge for the asynchronous resets to see.
  logic clk = 1'b0;
  logic rst_n;
  logic rst_n_async;

  always #5 clk = ~clk;

  // ===========================================================================
  // Devices under test
  // ===========================================================================

  logic                              small_in_valid;
  logic                              small_in_ready;
  word_t                             small_in_data;
  logic                              small_out_valid;
  logic                              small_out_ready;
  word_t                             small_out_data;
  logic  [$clog2(SMALL_DEPTH+1)-1:0] small_level;

  logic                              large_in_valid;
  logic                              large_in_ready;
  word_t                             large_in_data;
  logic                              large_out_valid;
  logic                              large_out_ready;
  word_t                             large_out_data;
  logic  [$clog2(LARGE_DEPTH+1)-1:0] large_level;

  logic                              slice_in_valid;
  logic                              slice_in_ready;
  word_t                             slice_in_data;
  logic                              slice_out_valid;
  logic                              slice_out_ready;
  word_t                             slice_out_data;

  logic  [           REQUESTERS-1:0] request;
  logic                              advance;
  logic  [           REQUESTERS-1:0] grant;
  logic                              grant_valid;
  logic  [   $clog2(REQUESTERS)-1:0] grant_index;

  logic                              sp_req;
  logic                              sp_we;
  logic  [     $clog2(SP_DEPTH)-1:0] sp_addr;
  logic  [             SP_WIDTH-1:0] sp_wdata;
  logic  [             SP_WIDTH-1:0] sp_rdata;

  logic                              rf_we;
  logic  [     $clog2(RF_DEPTH)-1:0] rf_waddr;
  logic  [             RF_WIDTH-1:0] rf_wdata;
  logic                              rf_re;
  logic  [     $clog2(RF_DEPTH)-1:0] rf_raddr;
  logic  [             RF_WIDTH-1:0] rf_rdata;

  logic                              sync_rst_n;

  jm_fifo #(
      .T    (word_t),
      .DEPTH(SMALL_DEPTH)
  ) u_small (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (small_in_valid),
      .in_ready (small_in_ready),
      .in_data  (small_in_data),
      .out_valid(small_out_valid),
      .out_ready(small_out_ready),
      .out_data (small_out_data),
      .level    (small_level)
  );

  jm_fifo #(
      .T    (word_t),
      .DEPTH(LARGE_DEPTH)
  ) u_large (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (large_in_valid),
      .in_ready (large_in_ready),
      .in_data  (large_in_data),
      .out_valid(large_out_valid),
      .out_ready(large_out_ready),
      .out_data (large_out_data),
      .level    (large_level)
  );

  jm_reg_slice #(
      .T(word_t)
  ) u_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (slice_in_valid),
      .in_ready (slice_in_ready),
      .in_data  (slice_in_data),
      .out_valid(slice_out_valid),
      .out_ready(slice_out_ready),
      .out_data (slice_out_data)
  );

  jm_rr_arb #(
      .N(REQUESTERS)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .advance    (advance),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  jm_ram_sp #(
      .DEPTH(SP_DEPTH),
      .WIDTH(SP_WIDTH)
  ) u_ram_sp (
      .clk  (clk),
      .req  (sp_req),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  jm_ram_1r1w #(
      .DEPTH(RF_DEPTH),
      .WIDTH(RF_WIDTH)
  ) u_ram_1r1w (
      .clk  (clk),
      .we   (rf_we),
      .waddr(rf_waddr),
      .wdata(rf_wdata),
      .re   (rf_re),
      .raddr(rf_raddr),
      .rdata(rf_rdata)
  );

  jm_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n      (sync_rst_n)
  );

  // ===========================================================================
  // Reference models
  // ===========================================================================

  word_t                      small_queue     [         $];
  word_t                      large_queue     [         $];
  word_t                      slice_queue     [         $];
  logic        [SP_WIDTH-1:0] sp_model        [  SP_DEPTH];
  logic        [RF_WIDTH-1:0] rf_model        [  RF_DEPTH];
  bit                         sp_written      [  SP_DEPTH];
  bit                         rf_written      [  RF_DEPTH];
  logic        [SP_WIDTH-1:0] sp_expect;
  logic        [RF_WIDTH-1:0] rf_expect;
  bit                         sp_expect_known;
  bit                         rf_expect_known;
  int unsigned                errors;
  int unsigned                small_count;
  int unsigned                large_count;
  int unsigned                slice_count;
  int unsigned                stalls;
  int unsigned                grants          [REQUESTERS];
  int unsigned                waiting         [REQUESTERS];
  int unsigned                longest_wait;

  function automatic void fail(string message);
    errors++;
    $display("ERROR at %0t: %s", $time, message);
  endfunction

  function automatic word_t random_word();
    return {$urandom, $urandom};
  endfunction

  function automatic bit chance(int unsigned quarters);
    return ($urandom % 4) < quarters;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic drive(phase_t phase);
    if (!small_in_valid || small_in_ready) begin
      small_in_valid = chance(phase == PHASE_SLOW_IN ? 1 : 3);
      small_in_data  = random_word();
    end
    if (!large_in_valid || large_in_ready) begin
      large_in_valid = chance(phase == PHASE_SLOW_IN ? 1 : 3);
      large_in_data  = random_word();
    end
    if (!slice_in_valid || slice_in_ready) begin
      slice_in_valid = chance(phase == PHASE_SLOW_IN ? 1 : 3);
      slice_in_data  = random_word();
    end
    small_out_ready = chance(phase == PHASE_SLOW_OUT ? 1 : 3);
    large_out_ready = chance(phase == PHASE_SLOW_OUT ? 1 : 3);
    slice_out_ready = chance(phase == PHASE_SLOW_OUT ? 1 : 2);
    if (phase == PHASE_FULL_RATE) begin
      small_in_valid  = 1'b1;
      large_in_valid  = 1'b1;
      slice_in_valid  = 1'b1;
      small_out_ready = 1'b1;
      large_out_ready = 1'b1;
      slice_out_ready = 1'b1;
    end

    request  = REQUESTERS'($urandom);
    advance  = chance(2);

    sp_req   = chance(2);
    sp_we    = chance(2);
    sp_addr  = $clog2(SP_DEPTH)'($urandom % SP_DEPTH);
    sp_wdata = SP_WIDTH'({$urandom, $urandom, $urandom});

    rf_we    = chance(2);
    rf_re    = chance(2);
    rf_waddr = $clog2(RF_DEPTH)'($urandom % RF_DEPTH);
    rf_raddr = chance(1) ? rf_waddr : $clog2(RF_DEPTH)'($urandom % RF_DEPTH);
    rf_wdata = RF_WIDTH'({$urandom, $urandom, $urandom, $urandom});
  endtask

  // ===========================================================================
  // Checks at each clock edge, on the values sampled before it
  // ===========================================================================

  task automatic check_stream(input logic out_valid, input logic out_ready, input word_t out_data,
                              input logic in_valid, input logic in_ready, input word_t in_data,
                              ref word_t queue[$], ref int unsigned count, input string name);
    if (out_valid && out_ready) begin
      if (queue.size() == 0) fail($sformatf("%s: output with nothing sent", name));
      else if (queue.pop_front() !== out_data) fail($sformatf("%s: data out of order", name));
      count++;
    end
    if (in_valid && in_ready) queue.push_back(in_data);
  endtask

  task automatic check_arbiter();
    if (!$onehot0(grant) || ((grant & ~request) != '0)) fail("arbiter: bad grant");
    if (grant_valid && (grant != (REQUESTERS'(1) << grant_index))) fail("arbiter: index");
    for (int unsigned index = 0; index < REQUESTERS; index++) begin
      if (request[index] && !(grant_valid && advance && grant_index == index)) begin
        if (advance) waiting[index]++;
      end else begin
        waiting[index] = 0;
      end
      if (waiting[index] > longest_wait) longest_wait = waiting[index];
    end
    if (grant_valid && advance) grants[grant_index]++;
  endtask

  task automatic check_rams();
    if (sp_expect_known && sp_rdata !== sp_expect) fail("single-port RAM: read data");
    if (rf_expect_known && rf_rdata !== rf_expect) fail("1R1W RAM: read data");
    if (sp_req && !sp_we) begin
      sp_expect       = sp_model[sp_addr];
      sp_expect_known = sp_written[sp_addr];
    end
    if (sp_req && sp_we) begin
      sp_model[sp_addr]   = sp_wdata;
      sp_written[sp_addr] = 1'b1;
    end
    if (rf_re) begin
      rf_expect       = rf_model[rf_raddr];
      rf_expect_known = rf_written[rf_raddr];
    end
    if (rf_we) begin
      rf_model[rf_waddr]   = rf_wdata;
      rf_written[rf_waddr] = 1'b1;
    end
  endtask

  // ===========================================================================
  // Reset synchronizer
  // ===========================================================================

  task automatic check_reset_sync();
    rst_n_async = 1'b0;
    #1;
    if (sync_rst_n !== 1'b0) fail("reset synchronizer: assertion not immediate");
    @(negedge clk);
    rst_n_async = 1'b1;
    @(posedge clk);
    #1;
    if (sync_rst_n !== 1'b0) fail("reset synchronizer: released after one edge");
    @(posedge clk);
    #1;
    if (sync_rst_n !== 1'b1) fail("reset synchronizer: not released after two edges");
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    phase_t phase;

    rst_n           = 1'b1;
    rst_n_async     = 1'b1;
    small_in_valid  = 1'b0;
    large_in_valid  = 1'b0;
    slice_in_valid  = 1'b0;
    small_out_ready = 1'b0;
    large_out_ready = 1'b0;
    slice_out_ready = 1'b0;
    request         = '0;
    advance         = 1'b0;
    sp_req          = 1'b0;
    rf_we           = 1'b0;
    rf_re           = 1'b0;

    // Reset falls after time zero so that every register sees the edge
    #1;
    rst_n       = 1'b0;
    rst_n_async = 1'b0;
    repeat (3) @(posedge clk);
    check_reset_sync();

    // Ready stays low through reset and rises after it
    small_in_valid = 1'b1;
    #1;
    if (small_in_ready || large_in_ready || slice_in_ready) fail("ready high in reset");
    @(negedge clk);
    small_in_valid = 1'b0;
    rst_n          = 1'b1;
    #1;
    if (!small_in_ready || !large_in_ready || !slice_in_ready) begin
      fail("not ready in the first cycle after reset");
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      phase = phase_t'((cycle / PHASE_CYCLES) % 4);
      @(negedge clk);
      drive(phase);
      @(posedge clk);
      if (phase == PHASE_FULL_RATE && (cycle % PHASE_CYCLES) > 8) begin
        if (!(small_out_valid && small_in_ready && large_out_valid && large_in_ready &&
              slice_out_valid && slice_in_ready)) begin
          stalls++;
        end
      end
      if (small_level != small_queue.size()) fail("small FIFO: level");
      check_stream(small_out_valid, small_out_ready, small_out_data, small_in_valid, small_in_ready,
                   small_in_data, small_queue, small_count, "small FIFO");
      check_stream(large_out_valid, large_out_ready, large_out_data, large_in_valid, large_in_ready,
                   large_in_data, large_queue, large_count, "large FIFO");
      check_stream(slice_out_valid, slice_out_ready, slice_out_data, slice_in_valid, slice_in_ready,
                   slice_in_data, slice_queue, slice_count, "register slice");
      check_arbiter();
      check_rams();
      if (errors > 10) break;
    end

    $display("transfers: small %0d, large %0d, slice %0d; longest arbiter wait %0d", small_count,
             large_count, slice_count, longest_wait);
    if (stalls != 0) fail($sformatf("%0d stalls at full rate", stalls));
    if (longest_wait >= REQUESTERS) fail("arbiter: a requester waited a full round");
    if (small_count < MIN_TRANSFERS || large_count < MIN_TRANSFERS ||
        slice_count < MIN_TRANSFERS) begin
      fail("too few transfers");
    end

    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
