// =============================================================================
// jm_capdma_copy.sv : record copy into 4 KB staging blocks
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_copy
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG           = JM_CFG_FULL,
    parameter  type         pair_t        = buf_pair_read_t,
    parameter  type         release_req_t = release_t,
    localparam int unsigned NR            = CFG.num_rings,
    localparam int unsigned SB            = CFG.staging_blocks,
    localparam int unsigned STAGE_AW      = $clog2(CFG.staging_blocks * BEATS_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    // Ring control
    input  logic [  31:0] block_idle_cycles,
    input  logic [NR-1:0] ring_draining,
    input  logic [NR-1:0] ring_has_records,
    output logic [NR-1:0] ring_open,

    // Admitted records, alternating between the two queues
    input  logic    [1:0] record_valid,
    output logic    [1:0] record_ready,
    input  record_t [1:0] record,

    // Packet buffer reads
    output logic                 read_valid,
    input  logic                 read_ready,
    output pair_t                read_req,
    input  logic                 read_data_valid,
    input  logic  [2*BEAT_W-1:0] read_data,

    // Toward the host writer
    output logic         burst_valid,
    input  logic         burst_ready,
    output block_burst_t burst,
    output logic         desc_valid,
    output desc_entry_t  desc,

    // Copied packets
    output logic         release_valid,
    input  logic         release_ready,
    output release_req_t release_req,
    output logic         record_done,
    output ring_t        record_done_ring,

    // Block retirement and credit
    input  logic      block_retire_valid,
    input  block_id_t block_retire,
    output logic      block_freed,

    // Staging reads for the host writer
    input  logic                  staging_read,
    input  logic [  STAGE_AW-1:0] staging_read_addr,
    output logic [AXI_DATA_W-1:0] staging_rdata
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned RESP_DEPTH = 16;
  localparam int unsigned RESP_LEVEL_W = $clog2(RESP_DEPTH + 1);
  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned REGION_W = OFFSET32_W - 12;
  localparam int unsigned POS_W = OFFSET32_W - 5;
  localparam int unsigned UNIT_W = UNIT_BYTES * 8;
  localparam logic [FILL_W-1:0] FULL_FILL = FILL_W'(UNITS_PER_BLOCK);

  // ===========================================================================
  // Reader: pair reads of capture records
  // ===========================================================================

  logic                       take_q;
  logic                       head_valid;
  record_t                    head;
  logic                       head_pop;
  logic                       order_in_ready;
  logic                       order_queue_valid;
  logic                       order_queue_ready;
  record_t                    order_queue_head;
  logic                       order_valid;
  logic                       order_pop;
  record_t                    order_head;
  logic                       job_active_q;
  pkt_id_t                    job_id_q;
  cell_t                      job_first_cell_q;
  logic    [  BEAT_IDX_W-2:0] job_pair_q;
  logic    [  BEAT_IDX_W-2:0] job_last_pair_q;
  logic    [RESP_LEVEL_W-1:0] reads_outstanding_q;
  logic    [RESP_LEVEL_W-1:0] resp_level;
  logic                       read_fire;
  logic                       resp_queue_valid;
  logic                       resp_queue_ready;
  logic    [    2*BEAT_W-1:0] resp_queue_head;
  logic                       resp_valid;
  logic                       resp_pop;
  logic    [    2*BEAT_W-1:0] resp_data;
  logic                       resp_in_ready;
  logic    [FRAME_UNIT_W-1:0] head_pairs;
  logic                       head_job;
  logic                       job_done;
  logic                       next_valid_q;
  pkt_id_t                    next_id_q;
  cell_t                      next_first_cell_q;
  logic    [  BEAT_IDX_W-2:0] next_last_pair_q;

  // The next capture waits in a register and starts with the last read of
  // the one before, so that records follow without a gap and the packet
  // buffer's ready only reaches flop enables.
  assign read_valid = job_active_q && ((32'(reads_outstanding_q) + 32'(resp_level)) < RESP_DEPTH);
  assign read_fire  = read_valid && read_ready;
  assign job_done   = !job_active_q || (read_fire && (job_pair_q == job_last_pair_q));

  assign head_valid = record_valid[take_q];
  assign head       = record[take_q];
  assign head_pop   = head_valid && order_in_ready && !next_valid_q;
  assign head_job   = head_pop && (head.kind == KIND_CAPTURE) && (head.frame_units != '0);
  assign head_pairs = (head.frame_units + 1'b1) >> 1;

  always_comb begin
    record_ready         = '0;
    record_ready[take_q] = order_in_ready && !next_valid_q;
  end
  assign read_req = '{id: job_id_q, first_cell: job_first_cell_q, pair: job_pair_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q              <= 1'b0;
      next_valid_q        <= 1'b0;
      job_active_q        <= 1'b0;
      reads_outstanding_q <= '0;
    end else begin
      if (head_pop) begin
        take_q <= !take_q;
      end
      if (head_job) begin
        next_valid_q <= 1'b1;
      end else if (job_done) begin
        next_valid_q <= 1'b0;
      end
      if (next_valid_q && job_done) begin
        job_active_q <= 1'b1;
      end else if (job_done) begin
        job_active_q <= 1'b0;
      end
      reads_outstanding_q <= reads_outstanding_q + RESP_LEVEL_W'(read_fire)
          - RESP_LEVEL_W'(read_data_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (head_job) begin
      next_id_q         <= head.id;
      next_first_cell_q <= head.first_cell;
      next_last_pair_q  <= (BEAT_IDX_W - 1)'(head_pairs - 1'b1);
    end
    if (next_valid_q && job_done) begin
      job_id_q         <= next_id_q;
      job_first_cell_q <= next_first_cell_q;
      job_pair_q       <= '0;
      job_last_pair_q  <= next_last_pair_q;
    end else if (read_fire) begin
      job_pair_q <= job_pair_q + 1'b1;
    end
  end

  jm_fifo #(
      .T    (record_t),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_pop),
      .in_ready (order_in_ready),
      .in_data  (head),
      .out_valid(order_queue_valid),
      .out_ready(order_queue_ready),
      .out_data (order_queue_head),
      .level    ()
  );

  // The writer takes its record from a register and not from the queue's
  // read select
  jm_reg_slice #(
      .T(record_t)
  ) u_order_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_queue_valid),
      .in_ready (order_queue_ready),
      .in_data  (order_queue_head),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head)
  );

  jm_fifo #(
      .T    (logic [2*BEAT_W-1:0]),
      .DEPTH(RESP_DEPTH)
  ) u_resp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_data_valid),
      .in_ready (resp_in_ready),
      .in_data  (read_data),
      .out_valid(resp_queue_valid),
      .out_ready(resp_queue_ready),
      .out_data (resp_queue_head),
      .level    (resp_level)
  );

  // A register slice takes the writer's late pop off the queue's pointers
  jm_reg_slice #(
      .T(logic [2*BEAT_W-1:0])
  ) u_resp_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (resp_queue_valid),
      .in_ready (resp_queue_ready),
      .in_data  (resp_queue_head),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data (resp_data)
  );

  // ===========================================================================
  // Ring block state
  // ===========================================================================

  logic      [NR-1:0]               open_valid_q;
  block_id_t [NR-1:0]               open_block_q;
  logic      [NR-1:0][REGION_W-1:0] open_region_q;
  logic      [NR-1:0][  FILL_W-1:0] fill_q;
  logic      [NR-1:0][  FILL_W-1:0] flushed_q;
  logic      [NR-1:0][        31:0] idle_count_q;

  assign ring_open = open_valid_q;

  // ===========================================================================
  // Block allocation
  // ===========================================================================

  logic                                        alloc;
  logic                                        alloc_available;
  block_id_t                                   alloc_block;

  // ===========================================================================
  // Writer
  // ===========================================================================

  logic                                        started_q;
  logic         [           1:0][   POS_W-1:0] position_q;
  logic         [   RING_IW-1:0]               ring_index;
  logic         [FRAME_UNIT_W:0]               unit_q;
  ring_t                                       ring;
  logic         [     POS_W-1:0]               start_pos;
  logic         [FRAME_UNIT_W:0]               total_units;
  logic         [FRAME_UNIT_W:0]               frame_units;
  logic                                        close_first;
  logic         [           1:0]               unit_count;
  logic         [           1:0][  UNIT_W-1:0] unit_data;
  logic         [           1:0][   POS_W-1:0] unit_pos;
  logic         [           1:0]               unit_write;
  logic                                        finishing;
  logic                                        writer_burst;
  block_burst_t                                writer_burst_data;
  logic                                        writer_close;
  block_id_t                                   writer_close_block;
  logic                                        advance;
  logic                                        can_advance;
  logic                                        last_unit_partial;
  logic         [UNIT_BYTES-1:0]               last_unit_mask;
  logic         [           4:0]               last_unit_bytes;

  // Working copy of the record's ring
  logic                                        work_open;
  block_id_t                                   work_block;
  logic         [  REGION_W-1:0]               work_region;
  logic         [    FILL_W-1:0]               work_fill;
  logic         [    FILL_W-1:0]               work_flushed;
  logic         [           1:0]               stage_write;
  logic         [           1:0][STAGE_AW-1:0] stage_addr;
  logic         [           1:0][  UNIT_W-1:0] stage_data;
  logic                                        need_alloc;
  logic                                        need_burst;
  logic                                        alloc_mid_region;

  assign ring = order_head.ring;
  assign ring_index = ring[RING_IW-1:0];
  assign start_pos = order_head.start[OFFSET32_W-1:5];
  assign total_units = (FRAME_UNIT_W + 1)'(order_head.size >> 5);
  assign frame_units = (FRAME_UNIT_W + 1)'(order_head.frame_units);

  // A record that starts outside the ring's open block closes that block
  assign close_first = order_valid && !started_q && open_valid_q[ring_index]
      && (open_region_q[ring_index] != start_pos[POS_W-1:7]);

  // Units this cycle: up to a pair of frame units, or up to two payload units.
  // A last frame unit alone in its pair is written with the first payload
  // unit.
  always_comb begin
    unit_count = 2'd0;
    unit_data  = '0;
    if (order_valid && !close_first) begin
      if (unit_q < frame_units) begin
        if (resp_valid) begin
          unit_count = ((unit_q + 1'b1 < frame_units) || (total_units > frame_units)) ? 2'd2 : 2'd1;
          unit_data[0] = resp_data[UNIT_W-1:0];
          unit_data[1] = (unit_q + 1'b1 < frame_units) ? resp_data[2*UNIT_W-1:UNIT_W]
              : order_head.payload[UNIT_W-1:0];
        end
      end else begin
        unit_count = (unit_q + 1'b1 < total_units) ? 2'd2 : 2'd1;
        unit_data[0] = (unit_q == frame_units) ? order_head.payload[UNIT_W-1:0]
            : order_head.payload[UNIT_W+:UNIT_W];
        unit_data[1] = order_head.payload[UNIT_W+:UNIT_W];
      end
    end
  end

  // Bytes past the captured length in the last frame unit are zeroed
  assign last_unit_bytes   = order_head.captured_length[4:0];
  assign last_unit_partial = (unit_q < frame_units) && (last_unit_bytes != '0);
  always_comb begin
    for (int unsigned byte_index = 0; byte_index < UNIT_BYTES; byte_index++) begin
      last_unit_mask[byte_index] = (5'(byte_index) < last_unit_bytes);
    end
  end

  assign finishing = (unit_count != '0)
      && ((unit_q + (FRAME_UNIT_W + 1)'(unit_count)) == total_units);

  // Walk the units through the ring's block
  always_comb begin
    work_open          = open_valid_q[ring_index];
    work_block         = open_block_q[ring_index];
    work_region        = open_region_q[ring_index];
    work_fill          = fill_q[ring_index];
    work_flushed       = flushed_q[ring_index];
    need_alloc         = 1'b0;
    need_burst         = 1'b0;
    alloc_mid_region   = 1'b0;
    writer_burst_data  = '0;
    writer_close       = 1'b0;
    writer_close_block = open_block_q[ring_index];
    unit_write         = '0;
    stage_write        = '0;
    stage_addr         = '0;
    stage_data         = '0;
    for (int unsigned index = 0; index < 2; index++) begin
      unit_pos[index] = started_q ? position_q[index] : start_pos + POS_W'(index);
    end

    if (close_first) begin
      writer_close = 1'b1;
      if (work_fill != work_flushed) begin
        need_burst                     = 1'b1;
        writer_burst_data.ring         = ring;
        writer_burst_data.block        = work_block;
        writer_burst_data.region_start = {work_region, 12'd0};
        writer_burst_data.first_unit   = SLOT_UNIT_W'(work_flushed);
        writer_burst_data.end_unit     = work_fill;
        writer_burst_data.end_offset   = {work_region, work_fill[6:0], 5'd0};
      end
      work_open = 1'b0;
    end else begin
      for (int unsigned index = 0; index < 2; index++) begin
        if (32'(unit_count) > index) begin
          if (!work_open || (work_region != unit_pos[index][POS_W-1:7])) begin
            need_alloc   = 1'b1;
            alloc_mid_region = (unit_pos[index][6:0] != '0);
            work_open    = 1'b1;
            work_block   = alloc_block;
            work_region  = unit_pos[index][POS_W-1:7];
            work_fill    = '0;
            work_flushed = '0;
          end
          unit_write[index] = 1'b1;
          stage_write[unit_pos[index][0]] = 1'b1;
          stage_addr[unit_pos[index][0]] = STAGE_AW'({work_block, unit_pos[index][6:1]});
          stage_data[unit_pos[index][0]] = unit_data[index];
          if (last_unit_partial && ((unit_q + (FRAME_UNIT_W + 1)'(index) + 1'b1) == frame_units))
          begin
            for (int unsigned byte_index = 0; byte_index < UNIT_BYTES; byte_index++) begin
              if (!last_unit_mask[byte_index]) begin
                stage_data[unit_pos[index][0]][byte_index*8+:8] = 8'h00;
              end
            end
          end
          work_fill = FILL_W'(unit_pos[index][6:0]) + 1'b1;
          if (work_fill == FULL_FILL) begin
            need_burst                     = 1'b1;
            writer_burst_data.ring         = ring;
            writer_burst_data.block        = work_block;
            writer_burst_data.region_start = {work_region, 12'd0};
            writer_burst_data.first_unit   = SLOT_UNIT_W'(work_flushed);
            writer_burst_data.end_unit     = FULL_FILL;
            writer_burst_data.end_offset   = {work_region, 12'd0} + OFFSET32_W'(BLOCK_BYTES);
            writer_close                   = 1'b1;
            writer_close_block             = work_block;
            work_open                      = 1'b0;
            work_flushed                   = FULL_FILL;
          end
        end
      end
    end
  end

  // Everything a step needs must be ready in the same cycle
  assign can_advance = (!need_burst || burst_ready) && (!need_alloc || alloc_available)
      && (!finishing || release_ready || (order_head.kind != KIND_CAPTURE));
  assign advance = order_valid && (close_first || (unit_count != '0)) && can_advance;

  assign alloc = advance && need_alloc;
  assign writer_burst = advance && need_burst;
  assign resp_pop = advance && (unit_q < frame_units) && (unit_count != '0);
  assign order_pop = advance && finishing;

  assign desc_valid = order_valid && finishing && can_advance;
  assign desc = '{
          ring: ring,
          kind: order_head.kind,
          start: order_head.start,
          length: order_head.size,
          end_offset: order_head.start + OFFSET32_W'(order_head.size)
      };

  assign release_valid = order_valid && finishing && can_advance
      && (order_head.kind == KIND_CAPTURE);
  assign release_req = '{
          id: order_head.id,
          first_cell: order_head.first_cell,
          cell_count: order_head.cell_count
      };

  assign record_done = order_pop;
  assign record_done_ring = ring;

  // Unit positions of the next step, so that no step adds the record start
  always_ff @(posedge clk) begin
    if (advance) begin
      position_q[0] <= unit_pos[0] + POS_W'(unit_count);
      position_q[1] <= unit_pos[1] + POS_W'(unit_count);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      unit_q    <= '0;
    end else if (advance) begin
      if (finishing) begin
        started_q <= 1'b0;
        unit_q    <= '0;
      end else begin
        started_q <= 1'b1;
        unit_q    <= unit_q + (FRAME_UNIT_W + 1)'(unit_count);
      end
    end
  end

  // ===========================================================================
  // Idle and drain flushes
  // ===========================================================================

  logic                       flush_fire;
  logic                       flush_found;
  ring_t                      flush_ring;
  logic                       flush_burst;
  logic                       flush_close;
  block_burst_t               flush_burst_data;
  logic         [RING_IW-1:0] flush_index;

  assign flush_index = flush_ring[RING_IW-1:0];

  // The idle limit is compared a cycle ahead. A ring written in that cycle
  // restarts its count from zero, which the flush condition excludes.
  logic [NR-1:0] idle_reached_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_reached_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        idle_reached_q[index] <= idle_count_q[index] >= block_idle_cycles;
      end
    end
  end

  always_comb begin
    flush_found = 1'b0;
    flush_ring  = '0;
    for (int unsigned index = 0; index < NR; index++) begin
      if (!flush_found && open_valid_q[index] && !ring_has_records[index]
          && (ring_draining[index] || ((fill_q[index] != flushed_q[index])
          && idle_reached_q[index] && (idle_count_q[index] != '0)))) begin
        flush_found = 1'b1;
        flush_ring  = ring_t'(index);
      end
    end
  end

  assign flush_burst = flush_found && (fill_q[flush_index] != flushed_q[flush_index]);
  assign flush_close = flush_found && ring_draining[flush_index];
  assign flush_fire  = flush_found && (!flush_burst || (burst_ready && !writer_burst));

  always_comb begin
    flush_burst_data.ring = flush_ring;
    flush_burst_data.block = open_block_q[flush_index];
    flush_burst_data.region_start = {open_region_q[flush_index], 12'd0};
    flush_burst_data.first_unit = SLOT_UNIT_W'(flushed_q[flush_index]);
    flush_burst_data.end_unit = fill_q[flush_index];
    flush_burst_data.end_offset = {open_region_q[flush_index], fill_q[flush_index][6:0], 5'd0};
  end

  assign burst_valid = writer_burst || (flush_fire && flush_burst);
  assign burst       = writer_burst ? writer_burst_data : flush_burst_data;

  // ===========================================================================
  // Ring state update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= '0;
      idle_count_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        if (idle_count_q[index] != '1) begin
          idle_count_q[index] <= idle_count_q[index] + 1'b1;
        end
      end
      if (advance) begin
        open_valid_q[ring_index] <= work_open;
        if (unit_write != '0) begin
          idle_count_q[ring_index] <= '0;
        end
      end
      if (flush_fire && flush_close) begin
        open_valid_q[flush_index] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      open_block_q[ring_index]  <= work_block;
      open_region_q[ring_index] <= work_region;
      fill_q[ring_index]        <= work_fill;
      flushed_q[ring_index]     <= work_flushed;
    end
    if (flush_fire) begin
      flushed_q[flush_index] <= fill_q[flush_index];
    end
  end

  // ===========================================================================
  // Staging memory
  // ===========================================================================

  // Staging writes are registered, so that the copy step does not also drive
  // the macro inputs. A burst is read by the host writer two cycles after it
  // is queued at the earliest, which is after the write lands.
  logic [1:0]               stage_write_q;
  logic [1:0][STAGE_AW-1:0] stage_addr_q;
  logic [1:0][  UNIT_W-1:0] stage_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_write_q <= '0;
    end else begin
      stage_write_q <= advance ? stage_write : '0;
    end
  end

  always_ff @(posedge clk) begin
    stage_addr_q <= stage_addr;
    stage_data_q <= stage_data;
  end

  // Two halves of each 64-byte beat, so that a record starting on the upper
  // half writes two units to two different beats in one cycle.
  for (genvar half = 0; half < 2; half++) begin : g_half
    jm_ram_1r1w #(
        .DEPTH(SB * BEATS_PER_BLOCK),
        .WIDTH(UNIT_W)
    ) u_stage (
        .clk  (clk),
        .we   (stage_write_q[half]),
        .waddr(stage_addr_q[half]),
        .wdata(stage_data_q[half]),
        .re   (staging_read),
        .raddr(staging_read_addr),
        .rdata(staging_rdata[half*UNIT_W+:UNIT_W])
    );
  end

  // ===========================================================================
  // Block lifetime
  // ===========================================================================

  jm_capdma_blocks #(
      .CFG(CFG)
  ) u_blocks (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc             (alloc),
      .alloc_available   (alloc_available),
      .alloc_block       (alloc_block),
      .close_valid       (advance && writer_close),
      .close_block       (writer_close_block),
      .flush_close_valid (flush_fire && flush_close),
      .flush_close_block (open_block_q[flush_index]),
      .burst_push        (burst_valid && burst_ready),
      .burst_block       (burst.block),
      .block_retire_valid(block_retire_valid),
      .block_retire      (block_retire),
      .block_freed       (block_freed)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  response_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) read_data_valid |-> resp_in_ready)
  else $error("%m: read response without room");

  no_response_without_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_data_valid |-> (reads_outstanding_q != '0))
  else $error("%m: read response without a request");

  allocation_covered_by_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      order_valid && need_alloc && !close_first |-> alloc_available)
  else $error("%m: staging block needed but none free");

  new_block_starts_at_slot_zero :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !alloc_mid_region)
  else $error("%m: block opened in mid-region");

  // An open block is never full, so its fill fits below the region bits
  open_block_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      (close_first || flush_found) |-> (fill_q[close_first ? ring_index : flush_index] < FULL_FILL))
  else $error("%m: open block is full");

  burst_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_valid |-> (FILL_W'(burst.first_unit) < burst.end_unit))
  else $error("%m: empty block burst");

  // Once a drain flush has closed a ring's block, every record of the ring
  // has been written, so none may reach the writer until the ring restarts
  logic [NR-1:0] drain_closed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_closed_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        if (!ring_draining[index]) begin
          drain_closed_q[index] <= 1'b0;
        end else if (flush_fire && flush_close && (32'(flush_index) == index)) begin
          drain_closed_q[index] <= 1'b1;
        end
      end
    end
  end

  no_record_after_drain_close :
  assert property (@(posedge clk) disable iff (!rst_n) order_valid |-> !drain_closed_q[ring_index])
  else $error("%m: record of ring %0d after its drain flush", ring);
`endif

endmodule
