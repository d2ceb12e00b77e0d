// =============================================================================
// tb_release_sva.sv : random releases for the release lane checker
// =============================================================================

module tb_release_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 400;

  logic                      clk;
  logic                      rst_n;

  logic                      release_valid;
  logic                      release_ready;
  release_t                  release_req;
  logic                      lookup_valid;
  pkt_id_t                   lookup_id;
  logic     [CELL_IDX_W-1:0] lookup_index;
  logic                      lookup_grant;
  cell_t                     lookup_cell;
  logic                      cell_free_valid;
  logic                      cell_free_ready;
  cell_t                     cell_free;
  logic                      id_free_valid;
  logic                      id_free_ready;
  pkt_id_t                   id_free;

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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Verdict side, cell list and free lanes
  // ===========================================================================

  int unsigned requests;
  int unsigned cells_expected;
  int unsigned cells_freed;
  int unsigned ids_freed;
  bit          traffic;

  always @(negedge clk) begin
    if (rst_n) begin
      lookup_grant    <= 1'($urandom_range(3) != 0);
      cell_free_ready <= 1'($urandom_range(3) != 0);
      id_free_ready   <= 1'($urandom_range(3) != 0);
      if (!release_valid && traffic && ($urandom_range(3) == 0)) begin
        release_req <= '0;
        release_req.id <= pkt_id_t'($urandom);
        release_req.first_cell <= cell_t'($urandom_range(CFG.num_cells - 1));
        release_req.cell_count <= ($urandom_range(
            3
        ) == 0) ? CELL_IDX_W'($urandom_range(
            CFG.max_cells_per_packet, 1
        )) : CELL_IDX_W'($urandom_range(
            3, 1
        ));
        release_valid <= 1'b1;
      end
    end
  end

  // The entry of the last granted lookup, a cycle later
  always @(posedge clk) begin
    lookup_cell <= {1'b1, lookup_id[PKT_ID_W-1-:PORT_W], lookup_id[3:0], lookup_index};
    if (rst_n) begin
      if (release_valid && release_ready) begin
        release_valid <= 1'b0;
        requests++;
        cells_expected += 32'(release_req.cell_count);
      end
      if (cell_free_valid && cell_free_ready) begin
        cells_freed++;
      end
      if (id_free_valid && id_free_ready) begin
        ids_freed++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n           = 1'b0;
    traffic         = 1'b0;
    release_valid   = 1'b0;
    release_req     = '0;
    lookup_grant    = 1'b0;
    cell_free_ready = 1'b0;
    id_free_ready   = 1'b0;
    requests        = 0;
    cells_expected  = 0;
    cells_freed     = 0;
    ids_freed       = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    $display("releases %0d, cells freed %0d of %0d, IDs freed %0d", requests, cells_freed,
             cells_expected, ids_freed);
    if ((cells_freed != cells_expected) || (ids_freed != requests)) begin
      $display("FAIL: cells or IDs missing after the drain");
    end else if (requests == 0) begin
      $display("FAIL: no release taken");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_pktbuf_release jm_release_sva #(.CFG(CFG)) u_sva (.*);
