// =============================================================================
// jm_cell_pool.sv : banked free-cell list with per-port stashes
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

    // Ready cells, one stash per port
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
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned STORE_W = CELL_AW - BANK_W;
  localparam int unsigned BANK_DEPTH = CELLS / BANKS;
  localparam int unsigned LANE_DEPTH = 2;
  localparam int unsigned STASH_DEPTH = 2;
  localparam int unsigned FRESH_W = CELL_AW + 1;

  typedef logic [STORE_W-1:0] stored_t;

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
  // Free banks, by the low cell bits
  // ===========================================================================

  logic    [BANKS-1:0][LANES-1:0] bank_request;
  logic    [BANKS-1:0][LANES-1:0] bank_grant;
  logic    [BANKS-1:0]            bank_push;
  stored_t [BANKS-1:0]            bank_push_data;
  logic    [BANKS-1:0]            bank_in_ready;
  logic    [BANKS-1:0]            bank_valid;
  logic    [BANKS-1:0]            bank_pop;
  stored_t [BANKS-1:0]            bank_head;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        bank_request[bank][lane] = lane_valid[lane] && (lane_cell[lane][BANK_W-1:0] == BANK_W'(bank));
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    jm_rr_arb #(
        .N(LANES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (bank_request[bank]),
        .advance    (1'b1),
        .grant      (bank_grant[bank]),
        .grant_valid(bank_push[bank]),
        .grant_index()
    );

    always_comb begin
      bank_push_data[bank] = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        bank_push_data[bank] |= bank_grant[bank][lane] ? lane_cell[lane][CELL_AW-1:BANK_W] : '0;
      end
    end

    jm_fifo #(
        .T    (stored_t),
        .DEPTH(BANK_DEPTH)
    ) u_bank (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (bank_push[bank]),
        .in_ready (bank_in_ready[bank]),
        .in_data  (bank_push_data[bank]),
        .out_valid(bank_valid[bank]),
        .out_ready(bank_pop[bank]),
        .out_data (bank_head[bank]),
        .level    ()
    );
  end

  always_comb begin
    lane_pop = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      lane_pop |= bank_grant[bank];
    end
  end

  // ===========================================================================
  // Stash refill
  // ===========================================================================

  // Never-used cells come from the counter until it runs out, so no sweep is
  // needed after reset. After that each port reads one bank per cycle, with
  // the port-to-bank map rotating every cycle.
  logic  [FRESH_W-1:0]             fresh_q;
  logic  [FRESH_W-1:0]             fresh_next;
  logic  [ BANK_W-1:0]             rotate_q;
  logic                            fresh_left;
  logic  [     NP-1:0]             stash_room;
  logic  [     NP-1:0]             refill;
  cell_t [     NP-1:0]             refill_cell;
  logic  [     NP-1:0][BANK_W-1:0] port_bank;

  assign fresh_left = (fresh_q < FRESH_W'(CELLS));

  always_comb begin
    logic [FRESH_W-1:0] offer;
    offer       = fresh_q;
    refill      = '0;
    refill_cell = '0;
    bank_pop    = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      port_bank[port] = BANK_W'(port) + rotate_q;
      if (fresh_left) begin
        if (stash_room[port] && (offer < FRESH_W'(CELLS))) begin
          refill[port]      = 1'b1;
          refill_cell[port] = cell_t'(offer);
          offer             = offer + 1'b1;
        end
      end else if (stash_room[port] && bank_valid[port_bank[port]]) begin
        refill[port]              = 1'b1;
        refill_cell[port]         = cell_t'({bank_head[port_bank[port]], port_bank[port]});
        bank_pop[port_bank[port]] = 1'b1;
      end
    end
    fresh_next = offer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q  <= '0;
      rotate_q <= '0;
    end else begin
      fresh_q  <= fresh_next;
      rotate_q <= rotate_q + 1'b1;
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
        .out_valid(stash_valid[port]),
        .out_ready(stash_take[port]),
        .out_data (stash_cell[port]),
        .level    ()
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (CELLS == (1 << CELL_AW) && CELLS >= 2 * BANKS)
    else $fatal(1, "%m: cell count %0d must be a power of two of at least %0d", CELLS, 2 * BANKS);
    assert (NP <= BANKS)
    else $fatal(1, "%m: more ports than free banks");
  end

  // Shadow of the cells that are out of the pool
  logic [CELLS-1:0] shadow_out_q;
  logic [   NP-1:0] handout_twice;
  logic [BANKS-1:0] free_twice;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      handout_twice[port] = refill[port] && shadow_out_q[refill_cell[port][CELL_AW-1:0]];
    end
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      free_twice[bank] = bank_push[bank] && !shadow_out_q[{bank_push_data[bank], BANK_W'(bank)}];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_out_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (refill[port]) begin
          shadow_out_q[refill_cell[port][CELL_AW-1:0]] <= 1'b1;
        end
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_push[bank]) begin
          shadow_out_q[{bank_push_data[bank], BANK_W'(bank)}] <= 1'b0;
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

  bank_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_push & ~bank_in_ready) == '0)
  else $error("%m: free bank full");

  logic [LANES-1:0] free_out_of_range;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      free_out_of_range[lane] = free_valid[lane] && (32'(free_cell[lane]) >= CELLS);
    end
  end

  free_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) free_out_of_range == '0)
  else $error("%m: returned cell past the cell count");

  fresh_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) fresh_q <= FRESH_W'(CELLS))
  else $error("%m: fresh counter past the cell count");
`endif

endmodule
