// =============================================================================
// jm_dispatch_shadow.sv : line and packet bookkeeping for dispatch properties
// =============================================================================

module jm_dispatch_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_PROOF
) (
    input logic clk,
    input logic rst_n,

    // Slice side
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

    // Engine side
    input logic         handoff_valid,
    input logic         handoff_ready,
    input handoff_t     handoff,
    input logic         retire_valid,
    input logic         retire_ready,
    input retire_t      retire,
    input logic         error_valid,
    input logic         error_ready,
    input verdict_msg_t error,

    // Contract of the flow cache slice and the threads
    output logic lookup_well_formed,
    output logic event_well_formed,
    output logic response_expected,
    output logic retire_of_held_line,

    // Hand-offs and error verdicts checked against the arrivals
    output logic handoff_fire,
    output logic handoff_line_free,
    output logic handoff_of_waiting_packet,
    output logic handoff_in_line_order,
    output logic error_fire,
    output logic error_of_waiting_packet
);

  localparam int unsigned LINES = CFG.num_slices * CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned LINE_BITS = $clog2(LINES);
  localparam int unsigned PACKETS = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned LOCAL_BITS = $clog2(CFG.ids_per_port);
  localparam int unsigned INDEX_BITS = $clog2(PACKETS);
  localparam int unsigned REF_W = INDEX_BITS + 1;
  localparam int unsigned FLIGHT_W = 5;

  typedef logic [LINE_BITS-1:0] slot_t;
  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [INDEX_BITS:0] count_t;

  function automatic index_t index_of(pkt_id_t id);
    return index_t'({id[LOCAL_ID_W+:PORT_W], id[LOCAL_BITS-1:0]});
  endfunction

  function automatic logic id_in_range(pkt_id_t id);
    return (32'(id[PKT_ID_W-1-:PORT_W]) < CFG.num_ports) && ((id[LOCAL_ID_W-1:0] >> LOCAL_BITS) == '0);
  endfunction

  function automatic logic line_in_range(line_t line);
    return (32'(line) < LINES);
  endfunction

  // ===========================================================================
  // Line model of the flow cache: fill outstanding, valid, references
  // ===========================================================================

  logic   [   LINES-1:0]            pending_q;
  logic   [   LINES-1:0]            valid_q;
  logic   [   LINES-1:0][REF_W-1:0] refs_q;
  logic   [   LINES-1:0]            held_q;
  logic   [FLIGHT_W-1:0]            flight_q;

  // Packets waiting for a thread or for a fill-error verdict, by packet index.
  // A packet's place counts the older packets waiting on its line, so the
  // line's next hand-off is the packet at place zero.
  logic   [ PACKETS-1:0]            waiting_q;
  logic   [ PACKETS-1:0]            failed_q;
  slot_t  [ PACKETS-1:0]            line_q;
  index_t [ PACKETS-1:0]            place_q;
  count_t [   LINES-1:0]            queued_q;

  logic                             lookup_fire;
  logic                             event_fire;
  logic                             retire_fire;
  logic                             write_fire;
  slot_t                            lookup_slot;
  slot_t                            event_slot;
  slot_t                            retire_slot;
  slot_t                            write_slot;
  slot_t                            handoff_slot;
  index_t                           lookup_index;
  index_t                           handoff_index;
  index_t                           error_index;
  logic                             handoff_on_lookup_line;

  always_comb begin
    lookup_fire = lookup_valid && lookup_ready;
    event_fire = line_event_valid && line_event_ready;
    retire_fire = retire_valid && retire_ready;
    write_fire = context_write_valid && context_write_ready;
    handoff_fire = handoff_valid && handoff_ready && handoff.has_flow;
    error_fire = error_valid && error_ready;
    lookup_slot = slot_t'(lookup.line);
    event_slot = slot_t'(line_event.line);
    retire_slot = slot_t'(retire.line);
    write_slot = slot_t'(context_write.line);
    handoff_slot = slot_t'(handoff.line);
    lookup_index = index_of(lookup.packet.id);
    handoff_index = index_of(handoff.packet.id);
    error_index = index_of(error.packet.id);

    // A hit needs a valid line. A miss joins the line's fill or starts one on
    // a line that nothing references.
    lookup_well_formed = id_in_range(lookup.packet.id) && line_in_range(lookup.line) && !waiting_q[
        lookup_index] && (lookup.line_valid ? (valid_q[lookup_slot] && !pending_q[lookup_slot]) :
                          (pending_q[lookup_slot] || (refs_q[lookup_slot] == '0)));
    event_well_formed = line_in_range(line_event.line) && pending_q[event_slot];
    response_expected = (flight_q != '0);
    retire_of_held_line = retire.has_flow && line_in_range(retire.line) && held_q[retire_slot];

    handoff_line_free = line_in_range(handoff.line) && !held_q[handoff_slot];
    handoff_of_waiting_packet = id_in_range(handoff.packet.id) && waiting_q[handoff_index] &&
        !failed_q[handoff_index] && (line_q[handoff_index] == handoff_slot);
    // Packets of a failed fill are left out of the order. Their references
    // can be released before their verdicts are taken, so the line may hold
    // a new flow by then.
    handoff_in_line_order = (place_q[handoff_index] == '0);
    handoff_on_lookup_line = handoff_fire && line_in_range(handoff.line) &&
        (handoff_slot == lookup_slot);
    error_of_waiting_packet = id_in_range(error.packet.id) && waiting_q[error_index] &&
        failed_q[error_index];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      valid_q   <= '0;
      for (int unsigned line = 0; line < LINES; line++) begin
        refs_q[line] <= '0;
      end
      held_q    <= '0;
      flight_q  <= '0;
      waiting_q <= '0;
      failed_q  <= '0;
      for (int unsigned line = 0; line < LINES; line++) begin
        queued_q[line] <= '0;
      end
    end else begin
      flight_q <= flight_q + FLIGHT_W'(context_req_valid && context_req_ready)
          - FLIGHT_W'(context_resp_valid);
      // Only the lines of this cycle's lookup and write change, which keeps
      // the full-size build fast in simulation
      if (lookup_fire && write_fire && (lookup_slot == write_slot)) begin
        refs_q[lookup_slot] <= refs_q[lookup_slot];
      end else begin
        if (lookup_fire) begin
          refs_q[lookup_slot] <= refs_q[lookup_slot] + 1'b1;
        end
        if (write_fire) begin
          refs_q[write_slot] <= refs_q[write_slot] - 1'b1;
        end
      end
      if (lookup_fire) begin
        waiting_q[lookup_index] <= 1'b1;
        failed_q[lookup_index]  <= 1'b0;
        if (!lookup.line_valid && !pending_q[lookup_slot]) begin
          pending_q[lookup_slot] <= 1'b1;
          valid_q[lookup_slot]   <= 1'b0;
        end
      end
      if (event_fire) begin
        pending_q[event_slot] <= 1'b0;
        valid_q[event_slot]   <= (line_event.kind == LINE_FILL_DONE);
      end
      if (event_fire && (line_event.kind != LINE_FILL_DONE)) begin
        queued_q[event_slot] <= '0;
        for (int unsigned index = 0; index < PACKETS; index++) begin
          if (waiting_q[index] && (line_q[index] == event_slot)) begin
            failed_q[index] <= 1'b1;
          end
        end
      end
      if (retire_fire && retire.has_flow) begin
        held_q[retire_slot] <= 1'b0;
      end
      // A hand-off takes the packet at place zero of its line, whichever
      // packet it names, and moves the rest up. Arrivals and events never
      // share a cycle, because the slice takes one a cycle.
      if (lookup_fire && !handoff_on_lookup_line) begin
        queued_q[lookup_slot] <= queued_q[lookup_slot] + 1'b1;
      end
      if (handoff_fire && line_in_range(handoff.line)) begin
        held_q[handoff_slot] <= 1'b1;
        if (!(lookup_fire && handoff_on_lookup_line)) begin
          queued_q[handoff_slot] <= queued_q[handoff_slot] - 1'b1;
        end
        for (int unsigned index = 0; index < PACKETS; index++) begin
          if (waiting_q[index] && !failed_q[index] && (line_q[index] == handoff_slot)
              && (place_q[index] == '0)) begin
            waiting_q[index] <= 1'b0;
          end
        end
      end
      if (error_fire) begin
        waiting_q[error_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_fire && line_in_range(handoff.line)) begin
      for (int unsigned index = 0; index < PACKETS; index++) begin
        if (waiting_q[index] && !failed_q[index] && (line_q[index] == handoff_slot)
            && (place_q[index] != '0)) begin
          place_q[index] <= place_q[index] - 1'b1;
        end
      end
    end
    if (lookup_fire) begin
      line_q[lookup_index]  <= lookup_slot;
      place_q[lookup_index] <= index_t'(queued_q[lookup_slot] - count_t'(handoff_on_lookup_line));
    end
  end

endmodule
