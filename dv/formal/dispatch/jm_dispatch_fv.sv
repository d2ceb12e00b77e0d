// =============================================================================
// jm_dispatch_fv.sv : flow lock and hand-off order proof harness
// =============================================================================

module jm_dispatch_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              lookup_valid,
    input pkt_id_t           lookup_id,
    input line_t             lookup_line,
    input logic              lookup_line_valid,
    input logic              line_event_valid,
    input line_event_t       line_event,
    input logic        [1:0] bypass_valid,
    input pkt_id_t     [1:0] bypass_id,
    input logic              context_req_ready,
    input logic              context_resp_valid,
    input logic              context_write_ready,
    input logic              handoff_ready,
    input logic              retire_valid,
    input logic              retire_has_flow,
    input line_t             retire_line,
    input logic              error_ready
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Packet records, contexts and settings are carried, never tested, by
  // dispatch, so they are tied off. IDs, lines and flags stay free.
  block_cfg_t          cfg;
  lookup_resp_t        lookup;
  pkt_t          [1:0] bypass;
  context_resp_t       context_resp;
  retire_t             retire;

  always_comb begin
    cfg               = '0;
    lookup            = '0;
    lookup.packet.id  = lookup_id;
    lookup.line       = lookup_line;
    lookup.line_valid = lookup_line_valid;
    bypass            = '0;
    bypass[0].id      = bypass_id[0];
    bypass[1].id      = bypass_id[1];
    context_resp      = '0;
    retire            = '0;
    retire.has_flow   = retire_has_flow;
    retire.line       = retire_line;
  end

  logic                 lookup_ready;
  logic                 line_event_ready;
  logic           [1:0] bypass_ready;
  logic                 context_req_valid;
  context_req_t         context_req;
  logic                 context_write_valid;
  context_write_t       context_write;
  logic                 handoff_valid;
  handoff_t             handoff;
  logic                 retire_ready;
  logic                 error_valid;
  verdict_msg_t         error;
  logic                 stat_fill_error;
  logic                 stat_no_flow;

  jm_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .handoff_valid      (handoff_valid),
      .handoff_ready      (handoff_ready),
      .handoff            (handoff),
      .retire_valid       (retire_valid),
      .retire_ready       (retire_ready),
      .retire             (retire),
      .error_valid        (error_valid),
      .error_ready        (error_ready),
      .error              (error),
      .stat_fill_error    (stat_fill_error),
      .stat_no_flow       (stat_no_flow)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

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
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (lookup_valid) begin
        assume (lookup_well_formed);
      end
      if (line_event_valid) begin
        assume (event_well_formed);
      end
      if (context_resp_valid) begin
        assume (response_expected);
      end
      if (retire_valid) begin
        assume (retire_of_held_line);
      end
    end
  end

  // Offers toward dispatch are held until taken
  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(lookup_valid && !lookup_ready)) begin
        assume (lookup_valid && (lookup == $past(lookup)));
      end
      if ($past(line_event_valid && !line_event_ready)) begin
        assume (line_event_valid && (line_event == $past(line_event)));
      end
      if ($past(retire_valid && !retire_ready)) begin
        assume (retire_valid && (retire == $past(retire)));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (handoff_fire) begin
        no_flow_held_twice : assert (handoff_line_free);
        handoff_of_waiting_packet_only : assert (handoff_of_waiting_packet);
        handoff_in_arrival_order : assert (handoff_in_line_order);
      end
      if (error_fire) begin
        error_of_waiting_packet_only : assert (error_of_waiting_packet);
      end
    end
  end

endmodule
