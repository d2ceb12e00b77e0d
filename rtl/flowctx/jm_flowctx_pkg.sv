// =============================================================================
// jm_flowctx_pkg.sv : flow cache internal types
// =============================================================================

package jm_flowctx_pkg;

  import jm_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BUCKET_W = FLOW_INDEX_W - 1;
  localparam int unsigned BUCKET_BYTES_LOG2 = 8;
  localparam int unsigned RECORD_BYTES_LOG2 = 7;
  localparam int unsigned BUCKET_DATA_W = 2 * RECORD_W;
  localparam int unsigned FILL_BEATS = BUCKET_DATA_W / AXI_DATA_W;
  localparam int unsigned RECORD_BEATS = RECORD_W / AXI_DATA_W;

  typedef logic [BUCKET_W-1:0] bucket_t;

  // Context, program number and last-seen time held per cache line
  typedef struct packed {
    time_t     last_seen;
    program_t  program_number;
    flow_ctx_t ctx;
  } line_data_t;

  // Data RAM word: a context read at hand-off needs nothing else
  typedef struct packed {
    logic       fresh;
    logic       transient;
    bucket_t    bucket;
    logic       way;
    line_data_t data;
  } slot_data_t;

  // ===========================================================================
  // Set-update pipeline
  // ===========================================================================

  typedef enum logic [2:0] {
    OP_LOOKUP = 3'd0,
    OP_END    = 3'd1,
    OP_WRITE  = 3'd2,
    OP_PASS   = 3'd3,
    OP_SCAN   = 3'd4,
    OP_FLUSH  = 3'd5,
    OP_AGE    = 3'd6
  } op_kind_e;

  // Fill resolution passes: pending lines, then each way of a scanner visit
  typedef enum logic [1:0] {
    PHASE_LINES = 2'd0,
    PHASE_WAY0  = 2'd1,
    PHASE_WAY1  = 2'd2
  } pass_phase_e;

  typedef enum logic [1:0] {
    END_NONE      = 2'd0,
    END_FROM_LINE = 2'd1,
    END_FROM_FILL = 2'd2
  } end_source_e;

  typedef enum logic [1:0] {
    WRITE_NONE = 2'd0,
    WRITE_LINE = 2'd1,
    WRITE_ZERO = 2'd2
  } write_source_e;

  // ===========================================================================
  // Memory port messages
  // ===========================================================================

  // Record write from a slice, id is the slice's write tracker entry
  typedef struct packed {
    logic [MEM_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [RECORD_W-1:0]   record;
  } record_write_t;

  // Bucket returned by a fill, id is the slice's fill entry
  typedef struct packed {
    logic [MEM_ID_W-1:0]      id;
    logic                     error;
    logic [BUCKET_DATA_W-1:0] data;
  } fill_data_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [AXI_ADDR_W-1:0] record_address(logic [AXI_ADDR_W-1:0] base,
                                                           bucket_t bucket, logic way);
    return base + AXI_ADDR_W'({bucket, way, {RECORD_BYTES_LOG2{1'b0}}});
  endfunction

  function automatic logic has_expired(time_t now, time_t last_seen, logic [TIMEOUT_W-1:0] timeout);
    time_t age;
    age = now - last_seen;
    return age > {{(TIME_W - TIMEOUT_W) {1'b0}}, timeout};
  endfunction

  function automatic flow_end_record_t make_flow_end(flow_key_t key, bucket_t bucket, logic way,
                                                     line_data_t data, flow_end_reason_e reason);
    flow_end_record_t record;
    record                = '0;
    record.key            = key;
    record.program_number = data.program_number;
    record.flow_index     = 32'({bucket, way});
    record.last_seen      = data.last_seen;
    record.state          = data.ctx.state;
    record.channel        = data.ctx.channel;
    record.reason         = reason;
    record.reg0           = data.ctx.regs[0];
    return record;
  endfunction

endpackage
