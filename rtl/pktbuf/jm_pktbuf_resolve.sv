// =============================================================================
// jm_pktbuf_resolve.sv : request queue and cell resolution of a read port
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf_resolve
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG       = JM_CFG_FULL,
    parameter  int unsigned OUT_DEPTH = 4,
    localparam int unsigned NP        = CFG.num_ports,
    localparam int unsigned BANK_W    = $clog2(CFG.num_banks),
    localparam int unsigned ROW_W     = $clog2(CFG.num_cells) - BANK_W + 3,
    localparam int unsigned LEVEL_W   = $clog2(OUT_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Requests by packet, cell index and beat within the cell
    input  logic                     req_valid,
    output logic                     req_ready,
    input  pkt_id_t                  req_id,
    input  cell_t                    req_first_cell,
    input  logic    [CELL_IDX_W-1:0] req_cell_index,
    input  logic    [           2:0] req_beat,

    // New cell lists, which retire a cached cell of their packet ID
    input logic    [NP-1:0] list_valid,
    input pkt_id_t [NP-1:0] list_id,

    // Cell list lookup
    output logic                     lookup_valid,
    output pkt_id_t                  lookup_id,
    output logic    [CELL_IDX_W-1:0] lookup_index,
    input  logic                     lookup_grant,
    input  cell_t                    lookup_cell,
    input  logic    [CELL_IDX_W-1:0] lookup_count,

    // Resolved requests, one a cycle while the port holds fewer than OUT_DEPTH
    input  logic [LEVEL_W-1:0] out_level,
    output logic               out_valid,
    output logic               out_in_range,
    output logic [ BANK_W-1:0] out_bank,
    output logic [  ROW_W-1:0] out_row
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned REQUEST_DEPTH = 2;

  typedef struct packed {
    pkt_id_t               id;
    cell_t                 first_cell;
    logic [CELL_IDX_W-1:0] cell_index;
    logic [2:0]            beat;
  } request_t;

  // ===========================================================================
  // Requests
  // ===========================================================================

  request_t request_in;
  logic     head_valid;
  logic     head_pop;
  request_t head;

  always_comb begin
    request_in            = '0;
    request_in.id         = req_id;
    request_in.first_cell = req_first_cell;
    request_in.cell_index = req_cell_index;
    request_in.beat       = req_beat;
  end

  jm_fifo #(
      .T    (request_t),
      .DEPTH(REQUEST_DEPTH)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  (request_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    ()
  );

  // ===========================================================================
  // Cached cell
  // ===========================================================================

  // The last looked-up cell serves the following requests in the same cell,
  // so a run of reads through one cell makes one lookup. The tag is set when
  // the lookup is granted and the cell arrives a cycle later, in time for a
  // request that hits the tag at once.
  logic                     cache_valid_q;
  pkt_id_t                  cache_id_q;
  logic    [CELL_IDX_W-1:0] cache_index_q;
  cell_t                    cache_cell_q;
  logic    [CELL_IDX_W-1:0] cache_count_q;
  logic                     cache_hit;
  logic                     cache_retire;
  logic                     head_retire;

  always_comb begin
    cache_retire = 1'b0;
    head_retire  = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      cache_retire |= list_valid[port] && (list_id[port] == cache_id_q);
      head_retire |= list_valid[port] && (list_id[port] == head.id);
    end
  end

  assign cache_hit = cache_valid_q && (head.id == cache_id_q) && (head.cell_index == cache_index_q);

  // ===========================================================================
  // Cell resolution
  // ===========================================================================

  // Every request spends one cycle here, with or without a lookup, so the
  // order is kept. A request issues only with room downstream.
  logic                   needs_lookup;
  logic                   credit;
  logic                   inflight_q;
  logic                   inflight_lookup_q;
  logic                   inflight_hit_q;
  cell_t                  inflight_first_cell_q;
  logic  [CELL_IDX_W-1:0] inflight_cell_index_q;
  logic  [           2:0] inflight_beat_q;
  cell_t                  resolved_cell;
  logic  [CELL_IDX_W-1:0] resolved_count;

  assign needs_lookup = (head.cell_index != '0) && !cache_hit;
  assign credit       = (32'(out_level) + 32'(inflight_q)) < OUT_DEPTH;
  assign lookup_valid = head_valid && needs_lookup && credit;
  assign lookup_id    = head.id;
  assign lookup_index = head.cell_index;
  assign head_pop     = head_valid && credit && (!needs_lookup || lookup_grant);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q    <= 1'b0;
      cache_valid_q <= 1'b0;
    end else begin
      inflight_q <= head_pop;
      if (head_pop && needs_lookup) begin
        cache_valid_q <= !head_retire;
      end else if (cache_retire) begin
        cache_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      inflight_lookup_q     <= needs_lookup;
      inflight_hit_q        <= (head.cell_index != '0) && cache_hit;
      inflight_first_cell_q <= head.first_cell;
      inflight_cell_index_q <= head.cell_index;
      inflight_beat_q       <= head.beat;
    end
    if (head_pop && needs_lookup) begin
      cache_id_q    <= head.id;
      cache_index_q <= head.cell_index;
    end
    if (inflight_q && inflight_lookup_q) begin
      cache_cell_q  <= lookup_cell;
      cache_count_q <= lookup_count;
    end
  end

  always_comb begin
    resolved_cell  = inflight_first_cell_q;
    resolved_count = '1;
    if (inflight_lookup_q) begin
      resolved_cell  = lookup_cell;
      resolved_count = lookup_count;
    end else if (inflight_hit_q) begin
      resolved_cell  = cache_cell_q;
      resolved_count = cache_count_q;
    end
  end

  // A request past the packet's cells is passed on to read no bank
  assign out_valid = inflight_q;
  assign out_in_range = !(inflight_lookup_q || inflight_hit_q)
      || (inflight_cell_index_q < resolved_count);
  assign out_bank = resolved_cell[BANK_W-1:0] + BANK_W'(inflight_beat_q);
  assign out_row = ROW_W'({(32'(resolved_cell) >> BANK_W), inflight_beat_q});

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  out_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) inflight_q |-> (32'(out_level) < OUT_DEPTH))
  else $error("%m: resolved request without room downstream");

  lookup_grant_only_when_asked :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_grant |-> lookup_valid)
  else $error("%m: lookup granted without a request");

  first_cell_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> (32'(req_first_cell) < CFG.num_cells))
  else $error("%m: first cell %0d past the cell count", req_first_cell);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      request_in
  ))
  else $error("%m: request changed before it was taken");

  cache_hit_resolves_from_cache :
  assert property (@(posedge clk) disable iff (!rst_n)
      inflight_q && inflight_hit_q |-> !inflight_lookup_q)
  else $error("%m: request both hit the cache and looked up");
`endif

endmodule
