// =============================================================================
// jm_dispatch.sv : flow locks, waiting lists and thread hand-off
// =============================================================================

module jm_dispatch
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     resp_t        = lookup_resp_t,
    parameter type     handoff_out_t = handoff_t,
    parameter type     retire_in_t   = retire_t,
    parameter type     verdict_t_    = verdict_msg_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    /* verilator lint_off UNUSEDSIGNAL */  // no setting applies to dispatch
    input block_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Packets attached to lines, and line events
    input  logic        [CFG.num_slices-1:0] lookup_valid,
    output logic        [CFG.num_slices-1:0] lookup_ready,
    input  resp_t       [CFG.num_slices-1:0] lookup,
    input  logic        [CFG.num_slices-1:0] line_event_valid,
    output logic        [CFG.num_slices-1:0] line_event_ready,
    input  line_event_t [CFG.num_slices-1:0] line_event,

    // Packets without a flow
    input  logic [CFG.num_ports-1:0] bypass_valid,
    output logic [CFG.num_ports-1:0] bypass_ready,
    input  pkt_t [CFG.num_ports-1:0] bypass,

    // Context reads and writes, per slice
    output logic           [CFG.num_slices-1:0] context_req_valid,
    input  logic           [CFG.num_slices-1:0] context_req_ready,
    output context_req_t   [CFG.num_slices-1:0] context_req,
    input  logic           [CFG.num_slices-1:0] context_resp_valid,
    input  context_resp_t  [CFG.num_slices-1:0] context_resp,
    output logic           [CFG.num_slices-1:0] context_write_valid,
    input  logic           [CFG.num_slices-1:0] context_write_ready,
    output context_write_t [CFG.num_slices-1:0] context_write,

    // Hand-off and retirement, per engine
    output logic         [CFG.num_engines-1:0] handoff_valid,
    input  logic         [CFG.num_engines-1:0] handoff_ready,
    output handoff_out_t [CFG.num_engines-1:0] handoff,
    input  logic         [CFG.num_engines-1:0] retire_valid,
    output logic         [CFG.num_engines-1:0] retire_ready,
    input  retire_in_t   [CFG.num_engines-1:0] retire,

    // Verdicts of packets that end without a thread
    output logic      error_valid,
    input  logic      error_ready,
    output verdict_t_ error,

    // Statistics
    output stat_count_t stat_fill_error,
    output stat_count_t stat_no_flow
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned SOURCES = NS + NP;
  localparam int unsigned SLICE_IW = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned RANK_W = $clog2(((SOURCES > NE) ? SOURCES : NE) + 1);
  localparam int unsigned ENGINE_IW = (NE > 1) ? $clog2(NE) : 1;
  localparam int unsigned INDEX_BITS = $clog2(NP * CFG.ids_per_port);

  /* verilator lint_off UNUSEDSIGNAL */  // the line's slice bits only
  function automatic logic [SLICE_IW-1:0] slice_of(line_t line);
    if (NS > 1) begin
      return SLICE_IW'(line[WAY_W+SET_W+:SLICE_W]);
    end else begin
      return '0;
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Retirement routing
  // ===========================================================================

  // Retirements without a flow are taken and dropped. The others go to their
  // line's slice, one per slice per cycle, lowest engine after a rotating start.
  logic    [NS-1:0]                slice_retire_valid;
  logic    [NS-1:0]                slice_retire_ready;
  retire_t [NS-1:0]                slice_retire;
  logic    [NS-1:0][       NE-1:0] retire_request;
  logic    [NS-1:0][       NE-1:0] retire_grant;
  logic    [NS-1:0]                retire_grant_valid;
  // The one-hot grants select, the indexes are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NS-1:0][ENGINE_IW-1:0] retire_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    retire_request = '0;
    for (int engine = 0; engine < NE; engine++) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (retire_valid[engine] && retire[engine].has_flow && (slice_of(
                retire[engine].line
            ) == SLICE_IW'(slice))) begin
          retire_request[slice][engine] = 1'b1;
        end
      end
    end
  end

  for (genvar slice = 0; slice < NS; slice++) begin : g_retire
    jm_rr_arb #(
        .N(NE)
    ) u_retire_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (retire_request[slice]),
        .advance    (slice_retire_valid[slice] && slice_retire_ready[slice]),
        .grant      (retire_grant[slice]),
        .grant_valid(retire_grant_valid[slice]),
        .grant_index(retire_grant_index[slice])
    );

    assign slice_retire_valid[slice] = retire_grant_valid[slice];

    always_comb begin
      slice_retire[slice] = '0;
      for (int engine = 0; engine < NE; engine++) begin
        if (retire_grant[slice][engine]) begin
          slice_retire[slice] |= retire[engine];
        end
      end
    end
  end

  always_comb begin
    for (int engine = 0; engine < NE; engine++) begin
      retire_ready[engine] = retire_valid[engine] && !retire[engine].has_flow;
      for (int slice = 0; slice < NS; slice++) begin
        if (retire_grant[slice][engine] && slice_retire_ready[slice]) begin
          retire_ready[engine] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Slices
  // ===========================================================================

  logic         [NS-1:0]                 stage_valid;
  logic         [NS-1:0]                 stage_ready;
  handoff_t     [NS-1:0]                 stage;
  logic         [NS-1:0]                 slice_error_valid;
  logic         [NS-1:0]                 slice_error_ready;
  verdict_msg_t [NS-1:0]                 slice_error;
  logic         [NS-1:0]                 desc_write_valid;
  logic         [NS-1:0]                 desc_write_ready;
  logic         [NS-1:0][INDEX_BITS-1:0] desc_write_index;
  pkt_t         [NS-1:0]                 desc_write_record;
  logic         [NS-1:0]                 desc_read_valid;
  logic         [NS-1:0]                 desc_read_ready;
  logic         [NS-1:0][INDEX_BITS-1:0] desc_read_index;
  pkt_t         [NS-1:0]                 desc_read_record;

  for (genvar slice = 0; slice < NS; slice++) begin : g_slice
    jm_dispatch_slice #(
        .CFG  (CFG),
        .SLICE(slice)
    ) u_slice (
        .clk                (clk),
        .rst_n              (rst_n),
        .arrival_valid      (lookup_valid[slice]),
        .arrival_ready      (lookup_ready[slice]),
        .arrival            (lookup_resp_t'(lookup[slice])),
        .event_valid        (line_event_valid[slice]),
        .event_ready        (line_event_ready[slice]),
        .line_event         (line_event[slice]),
        .retire_valid       (slice_retire_valid[slice]),
        .retire_ready       (slice_retire_ready[slice]),
        .retire             (slice_retire[slice]),
        .context_req_valid  (context_req_valid[slice]),
        .context_req_ready  (context_req_ready[slice]),
        .context_req        (context_req[slice]),
        .context_resp_valid (context_resp_valid[slice]),
        .context_resp       (context_resp[slice]),
        .context_write_valid(context_write_valid[slice]),
        .context_write_ready(context_write_ready[slice]),
        .context_write      (context_write[slice]),
        .ready_valid        (stage_valid[slice]),
        .ready_ready        (stage_ready[slice]),
        .ready_packet       (stage[slice]),
        .error_valid        (slice_error_valid[slice]),
        .error_ready        (slice_error_ready[slice]),
        .error              (slice_error[slice]),
        .desc_write_valid   (desc_write_valid[slice]),
        .desc_write_ready   (desc_write_ready[slice]),
        .desc_write_index   (desc_write_index[slice]),
        .desc_write_record  (desc_write_record[slice]),
        .desc_read_valid    (desc_read_valid[slice]),
        .desc_read_ready    (desc_read_ready[slice]),
        .desc_read_index    (desc_read_index[slice]),
        .desc_read_record   (desc_read_record[slice])
    );
  end

  // Packet records of every slice, banked by port
  jm_dispatch_desc #(
      .CFG     (CFG),
      .record_t(pkt_t)
  ) u_desc (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (desc_write_valid),
      .write_ready (desc_write_ready),
      .write_index (desc_write_index),
      .write_record(desc_write_record),
      .read_valid  (desc_read_valid),
      .read_ready  (desc_read_ready),
      .read_index  (desc_read_index),
      .read_record (desc_read_record)
  );

  // ===========================================================================
  // Hand-off
  // ===========================================================================

  // Sources are the slices' staging queues, then the bypass ports. Each cycle
  // the k-th open source in a rotating order is matched to the k-th open
  // engine, and the match is registered. The packet moves in the next cycle,
  // straight from the source into the engine's register slice, so every
  // ready toward a source comes from a register. A source or an engine that
  // is moving a packet sits out one match, because its next state is not
  // known until then.
  logic     [SOURCES-1:0]              source_valid;
  handoff_t [SOURCES-1:0]              source;
  logic     [SOURCES-1:0]              source_open;
  logic     [SOURCES-1:0]              source_taken;
  logic     [     NE-1:0]              engine_ready;
  logic     [     NE-1:0]              engine_open;
  logic     [     NE-1:0]              engine_load;
  handoff_t [     NE-1:0]              engine_packet;
  logic     [     NE-1:0][SOURCES-1:0] match;
  logic     [     NE-1:0][SOURCES-1:0] match_q;
  logic     [SOURCES-1:0]              first_q;
  logic     [SOURCES-1:0]              first_next;
  logic     [SOURCES-1:0][SOURCES-1:0] ahead_q;

  always_comb begin
    for (int slice = 0; slice < NS; slice++) begin
      source_valid[slice] = stage_valid[slice];
      source[slice]       = stage[slice];
    end
    for (int port = 0; port < NP; port++) begin
      source_valid[NS+port]    = bypass_valid[port];
      source[NS+port]          = '0;
      source[NS+port].packet   = bypass[port];
      source[NS+port].has_flow = 1'b0;
    end
  end

  // Scan order
  // ahead[s][t] is set when source t comes before source s in the scan that
  // starts at the one-hot source first. The masks of the next cycle are
  // registered, so the match sees only a register here.
  function automatic logic [SOURCES-1:0][SOURCES-1:0] ahead_of(input logic [SOURCES-1:0] first);
    logic        [SOURCES-1:0][SOURCES-1:0] ahead;
    int unsigned                            place_s;
    int unsigned                            place_t;
    ahead = '0;
    for (int unsigned start = 0; start < SOURCES; start++) begin
      for (int unsigned s = 0; s < SOURCES; s++) begin
        for (int unsigned t = 0; t < SOURCES; t++) begin
          place_s = (s >= start) ? s - start : s + SOURCES - start;
          place_t = (t >= start) ? t - start : t + SOURCES - start;
          if (first[start] && (place_t < place_s)) begin
            ahead[s][t] = 1'b1;
          end
        end
      end
    end
    return ahead;
  endfunction

  assign first_next = {first_q[SOURCES-2:0], first_q[SOURCES-1]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= SOURCES'(1);
      ahead_q <= ahead_of(SOURCES'(1));
    end else begin
      first_q <= first_next;
      ahead_q <= ahead_of(first_next);
    end
  end

  // Match by rank
  always_comb begin
    for (int source_index = 0; source_index < SOURCES; source_index++) begin
      source_taken[source_index] = 1'b0;
      for (int engine = 0; engine < NE; engine++) begin
        source_taken[source_index] |= match_q[engine][source_index];
      end
    end
    for (int engine = 0; engine < NE; engine++) begin
      engine_load[engine] = (match_q[engine] != '0);
    end
  end

  always_comb begin
    source_open = '0;
    engine_open = '0;
    for (int source_index = 0; source_index < SOURCES; source_index++) begin
      if (source_valid[source_index] && !source_taken[source_index]) begin
        source_open[source_index] = 1'b1;
      end
    end
    for (int engine = 0; engine < NE; engine++) begin
      if (engine_ready[engine] && !engine_load[engine]) begin
        engine_open[engine] = 1'b1;
      end
    end
  end

  always_comb begin
    logic [RANK_W-1:0] source_rank;
    logic [RANK_W-1:0] engine_rank;
    match = '0;
    for (int engine = 0; engine < NE; engine++) begin
      engine_rank = '0;
      for (int lower = 0; lower < engine; lower++) begin
        engine_rank += RANK_W'(engine_open[lower]);
      end
      for (int source_index = 0; source_index < SOURCES; source_index++) begin
        source_rank = '0;
        for (int other = 0; other < SOURCES; other++) begin
          source_rank += RANK_W'(source_open[other] && ahead_q[source_index][other]);
        end
        match[engine][source_index] = engine_open[engine] && source_open[source_index]
                                      && (source_rank == engine_rank);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_q <= '0;
    end else begin
      match_q <= match;
    end
  end

  // Packet move
  always_comb begin
    for (int engine = 0; engine < NE; engine++) begin
      engine_packet[engine] = '0;
      for (int source_index = 0; source_index < SOURCES; source_index++) begin
        if (match_q[engine][source_index]) begin
          engine_packet[engine] |= source[source_index];
        end
      end
    end
  end

  // Each engine's slot is a two-entry FIFO rather than a register slice.
  // The engine's ready then moves only the read pointer and the level, and
  // the wide entries load on the registered match alone, so the hold delay
  // that the ready input needs stays on a few registers.
  for (genvar engine = 0; engine < NE; engine++) begin : g_engine
    /* verilator lint_off UNUSEDSIGNAL */  // the ready flag is used instead
    logic [1:0] slot_level;
    /* verilator lint_on UNUSEDSIGNAL */

    jm_fifo #(
        .T    (handoff_t),
        .DEPTH(2)
    ) u_slot (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (engine_load[engine]),
        .in_ready (engine_ready[engine]),
        .in_data  (engine_packet[engine]),
        .out_valid(handoff_valid[engine]),
        .out_ready(handoff_ready[engine]),
        .out_data (handoff[engine]),
        .level    (slot_level)
    );
  end

  assign stage_ready  = source_taken[NS-1:0];
  assign bypass_ready = source_taken[SOURCES-1:NS];

  // ===========================================================================
  // Error verdicts and statistics
  // ===========================================================================

  logic         [      NS-1:0] error_grant;
  logic                        error_grant_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [SLICE_IW-1:0] error_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        error_slot_ready;
  verdict_msg_t                error_entry;

  jm_rr_arb #(
      .N(NS)
  ) u_error_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slice_error_valid),
      .advance    (error_slot_ready && error_grant_valid),
      .grant      (error_grant),
      .grant_valid(error_grant_valid),
      .grant_index(error_grant_index)
  );

  assign slice_error_ready = error_slot_ready ? error_grant : '0;

  always_comb begin
    error_entry = '0;
    for (int slice = 0; slice < NS; slice++) begin
      if (error_grant[slice]) begin
        error_entry |= slice_error[slice];
      end
    end
  end

  jm_reg_slice #(
      .T(verdict_msg_t)
  ) u_error_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (error_grant_valid),
      .in_ready (error_slot_ready),
      .in_data  (error_entry),
      .out_valid(error_valid),
      .out_ready(error_ready),
      .out_data (error)
  );

  // Bypasses are summed as four-state bits, not by the two-state $countones
  stat_count_t no_flow_count;

  always_comb begin
    no_flow_count = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      no_flow_count = no_flow_count + stat_count_t'(bypass_valid[port] && bypass_ready[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_fill_error <= '0;
      stat_no_flow    <= '0;
    end else begin
      stat_fill_error <= stat_count_t'(error_valid && error_ready);
      stat_no_flow    <= no_flow_count;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned ALL_LINES = NS * CFG.sets_per_slice * CFG.lines_per_set;

  // Threads holding each line, counted from hand-offs and retirements. The
  // count is a testbench-style model, so it is updated with blocking writes.
  int unsigned holders[ALL_LINES];

  function automatic int unsigned line_index(line_t line);
    return (32'(line[WAY_W+SET_W+:SLICE_W]) * CFG.sets_per_slice
            + 32'(line[WAY_W+:SET_W])) * CFG.lines_per_set + 32'(line[WAY_W-1:0]);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int line = 0; line < ALL_LINES; line++) begin
        holders[line] = 0;
      end
    end else begin
      for (int engine = 0; engine < NE; engine++) begin
        if (retire_valid[engine] && retire_ready[engine] && retire[engine].has_flow) begin
          assert (holders[line_index(retire[engine].line)] == 1)
          else
            $error(
                "%m: retirement of a line held by %0d threads",
                holders[line_index(
                    retire[engine].line
                )]
            );
          holders[line_index(retire[engine].line)] = 0;
        end
      end
      for (int engine = 0; engine < NE; engine++) begin
        if (handoff_valid[engine] && handoff_ready[engine] && handoff[engine].has_flow) begin
          // No flow held by two threads
          assert (holders[line_index(handoff[engine].line)] == 0)
          else $error("%m: line handed to a second thread");
          holders[line_index(handoff[engine].line)] += 1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  for (genvar engine = 0; engine < NE; engine++) begin : g_match_checks
    one_source_per_engine :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_q[engine]))
    else $error("%m: engine %0d matched to two sources", engine);

    engine_room :
    assert property (@(posedge clk) disable iff (!rst_n) engine_load[engine] |-> engine_ready[engine])
    else $error("%m: packet moved into full engine slot %0d", engine);
  end

  one_engine_per_source :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      match_q
  ) == $countones(
      source_taken
  ))
  else $error("%m: a source was matched to two engines");

  for (genvar source_index = 0; source_index < SOURCES; source_index++) begin : g_source_checks
    matched_source_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_taken[source_index] |-> source_valid[source_index])
    else $error("%m: source %0d withdrew a packet before it was moved", source_index);
  end

  // Every open engine gets a packet while open sources remain
  match_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      match
  ) == (($countones(
      source_open
  ) < $countones(
      engine_open
  )) ? $countones(
      source_open
  ) : $countones(
      engine_open
  )))
  else
    $error(
        "%m: %0d matches for %0d open sources and %0d open engines",
        $countones(
            match
        ),
        $countones(
            source_open
        ),
        $countones(
            engine_open
        )
    );
`endif

endmodule
