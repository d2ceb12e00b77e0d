// =============================================================================
// tb_verdict_sva.sv : random verdicts for the release property checker
// =============================================================================

module tb_verdict_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SOURCES = CFG.num_engines + 1;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 200;

  typedef enum int {
    SLOT_FREE,
    SLOT_RUNNING,
    SLOT_OFFERED,
    SLOT_DONE
  } slot_state_e;

  logic                             clk;
  logic                             rst_n;

  logic         [      SOURCES-1:0] source_valid;
  logic         [      SOURCES-1:0] source_ready;
  verdict_msg_t [      SOURCES-1:0] source;
  logic         [CAPTURE_LANES-1:0] capture_valid;
  logic         [CAPTURE_LANES-1:0] capture_ready;
  capture_req_t [CAPTURE_LANES-1:0] capture;
  logic         [CAPTURE_LANES-1:0] release_valid;
  logic         [CAPTURE_LANES-1:0] release_ready;
  release_t     [CAPTURE_LANES-1:0] release_req;

  jm_verdict #(
      .CFG(CFG)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .verdict_valid(source_valid[0]),
      .verdict_ready(source_ready[0]),
      .verdict      (source[0]),
      .error_valid  (source_valid[1]),
      .error_ready  (source_ready[1]),
      .error        (source[1]),
      .capture_valid(capture_valid),
      .capture_ready(capture_ready),
      .capture      (capture),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_req  (release_req)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Packets of each port, one slot per sequence number modulo the pool
  // ===========================================================================

  slot_state_e state    [NP] [IDS];
  int unsigned slot_id  [NP] [IDS];
  logic        id_busy  [NP] [IDS];
  seq_t        next_seq [NP];
  seq_t        base     [NP];
  bit          traffic;
  int unsigned captures;
  int unsigned releases;

  // New packets, verdict offers and ready lanes
  always @(negedge clk) begin
    if (rst_n) begin
      capture_ready <= traffic ? CAPTURE_LANES'($urandom) : '1;
      release_ready <= traffic ? CAPTURE_LANES'($urandom) : '1;
      for (int unsigned port = 0; port < NP; port++) begin
        int unsigned slot;
        slot = 32'(next_seq[port]) % IDS;
        if (traffic && (state[port][slot] == SLOT_FREE)
            && (32'(seq_t'(next_seq[port] - base[port])) < IDS) && ($urandom_range(
                1
            ) == 1)) begin
          for (int unsigned id = 0; id < IDS; id++) begin
            if ((state[port][slot] == SLOT_FREE) && !id_busy[port][id]) begin
              state[port][slot]   = SLOT_RUNNING;
              slot_id[port][slot] = id;
              id_busy[port][id]   = 1'b1;
              next_seq[port]      = next_seq[port] + 1'b1;
            end
          end
        end
      end
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (!source_valid[index] && ($urandom_range(1) == 1)) begin
          int unsigned port;
          int unsigned slot;
          port = $urandom_range(NP - 1);
          slot = $urandom_range(IDS - 1);
          if (state[port][slot] == SLOT_RUNNING) begin
            seq_t seq;
            seq               = base[port] + seq_t'((slot - (32'(base[port]) % IDS) + IDS) % IDS);
            state[port][slot] = SLOT_OFFERED;
            source[index]                     <= '0;
            source[index].packet.id           <= {PORT_W'(port), LOCAL_ID_W'(slot_id[port][slot])};
            source[index].packet.seq          <= seq;
            source[index].packet.length       <= len_t'($urandom_range(9600, 60));
            source[index].packet.first_cell   <= cell_t'($urandom_range(CFG.num_cells - 1));
            source[index].packet.cell_count   <= CELL_IDX_W'($urandom_range(38, 1));
            source[index].verdict.keep        <= 1'($urandom);
            source[index].verdict.snap_length <= len_t'($urandom);
            source[index].verdict.ring        <= ring_t'($urandom);
            source_valid[index]               <= 1'b1;
          end
        end
      end
    end
  end

  // Taken offers and released packets
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (source_valid[index] && source_ready[index]) begin
          source_valid[index] <= 1'b0;
        end
      end
      for (int unsigned lane = 0; lane < 2 * CAPTURE_LANES; lane++) begin
        pkt_id_t id;
        logic    fire;
        fire = (lane < CAPTURE_LANES) ? (capture_valid[lane] && capture_ready[lane])
            : (release_valid[lane-CAPTURE_LANES] && release_ready[lane-CAPTURE_LANES]);
        id = (lane < CAPTURE_LANES) ? capture[lane].id : release_req[lane-CAPTURE_LANES].id;
        if (fire) begin
          for (int unsigned slot = 0; slot < IDS; slot++) begin
            if ((state[id[LOCAL_ID_W]][slot] == SLOT_OFFERED)
                && (slot_id[id[LOCAL_ID_W]][slot] == 32'(id[LOCAL_ID_W-1:0]))) begin
              state[id[LOCAL_ID_W]][slot] = SLOT_DONE;
              id_busy[id[LOCAL_ID_W]][slot_id[id[LOCAL_ID_W]][slot]] = 1'b0;
            end
          end
          if (lane < CAPTURE_LANES) begin
            captures++;
          end else begin
            releases++;
          end
        end
      end
      for (int unsigned port = 0; port < NP; port++) begin
        while ((base[port] != next_seq[port])
               && (state[port][32'(base[port]) % IDS] == SLOT_DONE)) begin
          state[port][32'(base[port])%IDS] = SLOT_FREE;
          base[port] = base[port] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    bit open;
    rst_n         = 1'b0;
    traffic       = 1'b0;
    source_valid  = '0;
    source        = '0;
    capture_ready = '0;
    release_ready = '0;
    captures      = 0;
    releases      = 0;
    for (int unsigned port = 0; port < NP; port++) begin
      next_seq[port] = '0;
      base[port]     = '0;
      for (int unsigned slot = 0; slot < IDS; slot++) begin
        state[port][slot]   = SLOT_FREE;
        slot_id[port][slot] = 0;
        id_busy[port][slot] = 1'b0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    open = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      open |= (base[port] != next_seq[port]);
    end
    $display("captures %0d, releases %0d", captures, releases);
    if (open) begin
      $display("FAIL: packets without an outcome after the drain");
    end else if ((captures == 0) || (releases == 0)) begin
      $display("FAIL: traffic did not reach both outcome kinds");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_verdict jm_verdict_sva #(.CFG(CFG)) u_sva (.*);
