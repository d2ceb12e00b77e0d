// =============================================================================
// jm_ingress_owned.sv : cells of open frames, returned when a frame drops
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_ingress_owned
  import jm_pkg::*;
#(
    parameter int unsigned OWNED_DEPTH = 64,
    parameter int unsigned CLOSE_DEPTH = 20,
    parameter int unsigned MARK_W      = 16
) (
    input logic clk,
    input logic rst_n,

    // Cells as the port takes them
    input  logic  alloc,
    input  cell_t alloc_cell,
    output logic  owned_room,

    // Frames as they close, with the write-stream place after their last beat
    input  logic                  close,
    input  logic [CELL_IDX_W-1:0] close_count,
    input  logic                  close_dropped,
    input  logic [LOCAL_ID_W-1:0] close_id,
    input  logic [    MARK_W-1:0] close_mark,
    output logic                  close_room,

    // Places of the port's oldest beat not yet written, in the output
    // register and in the window or queue, and which of the two is older
    input logic [MARK_W-1:0] oldest_taken,
    input logic [MARK_W-1:0] oldest_queued,
    input logic              taken_older,

    // Cells and ID of dropped frames
    output logic                   return_cell_valid,
    input  logic                   return_cell_ready,
    output cell_t                  return_cell,
    output logic                   return_id_valid,
    input  logic                   return_id_ready,
    output logic  [LOCAL_ID_W-1:0] return_id
);

  // ===========================================================================
  // Queues
  // ===========================================================================

  typedef struct packed {
    logic [CELL_IDX_W-1:0] count;
    logic                  dropped;
    logic [LOCAL_ID_W-1:0] id;
    logic [MARK_W-1:0]     mark;
  } close_t;

  // Every cell taken is queued here in order. When a frame closes, its cells
  // are skipped if it was accepted and given back if it was dropped. A
  // dropped frame waits until its beats have been written, so a stale
  // write can never land in a cell that has been handed out again.
  logic owned_valid;
  logic owned_pop;
  cell_t owned_head;
  close_t close_in;
  logic close_valid;
  logic close_pop;
  close_t close_head;
  logic [CELL_IDX_W-1:0] closed_q;
  logic drained;

  jm_fifo #(
      .T    (cell_t),
      .DEPTH(OWNED_DEPTH)
  ) u_owned (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (alloc),
      .in_ready (owned_room),
      .in_data  (alloc_cell),
      .out_valid(owned_valid),
      .out_ready(owned_pop),
      .out_data (owned_head),
      .level    ()
  );

  always_comb begin
    close_in         = '0;
    close_in.count   = close_count;
    close_in.dropped = close_dropped;
    close_in.id      = close_id;
    close_in.mark    = close_mark;
  end

  jm_fifo #(
      .T    (close_t),
      .DEPTH(CLOSE_DEPTH)
  ) u_close (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (close),
      .in_ready (close_room),
      .in_data  (close_in),
      .out_valid(close_valid),
      .out_ready(close_pop),
      .out_data (close_head),
      .level    ()
  );

  // A beat before the mark is still waiting to be written
  function automatic logic still_queued(logic [MARK_W-1:0] first_waiting,
                                        logic [MARK_W-1:0] target);
    logic [MARK_W-1:0] distance;
    distance = first_waiting - target;
    return distance[MARK_W-1];
  endfunction

  // Both places are compared with the mark before the older one is known, so
  // the two subtractions do not follow each other.
  logic taken_drained;
  logic queued_drained;

  assign taken_drained  = !still_queued(oldest_taken, close_head.mark);
  assign queued_drained = !still_queued(oldest_queued, close_head.mark);
  assign drained        = taken_older ? taken_drained : queued_drained;

  always_comb begin
    owned_pop         = 1'b0;
    close_pop         = 1'b0;
    return_cell_valid = 1'b0;
    return_id_valid   = 1'b0;
    if (close_valid) begin
      if (!close_head.dropped) begin
        owned_pop = 1'b1;
        close_pop = (closed_q + 1'b1 == close_head.count);
      end else if (drained) begin
        if (closed_q != close_head.count) begin
          return_cell_valid = owned_valid;
          owned_pop         = owned_valid && return_cell_ready;
        end else begin
          return_id_valid = 1'b1;
          close_pop       = return_id_ready;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
    end else if (close_pop) begin
      closed_q <= '0;
    end else if (owned_pop) begin
      closed_q <= closed_q + 1'b1;
    end
  end

  assign return_cell = owned_head;
  assign return_id   = close_head.id;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  owned_covers_close :
  assert property (@(posedge clk) disable iff (!rst_n) owned_pop |-> owned_valid)
  else $error("%m: closed frame has fewer owned cells than its count");

  owned_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> owned_room)
  else $error("%m: cell taken without room");

  close_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> close_room)
  else $error("%m: frame closed without room");
`endif

endmodule
