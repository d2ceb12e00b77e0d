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
  localparam int unsigned STAMP_W = 16;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned QUEUE_LEVEL_W = $clog2(IDS + 1);
  localparam int unsigned PORT_COUNT_W = $clog2(NP + 1);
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

  typedef struct packed {
    lookup_req_t request;
    stamp_t      stamp;
  } slice_out_t;

  // Stamps are compared by their wrapped difference, whose sign is exact
  // while fewer than 2^15 frames arrive after a queue head that waits. A
  // head held longer than that is taken as newer than later heads.
  function automatic logic older(stamp_t first, stamp_t second);
    stamp_t difference;
    difference = first - second;
    return difference[STAMP_W-1];
  endfunction

  // One-hot oldest of the valid stamps, ties to the lower port. Every pair
  // is compared at once, so the depth is one compare and not a chain.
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

  // ===========================================================================
  // Arrival stamps
  // ===========================================================================

  stamp_t                                      stamp_q;
  logic   [PORT_COUNT_W-1:0]                   ended_q;
  stamp_t                                      stamp_base;
  logic   [          NP-1:0][PORT_COUNT_W-1:0] stamp_rank;
  logic   [          NP-1:0]                   accepted_end;
  logic   [PORT_COUNT_W-1:0]                   ended;

  // A frame's stamp is the count of frames ended before its cycle plus its
  // rank among the ports ending a frame in the same cycle. The ports add the
  // two a cycle later, and the count takes this cycle's frames in the next,
  // so the frame end inputs only reach small counts.
  assign stamp_base = stamp_q + stamp_t'(ended_q);

  always_comb begin
    ended = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      accepted_end[port] = frame_end_valid[port] && frame_end[port].accepted;
      stamp_rank[port]   = ended;
      ended              = ended + PORT_COUNT_W'(accepted_end[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
      ended_q <= '0;
    end else begin
      stamp_q <= stamp_base;
      ended_q <= ended;
    end
  end

  // ===========================================================================
  // Parsers, port tables and queues
  // ===========================================================================

  logic        [NP-1:0]                            desc_valid;
  lookup_req_t [NP-1:0]                            desc;
  stamp_t      [NP-1:0]                            desc_stamp;
  logic        [NP-1:0]                            pipe_arriving;
  logic        [NP-1:0]                            pipe_busy;
  stamp_t      [NP-1:0]                            pipe_stamp;
  time_t       [NP-1:0]                            pipe_time;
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
    entry_t                  entry;
    logic                    grant_valid;

    jm_parse_port #(
        .end_t          (end_t),
        .STAMP_W        (STAMP_W),
        .FRAME_END_DELAY(frame_end_delay(CFG.num_ports)),
        .RANK_W         (PORT_COUNT_W)
    ) u_parser (
        .clk            (clk),
        .rst_n          (rst_n),
        .header_valid   (header_valid[port]),
        .header         (header[port]),
        .frame_end_valid(frame_end_valid[port]),
        .frame_end      (frame_end[port]),
        .stamp_base     (stamp_base),
        .stamp_rank     (stamp_rank[port]),
        .desc_valid     (desc_valid[port]),
        .desc           (desc[port]),
        .desc_stamp     (desc_stamp[port]),
        .arriving       (pipe_arriving[port]),
        .busy           (pipe_busy[port]),
        .busy_stamp     (pipe_stamp[port]),
        .busy_time      (pipe_time[port])
    );

    assign slice = (NS > 1) ? SLICE_BITS'(desc[port].packet.parse.table_hash) : '0;
    assign entry = '{
            id: desc[port].packet.id[ID_W-1:0],
            stamp: desc_stamp[port],
            arrival_time: desc[port].packet.arrival_time
        };

    // Every queue holds a whole ID pool, so the parser never waits
    for (genvar index = 0; index < NS; index++) begin : g_slice_queue
      logic [QUEUE_LEVEL_W-1:0] level;
      logic                     push;
      logic [QUEUE_LEVEL_W-1:0] occupancy_q;

      assign push = desc_valid[port] && desc[port].packet.parse.flow_valid && (32'(slice) == index);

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
  // Slice merge: oldest head first
  // ===========================================================================

  logic       [NS-1:0]                  slice_out_in_ready;
  logic       [NS-1:0]                  slice_out_push;
  slice_out_t [NS-1:0]                  slice_out_in;
  logic       [NS-1:0][OUT_LEVEL_W-1:0] slice_out_level;
  slice_out_t [NS-1:0]                  slice_out_head;
  logic       [NS-1:0]                  slice_issue_q;
  time_t      [NS-1:0]                  slice_issue_time_q;
  stamp_t     [NS-1:0]                  slice_issue_stamp_q;
  logic       [NS-1:0]                  slice_pending_q;
  time_t      [NS-1:0]                  slice_pending_time_q;
  stamp_t     [NS-1:0]                  slice_pending_stamp_q;
  logic       [NS-1:0]                  slice_pick_valid;
  logic       [NS-1:0][         NP-1:0] slice_pick;
  logic       [NS-1:0]                  slice_blocked;
  time_t      [NP-1:0][         NS-1:0] popped_time_q;
  stamp_t     [NP-1:0][         NS-1:0] popped_stamp_q;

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
      popped_stamp_q  <= '0;
    end else begin
      for (int unsigned index = 0; index < NS; index++) begin
        slice_issue_q[index]         <= 1'b0;
        slice_pending_q[index]       <= slice_issue_q[index];
        slice_pending_time_q[index]  <= slice_issue_time_q[index];
        slice_pending_stamp_q[index] <= slice_issue_stamp_q[index];
        for (int unsigned port = 0; port < NP; port++) begin
          if (queue_pop[port][index]) begin
            slice_issue_q[index]        <= 1'b1;
            slice_issue_time_q[index]   <= queue_head[port][index].arrival_time;
            slice_issue_stamp_q[index]  <= queue_head[port][index].stamp;
            popped_time_q[port][index]  <= queue_head[port][index].arrival_time;
            popped_stamp_q[port][index] <= queue_head[port][index].stamp;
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
          slice_out_push[index]       = 1'b1;
          slice_out_in[index].request = table_data[port];
        end
      end
      slice_out_in[index].stamp = slice_pending_stamp_q[index];
    end
  end

  for (genvar index = 0; index < NS; index++) begin : g_slice_out
    logic out_valid;

    jm_fifo #(
        .T    (slice_out_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_out_push[index]),
        .in_ready (slice_out_in_ready[index]),
        .in_data  (slice_out_in[index]),
        .out_valid(out_valid),
        .out_ready(lookup_ready[index]),
        .out_data (slice_out_head[index]),
        .level    (slice_out_level[index])
    );

    assign lookup_valid[index] = out_valid;
    assign lookup[index]       = slice_out_head[index].request;

