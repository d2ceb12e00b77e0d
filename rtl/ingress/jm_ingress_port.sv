// =============================================================================
// jm_ingress_port.sv : one MAC port, frame checks and cell segmentation
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_ingress_port
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG             = JM_CFG_FULL,
    parameter int unsigned PORT            = 0,
    parameter int unsigned WRITE_DEPTH     = 4,
    parameter int unsigned WINDOW          = 4,
    parameter int unsigned FRAME_END_DELAY = 34,
    parameter type         write_t         = buf_write_t,
    parameter type         list_t          = cell_list_write_t,
    parameter type         end_t           = frame_end_t
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic  enable,
    input time_t block_time,

    // AXI4-Stream beat, always taken outside reset
    input logic                  tvalid,
    input logic [    BEAT_W-1:0] tdata,
    input logic [BEAT_BYTES-1:0] tkeep,
    input logic                  tlast,
    input logic [      TIME_W:0] tuser,

    // Cell stash and ID pool
    input  logic                   stash_valid,
    input  cell_t                  stash_cell,
    output logic                   stash_take,
    input  logic                   id_valid,
    input  logic  [LOCAL_ID_W-1:0] id_local,
    output logic                   id_take,

    // Oldest unwritten beats, oldest in slot 0; any one may be written
    output logic   [WINDOW-1:0] window_valid,
    output write_t [WINDOW-1:0] window,
    input  logic   [WINDOW-1:0] take,
    input  logic                write_pending,

    // Packet buffer cell lists
    output logic  cell_list_valid,
    output list_t cell_list,

    // Parser
    output logic         header_valid,
    output header_beat_t header,
    output logic         frame_end_valid,
    output end_t         frame_end,

    // Cells and ID of dropped frames
    output logic                   return_cell_valid,
    input  logic                   return_cell_ready,
    output cell_t                  return_cell,
    output logic                   return_id_valid,
    input  logic                   return_id_ready,
    output logic  [LOCAL_ID_W-1:0] return_id,

    // Statistics
    output port_stats_t stats
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MIN_BYTES = CFG.min_frame_bytes;
  localparam int unsigned MAX_BYTES = CFG.max_frame_bytes;
  localparam int unsigned GIANT_BEAT = (MAX_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned BEAT_LIMIT = (1 << BEAT_IDX_W) - 1;
  localparam int unsigned KEEP_W = $clog2(BEAT_BYTES + 1);
  localparam int unsigned WIDE_LEN_W = LEN_W + 1;
  localparam int unsigned OWNED_DEPTH = 64;
  localparam int unsigned END_DEPTH = FRAME_END_DELAY / 2 + 2;
  localparam int unsigned MARK_W = 16;
  localparam int unsigned NOW_W = 8;

  typedef enum logic [2:0] {
    REASON_NONE,
    REASON_RUNT,
    REASON_GIANT,
    REASON_BAD_FCS,
    REASON_NO_CELL,
    REASON_NO_ID,
    REASON_DISABLED,
    REASON_RESYNC
  } reason_e;

  // Beat with its place in the port's write stream
  typedef struct packed {
    logic [MARK_W-1:0] order;
    write_t            beat;
  } queued_t;

  // Frame end waiting for its fixed delay
  typedef struct packed {
    end_t              record;
    logic [NOW_W-1:0]  due;
    logic [MARK_W-1:0] mark;
  } pending_end_t;

  // ===========================================================================
  // Input register
  // ===========================================================================

  logic               in_valid_q;
  logic  [BEAT_W-1:0] in_data_q;
  logic  [KEEP_W-1:0] in_bytes_q;
  logic               in_last_q;
  logic  [  TIME_W:0] in_user_q;
  logic               in_enable_q;
  time_t              in_time_q;
  logic               enable_last_q;
  logic               in_rise_q;

  // Bytes of a beat, counted before the register so that the frame length
  // of the beat decisions starts at a register
  function automatic logic [KEEP_W-1:0] keep_count(input logic [BEAT_BYTES-1:0] keep);
    logic [KEEP_W-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      count += KEEP_W'(keep[lane]);
    end
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q    <= 1'b0;
      enable_last_q <= 1'b0;
      in_rise_q     <= 1'b0;
    end else begin
      in_valid_q    <= tvalid;
      enable_last_q <= enable;
      in_rise_q     <= enable && !enable_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (tvalid) begin
      in_data_q   <= tdata;
      in_bytes_q  <= keep_count(tkeep);
      in_last_q   <= tlast;
      in_user_q   <= tuser;
      in_enable_q <= enable;
      in_time_q   <= block_time;
    end
  end

  // ===========================================================================
  // Frame state
  // ===========================================================================

  logic                     resync_q;
  logic                     in_frame_q;
  logic                     accepting_q;
  logic                     dropped_q;
  reason_e                  reason_q;
  logic    [BEAT_IDX_W-1:0] beat_q;
  logic    [CELL_IDX_W-1:0] cells_q;
  cell_t                    cell_q;
  cell_t                    first_cell_q;
  logic    [LOCAL_ID_W-1:0] id_q;
  time_t                    mac_time_q;
  seq_t                     seq_q;
  logic    [    MARK_W-1:0] push_count_q;
  logic    [    MARK_W-1:0] oldest;
  logic    [     NOW_W-1:0] now_q;

  logic                     write_room;
  logic                     owned_room;
  logic                     close_room;
  logic                     end_room;

  // ===========================================================================
  // Beat decisions
  // ===========================================================================

  logic                     first;
  logic                     last;
  logic    [BEAT_IDX_W-1:0] beat_index;
  logic                     cell_boundary;
  logic    [WIDE_LEN_W-1:0] length;
  logic                     resync_now;
  logic                     begin_frame;
  logic                     alloc;
  logic                     push_beat;
  logic                     drop_now;
  reason_e                  start_reason;
  reason_e                  drop_reason;
  reason_e                  early_reason;
  reason_e                  final_reason;
  logic                     close;
  logic                     accepted;
  logic    [CELL_IDX_W-1:0] cells_after;
  cell_t                    beat_cell;
  logic    [LOCAL_ID_W-1:0] frame_id;
  logic    [    MARK_W-1:0] mark;

  assign first         = !in_frame_q;
  assign last          = in_valid_q && in_last_q;
  assign beat_index    = first ? '0 : beat_q;
  assign cell_boundary = (beat_index[2:0] == 3'd0);
  assign resync_now    = resync_q || in_rise_q;
  assign length        = {beat_index, 5'd0} + WIDE_LEN_W'(in_bytes_q);

  // A frame is only started with everything it needs at its first beat, so
  // a frame that is discarded from the start sends nothing to the parser.
  always_comb begin
    begin_frame  = 1'b0;
    alloc        = 1'b0;
    push_beat    = 1'b0;
    drop_now     = 1'b0;
    start_reason = REASON_NONE;
    drop_reason  = REASON_NONE;
    if (in_valid_q) begin
      if (first) begin
        if (resync_now) begin
          start_reason = REASON_RESYNC;
        end else if (!in_enable_q) begin
          start_reason = REASON_DISABLED;
        end else if (in_last_q) begin
          start_reason = REASON_RUNT;
        end else if (!stash_valid || !write_room || !owned_room || !close_room) begin
          start_reason = REASON_NO_CELL;
        end else if (!id_valid) begin
          start_reason = REASON_NO_ID;
        end else begin
          begin_frame = 1'b1;
          alloc       = 1'b1;
          push_beat   = 1'b1;
        end
      end else if (accepting_q && !dropped_q) begin
        if (resync_now) begin
          drop_now    = 1'b1;
          drop_reason = REASON_RESYNC;
        end else if (32'(beat_index) >= GIANT_BEAT) begin
          drop_now    = 1'b1;
          drop_reason = REASON_GIANT;
        end else if (cell_boundary && (!stash_valid || !owned_room)) begin
          drop_now    = 1'b1;
          drop_reason = REASON_NO_CELL;
        end else if (!write_room) begin
          drop_now    = 1'b1;
          drop_reason = REASON_NO_CELL;
        end else begin
          alloc     = cell_boundary;
          push_beat = 1'b1;
        end
      end
    end
  end

  // Outcome at the last beat, in counting order
  // A frame dropped early for a cell, an ID or its length still counts as
  // giant, runt or bad FCS when one of those applies, because the beat count
  // goes on through the drop and the FCS flag comes with the last beat.
  always_comb begin
    if (first) begin
      early_reason = start_reason;
    end else if (!accepting_q || dropped_q) begin
      early_reason = reason_q;
    end else begin
      early_reason = drop_reason;
    end

    if (resync_now) begin
      final_reason = REASON_RESYNC;
    end else if (early_reason == REASON_DISABLED) begin
      final_reason = REASON_DISABLED;
    end else if (length > WIDE_LEN_W'(MAX_BYTES)) begin
      final_reason = REASON_GIANT;
    end else if (length < WIDE_LEN_W'(MIN_BYTES)) begin
      final_reason = REASON_RUNT;
    end else if (in_user_q[TIME_W]) begin
      final_reason = REASON_BAD_FCS;
    end else begin
      final_reason = early_reason;
    end
  end

  assign close       = last && !first && accepting_q;
  assign accepted    = close && (final_reason == REASON_NONE);
  assign cells_after = cells_q + CELL_IDX_W'(alloc);
  assign beat_cell   = alloc ? stash_cell : cell_q;
  assign frame_id    = first ? id_local : id_q;
  assign mark        = push_count_q + MARK_W'(push_beat);
  assign stash_take  = alloc;
  assign id_take     = begin_frame;

  // ===========================================================================
  // Frame state update
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resync_q     <= 1'b1;
      in_frame_q   <= 1'b0;
      accepting_q  <= 1'b0;
      dropped_q    <= 1'b0;
      reason_q     <= REASON_NONE;
      beat_q       <= '0;
      cells_q      <= '0;
      seq_q        <= '0;
      push_count_q <= '0;
      now_q        <= '0;
    end else begin
      resync_q     <= resync_now && !last;
      now_q        <= now_q + 1'b1;
      push_count_q <= mark;
      if (in_valid_q) begin
        in_frame_q <= !in_last_q;
        beat_q     <= (32'(beat_index) == BEAT_LIMIT) ? beat_index : beat_index + 1'b1;
        if (first) begin
          accepting_q <= begin_frame;
          dropped_q   <= 1'b0;
          reason_q    <= start_reason;
          cells_q     <= CELL_IDX_W'(begin_frame);
        end else begin
          cells_q <= cells_after;
          if (drop_now) begin
            dropped_q <= 1'b1;
            reason_q  <= drop_reason;
          end
        end
      end
      if (accepted) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      cell_q <= stash_cell;
    end
    if (begin_frame) begin
      first_cell_q <= stash_cell;
      id_q         <= id_local;
      mac_time_q   <= in_user_q[TIME_W-1:0];
    end
  end

  // ===========================================================================
  // Write FIFO and window
  // ===========================================================================

  // The FIFO feeds a window of the oldest beats. The write scheduler in the
  // ingress top may write any window slot, so a bank conflict on the oldest
  // beat need not stall the port. The window stays packed toward slot 0.
  queued_t              write_in;
  logic                 queue_valid;
  logic                 queue_pop;
  queued_t              queue_head;
  logic    [WINDOW-1:0] slot_valid_q;
  queued_t [WINDOW-1:0] slot_q;
  logic    [WINDOW-1:0] shift;
  logic                 taken_any;
  logic    [WINDOW-1:0] last_filled;
  logic    [WINDOW-1:0] first_free;
  logic    [WINDOW-1:0] stays_filled;
  logic    [WINDOW-1:0] fill;
  logic    [WINDOW-1:0] slot_valid_next;
  queued_t [WINDOW-1:0] slot_next;

  always_comb begin
    write_in              = '0;
    write_in.order        = push_count_q;
    write_in.beat.cell_id = beat_cell;
    write_in.beat.beat    = beat_index[2:0];
    write_in.beat.data    = in_data_q;
  end

  jm_fifo #(
      .T    (queued_t),
      .DEPTH(WRITE_DEPTH)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_beat),
      .in_ready (write_room),
      .in_data  (write_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_head),
      .level    ()
  );

  // Slots above the written one move down, and the FIFO head fills the
  // first free slot
  // The window is packed and at most one slot is taken, so the free slot is
  // found from the valid bits alone and the write picks one of two answers.
  always_comb begin
    logic taken;
    taken = 1'b0;
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      taken |= take[slot];
      shift[slot] = taken;
      last_filled[slot] = slot_valid_q[slot]
                          && ((slot + 1 == WINDOW) || !slot_valid_q[(slot+1)%WINDOW]);
      first_free[slot] = !slot_valid_q[slot]
                         && ((slot == 0) || slot_valid_q[(slot+WINDOW-1)%WINDOW]);
      stays_filled[slot] = taken_any ? ((slot + 1 < WINDOW) && slot_valid_q[(slot+1)%WINDOW])
                                     : slot_valid_q[slot];
    end
  end

  assign taken_any = take != '0;
  assign fill      = taken_any ? last_filled : first_free;
  assign queue_pop = queue_valid && (!slot_valid_q[WINDOW-1] || taken_any);

  always_comb begin
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      slot_next[slot] = slot_q[slot];
      if (shift[slot] && (slot + 1 < WINDOW)) begin
        slot_next[slot] = slot_q[(slot+1)%WINDOW];
      end
      if (fill[slot]) begin
        slot_next[slot] = queue_head;
      end
      slot_valid_next[slot] = stays_filled[slot] || (fill[slot] && queue_pop);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      slot_valid_q <= slot_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    slot_q <= slot_next;
  end

  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_window
    assign window[slot] = slot_q[slot].beat;
  end

  assign window_valid = slot_valid_q;

  // Place of the oldest beat not yet written. A beat taken from the window
  // waits a cycle in the output register, and is older than the window if it
  // came from slot 0.
  logic [MARK_W-1:0] taken_order_q;
  logic [MARK_W-1:0] queued_oldest;
  logic [MARK_W-1:0] order_gap;
  logic              taken_older;

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < WINDOW; slot++) begin
      if (take[slot]) begin
        taken_order_q <= slot_q[slot].order;
      end
    end
  end

  assign queued_oldest = slot_valid_q[0] ? slot_q[0].order
      : (queue_valid ? queue_head.order : push_count_q);
  assign order_gap = taken_order_q - queued_oldest;
  assign taken_older = write_pending && order_gap[MARK_W-1];
  assign oldest = taken_older ? taken_order_q : queued_oldest;

  // ===========================================================================
  // Header beats, cell list and statistics
  // ===========================================================================

  logic         header_valid_q;
  header_beat_t header_q;
  logic         list_valid_q;
  list_t        list_q;
  port_stats_t  stats_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid_q <= 1'b0;
      list_valid_q   <= 1'b0;
      stats_q        <= '0;
    end else begin
      header_valid_q <= in_valid_q && (begin_frame || (!first && accepting_q)) && (beat_index < 3);
      list_valid_q <= alloc;
      stats_q <= '0;
      stats_q.accepted <= last && accepted;
      stats_q.runt <= last && (final_reason == REASON_RUNT);
      stats_q.giant <= last && (final_reason == REASON_GIANT);
      stats_q.bad_fcs <= last && (final_reason == REASON_BAD_FCS);
      stats_q.no_cell <= last && (final_reason == REASON_NO_CELL);
      stats_q.no_id <= last && (final_reason == REASON_NO_ID);
      stats_q.disabled <= last && (final_reason == REASON_DISABLED);
      stats_q.resync <= last && (final_reason == REASON_RESYNC);
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_q) begin
      header_q.index <= beat_index[1:0];
      header_q.data  <= in_data_q;
    end
    if (alloc) begin
      list_q         <= '0;
      list_q.id      <= {PORT_W'(PORT), frame_id};
      list_q.index   <= first ? '0 : cells_q;
      list_q.cell_id <= stash_cell;
    end
  end

  assign header_valid    = header_valid_q;
  assign header          = header_q;
  assign cell_list_valid = list_valid_q;
  assign cell_list       = list_q;
  assign stats           = stats_q;

  // ===========================================================================
  // Frame ends at a fixed delay
  // ===========================================================================

  pending_end_t              end_in;
  logic                      end_head_valid;
  logic                      end_pop;
  pending_end_t              end_head;
  logic                      end_valid_q;
  end_t                      end_q;
  logic         [MARK_W-1:0] end_mark_q;

  // The entry is pushed one cycle after the last beat was taken and loaded
  // into the output register one cycle before it is presented.
  always_comb begin
    end_in                            = '0;
    end_in.record.accepted            = accepted;
    end_in.record.packet.id           = {PORT_W'(PORT), id_q};
    end_in.record.packet.seq          = seq_q;
    end_in.record.packet.length       = LEN_W'(length);
    end_in.record.packet.first_cell   = first_cell_q;
    end_in.record.packet.cell_count   = cells_after;
    end_in.record.packet.mac_time     = mac_time_q;
    end_in.record.packet.arrival_time = in_time_q;
    end_in.due                        = now_q + NOW_W'(FRAME_END_DELAY - 2);
    end_in.mark                       = mark;
  end

  jm_fifo #(
      .T    (pending_end_t),
      .DEPTH(END_DEPTH)
  ) u_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (close),
      .in_ready (end_room),
      .in_data  (end_in),
      .out_valid(end_head_valid),
      .out_ready(end_pop),
      .out_data (end_head),
      .level    ()
  );

  assign end_pop = end_head_valid && (end_head.due == now_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_valid_q <= 1'b0;
    end else begin
      end_valid_q <= end_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (end_pop) begin
      end_q      <= end_head.record;
      end_mark_q <= end_head.mark;
    end
  end

  assign frame_end_valid = end_valid_q;
  assign frame_end       = end_q;

  // ===========================================================================
  // Cells owned by frames not yet closed
  // ===========================================================================

  jm_ingress_owned #(
      .OWNED_DEPTH(OWNED_DEPTH),
      .CLOSE_DEPTH(END_DEPTH),
      .MARK_W     (MARK_W)
  ) u_owned (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc            (alloc),
      .alloc_cell       (stash_cell),
      .owned_room       (owned_room),
      .close            (close),
      .close_count      (cells_after),
      .close_dropped    (!accepted),
      .close_id         (id_q),
      .close_mark       (mark),
      .close_room       (close_room),
      .oldest_taken     (taken_order_q),
      .oldest_queued    (queued_oldest),
      .taken_older      (taken_older),
      .return_cell_valid(return_cell_valid),
      .return_cell_ready(return_cell_ready),
      .return_cell      (return_cell),
      .return_id_valid  (return_id_valid),
      .return_id_ready  (return_id_ready),
      .return_id        (return_id)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  function automatic logic still_queued(logic [MARK_W-1:0] first_waiting,
                                        logic [MARK_W-1:0] target);
    logic [MARK_W-1:0] distance;
    distance = first_waiting - target;
    return distance[MARK_W-1];
  endfunction

  initial begin
    assert (FRAME_END_DELAY >= 3 && FRAME_END_DELAY < (1 << (NOW_W - 1)))
    else $fatal(1, "%m: frame end delay %0d out of range", FRAME_END_DELAY);
    assert (MIN_BYTES > BEAT_BYTES)
    else $fatal(1, "%m: a one-beat frame of %0d bytes would not be a runt", BEAT_BYTES);
    assert (BEAT_LIMIT * BEAT_BYTES > MAX_BYTES)
    else $fatal(1, "%m: beat count saturates at or below %0d bytes", MAX_BYTES);
  end

  dropped_frame_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_beat |-> first || (accepting_q && !dropped_q && !drop_now))
  else $error("%m: beat of a dropped frame pushed for writing");

  length_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && !resync_now && ((early_reason == REASON_GIANT) || (early_reason == REASON_RUNT))
      |-> (final_reason == early_reason))
  else $error("%m: frame dropped for its length counted in another class");

  resync_drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      last && (early_reason == REASON_RESYNC) |-> resync_now)
  else $error("%m: frame dropped for resync counted otherwise");

  write_fifo_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) push_beat |-> write_room)
  else $error("%m: beat pushed into a full write FIFO");

  frame_beats_written_before_end :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end_valid |-> !still_queued(
      oldest, end_mark_q
  ))
  else $error("%m: frame end presented with beats still in the write FIFO");

  end_queue_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> end_room && close_room)
  else $error("%m: frame end or close queue full");

  owned_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> owned_room && stash_valid)
  else $error("%m: cell taken without room or stash");

  id_available :
  assert property (@(posedge clk) disable iff (!rst_n) id_take |-> id_valid)
  else $error("%m: packet ID taken from an empty pool");

  cell_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc |-> (32'(cells_q) < CFG.max_cells_per_packet) || first)
  else $error("%m: frame takes more than %0d cells", CFG.max_cells_per_packet);

  one_stat_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stats))
  else $error("%m: more than one statistics pulse in a cycle");

  stat_per_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n) $past(last) |-> $onehot(stats))
  else $error("%m: a frame ended without exactly one statistics pulse");

  take_only_filled_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      take
  ) && ((take & ~slot_valid_q) == '0))
  else $error("%m: write of an empty slot or of two slots");

  window_packed :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_valid_q & (slot_valid_q + 1'b1)) == '0)
  else $error("%m: window not packed toward slot 0");
`endif

endmodule
