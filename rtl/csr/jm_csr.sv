// =============================================================================
// jm_csr.sv : AXI4-Lite registers, program load and statistics
// =============================================================================

module jm_csr
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG      = JM_CFG_FULL,
    parameter type     update_t = entry_update_t
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic                    s_csr_awvalid,
    output logic                    s_csr_awready,
    input  logic [  CSR_DATA_W-1:0] s_csr_wdata,
    input  logic [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input  logic                    s_csr_wvalid,
    output logic                    s_csr_wready,
    output logic [             1:0] s_csr_bresp,
    output logic                    s_csr_bvalid,
    input  logic                    s_csr_bready,
    input  logic [  CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic                    s_csr_arvalid,
    output logic                    s_csr_arready,
    output logic [  CSR_DATA_W-1:0] s_csr_rdata,
    output logic [             1:0] s_csr_rresp,
    output logic                    s_csr_rvalid,
    input  logic                    s_csr_rready,

    // Configuration
    output block_cfg_t                                                 cfg,
    output class_start_t [     PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start,
    output program_cfg_t [     PROGRAM_BANKS-1:0]                      programs,
    output reg_t         [NUM_SHARED_GLOBALS-1:0]                      shared_globals,
    output time_t                                                      block_time,

    // Program banks
    output bank_t                                              active_bank,
    input  bank_t [                       CFG.num_engines-1:0] engine_bank,
    input  logic  [CFG.num_engines*CFG.threads_per_engine-1:0] thread_busy,
    input  bank_t [CFG.num_engines*CFG.threads_per_engine-1:0] thread_bank,

    // Program store
    output logic    update_valid,
    input  logic    update_ready,
    output update_t update,
    input  logic    update_done,
    output logic    barrier_request,
    input  logic    barrier_busy,
    input  logic    barrier_done,

    // Flow table commands
    output logic table_clear,
    output logic cache_flush,
    input  logic clear_busy,
    input  logic clear_done,
    input  logic flush_busy,
    input  logic flush_done,

    // Quiet units: no packet ID out, no scanner visit or memory request
    input logic ingress_idle,
    input logic flow_idle,

    // Capture rings
    output ring_cfg_t    [CFG.num_rings-1:0] ring_cfg,
    input  ring_status_t [CFG.num_rings-1:0] ring_status,
    input  logic         [CFG.num_rings-1:0] ring_irq,
    output logic         [CFG.num_rings-1:0] ring_irq_clear,

    // Statistics events
    input port_stats_t   [  CFG.num_ports-1:0] port_stats,
    input engine_stats_t [CFG.num_engines-1:0] engine_stats,
    input slice_stats_t  [ CFG.num_slices-1:0] slice_stats,
    input ring_stats_t   [  CFG.num_rings-1:0] ring_stats,
    input misc_stats_t                         misc_stats,
    input logic                                flow_bus_error,
    input logic                                host_bus_error,

    // Block interrupt
    output logic irq_block
);

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned DATA_W = CSR_DATA_W;
  localparam int unsigned STRB_W = CSR_DATA_W / 8;

  typedef logic [CSR_ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_STATUS = 16'h0008;
  localparam addr_t ADDR_COMMAND = 16'h000C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0010;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0014;
  localparam addr_t ADDR_ENTRY_COMMAND = 16'h0230;
  localparam addr_t ADDR_RING = 16'h1000;

  localparam word_t BLOCK_ID = 32'h4A4D_0100;
  localparam word_t IRQ_BITS = 32'h0000_03FF;

  localparam int unsigned RING_BYTES = 64;

  // Status, command and interrupt bits
  localparam int unsigned STATUS_READY = 0;
  localparam int unsigned STATUS_CLEAR_DONE = 1;
  localparam int unsigned STATUS_FLUSH_DONE = 2;
  localparam int unsigned STATUS_BARRIER_DONE = 3;
  localparam int unsigned STATUS_ENTRY_BUSY = 4;
  localparam int unsigned STATUS_CLEAR_BUSY = 5;
  localparam int unsigned STATUS_FLUSH_BUSY = 6;
  localparam int unsigned STATUS_SWAP_PENDING = 7;
  localparam int unsigned STATUS_SWAP_DONE = 8;
  localparam int unsigned STATUS_ACTIVE_BANK = 9;
  localparam int unsigned COMMAND_CLEAR = 0;
  localparam int unsigned COMMAND_FLUSH = 1;
  localparam int unsigned COMMAND_BARRIER = 2;
  localparam int unsigned COMMAND_SWAP = 3;
  localparam int unsigned ENTRY_WRITE_BIT = 0;
  localparam int unsigned ENTRY_INVALIDATE_BIT = 1;
  localparam int unsigned IRQ_W = 10;

  function automatic logic in_range(addr_t addr, addr_t base, int unsigned bytes);
    return (addr >= base) && (32'(addr) < 32'(base) + bytes);
  endfunction

  // Misaligned addresses are refused before any of these decodes is used
  function automatic logic same_word(addr_t addr, addr_t base);
    return addr == base;
  endfunction


  // ===========================================================================
  // AXI4-Lite channels
  // ===========================================================================

  addr_t              aw_addr;
  word_t              w_data;
  logic  [STRB_W-1:0] w_strb;
  addr_t              ar_addr;
  logic               write_fire;
  logic               read_fire;
  logic               write_error;
  word_t              read_data;
  logic               read_error;

  jm_csr_bus u_bus (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_csr_awaddr (s_csr_awaddr),
      .s_csr_awvalid(s_csr_awvalid),
      .s_csr_awready(s_csr_awready),
      .s_csr_wdata  (s_csr_wdata),
      .s_csr_wstrb  (s_csr_wstrb),
      .s_csr_wvalid (s_csr_wvalid),
      .s_csr_wready (s_csr_wready),
      .s_csr_bresp  (s_csr_bresp),
      .s_csr_bvalid (s_csr_bvalid),
      .s_csr_bready (s_csr_bready),
      .s_csr_araddr (s_csr_araddr),
      .s_csr_arvalid(s_csr_arvalid),
      .s_csr_arready(s_csr_arready),
      .s_csr_rdata  (s_csr_rdata),
      .s_csr_rresp  (s_csr_rresp),
      .s_csr_rvalid (s_csr_rvalid),
      .s_csr_rready (s_csr_rready),
      .write_fire   (write_fire),
      .write_addr   (aw_addr),
      .write_data   (w_data),
      .write_strb   (w_strb),
      .write_error  (write_error),
      .read_fire    (read_fire),
      .read_addr    (ar_addr),
      .read_data    (read_data),
      .read_error   (read_error)
  );

  // ===========================================================================
  // Registers
  // ===========================================================================

  word_t irq_status_q;
  word_t irq_enable_q;

  logic clear_done_flag;
  logic flush_done_flag;
  logic barrier_done_flag;
  logic entry_busy;
  logic irq_block_q;
  logic [NR-1:0] ring_idle_q;

  word_t write_mask;
  word_t write_ones;
  logic ring_write_hit;
  logic [RING_W-1:0] write_ring;
  logic [NR-1:0] ring_write_error;
  logic [NR-1:0] ring_rejected_event;
  logic [NR-1:0][DATA_W-1:0] ring_read_data;
  logic [NR-1:0] ring_read_error;
  logic write_done;
  logic entry_command;
  logic entry_write;
  logic [IRQ_W-1:0] irq_events;
  logic [NR-1:0] ring_idle;
  time_t time_now;
  word_t time_increment;
  logic time_load;
  time_t time_load_value;
  entry_update_t staged_update;
  tcam_entry_t staged_entry;
  action_t staged_action;
  logic counter_write_hit;
  logic read_only_write;
  logic block_ready;
  logic [1:0] enable_history_q;
  logic units_quiet_q;
  logic aligned_write;
  logic table_locked;
  logic register_write_hit;
  logic register_write_error;
  logic register_read_hit;
  word_t register_read_data;
  logic counter_read_hit;
  word_t counter_data;
  logic program_write_hit;
  bank_t program_write_bank;
  logic program_write_budget;
  logic program_read_hit;
  word_t program_read_data;
  bank_t entry_bank;
  logic [ENTRY_W-1:0] entry_index;
  logic entry_ordered;
  logic entry_bank_refused;
  logic program_bank_refused;
  logic swap_rejected;
  logic bank_rejected;
  logic swap_pending;
  logic swap_done_flag;
  logic swap_done_event;

  for (genvar byte_index = 0; byte_index < STRB_W; byte_index++) begin : g_mask
    assign write_mask[8*byte_index+:8] = {8{w_strb[byte_index]}};
  end

  assign write_ones = w_data & write_mask;
  assign write_done = write_fire && !write_error;

  assign entry_command = (write_ones[ENTRY_WRITE_BIT] || write_ones[ENTRY_INVALIDATE_BIT]);
  assign entry_write = write_done && same_word(aw_addr, ADDR_ENTRY_COMMAND) && entry_command;

  // Write decode
  // The units report their quiet state a cycle late, and a frame or a
  // scanner visit can start up to two cycles after ENABLE falls. READY
  // therefore waits until ENABLE has been 0 for three cycles, so that no work
  // can start that the quiet state does not show yet.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_history_q <= '0;
      units_quiet_q    <= 1'b1;
    end else begin
      enable_history_q <= {enable_history_q[0], cfg.enable};
      units_quiet_q    <= ingress_idle && flow_idle;
    end
  end

  assign block_ready = !cfg.enable && (enable_history_q == '0) && units_quiet_q && !clear_busy
      && !flush_busy;
  assign read_only_write = (aw_addr == ADDR_ID) || (aw_addr == ADDR_STATUS) || counter_write_hit;
  assign table_locked = !block_ready || clear_busy || flush_busy;
  assign aligned_write = (aw_addr[1:0] == 2'b00);

  always_comb begin
    ring_write_hit = in_range(aw_addr, ADDR_RING, RING_BYTES * NR);
    write_ring     = aw_addr[6+:RING_W];
    write_error    = 1'b0;
    if (!aligned_write) begin
      write_error = 1'b1;
    end else if (ring_write_hit) begin
      for (int unsigned ring = 0; ring < NR; ring++) begin
        if (write_ring == RING_W'(ring)) write_error = ring_write_error[ring];
      end
    end else if (read_only_write) begin
      write_error = 1'b1;
    end else if (register_write_hit) begin
      write_error = register_write_error;
    end else if (same_word(aw_addr, ADDR_COMMAND)) begin
      write_error = (write_ones[COMMAND_CLEAR] && !block_ready)
                  || (write_ones[COMMAND_CLEAR] && write_ones[COMMAND_FLUSH])
                  || ((write_ones[COMMAND_CLEAR] || write_ones[COMMAND_FLUSH])
                      && (clear_busy || flush_busy));
    end else if (same_word(aw_addr, ADDR_ENTRY_COMMAND)) begin
      write_error = entry_command && (entry_busy
                  || (write_ones[ENTRY_WRITE_BIT] && write_ones[ENTRY_INVALIDATE_BIT])
                  || (32'(entry_index) >= CFG.tcam_entries)
                  || entry_bank_refused);
    end else if (program_write_hit) begin
      write_error = program_bank_refused;
    end else begin
      write_error = !same_word(aw_addr, ADDR_IRQ_STATUS) && !same_word(aw_addr, ADDR_IRQ_ENABLE);
    end
  end

  jm_csr_registers u_registers (
      .clk            (clk),
      .rst_n          (rst_n),
      .aw_addr        (aw_addr),
      .table_locked   (table_locked),
      .clear_busy     (clear_busy),
      .write_hit      (register_write_hit),
      .write_error    (register_write_error),
      .write_fire     (write_fire),
      .write_done     (write_done),
      .write_data     (w_data),
      .write_mask     (write_mask),
      .ar_addr        (ar_addr),
      .read_fire      (read_fire),
      .read_hit       (register_read_hit),
      .read_data      (register_read_data),
      .time_increment (time_increment),
      .time_load      (time_load),
      .time_load_value(time_load_value),
      .time_now       (time_now),
      .entry_bank     (entry_bank),
      .entry_index    (entry_index),
      .staged_entry   (staged_entry),
      .staged_action  (staged_action),
      .cfg            (cfg),
      .shared_globals (shared_globals)
  );

  // ===========================================================================
  // Program banks
  // ===========================================================================

  jm_csr_programs #(
      .CFG(CFG)
  ) u_programs (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_addr  (aw_addr),
      .write_hit   (program_write_hit),
      .write_bank  (program_write_bank),
      .write_budget(program_write_budget),
      .write       (write_done),
      .write_data  (w_data),
      .write_mask  (write_mask),
      .read_addr   (ar_addr),
      .read_hit    (program_read_hit),
      .read_data   (program_read_data),
      .programs    (programs),
      .class_start (class_start)
  );

  jm_csr_swap #(
      .CFG(CFG)
  ) u_swap (
      .clk                (clk),
      .rst_n              (rst_n),
      .write_fire         (write_fire && aligned_write),
      .command_swap       (same_word(aw_addr, ADDR_COMMAND) && write_ones[COMMAND_SWAP]),
      .command_refused    (write_error),
      .entry_command      (same_word(aw_addr, ADDR_ENTRY_COMMAND)),
      .entry_write_op     (write_ones[ENTRY_WRITE_BIT]),
      .entry_bank         (entry_bank),
      .bank_register      (program_write_hit && !program_write_budget),
      .register_bank      (program_write_bank),
      .entry_ordered      (entry_ordered),
      .entry_refused      (entry_bank_refused),
      .register_refused   (program_bank_refused),
      .entry_busy         (entry_busy),
      .entry_start        (entry_write),
      .engine_bank        (engine_bank),
      .thread_busy        (thread_busy),
      .thread_bank        (thread_bank),
      .active_bank        (active_bank),
      .swap_pending       (swap_pending),
      .swap_done_flag     (swap_done_flag),
      .swap_done_event    (swap_done_event),
      .swap_rejected_event(swap_rejected),
      .bank_rejected_event(bank_rejected)
  );

  // ===========================================================================
  // Block time
  // ===========================================================================

  jm_csr_time u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .increment (time_increment),
      .load      (time_load),
      .load_value(time_load_value),
      .block_time(time_now)
  );

  // ===========================================================================
  // Commands, program store and status
  // ===========================================================================

  assign staged_update = '{
          op: write_ones[ENTRY_WRITE_BIT] ? ENTRY_WRITE : ENTRY_INVALIDATE,
          bank: entry_bank,
          ordered: entry_ordered,
          index: entry_index,
          entry: staged_entry,
          action: staged_action
      };

  jm_csr_command #(
      .update_t(update_t)
  ) u_command (
      .clk              (clk),
      .rst_n            (rst_n),
      .command_write    (write_done && same_word(aw_addr, ADDR_COMMAND)),
      .command_clear    (write_ones[COMMAND_CLEAR]),
      .command_flush    (write_ones[COMMAND_FLUSH]),
      .command_barrier  (write_ones[COMMAND_BARRIER]),
      .entry_write      (entry_write),
      .staged_update    (staged_update),
      .table_clear      (table_clear),
      .cache_flush      (cache_flush),
      .barrier_request  (barrier_request),
      .clear_done       (clear_done),
      .flush_done       (flush_done),
      .barrier_done     (barrier_done),
      .update_valid     (update_valid),
      .update_ready     (update_ready),
      .update           (update),
      .update_done      (update_done),
      .clear_done_flag  (clear_done_flag),
      .flush_done_flag  (flush_done_flag),
      .barrier_done_flag(barrier_done_flag),
      .entry_busy       (entry_busy)
  );

  // ===========================================================================
  // Interrupts
  // ===========================================================================

  for (genvar ring = 0; ring < NR; ring++) begin : g_idle
    assign ring_idle[ring] = ring_status[ring].idle;
  end

  assign irq_events = {
    bank_rejected,
    swap_rejected,
    swap_done_event,
    |(ring_idle & ~ring_idle_q),
    |ring_rejected_event,
    host_bus_error,
    flow_bus_error,
    barrier_done,
    flush_done,
    clear_done
  };

  // A new event wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_block_q  <= 1'b0;
      ring_idle_q  <= '1;
    end else begin
      if (write_done && same_word(aw_addr, ADDR_IRQ_STATUS)) begin
        irq_status_q <= ((irq_status_q & ~write_ones) | DATA_W'(irq_events)) & IRQ_BITS;
      end else begin
        irq_status_q <= irq_status_q | DATA_W'(irq_events);
      end
      if (write_done && same_word(aw_addr, ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= ((irq_enable_q & ~write_mask) | write_ones) & IRQ_BITS;
      end
      irq_block_q <= |(irq_status_q & irq_enable_q);
      ring_idle_q <= ring_idle;
    end
  end

  // ===========================================================================
  // Capture rings
  // ===========================================================================

  for (genvar ring = 0; ring < NR; ring++) begin : g_ring
    jm_csr_ring u_ring (
        .clk(clk),
        .rst_n(rst_n),
        .write(write_fire && ring_write_hit && aligned_write && (write_ring == RING_W'(ring))),
        .write_word(aw_addr[5:2]),
        .write_data(w_data),
        .write_mask(write_mask),
        .write_error(ring_write_error[ring]),
        .read_word(ar_addr[5:2]),
        .read_data(ring_read_data[ring]),
        .read_error(ring_read_error[ring]),
        .cfg(ring_cfg[ring]),
        .status(ring_status[ring]),
        .irq_pending(ring_irq[ring]),
        .irq_clear(ring_irq_clear[ring]),
        .rejected_event(ring_rejected_event[ring])
    );
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  jm_csr_counters #(
      .CFG(CFG)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .port_stats     (port_stats),
      .engine_stats   (engine_stats),
      .slice_stats    (slice_stats),
      .ring_stats     (ring_stats),
      .misc_stats     (misc_stats),
      .config_rejected(|ring_rejected_event),
      .write_addr     (aw_addr),
      .write_hit      (counter_write_hit),
      .read_addr      (ar_addr),
      .read_hit       (counter_read_hit),
      .read_data      (counter_data)
  );

  // ===========================================================================
  // Read
  // ===========================================================================

  logic [RING_W-1:0] read_ring;
  word_t status_word;

  always_comb begin
    status_word                      = '0;
    status_word[STATUS_READY]        = block_ready;
    status_word[STATUS_CLEAR_DONE]   = clear_done_flag;
    status_word[STATUS_FLUSH_DONE]   = flush_done_flag;
    status_word[STATUS_BARRIER_DONE] = barrier_done_flag;
    status_word[STATUS_ENTRY_BUSY]   = entry_busy;
    status_word[STATUS_CLEAR_BUSY]   = clear_busy;
    status_word[STATUS_FLUSH_BUSY]   = flush_busy;
    status_word[STATUS_SWAP_PENDING] = swap_pending;
    status_word[STATUS_SWAP_DONE]    = swap_done_flag;
    status_word[STATUS_ACTIVE_BANK]  = active_bank;
  end

  always_comb begin
    read_ring  = ar_addr[6+:RING_W];
    read_data  = '0;
    read_error = 1'b0;
    if (ar_addr[1:0] != 2'b00) begin
      read_error = 1'b1;
    end else if (in_range(ar_addr, ADDR_RING, RING_BYTES * NR)) begin
      for (int unsigned ring = 0; ring < NR; ring++) begin
        if (read_ring == RING_W'(ring)) begin
          read_data  = ring_read_data[ring];
          read_error = ring_read_error[ring];
        end
      end
    end else if (counter_read_hit) begin
      read_data = counter_data;
    end else if (program_read_hit) begin
      read_data = program_read_data;
    end else if (register_read_hit) begin
      read_data = register_read_data;
    end else begin
      case (ar_addr[CSR_ADDR_W-1:2])
        ADDR_ID[CSR_ADDR_W-1:2]: read_data = BLOCK_ID;
        ADDR_STATUS[CSR_ADDR_W-1:2]: read_data = status_word;
        ADDR_COMMAND[CSR_ADDR_W-1:2]: read_data = '0;
        ADDR_IRQ_STATUS[CSR_ADDR_W-1:2]: read_data = irq_status_q;
        ADDR_IRQ_ENABLE[CSR_ADDR_W-1:2]: read_data = irq_enable_q;
        ADDR_ENTRY_COMMAND[CSR_ADDR_W-1:2]: read_data = '0;
        default: read_error = 1'b1;
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign block_time = time_now;
  assign irq_block  = irq_block_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  time_load_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) time_load |-> !write_error)
  else $error("%m: time loaded by a refused write");

  clear_only_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) table_clear |-> !$past(cfg.enable))
  else $error("%m: table clear while enabled");
`endif

endmodule
