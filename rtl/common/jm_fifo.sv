// =============================================================================
// jm_fifo.sv : valid/ready FIFO, flops or RAM
// =============================================================================

module jm_fifo #(
    parameter type         T     = logic [7:0],
    parameter int unsigned DEPTH = 4
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(DEPTH+1)-1:0] level
);

  localparam int unsigned DATA_W = $bits(T);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);
  localparam int unsigned POINTER_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_RAM = (DEPTH * DATA_W > FLOP_LIMIT_BITS);
  localparam logic [LEVEL_W-1:0] FULL = LEVEL_W'(DEPTH);
  localparam logic [POINTER_W-1:0] LAST = POINTER_W'(DEPTH - 1);

  logic push;
  logic pop;
  logic in_ready_q;

  // in_ready_q leaves reset high, so the FIFO takes data in the first cycle
  // after reset. The reset holds in_ready low while it lasts.
  assign in_ready = in_ready_q && rst_n;
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;

  // ===========================================================================
  // Small FIFO in flops
  // ===========================================================================

  if (!USE_RAM) begin : g_flops

    T                     entry_q         [       DEPTH];
    logic [POINTER_W-1:0] write_pointer_q;
    logic [POINTER_W-1:0] read_pointer_q;
    logic [  LEVEL_W-1:0] level_q;
    logic [  LEVEL_W-1:0] level_next;
    T                     view            [1<<POINTER_W];

    assign level_next = LEVEL_W'(32'(level_q) + 32'(push) - 32'(pop));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        level_q         <= '0;
        in_ready_q      <= 1'b1;
      end else begin
        if (push) begin
          write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + 1'b1;
        end
        if (pop) begin
          read_pointer_q <= (read_pointer_q == LAST) ? '0 : read_pointer_q + 1'b1;
        end
        level_q    <= level_next;
        in_ready_q <= (level_next != FULL);
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        entry_q[write_pointer_q] <= in_data;
      end
    end

    // Reads see a power-of-two view, whose entries past DEPTH read as zero
    always_comb begin
      for (int unsigned index = 0; index < (1 << POINTER_W); index++) begin
        view[index] = (index < DEPTH) ? entry_q[index] : '0;
      end
    end

    assign out_valid = (level_q != '0);
    assign out_data  = view[read_pointer_q];
    assign level     = level_q;

  end else begin : g_ram

    // =========================================================================
    // Large FIFO in RAM with a two-entry output queue
    // =========================================================================

    // A word read from the RAM arrives a cycle later, so a read is issued
    // only when the output queue will have room for it. Pushes go straight to
    // the output queue while the RAM is empty and no read is in flight.
    localparam int unsigned QUEUE_DEPTH = 2;

    logic [POINTER_W-1:0] write_pointer_q;
    logic [POINTER_W-1:0] read_pointer_q;
    logic [  LEVEL_W-1:0] stored_q;
    logic                 in_flight_q;
    T                     queue_q            [QUEUE_DEPTH];
    logic                 queue_head_q;
    logic [          1:0] queue_count_q;
    logic [          1:0] queue_after_pop;
    logic [  LEVEL_W-1:0] level_next;
    logic                 bypass;
    logic                 ram_write;
    logic                 ram_read;
    logic [   DATA_W-1:0] ram_rdata;
    logic                 queue_write_first;
    logic                 queue_write_second;
    logic                 queue_tail;
    T                     ram_word;

    assign queue_after_pop = queue_count_q + 2'(in_flight_q) - 2'(pop);
    assign bypass = push && (stored_q == '0) && !in_flight_q && (queue_after_pop < 2'(QUEUE_DEPTH));
    assign ram_write = push && !bypass;
    assign ram_read = (stored_q != '0) && (queue_after_pop < 2'(QUEUE_DEPTH));
    assign level_next = LEVEL_W'(32'(level) + 32'(push) - 32'(pop));
    assign ram_word = T'(ram_rdata);

    jm_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(DATA_W)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_pointer_q),
        .wdata(DATA_W'(in_data)),
        .re   (ram_read),
        .raddr(read_pointer_q),
        .rdata(ram_rdata)
    );

    // Counters and pointers
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_pointer_q <= '0;
        read_pointer_q  <= '0;
        stored_q        <= '0;
        in_flight_q     <= 1'b0;
        queue_head_q    <= 1'b0;
        queue_count_q   <= '0;
        in_ready_q      <= 1'b1;
      end else begin
        if (ram_write) begin
          write_pointer_q <= (write_pointer_q == LAST) ? '0 : write_pointer_q + 1'b1;
        end
        if (ram_read) begin
          read_pointer_q <= (read_pointer_q == LAST) ? '0 : read_pointer_q + 1'b1;
        end
        stored_q    <= LEVEL_W'(32'(stored_q) + 32'(ram_write) - 32'(ram_read));
        in_flight_q <= ram_read;
        if (pop) begin
          queue_head_q <= !queue_head_q;
        end
        queue_count_q <= queue_after_pop + 2'(bypass);
        in_ready_q    <= (level_next != FULL);
      end
    end

    // Output queue
    // At most one word enters per cycle: the RAM word and a bypass are never
    // both present because a bypass needs no read in flight.
    assign queue_tail = queue_head_q ^ queue_count_q[0];
    assign queue_write_first = (in_flight_q || bypass) && (queue_tail == 1'b0);
    assign queue_write_second = (in_flight_q || bypass) && (queue_tail == 1'b1);

    always_ff @(posedge clk) begin
      if (queue_write_first) begin
        queue_q[0] <= in_flight_q ? ram_word : in_data;
      end
      if (queue_write_second) begin
        queue_q[1] <= in_flight_q ? ram_word : in_data;
      end
    end

    assign out_valid = (queue_count_q != '0);
    assign out_data = queue_q[queue_head_q];
    assign level = LEVEL_W'(32'(stored_q) + 32'(in_flight_q) + 32'(queue_count_q));

  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("%m: in_ready high in reset");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (level != FULL))
  else $error("%m: push into a full FIFO");

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (level != '0))
  else $error("%m: pop from an empty FIFO");

  if (DEPTH + 1 < (1 << LEVEL_W)) begin : g_level_check
    level_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) level <= FULL)
    else $error("%m: level %0d past depth %0d", level, DEPTH);
  end

  ready_only_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> (level != FULL))
  else $error("%m: in_ready asserted with the FIFO full");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: output changed before it was taken");

  input_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("%m: in_valid unknown");

  output_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_ready))
  else $error("%m: out_ready unknown");

  if (USE_RAM) begin : g_ram_checks
    output_queue_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) g_ram.queue_count_q <= 2'd2)
    else $error("%m: output queue over two entries");
  end
`endif

endmodule
