// =============================================================================
// jm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module jm_ram_1r1w #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AW    = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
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
      if (we) begin
        mem_q[waddr] <= wdata;
      end
    end

    // Words past DEPTH read as zero. The read selects one word instead of
    // copying the array, which a simulator would redo after every write.
    always_ff @(posedge clk) begin
      if (re) begin
        rdata_q <= (32'(raddr) < DEPTH) ? mem_q[raddr] : '0;
      end
    end

    assign rdata = rdata_q;

  end else begin : g_macro

    localparam int unsigned KIND = jm_ram_pkg::best_macro(jm_ram_pkg::MACRO_REGFILE, DEPTH, WIDTH);
    localparam jm_ram_pkg::macro_t TILE = jm_ram_pkg::macro_of(jm_ram_pkg::MACRO_REGFILE, KIND);
    localparam int unsigned TILE_DEPTH = TILE.depth;
    localparam int unsigned TILE_WIDTH = TILE.width;
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PADDED_WIDTH = COLUMNS * TILE_WIDTH;
    localparam int unsigned ROW_SLOTS = 1 << ROW_W;

    logic [     TILE_AW-1:0]                   tile_waddr;
    logic [     TILE_AW-1:0]                   tile_raddr;
    logic [       ROW_W-1:0]                   write_row;
    logic [       ROW_W-1:0]                   read_row;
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
      assign tile_waddr = waddr[TILE_AW-1:0];
      assign tile_raddr = raddr[TILE_AW-1:0];
      assign write_row  = waddr[AW-1:TILE_AW];
      assign read_row   = raddr[AW-1:TILE_AW];
    end else begin : g_one_row
      always_comb begin
        tile_waddr         = '0;
        tile_raddr         = '0;
        tile_waddr[AW-1:0] = waddr;
        tile_raddr[AW-1:0] = raddr;
      end
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Row slots past the last row are never selected by an address in range
    for (genvar slot = ROWS; slot < ROW_SLOTS; slot++) begin : g_unused_row
      assign row_rdata[slot] = '0;
    end

    // Tiles
    // The register files have no functional model. Like the simulation model
    // they are taken to return the old word when one address is read and
    // written on the same edge.
    for (genvar row = 0; row < ROWS; row++) begin : g_row

      logic row_write;
      logic row_read;

      assign row_write = we && (write_row == ROW_W'(row));
      assign row_read  = re && (read_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column

        logic [TILE_WIDTH-1:0] tile_wdata;
        logic [TILE_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_padded[column*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[row][column*TILE_WIDTH+:TILE_WIDTH] = tile_rdata;

        case (KIND)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (row_read),
                .raddr_in (tile_raddr),
                .rdata_out(tile_rdata),
                .wen_in   (row_write),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase

      end
    end

    // Read hold
    // The last word read is kept here, so rdata holds while re is low.
    // read_q needs no reset because rdata is undefined until the first read.
    always_ff @(posedge clk) begin
      read_q <= re;
      if (re) begin
        row_q <= read_row;
      end
      hold_q <= rdata;
    end

    assign rdata = read_q ? row_rdata[row_q][WIDTH-1:0] : hold_q;

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  write_address_in_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH))
  else $error("%m: write address %0d past depth %0d", waddr, DEPTH);

  read_address_in_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH))
  else $error("%m: read address %0d past depth %0d", raddr, DEPTH);

  write_address_known :
  assert property (@(posedge clk) we |-> !$isunknown(waddr))
  else $error("%m: write address unknown");

  read_address_known :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else $error("%m: read address unknown");
`endif

endmodule
