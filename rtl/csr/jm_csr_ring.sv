// =============================================================================
// jm_csr_ring.sv : registers of one capture ring
// =============================================================================

module jm_csr_ring
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write of one register, decoded by word
    input  logic        write,
    input  logic [ 3:0] write_word,
    input  logic [31:0] write_data,
    input  logic [31:0] write_mask,
    output logic        write_error,

    // Read of one register
    input  logic [ 3:0] read_word,
    output logic [31:0] read_data,
    output logic        read_error,

    // Ring writer
    output ring_cfg_t    cfg,
    input  ring_status_t status,
    input  logic         irq_pending,
    output logic         irq_clear,
    output logic         rejected_event
);

  // ===========================================================================
  // Register words
  // ===========================================================================

  localparam logic [3:0] RING_CTRL = 4'd0;
  localparam logic [3:0] RING_STATUS = 4'd1;
  localparam logic [3:0] DATA_BASE_LO = 4'd2;
  localparam logic [3:0] DATA_BASE_HI = 4'd3;
  localparam logic [3:0] DATA_SIZE = 4'd4;
  localparam logic [3:0] DESC_BASE_LO = 4'd5;
  localparam logic [3:0] DESC_BASE_HI = 4'd6;
  localparam logic [3:0] DESC_SIZE = 4'd7;
  localparam logic [3:0] DATA_READ = 4'd8;
  localparam logic [3:0] DESC_READ = 4'd9;
  localparam logic [3:0] DATA_WRITE = 4'd10;
  localparam logic [3:0] DESC_WRITE = 4'd11;
  localparam logic [3:0] IRQ_COUNT = 4'd12;
  localparam logic [3:0] IRQ_TIMER = 4'd13;
  localparam logic [3:0] RING_IRQ = 4'd14;

  localparam logic [4:0] DATA_SIZE_MIN = 5'd12;
  localparam logic [4:0] DATA_SIZE_MAX = 5'd30;
  localparam logic [4:0] DESC_SIZE_MIN = 5'd8;
  localparam logic [4:0] DESC_SIZE_MAX = 5'd24;

  ring_cfg_t        cfg_q;
  logic             rejected_q;
  logic             irq_clear_q;
  logic             rejected_event_q;
  logic      [31:0] stored;
  logic      [31:0] merged;
  logic             locked_word;
  logic             size_error;
  logic             write_rejected;

  function automatic logic [31:0] stored_word(input logic [3:0] word, input ring_cfg_t ring);
    case (word)
      RING_CTRL:    return {31'd0, ring.enable};
      DATA_BASE_LO: return ring.data_base[31:0];
      DATA_BASE_HI: return ring.data_base[63:32];
      DATA_SIZE:    return {27'd0, ring.data_size_log2};
      DESC_BASE_LO: return ring.desc_base[31:0];
      DESC_BASE_HI: return ring.desc_base[63:32];
      DESC_SIZE:    return {27'd0, ring.desc_size_log2};
      DATA_READ:    return ring.data_read;
      DESC_READ:    return ring.desc_read;
      IRQ_COUNT:    return {16'd0, ring.irq_count};
      IRQ_TIMER:    return ring.irq_timer;
      default:      return '0;
    endcase
  endfunction

  // ===========================================================================
  // Write checks
  // ===========================================================================

  // Area bases and sizes only change while the ring is disabled and idle
  assign locked_word = (write_word inside {DATA_BASE_LO, DATA_BASE_HI, DATA_SIZE,
                                           DESC_BASE_LO, DESC_BASE_HI, DESC_SIZE});
  assign write_rejected = (locked_word && (cfg_q.enable || !status.idle))
                        || ((write_word == RING_CTRL) && merged[0] && !status.idle);

  assign stored = stored_word(write_word, cfg_q);
  assign merged = (stored & ~write_mask) | (write_data & write_mask);

  always_comb begin
    case (write_word)
      DATA_SIZE:
      size_error = (merged[31:5] != '0) || (merged[4:0] < DATA_SIZE_MIN)
                 || (merged[4:0] > DATA_SIZE_MAX);
      DESC_SIZE:
      size_error = (merged[31:5] != '0) || (merged[4:0] < DESC_SIZE_MIN)
                 || (merged[4:0] > DESC_SIZE_MAX);
      default: size_error = 1'b0;
    endcase
  end

  assign write_error = write_rejected
                     || (size_error || (write_word inside {RING_STATUS, DATA_WRITE, DESC_WRITE})
                         || (write_word == 4'd15));

  // ===========================================================================
  // Registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q                <= '0;
      cfg_q.data_size_log2 <= DATA_SIZE_MIN;
      cfg_q.desc_size_log2 <= DESC_SIZE_MIN;
      rejected_q           <= 1'b0;
      irq_clear_q          <= 1'b0;
      rejected_event_q     <= 1'b0;
    end else begin
      irq_clear_q      <= 1'b0;
      rejected_event_q <= write && write_rejected;
      if (write && write_rejected) begin
        rejected_q <= 1'b1;
      end
      if (write && !write_rejected && !write_error) begin
        case (write_word)
          RING_CTRL: begin
            cfg_q.enable <= merged[0];
            if (merged[0]) begin
              rejected_q <= 1'b0;
            end

            // Read pointers restart with the write pointers
            if (merged[0] && !cfg_q.enable) begin
              cfg_q.data_read <= '0;
              cfg_q.desc_read <= '0;
            end
          end
          DATA_BASE_LO: cfg_q.data_base[31:0] <= merged;
          DATA_BASE_HI: cfg_q.data_base[63:32] <= merged;
          DATA_SIZE: cfg_q.data_size_log2 <= merged[4:0];
          DESC_BASE_LO: cfg_q.desc_base[31:0] <= merged;
          DESC_BASE_HI: cfg_q.desc_base[63:32] <= merged;
          DESC_SIZE: cfg_q.desc_size_log2 <= merged[4:0];
          DATA_READ: cfg_q.data_read <= merged;
          DESC_READ: cfg_q.desc_read <= merged;
          IRQ_COUNT: cfg_q.irq_count <= merged[15:0];
          IRQ_TIMER: cfg_q.irq_timer <= merged;
          RING_IRQ: irq_clear_q <= write_data[0] && write_mask[0];
          default: ;
        endcase
      end
    end
  end

  assign cfg            = cfg_q;
  assign irq_clear      = irq_clear_q;
  assign rejected_event = rejected_event_q;

  // ===========================================================================
  // Read
  // ===========================================================================

  always_comb begin
    read_data  = stored_word(read_word, cfg_q);
    read_error = 1'b0;
    case (read_word)
      RING_STATUS: read_data = {30'd0, rejected_q, status.idle};
      DATA_WRITE:  read_data = status.data_write;
      DESC_WRITE:  read_data = status.desc_write;
      RING_IRQ:    read_data = {31'd0, irq_pending};
      4'd15:       read_error = 1'b1;
      default:     ;
    endcase
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  sizes_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_q.data_size_log2 inside {[DATA_SIZE_MIN : DATA_SIZE_MAX]}
      && cfg_q.desc_size_log2 inside {[DESC_SIZE_MIN : DESC_SIZE_MAX]})
  else $error("%m: area size out of range");

  no_area_change_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_q.enable || !status.idle) |=> $stable(
      {cfg_q.data_base, cfg_q.data_size_log2, cfg_q.desc_base, cfg_q.desc_size_log2}
  ))
  else $error("%m: ring area changed while the ring is in use");
`endif

endmodule
