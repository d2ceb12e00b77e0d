// =============================================================================
// jm_verdict_sva.sv : verdict release properties as concurrent assertions
// =============================================================================

// Bound into jm_verdict at the proof size. Assumptions of the proof are
// checked here as assertions on the stimulus.
module jm_verdict_sva
  import jm_pkg::*;
  import jm_verdict_pkg::*;
#(
    parameter jm_cfg_t     CFG           = JM_CFG_PROOF,
    parameter int unsigned WATCHED_SLOTS = CFG.ids_per_port
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic         [CFG.num_engines-1:0] verdict_valid,
    input logic         [CFG.num_engines-1:0] verdict_ready,
    input verdict_msg_t [CFG.num_engines-1:0] verdict,
    input logic                               error_valid,
    input logic                               error_ready,
    input verdict_msg_t                       error,
    input logic         [  CAPTURE_LANES-1:0] capture_valid,
    input logic         [  CAPTURE_LANES-1:0] capture_ready,
    input capture_req_t [  CAPTURE_LANES-1:0] capture,
    input logic         [  CAPTURE_LANES-1:0] release_valid,
    input logic         [  CAPTURE_LANES-1:0] release_ready,
    input release_t     [  CAPTURE_LANES-1:0] release_req
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SOURCES = CFG.num_engines + 1;
  localparam int unsigned BOUND = release_bound(CFG.num_ports, CFG.num_engines, CFG.ids_per_port);
  localparam int unsigned WAIT_W = ($clog2(BOUND + 2) > 6) ? $clog2(BOUND + 2) : 6;

  logic         [SOURCES-1:0] source_valid;
  logic         [SOURCES-1:0] source_ready;
  verdict_msg_t [SOURCES-1:0] source;

  assign source_valid = {error_valid, verdict_valid};
  assign source_ready = {error_ready, verdict_ready};
  assign source       = {error, verdict};

  // ===========================================================================
  // One shadow per watched packet slot
  // ===========================================================================

  // Every slot is watched unless WATCHED_SLOTS is lowered, which large builds
  // do to stay fast. The watched slots are then spread evenly over the pool.
  localparam int unsigned SLOT_STEP = IDS / WATCHED_SLOTS;

  logic [      SOURCES-1:0] source_well_formed;
  logic [      SOURCES-1:0] source_fresh;
  logic [      SOURCES-1:0] source_id_unique;
  logic                     sources_distinct;
  logic [CAPTURE_LANES-1:0] capture_fire;
  logic [CAPTURE_LANES-1:0] capture_known;
  logic [CAPTURE_LANES-1:0] release_fire;
  logic [CAPTURE_LANES-1:0] release_known;
  logic                     lanes_distinct;

  for (genvar port = 0; port < NP; port++) begin : g_port
    for (genvar watched = 0; watched < WATCHED_SLOTS; watched++) begin : g_slot
      localparam int unsigned SLOT = watched * SLOT_STEP;
      logic [      SOURCES-1:0] well_formed_each;
      logic [      SOURCES-1:0] fresh_each;
      logic [      SOURCES-1:0] id_unique_each;
      logic                     distinct_each;
      logic [CAPTURE_LANES-1:0] capture_fire_each;
      logic [CAPTURE_LANES-1:0] capture_known_each;
      logic [CAPTURE_LANES-1:0] release_fire_each;
      logic [CAPTURE_LANES-1:0] release_known_each;
      logic                     lanes_distinct_each;
      logic                     watch_waiting;
      logic [       WAIT_W-1:0] watch_wait;

      jm_verdict_shadow #(
          .CFG   (CFG),
          .WAIT_W(WAIT_W)
      ) u_shadow (
          .clk               (clk),
          .rst_n             (rst_n),
          .source_valid      (source_valid),
          .source_ready      (source_ready),
          .source            (source),
          .capture_valid     (capture_valid),
          .capture_ready     (capture_ready),
          .capture           (capture),
          .release_valid     (release_valid),
          .release_ready     (release_ready),
          .release_req       (release_req),
          .watch_port        ($clog2(NP)'(port)),
          .watch_slot        ($clog2(IDS)'(SLOT)),
          .source_well_formed(well_formed_each),
          .source_fresh      (fresh_each),
          .source_id_unique  (id_unique_each),
          .sources_distinct  (distinct_each),
          .capture_fire      (capture_fire_each),
          .capture_known     (capture_known_each),
          .release_fire      (release_fire_each),
          .release_known     (release_known_each),
          .lanes_distinct    (lanes_distinct_each),
          .watch_waiting     (watch_waiting),
          .watch_wait        (watch_wait)
      );

      // Every copy keeps the same bookkeeping, so the first one speaks
      if ((port == 0) && (watched == 0)) begin : g_first
        assign source_well_formed = well_formed_each;
        assign source_fresh       = fresh_each;
        assign source_id_unique   = id_unique_each;
        assign sources_distinct   = distinct_each;
        assign capture_fire       = capture_fire_each;
        assign capture_known      = capture_known_each;
        assign release_fire       = release_fire_each;
        assign release_known      = release_known_each;
        assign lanes_distinct     = lanes_distinct_each;
      end

      packet_released_within_bound :
      assert property (@(posedge clk) disable iff (!rst_n) watch_wait <= WAIT_W'(BOUND))
      else $error("%m: packet of port %0d slot %0d waited past %0d cycles", port, SLOT, BOUND);
    end
  end

  // ===========================================================================
  // Source contract
  // ===========================================================================

  for (genvar index = 0; index < SOURCES; index++) begin : g_source
    verdict_for_open_packet :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[index] |-> source_well_formed[index] && source_fresh[index]
        && source_id_unique[index])
    else $error("%m: source %0d verdict breaks the source contract", index);

    verdict_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[index] && !source_ready[index] |=> source_valid[index] && $stable(
        source[index]
    ))
    else $error("%m: source %0d verdict changed before it was taken", index);
  end

  sources_offer_distinct_packets :
  assert property (@(posedge clk) disable iff (!rst_n) sources_distinct)
  else $error("%m: two sources offer one packet");

  // ===========================================================================
  // Properties
  // ===========================================================================

  one_outcome_per_packet_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) lanes_distinct)
  else $error("%m: one packet on two lanes");

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane
    capture_of_kept_packet :
    assert property (@(posedge clk) disable iff (!rst_n) capture_fire[lane] |-> capture_known[lane])
    else $error("%m: lane %0d capture of a packet without an open keep verdict", lane);

    release_of_dropped_packet :
    assert property (@(posedge clk) disable iff (!rst_n) release_fire[lane] |-> release_known[lane])
    else $error("%m: lane %0d release of a packet without an open drop verdict", lane);
  end

endmodule
