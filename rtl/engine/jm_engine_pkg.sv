// =============================================================================
// jm_engine_pkg.sv : thread records shared inside the engine
// =============================================================================

package jm_engine_pkg;

  import jm_pkg::*;

  localparam int unsigned STACK_COUNT_W = $clog2(STACK_DEPTH + 1);

  // Packet fields kept per thread for operands and records
  typedef struct packed {
    len_t                    length;
    logic [HDR_OFFSET_W-1:0] l3_offset;
    logic [HDR_OFFSET_W-1:0] l4_offset;
    logic [HDR_OFFSET_W-1:0] payload_offset;
    port_t                   port;
    time_t                   arrival_time;
    class_t                  flow_class;
    ring_t                   hash_ring;
    pkt_id_t                 id;
    seq_t                    seq;
    flow_index_t             flow_index;
    logic                    has_flow;
  } packet_info_t;

  // Thread fields that go into the search key
  typedef struct packed {
    state_t   state;
    channel_t channel;
    event_t   event_code;
    logic     flag_zero;
    logic     flag_carry;
    logic     flag_negative;
    logic     flag_overflow;
    logic     end_of_packet;
  } key_state_t;

  // Call stack and the context's saved frames
  typedef struct packed {
    logic [STACK_COUNT_W-1:0]  depth;
    frame_t [STACK_DEPTH-1:0]  frames;
    logic                      flow_active;
    logic [STACK_COUNT_W-1:0]  flow_base;
    frame_t                    saved;
    logic [DEPTH_W-1:0]        saved_depth;
    frame_t [SAVED_FRAMES-1:0] saved_frames;
    logic [TIMEOUT_W-1:0]      timeout;
  } stack_state_t;

  // Verdict state of the packet
  typedef struct packed {
    end_reason_e reason;
    logic        keep;
    logic        explicit_verdict;
    logic        ring_from_hash;
    ring_t       ring;
    len_t        snap_length;
  } outcome_t;

  // Event record content taken at write-back
  typedef struct packed {
    reg_t     value;
    state_t   state;
    channel_t channel;
    event_t   event_code;
  } event_capture_t;

endpackage
