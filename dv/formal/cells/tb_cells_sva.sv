// =============================================================================
// tb_cells_sva.sv : random takes and returns for the free-cell pool checker
// =============================================================================

module tb_cells_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned LANES = FREE_LANES + NP;
  localparam int unsigned CELLS = CFG.num_cells;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 100;

  logic clk;
  logic rst_n;

  logic  [   NP-1:0] stash_valid;
  cell_t [   NP-1:0] stash_cell;
  logic  [   NP-1:0] stash_take;
  logic  [LANES-1:0] free_valid;
  logic  [LANES-1:0] free_ready;
  cell_t [LANES-1:0] free_cell;

  jm_cell_pool #(
      .CFG  (CFG),
      .LANES(LANES)
  ) u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .stash_valid(stash_valid),
      .stash_cell (stash_cell),
      .stash_take (stash_take),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_cell  (free_cell)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Users
  // ===========================================================================

  // A held cell is kept a random time and then returned on a random lane
  logic        [CELLS-1:0] held;
  logic        [CELLS-1:0] returning;
  bit                      traffic;
  bit                      drain;
  int unsigned             takes;
  int unsigned             returns;
  int unsigned             full_pool_seen;

  always @(negedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NP; port++) begin
        stash_take[port] <= stash_valid[port] && traffic && !drain && ($urandom_range(3) != 0);
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (!free_valid[lane] && (traffic || drain) && ($urandom_range(3) == 0)) begin
          int unsigned first;
          first = $urandom_range(CELLS - 1);
          if (drain || ($urandom_range(1) == 1)) begin
            for (int unsigned step = 0; step < CELLS; step++) begin
              int unsigned candidate;
              candidate = (first + step) % CELLS;
              if (!free_valid[lane] && held[candidate] && !returning[candidate]) begin
                returning[candidate] = 1'b1;
                free_valid[lane] <= 1'b1;
                free_cell[lane]  <= cell_t'(candidate);
                free_valid[lane] = 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (stash_take[port] && stash_valid[port]) begin
          held[stash_cell[port]] = 1'b1;
          takes++;
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (free_valid[lane] && free_ready[lane]) begin
          held[free_cell[lane]]      = 1'b0;
          returning[free_cell[lane]] = 1'b0;
          free_valid[lane] <= 1'b0;
          returns++;
        end
      end
      if (held == '1) begin
        full_pool_seen++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n          = 1'b0;
    traffic        = 1'b0;
    drain          = 1'b0;
    held           = '0;
    returning      = '0;
    stash_take     = '0;
    free_valid     = '0;
    free_cell      = '0;
    takes          = 0;
    returns        = 0;
    full_pool_seen = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    drain = 1'b1;
    repeat (DRAIN_CYCLES) @(posedge clk);
    $display("takes %0d, returns %0d, cycles with every cell held %0d", takes, returns,
             full_pool_seen);
    if (held != '0) begin
      $display("FAIL: cells still held after the drain: %b", held);
    end else if ((takes < CELLS) || (full_pool_seen == 0)) begin
      $display("FAIL: traffic never emptied the pool");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_cell_pool jm_cells_sva #(
    .CFG  (CFG),
    .LANES(LANES)
) u_sva (.*);
