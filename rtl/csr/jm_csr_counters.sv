// =============================================================================
// jm_csr_counters.sv : statistics counters and their address decode
// =============================================================================

module jm_csr_counters
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  port_stats_t   [  CFG.num_ports-1:0] port_stats,
    input  engine_stats_t [CFG.num_engines-1:0] engine_stats,
    input  slice_stats_t  [ CFG.num_slices-1:0] slice_stats,
    input  ring_stats_t   [  CFG.num_rings-1:0] ring_stats,
    input  misc_stats_t                         misc_stats,
    input  logic                                config_rejected,
    input  logic          [     CSR_ADDR_W-1:0] write_addr,
    output logic                                write_hit,
    input  logic          [     CSR_ADDR_W-1:0] read_addr,
    output logic                                read_hit,
    output logic          [     CSR_DATA_W-1:0] read_data
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NR = CFG.num_rings;

  typedef logic [CSR_ADDR_W-1:0] addr_t;

  // ===========================================================================
  // Layout
  // ===========================================================================

  localparam addr_t ADDR_PORT_COUNTERS = 16'h2000;
  localparam addr_t ADDR_ENGINE_COUNTERS = 16'h2080;
  localparam addr_t ADDR_SLICE_COUNTERS = 16'h2100;
  localparam addr_t ADDR_RING_COUNTERS = 16'h2200;
  localparam addr_t ADDR_MISC_COUNTERS = 16'h2300;

  localparam int unsigned UNIT_FIELDS = 8;
  localparam int unsigned RING_FIELDS = 4;
  localparam int unsigned MISC_FIELDS = 4;
  localparam int unsigned MISC_COUNTERS = MISC_FIELDS + 2;

  // Slots: ports, engines, slices, rings, then the block's own
  localparam int unsigned PORT_BASE = 0;
  localparam int unsigned ENGINE_BASE = PORT_BASE + UNIT_FIELDS * NP;
  localparam int unsigned SLICE_BASE = ENGINE_BASE + UNIT_FIELDS * NE;
  localparam int unsigned RING_BASE = SLICE_BASE + UNIT_FIELDS * NS;
  localparam int unsigned MISC_BASE = RING_BASE + RING_FIELDS * NR;
  localparam int unsigned COUNTERS = MISC_BASE + MISC_COUNTERS;
  localparam int unsigned SLOT_W = $clog2(COUNTERS);

  function automatic logic in_range(addr_t addr, addr_t base, int unsigned words);
    return (addr >= base) && (32'(addr) < 32'(base) + 4 * words);
  endfunction

  // Slot of an address, with its valid bit on top
  function automatic logic [SLOT_W:0] slot_of(addr_t addr);
    logic [SLOT_W-1:0] slot;
    logic              valid;
    valid = 1'b1;
    slot  = '0;
    if (in_range(addr, ADDR_PORT_COUNTERS, UNIT_FIELDS * NP)) begin
      slot = SLOT_W'(PORT_BASE + 32'(addr - ADDR_PORT_COUNTERS) / 4);
    end else if (in_range(addr, ADDR_ENGINE_COUNTERS, UNIT_FIELDS * NE)) begin
      slot = SLOT_W'(ENGINE_BASE + 32'(addr - ADDR_ENGINE_COUNTERS) / 4);
    end else if (in_range(addr, ADDR_SLICE_COUNTERS, UNIT_FIELDS * NS)) begin
      slot = SLOT_W'(SLICE_BASE + 32'(addr - ADDR_SLICE_COUNTERS) / 4);
    end else if (in_range(addr, ADDR_RING_COUNTERS, RING_FIELDS * NR)) begin
      slot = SLOT_W'(RING_BASE + 32'(addr - ADDR_RING_COUNTERS) / 4);
    end else if (in_range(addr, ADDR_MISC_COUNTERS, MISC_COUNTERS)) begin
      slot = SLOT_W'(MISC_BASE + 32'(addr - ADDR_MISC_COUNTERS) / 4);
    end else begin
      valid = 1'b0;
    end
    return {valid, slot};
  endfunction

  // ===========================================================================
  // Events
  // ===========================================================================

  logic        [COUNTERS-1:0] events;
  stat_count_t [COUNTERS-1:0] event_counts;
  stat_count_t [ RING_FIELDS-1:0] ring_fields[NR];
  stat_count_t [MISC_FIELDS-1:0]  misc_fields;

  always_comb begin
    for (int unsigned unit = 0; unit < NR; unit++) begin
      ring_fields[unit] = ring_stats[unit];
    end
    misc_fields = {
      misc_stats.flow_bus_error,
      misc_stats.host_bus_error,
      misc_stats.fill_error_verdict,
      misc_stats.no_flow
    };
  end

  // Within a unit the first field of its struct has the lowest address
  always_comb begin
    event_counts = '0;
    for (int unsigned unit = 0; unit < NP; unit++) begin
      for (int unsigned field = 0; field < UNIT_FIELDS; field++) begin
        event_counts[PORT_BASE+UNIT_FIELDS*unit+field] =
            stat_count_t'(port_stats[unit][UNIT_FIELDS-1-field]);
      end
    end
    for (int unsigned unit = 0; unit < NE; unit++) begin
      for (int unsigned field = 0; field < UNIT_FIELDS; field++) begin
        event_counts[ENGINE_BASE+UNIT_FIELDS*unit+field] =
            stat_count_t'(engine_stats[unit][UNIT_FIELDS-1-field]);
      end
    end
    for (int unsigned unit = 0; unit < NS; unit++) begin
      for (int unsigned field = 0; field < UNIT_FIELDS; field++) begin
        event_counts[SLICE_BASE+UNIT_FIELDS*unit+field] =
            stat_count_t'(slice_stats[unit][UNIT_FIELDS-1-field]);
      end
    end
    for (int unsigned unit = 0; unit < NR; unit++) begin
      for (int unsigned field = 0; field < RING_FIELDS; field++) begin
        event_counts[RING_BASE+RING_FIELDS*unit+field] = ring_fields[unit][RING_FIELDS-1-field];
      end
    end
    for (int unsigned field = 0; field < MISC_FIELDS; field++) begin
      event_counts[MISC_BASE+field] = misc_fields[MISC_FIELDS-1-field];
    end
    event_counts[MISC_BASE+MISC_FIELDS]   = stat_count_t'(config_rejected);
    event_counts[MISC_BASE+MISC_FIELDS+1] = misc_stats.ring_unknown;
    for (int unsigned index = 0; index < COUNTERS; index++) begin
      events[index] = |event_counts[index];
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [   COUNTERS-1:0][CSR_DATA_W-1:0] count_q;
  logic [(1<<SLOT_W)-1:0][CSR_DATA_W-1:0] count_slots;
  logic [       SLOT_W:0]                 read_slot;
  logic [       SLOT_W:0]                 write_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < COUNTERS; index++) begin
        if (events[index]) begin
          count_q[index] <= count_q[index] + CSR_DATA_W'(event_counts[index]);
        end
      end
    end
  end

  assign read_slot  = slot_of(read_addr);
  assign write_slot = slot_of(write_addr);
  assign read_hit   = read_slot[SLOT_W];
  assign write_hit  = write_slot[SLOT_W];
  // Slots past the last counter are never addressed
  always_comb begin
    count_slots               = '0;
    count_slots[COUNTERS-1:0] = count_q;
  end

  assign read_data = read_hit ? count_slots[read_slot[SLOT_W-1:0]] : '0;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  slot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_hit |-> 32'(read_slot[SLOT_W-1:0]) < COUNTERS)
  else $error("%m: counter slot %0d past %0d", read_slot[SLOT_W-1:0], COUNTERS);

  events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(event_counts))
  else $error("%m: counter event unknown");
`endif

endmodule
