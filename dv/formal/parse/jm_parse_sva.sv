// =============================================================================
// jm_parse_sva.sv : parser ordering properties as concurrent assertions
// =============================================================================

// Bound into jm_parse at the proof size. Assumptions of the proof are
// checked here as assertions on the stimulus.
module jm_parse_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG   = JM_CFG_PROOF,
    parameter int unsigned BOUND = 24
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic        [CFG.num_ports-1:0] frame_end_valid,
    input frame_end_t  [CFG.num_ports-1:0] frame_end,
    input logic                            lookup_valid,
    input logic                            lookup_ready,
    input lookup_req_t                     lookup,
    input logic        [CFG.num_ports-1:0] bypass_valid,
    input logic        [CFG.num_ports-1:0] bypass_ready,
    input pkt_t        [CFG.num_ports-1:0] bypass
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;

  // ===========================================================================
  // One shadow per watched packet slot
  // ===========================================================================

  logic [NP-1:0]               arrival;
  logic [NP-1:0]               arrival_well_formed;
  logic [NP-1:0]               arrival_slot_free;
  logic [NP-1:0]               arrival_id_unique;
  logic                        lookup_fire;
  logic                        lookup_known;
  logic                        lookup_in_order;
  logic [NP-1:0]               bypass_fire;
  logic [NP-1:0]               bypass_known;
  logic [NP-1:0][IDS-1:0]      watch_pending;
  logic [NP-1:0][IDS-1:0][5:0] watch_wait;

  for (genvar port = 0; port < NP; port++) begin : g_port
    for (genvar slot = 0; slot < IDS; slot++) begin : g_slot
      logic [NP-1:0] arrival_each;
      logic [NP-1:0] well_formed_each;
      logic [NP-1:0] slot_free_each;
      logic [NP-1:0] id_unique_each;
      logic          lookup_fire_each;
      logic          lookup_known_each;
      logic          lookup_in_order_each;
      logic [NP-1:0] bypass_fire_each;
      logic [NP-1:0] bypass_known_each;

      jm_parse_shadow #(
          .CFG(CFG)
      ) u_shadow (
          .clk                (clk),
          .rst_n              (rst_n),
          .frame_end_valid    (frame_end_valid),
          .frame_end          (frame_end),
          .lookup_valid       (lookup_valid),
          .lookup_ready       (lookup_ready),
          .lookup_packet      (lookup.packet),
          .bypass_valid       (bypass_valid),
          .bypass_ready       (bypass_ready),
          .bypass             (bypass),
          .watch_port         ($clog2(NP)'(port)),
          .watch_slot         ($clog2(IDS)'(slot)),
          .arrival            (arrival_each),
          .arrival_well_formed(well_formed_each),
          .arrival_slot_free  (slot_free_each),
          .arrival_id_unique  (id_unique_each),
          .lookup_fire        (lookup_fire_each),
          .lookup_known       (lookup_known_each),
          .lookup_in_order    (lookup_in_order_each),
          .bypass_fire        (bypass_fire_each),
          .bypass_known       (bypass_known_each),
          .watch_pending      (watch_pending[port][slot]),
          .watch_wait         (watch_wait[port][slot])
      );

      // Every copy keeps the same bookkeeping, so the first one speaks
      if ((port == 0) && (slot == 0)) begin : g_first
        assign arrival             = arrival_each;
        assign arrival_well_formed = well_formed_each;
        assign arrival_slot_free   = slot_free_each;
        assign arrival_id_unique   = id_unique_each;
        assign lookup_fire         = lookup_fire_each;
        assign lookup_known        = lookup_known_each;
        assign lookup_in_order     = lookup_in_order_each;
        assign bypass_fire         = bypass_fire_each;
        assign bypass_known        = bypass_known_each;
      end

      packet_leaves_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n) watch_wait[port][slot] <= 6'(BOUND))
      else $error("%m: packet of port %0d slot %0d waited past %0d cycles", port, slot, BOUND);
    end

    // Ingress contract
    arrival_in_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        arrival[port] |-> arrival_well_formed[port] && arrival_slot_free[port]
        && arrival_id_unique[port])
    else $error("%m: port %0d frame end breaks the ingress contract", port);

    bypass_of_waiting_packet :
    assert property (@(posedge clk) disable iff (!rst_n) bypass_fire[port] |-> bypass_known[port])
    else $error("%m: port %0d bypass of a packet not waiting", port);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  lookup_of_waiting_packet :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire |-> lookup_known)
  else $error("%m: lookup of a packet not waiting");

  lookup_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_fire |-> lookup_in_order)
  else $error("%m: lookup out of arrival order");

endmodule
