// =============================================================================
// jm_cells_fv.sv : free-cell pool proof harness
// =============================================================================

module jm_cells_fv
  import jm_pkg::*;
#(
    parameter int unsigned BOUND = 8
) (
    input logic clk,
    input logic rst_n,

    input logic  [1:0] stash_take,
    input logic  [5:0] free_valid,
    input cell_t [5:0] free_cell
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned LANES = FREE_LANES + NP;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic  [   NP-1:0] stash_valid;
  cell_t [   NP-1:0] stash_cell;
  logic  [LANES-1:0] free_ready;

  jm_cell_pool #(
      .CFG  (CFG),
      .LANES(LANES)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .stash_valid(stash_valid),
      .stash_cell (stash_cell),
      .stash_take (stash_take),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_cell  (free_cell)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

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
      assume (frees_distinct);
      for (int unsigned port = 0; port < NP; port++) begin
        assume (take_when_valid[port]);
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (free_valid[lane]) begin
          assume (free_of_held_cell[lane]);
        end
      end
    end
  end

  // Returns are held until taken
  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if ($past(free_valid[lane] && !free_ready[lane])) begin
          assume (free_valid[lane] && (free_cell[lane] == $past(free_cell[lane])));
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      no_cell_taken_twice_at_once : assert (takes_distinct);
      pool_never_starves_with_cells : assert (starve_wait <= 6'(BOUND));
    end
  end

  for (genvar port = 0; port < NP; port++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst_n && take_fire[port]) begin
        taken_cell_is_free : assert (take_of_pool_cell[port]);
      end
    end
  end

endmodule
