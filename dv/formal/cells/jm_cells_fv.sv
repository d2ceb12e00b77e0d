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
  // Invariants
  // ===========================================================================

  // Induction needs the pool's own bookkeeping: every cell is in exactly one
  // place, which is the fresh range of its class, a user, a return lane, a
  // free class or a stash, and every offer is the head of the class it is
  // drawn from. The invariants are asserted, not assumed, so the proof covers
  // them too. Class count and FIFO depths repeat those of jm_cell_pool, and a
  // change there fails the proof rather than passing it.
  localparam int unsigned CELLS = CFG.num_cells;
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned CLASSES = 16;
  localparam int unsigned START_W = 4;
  localparam int unsigned CLASS_DEPTH = CELLS / CLASSES;
  localparam int unsigned PLACES = 2 * LANES + CLASSES * CLASS_DEPTH + 2 * NP;

  logic  [          PLACES-1:0] place_used;
  cell_t [          PLACES-1:0] place_cell;
  logic  [LANES+CLASSES+NP-1:0] fifo_consistent;

  // A FIFO slot is used when it lies within level of the read pointer
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_view
    logic [1:0] level;
    logic       read_pointer;
    logic       write_pointer;
    logic       ready;

    assign level         = u_pool.g_lane[lane].u_lane.g_flops.level_q;
    assign read_pointer  = u_pool.g_lane[lane].u_lane.g_flops.read_pointer_q;
    assign write_pointer = u_pool.g_lane[lane].u_lane.g_flops.write_pointer_q;
    assign ready         = u_pool.g_lane[lane].u_lane.in_ready_q;

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign place_used[2*lane+slot] = 2'(1'(slot - read_pointer)) < level;
      assign place_cell[2*lane+slot] = u_pool.g_lane[lane].u_lane.g_flops.entry_q[slot];
    end

    assign fifo_consistent[lane] = (level <= 2) && (write_pointer == 1'(read_pointer + level))
        && (ready == (level != 2));
  end

  // A class holds one cell at the proof size, so its pointers stay at zero
  for (genvar index = 0; index < CLASSES; index++) begin : g_class_view
    localparam int unsigned BASE = 2 * LANES + CLASS_DEPTH * index;

    logic level;
    logic read_pointer;
    logic write_pointer;
    logic ready;

    assign level = u_pool.g_class[index].u_queue.g_flops.level_q;
    assign read_pointer = u_pool.g_class[index].u_queue.g_flops.read_pointer_q;
    assign write_pointer = u_pool.g_class[index].u_queue.g_flops.write_pointer_q;
    assign ready = u_pool.g_class[index].u_queue.in_ready_q;

    assign place_used[BASE] = level;
    assign place_cell[BASE] = cell_t'(index);

    assign fifo_consistent[LANES+index] = !read_pointer && !write_pointer && (ready == !level)
        && (!level || (u_pool.g_class[index].u_queue.g_flops.entry_q[0] == '0));
  end

  for (genvar port = 0; port < NP; port++) begin : g_stash_view
    localparam int unsigned BASE = 2 * LANES + CLASSES * CLASS_DEPTH + 2 * port;

    logic [1:0] level;
    logic       read_pointer;
    logic       write_pointer;
    logic       ready;

    assign level         = u_pool.g_stash[port].u_stash.g_flops.level_q;
    assign read_pointer  = u_pool.g_stash[port].u_stash.g_flops.read_pointer_q;
    assign write_pointer = u_pool.g_stash[port].u_stash.g_flops.write_pointer_q;
    assign ready         = u_pool.g_stash[port].u_stash.in_ready_q;

    for (genvar slot = 0; slot < 2; slot++) begin : g_slot
      assign place_used[BASE+slot] = 2'(1'(slot - read_pointer)) < level;
      assign place_cell[BASE+slot] = u_pool.g_stash[port].u_stash.g_flops.entry_q[slot];
    end

    assign fifo_consistent[LANES+CLASSES+port] = (level <= 2)
        && (write_pointer == 1'(read_pointer + level)) && (ready == (level != 2));
  end

  logic [CELLS-1:0]             cell_once;
  logic [CELLS-1:0][PLACES+1:0] cell_where;
  logic                         places_in_range;
  logic [   NP-1:0]             offer_current;

  // Cells are matched on their low bits, and places_in_range clears the rest
  always_comb begin
    places_in_range = 1'b1;
    for (int unsigned place = 0; place < PLACES; place++) begin
      if (place_used[place] && (32'(place_cell[place]) >= CELLS)) begin
        places_in_range = 1'b0;
      end
    end
    for (int unsigned index = 0; index < CELLS; index++) begin
      cell_where[index][PLACES]   = (32'(u_pool.fresh_q[index%CLASSES]) <= index / CLASSES);
      cell_where[index][PLACES+1] = u_shadow.held_q[index];
      for (int unsigned place = 0; place < PLACES; place++) begin
        cell_where[index][place] = place_used[place]
            && (place_cell[place][CELL_AW-1:0] == CELL_AW'(index));
      end
      cell_once[index] = (cell_where[index] != '0)
          && ((cell_where[index] & (cell_where[index] - 1'b1)) == '0);
    end
    for (int unsigned port = 0; port < NP; port++) begin
      offer_current[port] = !u_pool.offer_valid_q[port]
          || (u_pool.class_valid[u_pool.own_class[port]]
              && (u_pool.class_cell[u_pool.own_class[port]] == u_pool.offer_cell_q[port]));
    end
  end

  // Checked on the present state, unlike the clocked properties, so that a
  // one-step induction can use them
  always_comb begin
    if (rst_n) begin
      fifos_consistent : assert (&fifo_consistent);
      cells_in_range : assert (places_in_range);
      every_cell_in_one_place : assert (&cell_once);
      offers_are_class_heads : assert (&offer_current);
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
