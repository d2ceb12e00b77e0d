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
  localparam int unsigned NG = NUM_SHARED_GLOBALS;
  localparam int unsigned DATA_W = CSR_DATA_W;
  localparam int unsigned STRB_W = CSR_DATA_W / 8;

  typedef logic [CSR_ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;

  typedef struct packed {
    word_t mask;
    word_t ones;
  } write_bits_t;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam addr_t ADDR_ID = 16'h0000;
  localparam addr_t ADDR_CTRL = 16'h0004;
  localparam addr_t ADDR_STATUS = 16'h0008;
  localparam addr_t ADDR_COMMAND = 16'h000C;
  localparam addr_t ADDR_IRQ_STATUS = 16'h0010;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h0014;
  localparam addr_t ADDR_RING_SELECT = 16'h001C;
  localparam addr_t ADDR_SCAN_INTERVAL = 16'h0020;
  localparam addr_t ADDR_BLOCK_IDLE = 16'h0024;
  localparam addr_t ADDR_TIMEOUT_LO = 16'h0028;
  localparam addr_t ADDR_TIMEOUT_HI = 16'h002C;
  localparam addr_t ADDR_TIME_INCREMENT = 16'h0030;
  localparam addr_t ADDR_TIME_LO = 16'h0034;
  localparam addr_t ADDR_TIME_HI = 16'h0038;
  localparam addr_t ADDR_TABLE_BASE_LO = 16'h0040;
  localparam addr_t ADDR_TABLE_BASE_HI = 16'h0044;
  localparam addr_t ADDR_TABLE_SIZE = 16'h0048;
  localparam addr_t ADDR_GLOBAL = 16'h0110;
  localparam addr_t ADDR_ENTRY_INDEX = 16'h0200;
  localparam addr_t ADDR_ENTRY_VALUE = 16'h0204;
  localparam addr_t ADDR_ENTRY_MASK = 16'h0214;
  localparam addr_t ADDR_ENTRY_ACTION = 16'h0224;
  localparam addr_t ADDR_ENTRY_COMMAND = 16'h0230;
  localparam addr_t ADDR_RING = 16'h1000;

  localparam word_t BLOCK_ID = 32'h4A4D_0100;
  localparam word_t TIME_INCREMENT_RESET = 32'h0215_5555;
  localparam word_t TABLE_SIZE_RESET = 32'd16;
  localparam logic [4:0] TABLE_SIZE_MIN = 5'd16;
  localparam logic [4:0] TABLE_SIZE_MAX = 5'd22;

  // Writable bits
  localparam word_t CTRL_BITS = 32'h0000_0001;
  localparam word_t TABLE_BASE_LO_BITS = 32'hFFFF_FF00;
  localparam word_t IRQ_BITS = 32'h0000_03FF;
  localparam word_t RING_SELECT_BITS = 32'h0000_0F0F;
  localparam word_t TIMEOUT_HI_BITS = 32'h0000_FFFF;
  localparam word_t ENTRY_INDEX_BITS = 32'h0001_01FF;
  localparam word_t ENTRY_TOP_BITS = 32'h0000_FFFF;

  localparam int unsigned RING_BYTES = 64;
  localparam int unsigned ENTRY_STAGING_BYTES = 48;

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
  localparam int unsigned ENTRY_INDEX_BANK = 16;
  localparam int unsigned IRQ_W = 10;

  function automatic logic in_range(addr_t addr, addr_t base, int unsigned bytes);
    return (addr >= base) && (32'(addr) < 32'(base) + bytes);
  endfunction

  // Misaligned addresses are refused before any of these decodes is used
  function automatic logic same_word(addr_t addr, addr_t base);
    return addr == base;
  endfunction

  // Registers that a write changes without further checks
  function automatic logic plain_register(addr_t addr);
    case (addr)
      ADDR_CTRL, ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE, ADDR_RING_SELECT, ADDR_SCAN_INTERVAL,
      ADDR_BLOCK_IDLE, ADDR_TIMEOUT_LO, ADDR_TIMEOUT_HI, ADDR_TIME_INCREMENT, ADDR_TIME_LO,
      ADDR_TIME_HI, ADDR_TABLE_BASE_LO, ADDR_TABLE_BASE_HI:
      return 1'b1;
      default:
      return in_range(
          addr, ADDR_GLOBAL, 4 * NG
      ) || in_range(
          addr, ADDR_ENTRY_INDEX, ENTRY_STAGING_BYTES
      );
    endcase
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

  word_t ctrl_q;
  word_t irq_status_q;
  word_t irq_enable_q;
  word_t ring_select_q;
  word_t scan_interval_q;
  word_t block_idle_q;
  word_t timeout_low_q;
  word_t timeout_high_q;
  word_t time_increment_q;
  word_t time_low_stage_q;
  word_t time_high_shadow_q;
  word_t table_base_low_q;
  word_t table_base_high_q;
  word_t table_size_q;
  word_t entry_index_q;
  word_t [NG-1:0] global_q;
  word_t [3:0] entry_value_q;
  word_t [3:0] entry_mask_q;
  word_t [2:0] entry_action_q;

  logic clear_done_flag;
  logic flush_done_flag;
  logic barrier_done_flag;
  logic entry_busy;
  logic irq_block_q;
  logic [NR-1:0] ring_idle_q;

  word_t write_mask;
  word_t write_ones;
  word_t table_size_merged;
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
  logic time_load;
  entry_update_t staged_update;
  logic counter_write_hit;
  write_bits_t write_bits;
  logic read_only_write;
  logic block_ready;
  logic [1:0] enable_history_q;
  logic units_quiet_q;
  logic aligned_write;
  logic table_locked;
  word_t ctrl_merged;
  logic counter_read_hit;
  word_t counter_data;
  logic program_write_hit;
  bank_t program_write_bank;
  logic program_write_budget;
  logic program_read_hit;
  word_t program_read_data;
  bank_t entry_bank;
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
  assign write_bits = '{mask: write_mask, ones: write_ones};
  assign write_done = write_fire && !write_error;

  function automatic word_t merge(word_t old_value, word_t writable, write_bits_t bits);
    return ((old_value & ~bits.mask) | bits.ones) & writable;
  endfunction

  assign table_size_merged = merge(table_size_q, '1, write_bits);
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
      enable_history_q <= {enable_history_q[0], ctrl_q[0]};
      units_quiet_q    <= ingress_idle && flow_idle;
    end
  end

  assign block_ready = !ctrl_q[0] && (enable_history_q == '0) && units_quiet_q && !clear_busy
      && !flush_busy;
  assign ctrl_merged = merge(ctrl_q, CTRL_BITS, write_bits);
  assign read_only_write = (aw_addr == ADDR_ID) || (aw_addr == ADDR_STATUS) || counter_write_hit;
  assign table_locked = !block_ready || clear_busy || flush_busy;
  assign aligned_write = (aw_addr[1:0] == 2'b00);

  assign entry_bank = entry_index_q[ENTRY_INDEX_BANK];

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
    end else if (same_word(aw_addr, ADDR_CTRL)) begin
      write_error = ctrl_merged[0] && clear_busy;
    end else if (same_word(aw_addr, ADDR_COMMAND)) begin
      write_error = (write_ones[COMMAND_CLEAR] && !block_ready)
                  || (write_ones[COMMAND_CLEAR] && write_ones[COMMAND_FLUSH])
                  || ((write_ones[COMMAND_CLEAR] || write_ones[COMMAND_FLUSH])
                      && (clear_busy || flush_busy));
    end else if (same_word(aw_addr, ADDR_TABLE_SIZE)) begin
      write_error = table_locked || (table_size_merged > 32'(TABLE_SIZE_MAX))
                  || (table_size_merged < 32'(TABLE_SIZE_MIN));
    end else if (same_word(
            aw_addr, ADDR_TABLE_BASE_LO
        ) || same_word(
            aw_addr, ADDR_TABLE_BASE_HI
        )) begin
      write_error = table_locked;
    end else if (same_word(aw_addr, ADDR_ENTRY_COMMAND)) begin
      write_error = entry_command && (entry_busy
                  || (write_ones[ENTRY_WRITE_BIT] && write_ones[ENTRY_INVALIDATE_BIT])
                  || (32'(entry_index_q[ENTRY_W-1:0]) >= CFG.tcam_entries)
                  || entry_bank_refused);
    end else if (program_write_hit) begin
      write_error = program_bank_refused;
    end else begin
      write_error = !plain_register(aw_addr);
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q            <= '0;
      irq_enable_q      <= '0;
      ring_select_q     <= '0;
      scan_interval_q   <= '0;
      block_idle_q      <= '0;
      timeout_low_q     <= '0;
      timeout_high_q    <= '0;
      time_increment_q  <= TIME_INCREMENT_RESET;
      time_low_stage_q  <= '0;
      table_base_low_q  <= '0;
      table_base_high_q <= '0;
      table_size_q      <= TABLE_SIZE_RESET;
      entry_index_q     <= '0;
      global_q          <= '0;
      entry_value_q     <= '0;
      entry_mask_q      <= '0;
      entry_action_q    <= '0;
    end else if (write_done) begin
      if (same_word(aw_addr, ADDR_CTRL)) ctrl_q <= ctrl_merged;
      if (same_word(aw_addr, ADDR_IRQ_ENABLE))
        irq_enable_q <= merge(irq_enable_q, IRQ_BITS, write_bits);
      if (same_word(aw_addr, ADDR_RING_SELECT)) begin
        ring_select_q <= merge(ring_select_q, RING_SELECT_BITS, write_bits);
      end
      if (same_word(aw_addr, ADDR_SCAN_INTERVAL))
        scan_interval_q <= merge(scan_interval_q, '1, write_bits);
      if (same_word(aw_addr, ADDR_BLOCK_IDLE)) block_idle_q <= merge(block_idle_q, '1, write_bits);
      if (same_word(aw_addr, ADDR_TIMEOUT_LO))
        timeout_low_q <= merge(timeout_low_q, '1, write_bits);
      if (same_word(aw_addr, ADDR_TIMEOUT_HI)) begin
        timeout_high_q <= merge(timeout_high_q, TIMEOUT_HI_BITS, write_bits);
      end
      if (same_word(aw_addr, ADDR_TIME_INCREMENT)) begin
        time_increment_q <= merge(time_increment_q, '1, write_bits);
      end
      if (same_word(aw_addr, ADDR_TIME_LO))
        time_low_stage_q <= merge(time_low_stage_q, '1, write_bits);
      if (same_word(aw_addr, ADDR_TABLE_BASE_LO)) begin
        table_base_low_q <= merge(table_base_low_q, TABLE_BASE_LO_BITS, write_bits);
      end
      if (same_word(aw_addr, ADDR_TABLE_BASE_HI)) begin
        table_base_high_q <= merge(table_base_high_q, '1, write_bits);
      end
      if (same_word(aw_addr, ADDR_TABLE_SIZE)) table_size_q <= table_size_merged;
      if (same_word(aw_addr, ADDR_ENTRY_INDEX)) begin
        entry_index_q <= merge(entry_index_q, ENTRY_INDEX_BITS, write_bits);
      end
      for (int unsigned index = 0; index < NG; index++) begin
        if (same_word(aw_addr, ADDR_GLOBAL + addr_t'(4 * index))) begin
          global_q[index] <= merge(global_q[index], '1, write_bits);
        end
      end
      for (int unsigned index = 0; index < 4; index++) begin
        if (same_word(aw_addr, ADDR_ENTRY_VALUE + addr_t'(4 * index))) begin
          entry_value_q[index] <=
              merge(entry_value_q[index], (index == 3) ? ENTRY_TOP_BITS : '1, write_bits);
        end
        if (same_word(aw_addr, ADDR_ENTRY_MASK + addr_t'(4 * index))) begin
          entry_mask_q[index] <=
              merge(entry_mask_q[index], (index == 3) ? ENTRY_TOP_BITS : '1, write_bits);
        end
      end
      for (int unsigned index = 0; index < 3; index++) begin
        if (same_word(aw_addr, ADDR_ENTRY_ACTION + addr_t'(4 * index))) begin
          entry_action_q[index] <= merge(entry_action_q[index], '1, write_bits);
        end
      end
    end
  end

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

  // Bytes of TIME_HI that the write leaves out come from the running time.
  // A TIME_HI write is never refused, so the load leaves the write checks off
  // its path into the time counter.
  assign time_load = write_fire && same_word(aw_addr, ADDR_TIME_HI);

  jm_csr_time u_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .increment (time_increment_q),
      .load      (time_load),
      .load_value({merge(time_now[TIME_W-1:32], '1, write_bits), time_low_stage_q}),
      .block_time(time_now)
  );

  // ===========================================================================
  // Commands, program store and status
  // ===========================================================================

  assign staged_update = '{
          op: write_ones[ENTRY_WRITE_BIT] ? ENTRY_WRITE : ENTRY_INVALIDATE,
          bank: entry_bank,
          ordered: entry_ordered,
          index: entry_index_q[ENTRY_W-1:0],
          entry: '{
              value: {
                entry_value_q[3][15:0], entry_value_q[2], entry_value_q[1], entry_value_q[0]
              },
              mask: {entry_mask_q[3][15:0], entry_mask_q[2], entry_mask_q[1], entry_mask_q[0]}
          },
          action: {entry_action_q[2], entry_action_q[1], entry_action_q[0]}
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
      irq_block_q  <= 1'b0;
      ring_idle_q  <= '1;
    end else begin
      if (write_done && same_word(aw_addr, ADDR_IRQ_STATUS)) begin
        irq_status_q <= ((irq_status_q & ~write_ones) | DATA_W'(irq_events)) & IRQ_BITS;
      end else begin
        irq_status_q <= irq_status_q | DATA_W'(irq_events);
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
    end else if (in_range(ar_addr, ADDR_GLOBAL, 4 * NG)) begin
      for (int unsigned index = 0; index < NG; index++) begin
        if (ar_addr == ADDR_GLOBAL + addr_t'(4 * index)) read_data = global_q[index];
      end
    end else begin
      case (ar_addr[CSR_ADDR_W-1:2])
        ADDR_ID[CSR_ADDR_W-1:2]: read_data = BLOCK_ID;
        ADDR_CTRL[CSR_ADDR_W-1:2]: read_data = ctrl_q;
        ADDR_STATUS[CSR_ADDR_W-1:2]: read_data = status_word;
        ADDR_COMMAND[CSR_ADDR_W-1:2]: read_data = '0;
        ADDR_IRQ_STATUS[CSR_ADDR_W-1:2]: read_data = irq_status_q;
        ADDR_IRQ_ENABLE[CSR_ADDR_W-1:2]: read_data = irq_enable_q;
        ADDR_RING_SELECT[CSR_ADDR_W-1:2]: read_data = ring_select_q;
        ADDR_SCAN_INTERVAL[CSR_ADDR_W-1:2]: read_data = scan_interval_q;
        ADDR_BLOCK_IDLE[CSR_ADDR_W-1:2]: read_data = block_idle_q;
        ADDR_TIMEOUT_LO[CSR_ADDR_W-1:2]: read_data = timeout_low_q;
        ADDR_TIMEOUT_HI[CSR_ADDR_W-1:2]: read_data = timeout_high_q;
        ADDR_TIME_INCREMENT[CSR_ADDR_W-1:2]: read_data = time_increment_q;
        ADDR_TIME_LO[CSR_ADDR_W-1:2]: read_data = time_now[31:0];
        ADDR_TIME_HI[CSR_ADDR_W-1:2]: read_data = time_high_shadow_q;
        ADDR_TABLE_BASE_LO[CSR_ADDR_W-1:2]: read_data = table_base_low_q;
        ADDR_TABLE_BASE_HI[CSR_ADDR_W-1:2]: read_data = table_base_high_q;
        ADDR_TABLE_SIZE[CSR_ADDR_W-1:2]: read_data = table_size_q;
        ADDR_ENTRY_INDEX[CSR_ADDR_W-1:2]: read_data = entry_index_q;
        ADDR_ENTRY_COMMAND[CSR_ADDR_W-1:2]: read_data = '0;
        default: begin
          if (in_range(ar_addr, ADDR_ENTRY_VALUE, 16)) begin
            read_data = entry_value_q[2'((ar_addr-ADDR_ENTRY_VALUE)>>2)];
          end else if (in_range(ar_addr, ADDR_ENTRY_MASK, 16)) begin
            read_data = entry_mask_q[2'((ar_addr-ADDR_ENTRY_MASK)>>2)];
          end else if (in_range(ar_addr, ADDR_ENTRY_ACTION, 12)) begin
            for (int unsigned index = 0; index < 3; index++) begin
              if (ar_addr == ADDR_ENTRY_ACTION + addr_t'(4 * index))
                read_data = entry_action_q[index];
            end
          end else begin
            read_error = 1'b1;
          end
        end
      endcase
    end
  end

  // Read a TIME_LO latches the high word for the following TIME_HI read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_shadow_q <= '0;
    end else if (read_fire && same_word(ar_addr, ADDR_TIME_LO)) begin
      time_high_shadow_q <= time_now[TIME_W-1:32];
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign cfg = '{
          enable: ctrl_q[0],
          default_timeout: {timeout_high_q[15:0], timeout_low_q},
          table_base: {table_base_high_q, table_base_low_q},
          table_size_log2: table_size_q[4:0],
          scan_interval: scan_interval_q,
          event_ring: ring_select_q[3:0],
          flow_end_ring: ring_select_q[11:8],
          block_idle_cycles: block_idle_q
      };

  assign shared_globals = global_q;
  assign block_time = time_now;
  assign irq_block = irq_block_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  table_size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.table_size_log2 inside {[TABLE_SIZE_MIN : TABLE_SIZE_MAX]})
  else $error("%m: table size out of range");

  time_load_never_refused :
  assert property (@(posedge clk) disable iff (!rst_n) time_load |-> !write_error)
  else $error("%m: time loaded by a refused write");

  clear_only_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) table_clear |-> !$past(cfg.enable))
  else $error("%m: table clear while enabled");
`endif

endmodule
