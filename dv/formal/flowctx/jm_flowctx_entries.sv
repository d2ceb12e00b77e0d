// =============================================================================
// jm_flowctx_entries.sv : fill and write entries of one flow cache slice
// =============================================================================

module jm_flowctx_entries
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  int unsigned FILLS   = 4,
    parameter  int unsigned WRITES  = 2,
    parameter  int unsigned BUCKETS = 4,
    localparam int unsigned FID_W   = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned WID_W   = (WRITES > 1) ? $clog2(WRITES) : 1,
    localparam int unsigned FCNT_W  = $clog2(FILLS + 1),
    localparam int unsigned WCNT_W  = $clog2(WRITES + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [AXI_ADDR_W-1:0] table_base,

    // Set-update pipeline toward the fill entries and write tracker
    input logic                 fill_alloc,
    input bucket_t              fill_alloc_bucket,
    input logic    [ FID_W-1:0] fill_alloc_id,
    input logic    [FCNT_W-1:0] fills_free,
    input logic                 write_alloc,
    input bucket_t              write_alloc_bucket,
    input logic    [ WID_W-1:0] write_alloc_id,
    input logic    [WCNT_W-1:0] writes_free,

    // Data stages toward the write queue, and the returned-bucket queue
    input logic          write_push,
    input record_write_t write_entry,
    input logic          head_valid,
    input logic          head_pop,

    // Slice side of the memory port
    input logic             read_valid,
    input logic             read_ready,
    input logic [FID_W-1:0] read_id,
    input logic             fill_valid,
    input logic             fill_ready,
    input logic [FID_W-1:0] fill_id,
    input logic [FID_W-1:0] head_id,
    input logic             write_done_valid,
    input logic [WID_W-1:0] write_done_id,

    // Rules of the set-update pipeline and the data stages
    output logic fill_alloc_has_room,
    output logic fill_alloc_bucket_returned,
    output logic write_alloc_has_room,
    output logic write_alloc_bucket_returned,
    output logic write_push_of_open_entry,
    output logic head_pop_of_head,
    output logic bucket_in_table
);

  // ===========================================================================
  // Entry state
  // ===========================================================================

  // A fill entry is held from its allocation to the pop of its returned
  // bucket. A write entry is held from its allocation to its response.
  logic    [ FILLS-1:0] fill_held_q;
  logic    [ FILLS-1:0] fill_issued_q;
  logic    [ FILLS-1:0] fill_back_q;
  bucket_t [ FILLS-1:0] fill_bucket_q;
  logic    [WRITES-1:0] write_held_q;
  logic    [WRITES-1:0] write_pushed_q;
  bucket_t [WRITES-1:0] write_bucket_q;
  logic    [ WID_W-1:0] push_id;
  bucket_t              push_bucket;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_held_q    <= '0;
      fill_issued_q  <= '0;
      fill_back_q    <= '0;
      write_held_q   <= '0;
      write_pushed_q <= '0;
    end else begin
      if (head_pop) begin
        fill_held_q[head_id]   <= 1'b0;
        fill_issued_q[head_id] <= 1'b0;
        fill_back_q[head_id]   <= 1'b0;
      end
      if (fill_alloc) begin
        fill_held_q[fill_alloc_id] <= 1'b1;
      end
      if (read_valid && read_ready) begin
        fill_issued_q[read_id] <= 1'b1;
      end
      if (fill_valid && fill_ready) begin
        fill_back_q[fill_id] <= 1'b1;
      end
      if (write_done_valid) begin
        write_held_q[write_done_id]   <= 1'b0;
        write_pushed_q[write_done_id] <= 1'b0;
      end
      if (write_alloc) begin
        write_held_q[write_alloc_id] <= 1'b1;
      end
      if (write_push) begin
        write_pushed_q[push_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_alloc) begin
      fill_bucket_q[fill_alloc_id] <= fill_alloc_bucket;
    end
    if (write_alloc) begin
      write_bucket_q[write_alloc_id] <= write_alloc_bucket;
    end
  end

  // ===========================================================================
  // Rules
  // ===========================================================================

  assign push_id = WID_W'(write_entry.id);

  always_comb begin
    fill_alloc_has_room = (fills_free != '0);
    write_alloc_has_room = (writes_free != '0);

    // A new fill or write finds every earlier fill of its bucket returned
    fill_alloc_bucket_returned = 1'b1;
    write_alloc_bucket_returned = 1'b1;
    for (int entry = 0; entry < FILLS; entry++) begin
      if (fill_held_q[entry] && !fill_back_q[entry] && (fill_bucket_q[entry] == fill_alloc_bucket)) begin
        fill_alloc_bucket_returned = 1'b0;
      end
      if (fill_held_q[entry] && !fill_back_q[entry] && (fill_bucket_q[entry] == write_alloc_bucket)) begin
        write_alloc_bucket_returned = 1'b0;
      end
    end

    // A queued write names a held entry once, at a record of its bucket
    push_bucket = write_bucket_q[push_id];
    write_push_of_open_entry = (32'(write_entry.id) < WRITES) && write_held_q[push_id]
        && !write_pushed_q[push_id]
        && (write_entry.addr == record_address(table_base, push_bucket, write_entry.addr[7]));

    // The returned-bucket queue holds the returned fills not yet popped
    head_pop_of_head = head_valid && fill_held_q[head_id] && fill_back_q[head_id];

    bucket_in_table = (!fill_alloc || (32'(fill_alloc_bucket) < BUCKETS))
        && (!write_alloc || (32'(write_alloc_bucket) < BUCKETS));
  end

endmodule
