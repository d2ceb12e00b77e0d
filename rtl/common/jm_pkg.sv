// =============================================================================
// jm_pkg.sv : configuration, encodings and unit interface structs
// =============================================================================

package jm_pkg;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  typedef struct packed {
    int unsigned num_ports;
    int unsigned num_cells;
    int unsigned num_banks;
    int unsigned ids_per_port;
    int unsigned max_cells_per_packet;
    int unsigned num_engines;
    int unsigned threads_per_engine;
    int unsigned tcam_entries;
    int unsigned num_slices;
    int unsigned sets_per_slice;
    int unsigned lines_per_set;
    int unsigned fill_entries;
    int unsigned writeback_entries;
    int unsigned num_rings;
    int unsigned staging_blocks;
    int unsigned max_bursts;
    int unsigned call_depth;
    int unsigned min_frame_bytes;
    int unsigned max_frame_bytes;
    int unsigned num_classes;
  } jm_cfg_t;

  localparam jm_cfg_t JM_CFG_FULL = '{
      num_ports            : 4,
      num_cells            : 8192,
      num_banks            : 16,
      ids_per_port         : 512,
      max_cells_per_packet : 38,
      num_engines          : 4,
      threads_per_engine   : 16,
      tcam_entries         : 512,
      num_slices           : 4,
      sets_per_slice       : 256,
      lines_per_set        : 4,
      fill_entries         : 256,
      writeback_entries    : 16,
      num_rings            : 16,
      staging_blocks       : 48,
      max_bursts           : 32,
      call_depth           : 4,
      min_frame_bytes      : 60,
      max_frame_bytes      : 9600,
      num_classes          : 16
  };

  // Proof size: two ports, sixteen cells, four threads, eight entries
  localparam jm_cfg_t JM_CFG_PROOF = '{
      num_ports            : 2,
      num_cells            : 16,
      num_banks            : 16,
      ids_per_port         : 8,
      max_cells_per_packet : 38,
      num_engines          : 1,
      threads_per_engine   : 4,
      tcam_entries         : 8,
      num_slices           : 1,
      sets_per_slice       : 2,
      lines_per_set        : 4,
      fill_entries         : 4,
      writeback_entries    : 2,
      num_rings            : 2,
      staging_blocks       : 4,
      max_bursts           : 4,
      call_depth           : 4,
      min_frame_bytes      : 60,
      max_frame_bytes      : 9600,
      num_classes          : 16
  };

  // Layout size: two ports, one engine and one flow cache slice, with RAMs
  // deep enough to stay macros
  localparam jm_cfg_t JM_CFG_LAYOUT = '{
      num_ports            : 2,
      num_cells            : 1024,
      num_banks            : 16,
      ids_per_port         : 128,
      max_cells_per_packet : 38,
      num_engines          : 1,
      threads_per_engine   : 16,
      tcam_entries         : 64,
      num_slices           : 1,
      sets_per_slice       : 64,
      lines_per_set        : 4,
      fill_entries         : 64,
      writeback_entries    : 16,
      num_rings            : 4,
      staging_blocks       : 16,
      max_bursts           : 8,
      call_depth           : 4,
      min_frame_bytes      : 60,
      max_frame_bytes      : 9600,
      num_classes          : 16
  };

  // ===========================================================================
  // Fixed widths
  // ===========================================================================

  // Identifier fields are sized for the full configuration; smaller
  // configurations use the low values only.
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned BEAT_W = BEAT_BYTES * 8;
  localparam int unsigned CELL_BYTES = 256;
  localparam int unsigned BEATS_PER_CELL = CELL_BYTES / BEAT_BYTES;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned CELL_W = 13;
  localparam int unsigned LOCAL_ID_W = 9;
  localparam int unsigned PKT_ID_W = PORT_W + LOCAL_ID_W;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned LEN_W = 14;
  localparam int unsigned BEAT_IDX_W = 9;
  localparam int unsigned CELL_IDX_W = 6;
  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned HDR_OFFSET_W = 8;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned TIMEOUT_W = 48;
  localparam int unsigned HASH_W = 32;
  localparam int unsigned ENGINE_W = 2;
  localparam int unsigned THREAD_W = 4;
  localparam int unsigned GTHREAD_W = ENGINE_W + THREAD_W;
  localparam int unsigned MAX_THREADS = 64;
  localparam int unsigned ENTRY_W = 9;
  localparam int unsigned SLICE_W = 2;
  localparam int unsigned SET_W = 8;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned LINE_W = SLICE_W + SET_W + WAY_W;
  localparam int unsigned FLOW_INDEX_W = 22;
  localparam int unsigned RING_W = 4;
  localparam int unsigned MAX_RINGS = 16;
  localparam int unsigned STATE_W = 12;
  localparam int unsigned CHANNEL_W = 12;
  localparam int unsigned CLASS_W = 12;
  localparam int unsigned EVENT_W = 4;
  localparam int unsigned REG_W = 32;
  localparam int unsigned NUM_FLOW_REGS = 16;
  localparam int unsigned NUM_THREAD_REGS = 16;
  localparam int unsigned NUM_GLOBALS = 16;
  localparam int unsigned NUM_PACKET_GLOBALS = 4;
  localparam int unsigned STACK_DEPTH = 4;
  localparam int unsigned SAVED_FRAMES = STACK_DEPTH - 1;
  localparam int unsigned DEPTH_W = 2;
  localparam int unsigned OPERAND_W = 6;
  localparam int unsigned IMM_W = 24;
  localparam int unsigned KEY_W = 112;
  localparam int unsigned ACTION_W = 96;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned MEM_ID_W = 8;
  localparam int unsigned HOST_ID_W = 6;
  localparam int unsigned CSR_ADDR_W = 16;
  localparam int unsigned CSR_DATA_W = 32;
  localparam int unsigned RECORD_BYTES = 128;
  localparam int unsigned RECORD_W = RECORD_BYTES * 8;

  localparam int unsigned RELEASE_PORTS = 4;
  localparam int unsigned FREE_LANES = 4;
  localparam int unsigned CAPTURE_LANES = 2;

  // Ingress write queue per port. With a write window of one beat per port,
  // it sets the cycles from a frame's last beat to its frame end.
  localparam int unsigned INGRESS_WRITE_DEPTH = 4;
  localparam int unsigned NUM_SHARED_GLOBALS = NUM_GLOBALS - NUM_PACKET_GLOBALS;

  localparam logic [CHANNEL_W-1:0] FLOW_CHANNEL = '1;

  // Program banks of the program store
  localparam int unsigned PROGRAM_BANKS = 2;
  localparam int unsigned PROGRAM_W = 4;

  // ===========================================================================
  // Basic types
  // ===========================================================================

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [CELL_W-1:0] cell_t;
  typedef logic [PKT_ID_W-1:0] pkt_id_t;
  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [FLOW_INDEX_W-1:0] flow_index_t;
  typedef logic [STATE_W-1:0] state_t;
  typedef logic [CHANNEL_W-1:0] channel_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [EVENT_W-1:0] event_t;
  typedef logic [REG_W-1:0] reg_t;
  typedef logic [RING_W-1:0] ring_t;
  typedef logic [THREAD_W-1:0] thread_t;
  typedef logic bank_t;
  typedef logic [PROGRAM_W-1:0] program_t;

  // ===========================================================================
  // Parse results and flow key
  // ===========================================================================

  // Flow class layout
  typedef enum logic [1:0] {
    L2_PLAIN     = 2'd0,
    L2_ONE_VLAN  = 2'd1,
    L2_TWO_VLAN  = 2'd2,
    L2_TRUNCATED = 2'd3
  } l2_type_e;

  typedef enum logic [1:0] {
    L3_OTHER     = 2'd0,
    L3_IPV4      = 2'd1,
    L3_IPV6      = 2'd2,
    L3_MALFORMED = 2'd3
  } l3_type_e;

  typedef enum logic [1:0] {
    L4_NONE  = 2'd0,
    L4_TCP   = 2'd1,
    L4_UDP   = 2'd2,
    L4_OTHER = 2'd3
  } l4_type_e;

  typedef struct packed {
    l2_type_e   l2;
    l3_type_e   l3;
    l4_type_e   l4;
    logic       fragment;
    logic       later_fragment;
    logic       ip_options;
    logic       truncated;
    logic [1:0] reserved;
  } flow_class_t;

  typedef struct packed {
    logic [127:0] src_addr;
    logic [127:0] dst_addr;
    logic [15:0]  src_port;
    logic [15:0]  dst_port;
    logic [7:0]   protocol;
    logic         ipv6;
  } flow_key_t;

  localparam int unsigned FLOW_KEY_W = $bits(flow_key_t);

  typedef struct packed {
    logic                    flow_valid;
    flow_class_t             flow_class;
    logic [HDR_OFFSET_W-1:0] l3_offset;
    logic [HDR_OFFSET_W-1:0] l4_offset;
    logic [HDR_OFFSET_W-1:0] payload_offset;
    logic [HASH_W-1:0]       table_hash;
    logic [HASH_W-1:0]       sym_hash;
  } parse_t;

  // ===========================================================================
  // Packet descriptor
  // ===========================================================================

  // Travels with the packet from parse to verdict
  typedef struct packed {
    pkt_id_t               id;
    seq_t                  seq;
    len_t                  length;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_count;
    time_t                 mac_time;
    time_t                 arrival_time;
    parse_t                parse;
  } pkt_t;

  // ===========================================================================
  // Flow record and context
  // ===========================================================================

  typedef struct packed {
    channel_t channel;
    state_t   state;
  } frame_t;

  typedef struct packed {
    state_t                    state;
    channel_t                  channel;
    logic [DEPTH_W-1:0]        depth;
    frame_t [SAVED_FRAMES-1:0] frames;
    logic [TIMEOUT_W-1:0]      timeout;
    reg_t [NUM_FLOW_REGS-1:0]  regs;
  } flow_ctx_t;

  // 128-byte memory record, bits [511:0] at the lower address
  typedef struct packed {
    logic      valid;
    program_t  program_number;
    flow_key_t key;
    time_t     last_seen;
    flow_ctx_t ctx;
  } flow_record_t;

  // ===========================================================================
  // Search key and action
  // ===========================================================================

  typedef struct packed {
    logic [63:0] data;
    state_t      state;
    channel_t    channel;
    class_t      flow_class;
    event_t      event_code;
    logic        flag_zero;
    logic        flag_carry;
    logic        flag_negative;
    logic        flag_overflow;
    logic        end_of_packet;
    port_t       port;
    logic        flow_valid;
  } search_key_t;

  typedef enum logic [1:0] {
    CHAN_STAY   = 2'd0,
    CHAN_GOTO   = 2'd1,
    CHAN_CALL   = 2'd2,
    CHAN_RETURN = 2'd3
  } chan_op_e;

  typedef enum logic [2:0] {
    SEEK_HOLD     = 3'd0,
    SEEK_FORWARD  = 3'd1,
    SEEK_ABSOLUTE = 3'd2,
    SEEK_L3       = 3'd3,
    SEEK_L4       = 3'd4,
    SEEK_PAYLOAD  = 3'd5,
    SEEK_REGISTER = 3'd6,
    SEEK_END      = 3'd7
  } seek_op_e;

  typedef enum logic [4:0] {
    OP_NOP     = 5'd0,
    OP_ADD     = 5'd1,
    OP_SUB     = 5'd2,
    OP_AND     = 5'd3,
    OP_OR      = 5'd4,
    OP_XOR     = 5'd5,
    OP_SHL     = 5'd6,
    OP_SHR     = 5'd7,
    OP_MOV     = 5'd8,
    OP_CMP     = 5'd9,
    OP_TST     = 5'd10,
    OP_KEEP    = 5'd16,
    OP_DROP    = 5'd17,
    OP_SNAP    = 5'd18,
    OP_EVENT   = 5'd19,
    OP_TIMEOUT = 5'd20,
    OP_FINISH  = 5'd21
  } opcode_e;

  // Operand space
  localparam logic [OPERAND_W-1:0] SRC_FLOW = 6'h00;
  localparam logic [OPERAND_W-1:0] SRC_THREAD = 6'h10;
  localparam logic [OPERAND_W-1:0] SRC_GLOBAL = 6'h20;
  localparam logic [OPERAND_W-1:0] SRC_IMMEDIATE = 6'h30;
  localparam logic [OPERAND_W-1:0] SRC_WINDOW_HIGH = 6'h31;
  localparam logic [OPERAND_W-1:0] SRC_WINDOW_LOW = 6'h32;
  localparam logic [OPERAND_W-1:0] SRC_LENGTH = 6'h33;
  localparam logic [OPERAND_W-1:0] SRC_OFFSET = 6'h34;
  localparam logic [OPERAND_W-1:0] SRC_L3_OFFSET = 6'h35;
  localparam logic [OPERAND_W-1:0] SRC_L4_OFFSET = 6'h36;
  localparam logic [OPERAND_W-1:0] SRC_PAYLOAD = 6'h37;
  localparam logic [OPERAND_W-1:0] SRC_PORT = 6'h38;
  localparam logic [OPERAND_W-1:0] SRC_TIME_LOW = 6'h39;
  localparam logic [OPERAND_W-1:0] SRC_TIME_HIGH = 6'h3A;
  localparam logic [OPERAND_W-1:0] SRC_CLASS = 6'h3B;
  localparam logic [OPERAND_W-1:0] SRC_SEARCHES = 6'h3C;

  // Keep action immediate: bit 4 selects the symmetric hash for the ring
  localparam int unsigned KEEP_RING_FROM_HASH = 4;

  typedef struct packed {
    state_t               next_state;
    channel_t             next_channel;
    event_t               next_event;
    chan_op_e             chan_op;
    seek_op_e             seek_op;
    logic [OFFSET_W-1:0]  seek_amount;
    opcode_e              opcode;
    logic [OPERAND_W-1:0] dest;
    logic [OPERAND_W-1:0] src_a;
    logic [OPERAND_W-1:0] src_b;
    logic [IMM_W-1:0]     immediate;
    logic [1:0]           reserved;
  } action_t;

  typedef struct packed {
    logic [KEY_W-1:0] value;
    logic [KEY_W-1:0] mask;
  } tcam_entry_t;

  // ===========================================================================
  // Verdicts
  // ===========================================================================

  typedef enum logic [2:0] {
    END_FINISH   = 3'd0,
    END_NO_MATCH = 3'd1,
    END_BUDGET   = 3'd2,
    END_STACK    = 3'd3,
    END_FILL     = 3'd4
  } end_reason_e;

  typedef struct packed {
    logic        keep;
    logic        explicit_verdict;
    end_reason_e reason;
    logic        ring_from_hash;
    ring_t       ring;
    len_t        snap_length;
  } verdict_t;

  // ===========================================================================
  // Host records
  // ===========================================================================

  typedef enum logic [1:0] {
    KIND_CAPTURE  = 2'd0,
    KIND_EVENT    = 2'd1,
    KIND_FLOW_END = 2'd2
  } record_kind_e;

  typedef struct packed {
    logic        new_flow;
    logic        transient;
    logic        flow_valid;
    logic        explicit_verdict;
    end_reason_e reason;
    logic        ring_from_hash;
    bank_t       bank;
    logic        reserved;
  } trailer_flags_t;

  // Last 32 bytes of a capture record
  typedef struct packed {
    reg_t [NUM_PACKET_GLOBALS-1:0] globals;
    time_t                         mac_time;
    logic [23:0]                   flow_index;
    len_t                          wire_length;
    len_t                          captured_length;
    port_t                         port;
    trailer_flags_t                flags;
  } trailer_t;

  // 32-byte event record
  typedef struct packed {
    time_t       arrival_time;
    logic [31:0] flow_index;
    reg_t        value;
    state_t      state;
    channel_t    channel;
    event_t      event_code;
    program_t    program_number;
    pkt_id_t     packet;
    port_t       port;
    logic [1:0]  reserved_b;
    bank_t       bank;
    seq_t        seq;
    logic [63:0] reserved_c;
  } event_record_t;

  typedef enum logic [1:0] {
    FLOW_END_HANDOFF = 2'd0,
    FLOW_END_SCANNER = 2'd1,
    FLOW_END_RECLAIM = 2'd2
  } flow_end_reason_e;

  // 64-byte flow-end record
  typedef struct packed {
    flow_key_t        key;
    logic [2:0]       reserved_a;
    program_t         program_number;
    logic [31:0]      flow_index;
    time_t            last_seen;
    state_t           state;
    channel_t         channel;
    flow_end_reason_e reason;
    logic [5:0]       reserved_b;
    reg_t             reg0;
    logic [47:0]      reserved_c;
  } flow_end_record_t;

  // 16-byte descriptor, four to a host beat
  typedef struct packed {
    logic [31:0]  data_offset;
    logic [15:0]  record_length;
    record_kind_e kind;
    logic         phase;
    logic [12:0]  reserved_a;
    logic [63:0]  reserved_b;
  } descriptor_t;

  // ===========================================================================
  // Ingress and packet buffer
  // ===========================================================================

  // Beat write into the packet buffer
  typedef struct packed {
    cell_t             cell_id;
    logic [2:0]        beat;
    logic [BEAT_W-1:0] data;
  } buf_write_t;

  // Cell list entry write
  typedef struct packed {
    pkt_id_t               id;
    logic [CELL_IDX_W-1:0] index;
    cell_t                 cell_id;
  } cell_list_write_t;

  // Header beats toward the parser
  typedef struct packed {
    logic [1:0]        index;
    logic [BEAT_W-1:0] data;
  } header_beat_t;

  // Frame end toward the parser, accepted or dropped
  typedef struct packed {
    logic accepted;
    pkt_t packet;
  } frame_end_t;

  // Window and first-cell reads, by packet and beat
  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [BEAT_IDX_W-1:0] beat;
  } buf_read_t;

  // Capture read of two adjacent beats
  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [BEAT_IDX_W-2:0] pair;
  } buf_pair_read_t;

  // Packet release: cells back to the free list and the ID to its pool
  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_count;
  } release_t;

  // ===========================================================================
  // Flow lookup and dispatch
  // ===========================================================================

  typedef struct packed {
    pkt_t      packet;
    flow_key_t key;
  } lookup_req_t;

  typedef struct packed {
    pkt_t  packet;
    line_t line;
    logic  line_valid;
  } lookup_resp_t;

  typedef enum logic [1:0] {
    LINE_FILL_DONE  = 2'd0,
    LINE_FILL_ERROR = 2'd1
  } line_event_e;

  typedef struct packed {
    line_t       line;
    line_event_e kind;
  } line_event_t;

  typedef struct packed {
    line_t line;
    time_t arrival_time;
  } context_req_t;

  // A new context has state, channel, stack and registers zero and the
  // default timeout; the engine applies the new-flow table of its bank.
  typedef struct packed {
    flow_ctx_t   ctx;
    program_t    program_number;
    flow_index_t flow_index;
    logic        new_flow;
    logic        transient;
  } context_resp_t;

  // Retirement write; release_only drops the reference without an update
  typedef struct packed {
    line_t     line;
    logic      release_only;
    time_t     last_seen;
    program_t  program_number;
    flow_ctx_t ctx;
  } context_write_t;

  // Packet handed to a thread
  typedef struct packed {
    pkt_t                packet;
    logic                has_flow;
    line_t               line;
    context_resp_t flow;
  } handoff_t;

  // Thread retirement toward dispatch
  typedef struct packed {
    logic      has_flow;
    line_t     line;
    time_t     last_seen;
    program_t  program_number;
    flow_ctx_t ctx;
  } retire_t;

  // ===========================================================================
  // Verdict and capture
  // ===========================================================================

  typedef struct packed {
    pkt_t                          packet;
    verdict_t                      verdict;
    flow_index_t                   flow_index;
    logic                          new_flow;
    logic                          transient;
    bank_t                         bank;
    reg_t [NUM_PACKET_GLOBALS-1:0] globals;
  } verdict_msg_t;

  // Kept packet toward capture
  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_count;
    ring_t                 ring;
    len_t                  captured_length;
    trailer_t              trailer;
  } capture_req_t;

  // ===========================================================================
  // Program store update
  // ===========================================================================

  typedef enum logic [1:0] {
    ENTRY_WRITE      = 2'd0,
    ENTRY_INVALIDATE = 2'd1
  } entry_op_e;

  // An ordered update waits for the searches in flight (bank in use); an
  // update of the standby bank is written at once.
  typedef struct packed {
    entry_op_e          op;
    bank_t              bank;
    logic               ordered;
    logic [ENTRY_W-1:0] index;
    tcam_entry_t        entry;
    action_t            action;
  } entry_update_t;

  // ===========================================================================
  // Configuration from the register block
  // ===========================================================================

  typedef struct packed {
    frame_t entry;
    frame_t new_flow;
  } class_start_t;

  // Settings held per program bank beside its class table
  typedef struct packed {
    program_t    number;
    logic        default_keep;
    logic [15:0] search_budget;
  } program_cfg_t;

  typedef struct packed {
    logic        enable;
    logic [63:0] data_base;
    logic [4:0]  data_size_log2;
    logic [63:0] desc_base;
    logic [4:0]  desc_size_log2;
    logic [31:0] data_read;
    logic [31:0] desc_read;
    logic [15:0] irq_count;
    logic [31:0] irq_timer;
  } ring_cfg_t;

  typedef struct packed {
    logic [31:0] data_write;
    logic [31:0] desc_write;
    logic        idle;
  } ring_status_t;

  typedef struct packed {
    logic                  enable;
    logic [TIMEOUT_W-1:0]  default_timeout;
    logic [AXI_ADDR_W-1:0] table_base;
    logic [4:0]            table_size_log2;
    logic [31:0]           scan_interval;
    ring_t                 event_ring;
    ring_t                 flow_end_ring;
    logic [31:0]           block_idle_cycles;
  } block_cfg_t;

  // ===========================================================================
  // Statistics events
  // ===========================================================================

  // Per port
  typedef struct packed {
    logic accepted;
    logic runt;
    logic giant;
    logic bad_fcs;
    logic no_cell;
    logic no_id;
    logic disabled;
    logic resync;
  } port_stats_t;

  // Per engine
  typedef struct packed {
    logic finished;
    logic kept;
    logic dropped;
    logic default_verdict;
    logic no_match;
    logic budget;
    logic stack_error;
    logic event_record;
  } engine_stats_t;

  // Per slice
  typedef struct packed {
    logic hit;
    logic miss;
    logic insert_fail;
    logic flow_end;
    logic expired;
    logic fill_error;
    logic writeback_error;
    logic stall;
  } slice_stats_t;

  // Event counts of one cycle, for sources that can report several at once
  localparam int unsigned STAT_COUNT_W = 3;
  typedef logic [STAT_COUNT_W-1:0] stat_count_t;

  // Per ring
  typedef struct packed {
    stat_count_t record;
    stat_count_t ring_full;
    stat_count_t overload;
    stat_count_t disabled;
  } ring_stats_t;

  typedef struct packed {
    stat_count_t flow_bus_error;
    stat_count_t host_bus_error;
    stat_count_t fill_error_verdict;
    stat_count_t no_flow;
    stat_count_t ring_unknown;
  } misc_stats_t;

  // ===========================================================================
  // Derived figures
  // ===========================================================================

  function automatic int unsigned frame_end_delay(input int unsigned num_ports);
    return num_ports * (INGRESS_WRITE_DEPTH + num_ports) + 4;
  endfunction

endpackage
