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
    output logic request_room,

    // Outputs checked against the expected streams
    output logic lookup_expected,
    output logic cell_fire,
    output logic cell_expected,
    output logic id_fire,
    output logic id_expected,
    output logic drained
);

  localparam int unsigned POINTER_W = $clog2(DEPTH);

  // Cell list entries are a fixed function of the packet and the index, so
  // every entry of a packet differs from its first cell and from the others.
  function automatic cell_t list_cell(pkt_id_t id, logic [CELL_IDX_W-1:0] index);
    return {1'b1, id[PKT_ID_W-1-:PORT_W], id[3:0], index};
  endfunction

  // ===========================================================================
  // Requests taken and not yet released whole
  // ===========================================================================

  release_t [     DEPTH-1:0] request_q;
  logic     [   POINTER_W:0] count_q;
  logic     [ POINTER_W-1:0] head_q;
  logic     [ POINTER_W-1:0] id_head_q;
  logic     [   POINTER_W:0] ids_q;
  logic     [CELL_IDX_W-1:0] cell_index_q;
  logic     [CELL_IDX_W-1:0] lookup_next_q;
  logic     [ POINTER_W-1:0] lookup_head_q;
  logic                      request_fire;
  release_t                  head;
  release_t                  lookup_head;
  logic     [ POINTER_W-1:0] lookup_target;
  logic                      lookup_found;
  logic     [ POINTER_W-1:0] tail_q;
  release_t                  id_head;
  cell_t                     expected_cell;

  always_comb begin
    request_fire  = release_valid && release_ready;
    cell_fire     = cell_free_valid && cell_free_ready;
    id_fire       = id_free_valid && id_free_ready;
    head          = request_q[head_q];
    // Packets of one cell need no lookup and are passed over
    lookup_found  = 1'b0;
    lookup_target = tail_q;
    for (int unsigned step = 0; step < DEPTH; step++) begin
      logic [POINTER_W-1:0] index;
      index = lookup_head_q + POINTER_W'(step);
      if (!lookup_found && (POINTER_W'(step) < POINTER_W'(tail_q - lookup_head_q))
          && (request_q[index].cell_count > CELL_IDX_W'(1))) begin
        lookup_found  = 1'b1;
        lookup_target = index;
      end
    end
    lookup_head = request_q[lookup_target];
    id_head = request_q[id_head_q];
    expected_cell = (cell_index_q == '0) ? head.first_cell : list_cell(head.id, cell_index_q);

    release_well_formed = (release_req.cell_count != '0)
        && (32'(release_req.cell_count) <= CFG.max_cells_per_packet)
        && !release_req.first_cell[CELL_W-1];
    request_room = (32'(count_q) < DEPTH);

    lookup_expected = lookup_found && (lookup_id == lookup_head.id)
        && (lookup_index == lookup_next_q) && (lookup_index != '0)
        && (lookup_index < lookup_head.cell_count);
    cell_expected = (count_q != '0) && (cell_free == expected_cell);
    id_expected = (ids_q != '0) && (id_free == id_head.id);
    drained = (count_q == '0) && (ids_q == '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q       <= '0;
      head_q        <= '0;
      id_head_q     <= '0;
      ids_q         <= '0;
      cell_index_q  <= '0;
      lookup_next_q <= CELL_IDX_W'(1);
      lookup_head_q <= '0;
    end else begin
      logic last_cell;
      last_cell = cell_fire && (cell_index_q + 1'b1 == head.cell_count);
      count_q <= count_q + (POINTER_W + 1)'(request_fire) - (POINTER_W + 1)'(last_cell);
      ids_q   <= ids_q + (POINTER_W + 1)'(request_fire) - (POINTER_W + 1)'(id_fire);
      if (cell_fire) begin
        cell_index_q <= last_cell ? '0 : cell_index_q + 1'b1;
      end
      if (last_cell) begin
        head_q <= head_q + 1'b1;
      end
      if (id_fire) begin
        id_head_q <= id_head_q + 1'b1;
      end
      lookup_head_q <= lookup_target;
      if (lookup_valid && lookup_grant) begin
        if (lookup_next_q + 1'b1 == lookup_head.cell_count) begin
          lookup_next_q <= CELL_IDX_W'(1);
          lookup_head_q <= lookup_target + 1'b1;
        end else begin
          lookup_next_q <= lookup_next_q + 1'b1;
        end
      end
    end
  end

  // The tail follows the number of requests taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q <= '0;
    end else if (request_fire) begin
      tail_q <= tail_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request_fire) begin
      request_q[tail_q] <= release_req;
    end
  end

endmodule
