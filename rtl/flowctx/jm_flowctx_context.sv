// =============================================================================
// jm_flowctx_context.sv : context reads at hand-off of one slice
// =============================================================================

module jm_flowctx_context
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG         = JM_CFG_FULL,
    parameter  int unsigned WRITE_PORTS = 4,
    localparam int unsigned SET_BITS    = $clog2(CFG.sets_per_slice),
    localparam int unsigned LINE_BITS   = $clog2(CFG.lines_per_set),
    localparam int unsigned SLOT_BITS   = SET_BITS + LINE_BITS,
    localparam int unsigned END_DEPTH   = 4,
    localparam int unsigned END_LEVEL_W = $clog2(END_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [TIMEOUT_W-1:0] default_timeout,

    // Requests and responses, in request order
    input  logic          context_req_valid,
    output logic          context_req_ready,
    input  context_req_t  context_req,
    output logic          context_resp_valid,
    output context_resp_t context_resp,

    // Data writes not yet in the RAM
    input logic [WRITE_PORTS-1:0]                write_pending,
    input logic [WRITE_PORTS-1:0][SLOT_BITS-1:0] write_slot,

    // Data RAM read port, shared with stage D
    input  logic                       read_free,
    output logic                       read_valid,
    output logic       [SLOT_BITS-1:0] read_slot,
    input  slot_data_t                 read_data,

    // Contexts that expired at hand-off, toward their flow-end records
    output logic                 end_valid,
    input  logic                 end_ready,
    output logic [SLOT_BITS-1:0] end_slot,

    output logic stat_expired
);

  typedef struct packed {
    logic [SLOT_BITS-1:0] slot;
    time_t                arrival;
  } request_t;

  // ===========================================================================
  // Request queue
  // ===========================================================================

  request_t                   request_in;
  request_t                   head;
  logic                       head_valid;
  logic                       queue_in_ready;
  logic     [            1:0] queue_level;
  logic                       issue;
  logic                       hazard;
  logic     [END_LEVEL_W-1:0] end_level;
  logic     [            2:0] may_end;
  logic                       x1_valid_q;
  logic                       x2_valid_q;
  logic                       x2_expired;

  assign request_in.slot = {context_req.line[WAY_W+:SET_BITS], context_req.line[LINE_BITS-1:0]};
  assign request_in.arrival = context_req.arrival_time;

  // Every request in flight may end its flow, so each holds a flow-end entry
  assign may_end = 3'(queue_level) + 3'(x1_valid_q) + 3'(x2_valid_q);
  assign context_req_ready = queue_in_ready
                           && (32'(END_LEVEL_W'(END_DEPTH) - end_level) > 32'(may_end));

  jm_fifo #(
      .T    (request_t),
      .DEPTH(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (context_req_valid && context_req_ready),
      .in_ready (queue_in_ready),
      .in_data  (request_in),
      .out_valid(head_valid),
      .out_ready(issue),
      .out_data (head),
      .level    (queue_level)
  );

  // ===========================================================================
  // RAM read
  // ===========================================================================

  // A read waits for every retirement or fill write to its slot that the
  // RAM does not hold yet, because a read in the cycle of the write returns
  // the old word.
  always_comb begin
    hazard = 1'b0;
    for (int port = 0; port < WRITE_PORTS; port++) begin
      if (write_pending[port] && (write_slot[port] == head.slot)) begin
        hazard = 1'b1;
      end
    end
  end

  assign issue      = head_valid && read_free && !hazard;
  assign read_valid = issue;
  assign read_slot  = head.slot;

  // ===========================================================================
  // Age and response
  // ===========================================================================

  request_t                   x1_q;
  logic       [SLOT_BITS-1:0] x2_slot_q;
  slot_data_t                 x2_data_q;
  time_t                      x2_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
      x2_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= issue;
      x2_valid_q <= x1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    x1_q      <= head;
    x2_slot_q <= x1_q.slot;
    x2_data_q <= read_data;
    x2_age_q  <= x1_q.arrival - read_data.data.last_seen;
  end

  flow_ctx_t new_ctx;
  logic      new_flow;

  assign x2_expired = !x2_data_q.fresh
                    && (x2_age_q > {{(TIME_W - TIMEOUT_W) {1'b0}}, x2_data_q.data.ctx.timeout});
  assign new_flow = x2_data_q.fresh || x2_expired;

  always_comb begin
    new_ctx         = '0;
    new_ctx.timeout = default_timeout;
  end

  assign context_resp_valid          = x2_valid_q;
  assign context_resp.ctx            = new_flow ? new_ctx : x2_data_q.data.ctx;
  assign context_resp.program_number = new_flow ? '0 : x2_data_q.data.program_number;
  assign context_resp.flow_index     = {x2_data_q.bucket, x2_data_q.way};
  assign context_resp.new_flow       = new_flow;
  assign context_resp.transient      = x2_data_q.transient;

  // ===========================================================================
  // Expired contexts
  // ===========================================================================

  logic end_push;
  logic end_in_ready;

  assign end_push = x2_valid_q && x2_expired;

  jm_fifo #(
      .T    (logic [SLOT_BITS-1:0]),
      .DEPTH(END_DEPTH)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_in_ready),
      .in_data  (x2_slot_q),
      .out_valid(end_valid),
      .out_ready(end_ready),
      .out_data (end_slot),
      .level    (end_level)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_expired <= 1'b0;
    end else begin
      stat_expired <= end_push;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  end_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) end_push |-> end_in_ready)
  else $error("%m: expired-context queue overflow");

  request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_req_valid && context_req_ready |-> queue_in_ready)
  else $error("%m: context read taken into a full queue");

  no_read_past_write :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !hazard)
  else $error("%m: context read issued ahead of a write to its slot");
`endif

endmodule
