// =============================================================================
// jm_cell_pool.sv : free-cell list by start bank, with per-port stashes
// =============================================================================

// FIFO levels and grant indexes are left open where only handshakes are used
/* verilator lint_off PINCONNECTEMPTY */

module jm_cell_pool
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG   = JM_CFG_FULL,
    parameter int unsigned LANES = FREE_LANES + CFG.num_ports
) (
    input logic clk,
    input logic rst_n,

    // Ready cells, one offer per port
    output logic  [CFG.num_ports-1:0] stash_valid,
    output cell_t [CFG.num_ports-1:0] stash_cell,
    input  logic  [CFG.num_ports-1:0] stash_take,

    // Returned cells
    input  logic  [LANES-1:0] free_valid,
    output logic  [LANES-1:0] free_ready,
    input  cell_t [LANES-1:0] free_cell
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned CELLS = CFG.num_cells;
  localparam int unsigned CELL_AW = $clog2(CELLS);
  localparam int unsigned CLASSES = CFG.num_banks;
  localparam int unsigned START_W = $clog2(CLASSES);
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_W = 2;
  localparam int unsigned SLOT_STEP = GROUPS / NP;
  localparam int unsigned REFILLS = 2 * SLOT_STEP;
  localparam int unsigned CLASS_DEPTH = CELLS / CLASSES;
  localparam int unsigned STORE_W = (CELL_AW > START_W) ? CELL_AW - START_W : 1;
  localparam int unsigned FRESH_W = $clog2(CLASS_DEPTH + 1);
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned STASH_DEPTH = 2;

  typedef logic [STORE_W-1:0] stored_t;
  typedef logic [START_W-1:0] class_t;

  function automatic stored_t upper_bits(input cell_t number);
    return stored_t'((32'(number) & (CELLS - 1)) >> START_W);
  endfunction

  function automatic cell_t join_cell(input stored_t upper, input class_t index);
    return cell_t'((32'(upper) << START_W) | 32'(index));
  endfunction

  // ===========================================================================
  // Return lanes
  // ===========================================================================

  logic  [LANES-1:0] lane_valid;
  logic  [LANES-1:0] lane_pop;
  cell_t [LANES-1:0] lane_cell;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    jm_fifo #(
        .T    (cell_t),
        .DEPTH(LANE_DEPTH)
    ) u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (free_valid[lane]),
        .in_ready (free_ready[lane]),
        .in_data  (free_cell[lane]),
        .out_valid(lane_valid[lane]),
        .out_ready(lane_pop[lane]),
        .out_data (lane_cell[lane]),
        .level    ()
    );
  end

  // ===========================================================================
  // Free classes, one per start bank
  // ===========================================================================

  // A cell's class is its start bank, the low bits of its number. Each class
  // hands out its never-used cells from a counter until it runs out, so no
  // sweep is needed after reset, and then its returned cells in order.
  logic    [CLASSES-1:0][  LANES-1:0] class_request;
  logic    [CLASSES-1:0][  LANES-1:0] class_grant;
  logic    [CLASSES-1:0]              class_push;
  stored_t [CLASSES-1:0]              class_push_data;
  logic    [CLASSES-1:0]              class_in_ready;
  logic    [CLASSES-1:0]              queue_valid;
  logic    [CLASSES-1:0]              queue_pop;
  stored_t [CLASSES-1:0]              queue_head;
  logic    [CLASSES-1:0][FRESH_W-1:0] fresh_q;
  logic    [CLASSES-1:0]              fresh_left;
  logic    [CLASSES-1:0]              class_valid;
  cell_t   [CLASSES-1:0]              class_cell;
  logic    [CLASSES-1:0]              class_pop;

  always_comb begin
    for (int unsigned index = 0; index < CLASSES; index++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        class_request[index][lane] = lane_valid[lane]
            && (lane_cell[lane][START_W-1:0] == class_t'(index));
      end
    end
  end

  for (genvar index = 0; index < CLASSES; index++) begin : g_class
    jm_rr_arb #(
        .N(LANES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (class_request[index]),
        .advance    (1'b1),
        .grant      (class_grant[index]),
        .grant_valid(class_push[index]),
        .grant_index()
    );

    always_comb begin
      class_push_data[index] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        class_push_data[index] |= class_grant[index][lane] ? upper_bits(lane_cell[lane]) : '0;
      end
    end

    jm_fifo #(
        .T    (stored_t),
        .DEPTH(CLASS_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (class_push[index]),
        .in_ready (class_in_ready[index]),
        .in_data  (class_push_data[index]),
        .out_valid(queue_valid[index]),
        .out_ready(queue_pop[index]),
        .out_data (queue_head[index]),
        .level    ()
    );

    assign fresh_left[index] = (fresh_q[index] < FRESH_W'(CLASS_DEPTH));
    assign class_valid[index] = fresh_left[index] || queue_valid[index];
    assign class_cell[index] = join_cell(
        fresh_left[index] ? stored_t'(fresh_q[index]) : queue_head[index], class_t'(index)
    );
    assign queue_pop[index] = class_pop[index] && !fresh_left[index];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fresh_q[index] <= '0;
      end else if (class_pop[index] && fresh_left[index]) begin
        fresh_q[index] <= fresh_q[index] + 1'b1;
      end
    end
  end

  always_comb begin
    lane_pop = '0;
    for (int unsigned index = 0; index < CLASSES; index++) begin
      lane_pop |= class_grant[index];
    end
  end

  // ===========================================================================
  // Class schedule
  // ===========================================================================

  // A cycle of the rotation splits the classes by their low two bits. Every
  // port owns one class of the first quarter, whose head it is offered, and
  // the class it owns in the next cycle is left alone so that the offer can
  // be registered. The other two quarters refill the stashes, two classes a
  // port and slot, chosen so that each port meets every class within eight
  // cycles. With fewer than four ports, each port also takes the refill
  // classes of the slots no port uses.
  // A class of the offered quarter moves by four banks from port to port and
  // by one bank from cycle to cycle, so a port that takes its offer starts
  // its cell one bank further on for every cycle that has passed.
  logic   [START_W-1:0]              rotate_q;
  class_t [     NP-1:0]              own_class;
  class_t [     NP-1:0]              next_class;
  class_t [     NP-1:0][REFILLS-1:0] refill_class;

  always_comb begin
    logic               block_odd;
    logic [GROUP_W-1:0] phase;
    logic [GROUP_W-1:0] slot;
    block_odd = rotate_q[GROUP_W];
    phase     = rotate_q[GROUP_W-1:0];
    for (int unsigned port = 0; port < NP; port++) begin
      slot             = GROUP_W'(port * SLOT_STEP);
      own_class[port]  = rotate_q + class_t'({slot, 2'b00});
      next_class[port] = rotate_q + class_t'({slot, 2'b01});
      for (int unsigned share = 0; share < SLOT_STEP; share++) begin
        slot = GROUP_W'(port * SLOT_STEP + share + 2 * 32'(block_odd));
        refill_class[port][2*share] = {slot, GROUP_W'(phase + 2'd2)};
        refill_class[port][2*share+1] = {GROUP_W'(slot + 2'd1), GROUP_W'(phase + 2'd3)};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= rotate_q + 1'b1;
    end
  end

  // ===========================================================================
  // Offers and stashes
  // ===========================================================================

  logic  [NP-1:0] offer_valid_q;
  cell_t [NP-1:0] offer_cell_q;
  logic  [NP-1:0] take_offer;
  logic  [NP-1:0] take_stash;
  logic  [NP-1:0] held_valid;
  cell_t [NP-1:0] held_cell;
  logic  [NP-1:0] stash_room;
  logic  [NP-1:0] refill;
  cell_t [NP-1:0] refill_cell;

  always_comb begin
    class_pop   = '0;
    refill      = '0;
    refill_cell = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      take_offer[port]  = stash_take[port] && offer_valid_q[port];
      take_stash[port]  = stash_take[port] && !offer_valid_q[port];
      stash_valid[port] = offer_valid_q[port] || held_valid[port];
      stash_cell[port]  = offer_valid_q[port] ? offer_cell_q[port] : held_cell[port];
      if (take_offer[port]) begin
        class_pop[own_class[port]] = 1'b1;
      end
      for (int unsigned choice = 0; choice < REFILLS; choice++) begin
        if (stash_room[port] && !refill[port] && class_valid[refill_class[port][choice]]) begin
          refill[port]                          = 1'b1;
          refill_cell[port]                     = class_cell[refill_class[port][choice]];
          class_pop[refill_class[port][choice]] = 1'b1;
        end
      end
    end
  end

  // The class offered next is popped by no one in this cycle, so its head
  // is still the same when the offer is presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        offer_valid_q[port] <= class_valid[next_class[port]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      offer_cell_q[port] <= class_cell[next_class[port]];
    end
  end

  for (genvar port = 0; port < NP; port++) begin : g_stash
    jm_fifo #(
        .T    (cell_t),
        .DEPTH(STASH_DEPTH)
    ) u_stash (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (refill[port]),
        .in_ready (stash_room[port]),
        .in_data  (refill_cell[port]),
        .out_valid(held_valid[port]),
        .out_ready(take_stash[port]),
        .out_data (held_cell[port]),
        .level    ()
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CELLS == (1 << CELL_AW) && CLASSES == 16 && CELLS >= CLASSES)
    else $fatal(1, "%m: %0d cells cannot be split into 16 classes", CELLS);
    assert (NP == 1 || NP == 2 || NP == 4)
    else $fatal(1, "%m: %0d ports do not divide the class schedule", NP);
  end

  // Shadow of the cells that are out of the pool
  logic  [  CELLS-1:0] shadow_out_q;
  logic  [     NP-1:0] handout_twice;
  logic  [CLASSES-1:0] free_twice;
  logic  [     NP-1:0] offer_stale;
  cell_t [CLASSES-1:0] pushed_cell;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      handout_twice[port] = (take_offer[port] && shadow_out_q[offer_cell_q[port][CELL_AW-1:0]])
          || (refill[port] && shadow_out_q[refill_cell[port][CELL_AW-1:0]]);
      offer_stale[port] = offer_valid_q[port] && (!class_valid[own_class[port]]
          || (class_cell[own_class[port]] != offer_cell_q[port]));
    end
    for (int unsigned index = 0; index < CLASSES; index++) begin
      pushed_cell[index] = join_cell(class_push_data[index], class_t'(index));
      free_twice[index]  = class_push[index] && !shadow_out_q[pushed_cell[index][CELL_AW-1:0]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_out_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (take_offer[port]) begin
          shadow_out_q[offer_cell_q[port][CELL_AW-1:0]] <= 1'b1;
        end
        if (refill[port]) begin
          shadow_out_q[refill_cell[port][CELL_AW-1:0]] <= 1'b1;
        end
      end
      for (int unsigned index = 0; index < CLASSES; index++) begin
        if (class_push[index]) begin
          shadow_out_q[pushed_cell[index][CELL_AW-1:0]] <= 1'b0;
        end
      end
    end
  end

  no_cell_handed_out_twice :
  assert property (@(posedge clk) disable iff (!rst_n) handout_twice == '0)
  else $error("%m: cell handed out while already out: %b", handout_twice);

  no_cell_freed_twice :
  assert property (@(posedge clk) disable iff (!rst_n) free_twice == '0)
  else $error("%m: cell returned that was not out: %b", free_twice);

  offer_matches_class :
  assert property (@(posedge clk) disable iff (!rst_n) offer_stale == '0)
  else $error("%m: offer differs from the head of its class: %b", offer_stale);

  class_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) (class_push & ~class_in_ready) == '0)
  else $error("%m: free class full");

  logic [LANES-1:0] free_out_of_range;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      free_out_of_range[lane] = free_valid[lane] && (32'(free_cell[lane]) >= CELLS);
    end
  end

  free_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_out_of_range == '0)
  else $error("%m: returned cell past the cell count");

  for (genvar index = 0; index < CLASSES; index++) begin : g_class_checks
    if (CLASS_DEPTH + 1 < (1 << FRESH_W)) begin : g_fresh_check
      fresh_in_range :
      assert property (@(posedge clk) disable iff (!rst_n) fresh_q[index] <= FRESH_W'(CLASS_DEPTH))
      else $error("%m: fresh counter of class %0d past the class size", index);
    end
  end
`endif

endmodule
