// =============================================================================
// jm_csr_registers.sv : block settings, staged entry and shared globals
// =============================================================================

module jm_csr_registers
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Decode of the write address, used by the write checks
    input  logic [CSR_ADDR_W-1:0] aw_addr,
    input  logic                  table_locked,
    input  logic                  clear_busy,
    output logic                  write_hit,
    output logic                  write_error,

    // Write, refused or accepted
    input logic                  write_fire,
    input logic                  write_done,
    input logic [CSR_DATA_W-1:0] write_data,
    input logic [CSR_DATA_W-1:0] write_mask,

    // Read
    input  logic [CSR_ADDR_W-1:0] ar_addr,
    input  logic                  read_fire,
    output logic                  read_hit,
    output logic [CSR_DATA_W-1:0] read_data,

    // Block time
    output logic  [CSR_DATA_W-1:0] time_increment,
    output logic                   time_load,
    output time_t                  time_load_value,
    input  time_t                  time_now,

    // Staged entry
    output bank_t                     entry_bank,
    output logic        [ENTRY_W-1:0] entry_index,
    output tcam_entry_t               staged_entry,
    output action_t                   staged_action,

    // Settings
    output block_cfg_t                          cfg,
    output reg_t       [NUM_SHARED_GLOBALS-1:0] shared_globals
);

  localparam int unsigned NG = NUM_SHARED_GLOBALS;
  localparam int unsigned DATA_W = CSR_DATA_W;

  typedef logic [CSR_ADDR_W-1:0] addr_t;
  typedef logic [DATA_W-1:0] word_t;

  typedef struct packed {
    word_t mask;
    word_t ones;
  } write_bits_t;

  // ===========================================================================
  // Address map
  // ===========================================================================

  localparam addr_t ADDR_CTRL = 16'h0004;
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

  localparam word_t TIME_INCREMENT_RESET = 32'h0215_5555;
  localparam word_t TABLE_SIZE_RESET = 32'd16;
  localparam logic [4:0] TABLE_SIZE_MIN = 5'd16;
  localparam logic [4:0] TABLE_SIZE_MAX = 5'd22;

  // Writable bits
  localparam word_t CTRL_BITS = 32'h0000_0001;
  localparam word_t TABLE_BASE_LO_BITS = 32'hFFFF_FF00;
  localparam word_t RING_SELECT_BITS = 32'h0000_0F0F;
  localparam word_t TIMEOUT_HI_BITS = 32'h0000_FFFF;
  localparam word_t ENTRY_INDEX_BITS = 32'h0001_01FF;
  localparam word_t ENTRY_TOP_BITS = 32'h0000_FFFF;

  localparam int unsigned ENTRY_STAGING_BYTES = 48;
  localparam int unsigned ENTRY_INDEX_BANK = 16;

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
      ADDR_RING_SELECT, ADDR_SCAN_INTERVAL, ADDR_BLOCK_IDLE, ADDR_TIMEOUT_LO, ADDR_TIMEOUT_HI,
      ADDR_TIME_INCREMENT, ADDR_TIME_LO, ADDR_TIME_HI:
      return 1'b1;
      default:
      return in_range(
          addr, ADDR_GLOBAL, 4 * NG
      ) || in_range(
          addr, ADDR_ENTRY_INDEX, ENTRY_STAGING_BYTES
      );
    endcase
  endfunction

  function automatic word_t merge(word_t old_value, word_t writable, write_bits_t bits);
    return ((old_value & ~bits.mask) | bits.ones) & writable;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  word_t ctrl_q;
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

  write_bits_t write_bits;
  word_t ctrl_merged;
  word_t table_size_merged;

  assign write_bits = '{mask: write_mask, ones: write_data & write_mask};
  assign ctrl_merged = merge(ctrl_q, CTRL_BITS, write_bits);
  assign table_size_merged = merge(table_size_q, '1, write_bits);

  // Write checks
  always_comb begin
    write_hit   = 1'b1;
    write_error = 1'b0;
    if (same_word(aw_addr, ADDR_CTRL)) begin
      write_error = ctrl_merged[0] && clear_busy;
    end else if (same_word(aw_addr, ADDR_TABLE_SIZE)) begin
      write_error = table_locked || (table_size_merged > 32'(TABLE_SIZE_MAX))
                  || (table_size_merged < 32'(TABLE_SIZE_MIN));
    end else if (same_word(
            aw_addr, ADDR_TABLE_BASE_LO
        ) || same_word(
            aw_addr, ADDR_TABLE_BASE_HI
        )) begin
      write_error = table_locked;
    end else begin
      write_hit = plain_register(aw_addr);
    end
  end

  // Register writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q            <= '0;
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
  // Block time
  // ===========================================================================

  // Bytes of TIME_HI that the write leaves out come from the running time.
  // A TIME_HI write is never refused, so the load leaves the write checks off
  // its path into the time counter.
  assign time_load = write_fire && same_word(aw_addr, ADDR_TIME_HI);
  assign time_load_value = {merge(time_now[TIME_W-1:32], '1, write_bits), time_low_stage_q};
  assign time_increment = time_increment_q;

  // Read a TIME_LO latches the high word for the following TIME_HI read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_high_shadow_q <= '0;
    end else if (read_fire && same_word(ar_addr, ADDR_TIME_LO)) begin
      time_high_shadow_q <= time_now[TIME_W-1:32];
    end
  end

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (in_range(ar_addr, ADDR_GLOBAL, 4 * NG)) begin
      for (int unsigned index = 0; index < NG; index++) begin
        if (ar_addr == ADDR_GLOBAL + addr_t'(4 * index)) read_data = global_q[index];
      end
    end else begin
      case (ar_addr[CSR_ADDR_W-1:2])
        ADDR_CTRL[CSR_ADDR_W-1:2]: read_data = ctrl_q;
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
            read_hit = 1'b0;
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign entry_bank = entry_index_q[ENTRY_INDEX_BANK];
  assign entry_index = entry_index_q[ENTRY_W-1:0];

  assign staged_entry = '{
          value: {entry_value_q[3][15:0], entry_value_q[2], entry_value_q[1], entry_value_q[0]},
          mask: {entry_mask_q[3][15:0], entry_mask_q[2], entry_mask_q[1], entry_mask_q[0]}
      };
  assign staged_action = {entry_action_q[2], entry_action_q[1], entry_action_q[0]};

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

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  table_size_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.table_size_log2 inside {[TABLE_SIZE_MIN : TABLE_SIZE_MAX]})
  else $error("%m: table size out of range");
`endif

endmodule
