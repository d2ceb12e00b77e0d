// =============================================================================
// jm_release_fv.sv : packet release lane proof harness
// =============================================================================

module jm_release_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     release_valid,
    input release_t release_req,
    input logic     lookup_grant,
    input logic     cell_free_ready,
    input logic     id_free_ready
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                     release_ready;
  logic                     lookup_valid;
  pkt_id_t                  lookup_id;
  logic    [CELL_IDX_W-1:0] lookup_index;
  cell_t                    lookup_cell;
  logic                     cell_free_valid;
  cell_t                    cell_free;
  logic                     id_free_valid;
  pkt_id_t                  id_free;

  jm_pktbuf_release #(
      .CFG(CFG)
  ) u_release (
      .clk            (clk),
      .rst_n          (rst_n),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_req    (release_req),
      .lookup_valid   (lookup_valid),
      .lookup_id      (lookup_id),
      .lookup_index   (lookup_index),
      .lookup_grant   (lookup_grant),
      .lookup_cell    (lookup_cell),
      .cell_free_valid(cell_free_valid),
      .cell_free_ready(cell_free_ready),
      .cell_free      (cell_free),
      .id_free_valid  (id_free_valid),
      .id_free_ready  (id_free_ready),
      .id_free        (id_free)
  );

  // Cell list read: the entry arrives the cycle after the grant
  pkt_id_t                  granted_id_q;
  logic    [CELL_IDX_W-1:0] granted_index_q;

  always_ff @(posedge clk) begin
    granted_id_q    <= lookup_id;
    granted_index_q <= lookup_index;
  end

  assign lookup_cell = {1'b1, granted_id_q[PKT_ID_W-1-:PORT_W], granted_id_q[3:0], granted_index_q};

  // ===========================================================================
  // Shadow
  // ===========================================================================

  logic release_well_formed;
  logic shadow_room;
  logic lookup_expected;
  logic cell_fire;
  logic cell_expected;
  logic id_fire;
  logic id_expected;
  logic drained;

  jm_release_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .release_valid      (release_valid),
      .release_ready      (release_ready),
      .release_req        (release_req),
      .lookup_valid       (lookup_valid),
      .lookup_id          (lookup_id),
      .lookup_index       (lookup_index),
      .lookup_grant       (lookup_grant),
      .cell_free_valid    (cell_free_valid),
      .cell_free_ready    (cell_free_ready),
      .cell_free          (cell_free),
      .id_free_valid      (id_free_valid),
      .id_free_ready      (id_free_ready),
      .id_free            (id_free),
      .release_well_formed(release_well_formed),
      .shadow_room        (shadow_room),
      .lookup_expected    (lookup_expected),
      .cell_fire          (cell_fire),
      .cell_expected      (cell_expected),
      .id_fire            (id_fire),
      .id_expected        (id_expected),
      .drained            (drained)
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
    if (rst_n && release_valid) begin
      assume (release_well_formed);
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(release_valid && !release_ready)) begin
        assume (release_valid && (release_req == $past(release_req)));
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (lookup_valid && lookup_grant) begin
        lookup_of_next_entry : assert (lookup_expected);
      end
      if (cell_fire) begin
        cells_freed_once_in_order : assert (cell_expected);
      end
      if (id_fire) begin
        id_freed_once_in_order : assert (id_expected);
      end
      shadow_never_overflows : assert (shadow_room);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // The lane's queues and walk registers are tied to the shadow's requests,
  // so that a one-step induction closes. The cell stream is followed from
  // the next cell to free: the cell queue holds the next cells in order, the
  // lookup in flight the one after, and the walk stands just past them.
  localparam int unsigned SHADOW_DEPTH = 8;
  localparam int unsigned SLOT_W = $clog2(SHADOW_DEPTH);
  localparam int unsigned POINTER_W = SLOT_W + 1;
  localparam int unsigned CELL_SLOTS = 4;
  localparam int unsigned POSITIONS = CELL_SLOTS + 2;

  typedef logic [POINTER_W-1:0] pointer_t;

  typedef struct packed {
    pointer_t              entry;
    logic [CELL_IDX_W-1:0] index;
  } position_t;

  function automatic release_t shadow_entry(pointer_t entry);
    return u_shadow.request_q[SLOT_W'(entry)];
  endfunction

  function automatic cell_t cell_at(position_t position);
    release_t request;
    request = shadow_entry(position.entry);
    return (position.index == '0) ? request.first_cell
        : {1'b1, request.id[PKT_ID_W-1-:PORT_W], request.id[3:0], position.index};
  endfunction

  logic      [          1:0] request_level;
  logic                      request_read;
  logic                      request_write;
  logic      [          2:0] cell_level;
  logic      [          1:0] cell_read;
  logic      [          1:0] cell_write;
  logic      [          1:0] id_level;
  logic                      id_read;
  logic                      id_write;
  pointer_t                  walk_entry;
  pointer_t                  started;
  position_t                 walk_position;
  release_t                  walk_request;
  position_t                 lookup_position;
  release_t                  lookup_request;
  position_t [POSITIONS-1:0] stream;
  logic      [          2:0] in_flight;

  assign request_level = u_release.u_request.g_flops.level_q;
  assign request_read  = u_release.u_request.g_flops.read_pointer_q;
  assign request_write = u_release.u_request.g_flops.write_pointer_q;
  assign cell_level    = u_release.u_cell.g_flops.level_q;
  assign cell_read     = u_release.u_cell.g_flops.read_pointer_q;
  assign cell_write    = u_release.u_cell.g_flops.write_pointer_q;
  assign id_level      = u_release.u_id.g_flops.level_q;
  assign id_read       = u_release.u_id.g_flops.read_pointer_q;
  assign id_write      = u_release.u_id.g_flops.write_pointer_q;

  always_comb begin
    walk_entry          = u_shadow.tail_q - pointer_t'(request_level);
    started             = walk_entry + pointer_t'(u_release.walking_q);
    walk_position.entry = walk_entry;
    walk_position.index = u_release.walking_q ? u_release.index_q : '0;
    walk_request        = shadow_entry(walk_entry);
    in_flight           = cell_level + 3'(u_release.inflight_q);
    stream[0].entry     = u_shadow.cell_entry_q;
    stream[0].index     = u_shadow.cell_index_q;
    for (int unsigned step = 1; step < POSITIONS; step++) begin
      if (stream[step-1].index + 1'b1 == shadow_entry(stream[step-1].entry).cell_count) begin
        stream[step].entry = stream[step-1].entry + 1'b1;
        stream[step].index = '0;
      end else begin
        stream[step].entry = stream[step-1].entry;
        stream[step].index = stream[step-1].index + 1'b1;
      end
    end
    lookup_position = stream[cell_level];
    lookup_request  = shadow_entry(lookup_position.entry);
  end

  always_comb begin
    if (started_q && rst_n) begin
      // FIFO bookkeeping
      request_fifo_level :
      assert ((request_level <= 2'd2)
          && (request_write == request_read + request_level[0])
          && (u_release.u_request.in_ready_q == (request_level != 2'd2)));
      cell_fifo_level :
      assert ((cell_level <= 3'd4)
          && (cell_write == cell_read + cell_level[1:0])
          && (u_release.u_cell.in_ready_q == (cell_level != 3'd4)));
      id_fifo_level :
      assert ((id_level <= 2'd2)
          && (id_write == id_read + id_level[0])
          && (u_release.u_id.in_ready_q == (id_level != 2'd2)));
      cell_credit_kept : assert (in_flight <= 3'd4);

      // Requests in the shadow and in the request queue
      open_releases_in_shadow :
      assert ((u_shadow.tail_q - u_shadow.cell_entry_q) < pointer_t'(SHADOW_DEPTH));
      cells_behind_walk : assert ((walk_entry - u_shadow.cell_entry_q) <= pointer_t'(in_flight));
      for (int unsigned slot = 0; slot < SHADOW_DEPTH; slot++) begin
        if (pointer_t'(slot) < u_shadow.tail_q - u_shadow.cell_entry_q) begin
          assert ((shadow_entry(u_shadow.cell_entry_q + pointer_t'(slot)).cell_count != '0) &&
                  (32'(shadow_entry(u_shadow.cell_entry_q + pointer_t'(slot)).cell_count) <=
                   CFG.max_cells_per_packet));
        end
      end
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (slot < 32'(request_level)) begin
          assert (u_release.u_request.g_flops.entry_q[1'(request_read+1'(slot))] ==
                  shadow_entry(walk_entry + pointer_t'(slot)));
        end
      end

      // IDs started and not yet freed
      ids_started : assert (pointer_t'(id_level) == started - u_shadow.id_entry_q);
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (slot < 32'(id_level)) begin
          assert (u_release.u_id.g_flops.entry_q[1'(id_read+1'(slot))] ==
                  shadow_entry(u_shadow.id_entry_q + pointer_t'(slot)).id);
        end
      end

      // Walk and the shadow's next lookup
      if (u_release.walking_q) begin
        walk_on_open_request :
        assert ((request_level != '0) && (u_release.index_q != '0)
            && (u_release.index_q < walk_request.cell_count));
        lookup_at_walk :
        assert ((u_shadow.lookup_entry_q == walk_entry)
            && (u_shadow.lookup_index_q == u_release.index_q));
      end else begin
        lookup_at_first_index : assert (u_shadow.lookup_index_q == CELL_IDX_W'(1));
        lookup_not_behind_walk :
        assert ((u_shadow.lookup_entry_q - walk_entry) <= pointer_t'(request_level));
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if (pointer_t'(slot) < u_shadow.lookup_entry_q - walk_entry) begin
            assert (shadow_entry(walk_entry + pointer_t'(slot)).cell_count == CELL_IDX_W'(1));
          end
        end
      end

      // Cells queued, then the lookup in flight, then the walk
      for (int unsigned step = 0; step < CELL_SLOTS; step++) begin
        if (step < 32'(cell_level)) begin
          assert (u_release.u_cell.g_flops.entry_q[2'(cell_read+2'(step))] ==
                  cell_at(stream[step]));
        end
      end
      for (int unsigned step = 0; step < POSITIONS - 1; step++) begin
        if (step < 32'(in_flight)) begin
          assert (stream[step].index < shadow_entry(stream[step].entry).cell_count);
        end
        if (step == 32'(in_flight)) begin
          assert (stream[step] == walk_position);
        end
      end
      if (u_release.inflight_q) begin
        lookup_in_flight :
        assert ((lookup_position.index != '0) && (granted_id_q == lookup_request.id)
            && (granted_index_q == lookup_position.index));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover_list_cell_freed : cover (cell_fire && (u_shadow.cell_index_q == CELL_IDX_W'(2)));
      cover_id_freed : cover (id_fire);
      cover_lookup : cover (lookup_valid && lookup_grant && lookup_expected);
      cover_drained_after_release : cover (drained && (u_shadow.tail_q == pointer_t'(3)));
    end
  end

endmodule
