// =============================================================================
// jm_capdma_blocks.sv : staging block allocation and release
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_blocks
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned SB  = CFG.staging_blocks
) (
    input logic clk,
    input logic rst_n,

    // Allocation by the copy engine
    input  logic      alloc,
    output logic      alloc_available,
    output block_id_t alloc_block,

    // Blocks closed by a copy step or a flush
    input logic      close_valid,
    input block_id_t close_block,
    input logic      flush_close_valid,
    input block_id_t flush_close_block,

    // Bursts queued and retired
    input  logic      burst_push,
    input  block_id_t burst_block,
    input  logic      block_retire_valid,
    input  block_id_t block_retire,
    output logic      block_freed
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SB_W = (SB > 1) ? $clog2(SB) : 1;
  localparam int unsigned SB_COUNT_W = $clog2(SB + 1);
  localparam int unsigned OUTSTANDING_W = 8;

  // ===========================================================================
  // Allocation
  // ===========================================================================

  logic      [SB_COUNT_W-1:0] fresh_q;
  logic                       free_valid;
  block_id_t                  free_head;
  logic                       free_pop;
  logic                       free_push;
  block_id_t                  free_block;
  logic                       free_in_ready;

  assign alloc_available = (32'(fresh_q) < SB) || free_valid;
  assign alloc_block     = (32'(fresh_q) < SB) ? block_id_t'(fresh_q) : free_head;
  assign free_pop        = alloc && (32'(fresh_q) >= SB);

  jm_fifo #(
      .T    (block_id_t),
      .DEPTH(SB)
  ) u_free (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_push),
      .in_ready (free_in_ready),
      .in_data  (free_block),
      .out_valid(free_valid),
      .out_ready(free_pop),
      .out_data (free_head),
      .level    ()
  );

  // ===========================================================================
  // Lifetime
  // ===========================================================================

  logic [  SB-1:0]                    closed_q;
  logic [  SB-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic [  SB-1:0]                    idle_q;
  logic [  SB-1:0]                    free_candidate;
  logic [  SB-1:0]                    free_below;
  logic [  SB-1:0]                    free_first;
  logic                               free_found;
  logic [SB_W-1:0]                    free_index;

  // Bursts are counted a cycle after they are queued. Until then their block
  // is kept from the free list.
  logic [  SB-1:0]                    burst_push_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_push_q <= '0;
    end else begin
      for (int unsigned index = 0; index < SB; index++) begin
        burst_push_q[index] <= burst_push && (32'(burst_block) == index);
      end
    end
  end

  // Lowest free block, by a prefix OR and a one-hot encode
  always_comb begin
    free_candidate = closed_q & idle_q & ~burst_push_q;
    free_below = free_candidate << 1;
    for (int unsigned span = 1; span < SB; span = span * 2) begin
      free_below = free_below | (free_below << span);
    end
    free_first = free_candidate & ~free_below;
    free_found = |free_candidate;
    free_index = '0;
    for (int unsigned index = 0; index < SB; index++) begin
      free_index |= free_first[index] ? SB_W'(index) : '0;
    end
  end

  assign free_push   = free_found;
  assign free_block  = block_id_t'(free_index);
  assign block_freed = free_found;

  always_ff @(posedge clk or negedge rst_n) begin
    logic [OUTSTANDING_W-1:0] outstanding;
    if (!rst_n) begin
      fresh_q       <= '0;
      closed_q      <= '0;
      outstanding_q <= '0;
      idle_q        <= '1;
    end else begin
      if (alloc && (32'(fresh_q) < SB)) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (free_found) begin
        closed_q[free_index] <= 1'b0;
      end
      for (int unsigned index = 0; index < SB; index++) begin
        if ((close_valid && (32'(close_block) == index))
            || (flush_close_valid && (32'(flush_close_block) == index))) begin
          closed_q[index] <= 1'b1;
        end
        outstanding = outstanding_q[index] + OUTSTANDING_W'(burst_push_q[index])
            - OUTSTANDING_W'(block_retire_valid && (32'(block_retire) == index));
        outstanding_q[index] <= outstanding;
        idle_q[index]        <= outstanding == '0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (SB <= (1 << BLOCK_ID_W))
    else $fatal(1, "%m: %0d staging blocks exceed the block ID", SB);
  end

  free_push_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> free_in_ready)
  else $error("%m: free list overflow");

  closed_block_not_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_valid |-> (32'(close_block) < SB) && !closed_q[close_block[SB_W-1:0]])
  else $error("%m: block closed twice");

  retire_of_busy_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      block_retire_valid |-> (32'(block_retire) < SB) && (outstanding_q[SB_W'(block_retire)] != '0))
  else $error("%m: retire of a block without bursts");

  for (genvar index = 0; index < SB; index++) begin : g_idle_checks
    idle_matches_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        idle_q[index] == (outstanding_q[index] == '0))
    else $error("%m: block %0d idle flag out of step with its bursts", index);
  end
`endif

endmodule
