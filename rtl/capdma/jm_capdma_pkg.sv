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

  // Admission lanes and record sources: the two capture lanes, then the
  // flow-end and event records
  localparam int unsigned ADMIT_LANES = 2;
  localparam int unsigned SOURCE_W = 2;
  localparam logic [SOURCE_W-1:0] SOURCE_FLOW_END = SOURCE_W'(CAPTURE_LANES);
  localparam logic [SOURCE_W-1:0] SOURCE_EVENT = SOURCE_W'(CAPTURE_LANES + 1);
  localparam int unsigned ROOM_W = OFFSET32_W + 3;

  typedef logic [BLOCK_ID_W-1:0] block_id_t;
  typedef logic [OFFSET32_W-1:0] ring_offset_t;

  // ===========================================================================
  // Prefix sums
  // ===========================================================================

  // Sums on the admission path use a Kogge-Stone carry tree written out by
  // hand, because synthesis maps the sum operator to a ripple adder that
  // takes most of a cycle at this width.
  function automatic logic [ROOM_W-1:0] prefix_sum(logic [ROOM_W-1:0] a, logic [ROOM_W-1:0] b,
                                                   logic carry_in);
    logic [ROOM_W-1:0] half;
    logic [ROOM_W-1:0] carry_generate;
    logic [ROOM_W-1:0] carry_propagate;
    half = a ^ b;
    carry_generate = a & b;
    carry_propagate = half;
    carry_generate[0] = carry_generate[0] | (carry_propagate[0] & carry_in);
    for (int span = 1; span < ROOM_W; span = span * 2) begin
      for (int bit_index = ROOM_W - 1; bit_index >= span; bit_index--) begin
        carry_generate[bit_index] = carry_generate[bit_index]
            | (carry_propagate[bit_index] & carry_generate[bit_index-span]);
        carry_propagate[bit_index] = carry_propagate[bit_index]
            & carry_propagate[bit_index-span];
      end
    end
    return half ^ {carry_generate[ROOM_W-2:0], carry_in};
  endfunction

  // Sign of a four-operand sum, reduced by two carry-save rows
  function automatic logic prefix_sign(logic [ROOM_W-1:0] a, logic [ROOM_W-1:0] b,
                                       logic [ROOM_W-1:0] c, logic [ROOM_W-1:0] d);
    logic [ROOM_W-1:0] first_sum;
    logic [ROOM_W-1:0] first_carry;
    logic [ROOM_W-1:0] second_sum;
    logic [ROOM_W-1:0] second_carry;
    logic [ROOM_W-1:0] total;
    first_sum = a ^ b ^ c;
    first_carry = ((a & b) | (a & c) | (b & c)) << 1;
    second_sum = first_sum ^ first_carry ^ d;
    second_carry = ((first_sum & first_carry) | (first_sum & d) | (first_carry & d)) << 1;
    total = prefix_sum(second_sum, second_carry, 1'b0);
    return total[ROOM_W-1];
  endfunction

  // Offset sums and comparisons through the carry tree
  function automatic ring_offset_t offset_add(ring_offset_t a, ring_offset_t b);
    return OFFSET32_W'(prefix_sum(ROOM_W'(a), ROOM_W'(b), 1'b0));
  endfunction

  function automatic ring_offset_t offset_sub(ring_offset_t a, ring_offset_t b);
    return OFFSET32_W'(prefix_sum(ROOM_W'(a), ROOM_W'(~b), 1'b1));
  endfunction

  // Set when a is not behind b, in the order of offsets that wrap
  function automatic logic offset_reached(ring_offset_t a, ring_offset_t b);
    ring_offset_t difference;
    difference = offset_sub(a, b);
    return !difference[OFFSET32_W-1];
  endfunction

  function automatic logic offset_at_most(ring_offset_t a, ring_offset_t b);
    logic [ROOM_W-1:0] total;
    total = prefix_sum(ROOM_W'(a), ~ROOM_W'(b), 1'b0);
    return total[ROOM_W-1];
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

  // Record length against the area of its ring
  typedef struct packed {
    logic [ROOM_W-1:0] size_over;
    ring_offset_t      skip_to_end;
    ring_offset_t      skip_step;
  } length_prep_t;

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
