// =============================================================================
// jm_cells_sva.sv : free-cell pool properties as concurrent assertions
// =============================================================================

// Bound into jm_cell_pool at the proof size. Assumptions of the proof are
// checked here as assertions on the stimulus.
module jm_cells_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG   = JM_CFG_PROOF,
    parameter int unsigned LANES = FREE_LANES + CFG.num_ports,
    parameter int unsigned BOUND = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic  [CFG.num_ports-1:0] stash_valid,
    input cell_t [CFG.num_ports-1:0] stash_cell,
    input logic  [CFG.num_ports-1:0] stash_take,
    input logic  [        LANES-1:0] free_valid,
    input logic  [        LANES-1:0] free_ready,
    input cell_t [        LANES-1:0] free_cell
);

  localparam int unsigned NP = CFG.num_ports;

  logic [   NP-1:0] take_when_valid;
  logic [LANES-1:0] free_of_held_cell;
  logic             frees_distinct;
  logic [   NP-1:0] take_fire;
  logic [   NP-1:0] take_of_pool_cell;
  logic             takes_distinct;
  logic [      5:0] starve_wait;

  jm_cells_shadow #(
      .CFG  (CFG),
      .LANES(LANES)
  ) u_shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .stash_valid      (stash_valid),
      .stash_cell       (stash_cell),
      .stash_take       (stash_take),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_cell        (free_cell),
      .take_when_valid  (take_when_valid),
      .free_of_held_cell(free_of_held_cell),
      .frees_distinct   (frees_distinct),
      .take_fire        (take_fire),
      .take_of_pool_cell(take_of_pool_cell),
      .takes_distinct   (takes_distinct),
      .starve_wait      (starve_wait)
  );

  // ===========================================================================
  // User contract
  // ===========================================================================

  take_only_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) &take_when_valid)
  else $error("%m: stash taken while empty");

  returns_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) frees_distinct)
  else $error("%m: one cell offered on two return lanes");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    return_of_held_cell :
    assert property (@(posedge clk) disable iff (!rst_n) free_valid[lane] |-> free_of_held_cell[lane])
    else $error("%m: lane %0d returns cell %0d that no user holds", lane, free_cell[lane]);

    return_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_valid[lane] && !free_ready[lane] |=> free_valid[lane] && $stable(
        free_cell[lane]
    ))
    else $error("%m: lane %0d return changed before it was taken", lane);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  no_cell_taken_twice_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) takes_distinct)
  else $error("%m: one cell handed to two ports");

  pool_never_starves_with_cells :
  assert property (@(posedge clk) disable iff (!rst_n) starve_wait <= 6'(BOUND))
  else $error("%m: stashes empty for %0d cycles while the pool owns a cell", starve_wait);

  for (genvar port = 0; port < NP; port++) begin : g_port
    taken_cell_is_free :
    assert property (@(posedge clk) disable iff (!rst_n) take_fire[port] |-> take_of_pool_cell[port])
    else $error("%m: port %0d took cell %0d that a user already holds", port, stash_cell[port]);
  end

endmodule
