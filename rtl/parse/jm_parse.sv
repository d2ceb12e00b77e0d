// =============================================================================
// jm_parse.sv : header parsers and arrival-ordered slice queues
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_parse
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG   = JM_CFG_FULL,
    parameter type     end_t = frame_end_t,
    parameter type     req_t = lookup_req_t
) (
    input logic clk,
    input logic rst_n,

    // From ingress
    input logic         [CFG.num_ports-1:0] header_valid,
    input header_beat_t [CFG.num_ports-1:0] header,
    input logic         [CFG.num_ports-1:0] frame_end_valid,
    input end_t         [CFG.num_ports-1:0] frame_end,

    // Flow lookups, one queue head per slice
    output logic [CFG.num_slices-1:0] lookup_valid,
    input  logic [CFG.num_slices-1:0] lookup_ready,
    output req_t [CFG.num_slices-1:0] lookup,

    // Packets without a flow, per port
    output logic [CFG.num_ports-1:0] bypass_valid,
    input  logic [CFG.num_ports-1:0] bypass_ready,
    output pkt_t [CFG.num_ports-1:0] bypass,

    // Oldest arrival not yet looked up, per slice
    output logic  [CFG.num_slices-1:0] oldest_valid,
    output time_t [CFG.num_slices-1:0] oldest_time
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned ID_W = (IDS > 1) ? $clog2(IDS) : 1;
  localparam int unsigned SLICE_BITS = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned STAGE_W = 3;
  localparam int unsigned STAMP_W = $clog2(NP * IDS) + 1;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(IDS + 1);
  localparam int unsigned REQUESTERS = NS + 1;
  localparam int unsigned REQ_IW = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1;
  localparam int unsigned DESC_W = $bits(lookup_req_t);

  typedef logic [STAMP_W-1:0] stamp_t;

  // Queue entry: the packet's place in the port table and its arrival
  typedef struct packed {
    logic [ID_W-1:0] id;
    stamp_t          stamp;
    time_t           arrival_time;
  } entry_t;

  // A slice counts the cycles in which it takes a packet, and the count is
  // the stamp of the packets taken. Bypassed frames are not counted. No later
  // packet of the slice leaves while an older one waits, so the stamps in the
  // slice's queues span fewer than NP * IDS counts, and the sign of a wrapped
  // difference is exact.
  function automatic logic older(stamp_t first, stamp_t second);
    stamp_t difference;
    difference = first - second;
    return difference[STAMP_W-1];
  endfunction

  // One-hot oldest of the valid stamps, ties to the lower port, which took
  // its last beat first. Every pair is compared at once, so the depth is one
  // compare and not a chain.
  function automatic logic [NP-1:0] oldest_of(logic [NP-1:0] valid, stamp_t [NP-1:0] stamps);
    logic [NP-1:0] win;
    for (int unsigned port = 0; port < NP; port++) begin
      win[port] = valid[port];
      for (int unsigned other = 0; other < NP; other++) begin
        if (other < port) begin
          win[port] &= !valid[other] || older(stamps[port], stamps[other]);
        end else if (other > port) begin
          win[port] &= !valid[other] || !older(stamps[other], stamps[port]);
        end
      end
    end
    return win;
  endfunction

  // One-hot deepest of the busy parse stages, ties to the lower port
  function automatic logic [NP-1:0] deepest_of(logic [NP-1:0] valid,
                                               logic [NP-1:0][STAGE_W-1:0] stages);
    logic [NP-1:0] win;
    for (int unsigned port = 0; port < NP; port++) begin
      win[port] = valid[port];
      for (int unsigned other = 0; other < NP; other++) begin
        if (other < port) begin
          win[port] &= !valid[other] || (stages[port] > stages[other]);
        end else if (other > port) begin
          win[port] &= !valid[other] || (stages[port] >= stages[other]);
        end
      end
    end
    return win;
  endfunction

  // ===========================================================================
  // Parsers, port tables and queues
  // ===========================================================================

  logic        [NP-1:0]                            desc_valid;
  lookup_req_t [NP-1:0]                            desc;
  logic        [NP-1:0]                            pipe_arriving;
  logic        [NP-1:0]                            pipe_busy;
  logic        [NP-1:0][    STAGE_W-1:0]           pipe_stage;
  time_t       [NP-1:0]                            pipe_time;
  stamp_t      [NS-1:0]                            stamp_q;
  logic        [NS-1:0]                            slice_taken;
  logic        [NP-1:0][         NS-1:0]           queue_push;
  logic        [NP-1:0][         NS-1:0]           queue_valid;
  logic        [NP-1:0][         NS-1:0]           queue_pop;
  entry_t      [NP-1:0][         NS-1:0]           queue_head;
  logic        [NP-1:0][         NS-1:0]           queue_hidden;
  logic        [NP-1:0][         NS-1:0]           queue_in_ready;
  logic        [NP-1:0]                            bypass_queue_valid;
  logic        [NP-1:0]                            bypass_queue_pop;
  logic        [NP-1:0][       ID_W-1:0]           bypass_queue_head;
  logic        [NP-1:0]                            bypass_queue_in_ready;
  logic        [NP-1:0][ REQUESTERS-1:0]           table_request;
  logic        [NP-1:0][ REQUESTERS-1:0]           table_grant;
  logic        [NP-1:0]                            table_read;
  logic        [NP-1:0][       ID_W-1:0]           table_address;
  logic        [NP-1:0][     DESC_W-1:0]           table_data;
  logic        [NP-1:0]                            address_valid_q;
  logic        [NP-1:0][       ID_W-1:0]           address_q;
  logic        [NP-1:0][     REQ_IW-1:0]           address_owner_q;
  logic        [NP-1:0]                            read_pending_q;
  logic        [NP-1:0][     REQ_IW-1:0]           read_owner_q;
  logic        [NP-1:0][     REQ_IW-1:0]           grant_index;
  logic        [NP-1:0][         NS-1:0][ID_W-1:0] slice_read_id;
  logic        [NP-1:0]                            bypass_out_room;
  logic        [NP-1:0][OUT_LEVEL_W-1:0]           bypass_out_level;

  for (genvar port = 0; port < NP; port++) begin : g_port

    logic   [SLICE_BITS-1:0] slice;
    stamp_t                  stamp;
    entry_t                  entry;
    logic                    grant_valid;

    jm_parse_port #(
        .end_t          (end_t),
        .FRAME_END_DELAY(frame_end_delay(CFG.num_ports)),
        .STAGE_W        (STAGE_W)
    ) u_parser (
        .clk            (clk),
        .rst_n          (rst_n),
        .header_valid   (header_valid[port]),
        .header         (header[port]),
        .frame_end_valid(frame_end_valid[port]),
        .frame_end      (frame_end[port]),
        .desc_valid     (desc_valid[port]),
        .desc           (desc[port]),
        .arriving       (pipe_arriving[port]),
        .busy           (pipe_busy[port]),
        .busy_stage     (pipe_stage[port]),
        .busy_time      (pipe_time[port])
    );

    assign slice = (NS > 1) ? SLICE_BITS'(desc[port].packet.parse.table_hash) : '0;

    always_comb begin
      stamp = stamp_q[0];
      for (int unsigned index = 1; index < NS; index++) begin
        if (32'(slice) == index) begin
          stamp = stamp_q[index];
        end
      end
    end
    assign entry = '{
            id: desc[port].packet.id[ID_W-1:0],
            stamp: stamp,
            arrival_time: desc[port].packet.arrival_time
        };

    // Every queue holds a whole ID pool, so the parser never waits
    for (genvar index = 0; index < NS; index++) begin : g_slice_queue
      logic [QUEUE_LEVEL_W-1:0] level;
      logic                     push;
      logic [QUEUE_LEVEL_W-1:0] occupancy_q;

      assign push = desc_valid[port] && desc[port].packet.parse.flow_valid && (32'(slice) == index);
      assign queue_push[port][index] = push;

      jm_fifo #(
          .T    (entry_t),
          .DEPTH(IDS)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(push),
          .in_ready(queue_in_ready[port][index]),
          .in_data(entry),
          .out_valid(queue_valid[port][index]),
          .out_ready(queue_pop[port][index]),
          .out_data(queue_head[port][index]),
          .level(level)
      );

      // The head of a RAM queue can be in flight for a cycle. The occupancy is
      // kept here as well, because the queue's level comes through an adder.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occupancy_q <= '0;
        end else if (push != queue_pop[port][index]) begin
          occupancy_q <= push ? occupancy_q + 1'b1 : occupancy_q - 1'b1;
        end
      end

      assign queue_hidden[port][index] = (occupancy_q != '0) && !queue_valid[port][index];

`ifndef SYNTHESIS
      occupancy_matches_level :
      assert property (@(posedge clk) disable iff (!rst_n) occupancy_q == level)
      else $error("%m: queue occupancy %0d, level %0d", occupancy_q, level);
`endif
    end

    jm_fifo #(
        .T    (logic [ID_W-1:0]),
        .DEPTH(IDS)
    ) u_bypass_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (desc_valid[port] && !desc[port].packet.parse.flow_valid),
        .in_ready (bypass_queue_in_ready[port]),
        .in_data  (desc[port].packet.id[ID_W-1:0]),
        .out_valid(bypass_queue_valid[port]),
        .out_ready(bypass_queue_pop[port]),
        .out_data (bypass_queue_head[port]),
        .level    ()
    );

    // One table read per cycle: the slices and the bypass take turns
    jm_rr_arb #(
        .N(REQUESTERS)
    ) u_read_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (table_request[port]),
        .advance    (1'b1),
        .grant      (table_grant[port]),
        .grant_valid(grant_valid),
        .grant_index(grant_index[port])
    );

    assign table_read[port] = grant_valid;

    always_comb begin
      table_address[port] = bypass_queue_head[port];
      for (int unsigned index = 0; index < NS; index++) begin
        if (table_grant[port][index]) begin
          table_address[port] = slice_read_id[port][index];
        end
      end
    end

    jm_ram_1r1w #(
        .DEPTH(IDS),
        .WIDTH(DESC_W)
    ) u_table (
        .clk  (clk),
        .we   (desc_valid[port]),
        .waddr(desc[port].packet.id[ID_W-1:0]),
        .wdata(desc[port]),
        .re   (address_valid_q[port]),
        .raddr(address_q[port]),
        .rdata(table_data[port])
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        address_valid_q[port] <= 1'b0;
        address_owner_q[port] <= '0;
        read_pending_q[port]  <= 1'b0;
        read_owner_q[port]    <= '0;
      end else begin
        address_valid_q[port] <= table_read[port];
        address_owner_q[port] <= grant_index[port];
        read_pending_q[port]  <= address_valid_q[port];
        read_owner_q[port]    <= address_owner_q[port];
      end
    end

    // The read address is registered, because the slice pick and the read
    // arbiter leave no time for the fan-out to the table macros.
    always_ff @(posedge clk) begin
      address_q[port] <= table_address[port];
    end

`ifndef SYNTHESIS
    for (genvar index = 0; index < NS; index++) begin : g_queue_checks
      slice_queue_never_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          desc_valid[port] && desc[port].packet.parse.flow_valid && (32'(slice) == index)
          |-> queue_in_ready[port][index])
      else $error("%m: slice queue overflow");
    end

    bypass_queue_never_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[port] && !desc[port].packet.parse.flow_valid |-> bypass_queue_in_ready[port])
    else $error("%m: bypass queue overflow");

    descriptor_of_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        desc_valid[port] |-> (32'(desc[port].packet.id[PKT_ID_W-1-:PORT_W]) == port))
    else $error("%m: descriptor of another port");
`endif

  end

  // ===========================================================================
  // Arrival stamps
  // ===========================================================================

  // Packets taken in one cycle share a stamp, and the lower port is older.
  // The parse latency is the same on every port, so this is arrival order.
  always_comb begin
    for (int unsigned index = 0; index < NS; index++) begin
      slice_taken[index] = 1'b0;
      for (int unsigned port = 0; port < NP; port++) begin
        slice_taken[index] |= queue_push[port][index];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NS; index++) begin
        if (slice_taken[index]) begin
          stamp_q[index] <= stamp_q[index] + 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Slice merge: oldest head first
  // ===========================================================================

  logic        [NS-1:0]                  slice_out_in_ready;
  logic        [NS-1:0]                  slice_out_push;
  lookup_req_t [NS-1:0]                  slice_out_in;
  logic        [NS-1:0][OUT_LEVEL_W-1:0] slice_out_level;
  logic        [NS-1:0]                  slice_issue_q;
  time_t       [NS-1:0]                  slice_issue_time_q;
  logic        [NS-1:0]                  slice_pending_q;
  time_t       [NS-1:0]                  slice_pending_time_q;
  logic        [NS-1:0]                  slice_pick_valid;
  logic        [NS-1:0][         NP-1:0] slice_pick;
  logic        [NS-1:0]                  slice_blocked;
  time_t       [NP-1:0][         NS-1:0] popped_time_q;

  always_comb begin
    for (int unsigned index = 0; index < NS; index++) begin
      logic   [NP-1:0] valid;
      stamp_t [NP-1:0] stamps;
      slice_blocked[index] = 1'b0;
      for (int unsigned port = 0; port < NP; port++) begin
        slice_blocked[index] |= queue_hidden[port][index];
        valid[port]  = queue_valid[port][index];
        stamps[port] = queue_head[port][index].stamp;
      end
      slice_pick[index]       = oldest_of(valid, stamps);
      slice_pick_valid[index] = (valid != '0);
    end
  end

  // Requests toward the port tables
  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned index = 0; index < NS; index++) begin
        table_request[port][index] = slice_pick_valid[index] && !slice_blocked[index]
            && slice_pick[index][port]
            && ((32'(slice_out_level[index]) + 32'(slice_issue_q[index])
            + 32'(slice_pending_q[index])) < OUT_DEPTH);
        slice_read_id[port][index] = queue_head[port][index].id;
        queue_pop[port][index] = table_grant[port][index];
      end
      table_request[port][NS] = bypass_queue_valid[port] && bypass_out_room[port];
      bypass_queue_pop[port]  = table_grant[port][NS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_issue_q   <= '0;
      slice_pending_q <= '0;
      popped_time_q   <= '0;
    end else begin
      for (int unsigned index = 0; index < NS; index++) begin
        slice_issue_q[index]        <= 1'b0;
        slice_pending_q[index]      <= slice_issue_q[index];
        slice_pending_time_q[index] <= slice_issue_time_q[index];
        for (int unsigned port = 0; port < NP; port++) begin
          if (queue_pop[port][index]) begin
            slice_issue_q[index]       <= 1'b1;
            slice_issue_time_q[index]  <= queue_head[port][index].arrival_time;
            popped_time_q[port][index] <= queue_head[port][index].arrival_time;
          end
        end
      end
    end
  end

  // Read data to the slice outputs
  always_comb begin
    for (int unsigned index = 0; index < NS; index++) begin
      slice_out_push[index] = 1'b0;
      slice_out_in[index]   = '0;
      for (int unsigned port = 0; port < NP; port++) begin
        if (read_pending_q[port] && (32'(read_owner_q[port]) == index)) begin
          slice_out_push[index] = 1'b1;
          slice_out_in[index]   = table_data[port];
        end
      end
    end
  end

  for (genvar index = 0; index < NS; index++) begin : g_slice_out
    jm_fifo #(
        .T    (lookup_req_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_out_push[index]),
        .in_ready (slice_out_in_ready[index]),
        .in_data  (slice_out_in[index]),
        .out_valid(lookup_valid[index]),
        .out_ready(lookup_ready[index]),
        .out_data (lookup[index]),
        .level    (slice_out_level[index])
    );

`ifndef SYNTHESIS
    slice_output_never_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        slice_out_push[index] |-> slice_out_in_ready[index])
    else $error("%m: slice output overflow");

    lookup_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[index] && !lookup_ready[index] |=> lookup_valid[index] && $stable(
        lookup[index]
    ))
    else $error("%m: lookup changed before it was taken");

    lookup_has_flow :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[index] |-> lookup[index].packet.parse.flow_valid)
    else $error("%m: lookup without a flow");
`endif
  end

  // ===========================================================================
  // Bypass outputs
  // ===========================================================================

  for (genvar port = 0; port < NP; port++) begin : g_bypass
    pkt_t read_packet;
    logic in_ready;

    // The packet is the leading field of the table word
    assign read_packet = table_data[port][DESC_W-1-:$bits(pkt_t)];
    assign bypass_out_room[port] = (32'(bypass_out_level[port]) + 32'(address_valid_q[port])
        + 32'(read_pending_q[port])) < OUT_DEPTH;

    jm_fifo #(
        .T    (pkt_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_pending_q[port] && (32'(read_owner_q[port]) == NS)),
        .in_ready (in_ready),
        .in_data  (read_packet),
        .out_valid(bypass_valid[port]),
        .out_ready(bypass_ready[port]),
        .out_data (bypass[port]),
        .level    (bypass_out_level[port])
    );

`ifndef SYNTHESIS
    bypass_output_never_full :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_pending_q[port] && (32'(read_owner_q[port]) == NS) |-> in_ready)
    else $error("%m: bypass output overflow");
`endif
  end

  // ===========================================================================
  // Oldest packet per slice
  // ===========================================================================

  // In age order: the slice output, table reads in flight, the queue heads,
  // the parse pipelines, then frames that ended in the last cycle. A hidden
  // queue head is stood in for by the last entry taken from that queue. That
  // entry was the oldest of the slice when it was taken, and the slice takes
  // no other entry until the head shows, so it needs no compare. The queue
  // heads and pipelines are searched a cycle ahead. A packet that moves on in
  // that cycle is then seen twice, which can only give an older time.
  logic  [NP-1:0] arriving_q;
  time_t [NP-1:0] arriving_time_q;
  logic           pipe_found_q;
  time_t          pipe_time_q;
  logic           scan_pipe_found;
  time_t          scan_pipe_time;
  logic  [NS-1:0] scan_queue_found_q;
  time_t [NS-1:0] scan_queue_time_q;
  logic           arriving_found;
  time_t          arriving_time;

  // Frame ends go straight into registers. The input minimum delay needs hold
  // buffers on every input path, and these leave them no logic to share with.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arriving_q <= '0;
    end else begin
      arriving_q <= pipe_arriving;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      arriving_time_q[port] <= frame_end[port].packet.arrival_time;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_found_q       <= 1'b0;
      pipe_time_q        <= '0;
      scan_queue_found_q <= '0;
      scan_queue_time_q  <= '0;
    end else begin
      logic  [NP-1:0] pipe_win;
      time_t          pipe_best_time;
      pipe_win       = deepest_of(pipe_busy, pipe_stage);
      pipe_best_time = '0;
      for (int unsigned port = 0; port < NP; port++) begin
        pipe_best_time |= pipe_win[port] ? pipe_time[port] : '0;
      end
      pipe_found_q <= (pipe_busy != '0);
      pipe_time_q  <= pipe_best_time;

      for (int unsigned index = 0; index < NS; index++) begin
        logic   [NP-1:0] valid;
        logic   [NP-1:0] hidden;
        stamp_t [NP-1:0] stamps;
        logic   [NP-1:0] win;
        time_t           queue_best_time;
        for (int unsigned port = 0; port < NP; port++) begin
          valid[port]  = queue_valid[port][index];
          hidden[port] = queue_hidden[port][index];
          stamps[port] = queue_head[port][index].stamp;
        end
        win = oldest_of(valid, stamps);
        queue_best_time = '0;
        for (int unsigned port = 0; port < NP; port++) begin
          queue_best_time |= win[port] ? queue_head[port][index].arrival_time : '0;
        end
        for (int unsigned port = NP; port > 0; port--) begin
          if (hidden[port-1]) begin
            queue_best_time = popped_time_q[port-1][index];
          end
        end
        scan_queue_found_q[index] <= (valid != '0) || (hidden != '0);
        scan_queue_time_q[index]  <= queue_best_time;
      end
    end
  end

  // Of the frames that ended in the last cycle, the lowest port is the oldest
  always_comb begin
    arriving_found = (arriving_q != '0);
    arriving_time  = '0;
    for (int unsigned port = NP; port > 0; port--) begin
      if (arriving_q[port-1]) begin
        arriving_time = arriving_time_q[port-1];
      end
    end
  end

  assign scan_pipe_found = pipe_found_q || arriving_found;
  assign scan_pipe_time  = pipe_found_q ? pipe_time_q : arriving_time;

  // The older sources are chosen into a register and the frames that ended in
  // the last cycle after it. The outputs keep the cycle of a register fed by
  // the frame end inputs, with no logic between those inputs and a register.
  time_t [NS-1:0] older_time_q;
  logic  [NS-1:0] take_arriving_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_time_q    <= '0;
      take_arriving_q <= '1;
    end else begin
      for (int unsigned index = 0; index < NS; index++) begin
        take_arriving_q[index] <= 1'b0;
        if (lookup_valid[index]) begin
          older_time_q[index] <= lookup[index].packet.arrival_time;
        end else if (slice_pending_q[index]) begin
          older_time_q[index] <= slice_pending_time_q[index];
        end else if (slice_issue_q[index]) begin
          older_time_q[index] <= slice_issue_time_q[index];
        end else if (scan_queue_found_q[index]) begin
          older_time_q[index] <= scan_queue_time_q[index];
        end else if (scan_pipe_found) begin
          older_time_q[index] <= scan_pipe_time;
        end else begin
          take_arriving_q[index] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NS; index++) begin
      oldest_valid[index] = !take_arriving_q[index] || arriving_found;
      oldest_time[index]  = take_arriving_q[index] ? arriving_time : older_time_q[index];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NP <= MAX_PORTS)
    else $fatal(1, "%m: %0d ports exceed the ID field", NP);
    assert ((NS & (NS - 1)) == 0)
    else $fatal(1, "%m: slice count %0d is not a power of two", NS);
  end

  // Hidden heads follow a pop, and a slice pops nothing while one is hidden
  logic [NS-1:0][NP-1:0] hidden_heads;

  always_comb begin
    for (int unsigned index = 0; index < NS; index++) begin
      for (int unsigned port = 0; port < NP; port++) begin
        hidden_heads[index][port] = queue_hidden[port][index];
      end
    end
  end

  for (genvar index = 0; index < NS; index++) begin : g_hidden_checks
    one_hidden_head :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hidden_heads[index]))
    else $error("%m: slice %0d has %b hidden heads", index, hidden_heads[index]);
  end

  // A head's stamp trails its slice's count by at most the queue capacity
  for (genvar port = 0; port < NP; port++) begin : g_stamp_port
    for (genvar index = 0; index < NS; index++) begin : g_stamp_slice
      stamp_t age;

      assign age = stamp_q[index] - queue_head[port][index].stamp;

      stamp_within_queues :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_valid[port][index] |-> (age != '0) && (32'(age) <= NP * IDS))
      else $error("%m: head stamp %0d counts behind the slice", age);
    end
  end
`endif

`ifndef SYNTHESIS
`ifndef FORMAL
  // ===========================================================================
  // Arrival order of lookups
  // ===========================================================================

  // Every accepted frame end is numbered in arrival order, and a slice's
  // lookups must carry rising numbers. The count is 64 bits wide, so it does
  // not wrap in any simulation. It is left out of proofs, whose harness checks
  // the order by a relation between waiting packets instead.
  typedef logic [63:0] arrival_number_t;

  arrival_number_t          arrival_count_q;
  arrival_number_t [NP-1:0] arrival_rank;
  arrival_number_t          arrival_ended;
  arrival_number_t          arrival_q            [NP*IDS];
  arrival_number_t [NS-1:0] last_arrival_q;
  logic            [NS-1:0] last_arrival_valid_q;

  always_comb begin
    arrival_ended = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      arrival_rank[port] = arrival_count_q + arrival_ended;
      arrival_ended += arrival_number_t'(frame_end_valid[port] && frame_end[port].accepted);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_count_q <= '0;
    end else begin
      arrival_count_q <= arrival_count_q + arrival_ended;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      if (frame_end_valid[port] && frame_end[port].accepted) begin
        arrival_q[port*IDS+32'(frame_end[port].packet.id[ID_W-1:0])] <= arrival_rank[port];
      end
    end
  end

  for (genvar index = 0; index < NS; index++) begin : g_order_checks
    int unsigned     lookup_port;
    arrival_number_t lookup_arrival;
    logic            lookup_fire;

    assign lookup_fire = lookup_valid[index] && lookup_ready[index];
    assign lookup_port = 32'(lookup[index].packet.id[PKT_ID_W-1-:PORT_W]);
    assign lookup_arrival = (lookup_port < NP)
        ? arrival_q[lookup_port*IDS+32'(lookup[index].packet.id[ID_W-1:0])] : '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_arrival_valid_q[index] <= 1'b0;
        last_arrival_q[index]       <= '0;
      end else if (lookup_fire) begin
        last_arrival_valid_q[index] <= 1'b1;
        last_arrival_q[index]       <= lookup_arrival;
      end
    end

    lookups_in_arrival_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_fire && last_arrival_valid_q[index] |-> (lookup_arrival > last_arrival_q[index]))
    else $error("%m: slice %0d lookup out of arrival order", index);
  end
`endif
`endif

endmodule