`ifndef SYNTHESIS
    stamp_t last_stamp_q;
    logic   last_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        last_valid_q <= 1'b0;
        last_stamp_q <= '0;
      end else if (lookup_valid[index] && lookup_ready[index]) begin
        last_valid_q <= 1'b1;
        last_stamp_q <= slice_out_head[index].stamp;
      end
    end

    lookups_in_arrival_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        lookup_valid[index] && lookup_ready[index] && last_valid_q
        |-> older(
        last_stamp_q, slice_out_head[index].stamp
    ))
    else $error("%m: slice %0d lookups out of arrival order", index);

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
  // the parse pipelines, then frames ending now. A hidden queue head is stood
  // in for by the last entry taken from that queue, which is older. The queue
  // heads and pipelines are searched a cycle ahead. A packet that moves on
  // in that cycle is then seen twice, which can only give an older time.
  logic           scan_pipe_found_q;
  time_t          scan_pipe_time_q;
  logic  [NS-1:0] scan_queue_found_q;
  time_t [NS-1:0] scan_queue_time_q;
  logic           arriving_found;
  time_t          arriving_time;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_pipe_found_q  <= 1'b0;
      scan_pipe_time_q   <= '0;
      scan_queue_found_q <= '0;
      scan_queue_time_q  <= '0;
    end else begin
      logic  [NP-1:0] pipe_win;
      time_t          pipe_best_time;
      pipe_win       = oldest_of(pipe_busy, pipe_stamp);
      pipe_best_time = '0;
      for (int unsigned port = 0; port < NP; port++) begin
        pipe_best_time |= pipe_win[port] ? pipe_time[port] : '0;
      end
      scan_pipe_found_q <= (pipe_busy != '0) || arriving_found;
      scan_pipe_time_q  <= (pipe_busy != '0) ? pipe_best_time : arriving_time;

      for (int unsigned index = 0; index < NS; index++) begin
        logic   [NP-1:0] valid;
        stamp_t [NP-1:0] stamps;
        time_t  [NP-1:0] times;
        logic   [NP-1:0] win;
        time_t           queue_best_time;
        for (int unsigned port = 0; port < NP; port++) begin
          valid[port] = queue_valid[port][index] || queue_hidden[port][index];
          stamps[port] = queue_valid[port][index] ? queue_head[port][index].stamp
              : popped_stamp_q[port][index];
          times[port]  = queue_valid[port][index] ? queue_head[port][index].arrival_time
              : popped_time_q[port][index];
        end
        win             = oldest_of(valid, stamps);
        queue_best_time = '0;
        for (int unsigned port = 0; port < NP; port++) begin
          queue_best_time |= win[port] ? times[port] : '0;
        end
        scan_queue_found_q[index] <= (valid != '0);
        scan_queue_time_q[index]  <= queue_best_time;
      end
    end
  end

  // Frames ending now carry stamps that rise with the port number, so the
  // lowest port is the oldest of them without a stamp compare.
  always_comb begin
    arriving_found = (pipe_arriving != '0);
    arriving_time  = '0;
    for (int unsigned port = NP; port > 0; port--) begin
      if (pipe_arriving[port-1]) begin
        arriving_time = frame_end[port-1].packet.arrival_time;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_valid <= '0;
      oldest_time  <= '0;
    end else begin
      for (int unsigned index = 0; index < NS; index++) begin
        if (lookup_valid[index]) begin
          oldest_valid[index] <= 1'b1;
          oldest_time[index]  <= lookup[index].packet.arrival_time;
        end else if (slice_pending_q[index]) begin
          oldest_valid[index] <= 1'b1;
          oldest_time[index]  <= slice_pending_time_q[index];
        end else if (slice_issue_q[index]) begin
          oldest_valid[index] <= 1'b1;
          oldest_time[index]  <= slice_issue_time_q[index];
        end else if (scan_queue_found_q[index]) begin
          oldest_valid[index] <= 1'b1;
          oldest_time[index]  <= scan_queue_time_q[index];
        end else if (scan_pipe_found_q) begin
          oldest_valid[index] <= 1'b1;
          oldest_time[index]  <= scan_pipe_time_q;
        end else begin
          oldest_valid[index] <= arriving_found;
          oldest_time[index]  <= arriving_time;
        end
      end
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
`endif

endmodule
