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
  localparam int unsigned SOURCE_IW = $clog2(SOURCES);
  localparam int unsigned ENGINE_IW = (NE > 1) ? $clog2(NE) : 1;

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
  logic    [NS-1:0][ENGINE_IW-1:0] retire_grant_index;

  always_comb begin
    retire_request = '0;
    for (int engine = 0; engine < NE; engine++) begin
      if (retire_valid[engine] && retire[engine].has_flow) begin
        retire_request[slice_of(retire[engine].line)][engine] = 1'b1;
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
    assign slice_retire[slice]       = retire[retire_grant_index[slice]];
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

  logic         [NS-1:0] stage_valid;
  logic         [NS-1:0] stage_ready;
  handoff_t     [NS-1:0] stage;
  logic         [NS-1:0] slice_error_valid;
  logic         [NS-1:0] slice_error_ready;
  verdict_msg_t [NS-1:0] slice_error;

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
        .error              (slice_error[slice])
    );
  end

  // ===========================================================================
  // Hand-off
  // ===========================================================================

  // Each engine has an output register. Every cycle the registers that are
  // empty or being taken load from distinct sources (slice staging queues,
  // then bypass ports), scanning from a start that rotates each cycle.
  logic     [  SOURCES-1:0]                source_valid;
  handoff_t [  SOURCES-1:0]                source;
  logic     [  SOURCES-1:0]                source_taken;
  logic     [       NE-1:0]                slot_valid_q;
  handoff_t [       NE-1:0]                slot_q;
  logic     [       NE-1:0]                slot_load;
  logic     [       NE-1:0][SOURCE_IW-1:0] slot_source;
  logic     [SOURCE_IW-1:0]                start_q;
  logic     [SOURCE_IW-1:0]                candidate;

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

  always_comb begin
    source_taken = '0;
    slot_load    = '0;
    slot_source  = '0;
    candidate    = '0;
    for (int engine = 0; engine < NE; engine++) begin
      if (!slot_valid_q[engine] || handoff_ready[engine]) begin
        for (int step = SOURCES - 1; step >= 0; step--) begin
          candidate = SOURCE_IW'((32'(start_q) + step) % SOURCES);
          if (source_valid[candidate] && !source_taken[candidate]) begin
            slot_load[engine]   = 1'b1;
            slot_source[engine] = candidate;
          end
        end
        if (slot_load[engine]) begin
          source_taken[slot_source[engine]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      start_q      <= '0;
    end else begin
      for (int engine = 0; engine < NE; engine++) begin
        if (!slot_valid_q[engine] || handoff_ready[engine]) begin
          slot_valid_q[engine] <= slot_load[engine];
        end
      end
      start_q <= (32'(start_q) == SOURCES - 1) ? '0 : start_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int engine = 0; engine < NE; engine++) begin
      if (slot_load[engine]) begin
        slot_q[engine] <= source[slot_source[engine]];
      end
    end
  end

  assign handoff_valid = slot_valid_q;
  assign handoff       = slot_q;
  assign stage_ready   = source_taken[NS-1:0];
  assign bypass_ready  = source_taken[SOURCES-1:NS];

  // ===========================================================================
  // Error verdicts and statistics
  // ===========================================================================

  logic [      NS-1:0] error_grant;
  logic                error_grant_valid;
  logic [SLICE_IW-1:0] error_grant_index;
  logic                error_slot_ready;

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

  jm_reg_slice #(
      .T(verdict_msg_t)
  ) u_error_slot (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (error_grant_valid),
      .in_ready (error_slot_ready),
      .in_data  (slice_error[error_grant_index]),
      .out_valid(error_valid),
      .out_ready(error_ready),
      .out_data (error)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_fill_error <= '0;
      stat_no_flow    <= '0;
    end else begin
      stat_fill_error <= stat_count_t'(error_valid && error_ready);
      stat_no_flow    <= stat_count_t'($countones(bypass_valid & bypass_ready));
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

  one_source_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      source_taken
  ) == $countones(
      slot_load
  ))
  else $error("%m: a source was given to two engines");
`endif

endmodule
