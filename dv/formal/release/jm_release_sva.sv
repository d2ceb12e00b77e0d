// =============================================================================
// jm_release_sva.sv : release lane properties as concurrent assertions
// =============================================================================

// Bound into jm_pktbuf_release, whose cell list entries must follow the
// shadow's fixed function. Assumptions of the proof are checked here as
// assertions on the stimulus.
module jm_release_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_PROOF
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      release_valid,
    input logic                      release_ready,
    input release_t                  release_req,
    input logic                      lookup_valid,
    input pkt_id_t                   lookup_id,
    input logic     [CELL_IDX_W-1:0] lookup_index,
    input logic                      lookup_grant,
    input logic                      cell_free_valid,
    input logic                      cell_free_ready,
    input cell_t                     cell_free,
    input logic                      id_free_valid,
    input logic                      id_free_ready,
    input pkt_id_t                   id_free
);

  logic release_well_formed;
  logic shadow_room;
  logic lookup_expected;
  logic cell_fire;
  logic cell_expected;
  logic id_fire;
  logic id_expected;
  logic drained;

  jm_release_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_req        (release_req),
      .lookup_valid       (lookup_valid),
      .lookup_id          (lookup_id),
      .lookup_index       (lookup_index),
      .lookup_grant       (lookup_grant),
      .cell_free_valid    (cell_free_valid),
      .cell_free_ready    (cell_free_ready),
      .cell_free          (cell_free),
      .id_free_valid      (id_free_valid),
      .id_free_ready      (id_free_ready),
      .id_free            (id_free),
      .release_well_formed(release_well_formed),
      .shadow_room        (shadow_room),
      .lookup_expected    (lookup_expected),
      .cell_fire          (cell_fire),
      .cell_expected      (cell_expected),
      .id_fire            (id_fire),
      .id_expected        (id_expected),
      .drained            (drained)
  );

  // ===========================================================================
  // Verdict side contract
  // ===========================================================================

  release_request_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> release_well_formed)
  else $error("%m: release request breaks the contract");

  release_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_req
  ))
  else $error("%m: release request changed before it was taken");

  // ===========================================================================
  // Properties
  // ===========================================================================

  lookup_of_next_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && lookup_grant |-> lookup_expected)
  else $error("%m: lookup of entry %0d of packet %0h out of order", lookup_index, lookup_id);

  cells_freed_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) cell_fire |-> cell_expected)
  else $error("%m: freed cell %0h is not the next cell of a released packet", cell_free);

  shadow_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) shadow_room)
  else $error("%m: more releases open than the shadow holds");

  id_freed_once_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) id_fire |-> id_expected)
  else $error("%m: freed ID %0h is not the next released packet", id_free);

endmodule
