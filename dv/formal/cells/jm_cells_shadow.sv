// =============================================================================
// jm_cells_shadow.sv : cell ownership bookkeeping for the free-cell pool
// =============================================================================

module jm_cells_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG    = JM_CFG_PROOF,
    parameter int unsigned LANES  = FREE_LANES + CFG.num_ports,
    parameter int unsigned WAIT_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic  [CFG.num_ports-1:0] stash_valid,
    input cell_t [CFG.num_ports-1:0] stash_cell,
    input logic  [CFG.num_ports-1:0] stash_take,
    input logic  [        LANES-1:0] free_valid,
    input logic  [        LANES-1:0] free_ready,
    input cell_t [        LANES-1:0] free_cell,

    // Contract of the users
    output logic [CFG.num_ports-1:0] take_when_valid,
    output logic [        LANES-1:0] free_of_held_cell,
    output logic                     frees_distinct,

    // Hand-outs checked against the cells held
    output logic [CFG.num_ports-1:0] take_fire,
    output logic [CFG.num_ports-1:0] take_of_pool_cell,
    output logic                     takes_distinct,

    // Cycles with a cell in the pool and every stash empty
    output logic [WAIT_W-1:0] starve_wait
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned CELLS = CFG.num_cells;
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned COUNT_W = CELL_AW + 1;

  // ===========================================================================
  // Cells held by the users, from hand-out to accepted return
  // ===========================================================================

  logic [  CELLS-1:0] held_q;
  logic [COUNT_W-1:0] held_count;
  logic [  LANES-1:0] free_fire;

  assign held_count = COUNT_W'($countones(held_q));

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      take_fire[port] = stash_take[port] && stash_valid[port];
      take_when_valid[port] = !stash_take[port] || stash_valid[port];
      take_of_pool_cell[port] = (32'(stash_cell[port]) < CELLS)
          && !held_q[stash_cell[port][CELL_AW-1:0]];
    end
    takes_distinct = 1'b1;
    for (int unsigned first = 0; first < NP; first++) begin
      for (int unsigned second = first + 1; second < NP; second++) begin
        if (take_fire[first] && take_fire[second] && (stash_cell[first] == stash_cell[second])) begin
          takes_distinct = 1'b0;
        end
      end
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      free_fire[lane] = free_valid[lane] && free_ready[lane];
      free_of_held_cell[lane] = (32'(free_cell[lane]) < CELLS)
          && held_q[free_cell[lane][CELL_AW-1:0]];
    end
    frees_distinct = 1'b1;
    for (int unsigned first = 0; first < LANES; first++) begin
      for (int unsigned second = first + 1; second < LANES; second++) begin
        if (free_valid[first] && free_valid[second] && (free_cell[first] == free_cell[second])) begin
          frees_distinct = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (take_fire[port]) begin
          held_q[stash_cell[port][CELL_AW-1:0]] <= 1'b1;
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (free_fire[lane]) begin
          held_q[free_cell[lane][CELL_AW-1:0]] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Starvation while the pool still owns a cell
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_wait <= '0;
    end else if ((held_count == COUNT_W'(CELLS)) || (stash_valid != '0)) begin
      starve_wait <= '0;
    end else if (starve_wait != '1) begin
      starve_wait <= starve_wait + 1'b1;
    end
  end

endmodule
