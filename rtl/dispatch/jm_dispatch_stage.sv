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

  typedef struct packed {
    pkt_t  packet;
    line_t line;
  } request_t;

  // ===========================================================================
  // Record hold and context request
  // ===========================================================================

  // The record arrives from the RAM a cycle after the pick, and is held
  // until its context request is taken.
  logic                         hold_valid_q;
  logic                         hold_fresh_q;
  line_t                        hold_line_q;
  pkt_t                         hold_packet_q;
  pkt_t                         hold_packet;
  logic                         hold_free;
  logic                         request_taken;
  logic                         flight_out_valid;
  request_t                     flight_head;
  logic     [STAGE_LEVEL_W-1:0] flight_level;
  logic                         flight_in_ready;
  logic     [STAGE_LEVEL_W-1:0] stage_level;
  logic                         stage_in_ready;
  logic                         credit;
  request_t                     flight_entry;

  assign flight_entry  = '{packet: hold_packet, line: hold_line_q};

  assign hold_packet   = hold_fresh_q ? desc_rdata : hold_packet_q;
  assign credit        = (flight_level + stage_level) < STAGE_LEVEL_W'(STAGE_DEPTH);
  assign request_taken = context_req_valid && context_req_ready;
  assign hold_free     = !hold_valid_q || request_taken;
  assign pick_request  = pick_valid && hold_free;
  assign pick_ready    = pick_request && pick_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_fresh_q <= 1'b0;
    end else begin
      if (hold_free) begin
        hold_valid_q <= pick_ready;
      end
      hold_fresh_q <= pick_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_ready) begin
      hold_line_q <= pick_line;
    end
    hold_packet_q <= hold_packet;
  end

  assign context_req_valid        = hold_valid_q && credit;
  assign context_req.line         = hold_line_q;
  assign context_req.arrival_time = hold_packet.arrival_time;
  assign context_req.class_index  = hold_packet.parse.flow_class[9:6];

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
      .in_data  (flight_entry),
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
