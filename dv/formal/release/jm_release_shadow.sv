// =============================================================================
// jm_release_shadow.sv : expected cell stream of one packet release lane
// =============================================================================

module jm_release_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG   = JM_CFG_PROOF,
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    input logic     release_valid,
    input logic     release_ready,
    input release_t release_req,

    input logic                     lookup_valid,
    input pkt_id_t                  lookup_id,
    input logic    [CELL_IDX_W-1:0] lookup_index,
    input logic                     lookup_grant,

    input logic    cell_free_valid,
    input logic    cell_free_ready,
    input cell_t   cell_free,
    input logic    id_free_valid,
    input logic    id_free_ready,
    input pkt_id_t id_free,

    // Contract of the verdict side
    output logic release_well_formed,

    // Outputs checked against the expected streams
    output logic shadow_room,
    output logic lookup_expected,
    output logic cell_fire,
    output logic cell_expected,
    output logic id_fire,
    output logic id_expected,
    output logic drained
);

  // Pointers carry one bit above the slot index, so a full shadow is told
  // apart from an empty one.
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned POINTER_W = SLOT_W + 1;

  typedef logic [POINTER_W-1:0] pointer_t;

  // Cell list entries are a fixed function of the packet and the index, so
  // every entry of a packet differs from its first cell and from the others.
  function automatic cell_t list_cell(pkt_id_t id, logic [CELL_IDX_W-1:0] index);
    return {1'b1, id[PKT_ID_W-1-:PORT_W], id[3:0], index};
  endfunction

  // ===========================================================================
  // Requests taken
  // ===========================================================================

  release_t [     DEPTH-1:0] request_q;
  pointer_t                  tail_q;
  pointer_t                  cell_entry_q;
  logic     [CELL_IDX_W-1:0] cell_index_q;
  pointer_t                  id_entry_q;
  pointer_t                  lookup_entry_q;
  logic     [CELL_IDX_W-1:0] lookup_index_q;

  logic                      request_fire;
  pointer_t                  open_cells;
  pointer_t                  open_ids;
  release_t                  cell_head;
  release_t                  id_head;
  release_t                  lookup_head;
  logic                      lookup_open;
  logic                      lookup_fire;
  logic                      lookup_skip;
  logic                      last_cell;
  cell_t                     expected_cell;

  always_comb begin
    request_fire = release_valid && release_ready;
    cell_fire = cell_free_valid && cell_free_ready;
    id_fire = id_free_valid && id_free_ready;
    lookup_fire = lookup_valid && lookup_grant;
    open_cells = tail_q - cell_entry_q;
    open_ids = tail_q - id_entry_q;
    cell_head = request_q[SLOT_W'(cell_entry_q)];
    id_head = request_q[SLOT_W'(id_entry_q)];
    lookup_head = request_q[SLOT_W'(lookup_entry_q)];
    lookup_open = (lookup_entry_q != tail_q);
    expected_cell = (cell_index_q == '0) ? cell_head.first_cell :
        list_cell(cell_head.id, cell_index_q);
    last_cell = cell_fire && (cell_index_q + 1'b1 == cell_head.cell_count);

    // Packets of one cell need no lookup and are passed over one a cycle,
    // which is no slower than the lane starts them
    lookup_skip = lookup_open && (lookup_head.cell_count <= CELL_IDX_W'(1));

    release_well_formed = (release_req.cell_count != '0)
        && (32'(release_req.cell_count) <= CFG.max_cells_per_packet)
        && !release_req.first_cell[CELL_W-1];
    shadow_room = !request_fire || ((32'(open_cells) < DEPTH) && (32'(open_ids) < DEPTH));

    lookup_expected = lookup_open && (lookup_index_q < lookup_head.cell_count)
        && (lookup_id == lookup_head.id) && (lookup_index == lookup_index_q);
    cell_expected = (open_cells != '0) && (cell_free == expected_cell);
    id_expected = (open_ids != '0) && (id_free == id_head.id);
    drained = (open_cells == '0) && (open_ids == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q         <= '0;
      cell_entry_q   <= '0;
      cell_index_q   <= '0;
      id_entry_q     <= '0;
      lookup_entry_q <= '0;
      lookup_index_q <= CELL_IDX_W'(1);
    end else begin
      if (request_fire) begin
        tail_q <= tail_q + 1'b1;
      end
      if (cell_fire) begin
        cell_index_q <= last_cell ? '0 : cell_index_q + 1'b1;
      end
      if (last_cell) begin
        cell_entry_q <= cell_entry_q + 1'b1;
      end
      if (id_fire) begin
        id_entry_q <= id_entry_q + 1'b1;
      end
      if (lookup_fire) begin
        if (lookup_index_q + 1'b1 == lookup_head.cell_count) begin
          lookup_entry_q <= lookup_entry_q + 1'b1;
          lookup_index_q <= CELL_IDX_W'(1);
        end else begin
          lookup_index_q <= lookup_index_q + 1'b1;
        end
      end else if (lookup_skip) begin
        lookup_entry_q <= lookup_entry_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      request_q[SLOT_W'(tail_q)] <= release_req;
    end
  end

endmodule
