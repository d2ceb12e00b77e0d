// =============================================================================
// jm_flowctx_shadow.sv : memory and line bookkeeping for the fill properties
// =============================================================================

module jm_flowctx_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG      = JM_CFG_PROOF,
    parameter int unsigned BUCKET_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Lookups, results and releases
    input logic           lookup_valid,
    input logic           lookup_ready,
    input logic           result_valid,
    input logic           result_ready,
    input lookup_resp_t   result,
    input logic           line_event_valid,
    input logic           line_event_ready,
    input line_event_t    line_event,
    input logic           context_write_valid,
    input logic           context_write_ready,
    input context_write_t context_write,

    // Memory port
    input logic [  MEM_ID_W-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic                  awvalid,
    input logic                  awready,
    input logic                  wlast,
    input logic                  wvalid,
    input logic                  wready,
    input logic [  MEM_ID_W-1:0] bid,
    input logic                  bvalid,
    input logic                  bready,
    input logic [  MEM_ID_W-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic                  arvalid,
    input logic                  arready,
    input logic [  MEM_ID_W-1:0] rid,
    input logic                  rlast,
    input logic                  rvalid,
    input logic                  rready,

    // Contract of parse, dispatch and the memory
    output logic lookup_room,
    output logic release_of_free_reference,
    output logic response_of_open_read,
    output logic response_of_open_write,

    // Fill and write order at the memory port
    output logic read_fire,
    output logic read_id_in_range,
    output logic read_id_free,
    output logic one_fill_per_bucket,
    output logic fill_after_bucket_writes,
    output logic write_fire,
    output logic write_id_in_range
);

  localparam int unsigned LINES = CFG.num_slices * CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned LINE_BITS = $clog2(LINES);
  localparam int unsigned BUCKETS = 1 << BUCKET_W;
  localparam int unsigned TAGS = 4;
  localparam int unsigned TAG_W = 2;
  localparam int unsigned REF_W = 6;
  localparam int unsigned PACKETS = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned BEAT_W = 2;
  localparam int unsigned FILL_BEATS = 4;

  typedef logic [BUCKET_W-1:0] bucket_t;
  typedef logic [TAG_W-1:0] tag_t;

  // ===========================================================================
  // References that dispatch may release
  // ===========================================================================

  // A packet on a line that waits for its fill is released only after the
  // line's event, as dispatch does.
  logic [    LINES-1:0][REF_W-1:0] refs_q;
  logic [    LINES-1:0]            filling_q;
  logic [LINE_BITS-1:0]            result_line;
  logic [LINE_BITS-1:0]            event_line;
  logic [LINE_BITS-1:0]            write_line;
  logic                            result_fire;
  logic                            event_fire;
  logic                            release_fire;
  logic [    REF_W-1:0]            live_q;

  always_comb begin
    result_fire = result_valid && result_ready;
    event_fire = line_event_valid && line_event_ready;
    release_fire = context_write_valid && context_write_ready;
    result_line = LINE_BITS'(result.line);
    event_line = LINE_BITS'(line_event.line);
    write_line = LINE_BITS'(context_write.line);
    // Every packet holds an ID from its lookup to its release
    lookup_room = (32'(live_q) < PACKETS);
    release_of_free_reference = (32'(context_write.line) < LINES) && context_write.release_only
        && (refs_q[write_line] != '0) && !filling_q[write_line];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refs_q    <= '0;
      filling_q <= '0;
      live_q    <= '0;
    end else begin
      live_q <= live_q + REF_W'(lookup_valid && lookup_ready) - REF_W'(release_fire);
      for (int unsigned line = 0; line < LINES; line++) begin
        refs_q[line] <= refs_q[line] + REF_W'(result_fire && (32'(result_line) == line))
            - REF_W'(release_fire && (32'(write_line) == line));
      end
      if (event_fire) begin
        filling_q[event_line] <= 1'b0;
      end
      if (result_fire && !result.line_valid) begin
        filling_q[result_line] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Reads and writes in flight at the memory port
  // ===========================================================================

  logic    [   TAGS-1:0]             read_open_q;
  bucket_t [   TAGS-1:0]             read_bucket_q;
  logic    [BUCKETS-1:0]             bucket_read_q;
  logic    [   TAGS-1:0][BEAT_W-1:0] read_beats_q;
  logic    [   TAGS-1:0]             write_open_q;
  bucket_t [   TAGS-1:0]             write_bucket_q;
  logic    [BUCKETS-1:0][       2:0] bucket_writes_q;
  logic    [        3:0]             write_addresses_q;
  logic    [        3:0]             write_bursts_q;
  bucket_t                           read_bucket;
  bucket_t                           write_bucket;
  logic                              beat_fire;
  logic                              data_fire;
  logic                              response_fire;

  always_comb begin
    read_fire = arvalid && arready;
    write_fire = awvalid && awready;
    beat_fire = rvalid && rready;
    data_fire = wvalid && wready && wlast;
    response_fire = bvalid && bready;
    read_bucket = bucket_t'(araddr >> 8);
    write_bucket = bucket_t'(awaddr >> 8);

    read_id_in_range  = (arid < MEM_ID_W'(TAGS)) && ((araddr >> (8 + BUCKET_W)) == '0)
        && (araddr[7:0] == '0);
    write_id_in_range = (awid < MEM_ID_W'(TAGS)) && ((awaddr >> (8 + BUCKET_W)) == '0);
    read_id_free = !read_open_q[tag_t'(arid)];
    one_fill_per_bucket = !bucket_read_q[read_bucket];
    fill_after_bucket_writes = (bucket_writes_q[read_bucket] == '0);

    // Beats of different reads may interleave, the last of each with rlast
    response_of_open_read = (rid < MEM_ID_W'(TAGS)) && read_open_q[tag_t'(rid)]
        && (rlast == (read_beats_q[tag_t'(rid)] == BEAT_W'(FILL_BEATS - 1)));
    // A write response follows the data of every write address taken
    response_of_open_write = (bid < MEM_ID_W'(TAGS)) && write_open_q[tag_t'(bid)]
        && (write_addresses_q == write_bursts_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q       <= '0;
      bucket_read_q     <= '0;
      read_beats_q      <= '0;
      write_open_q      <= '0;
      bucket_writes_q   <= '0;
      write_addresses_q <= '0;
      write_bursts_q    <= '0;
    end else begin
      if (beat_fire) begin
        read_beats_q[tag_t'(rid)] <= rlast ? '0 : read_beats_q[tag_t'(rid)] + 1'b1;
        if (rlast) begin
          read_open_q[tag_t'(rid)]                  <= 1'b0;
          bucket_read_q[read_bucket_q[tag_t'(rid)]] <= 1'b0;
        end
      end
      if (read_fire) begin
        read_open_q[tag_t'(arid)]  <= 1'b1;
        bucket_read_q[read_bucket] <= 1'b1;
      end
      for (int unsigned bucket = 0; bucket < BUCKETS; bucket++) begin
        bucket_writes_q[bucket] <= bucket_writes_q[bucket]
            + 3'(write_fire && (32'(write_bucket) == bucket))
            - 3'(response_fire && (32'(write_bucket_q[tag_t'(bid)]) == bucket));
      end
      if (response_fire) begin
        write_open_q[tag_t'(bid)] <= 1'b0;
      end
      if (write_fire) begin
        write_open_q[tag_t'(awid)] <= 1'b1;
      end
      write_addresses_q <= write_addresses_q + 4'(write_fire);
      write_bursts_q    <= write_bursts_q + 4'(data_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (read_fire) begin
      read_bucket_q[tag_t'(arid)] <= read_bucket;
    end
    if (write_fire) begin
      write_bucket_q[tag_t'(awid)] <= write_bucket;
    end
  end

endmodule
