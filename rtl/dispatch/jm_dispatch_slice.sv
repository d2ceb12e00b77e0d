// =============================================================================
// jm_dispatch_slice.sv : flow locks and waiting lists of one cache slice
// =============================================================================

module jm_dispatch_slice
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG        = JM_CFG_FULL,
    parameter  int unsigned SLICE      = 0,
    localparam int unsigned INDEX_BITS = $clog2(CFG.num_ports * CFG.ids_per_port)
) (
    input logic clk,
    input logic rst_n,

    // Ordered stream from the flow cache slice
    input  logic         arrival_valid,
    output logic         arrival_ready,
    input  lookup_resp_t arrival,
    input  logic         event_valid,
    output logic         event_ready,
    input  line_event_t  line_event,

    // Retirements of this slice's lines
    input  logic    retire_valid,
    output logic    retire_ready,
    input  retire_t retire,

    // Context reads and writes
    output logic           context_req_valid,
    input  logic           context_req_ready,
    output context_req_t   context_req,
    input  logic           context_resp_valid,
    input  context_resp_t  context_resp,
    output logic           context_write_valid,
    input  logic           context_write_ready,
    output context_write_t context_write,

    // Packets with their context, toward the engines
    output logic     ready_valid,
    input  logic     ready_ready,
    output handoff_t ready_packet,

    // Packets ended by a fill error
    output logic         error_valid,
    input  logic         error_ready,
    output verdict_msg_t error,

    // Packet records in the shared store
    output logic                  desc_write_valid,
    input  logic                  desc_write_ready,
    output logic [INDEX_BITS-1:0] desc_write_index,
    output pkt_t                  desc_write_record,
    output logic                  desc_read_valid,
    input  logic                  desc_read_ready,
    output logic [INDEX_BITS-1:0] desc_read_index,
    input  pkt_t                  desc_read_record
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SETS = CFG.sets_per_slice;
  localparam int unsigned SET_BITS = $clog2(SETS);
  localparam int unsigned LINES = CFG.lines_per_set;
  localparam int unsigned LINE_BITS = $clog2(LINES);
  localparam int unsigned SLOTS = SETS * LINES;
  localparam int unsigned SLOT_BITS = SET_BITS + LINE_BITS;
  localparam int unsigned PORT_BITS = (CFG.num_ports > 1) ? $clog2(CFG.num_ports) : 0;
  localparam int unsigned LOCAL_BITS = $clog2(CFG.ids_per_port);
  localparam int unsigned IDS = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned WRITE_DEPTH = 4;
  localparam int unsigned WRITE_LEVEL_W = $clog2(WRITE_DEPTH + 1);
  localparam int unsigned DRAIN_DEPTH = 4;
  localparam int unsigned DRAIN_LEVEL_W = $clog2(DRAIN_DEPTH + 1);
  localparam int unsigned READY_LEVEL_W = $clog2(IDS + 1);

  // Room an event needs at admission: one for each event ahead of it in
  // stages P1 and P2, plus its own
  localparam int unsigned EVENT_CREDIT = 3;

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  typedef struct packed {
    logic   lock;
    logic   valid;
    logic   waiting;
    index_t head;
    index_t tail;
  } line_state_t;

  typedef enum logic [1:0] {
    EV_ARRIVAL   = 2'd0,
    EV_RETIRE    = 2'd1,
    EV_FILL_DONE = 2'd2,
    EV_FILL_FAIL = 2'd3
  } event_kind_e;

  typedef struct packed {
    event_kind_e kind;
    slot_t       slot;
    line_t       line;
    index_t      index;
    logic        line_valid;
    retire_t     retire;
  } event_t;

  typedef struct packed {
    index_t index;
    line_t  line;
  } ready_entry_t;

  typedef struct packed {
    index_t head;
    index_t tail;
    line_t  line;
  } list_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // helpers take whole IDs and lines
  function automatic index_t packet_index(pkt_id_t id);
    index_t index;
    index = index_t'(id[LOCAL_BITS-1:0]);
    if (PORT_BITS > 0) begin
      index = index | index_t'(32'(id[LOCAL_ID_W+:PORT_W]) << LOCAL_BITS);
    end
    return index;
  endfunction

  function automatic slot_t line_slot(line_t cache_line);
    return {cache_line[WAY_W+:SET_BITS], cache_line[LINE_BITS-1:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Start-up walk
  // ===========================================================================

  logic  init_busy_q;
  slot_t init_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_busy_q <= 1'b1;
      init_slot_q <= '0;
    end else if (init_busy_q) begin
      init_slot_q <= init_slot_q + 1'b1;
      if (init_slot_q == slot_t'(SLOTS - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Queues
  // ===========================================================================

  logic                             ready_push;
  ready_entry_t                     ready_push_entry;
  logic                             ready_in_ready;
  logic                             ready_out_valid;
  logic                             ready_pop;
  ready_entry_t                     ready_head;
  /* verilator lint_off UNUSEDSIGNAL */  // sized for every packet ID, read by assertions
  logic         [READY_LEVEL_W-1:0] ready_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every packet ID fits, so a retirement never waits for room here
  jm_fifo #(
      .T    (ready_entry_t),
      .DEPTH(IDS)
  ) u_ready (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ready_push),
      .in_ready (ready_in_ready),
      .in_data  (ready_push_entry),
      .out_valid(ready_out_valid),
      .out_ready(ready_pop),
      .out_data (ready_head),
      .level    (ready_level)
  );

  logic                               write_push;
  context_write_t                     write_push_entry;
  logic                               write_in_ready;
  logic           [WRITE_LEVEL_W-1:0] write_level;
  logic                               write_room;

  jm_fifo #(
      .T    (context_write_t),
      .DEPTH(WRITE_DEPTH)
  ) u_write (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (write_push),
      .in_ready (write_in_ready),
      .in_data  (write_push_entry),
      .out_valid(context_write_valid),
      .out_ready(context_write_ready),
      .out_data (context_write),
      .level    (write_level)
  );

  assign write_room = (WRITE_LEVEL_W'(WRITE_DEPTH) - write_level) >= WRITE_LEVEL_W'(EVENT_CREDIT);

  logic                      drain_push;
  list_t                     drain_push_entry;
  logic                      drain_in_ready;
  logic                      drain_out_valid;
  logic                      drain_pop;
  list_t                     drain_head;
  logic  [DRAIN_LEVEL_W-1:0] drain_level;
  logic                      drain_room;

  jm_fifo #(
      .T    (list_t),
      .DEPTH(DRAIN_DEPTH)
  ) u_drain (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_push),
      .in_ready (drain_in_ready),
      .in_data  (drain_push_entry),
      .out_valid(drain_out_valid),
      .out_ready(drain_pop),
      .out_data (drain_head),
      .level    (drain_level)
  );

  assign drain_room = (DRAIN_LEVEL_W'(DRAIN_DEPTH) - drain_level) >= DRAIN_LEVEL_W'(EVENT_CREDIT);

  // ===========================================================================
  // Packet links
  // ===========================================================================

  logic   link_write;
  index_t link_waddr;
  index_t link_wdata;
  logic   link_read;
  index_t link_raddr;
  index_t link_rdata;

  jm_ram_1r1w #(
      .DEPTH(IDS),
      .WIDTH(INDEX_BITS)
  ) u_link (
      .clk  (clk),
      .we   (link_write),
      .waddr(link_waddr),
      .wdata(link_wdata),
      .re   (link_read),
      .raddr(link_raddr),
      .rdata(link_rdata)
  );

  // ===========================================================================
  // Stage P0: event select
  // ===========================================================================

  logic   p0_valid;
  event_t p0;
  logic   p1_valid_q;
  event_t p1_q;
  logic   room;

  assign room = ready_in_ready && write_room && drain_room;

  always_comb begin
    p0_valid      = 1'b0;
    p0            = '0;
    retire_ready  = 1'b0;
    arrival_ready = 1'b0;
    event_ready   = 1'b0;
    if (!init_busy_q && room) begin
      if (retire_valid) begin
        p0_valid     = 1'b1;
        p0.kind      = EV_RETIRE;
        p0.line      = retire.line;
        p0.retire    = retire;
        retire_ready = 1'b1;
      end else if (arrival_valid) begin
        // An arrival waiting for store room holds back the events behind it
        if (desc_write_ready) begin
          p0_valid      = 1'b1;
          p0.kind       = EV_ARRIVAL;
          p0.line       = arrival.line;
          p0.index      = packet_index(arrival.packet.id);
          p0.line_valid = arrival.line_valid;
          arrival_ready = 1'b1;
        end
      end else if (event_valid) begin
        p0_valid    = 1'b1;
        p0.kind     = (line_event.kind == LINE_FILL_DONE) ? EV_FILL_DONE : EV_FILL_FAIL;
        p0.line     = line_event.line;
        event_ready = 1'b1;
      end
    end
    p0.slot = line_slot(p0.line);
  end

  // Packet records are stored at arrival
  assign desc_write_valid  = arrival_valid && arrival_ready;
  assign desc_write_index  = packet_index(arrival.packet.id);
  assign desc_write_record = arrival.packet;

  // Line state RAM, read in P0 and written in P2
  line_state_t state_rdata;
  logic        state_write;
  slot_t       state_waddr;
  line_state_t state_wdata;

  jm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(line_state_t))
  ) u_state (
      .clk  (clk),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .re   (p0_valid),
      .raddr(p0.slot),
      .rdata(state_rdata)
  );

  // ===========================================================================
  // Stage P1: per-line update
  // ===========================================================================

  // The new head of a popped list comes from the link RAM in P2, so P2's
  // write is forwarded with that head, and the write before it from a
  // register.
  logic           p2_valid_q;
  slot_t          p2_slot_q;
  line_state_t    p2_state_q;
  logic           p2_pop_q;
  logic           p2_ready_q;
  ready_entry_t   p2_ready_entry_q;
  logic           p2_write_q;
  context_write_t p2_write_entry_q;
  logic           p2_drain_q;
  list_t          p2_drain_entry_q;
  line_state_t    p2_state;
  logic           w_valid_q;
  slot_t          w_slot_q;
  line_state_t    w_state_q;
  line_state_t    st;
  line_state_t    p1_state;
  logic           p1_pop;
  logic           p1_ready;
  ready_entry_t   p1_ready_entry;
  logic           p1_write;
  logic           p1_drain;
  logic           p1_link_write;

  always_comb begin
    p2_state = p2_state_q;
    if (p2_pop_q) begin
      p2_state.head = link_rdata;
    end
  end

  always_comb begin
    st = state_rdata;
    if (p2_valid_q && (p2_slot_q == p1_q.slot)) begin
      st = p2_state;
    end else if (w_valid_q && (w_slot_q == p1_q.slot)) begin
      st = w_state_q;
    end
  end

  always_comb begin
    p1_state       = st;
    p1_pop         = 1'b0;
    p1_ready       = 1'b0;
    p1_ready_entry = '{index: st.head, line: p1_q.line};
    p1_write       = 1'b0;
    p1_drain       = 1'b0;
    p1_link_write  = 1'b0;
    if (p1_valid_q) begin
      case (p1_q.kind)
        EV_ARRIVAL: begin
          p1_state.valid = p1_q.line_valid;
          if (p1_q.line_valid && !st.lock && !st.waiting) begin
            p1_ready             = 1'b1;
            p1_ready_entry.index = p1_q.index;
            p1_state.lock        = 1'b1;
          end else begin
            p1_state.tail    = p1_q.index;
            p1_state.waiting = 1'b1;
            if (st.waiting) begin
              p1_link_write = 1'b1;
            end else begin
              p1_state.head = p1_q.index;
            end
          end
        end
        EV_RETIRE: begin
          p1_write = 1'b1;
          if (st.waiting) begin
            p1_pop   = 1'b1;
            p1_ready = 1'b1;
          end else begin
            p1_state.lock = 1'b0;
          end
        end
        EV_FILL_DONE: begin
          p1_state.valid = 1'b1;
          if (st.waiting && !st.lock) begin
            p1_pop        = 1'b1;
            p1_ready      = 1'b1;
            p1_state.lock = 1'b1;
          end
        end
        default: begin
          p1_drain = st.waiting;
          p1_state = '0;
        end
      endcase
      if (p1_pop && (st.head == st.tail)) begin
        p1_state.waiting = 1'b0;
        p1_pop           = 1'b0;
      end
    end
  end

  assign link_write = p1_link_write;
  assign link_waddr = st.tail;
  assign link_wdata = p1_q.index;

  // ===========================================================================
  // Stage P2: state write and pushes
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p2_pop_q   <= 1'b0;
      p2_ready_q <= 1'b0;
      p2_write_q <= 1'b0;
      p2_drain_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid;
      p2_valid_q <= p1_valid_q;
      p2_pop_q   <= p1_valid_q && p1_pop;
      p2_ready_q <= p1_valid_q && p1_ready;
      p2_write_q <= p1_valid_q && p1_write;
      p2_drain_q <= p1_valid_q && p1_drain;
      w_valid_q  <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p1_q <= p0;
    p2_slot_q <= p1_q.slot;
    p2_state_q <= p1_state;
    p2_ready_entry_q <= p1_ready_entry;
    p2_write_entry_q <= '{
        line: p1_q.line,
        release_only: 1'b0,
        last_seen: p1_q.retire.last_seen,
        program_number: p1_q.retire.program_number,
        ctx: p1_q.retire.ctx
    };
    p2_drain_entry_q <= '{head: st.head, tail: st.tail, line: p1_q.line};
    w_slot_q <= p2_slot_q;
    w_state_q <= p2_state;
  end

  always_comb begin
    if (init_busy_q) begin
      state_write = 1'b1;
      state_waddr = init_slot_q;
      state_wdata = '0;
    end else begin
      state_write = p2_valid_q;
      state_waddr = p2_slot_q;
      state_wdata = p2_state;
    end
  end

  assign ready_push       = p2_ready_q;
  assign ready_push_entry = p2_ready_entry_q;
  assign drain_push       = p2_drain_q;
  assign drain_push_entry = p2_drain_entry_q;

  // ===========================================================================
  // Fill-error drain
  // ===========================================================================

  logic   drain_request;
  logic   p1_may_pop;
  logic   drain_read;
  index_t drain_current;
  logic   drain_emit;
  line_t  drain_line;
  logic   release_room;

  // The drain keeps off the link RAM while P1 holds an event that may pop
  // a list. Taken from the event kind rather than from the pop itself, this
  // keeps the line state RAM out of the record store's read arbitration.
  assign p1_may_pop = p1_valid_q && ((p1_q.kind == EV_RETIRE) || (p1_q.kind == EV_FILL_DONE));

  // A release-only write waits for a free cycle of the write queue and keeps
  // the event credit clear
  assign release_room = !p2_write_q
                      && ((WRITE_LEVEL_W'(WRITE_DEPTH) - write_level) > WRITE_LEVEL_W'(EVENT_CREDIT));

  jm_dispatch_drain #(
      .INDEX_BITS(INDEX_BITS)
  ) u_drain_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .list_valid   (drain_out_valid),
      .list_ready   (drain_pop),
      .list_head    (drain_head.head),
      .list_tail    (drain_head.tail),
      .list_line    (drain_head.line),
      .link_busy    (p1_may_pop),
      .read_request (drain_request),
      .read_grant   (desc_read_ready),
      .read_index   (drain_current),
      .desc_rdata   (desc_read_record),
      .link_rdata   (link_rdata),
      .release_room (release_room),
      .release_valid(drain_emit),
      .release_line (drain_line),
      .error_valid  (error_valid),
      .error_ready  (error_ready),
      .error        (error)
  );

  // Context writes: retirements, then release-only writes of the drain
  always_comb begin
    write_push       = p2_write_q || drain_emit;
    write_push_entry = p2_write_entry_q;
    if (!p2_write_q) begin
      write_push_entry              = '0;
      write_push_entry.line         = drain_line;
      write_push_entry.release_only = 1'b1;
    end
  end

  // ===========================================================================
  // Context read and hand-off staging
  // ===========================================================================

  // Ready packets pass a two-entry queue on their way to the pick, so that
  // the ready queue's pop depends on a register and not on the store's
  // grant.
  logic               pick_valid;
  logic               pick_pop;
  logic               pick_in_ready;
  ready_entry_t       pick_head;
  /* verilator lint_off UNUSEDSIGNAL */  // the ready flag is used instead
  logic         [1:0] pick_level;
  /* verilator lint_on UNUSEDSIGNAL */

  jm_fifo #(
      .T    (ready_entry_t),
      .DEPTH(2)
  ) u_pick (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ready_out_valid),
      .in_ready (pick_in_ready),
      .in_data  (ready_head),
      .out_valid(pick_valid),
      .out_ready(pick_pop),
      .out_data (pick_head),
      .level    (pick_level)
  );

  assign ready_pop = ready_out_valid && pick_in_ready;

  // One record read a cycle, the drain's first. The store grants it or
  // holds it for a cycle.
  logic pick_request;

  assign desc_read_valid = drain_request || pick_request;
  assign desc_read_index = drain_request ? drain_current : pick_head.index;
  assign drain_read      = drain_request && desc_read_ready;
  assign link_read       = (p1_valid_q && p1_pop) || drain_read;
  assign link_raddr      = (p1_valid_q && p1_pop) ? st.head : drain_current;

  jm_dispatch_stage u_stage (
      .clk               (clk),
      .rst_n             (rst_n),
      .pick_valid        (pick_valid),
      .pick_ready        (pick_pop),
      .pick_line         (pick_head.line),
      .pick_request      (pick_request),
      .pick_grant        (desc_read_ready && !drain_request),
      .desc_rdata        (desc_read_record),
      .context_req_valid (context_req_valid),
      .context_req_ready (context_req_ready),
      .context_req       (context_req),
      .context_resp_valid(context_resp_valid),
      .context_resp      (context_resp),
      .out_valid         (ready_valid),
      .out_ready         (ready_ready),
      .out_packet        (ready_packet)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // After the event pipeline, a valid unlocked line has no waiting packet
  valid_unlocked_line_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p2_valid_q && p2_state.valid && !p2_state.lock |-> !p2_state.waiting)
  else $error("%m: packet left waiting on valid unlocked line %0d", p2_slot_q);

  // A locked line has exactly one owner: it is retired only while locked
  retire_holds_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_q && (p1_q.kind == EV_RETIRE) |-> st.lock)
  else $error("%m: retirement on unlocked line %0d", p1_q.slot);

  ready_only_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p1_valid_q && (p1_q.kind == EV_ARRIVAL) && p1_ready |-> !st.lock)
  else $error("%m: packet made ready on locked line %0d", p1_q.slot);

  link_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(p1_valid_q && p1_pop && drain_read))
  else $error("%m: drain and list pop read the link RAM together");

  no_queue_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!ready_push || ready_in_ready) && (!write_push || write_in_ready)
                   && (!drain_push || drain_in_ready))
  else $error("%m: queue overflow");

  // Only lines of this slice arrive here
  line_of_slice :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p0_valid |-> (32'(p0.line[WAY_W+SET_W+:SLICE_W]) == SLICE))
  else $error("%m: event for another slice");
`endif

endmodule
