// =============================================================================
// tb_bank_sva.sv : random swaps and updates for the bank property checkers
// =============================================================================

module tb_bank_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned T = CFG.threads_per_engine;
  localparam int unsigned NT = NE * T;
  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned ENTRIES = CFG.tcam_entries;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_LIMIT = 5000;
  localparam int unsigned READ_LATENCY_MAX = 6;

  // Register map
  localparam logic [15:0] ADDR_COMMAND = 16'h000C;
  localparam logic [15:0] ADDR_ENTRY_INDEX = 16'h0200;
  localparam logic [15:0] ADDR_ENTRY_VALUE = 16'h0204;
  localparam logic [15:0] ADDR_ENTRY_MASK = 16'h0214;
  localparam logic [15:0] ADDR_ENTRY_ACTION = 16'h0224;
  localparam logic [15:0] ADDR_ENTRY_COMMAND = 16'h0230;
  localparam logic [15:0] ADDR_PROGRAM = 16'h0400;
  localparam logic [15:0] ADDR_BUDGET = 16'h0404;
  localparam logic [15:0] ADDR_CLASS = 16'h0480;
  localparam logic [15:0] BANK_STRIDE = 16'h0200;
  localparam int unsigned COMMAND_SWAP = 3;

  logic clk;
  logic rst_n;

  // ===========================================================================
  // Register block, one engine and the program store
  // ===========================================================================

  logic         [  CSR_ADDR_W-1:0]                       s_csr_awaddr;
  logic                                                  s_csr_awvalid;
  logic                                                  s_csr_awready;
  logic         [  CSR_DATA_W-1:0]                       s_csr_wdata;
  logic         [CSR_DATA_W/8-1:0]                       s_csr_wstrb;
  logic                                                  s_csr_wvalid;
  logic                                                  s_csr_wready;
  logic         [             1:0]                       s_csr_bresp;
  logic                                                  s_csr_bvalid;
  logic                                                  s_csr_bready;
  logic                                                  s_csr_arready;
  logic         [  CSR_DATA_W-1:0]                       s_csr_rdata;
  logic         [             1:0]                       s_csr_rresp;
  logic                                                  s_csr_rvalid;
  block_cfg_t                                            cfg;
  class_start_t [PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start;
  program_cfg_t [PROGRAM_BANKS-1:0]                      programs;
  reg_t         [NUM_SHARED_GLOBALS-1:0]                 shared_globals;
  time_t                                                 block_time;
  bank_t                                                 active_bank;
  bank_t        [NE-1:0]                                 engine_bank;
  logic         [NT-1:0]                                 thread_busy;
  bank_t        [NT-1:0]                                 thread_bank;
  logic                                                  update_valid;
  logic                                                  update_ready;
  entry_update_t                                         update;
  logic                                                  update_done;
  logic                                                  barrier_request;
  logic                                                  barrier_busy;
  logic                                                  barrier_done;
  logic                                                  table_clear;
  logic                                                  cache_flush;
  ring_cfg_t    [NR-1:0]                                 ring_cfg;
  logic         [NR-1:0]                                 ring_irq_clear;
  logic                                                  irq_block;

  jm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_csr_awaddr   (s_csr_awaddr),
      .s_csr_awvalid  (s_csr_awvalid),
      .s_csr_awready  (s_csr_awready),
      .s_csr_wdata    (s_csr_wdata),
      .s_csr_wstrb    (s_csr_wstrb),
      .s_csr_wvalid   (s_csr_wvalid),
      .s_csr_wready   (s_csr_wready),
      .s_csr_bresp    (s_csr_bresp),
      .s_csr_bvalid   (s_csr_bvalid),
      .s_csr_bready   (s_csr_bready),
      .s_csr_araddr   ('0),
      .s_csr_arvalid  (1'b0),
      .s_csr_arready  (s_csr_arready),
      .s_csr_rdata    (s_csr_rdata),
      .s_csr_rresp    (s_csr_rresp),
      .s_csr_rvalid   (s_csr_rvalid),
      .s_csr_rready   (1'b1),
      .cfg            (cfg),
      .class_start    (class_start),
      .programs       (programs),
      .shared_globals (shared_globals),
      .block_time     (block_time),
      .active_bank    (active_bank),
      .engine_bank    (engine_bank),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done),
      .table_clear    (table_clear),
      .cache_flush    (cache_flush),
      .clear_busy     (1'b0),
      .clear_done     (1'b0),
      .flush_busy     (1'b0),
      .flush_done     (1'b0),
      .ingress_idle   (1'b1),
      .flow_idle      (1'b1),
      .ring_cfg       (ring_cfg),
      .ring_status    ('0),
      .ring_irq       ('0),
      .ring_irq_clear (ring_irq_clear),
      .port_stats     ('0),
      .engine_stats   ('0),
      .slice_stats    ('0),
      .ring_stats     ('0),
      .misc_stats     ('0),
      .flow_bus_error (1'b0),
      .host_bus_error (1'b0),
      .irq_block      (irq_block)
  );

  logic                                 handoff_valid;
  logic                                 handoff_ready;
  handoff_t                             handoff;
  logic          [NE-1:0]               search_valid;
  search_key_t   [NE-1:0]               search_key;
  bank_t         [NE-1:0]               search_bank;
  thread_t       [NE-1:0]               search_tag;
  logic                                 search_hold;
  logic          [NE-1:0]               result_valid;
  thread_t       [NE-1:0]               result_tag;
  logic          [NE-1:0]               result_hit;
  logic          [NE-1:0][ENTRY_W-1:0] result_index;
  action_t       [NE-1:0]               result_action;
  logic                                 read_valid;
  logic                                 read_ready;
  buf_read_t                            read_req;
  logic                                 read_data_valid;
  logic          [BEAT_W-1:0]           read_data;
  logic                                 retire_valid;
  logic                                 retire_ready;
  retire_t                              retire;
  logic                                 verdict_valid;
  logic                                 verdict_ready;
  verdict_msg_t                         verdict;
  logic                                 event_valid;
  logic                                 event_ready;
  event_record_t                        event_record;
  engine_stats_t                        engine_stats;

  jm_engine #(
      .CFG   (CFG),
      .ENGINE(0)
  ) u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_bank    (active_bank),
      .programs       (programs),
      .class_start    (class_start),
      .shared_globals (shared_globals),
      .engine_bank    (engine_bank[0]),
      .handoff_valid  (handoff_valid),
      .handoff_ready  (handoff_ready),
      .handoff        (handoff),
      .search_valid   (search_valid[0]),
      .search_key     (search_key[0]),
      .search_bank    (search_bank[0]),
      .search_tag     (search_tag[0]),
      .search_hold    (search_hold),
      .result_valid   (result_valid[0]),
      .result_tag     (result_tag[0]),
      .result_hit     (result_hit[0]),
      .result_index   (result_index[0]),
      .result_action  (result_action[0]),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_req       (read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .retire_valid   (retire_valid),
      .retire_ready   (retire_ready),
      .retire         (retire),
      .verdict_valid  (verdict_valid),
      .verdict_ready  (verdict_ready),
      .verdict        (verdict),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_record   (event_record),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .stats          (engine_stats)
  );

  jm_tcam #(
      .CFG(CFG)
  ) u_tcam (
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Register writes
  // ===========================================================================

  bit     running;
  longint cycle;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic write_register(input logic [15:0] addr, input logic [31:0] data,
                                output logic [1:0] response);
    bit address_taken;
    bit data_taken;
    @(negedge clk);
    s_csr_awaddr  = addr;
    s_csr_awvalid = 1'b1;
    s_csr_wdata   = data;
    s_csr_wstrb   = '1;
    s_csr_wvalid  = 1'b1;
    address_taken = 1'b0;
    data_taken    = 1'b0;
    while (!(address_taken && data_taken)) begin
      @(posedge clk);
      address_taken |= s_csr_awvalid && s_csr_awready;
      data_taken |= s_csr_wvalid && s_csr_wready;
      @(negedge clk);
      if (address_taken) s_csr_awvalid = 1'b0;
      if (data_taken) s_csr_wvalid = 1'b0;
    end
    do @(posedge clk); while (!s_csr_bvalid);
    response = s_csr_bresp;
  endtask

  // Masks with few bits set, so that searches hit often
  function automatic logic [KEY_W-1:0] sparse_mask();
    logic [KEY_W-1:0] mask;
    for (int word = 0; word < (KEY_W + 31) / 32; word++) begin
      mask[32*word+:32] = $urandom & $urandom & $urandom & $urandom & $urandom;
    end
    return mask;
  endfunction

  task automatic write_entry(input bank_t bank, input int unsigned index, input bit invalidate,
                             output logic [1:0] response);
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
    logic [1:0]       ignored;
    for (int word = 0; word < (KEY_W + 31) / 32; word++) value[32*word+:32] = $urandom;
    mask = sparse_mask();
    write_register(ADDR_ENTRY_INDEX, {15'd0, bank, 7'd0, 9'(index)}, ignored);
    for (int word = 0; word < 4; word++) begin
      write_register(ADDR_ENTRY_VALUE + 16'(4 * word), 32'(value >> (32 * word)), ignored);
      write_register(ADDR_ENTRY_MASK + 16'(4 * word), 32'(mask >> (32 * word)), ignored);
    end
    for (int word = 0; word < 3; word++) begin
      write_register(ADDR_ENTRY_ACTION + 16'(4 * word), $urandom, ignored);
    end
    write_register(ADDR_ENTRY_COMMAND, invalidate ? 32'd2 : 32'd1, response);
  endtask

  task automatic write_setting(input bank_t bank);
    logic [1:0] ignored;
    case ($urandom_range(2))
      0: write_register(ADDR_PROGRAM + BANK_STRIDE * bank, $urandom & 32'h0000_010F, ignored);
      1: write_register(ADDR_BUDGET + BANK_STRIDE * bank, $urandom_range(6, 2), ignored);
      default:
      write_register(ADDR_CLASS + BANK_STRIDE * bank + 16'(4 * $urandom_range(31)), $urandom,
                     ignored);
    endcase
  endtask

  // Software: both programs loaded, then swaps, entry updates and setting
  // writes at random. Budgets stay between 2 and 6 searches, so every
  // packet ends whatever its program does.
  int unsigned entry_writes;
  int unsigned entries_refused;

  initial begin
    logic [1:0] response;
    s_csr_awvalid = 1'b0;
    s_csr_wvalid  = 1'b0;
    s_csr_bready  = 1'b1;
    s_csr_awaddr  = '0;
    s_csr_wdata   = '0;
    s_csr_wstrb   = '0;
    entry_writes    = 0;
    entries_refused = 0;
    wait (rst_n);
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      write_register(ADDR_BUDGET + BANK_STRIDE * bank, $urandom_range(6, 2), response);
      write_register(ADDR_PROGRAM + BANK_STRIDE * bank, 32'(bank + 1), response);
      for (int index = 0; index < ENTRIES; index++) begin
        do write_entry(bank_t'(bank), index, 1'b0, response); while (response != 2'b00);
      end
    end
    while (running) begin
      case ($urandom_range(19))
        0, 1: write_register(ADDR_COMMAND, 32'(1) << COMMAND_SWAP, response);
        2, 3, 4, 5, 6, 7, 8, 9: begin
          write_entry(bank_t'($urandom_range(1)), $urandom_range(ENTRIES - 1),
                      ($urandom_range(3) == 0), response);
          entry_writes++;
          if (response != 2'b00) entries_refused++;
        end
        10, 11, 12: write_setting(bank_t'($urandom_range(1)));
        default: repeat ($urandom_range(20)) @(posedge clk);
      endcase
    end
  end

  // ===========================================================================
  // Packets, packet buffer and sinks
  // ===========================================================================

  bit traffic;

  always @(negedge clk) begin
    if (!rst_n) begin
      handoff_valid <= 1'b0;
    end else if (!handoff_valid && traffic && ($urandom_range(3) != 0)) begin
      handoff_t item;
      item                              = '0;
      item.packet.id                    = pkt_id_t'($urandom);
      item.packet.length                = len_t'($urandom_range(300, 60));
      item.packet.first_cell            = cell_t'($urandom);
      item.packet.arrival_time          = time_t'($urandom);
      item.packet.parse.flow_class      = flow_class_t'($urandom);
      item.packet.parse.l3_offset       = 14;
      item.packet.parse.l4_offset       = 34;
      item.packet.parse.payload_offset  = 54;
      item.packet.parse.sym_hash        = $urandom;
      item.has_flow                     = 1'($urandom);
      item.line                         = line_t'($urandom);
      item.flow.new_flow                = 1'($urandom);
      item.flow.program_number          = program_t'($urandom_range(3));
      item.flow.ctx.state               = state_t'($urandom);
      item.flow.ctx.channel             = channel_t'($urandom);
      item.flow.ctx.timeout             = 48'($urandom);
      handoff       <= item;
      handoff_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && handoff_valid && handoff_ready) handoff_valid <= 1'b0;
  end

  // Reads answered in order, a few cycles after they are taken
  typedef struct {
    longint due;
    logic [BEAT_W-1:0] data;
  } response_t;

  response_t responses[$];

  always @(negedge clk) begin
    read_ready    <= ($urandom_range(3) != 0);
    retire_ready  <= ($urandom_range(4) != 0);
    verdict_ready <= ($urandom_range(4) != 0);
    event_ready   <= ($urandom_range(4) != 0);
  end

  always @(posedge clk) begin
    read_data_valid <= 1'b0;
    if (rst_n && read_valid && read_ready) begin
      response_t item;
      item.due = cycle + longint'($urandom_range(READ_LATENCY_MAX, 2));
      if ((responses.size() != 0) && (item.due < responses[$].due)) item.due = responses[$].due;
      for (int word = 0; word < BEAT_W / 32; word++) item.data[32*word+:32] = $urandom;
      responses.push_back(item);
    end
    if ((responses.size() != 0) && (responses[0].due <= cycle)) begin
      response_t item;
      item = responses.pop_front();
      read_data_valid <= 1'b1;
      read_data       <= item.data;
    end
  end

  // ===========================================================================
  // Traffic seen
  // ===========================================================================

  int unsigned swaps_done;
  int unsigned swaps_with_old_thread;
  int unsigned flips_after_update;
  int unsigned unordered_updates;
  int unsigned ordered_updates;
  int unsigned old_bank_invalidates;
  int unsigned packets;
  int unsigned held_searches;
  int unsigned hits_checked [PROGRAM_BANKS];
  bit          old_thread_seen;
  bit          flip_delayed;
  bit          search_waited;
  bank_t       active_before;
  logic        done_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_before   <= 1'b0;
      done_before     <= 1'b0;
      old_thread_seen <= 1'b0;
      flip_delayed    <= 1'b0;
      search_waited   <= 1'b0;
    end else begin
      active_before <= active_bank;
      done_before   <= u_csr.swap_done_flag;
      if (u_csr.u_swap.pending_q && u_csr.u_swap.flip_wait_q && u_csr.entry_busy) begin
        flip_delayed <= 1'b1;
      end
      if (active_bank != active_before) begin
        if (flip_delayed) flips_after_update++;
        flip_delayed <= 1'b0;
      end
      for (int thread = 0; thread < NT; thread++) begin
        if (u_csr.u_swap.pending_q && !u_csr.u_swap.flip_wait_q && thread_busy[thread]
            && (thread_bank[thread] != active_bank)) begin
          old_thread_seen <= 1'b1;
        end
      end
      if (u_csr.swap_done_flag && !done_before) begin
        swaps_done++;
        if (old_thread_seen) swaps_with_old_thread++;
        old_thread_seen <= 1'b0;
      end
      if (update_valid && update_ready) begin
        if (update.ordered) ordered_updates++;
        else unordered_updates++;
        if (update.ordered && (update.bank != active_bank)) old_bank_invalidates++;
      end
      if (verdict_valid && verdict_ready) packets++;
      search_waited <= search_valid[0] && search_hold;
      if (search_waited && search_valid[0] && !search_hold) held_searches++;
      if (result_valid[0] && result_hit[0] && u_tcam.u_bank_tcam_sva.result_checked[0]) begin
        hits_checked[u_tcam.u_bank_tcam_sva.u_store.stage_bank_q[0][4]]++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    int unsigned waited;
    rst_n    = 1'b0;
    running  = 1'b1;
    traffic  = 1'b0;
    cycle    = 0;
    swaps_done            = 0;
    swaps_with_old_thread = 0;
    flips_after_update    = 0;
    unordered_updates     = 0;
    ordered_updates       = 0;
    old_bank_invalidates  = 0;
    packets               = 0;
    held_searches         = 0;
    hits_checked          = '{default: 0};
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    running = 1'b0;
    waited  = 0;
    while (((thread_busy != '0) || u_csr.swap_pending || u_csr.entry_busy || handoff_valid)
           && (waited < DRAIN_LIMIT)) begin
      @(posedge clk);
      waited++;
    end
    $display("packets %0d, swaps done %0d (%0d with a thread on the old bank after the flip)",
             packets, swaps_done, swaps_with_old_thread);
    $display("flips after an update %0d, updates ordered %0d (%0d of the old bank), unordered %0d",
             flips_after_update, ordered_updates, old_bank_invalidates, unordered_updates);
    $display("entry commands %0d, %0d refused, checked hits bank 0 %0d, bank 1 %0d",
             entry_writes, entries_refused, hits_checked[0], hits_checked[1]);
    $display("searches sent after waiting under the hold %0d", held_searches);
    if (waited >= DRAIN_LIMIT) begin
      $display("FAIL: threads, swap or update still busy after the drain");
    end else if ((swaps_with_old_thread == 0) || (flips_after_update == 0)
                 || (unordered_updates == 0) || (old_bank_invalidates == 0)
                 || (hits_checked[0] == 0) || (hits_checked[1] == 0) || (held_searches == 0)) begin
      $display("FAIL: traffic did not reach every case of the properties");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_engine jm_bank_engine_sva #(.CFG(CFG)) u_bank_engine_sva (.*);
bind jm_csr jm_bank_csr_sva #(.CFG(CFG)) u_bank_csr_sva (.*);
bind jm_tcam jm_bank_tcam_sva #(.CFG(CFG)) u_bank_tcam_sva (.*);
