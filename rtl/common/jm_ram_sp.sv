// =============================================================================
// jm_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module jm_ram_sp #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             req,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // ===========================================================================
  // Storage
  // ===========================================================================

`ifdef SYNTHESIS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_LIMIT_BITS);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (req && we) begin
        mem_q[addr] <= wdata;
      end
    end

    // Words past DEPTH read as zero. The read selects one word instead of
    // copying the array, which a simulator would redo after every write.
    always_ff @(posedge clk) begin
      if (req && !we) begin
        rdata_q <= (32'(addr) < DEPTH) ? mem_q[addr] : '0;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    localparam int unsigned KIND = jm_ram_pkg::best_macro(jm_ram_pkg::MACRO_SRAM, DEPTH, WIDTH);
    localparam jm_ram_pkg::macro_t TILE = jm_ram_pkg::macro_of(jm_ram_pkg::MACRO_SRAM, KIND);
    localparam int unsigned TILE_DEPTH = TILE.depth;
    localparam int unsigned TILE_WIDTH = TILE.width;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;

    logic [     TILE_AW-1:0]                   tile_addr;
    logic [       ROW_W-1:0]                   row_select;
    logic [PADDED_WIDTH-1:0]                   wdata_padded;
    logic [   ROW_SLOTS-1:0][PADDED_WIDTH-1:0] row_rdata;
    logic                                      read_q;
    logic [       ROW_W-1:0]                   row_q;
    logic [       WIDTH-1:0]                   hold_q;

    always_comb begin
      wdata_padded            = '0;
      wdata_padded[WIDTH-1:0] = wdata;
    end

    if (ROWS > 1) begin : g_rows
      assign tile_addr  = addr[TILE_AW-1:0];
      assign row_select = addr[AW-1:TILE_AW];
    end else begin : g_one_row
      always_comb begin
        tile_addr         = '0;
        tile_addr[AW-1:0] = addr;
      end
      assign row_select = '0;
    end

    // Row slots past the last row are never selected by an address in range
    for (genvar slot = ROWS; slot < ROW_SLOTS; slot++) begin : g_unused_row
      assign row_rdata[slot] = '0;
    end

    // Tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic row_enable;

      assign row_enable = req && (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column

        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          2: begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          4: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_macro (
                .clk    (clk),
                .ce_in  (row_enable),
                .we_in  (we),
                .addr_in(tile_addr),
                .wd_in  (tile_wdata),
                .rd_out (tile_rdata)
            );
          end
        endcase

      end
    end

    // Read hold
    // The macros give no defined output after an idle or write cycle, so the
    // last word read is kept here. read_q needs no reset because rdata is
    // undefined until the first read.
    always_ff @(posedge clk) begin
      read_q <= req && !we;
      if (req && !we) begin
        row_q <= row_select;
      end
      hold_q <= rdata;
    end

    assign rdata = read_q ? row_rdata[row_q][WIDTH-1:0] : hold_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  address_in_range :
  assert property (@(posedge clk) req |-> (32'(addr) < DEPTH))
  else $error("%m: address %0d past depth %0d", addr, DEPTH);

  write_known :
  assert property (@(posedge clk) req |-> !$isunknown({we, addr}))
  else $error("%m: write enable or address unknown");
`endif

endmodule
