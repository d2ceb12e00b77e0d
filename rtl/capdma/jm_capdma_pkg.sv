// =============================================================================
// jm_capdma_pkg.sv : capture ring records, bursts and descriptors
// =============================================================================

package jm_capdma_pkg;

  import jm_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BLOCK_BYTES = 4096;
  localparam int unsigned UNIT_BYTES = 32;
  localparam int unsigned UNITS_PER_BLOCK = BLOCK_BYTES / UNIT_BYTES;
  localparam int unsigned BEATS_PER_BLOCK = BLOCK_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned BLOCK_ID_W = 8;
  localparam int unsigned SLOT_UNIT_W = 7;
  localparam int unsigned FILL_W = 8;
  localparam int unsigned FRAME_UNIT_W = 9;
  localparam int unsigned RECORD_LEN_W = 16;
  localparam int unsigned OFFSET32_W = 32;

  // Descriptors per ring from admission to their write response. Enough for
  // one ring at the full write rate with a 1 us write response.
  function automatic int unsigned desc_depth(int unsigned max_bursts);
    return 4 * max_bursts;
  endfunction

  typedef logic [BLOCK_ID_W-1:0] block_id_t;
  typedef logic [OFFSET32_W-1:0] ring_offset_t;

  // Pointer difference as two 16-bit halves, the upper one computed for both
  // borrows, so that a 32-bit subtraction fits behind a select in one cycle
  function automatic ring_offset_t difference(ring_offset_t a, ring_offset_t b);
    logic [16:0] low;
    logic [15:0] high_plain;
    logic [15:0] high_borrow;
    low         = {1'b0, a[15:0]} - {1'b0, b[15:0]};
    high_plain  = a[31:16] - b[31:16];
    high_borrow = a[31:16] - b[31:16] - 16'd1;
    return {low[16] ? high_borrow : high_plain, low[15:0]};
  endfunction

  // ===========================================================================
  // Admitted record
  // ===========================================================================

  // The payload holds the trailer (capture), the event record or the flow-end
  // record, low unit first.
  typedef struct packed {
    record_kind_e              kind;
    ring_t                     ring;
    ring_offset_t              start;
    logic [RECORD_LEN_W-1:0]   size;
    logic [FRAME_UNIT_W-1:0]   frame_units;
    len_t                      captured_length;
    pkt_id_t                   id;
    cell_t                     first_cell;
    logic [CELL_IDX_W-1:0]     cell_count;
    logic [2*UNIT_BYTES*8-1:0] payload;
  } record_t;

  // ===========================================================================
  // Block burst and descriptor requests
  // ===========================================================================

  // Units [first_unit, end_unit) of one staging block
  typedef struct packed {
    ring_t                  ring;
    block_id_t              block;
    ring_offset_t           region_start;
    logic [SLOT_UNIT_W-1:0] first_unit;
    logic [FILL_W-1:0]      end_unit;
    ring_offset_t           end_offset;
  } block_burst_t;

  typedef struct packed {
    ring_t                   ring;
    record_kind_e            kind;
    ring_offset_t            start;
    logic [RECORD_LEN_W-1:0] length;
    ring_offset_t            end_offset;
  } desc_entry_t;

endpackage
