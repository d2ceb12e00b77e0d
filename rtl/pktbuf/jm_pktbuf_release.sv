// =============================================================================
// jm_pktbuf_release.sv : one release lane, cells and ID back to ingress
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf_release
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     release_req_t = release_t
) (
    input logic clk,
    input logic rst_n,

    // Release request
    input  logic         release_valid,
    output logic         release_ready,
    input  release_req_t release_req,

    // Cell list lookup
    output logic                     lookup_valid,
    output pkt_id_t                  lookup_id,
    output logic    [CELL_IDX_W-1:0] lookup_index,
    input  logic                     lookup_grant,
    input  cell_t                    lookup_cell,

    // Freed cell and ID
    output logic    cell_free_valid,
    input  logic    cell_free_ready,
    output cell_t   cell_free,
    output logic    id_free_valid,
    input  logic    id_free_ready,
    output pkt_id_t id_free
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REQUEST_DEPTH = 2;
  localparam int unsigned CELL_DEPTH = 4;
  localparam int unsigned ID_DEPTH = 2;
  localparam int unsigned CELL_LEVEL_W = $clog2(CELL_DEPTH + 1);

  // ===========================================================================
  // Requests
  // ===========================================================================

  logic         head_valid;
  logic         head_pop;
  release_req_t head;

  jm_fifo #(
      .T    (release_req_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (release_valid),
      .in_ready (release_ready),
      .in_data  (release_req),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    ()
  );

  // ===========================================================================
  // Walk
  // ===========================================================================

  // The first cell and the ID go out together, then list entries 1 to
  // count-1 are looked up one per cycle. A lookup issues only with room in
  // the cell queue for its result.
  logic                     walking_q;
  logic  [  CELL_IDX_W-1:0] index_q;
  logic                     inflight_q;
  logic  [CELL_LEVEL_W-1:0] cell_level;
  logic                     cell_credit;
  logic                     id_room;
  logic                     start;
  logic                     last_lookup;
  logic                     cell_push;
  cell_t                    cell_in;

  assign cell_credit  = (32'(cell_level) + 32'(inflight_q)) < CELL_DEPTH;
  assign start        = head_valid && !walking_q && !inflight_q && cell_credit && id_room;
  assign lookup_valid = walking_q && cell_credit;
  assign lookup_id    = head.id;
  assign lookup_index = index_q;
  assign last_lookup  = lookup_valid && lookup_grant && (index_q + 1'b1 == head.cell_count);
  assign head_pop     = (start && (head.cell_count <= 1)) || last_lookup;
  assign cell_push    = start || inflight_q;
  assign cell_in      = inflight_q ? lookup_cell : head.first_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walking_q  <= 1'b0;
      index_q    <= '0;
      inflight_q <= 1'b0;
    end else begin
      inflight_q <= lookup_valid && lookup_grant;
      if (start) begin
        walking_q <= (head.cell_count > 1);
        index_q   <= CELL_IDX_W'(1);
      end else if (lookup_valid && lookup_grant) begin
        walking_q <= !last_lookup;
        index_q   <= index_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Output queues
  // ===========================================================================

  jm_fifo #(
      .T    (cell_t),
      .DEPTH(CELL_DEPTH)
  ) u_cell (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cell_push),
      .in_ready (),
      .in_data  (cell_in),
      .out_valid(cell_free_valid),
      .out_ready(cell_free_ready),
      .out_data (cell_free),
      .level    (cell_level)
  );

  jm_fifo #(
      .T    (pkt_id_t),
      .DEPTH(ID_DEPTH)
  ) u_id (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_ready (id_room),
      .in_data  (head.id),
      .out_valid(id_free_valid),
      .out_ready(id_free_ready),
      .out_data (id_free),
      .level    ()
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  release_has_cells :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> (release_req.cell_count != '0)
      && (32'(release_req.cell_count) <= CFG.max_cells_per_packet))
  else $error("%m: release of %0d cells", release_req.cell_count);

  cell_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cell_push |-> (32'(cell_level) < CELL_DEPTH))
  else $error("%m: cell queue overflow");

  one_cell_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(start && inflight_q))
  else $error("%m: two cells pushed in one cycle");

  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid && !release_ready |=> release_valid && $stable(
      release_req
  ))
  else $error("%m: release changed before it was taken");
`endif

endmodule
