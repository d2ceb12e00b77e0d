// =============================================================================
// jm_dispatch_stage.sv : context reads and hand-off staging of one slice
// =============================================================================

module jm_dispatch_stage
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Packets made ready on their lines, and their record reads
    input  logic  pick_valid,
    output logic  pick_ready,
    input  line_t pick_line,
    output logic  pick_request,
    input  logic  pick_grant,
    input  pkt_t  desc_rdata,

    // Context reads
    output logic          context_req_valid,
    input  logic          context_req_ready,
    output context_req_t  context_req,
    input  logic          context_resp_valid,
    input  context_resp_t context_resp,

    // Packets with their context, toward the engines
    output logic     out_valid,
    input  logic     out_ready,
    output handoff_t out_packet
);

  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned STAGE_LEVEL_W = $clog2(STAGE_DEPTH + 1);

  // One record taken, one on its way and one being picked at full rate
  localparam int unsigned HOLD_DEPTH = 3;
  localparam int unsigned HOLD_LEVEL_W = $clog2(HOLD_DEPTH + 1);

  typedef struct packed {
    pkt_t  packet;
    line_t line;
  } request_t;

  // ===========================================================================
  // Record hold and context request
  // ===========================================================================

  // The record arrives from the store a cycle after the pick and waits in
  // the hold queue until its context request is taken. A pick is made only
  // while the queue has room for it and for the record still on its way, so
  // the pick depends on registers alone and not on context_req_ready.
  logic                         fresh_q;
  line_t                        fresh_line_q;
  logic                         hold_valid;
  logic                         hold_in_ready;
  request_t                     hold_head;
  logic     [ HOLD_LEVEL_W-1:0] hold_level;
  logic                         request_taken;
  logic                         flight_out_valid;
  request_t                     flight_head;
  logic     [STAGE_LEVEL_W-1:0] flight_level;
  logic                         flight_in_ready;
  logic     [STAGE_LEVEL_W-1:0] stage_level;
  logic                         stage_in_ready;
  logic                         credit;

  assign credit = (flight_level + stage_level) < STAGE_LEVEL_W'(STAGE_DEPTH);
  assign request_taken = context_req_valid && context_req_ready;
  assign pick_request  = pick_valid
                       && ((HOLD_LEVEL_W'(HOLD_DEPTH) - hold_level) > HOLD_LEVEL_W'(fresh_q));
  assign pick_ready = pick_request && pick_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else begin
      fresh_q <= pick_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_ready) begin
      fresh_line_q <= pick_line;
    end
  end

  jm_fifo #(
      .T    (request_t),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fresh_q),
      .in_ready (hold_in_ready),
      .in_data  ('{packet: desc_rdata, line: fresh_line_q}),
      .out_valid(hold_valid),
      .out_ready(request_taken),
      .out_data (hold_head),
      .level    (hold_level)
  );

  assign context_req_valid        = hold_valid && credit;
  assign context_req.line         = hold_head.line;
  assign context_req.arrival_time = hold_head.packet.arrival_time;

  // ===========================================================================
  // Requests in flight and staging
  // ===========================================================================

  jm_fifo #(
      .T    (request_t),
      .DEPTH(STAGE_DEPTH)
  ) u_flight (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (request_taken),
      .in_ready (flight_in_ready),
      .in_data  (hold_head),
      .out_valid(flight_out_valid),
      .out_ready(context_resp_valid),
      .out_data (flight_head),
      .level    (flight_level)
  );

  handoff_t stage_entry;

  always_comb begin
    stage_entry          = '0;
    stage_entry.packet   = flight_head.packet;
    stage_entry.has_flow = 1'b1;
    stage_entry.line     = flight_head.line;
    stage_entry.flow     = context_resp;
  end

  jm_fifo #(
      .T    (handoff_t),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (context_resp_valid),
      .in_ready (stage_in_ready),
      .in_data  (stage_entry),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_packet),
      .level    (stage_level)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_resp_valid |-> flight_out_valid && stage_in_ready)
  else $error("%m: context response without a request");

  hold_room :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q |-> hold_in_ready)
  else $error("%m: record hold queue overflow");

  flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) request_taken |-> flight_in_ready)
  else $error("%m: request in flight queue overflow");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   context_req_valid && !context_req_ready |=> context_req_valid && $stable(
      context_req
  ))
  else $error("%m: context request changed before it was taken");
`endif

endmodule
