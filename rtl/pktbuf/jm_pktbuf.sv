// =============================================================================
// jm_pktbuf.sv : packet data banks, cell lists and releases
// =============================================================================

// Arbiter grant indexes are left open where the one-hot grant is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_pktbuf
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     write_t       = buf_write_t,
    parameter type     list_t        = cell_list_write_t,
    parameter type     read_t        = buf_read_t,
    parameter type     pair_t        = buf_pair_read_t,
    parameter type     release_req_t = release_t
) (
    input logic clk,
    input logic rst_n,

    // Ingress beat writes
    input  logic   [CFG.num_ports-1:0] write_valid,
    output logic   [CFG.num_ports-1:0] write_ready,
    input  write_t [CFG.num_ports-1:0] write_data,

    // Cell list writes
    input logic  [CFG.num_ports-1:0] cell_list_valid,
    input list_t [CFG.num_ports-1:0] cell_list,

    // Window reads, one port per engine, data in request order
    input  logic  [CFG.num_engines-1:0]             read_valid,
    output logic  [CFG.num_engines-1:0]             read_ready,
    input  read_t [CFG.num_engines-1:0]             read_req,
    output logic  [CFG.num_engines-1:0]             read_data_valid,
    output logic  [CFG.num_engines-1:0][BEAT_W-1:0] read_data,

    // Capture reads of two adjacent beats
    input  logic                 capture_valid,
    output logic                 capture_ready,
    input  pair_t                capture_req,
    output logic                 capture_data_valid,
    output logic  [2*BEAT_W-1:0] capture_data,

    // Packet releases
    input  logic         [RELEASE_PORTS-1:0] release_valid,
    output logic         [RELEASE_PORTS-1:0] release_ready,
    input  release_req_t [RELEASE_PORTS-1:0] release_req,

    // Cells and packet IDs back to ingress
    output logic    [FREE_LANES-1:0] cell_free_valid,
    input  logic    [FREE_LANES-1:0] cell_free_ready,
    output cell_t   [FREE_LANES-1:0] cell_free,
    output logic    [FREE_LANES-1:0] id_free_valid,
    input  logic    [FREE_LANES-1:0] id_free_ready,
    output pkt_id_t [FREE_LANES-1:0] id_free
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned BANK_W = $clog2(NB);
  localparam int unsigned CELL_AW = $clog2(CFG.num_cells);
  localparam int unsigned ROW_W = CELL_AW - BANK_W + 3;
  localparam int unsigned BANK_DEPTH = (CFG.num_cells / NB) * BEATS_PER_CELL;
  localparam int unsigned WAIT_W = 6;

  // Cell list requesters: engines, then capture, then release lanes
  localparam int unsigned CAPTURE_REQUESTER = NE;
  localparam int unsigned RELEASE_REQUESTER = NE + 1;
  localparam int unsigned REQUESTERS = NE + 1 + RELEASE_PORTS;

  // ===========================================================================
  // Cell lists
  // ===========================================================================

  logic    [REQUESTERS-1:0]                 lookup_valid;
  pkt_id_t [REQUESTERS-1:0]                 lookup_id;
  logic    [REQUESTERS-1:0][CELL_IDX_W-1:0] lookup_index;
  logic    [REQUESTERS-1:0]                 lookup_grant;
  cell_t   [REQUESTERS-1:0]                 lookup_cell;
  logic    [REQUESTERS-1:0][CELL_IDX_W-1:0] lookup_count;

  jm_cell_list #(
      .CFG       (CFG),
      .REQUESTERS(REQUESTERS),
      .list_t    (list_t)
  ) u_cell_list (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (cell_list_valid),
      .write       (cell_list),
      .lookup_valid(lookup_valid),
      .lookup_id   (lookup_id),
      .lookup_index(lookup_index),
      .lookup_grant(lookup_grant),
      .lookup_cell (lookup_cell),
      .lookup_count(lookup_count)
  );

  // ===========================================================================
  // Read ports
  // ===========================================================================

  logic    [NE-1:0]             engine_bank_valid;
  logic    [NE-1:0][BANK_W-1:0] engine_bank;
  logic    [NE-1:0][ ROW_W-1:0] engine_row;
  logic    [NE-1:0]             engine_grant;
  logic    [NE-1:0][WAIT_W-1:0] engine_wait;
  logic    [   1:0]             capture_take;
  logic    [   1:0][BANK_W-1:0] capture_bank;
  logic    [   1:0][ ROW_W-1:0] capture_row;
  logic    [NB-1:0]             capture_blocked;
  logic    [NB-1:0][BEAT_W-1:0] bank_rdata;
  logic    [NB-1:0]             write_busy_q;
  pkt_id_t [NP-1:0]             list_id;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      list_id[port] = cell_list[port].id;
    end
  end

  for (genvar engine = 0; engine < NE; engine++) begin : g_reader
    jm_pktbuf_reader #(
        .CFG   (CFG),
        .WAIT_W(WAIT_W)
    ) u_reader (
        .clk           (clk),
        .rst_n         (rst_n),
        .req_valid     (read_valid[engine]),
        .req_ready     (read_ready[engine]),
        .req_id        (read_req[engine].id),
        .req_first_cell(read_req[engine].first_cell),
        .req_cell_index(read_req[engine].beat[BEAT_IDX_W-1:3]),
        .req_beat      (read_req[engine].beat[2:0]),
        .list_valid    (cell_list_valid),
        .list_id       (list_id),
        .lookup_valid  (lookup_valid[engine]),
        .lookup_id     (lookup_id[engine]),
        .lookup_index  (lookup_index[engine]),
        .lookup_grant  (lookup_grant[engine]),
        .lookup_cell   (lookup_cell[engine]),
        .lookup_count  (lookup_count[engine]),
        .bank_valid    (engine_bank_valid[engine]),
        .bank_index    (engine_bank[engine]),
        .bank_row      (engine_row[engine]),
        .bank_grant    (engine_grant[engine]),
        .bank_wait     (engine_wait[engine]),
        .bank_rdata    (bank_rdata),
        .data_valid    (read_data_valid[engine]),
        .data          (read_data[engine])
    );
  end

  // A pair is two adjacent beats of one cell
  jm_pktbuf_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (capture_valid),
      .req_ready     (capture_ready),
      .req_id        (capture_req.id),
      .req_first_cell(capture_req.first_cell),
      .req_cell_index(capture_req.pair[BEAT_IDX_W-2:2]),
      .req_beat      ({capture_req.pair[1:0], 1'b0}),
      .list_valid    (cell_list_valid),
      .list_id       (list_id),
      .lookup_valid  (lookup_valid[CAPTURE_REQUESTER]),
      .lookup_id     (lookup_id[CAPTURE_REQUESTER]),
      .lookup_index  (lookup_index[CAPTURE_REQUESTER]),
      .lookup_grant  (lookup_grant[CAPTURE_REQUESTER]),
      .lookup_cell   (lookup_cell[CAPTURE_REQUESTER]),
      .lookup_count  (lookup_count[CAPTURE_REQUESTER]),
      .blocked       (capture_blocked),
      .bank_take     (capture_take),
      .bank_index    (capture_bank),
      .bank_row      (capture_row),
      .bank_rdata    (bank_rdata),
      .data_valid    (capture_data_valid),
      .data          (capture_data)
  );

  // ===========================================================================
  // Releases
  // ===========================================================================

  for (genvar lane = 0; lane < RELEASE_PORTS; lane++) begin : g_release
    jm_pktbuf_release #(
        .CFG          (CFG),
        .release_req_t(release_req_t)
    ) u_release (
        .clk            (clk),
        .rst_n          (rst_n),
        .release_valid  (release_valid[lane]),
        .release_ready  (release_ready[lane]),
        .release_req    (release_req[lane]),
        .lookup_valid   (lookup_valid[RELEASE_REQUESTER+lane]),
        .lookup_id      (lookup_id[RELEASE_REQUESTER+lane]),
        .lookup_index   (lookup_index[RELEASE_REQUESTER+lane]),
        .lookup_grant   (lookup_grant[RELEASE_REQUESTER+lane]),
        .lookup_cell    (lookup_cell[RELEASE_REQUESTER+lane]),
        .cell_free_valid(cell_free_valid[lane]),
        .cell_free_ready(cell_free_ready[lane]),
        .cell_free      (cell_free[lane]),
        .id_free_valid  (id_free_valid[lane]),
        .id_free_ready  (id_free_ready[lane]),
        .id_free        (id_free[lane])
    );
  end

  // ===========================================================================
  // Bank arbitration
  // ===========================================================================

  // Ingress writes win every bank, because the MACs cannot be held. Writes
  // pass two registers here before they reach the banks, so the capture port
  // picks its beats for the next cycle from the banks held in the first.
  // Capture beats take banks free of writes, and engine reads share what is
  // left round robin. An engine read refused for URGENT_WAIT cycles is
  // urgent: from the next cycle the capture port leaves its bank alone and
  // urgent reads go first, so it waits only for writes and for the urgent
  // reads of other engines.
  localparam int unsigned URGENT_WAIT = 4;
  localparam int unsigned READ_WAIT_LIMIT = 24;

  logic [NP-1:0][BANK_W-1:0] write_bank;
  logic [NP-1:0][ ROW_W-1:0] write_row;
  logic [NB-1:0][    NP-1:0] write_request;
  logic [NB-1:0][    NP-1:0] write_grant;
  logic [NB-1:0]             write_next;
  logic [NB-1:0]             write_early_q;
  logic [NB-1:0][    NP-1:0] write_early_grant_q;
  logic [NP-1:0][ ROW_W-1:0] write_early_row_q;
  logic [NP-1:0][BEAT_W-1:0] write_early_word_q;
  logic [NB-1:0][    NP-1:0] write_grant_q;
  logic [NP-1:0][ ROW_W-1:0] write_row_q;
  logic [NP-1:0][BEAT_W-1:0] write_word_q;
  logic [NE-1:0]             engine_urgent;
  logic [NB-1:0]             urgent_bank;
  logic [NB-1:0][       1:0] capture_bank_take;
  logic [NB-1:0]             capture_busy;
  logic [NB-1:0][    NE-1:0] engine_request;
  logic [NB-1:0][    NE-1:0] engine_urgent_request;
  logic [NB-1:0][    NE-1:0] engine_bank_grant;
  logic [NB-1:0]             engine_take;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      write_bank[port] = write_data[port].cell_id[BANK_W-1:0] + BANK_W'(write_data[port].beat);
      write_row[port] = ROW_W'({
        (32'(write_data[port].cell_id[CELL_AW-1:0]) >> BANK_W), write_data[port].beat
      });
    end
    for (int unsigned bank = 0; bank < NB; bank++) begin
      for (int unsigned port = 0; port < NP; port++) begin
        write_request[bank][port] = write_valid[port] && (write_bank[port] == BANK_W'(bank));
      end
    end
  end

  always_comb begin
    for (int unsigned engine = 0; engine < NE; engine++) begin
      engine_urgent[engine] = engine_bank_valid[engine] && (32'(engine_wait[engine]) >= URGENT_WAIT);
    end
    for (int unsigned bank = 0; bank < NB; bank++) begin
      urgent_bank[bank] = 1'b0;
      for (int unsigned engine = 0; engine < NE; engine++) begin
        urgent_bank[bank] |= engine_urgent[engine] && (engine_bank[engine] == BANK_W'(bank));
      end
      capture_blocked[bank] = write_early_q[bank] || urgent_bank[bank];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < NB; bank++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        capture_bank_take[bank][lane] = capture_take[lane] && (capture_bank[lane] == BANK_W'(bank));
      end
      capture_busy[bank] = capture_bank_take[bank] != '0;
      for (int unsigned engine = 0; engine < NE; engine++) begin
        engine_request[bank][engine] = engine_bank_valid[engine]
            && (engine_bank[engine] == BANK_W'(bank)) && !write_busy_q[bank] && !capture_busy[bank];
        engine_urgent_request[bank][engine] = engine_request[bank][engine] && engine_urgent[engine];
      end
    end
  end

  for (genvar bank = 0; bank < NB; bank++) begin : g_bank

    logic [ROW_W-1:0] address;
    logic [   NE-1:0] read_request;

    jm_rr_arb #(
        .N(NP)
    ) u_write_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (write_request[bank]),
        .advance    (1'b1),
        .grant      (write_grant[bank]),
        .grant_valid(write_next[bank]),
        .grant_index()
    );

    assign read_request = (engine_urgent_request[bank] != '0) ? engine_urgent_request[bank]
                                                               : engine_request[bank];

    jm_rr_arb #(
        .N(NE)
    ) u_read_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (read_request),
        .advance    (1'b1),
        .grant      (engine_bank_grant[bank]),
        .grant_valid(engine_take[bank]),
        .grant_index()
    );

    logic [ ROW_W-1:0] write_address;
    logic [BEAT_W-1:0] write_word;
    logic [ ROW_W-1:0] engine_address;

    // One-hot selects of the granted write and read
    always_comb begin
      write_address  = '0;
      write_word     = '0;
      engine_address = '0;
      for (int unsigned port = 0; port < NP; port++) begin
        write_address |= write_grant_q[bank][port] ? write_row_q[port] : '0;
        write_word |= write_grant_q[bank][port] ? write_word_q[port] : '0;
      end
      for (int unsigned engine = 0; engine < NE; engine++) begin
        engine_address |= engine_bank_grant[bank][engine] ? engine_row[engine] : '0;
      end
      if (write_busy_q[bank]) begin
        address = write_address;
      end else if (capture_busy[bank]) begin
        address = capture_bank_take[bank][0] ? capture_row[0] : capture_row[1];
      end else begin
        address = engine_address;
      end
    end

    jm_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BEAT_W)
    ) u_bank (
        .clk  (clk),
        .req  (write_busy_q[bank] || capture_busy[bank] || engine_take[bank]),
        .we   (write_busy_q[bank]),
        .addr (address),
        .wdata(write_word),
        .rdata(bank_rdata[bank])
    );

  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_early_q       <= '0;
      write_early_grant_q <= '0;
      write_busy_q        <= '0;
      write_grant_q       <= '0;
    end else begin
      write_early_q       <= write_next;
      write_early_grant_q <= write_grant;
      write_busy_q        <= write_early_q;
      write_grant_q       <= write_early_grant_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      if (write_valid[port]) begin
        write_early_row_q[port]  <= write_row[port];
        write_early_word_q[port] <= write_data[port].data;
      end
    end
    write_row_q  <= write_early_row_q;
    write_word_q <= write_early_word_q;
  end

  always_comb begin
    write_ready  = '0;
    engine_grant = '0;
    for (int unsigned bank = 0; bank < NB; bank++) begin
      write_ready |= write_grant[bank];
      engine_grant |= engine_bank_grant[bank];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NB == (1 << BANK_W) && NB >= BEATS_PER_CELL && CFG.num_cells >= NB)
    else $fatal(1, "%m: %0d banks cannot hold the beats of a cell apart", NB);
    assert (CFG.num_cells == (1 << CELL_AW))
    else $fatal(1, "%m: cell count %0d is not a power of two", CFG.num_cells);
    assert (RELEASE_PORTS == FREE_LANES)
    else $fatal(1, "%m: release lanes and free lanes differ");
    assert (READ_WAIT_LIMIT < (1 << WAIT_W) - 1 && URGENT_WAIT < READ_WAIT_LIMIT)
    else $fatal(1, "%m: wait count of %0d bits cannot hold the wait limit", WAIT_W);
  end

  for (genvar bank = 0; bank < NB; bank++) begin : g_checks
    one_bank_user :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {write_busy_q[bank], capture_bank_take[bank], engine_take[bank]}
    ))
    else $error("%m: bank %0d given to two users", bank);

    write_wins :
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_request[bank] != '0) |-> write_next[bank] && $onehot(
        write_grant[bank]
    ))
    else $error("%m: bank %0d write request not served", bank);
  end

  for (genvar port = 0; port < NP; port++) begin : g_port_checks
    write_cell_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_valid[port] |-> (32'(write_data[port].cell_id) < CFG.num_cells))
    else $error("%m: port %0d writes cell %0d", port, write_data[port].cell_id);
  end

  // An engine read is granted a bank within READ_WAIT_LIMIT cycles
  for (genvar engine = 0; engine < NE; engine++) begin : g_engine_checks
    read_wait_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        engine_bank_valid[engine] |-> (32'(engine_wait[engine]) <= READ_WAIT_LIMIT))
    else
      $error(
          "%m: engine %0d read waited %0d cycles for bank %0d",
          engine,
          engine_wait[engine],
          engine_bank[engine]
      );
  end
`endif

endmodule
