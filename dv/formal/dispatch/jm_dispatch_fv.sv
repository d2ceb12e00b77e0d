// =============================================================================
// jm_dispatch_fv.sv : flow lock and hand-off order proof harness
// =============================================================================

module jm_dispatch_fv
  import jm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              lookup_valid,
    input pkt_id_t           lookup_id,
    input line_t             lookup_line,
    input logic              lookup_line_valid,
    input logic              line_event_valid,
    input line_event_t       line_event,
    input logic        [1:0] bypass_valid,
    input pkt_id_t     [1:0] bypass_id,
    input logic              context_req_ready,
    input logic              context_resp_valid,
    input logic              context_write_ready,
    input logic              handoff_ready,
    input logic              retire_valid,
    input logic              retire_has_flow,
    input line_t             retire_line,
    input logic              error_ready,
    input line_t             watched_line,
    input pkt_id_t           watched_packet
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Packet records, contexts and settings are carried, never tested, by
  // dispatch, so they are tied off. IDs, lines and flags stay free.
  block_cfg_t          cfg;
  lookup_resp_t        lookup;
  pkt_t          [1:0] bypass;
  context_resp_t       context_resp;
  retire_t             retire;

  always_comb begin
    cfg               = '0;
    lookup            = '0;
    lookup.packet.id  = lookup_id;
    lookup.line       = lookup_line;
    lookup.line_valid = lookup_line_valid;
    bypass            = '0;
    bypass[0].id      = bypass_id[0];
    bypass[1].id      = bypass_id[1];
    context_resp      = '0;
    retire            = '0;
    retire.has_flow   = retire_has_flow;
    retire.line       = retire_line;
  end

  logic                 lookup_ready;
  logic                 line_event_ready;
  logic           [1:0] bypass_ready;
  logic                 context_req_valid;
  context_req_t         context_req;
  logic                 context_write_valid;
  context_write_t       context_write;
  logic                 handoff_valid;
  handoff_t             handoff;
  logic                 retire_ready;
  logic                 error_valid;
  verdict_msg_t         error;
  logic                 stat_fill_error;
  logic                 stat_no_flow;

  jm_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .handoff_valid      (handoff_valid),
      .handoff_ready      (handoff_ready),
      .handoff            (handoff),
      .retire_valid       (retire_valid),
      .retire_ready       (retire_ready),
      .retire             (retire),
      .error_valid        (error_valid),
      .error_ready        (error_ready),
      .error              (error),
      .stat_fill_error    (stat_fill_error),
      .stat_no_flow       (stat_no_flow)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

  logic lookup_well_formed;
  logic event_well_formed;
  logic response_expected;
  logic retire_of_held_line;
  logic handoff_fire;
  logic handoff_line_free;
  logic handoff_of_waiting_packet;
  logic handoff_in_line_order;
  logic error_fire;
  logic error_of_waiting_packet;

  jm_dispatch_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lookup_valid             (lookup_valid),
      .lookup_ready             (lookup_ready),
      .lookup                   (lookup),
      .line_event_valid         (line_event_valid),
      .line_event_ready         (line_event_ready),
      .line_event               (line_event),
      .context_req_valid        (context_req_valid),
      .context_req_ready        (context_req_ready),
      .context_resp_valid       (context_resp_valid),
      .context_write_valid      (context_write_valid),
      .context_write_ready      (context_write_ready),
      .context_write            (context_write),
      .handoff_valid            (handoff_valid),
      .handoff_ready            (handoff_ready),
      .handoff                  (handoff),
      .retire_valid             (retire_valid),
      .retire_ready             (retire_ready),
      .retire                   (retire),
      .error_valid              (error_valid),
      .error_ready              (error_ready),
      .error                    (error),
      .lookup_well_formed       (lookup_well_formed),
      .event_well_formed        (event_well_formed),
      .response_expected        (response_expected),
      .retire_of_held_line      (retire_of_held_line),
      .handoff_fire             (handoff_fire),
      .handoff_line_free        (handoff_line_free),
      .handoff_of_waiting_packet(handoff_of_waiting_packet),
      .handoff_in_line_order    (handoff_in_line_order),
      .error_fire               (error_fire),
      .error_of_waiting_packet  (error_of_waiting_packet)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  always_comb begin
    if (rst_n) begin
      if (lookup_valid) begin
        assume (lookup_well_formed);
      end
      if (line_event_valid) begin
        assume (event_well_formed);
        // Removed by the tasks that take fill errors
        fill_done_only : assume (line_event.kind == LINE_FILL_DONE);
      end
      if (context_resp_valid) begin
        assume (response_expected);
      end
      if (retire_valid) begin
        assume (retire_of_held_line);
      end
    end
  end

  // Offers toward dispatch are held until taken. Only the free fields are
  // compared, the rest being tied off.
  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      if ($past(lookup_valid && !lookup_ready)) begin
        assume (lookup_valid && ({lookup_id, lookup_line, lookup_line_valid} ==
                                 $past({lookup_id, lookup_line, lookup_line_valid})));
      end
      if ($past(line_event_valid && !line_event_ready)) begin
        assume (line_event_valid && (line_event == $past(line_event)));
      end
      if ($past(retire_valid && !retire_ready)) begin
        assume (retire_valid &&
                ({retire_has_flow, retire_line} == $past({retire_has_flow, retire_line})));
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // An induction needs the slice's own bookkeeping. A line has at most one
  // packet between the ready queue and the engine or one thread holding it,
  // and neither without its lock. Queue depths and field positions repeat
  // those of jm_dispatch_slice and jm_dispatch_stage, and a change there
  // fails the proof rather than passing it.
  localparam int unsigned SLOTS = CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS);
  localparam int unsigned IDS = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned INDEX_BITS = $clog2(IDS);
  localparam int unsigned STAGE_DEPTH = 8;
  localparam int unsigned READY_LEVEL_W = $clog2(IDS + 1);
  localparam int unsigned STAGE_LEVEL_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned STAGE_POINTER_W = $clog2(STAGE_DEPTH);
  localparam int unsigned LOCK_BIT = 2 * INDEX_BITS + 2;
  localparam int unsigned READY_BASE = 0;
  localparam int unsigned FLIGHT_BASE = READY_BASE + IDS;
  localparam int unsigned STORE_BASE = FLIGHT_BASE + STAGE_DEPTH;
  localparam int unsigned PICK_DEPTH = 2;
  localparam int unsigned HOLD_DEPTH = 3;
  localparam int unsigned PICK_BASE = STORE_BASE + STAGE_DEPTH + 3;
  localparam int unsigned HOLD_BASE = PICK_BASE + PICK_DEPTH;
  localparam int unsigned SINGLE_BASE = HOLD_BASE + HOLD_DEPTH;
  localparam int unsigned PLACES = SINGLE_BASE + 5;

  function automatic logic [SLOT_BITS-1:0] slot_of(line_t line);
    return line[SLOT_BITS-1:0];
  endfunction

  function automatic logic line_of_slice(line_t line);
    return (line >> SLOT_BITS) == '0;
  endfunction

  logic  [PLACES-1:0] place_used;
  line_t [PLACES-1:0] place_line;
  logic               init_busy;

  assign init_busy = u_dispatch.g_slice[0].u_slice.init_busy_q;

  // Ready queue
  logic [READY_LEVEL_W-1:0] ready_level;
  logic [   INDEX_BITS-1:0] ready_read;
  logic [   INDEX_BITS-1:0] ready_write;
  logic                     ready_in_ready;

  assign ready_level    = u_dispatch.g_slice[0].u_slice.u_ready.g_flops.level_q;
  assign ready_read     = u_dispatch.g_slice[0].u_slice.u_ready.g_flops.read_pointer_q;
  assign ready_write    = u_dispatch.g_slice[0].u_slice.u_ready.g_flops.write_pointer_q;
  assign ready_in_ready = u_dispatch.g_slice[0].u_slice.u_ready.in_ready_q;

  for (genvar entry = 0; entry < IDS; entry++) begin : g_ready_view
    assign place_used[READY_BASE+entry] =
        READY_LEVEL_W'(INDEX_BITS'(entry - ready_read)) < ready_level;
    assign place_line[READY_BASE+entry] =
        u_dispatch.g_slice[0].u_slice.u_ready.g_flops.entry_q[entry].line;
  end

  // Context requests in flight
  logic [  STAGE_LEVEL_W-1:0] flight_level;
  logic [STAGE_POINTER_W-1:0] flight_read;
  logic [STAGE_POINTER_W-1:0] flight_write;
  logic                       flight_in_ready;

  assign flight_level    = u_dispatch.g_slice[0].u_slice.u_stage.u_flight.g_flops.level_q;
  assign flight_read     = u_dispatch.g_slice[0].u_slice.u_stage.u_flight.g_flops.read_pointer_q;
  assign flight_write    = u_dispatch.g_slice[0].u_slice.u_stage.u_flight.g_flops.write_pointer_q;
  assign flight_in_ready = u_dispatch.g_slice[0].u_slice.u_stage.u_flight.in_ready_q;

  for (genvar entry = 0; entry < STAGE_DEPTH; entry++) begin : g_flight_view
    assign place_used[FLIGHT_BASE+entry] =
        STAGE_LEVEL_W'(STAGE_POINTER_W'(entry - flight_read)) < flight_level;
    assign place_line[FLIGHT_BASE+entry] =
        u_dispatch.g_slice[0].u_slice.u_stage.u_flight.g_flops.entry_q[entry].line;
  end

  // Staging queue: a RAM, one word in flight and a two-entry output queue
  logic  [  STAGE_LEVEL_W-1:0] stage_level;
  logic  [  STAGE_LEVEL_W-1:0] store_level;
  logic  [STAGE_POINTER_W-1:0] store_read;
  logic  [STAGE_POINTER_W-1:0] store_write;
  logic                        store_in_flight;
  logic                        queue_head;
  logic  [                1:0] queue_count;
  logic                        stage_in_ready;
  line_t [    STAGE_DEPTH+2:0] stage_line;
  logic  [    STAGE_DEPTH+2:0] stage_flow;
  logic  [    STAGE_DEPTH+2:0] stage_word_used;

  assign store_level     = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.stored_q;
  assign store_read      = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.read_pointer_q;
  assign store_write     = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.write_pointer_q;
  assign stage_level     = u_dispatch.g_slice[0].u_slice.u_stage.stage_level;
  assign store_in_flight = 1'(stage_level - store_level - STAGE_LEVEL_W'(queue_count));
  assign queue_head      = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.queue_head_q;
  assign queue_count     = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.queue_count_q;
  assign stage_in_ready  = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.in_ready_q;

  // The staging RAM is built of 32x46 register files, so a word's line and
  // flow flag are read from the two tiles that hold them
  localparam int unsigned TILE_WIDTH = 46;
  localparam int unsigned LINE_LOW = $bits(context_resp_t);
  localparam int unsigned FLOW_BIT = LINE_LOW + LINE_W;
  localparam int unsigned LOW_TILE = LINE_LOW / TILE_WIDTH;
  localparam int unsigned HIGH_TILE = FLOW_BIT / TILE_WIDTH;

  for (genvar entry = 0; entry < STAGE_DEPTH; entry++) begin : g_store_view
    logic [2*TILE_WIDTH-1:0] tiles;
    logic [2*TILE_WIDTH-1:0] fields;

    assign tiles[TILE_WIDTH-1:0] = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.u_ram
        .g_macro.g_row[0].g_column[LOW_TILE].g_32x46.u_macro.mem_q[entry];
    assign tiles[2*TILE_WIDTH-1:TILE_WIDTH] = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram
        .u_ram.g_macro.g_row[0].g_column[HIGH_TILE].g_32x46.u_macro.mem_q[entry];
    assign fields = tiles >> (LINE_LOW - LOW_TILE * TILE_WIDTH);

    assign stage_line[entry] = fields[LINE_W-1:0];
    assign stage_flow[entry] = fields[LINE_W];

    assign stage_word_used[entry] =
        STAGE_LEVEL_W'(STAGE_POINTER_W'(entry - store_read)) < store_level;
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_queue_view
    assign stage_word_used[STAGE_DEPTH+entry] = (1'(entry) == queue_head) ? (queue_count != 0)
        : (queue_count == 2);
    handoff_t word;

    assign word = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.queue_q[entry];
    assign stage_line[STAGE_DEPTH+entry] = word.line;
    assign stage_flow[STAGE_DEPTH+entry] = word.has_flow;
  end

  assign stage_word_used[STAGE_DEPTH+2] = store_in_flight;
  handoff_t stage_read_word;

  assign stage_read_word = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.ram_word;
  assign stage_line[STAGE_DEPTH+2] = stage_read_word.line;
  assign stage_flow[STAGE_DEPTH+2] = stage_read_word.has_flow;

  for (genvar entry = 0; entry < STAGE_DEPTH + 3; entry++) begin : g_stage_place
    assign place_used[STORE_BASE+entry] = stage_word_used[entry];
    assign place_line[STORE_BASE+entry] = stage_line[entry];
  end

  // Pick queue between the ready queue and the record read
  logic [1:0] pick_level;
  logic       pick_read;
  logic       pick_write;
  logic       pick_in_ready;

  assign pick_level    = u_dispatch.g_slice[0].u_slice.u_pick.g_flops.level_q;
  assign pick_read     = u_dispatch.g_slice[0].u_slice.u_pick.g_flops.read_pointer_q;
  assign pick_write    = u_dispatch.g_slice[0].u_slice.u_pick.g_flops.write_pointer_q;
  assign pick_in_ready = u_dispatch.g_slice[0].u_slice.u_pick.in_ready_q;

  for (genvar entry = 0; entry < PICK_DEPTH; entry++) begin : g_pick_view
    assign place_used[PICK_BASE+entry] = 2'(1'(entry - pick_read)) < pick_level;
    assign place_line[PICK_BASE+entry] =
        u_dispatch.g_slice[0].u_slice.u_pick.g_flops.entry_q[entry].line;
  end

  // Record hold queue of three entries, whose pointers wrap after entry 2
  logic [1:0] hold_level;
  logic [1:0] hold_read;
  logic [1:0] hold_write;
  logic       hold_in_ready;
  logic       hold_fresh;

  assign hold_level    = u_dispatch.g_slice[0].u_slice.u_stage.u_hold.g_flops.level_q;
  assign hold_read     = u_dispatch.g_slice[0].u_slice.u_stage.u_hold.g_flops.read_pointer_q;
  assign hold_write    = u_dispatch.g_slice[0].u_slice.u_stage.u_hold.g_flops.write_pointer_q;
  assign hold_in_ready = u_dispatch.g_slice[0].u_slice.u_stage.u_hold.in_ready_q;
  assign hold_fresh    = u_dispatch.g_slice[0].u_slice.u_stage.fresh_q;

  for (genvar entry = 0; entry < HOLD_DEPTH; entry++) begin : g_hold_view
    logic [1:0] offset;

    assign offset = (2'(entry) >= hold_read) ? 2'(entry) - hold_read
        : 2'(entry + HOLD_DEPTH) - hold_read;
    assign place_used[HOLD_BASE+entry] = offset < hold_level;
    assign place_line[HOLD_BASE+entry] =
        u_dispatch.g_slice[0].u_slice.u_stage.u_hold.g_flops.entry_q[entry].line;
  end

  // Event in stage P1, whose fields sit above the retirement it carries
  localparam int unsigned EVENT_LINE_LOW = $bits(retire_t) + 1 + INDEX_BITS;

  logic                                        event_valid;
  logic  [                      SLOT_BITS-1:0] event_slot;
  line_t                                       event_line;
  logic  [EVENT_LINE_LOW+LINE_W+SLOT_BITS+1:0] event_bits;

  assign event_valid = u_dispatch.g_slice[0].u_slice.p1_valid_q;
  assign event_bits  = u_dispatch.g_slice[0].u_slice.p1_q;
  assign event_line  = event_bits[EVENT_LINE_LOW+:LINE_W];
  assign event_slot  = event_bits[EVENT_LINE_LOW+LINE_W+:SLOT_BITS];

  // Event pipeline, record read in flight and the engine's two-entry slot
  logic     [1:0] slot_level;
  logic           slot_read;
  logic           slot_write;
  logic           slot_in_ready;
  logic     [1:0] slot_used;
  handoff_t [1:0] slot_entry;

  assign slot_level    = u_dispatch.g_engine[0].u_slot.g_flops.level_q;
  assign slot_read     = u_dispatch.g_engine[0].u_slot.g_flops.read_pointer_q;
  assign slot_write    = u_dispatch.g_engine[0].u_slot.g_flops.write_pointer_q;
  assign slot_in_ready = u_dispatch.g_engine[0].u_slot.in_ready_q;

  for (genvar entry = 0; entry < 2; entry++) begin : g_slot_view
    assign slot_entry[entry] = u_dispatch.g_engine[0].u_slot.g_flops.entry_q[entry];
    assign slot_used[entry]  = 2'(1'(entry) ^ slot_read) < slot_level;
  end

  assign place_used[SINGLE_BASE+0] = u_dispatch.g_slice[0].u_slice.p1_valid_q
      && u_dispatch.g_slice[0].u_slice.p1_ready;
  assign place_line[SINGLE_BASE+0] = event_line;
  assign place_used[SINGLE_BASE+1] = u_dispatch.g_slice[0].u_slice.p2_ready_q;
  assign place_line[SINGLE_BASE+1] = u_dispatch.g_slice[0].u_slice.p2_ready_entry_q.line;
  assign place_used[SINGLE_BASE+2] = u_dispatch.g_slice[0].u_slice.u_stage.fresh_q;
  assign place_line[SINGLE_BASE+2] = u_dispatch.g_slice[0].u_slice.u_stage.fresh_line_q;
  assign place_used[SINGLE_BASE+3] = slot_used[0] && slot_entry[0].has_flow;
  assign place_line[SINGLE_BASE+3] = slot_entry[0].line;
  assign place_used[SINGLE_BASE+4] = slot_used[1] && slot_entry[1].has_flow;
  assign place_line[SINGLE_BASE+4] = slot_entry[1].line;

  // Lock of each line after the events already taken
  logic [SLOTS-1:0] line_lock;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_line_view
    logic [2*INDEX_BITS+2:0] stored;

    assign stored = u_dispatch.g_slice[0].u_slice.u_state.g_flops.mem_q[slot];

    always_comb begin
      if (event_valid && (event_slot == SLOT_BITS'(slot))) begin
        line_lock[slot] = u_dispatch.g_slice[0].u_slice.p1_state.lock;
      end else if (u_dispatch.g_slice[0].u_slice.p2_valid_q
                   && (u_dispatch.g_slice[0].u_slice.p2_slot_q == SLOT_BITS'(slot))) begin
        line_lock[slot] = u_dispatch.g_slice[0].u_slice.p2_state.lock;
      end else begin
        line_lock[slot] = stored[LOCK_BIT];
      end
    end
  end

  // Waiting lists after the events already taken. A list joined in P1 has
  // its link written at the edge, and a list popped in P1 gets its new head
  // from the link read, so both are applied here.
  localparam int unsigned WAITING_BIT = 2 * INDEX_BITS;

  typedef logic [INDEX_BITS-1:0] index_t;

  logic   [  IDS-1:0] link_write_now;
  index_t [  IDS-1:0] next_packet;
  logic   [SLOTS-1:0] line_waiting;
  index_t [SLOTS-1:0] line_head;
  index_t [SLOTS-1:0] line_tail;
  index_t             pop_head;

  assign pop_head = u_dispatch.g_slice[0].u_slice.st.head;

  for (genvar index = 0; index < IDS; index++) begin : g_link_view
    index_t stored;

    assign stored = u_dispatch.g_slice[0].u_slice.u_link.g_flops.mem_q[index];
    assign link_write_now[index] = u_dispatch.g_slice[0].u_slice.link_write
        && (u_dispatch.g_slice[0].u_slice.link_waddr == INDEX_BITS'(index));
    assign next_packet[index] = link_write_now[index] ? u_dispatch.g_slice[0].u_slice.link_wdata
        : stored;
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_list_view
    logic [2*INDEX_BITS+2:0] stored;

    assign stored = u_dispatch.g_slice[0].u_slice.u_state.g_flops.mem_q[slot];

    always_comb begin
      if (event_valid && (event_slot == SLOT_BITS'(slot))) begin
        line_waiting[slot] = u_dispatch.g_slice[0].u_slice.p1_state.waiting;
        line_head[slot]    = u_dispatch.g_slice[0].u_slice.p1_pop ? next_packet[pop_head]
            : u_dispatch.g_slice[0].u_slice.p1_state.head;
        line_tail[slot] = u_dispatch.g_slice[0].u_slice.p1_state.tail;
      end else if (u_dispatch.g_slice[0].u_slice.p2_valid_q
                   && (u_dispatch.g_slice[0].u_slice.p2_slot_q == SLOT_BITS'(slot))) begin
        line_waiting[slot] = u_dispatch.g_slice[0].u_slice.p2_state.waiting;
        line_head[slot]    = u_dispatch.g_slice[0].u_slice.p2_state.head;
        line_tail[slot]    = u_dispatch.g_slice[0].u_slice.p2_state.tail;
      end else begin
        line_waiting[slot] = stored[WAITING_BIT];
        line_head[slot]    = stored[INDEX_BITS+:INDEX_BITS];
        line_tail[slot]    = stored[0+:INDEX_BITS];
      end
    end
  end

  logic [      8:0]             queue_steps;
  logic                         queues_consistent;
  logic                         places_of_slice;
  logic                         stage_with_flow;
  logic                         start_up_clear;
  logic [SLOTS-1:0]             single_owner;
  logic [SLOTS-1:0]             owned_line_locked;
  logic [SLOTS-1:0]             held_line_locked;
  logic [SLOTS-1:0][PLACES-1:0] slot_places;

  always_comb begin
    queue_steps[0] = (ready_level <= IDS) && (ready_write == INDEX_BITS'(ready_read + ready_level))
        && (ready_in_ready == (ready_level != IDS));
    queue_steps[1] = (flight_level <= STAGE_DEPTH) &&
        (flight_write == STAGE_POINTER_W'(flight_read + flight_level)) &&
        (flight_in_ready == (flight_level != STAGE_DEPTH));
    queue_steps[2] = (32'(store_level) + 32'(store_in_flight) + 32'(queue_count) <= STAGE_DEPTH)
        && (32'(store_in_flight) + 32'(queue_count) <= 2)
        && (store_write == STAGE_POINTER_W'(store_read + store_level)) &&
        (stage_in_ready == (stage_level != STAGE_DEPTH));
    queue_steps[3] = (32'(flight_level) + 32'(stage_level) <= STAGE_DEPTH)
        && (32'(u_shadow.flight_q) == 32'(flight_level));
    queue_steps[4] = (slot_level <= 2) && (slot_write == 1'(slot_read + slot_level))
        && (slot_in_ready == (slot_level != 2))
        && (!u_dispatch.match_q[0][0] || (queue_count != '0))
        && ((u_dispatch.match_q[0] == '0) || slot_in_ready);
    queue_steps[5] = !event_valid ||
        ((event_slot == slot_of(event_line)) && line_of_slice(event_line));
    queue_steps[6] = !u_dispatch.g_slice[0].u_slice.p2_ready_q
        || (u_dispatch.g_slice[0].u_slice.p2_slot_q == slot_of(place_line[SINGLE_BASE+1]));
    queue_steps[7] = (pick_level <= PICK_DEPTH) && (pick_write == 1'(pick_read + pick_level))
        && (pick_in_ready == (pick_level != PICK_DEPTH));
    queue_steps[8] = (hold_read < HOLD_DEPTH) && (hold_write < HOLD_DEPTH)
        && (32'(hold_level) + 32'(hold_fresh) <= HOLD_DEPTH)
        && ((3'(hold_write) == 3'(hold_read) + 3'(hold_level))
            || (3'(hold_write) + 3'(HOLD_DEPTH) == 3'(hold_read) + 3'(hold_level)))
        && (hold_in_ready == (hold_level != HOLD_DEPTH));
    queues_consistent = &queue_steps;

    places_of_slice = 1'b1;
    for (int unsigned place = 0; place < PLACES; place++) begin
      if (place_used[place] && !line_of_slice(place_line[place])) begin
        places_of_slice = 1'b0;
      end
    end

    stage_with_flow = 1'b1;
    for (int unsigned entry = 0; entry < STAGE_DEPTH + 3; entry++) begin
      if (stage_word_used[entry] && !stage_flow[entry]) begin
        stage_with_flow = 1'b0;
      end
    end

    start_up_clear = 1'b1;
    if (init_busy) begin
      start_up_clear = (place_used == '0) && !u_dispatch.g_slice[0].u_slice.p1_valid_q
          && !u_dispatch.g_slice[0].u_slice.p2_valid_q && !u_dispatch.g_slice[0].u_slice.w_valid_q
          && (u_shadow.held_q == '0) && (u_shadow.flight_q == '0) && (u_shadow.waiting_q == '0);
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (u_shadow.queued_q[slot] != '0) begin
          start_up_clear = 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if ((slot < 32'(u_dispatch.g_slice[0].u_slice.init_slot_q))
            && (line_lock[slot] || line_waiting[slot])) begin
          start_up_clear = 1'b0;
        end
      end
    end

    // A line's packet between the ready queue and the engine, or the
    // thread holding the line, needs the line's lock, and there is at most
    // one of them. A lock without an owner is not checked: it would stall
    // the line, which is not a safety property.
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned place = 0; place < PLACES; place++) begin
        slot_places[slot][place] = place_used[place] &&
            (slot_of(place_line[place]) == SLOT_BITS'(slot));
      end
      single_owner[slot] = init_busy || ((slot_places[slot] & (slot_places[slot] - 1'b1)) == '0);
      owned_line_locked[slot] = init_busy || (slot_places[slot] == '0)
          || (line_lock[slot] && !u_shadow.held_q[slot]);
      held_line_locked[slot] = init_busy || !u_shadow.held_q[slot] || line_lock[slot];
    end
  end

  // Packets made ready carry their index up to the pick queue
  localparam int unsigned READY_PLACES = IDS + 2 + PICK_DEPTH;

  logic   [READY_PLACES-1:0] ready_used;
  index_t [READY_PLACES-1:0] ready_index;
  line_t  [READY_PLACES-1:0] ready_line;

  for (genvar entry = 0; entry < IDS; entry++) begin : g_ready_index
    assign ready_used[entry]  = place_used[READY_BASE+entry];
    assign ready_index[entry] = u_dispatch.g_slice[0].u_slice.u_ready.g_flops.entry_q[entry].index;
    assign ready_line[entry]  = place_line[READY_BASE+entry];
  end

  assign ready_used[IDS]    = place_used[SINGLE_BASE+0];
  assign ready_index[IDS]   = u_dispatch.g_slice[0].u_slice.p1_ready_entry.index;
  assign ready_line[IDS]    = place_line[SINGLE_BASE+0];
  assign ready_used[IDS+1]  = place_used[SINGLE_BASE+1];
  assign ready_index[IDS+1] = u_dispatch.g_slice[0].u_slice.p2_ready_entry_q.index;
  assign ready_line[IDS+1]  = place_line[SINGLE_BASE+1];

  for (genvar entry = 0; entry < PICK_DEPTH; entry++) begin : g_pick_index
    assign ready_used[IDS+2+entry] = place_used[PICK_BASE+entry];
    assign ready_index[IDS+2+entry] =
        u_dispatch.g_slice[0].u_slice.u_pick.g_flops.entry_q[entry].index;
    assign ready_line[IDS+2+entry] = place_line[PICK_BASE+entry];
  end

  // Fill errors are not taken by the tasks that keep these invariants, so
  // the drain, its verdicts and the failed flags stay clear
  logic drain_clear;

  assign drain_clear = (u_dispatch.g_slice[0].u_slice.u_drain.g_flops.level_q == '0)
      && (u_dispatch.g_slice[0].u_slice.u_drain_walk.drain_state_q == '0)
      && (u_dispatch.g_slice[0].u_slice.u_drain_walk.u_error.g_flops.level_q == '0)
      && !u_dispatch.u_error_slot.out_valid_q && !u_dispatch.u_error_slot.skid_valid_q
      && !u_dispatch.g_slice[0].u_slice.p2_drain_q
      && !(event_valid && (event_bits[$bits(
      event_bits
  )-1-:2] == 2'd3)) && (u_shadow.failed_q & u_shadow.waiting_q) == '0;

  logic [       SLOTS-1:0]               list_consistent;
  logic [         IDS-1:0]               link_consistent;
  logic [         IDS-1:0]               place_distinct;
  logic [READY_PLACES-1:0]               ready_of_first_packet;
  logic [       SLOTS-1:0][INDEX_BITS:0] queued;
  logic [       SLOTS-1:0][INDEX_BITS:0] in_transit;
  logic [         IDS-1:0]               live;

  always_comb begin
    for (int unsigned index = 0; index < IDS; index++) begin
      live[index] = u_shadow.waiting_q[index] && !u_shadow.failed_q[index];
    end

    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      queued[slot] = u_shadow.queued_q[slot];
      in_transit[slot] = (INDEX_BITS + 1)'(slot_places[slot] != '0);
      list_consistent[slot] = (queued[slot] >= in_transit[slot])
          && (line_waiting[slot] == (queued[slot] > in_transit[slot]));
      if (line_waiting[slot]) begin
        list_consistent[slot] &= live[line_head[slot]]
            && (u_shadow.line_q[line_head[slot]] == SLOT_BITS'(slot))
            && ((INDEX_BITS + 1)'(u_shadow.place_q[line_head[slot]]) == in_transit[slot])
            && live[line_tail[slot]]
            && (u_shadow.line_q[line_tail[slot]] == SLOT_BITS'(slot))
            && ((INDEX_BITS + 1)'(u_shadow.place_q[line_tail[slot]]) == queued[slot] - 1'b1);
      end
    end

    for (int unsigned index = 0; index < IDS; index++) begin
      link_consistent[index] = 1'b1;
      place_distinct[index]  = 1'b1;
      if (live[index]) begin
        place_distinct[index] = ((INDEX_BITS + 1)'(u_shadow.place_q[index])
            < queued[u_shadow.line_q[index]]);
        for (int unsigned other = 0; other < IDS; other++) begin
          if ((other != index) && live[other]
              && (u_shadow.line_q[other] == u_shadow.line_q[index])
              && (u_shadow.place_q[other] == u_shadow.place_q[index])) begin
            place_distinct[index] = 1'b0;
          end
        end
        if (((INDEX_BITS + 1)'(u_shadow.place_q[index]) >= in_transit[u_shadow.line_q[index]])
            && ((INDEX_BITS + 1)'(u_shadow.place_q[index]) + 1'b1
                < queued[u_shadow.line_q[index]])) begin
          link_consistent[index] = live[next_packet[index]]
              && (u_shadow.line_q[next_packet[index]] == u_shadow.line_q[index])
              && (u_shadow.place_q[next_packet[index]] == u_shadow.place_q[index] + 1'b1);
        end
      end
    end

    for (int unsigned entry = 0; entry < READY_PLACES; entry++) begin
      ready_of_first_packet[entry] = !ready_used[entry] || (live[ready_index[entry]]
          && (u_shadow.line_q[ready_index[entry]] == slot_of(ready_line[entry])) &&
          (u_shadow.place_q[ready_index[entry]] == '0));
    end
  end

  // ===========================================================================
  // Packet records
  // ===========================================================================

  // A record belongs at an index when its ID is the index's packet ID
  localparam int unsigned LOCAL_BITS = $clog2(CFG.ids_per_port);
  localparam int unsigned BUFFER_DEPTH = 4;

  function automatic logic id_at_index(pkt_id_t id, index_t index);
    return (id[LOCAL_ID_W-1:LOCAL_BITS] == '0) && (id[LOCAL_BITS-1:0] == index[LOCAL_BITS-1:0])
        && (32'(id[PKT_ID_W-1-:PORT_W]) == 32'(index >> LOCAL_BITS));
  endfunction

  // Write buffer of the slice, the write landing in a bank and the banks.
  // Every queued or landing record sits at its own index, and a live packet's
  // record is queued, landing or in both copies of its bank.
  logic [BUFFER_DEPTH-1:0] buffer_held;
  index_t [BUFFER_DEPTH-1:0] buffer_index;
  logic [BUFFER_DEPTH-1:0] buffer_entry_good;
  logic landing;
  index_t landing_index;
  logic [CFG.num_ports-1:0] bank_write;
  index_t [CFG.num_ports-1:0] bank_write_index;
  logic [CFG.num_ports-1:0] bank_write_good;
  logic [IDS-1:0] record_kept;

  assign buffer_held   = u_dispatch.u_desc.g_buffer[0].held_q;
  assign landing       = u_dispatch.u_desc.g_buffer[0].landing_q;
  assign landing_index = u_dispatch.u_desc.g_buffer[0].landing_index_q;

  for (genvar entry = 0; entry < BUFFER_DEPTH; entry++) begin : g_buffer_view
    assign buffer_index[entry] = u_dispatch.u_desc.g_buffer[0].entry_q[entry].index;
    assign buffer_entry_good[entry] = !buffer_held[entry] || id_at_index(
        u_dispatch.u_desc.g_buffer[0].entry_q[entry].record.id, buffer_index[entry]
    );
  end

  for (genvar bank = 0; bank < CFG.num_ports; bank++) begin : g_bank_view
    assign bank_write[bank] = u_dispatch.u_desc.g_bank[bank].write_q;
    assign bank_write_index[bank] = u_dispatch.u_desc.g_bank[bank].write_entry_q.index;
    assign bank_write_good[bank] = !bank_write[bank] || (id_at_index(
        u_dispatch.u_desc.g_bank[bank].write_entry_q.record.id, bank_write_index[bank]
    ) && (32'(bank_write_index[bank] >> LOCAL_BITS) == bank) && landing &&
        (landing_index == bank_write_index[bank]));
  end

  for (genvar index = 0; index < IDS; index++) begin : g_record_view
    localparam int unsigned BANK = index / CFG.ids_per_port;
    localparam int unsigned LOCAL = index % CFG.ids_per_port;

    logic queued;

    always_comb begin
      queued = landing && (landing_index == INDEX_BITS'(index));
      for (int unsigned entry = 0; entry < BUFFER_DEPTH; entry++) begin
        if (buffer_held[entry] && (buffer_index[entry] == INDEX_BITS'(index))) begin
          queued = 1'b1;
        end
      end
    end

    pkt_t first_copy;
    pkt_t second_copy;

    assign first_copy = u_dispatch.u_desc.g_bank[BANK].g_copy[0].u_copy.g_flops.mem_q[LOCAL];
    // One slice has one copy of each bank
    if (CFG.num_slices > 1) begin : g_second
      assign second_copy = u_dispatch.u_desc.g_bank[BANK].g_copy[1].u_copy.g_flops.mem_q[LOCAL];
    end else begin : g_single
      assign second_copy = first_copy;
    end
    assign record_kept[index] = !live[index] || queued || (id_at_index(
        first_copy.id, INDEX_BITS'(index)
    ) && id_at_index(
        second_copy.id, INDEX_BITS'(index)
    ));
  end

  // The record read returns on the one port granted a cycle before, and
  // the hand-off moves the packet of one source only. The scan order behind
  // that match is the rotation that starts at the first source.
  localparam int unsigned SOURCES = CFG.num_slices + CFG.num_ports;

  logic [SOURCES-1:0][SOURCES-1:0] scan_ahead;
  logic                            match_single;

  always_comb begin
    scan_ahead = '0;
    for (int unsigned start = 0; start < SOURCES; start++) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        for (int unsigned other = 0; other < SOURCES; other++) begin
          if (u_dispatch.first_q[start]
              && (((other + SOURCES - start) % SOURCES) < ((source + SOURCES - start) % SOURCES)))
          begin
            scan_ahead[source][other] = 1'b1;
          end
        end
      end
    end
    match_single = (u_dispatch.first_q != '0)
        && ((u_dispatch.first_q & (u_dispatch.first_q - 1'b1)) == '0)
        && (u_dispatch.ahead_q == scan_ahead)
        && ((u_dispatch.match_q[0] & (u_dispatch.match_q[0] - 1'b1)) == '0)
        && ((u_dispatch.u_desc.port_q[0] & (u_dispatch.u_desc.port_q[0] - 1'b1)) == '0);
  end

  logic store_consistent;

  assign store_consistent = (&buffer_entry_good) && (&bank_write_good)
      && (landing == (bank_write != '0)) && match_single;

  // IDs from the record read to the engine slot. The staging RAM word holds
  // the ID in its top bits, so it is read from the tiles that hold them.
  localparam int unsigned ID_LOW = $bits(handoff_t) - PKT_ID_W;
  localparam int unsigned ID_LOW_TILE = ID_LOW / TILE_WIDTH;
  localparam int unsigned ID_HIGH_TILE = ($bits(handoff_t) - 1) / TILE_WIDTH;

  logic    [PLACES-1:0] place_has_id;
  pkt_id_t [PLACES-1:0] place_id;

  for (genvar place = 0; place < PLACES; place++) begin : g_id_view
    if ((place >= FLIGHT_BASE) && (place < FLIGHT_BASE + STAGE_DEPTH)) begin : g_flight
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = u_dispatch.g_slice[0].u_slice.u_stage.u_flight.g_flops
          .entry_q[place-FLIGHT_BASE].packet.id;
    end else if ((place >= STORE_BASE) && (place < STORE_BASE + STAGE_DEPTH)) begin : g_store
      logic [2*TILE_WIDTH-1:0] tiles;

      assign tiles[TILE_WIDTH-1:0] = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram.u_ram
          .g_macro.g_row[0].g_column[ID_LOW_TILE].g_32x46.u_macro.mem_q[place-STORE_BASE];
      assign tiles[2*TILE_WIDTH-1:TILE_WIDTH] = u_dispatch.g_slice[0].u_slice.u_stage.u_stage
          .g_ram.u_ram.g_macro.g_row[0].g_column[ID_HIGH_TILE].g_32x46.u_macro
          .mem_q[place-STORE_BASE];
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = PKT_ID_W'(tiles >> (ID_LOW - ID_LOW_TILE * TILE_WIDTH));
    end else if ((place >= STORE_BASE + STAGE_DEPTH) && (place < STORE_BASE + STAGE_DEPTH + 2))
    begin : g_queue
      handoff_t word;

      assign word = u_dispatch.g_slice[0].u_slice.u_stage.u_stage.g_ram
          .queue_q[place-STORE_BASE-STAGE_DEPTH];
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = word.packet.id;
    end else if (place == STORE_BASE + STAGE_DEPTH + 2) begin : g_word
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = stage_read_word.packet.id;
    end else if ((place >= HOLD_BASE) && (place < HOLD_BASE + HOLD_DEPTH)) begin : g_hold
      assign place_has_id[place] = 1'b1;
      assign place_id[place] =
          u_dispatch.g_slice[0].u_slice.u_stage.u_hold.g_flops.entry_q[place-HOLD_BASE].packet.id;
    end else if (place == SINGLE_BASE + 2) begin : g_fresh
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = u_dispatch.desc_read_record[0].id;
    end else if (place == SINGLE_BASE + 3) begin : g_slot_first
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = slot_entry[0].packet.id;
    end else if (place == SINGLE_BASE + 4) begin : g_slot_second
      assign place_has_id[place] = 1'b1;
      assign place_id[place] = slot_entry[1].packet.id;
    end else begin : g_index_only
      assign place_has_id[place] = 1'b0;
      assign place_id[place] = '0;
    end
  end

  logic [PLACES-1:0] staged_first_packet;

  always_comb begin
    for (int unsigned place = 0; place < PLACES; place++) begin
      staged_first_packet[place] = 1'b1;
      if (place_used[place] && place_has_id[place]) begin
        staged_first_packet[place] = 1'b0;
        for (int unsigned index = 0; index < IDS; index++) begin
          if (id_at_index(
                  place_id[place], INDEX_BITS'(index)
              ) && live[index] && (u_shadow.line_q[index] == slot_of(
                  place_line[place]
              )) && (u_shadow.place_q[index] == '0)) begin
            staged_first_packet[place] = 1'b1;
          end
        end
      end
    end
  end

  // The order task checks the lists of one line and the link and place of
  // one packet index, each loaded from a free input in the first cycle and
  // then held, so that they stand for every line and index. The
  // lists of every line are assumed on the cycle before only. The OR with
  // the start flag keeps the proof script from moving that assumption onto
  // the present cycle, which would make it assume what it proves.
  logic   [SLOT_BITS-1:0] watched_q;
  index_t                 watched_index_q;
  logic                   watched_lists;
  logic                   lists_held;
  logic                   lists_held_q;

  assign lists_held = init_busy || ((&list_consistent) && (&link_consistent)
      && (&place_distinct) && (&ready_of_first_packet));

  always_ff @(posedge clk) begin
    lists_held_q <= !rst_n || lists_held;
  end

  always_comb begin
    if (rst_n) begin
      lists_of_every_line_before : assume (lists_held_q || !started_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!started_q) begin
      watched_q       <= slot_of(watched_line);
      watched_index_q <= index_t'(watched_packet);
    end
  end

  always_comb begin
    watched_lists = list_consistent[watched_q] && link_consistent[watched_index_q]
        && place_distinct[watched_index_q];
    for (int unsigned entry = 0; entry < READY_PLACES; entry++) begin
      if (ready_used[entry] && (slot_of(ready_line[entry]) == watched_q)) begin
        watched_lists &= ready_of_first_packet[entry];
      end
    end
  end

  // Checked on the present state, unlike the clocked properties, so that a
  // short induction can use them
  always_comb begin
    if (rst_n) begin
      queues_in_step : assert (queues_consistent);
      packets_of_slice_lines : assert (places_of_slice);
      staged_packets_with_flow : assert (stage_with_flow);
      start_up_walk_clear : assert (start_up_clear);
      one_owner_per_line : assert (&single_owner);
      owned_lines_locked : assert (&owned_line_locked);
      held_lines_locked : assert (&held_line_locked);
      no_fill_error_in_flight : assert (drain_clear);
      if (!init_busy) begin
        lists_of_watched_line : assert (watched_lists);
        lists_match_arrivals : assert (&list_consistent);
        links_match_arrivals : assert (&link_consistent);
        places_distinct : assert (&place_distinct);
        ready_packets_first_on_line : assert (&ready_of_first_packet);
      end
      records_stored : assert (store_consistent);
      records_of_live_packets : assert (&record_kept);
      staged_packets_first_on_line : assert (&staged_first_packet);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (handoff_fire) begin
        no_flow_held_twice : assert (handoff_line_free);
        handoff_of_waiting_packet_only : assert (handoff_of_waiting_packet);
        handoff_in_arrival_order : assert (handoff_in_line_order);
      end
      if (error_fire) begin
        error_of_waiting_packet_only : assert (error_of_waiting_packet);
      end
      // The index the slice makes ready on a line is the line's oldest
      // waiting packet
      if (ready_used[IDS+1]) begin
        made_ready_in_arrival_order : assert (ready_of_first_packet[IDS+1]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The antecedents of the properties occur: a hand-off, a packet made
  // ready from a waiting list by a retirement, and a hand-off of a packet of
  // the second port while a packet of the first port waits on its line
  logic other_port_waiting;

  always_comb begin
    other_port_waiting = 1'b0;
    for (int unsigned index = 0; index < CFG.ids_per_port; index++) begin
      if (live[index] && (u_shadow.line_q[index] == slot_of(handoff.line))) begin
        other_port_waiting = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && !init_busy) begin
      handoff_seen : cover (handoff_fire);
      ready_after_retirement :
      cover (ready_used[IDS+1] && u_dispatch.g_slice[0].u_slice.p2_write_q);
      handoff_with_both_ports_on_line :
      cover (handoff_fire && (32'(handoff.packet.id[PKT_ID_W-1-:PORT_W]) == 1)
             && other_port_waiting);
    end
  end

endmodule
