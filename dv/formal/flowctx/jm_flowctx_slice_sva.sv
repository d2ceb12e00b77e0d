// =============================================================================
// jm_flowctx_slice_sva.sv : fill and write rules of one slice as assertions
// =============================================================================

// Bound into jm_flowctx_slice. These rules are the assumptions of the port
// proof, where the set-update pipeline and the data stages are cut away.
module jm_flowctx_slice_sva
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
    input logic                           clk,
    input logic                           rst_n,
    input logic          [AXI_ADDR_W-1:0] table_base,
    input logic                           fill_alloc,
    input bucket_t                        fill_alloc_bucket,
    input logic          [     FID_W-1:0] fill_alloc_id,
    input logic          [    FCNT_W-1:0] fills_free,
    input logic                           write_alloc,
    input bucket_t                        write_alloc_bucket,
    input logic          [     WID_W-1:0] write_alloc_id,
    input logic          [    WCNT_W-1:0] writes_free,
    input logic                           write_push,
    input record_write_t                  write_entry,
    input logic                           head_valid,
    input logic                           head_pop,
    input logic                           read_valid,
    input logic                           read_ready,
    input logic          [     FID_W-1:0] read_id,
    input logic                           fill_valid,
    input logic                           fill_ready,
    input logic          [     FID_W-1:0] fill_id,
    input logic          [     FID_W-1:0] head_id,
    input logic                           write_done_valid,
    input logic          [     WID_W-1:0] write_done_id
);

  logic fill_alloc_has_room;
  logic fill_alloc_bucket_returned;
  logic write_alloc_has_room;
  logic write_alloc_bucket_returned;
  logic write_push_of_open_entry;
  logic head_pop_of_head;
  logic bucket_in_table;

  jm_flowctx_entries #(
      .FILLS  (FILLS),
      .WRITES (WRITES),
      .BUCKETS(BUCKETS)
  ) u_entries (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .table_base                 (table_base),
      .fill_alloc                 (fill_alloc),
      .fill_alloc_bucket          (fill_alloc_bucket),
      .fill_alloc_id              (fill_alloc_id),
      .fills_free                 (fills_free),
      .write_alloc                (write_alloc),
      .write_alloc_bucket         (write_alloc_bucket),
      .write_alloc_id             (write_alloc_id),
      .writes_free                (writes_free),
      .write_push                 (write_push),
      .write_entry                (write_entry),
      .head_valid                 (head_valid),
      .head_pop                   (head_pop),
      .read_valid                 (read_valid),
      .read_ready                 (read_ready),
      .read_id                    (read_id),
      .fill_valid                 (fill_valid),
      .fill_ready                 (fill_ready),
      .fill_id                    (fill_id),
      .head_id                    (head_id),
      .write_done_valid           (write_done_valid),
      .write_done_id              (write_done_id),
      .fill_alloc_has_room        (fill_alloc_has_room),
      .fill_alloc_bucket_returned (fill_alloc_bucket_returned),
      .write_alloc_has_room       (write_alloc_has_room),
      .write_alloc_bucket_returned(write_alloc_bucket_returned),
      .write_push_of_open_entry   (write_push_of_open_entry),
      .head_pop_of_head           (head_pop_of_head),
      .bucket_in_table            (bucket_in_table)
  );

  // ===========================================================================
  // Rules
  // ===========================================================================

  fill_alloc_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_alloc |-> fill_alloc_has_room)
  else $error("%m: fill entry allocated with none free");

  fill_alloc_after_bucket_returned :
  assert property (@(posedge clk) disable iff (!rst_n) fill_alloc |-> fill_alloc_bucket_returned)
  else $error("%m: fill of bucket %0h allocated before its last fill returned", fill_alloc_bucket);

  write_alloc_with_room :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc |-> write_alloc_has_room)
  else $error("%m: write tracker entry allocated with none free");

  write_alloc_after_bucket_returned :
  assert property (@(posedge clk) disable iff (!rst_n) write_alloc |-> write_alloc_bucket_returned)
  else $error("%m: write to bucket %0h allocated while a fill of it is out", write_alloc_bucket);

  write_push_of_held_entry :
  assert property (@(posedge clk) disable iff (!rst_n) write_push |-> write_push_of_open_entry)
  else
    $error(
        "%m: write queued for entry %0d or address %0h out of its allocation",
        write_entry.id,
        write_entry.addr
    );

  head_pop_of_returned_fill :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_pop_of_head)
  else $error("%m: fill entry %0d popped while not returned", head_id);

  buckets_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) bucket_in_table)
  else $error("%m: fill or write of a bucket outside the proof table");

endmodule
