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
  logic request_room;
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
      .request_room       (request_room),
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
      assume (request_room);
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
    end
  end

endmodule
