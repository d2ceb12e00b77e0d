// =============================================================================
// jm_dispatch_sva.sv : flow lock and hand-off order as concurrent assertions
// =============================================================================

// Bound into jm_dispatch at the proof size. Assumptions of the proof are
// checked here as assertions on the stimulus.
module jm_dispatch_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_PROOF
) (
    input logic           clk,
    input logic           rst_n,
    input logic           lookup_valid,
    input logic           lookup_ready,
    input lookup_resp_t   lookup,
    input logic           line_event_valid,
    input logic           line_event_ready,
    input line_event_t    line_event,
    input logic           context_req_valid,
    input logic           context_req_ready,
    input logic           context_resp_valid,
    input logic           context_write_valid,
    input logic           context_write_ready,
    input context_write_t context_write,
    input logic           handoff_valid,
    input logic           handoff_ready,
    input handoff_t       handoff,
    input logic           retire_valid,
    input logic           retire_ready,
    input retire_t        retire,
    input logic           error_valid,
    input logic           error_ready,
    input verdict_msg_t   error
);

  logic lookup_well_formed;
  logic event_well_formed;
  logic response_expected;
  logic retire_of_held_line;
  logic handoff_fire;
  logic handoff_line_free;
  logic handoff_of_waiting_packet;
  logic handoff_in_line_order;
  logic error_fire;
  logic error_of_waiting_packet;

  jm_dispatch_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lookup_valid             (lookup_valid),
      .lookup_ready             (lookup_ready),
      .lookup                   (lookup),
      .line_event_valid         (line_event_valid),
      .line_event_ready         (line_event_ready),
      .line_event               (line_event),
      .context_req_valid        (context_req_valid),
      .context_req_ready        (context_req_ready),
      .context_resp_valid       (context_resp_valid),
      .context_write_valid      (context_write_valid),
      .context_write_ready      (context_write_ready),
      .context_write            (context_write),
      .handoff_valid            (handoff_valid),
      .handoff_ready            (handoff_ready),
      .handoff                  (handoff),
      .retire_valid             (retire_valid),
      .retire_ready             (retire_ready),
      .retire                   (retire),
      .error_valid              (error_valid),
      .error_ready              (error_ready),
      .error                    (error),
      .lookup_well_formed       (lookup_well_formed),
      .event_well_formed        (event_well_formed),
      .response_expected        (response_expected),
      .retire_of_held_line      (retire_of_held_line),
      .handoff_fire             (handoff_fire),
      .handoff_line_free        (handoff_line_free),
      .handoff_of_waiting_packet(handoff_of_waiting_packet),
      .handoff_in_line_order    (handoff_in_line_order),
      .error_fire               (error_fire),
      .error_of_waiting_packet  (error_of_waiting_packet)
  );

  // ===========================================================================
  // Flow cache and thread contract
  // ===========================================================================

  lookup_of_known_line :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_well_formed)
  else $error("%m: lookup breaks the flow cache contract");

  event_of_pending_line :
  assert property (@(posedge clk) disable iff (!rst_n) line_event_valid |-> event_well_formed)
  else $error("%m: line event for a line without a fill");

  context_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) context_resp_valid |-> response_expected)
  else $error("%m: context response without a request");

  retire_of_held_line_only :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> retire_of_held_line)
  else $error("%m: retirement of a line no thread holds");

  lookup_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup
  ))
  else $error("%m: lookup changed before it was taken");

  line_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_event_valid && !line_event_ready |=> line_event_valid && $stable(
      line_event
  ))
  else $error("%m: line event changed before it was taken");

  // Only the offer is held here. With several engines the round-robin
  // arbiter ahead of the slice may switch to a newly retiring engine, and the
  // slice takes whichever retirement it is shown in the same cycle.
  retire_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_ready |=> retire_valid)
  else $error("%m: retirement withdrawn before it was taken");

  // ===========================================================================
  // Properties
  // ===========================================================================

  no_flow_held_twice :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_fire |-> handoff_line_free)
  else $error("%m: line %0d handed to a second thread", handoff.line);

  handoff_of_waiting_packet_only :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_fire |-> handoff_of_waiting_packet)
  else
    $error(
        "%m: hand-off of packet %0h that is not waiting on line %0d",
        handoff.packet.id,
        handoff.line
    );

  handoff_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_fire |-> handoff_in_line_order)
  else $error("%m: hand-off on line %0d passes an older packet", handoff.line);

  error_of_waiting_packet_only :
  assert property (@(posedge clk) disable iff (!rst_n) error_fire |-> error_of_waiting_packet)
  else
    $error(
        "%m: error verdict for packet %0h that is not waiting on a failed line", error.packet.id
    );

endmodule
