// =============================================================================
// jm_parse_shadow.sv : arrival bookkeeping for the parser properties
// =============================================================================

module jm_parse_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG    = JM_CFG_PROOF,
    parameter int unsigned WAIT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Unit ports seen by the properties
    input logic       [CFG.num_ports-1:0] frame_end_valid,
    input frame_end_t [CFG.num_ports-1:0] frame_end,
    input logic                           lookup_valid,
    input logic                           lookup_ready,
    input pkt_t                           lookup_packet,
    input logic       [CFG.num_ports-1:0] bypass_valid,
    input logic       [CFG.num_ports-1:0] bypass_ready,
    input pkt_t       [CFG.num_ports-1:0] bypass,

    // Watched packet, held constant by the caller
    input logic [$clog2(CFG.num_ports)-1:0] watch_port,
    input logic [$clog2(CFG.ids_per_port)-1:0] watch_slot,

    // Arrival contract of the ingress side
    output logic [CFG.num_ports-1:0] arrival,
    output logic [CFG.num_ports-1:0] arrival_well_formed,
    output logic [CFG.num_ports-1:0] arrival_slot_free,
    output logic [CFG.num_ports-1:0] arrival_id_unique,

    // Outputs matched against the arrivals
    output logic                     lookup_fire,
    output logic                     lookup_known,
    output logic                     lookup_in_order,
    output logic [CFG.num_ports-1:0] bypass_fire,
    output logic [CFG.num_ports-1:0] bypass_known,

    // Cycles the watched packet has waited with every output ready
    output logic              watch_pending,
    output logic [WAIT_W-1:0] watch_wait
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SLOT_W = $clog2(IDS);
  localparam int unsigned PORT_IW = $clog2(NP);

  localparam int unsigned PACKETS = NP * IDS;

  typedef logic [SLOT_W-1:0] slot_t;

  // ===========================================================================
  // Packets in flight, one slot per sequence number modulo the pool
  // ===========================================================================

  logic  [     NP-1:0][    IDS-1:0] pending_q;
  slot_t [     NP-1:0][    IDS-1:0] id_q;
  seq_t  [     NP-1:0]              next_seq_q;
  logic                             last_lookup_valid_q;

  // Arrival order is kept as a relation between the packet slots, because
  // wrapped stamps would misorder two lookups with many bypasses between
  // them. before_q[a][b] is set while slot a arrived ahead of slot b, and
  // after_last_q[a] while slot a arrived after the last lookup.
  logic  [PACKETS-1:0][PACKETS-1:0] before_q;
  logic  [PACKETS-1:0]              after_last_q;
  logic  [     NP-1:0][ SLOT_W-1:0] arrival_slot;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      arrival[port]      = frame_end_valid[port] && frame_end[port].accepted;
      arrival_slot[port] = frame_end[port].packet.seq[SLOT_W-1:0];
    end
  end

  // Ingress contract
  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      slot_t slot;
      slot = frame_end[port].packet.seq[SLOT_W-1:0];
      arrival_well_formed[port] = (frame_end[port].packet.seq == next_seq_q[port])
          && (32'(frame_end[port].packet.id[PKT_ID_W-1-:PORT_W]) == port)
          && (frame_end[port].packet.id[LOCAL_ID_W-1:SLOT_W] == '0);
      arrival_slot_free[port] = !pending_q[port][slot];
      arrival_id_unique[port] = 1'b1;
      for (int unsigned index = 0; index < IDS; index++) begin
        if (pending_q[port][index]
            && (id_q[port][index] == frame_end[port].packet.id[SLOT_W-1:0])) begin
          arrival_id_unique[port] = 1'b0;
        end
      end
    end
  end

  // Output matching
  logic  [PORT_IW-1:0] lookup_port;
  slot_t               lookup_slot;
  always_comb begin
    lookup_fire = lookup_valid && lookup_ready;
    lookup_port = lookup_packet.id[LOCAL_ID_W+:PORT_IW];
    lookup_slot = lookup_packet.seq[SLOT_W-1:0];
    lookup_known    = (32'(lookup_packet.id[PKT_ID_W-1-:PORT_W]) < NP)
        && pending_q[lookup_port][lookup_slot]
        && (id_q[lookup_port][lookup_slot] == lookup_packet.id[SLOT_W-1:0])
        && (lookup_packet.id[LOCAL_ID_W-1:SLOT_W] == '0);
    lookup_in_order = !last_lookup_valid_q || after_last_q[32'(lookup_port)*IDS+32'(lookup_slot)];
    for (int unsigned port = 0; port < NP; port++) begin
      slot_t slot;
      slot = bypass[port].seq[SLOT_W-1:0];
      bypass_fire[port] = bypass_valid[port] && bypass_ready[port];
      bypass_known[port] = (32'(bypass[port].id[PKT_ID_W-1-:PORT_W]) == port)
          && pending_q[port][slot]
          && (id_q[port][slot] == bypass[port].id[SLOT_W-1:0])
          && (bypass[port].id[LOCAL_ID_W-1:SLOT_W] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q           <= '0;
      next_seq_q          <= '0;
      last_lookup_valid_q <= 1'b0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (arrival[port]) begin
          pending_q[port][frame_end[port].packet.seq[SLOT_W-1:0]] <= 1'b1;
          next_seq_q[port] <= next_seq_q[port] + 1'b1;
        end
        if (bypass_fire[port]) begin
          pending_q[port][bypass[port].seq[SLOT_W-1:0]] <= 1'b0;
        end
      end
      if (lookup_fire) begin
        pending_q[lookup_port][lookup_slot] <= 1'b0;
        last_lookup_valid_q <= 1'b1;
      end
    end
  end

  // Order relation, valid between waiting slots
  always_ff @(posedge clk) begin
    if (lookup_fire) begin
      after_last_q <= before_q[32'(lookup_port)*IDS+32'(lookup_slot)];
    end
    for (int unsigned port = 0; port < NP; port++) begin
      if (arrival[port]) begin
        for (int unsigned other = 0; other < PACKETS; other++) begin
          logic earlier;
          earlier = pending_q[other/IDS][other%IDS] && !(32'(arrival_slot[other/IDS]) == other % IDS
              && arrival[other/IDS]);
          for (int unsigned lower = 0; lower < port; lower++) begin
            if (arrival[lower] && (32'(lower) * IDS + 32'(arrival_slot[lower]) == other)) begin
              earlier = 1'b1;
            end
          end
          before_q[other][port*IDS+32'(arrival_slot[port])] <= earlier;
          before_q[port*IDS+32'(arrival_slot[port])][other] <= 1'b0;
        end
        after_last_q[port*IDS+32'(arrival_slot[port])] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      if (arrival[port]) begin
        id_q[port][frame_end[port].packet.seq[SLOT_W-1:0]] <= frame_end[port].packet.id[SLOT_W-1:0];
      end
    end
  end

  // ===========================================================================
  // Wait of the watched packet
  // ===========================================================================

  logic flowing;

  assign flowing       = lookup_ready && (&bypass_ready);
  assign watch_pending = pending_q[watch_port][watch_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_wait <= '0;
    end else if (!watch_pending) begin
      watch_wait <= '0;
    end else if (flowing && (watch_wait != '1)) begin
      watch_wait <= watch_wait + 1'b1;
    end
  end

endmodule
