// =============================================================================
// tb_dispatch.sv : hand-off, fill-error drain and counters of dispatch
// =============================================================================

module tb_dispatch;

  import jm_pkg::*;

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned IDS_PER_PORT = CFG.ids_per_port;
  localparam int unsigned SEED = 32'h5D17_0001;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned RATE_CYCLES = 2000;
  localparam int unsigned LIST_LENGTH = 6;

  // Packet IDs are reused, so the packets waiting at once stay below their
  // number at the proof size
  localparam int unsigned ALL_IDS = NP * IDS_PER_PORT;
  localparam int unsigned FLOW_LINES = (ALL_IDS >= 256) ? 3 : 1;
  localparam int unsigned FLOW_LENGTH = (ALL_IDS >= 256) ? LIST_LENGTH : 4;
  localparam int unsigned FLOW_PACKETS = 6 * NS * FLOW_LINES * FLOW_LENGTH;

  // Packets of one port spread over every slice, so that the slices write
  // and read one bank of the record store together
  localparam int unsigned STORE_PORT = 0;
  localparam int unsigned STORE_PACKETS = (ALL_IDS >= 256) ? 96 : IDS_PER_PORT / 2;

  // 4 x 100 Gb/s of 64-byte frames is 4 x 148.8 Mpps, or 1.24 packets a
  // cycle at 480 MHz. Hand-off must keep up with it.
  localparam real LINE_RATE = 1.24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  block_cfg_t              cfg;
  logic           [NS-1:0] lookup_valid;
  logic           [NS-1:0] lookup_ready;
  lookup_resp_t   [NS-1:0] lookup;
  logic           [NS-1:0] line_event_valid;
  logic           [NS-1:0] line_event_ready;
  line_event_t    [NS-1:0] line_event;
  logic           [NP-1:0] bypass_valid;
  logic           [NP-1:0] bypass_ready;
  pkt_t           [NP-1:0] bypass;
  logic           [NS-1:0] context_req_valid;
  logic           [NS-1:0] context_req_ready;
  context_req_t   [NS-1:0] context_req;
  logic           [NS-1:0] context_resp_valid;
  context_resp_t  [NS-1:0] context_resp;
  logic           [NS-1:0] context_write_valid;
  logic           [NS-1:0] context_write_ready;
  context_write_t [NS-1:0] context_write;
  logic           [NE-1:0] handoff_valid;
  logic           [NE-1:0] handoff_ready;
  handoff_t       [NE-1:0] handoff;
  logic           [NE-1:0] retire_valid;
  logic           [NE-1:0] retire_ready;
  retire_t        [NE-1:0] retire;
  logic                    error_valid;
  logic                    error_ready;
  verdict_msg_t            error;
  stat_count_t             stat_fill_error;
  stat_count_t             stat_no_flow;

  jm_dispatch #(
      .CFG(CFG)
  ) u_dut (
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
  // Random numbers and failures
  // ===========================================================================

  int unsigned random_state = SEED;
  longint      cycle = 0;

  function automatic int unsigned below(input int unsigned limit);
    random_state = random_state * 32'd1664525 + 32'd1013904223;
    return (random_state >> 8) % limit;
  endfunction

  task automatic fail(input string text);
    $display("FAIL: %s (cycle %0d)", text, cycle);
    $fatal(1, "FAIL: %s", text);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog: the test did not finish");
  end

  // ===========================================================================
  // Packets
  // ===========================================================================

  int unsigned next_local[NP];

  function automatic pkt_t make_packet(input int unsigned port);
    pkt_t packet;
    packet = '0;
    packet.id = pkt_id_t'((port << LOCAL_ID_W) | (next_local[port] % IDS_PER_PORT));
    packet.seq = seq_t'(next_local[port]);
    packet.length = len_t'(60 + below(1400));
    packet.first_cell = cell_t'(below(1 << CELL_W));
    packet.mac_time = time_t'(below(1 << 30));
    packet.arrival_time = time_t'(cycle);
    packet.parse.flow_class = '0;
    next_local[port]++;
    return packet;
  endfunction

  // ===========================================================================
  // Bypass ports
  // ===========================================================================

  // A port offers its next packet and holds it until it is taken
  int unsigned bypass_percent = 0;
  pkt_t        bypass_queue           [      NP] [$];
  pkt_t        outstanding            [pkt_id_t];
  int unsigned bypass_taken = 0;
  int unsigned bypass_taken_cycle = 0;
  int unsigned no_flow_counted = 0;
  int unsigned no_flow_expected = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      bypass_valid <= '0;
      bypass       <= '0;
    end else begin
      for (int port = 0; port < NP; port++) begin
        if (bypass_valid[port] && bypass_ready[port]) begin
          outstanding[bypass[port].id] = bypass[port];
          bypass_taken++;
        end
        if (!bypass_valid[port] || bypass_ready[port]) begin
          if ((bypass_queue[port].size() == 0) && (below(100) < bypass_percent)) begin
            bypass_queue[port].push_back(make_packet(port));
          end
          bypass_valid[port] <= (bypass_queue[port].size() != 0);
          if (bypass_queue[port].size() != 0) begin
            bypass[port] <= bypass_queue[port].pop_front();
          end
        end
      end
    end
  end

  // The counter reports the hand-offs of the cycle before
  always @(posedge clk) begin
    if (rst_n) begin
      if (stat_no_flow != stat_count_t'(bypass_taken_cycle)) begin
        fail($sformatf(
             "no_flow count %0d for %0d bypass packets taken", stat_no_flow, bypass_taken_cycle));
      end
      no_flow_counted += stat_no_flow;
      bypass_taken_cycle = $countones(bypass_valid & bypass_ready);
      no_flow_expected += bypass_taken_cycle;
    end else begin
      bypass_taken_cycle = 0;
    end
  end

  // ===========================================================================
  // Engines
  // ===========================================================================

  int unsigned          handoff_percent = 100;
  pkt_t                 flow_packet           [pkt_id_t];
  int unsigned          handoffs = 0;
  int unsigned          flow_handoffs = 0;
  logic                 line_held             [line_t];
  pkt_id_t              flow_order            [line_t] [$];
  retire_t              retire_queue          [    NE] [$];
  int unsigned          retire_delay          [    NE] [$];
  int unsigned          retires = 0;
  int unsigned          retire_writes = 0;
  int unsigned          retire_serial = 0;
  context_resp_t        context_given         [line_t] [$];
  context_write_t       write_expected        [line_t] [$];
  logic        [NE-1:0] was_stalled = '0;
  handoff_t    [NE-1:0] stalled_handoff;

  always @(posedge clk) begin
    if (!rst_n) begin
      handoff_ready <= '0;
      was_stalled   <= '0;
    end else begin
      for (int engine = 0; engine < NE; engine++) begin
        if (was_stalled[engine] && (!handoff_valid[engine] || (handoff[engine] != stalled_handoff[engine]))) begin
          fail($sformatf("engine %0d hand-off changed before it was taken", engine));
        end
        if (handoff_valid[engine] && handoff_ready[engine]) begin
          handoffs++;
          if (handoff[engine].has_flow) begin
            line_t line;
            line = handoff[engine].line;
            flow_handoffs++;
            if (line_held.exists(line)) fail($sformatf("line %0h handed to a second thread", line));
            if ((flow_order[line].size() == 0)
                || (flow_order[line][0] != handoff[engine].packet.id)) begin
              fail($sformatf(
                   "packet %0h of line %0h handed off out of arrival order",
                   handoff[engine].packet.id,
                   line
                   ));
            end
            void'(flow_order[line].pop_front());
            if (!flow_packet.exists(handoff[engine].packet.id)
                || (flow_packet[handoff[engine].packet.id] != handoff[engine].packet)) begin
              fail($sformatf("flow packet %0h handed off with other contents",
                             handoff[engine].packet.id));
            end
            flow_packet.delete(handoff[engine].packet.id);
            if ((context_given[line].size() == 0)
                || (handoff[engine].flow != context_given[line][0])) begin
              fail($sformatf("packet %0h of line %0h handed off with another context",
                             handoff[engine].packet.id, line));
            end
            if (context_given[line].size() != 0) void'(context_given[line].pop_front());
            line_held[line] = 1'b1;

            // The retirement writes a program number and F0 of its own
            begin
              retire_t retirement;
              retirement                = '0;
              retirement.has_flow       = 1'b1;
              retirement.line           = line;
              retirement.last_seen      = handoff[engine].packet.arrival_time;
              retirement.program_number = program_t'(retire_serial % 15 + 1);
              retirement.ctx.regs[0]    = reg_t'(retire_serial);
              retire_serial++;
              retire_queue[engine].push_back(retirement);
              write_expected[line].push_back('{
                  line: line,
                  release_only: 1'b0,
                  last_seen: retirement.last_seen,
                  program_number: retirement.program_number,
                  ctx: retirement.ctx
              });
            end
            retire_delay[engine].push_back(8 + below(40));
          end else begin
            if (!outstanding.exists(handoff[engine].packet.id)) begin
              fail($sformatf("packet %0h handed off but not offered", handoff[engine].packet.id));
            end
            if (outstanding[handoff[engine].packet.id] != handoff[engine].packet) begin
              fail($sformatf("packet %0h handed off with other contents", handoff[engine].packet.id
                   ));
            end
            outstanding.delete(handoff[engine].packet.id);
          end
        end
        was_stalled[engine]     <= handoff_valid[engine] && !handoff_ready[engine];
        stalled_handoff[engine] <= handoff[engine];
        handoff_ready[engine]   <= (below(100) < handoff_percent);
      end
    end
  end

  // ===========================================================================
  // Slices: lookups, line events and contexts
  // ===========================================================================

  lookup_resp_t lookup_queue          [NS][$];
  line_event_t  event_queue           [NS][$];
  logic         event_together = 1'b0;
  int unsigned  lookups_held = 0;

  always @(posedge clk) begin
    if (rst_n) lookups_held += $countones(lookup_valid & ~lookup_ready);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid     <= '0;
      lookup           <= '0;
      line_event_valid <= '0;
      line_event       <= '0;
    end else begin
      for (int slice = 0; slice < NS; slice++) begin
        if (!lookup_valid[slice] || lookup_ready[slice]) begin
          lookup_valid[slice] <= (lookup_queue[slice].size() != 0);
          if (lookup_queue[slice].size() != 0) lookup[slice] <= lookup_queue[slice].pop_front();
        end
      end

      // Fill errors of every slice are released in one cycle
      if (line_event_valid == '0) begin
        logic all_ready;
        all_ready = 1'b1;
        for (int slice = 0; slice < NS; slice++) begin
          all_ready &= (event_queue[slice].size() != 0);
        end
        if (event_together && all_ready) begin
          for (int slice = 0; slice < NS; slice++) begin
            line_event_valid[slice] <= 1'b1;
            line_event[slice]       <= event_queue[slice].pop_front();
          end
        end
      end else begin
        for (int slice = 0; slice < NS; slice++) begin
          if (line_event_ready[slice]) line_event_valid[slice] <= 1'b0;
        end
      end
    end
  end

  // Contexts come back in order a few cycles after their request, each with
  // a program number and F0 of its own
  context_req_t context_pending[NS][$];
  int unsigned release_writes = 0;
  int unsigned context_serial = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      context_req_ready   <= '0;
      context_resp_valid  <= '0;
      context_write_ready <= '0;
    end else begin
      for (int slice = 0; slice < NS; slice++) begin
        if (context_req_valid[slice] && context_req_ready[slice]) begin
          context_pending[slice].push_back(context_req[slice]);
        end
        context_resp_valid[slice] <= 1'b0;
        if ((context_pending[slice].size() != 0) && (below(4) == 0)) begin
          context_resp_t response;
          response                = '0;
          response.program_number = program_t'(context_serial % 15 + 1);
          response.ctx.regs[0]    = reg_t'(context_serial);
          context_serial++;
          context_resp_valid[slice] <= 1'b1;
          context_resp[slice]       <= response;
          context_given[context_pending[slice][0].line].push_back(response);
          void'(context_pending[slice].pop_front());
        end
        if (context_write_valid[slice] && context_write_ready[slice]) begin
          if (context_write[slice].release_only) begin
            release_writes++;
          end else begin
            line_t line;
            line = context_write[slice].line;
            retire_writes++;
            if ((write_expected[line].size() == 0)
                || (context_write[slice] != write_expected[line][0])) begin
              fail($sformatf("context write of line %0h differs from its retirement", line));
            end else begin
              void'(write_expected[line].pop_front());
            end
          end
        end
        context_req_ready[slice]   <= 1'b1;
        context_write_ready[slice] <= (below(100) < 70);
      end
    end
  end

  // Threads retire their flows after a while, one at a time per engine
  always @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= '0;
      retire       <= '0;
    end else begin
      for (int engine = 0; engine < NE; engine++) begin
        if (retire_valid[engine] && retire_ready[engine]) begin
          line_held.delete(retire[engine].line);
          retires++;
        end
        if (!retire_valid[engine] || retire_ready[engine]) begin
          retire_valid[engine] <= 1'b0;
          if ((retire_queue[engine].size() != 0) && (retire_delay[engine][0] == 0)) begin
            retire_valid[engine] <= 1'b1;
            retire[engine]       <= retire_queue[engine].pop_front();
            void'(retire_delay[engine].pop_front());
          end
        end
        if ((retire_delay[engine].size() != 0) && (retire_delay[engine][0] != 0)) begin
          retire_delay[engine][0]--;
        end
      end
    end
  end

  // ===========================================================================
  // Error verdicts
  // ===========================================================================

  pkt_t        error_expected          [pkt_id_t];
  int unsigned errors_seen = 0;
  int unsigned fill_errors_counted = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      error_ready <= 1'b0;
    end else begin
      if (error_valid && error_ready) begin
        if (!error_expected.exists(error.packet.id)) begin
          fail($sformatf(
               "error verdict for packet %0h not waiting on a failed line", error.packet.id));
        end
        if ((error.packet != error_expected[error.packet.id])
            || (error.verdict.reason != END_FILL) || error.verdict.keep) begin
          fail($sformatf("error verdict of packet %0h differs", error.packet.id));
        end
        error_expected.delete(error.packet.id);
        errors_seen++;
      end
      fill_errors_counted += stat_fill_error;
      error_ready <= (below(100) < 60);
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  initial begin
    int unsigned handoffs_before;
    real         rate;

    cfg = '0;
    for (int port = 0; port < NP; port++) next_local[port] = 0;
    wait_cycles(4);
    rst_n <= 1'b1;

    // The line state walk runs after reset
    wait_cycles(CFG.sets_per_slice * CFG.lines_per_set + 8);

    // Random bypass traffic under hand-off back-pressure
    bypass_percent  = 40;
    handoff_percent = 55;
    wait_cycles(RANDOM_CYCLES);
    bypass_percent  = 0;
    handoff_percent = 100;
    wait_cycles(200);
    if (outstanding.size() != 0)
      fail($sformatf("%0d bypass packets never handed off", outstanding.size()));

    // Hand-off rate with every port offering and every engine taking
    bypass_percent  = 100;
    handoffs_before = handoffs;
    wait_cycles(RATE_CYCLES);
    rate           = real'(handoffs - handoffs_before) / real'(RATE_CYCLES);
    bypass_percent = 0;
    wait_cycles(200);
    $display("hand-off rate with all ports offering: %.2f packets a cycle", rate);
    if ((NP >= 4) && (NE >= 4) && (rate < LINE_RATE)) begin
      fail($sformatf("hand-off rate %.2f below %.2f", rate, LINE_RATE));
    end
    if (outstanding.size() != 0) fail("bypass packets left after the rate run");

    // Waiting lists of every slice fail in the same cycle
    for (int round = 0; round < 8; round++) begin
      for (int slice = 0; slice < NS; slice++) begin
        line_t line;
        line = '0;
        if (NS > 1) line[WAY_W+SET_W+:SLICE_W] = SLICE_W'(slice);
        line[WAY_W+:SET_W] = SET_W'(below(CFG.sets_per_slice));
        line[WAY_W-1:0]    = WAY_W'(below(CFG.lines_per_set));
        for (int n = 0; n < LIST_LENGTH; n++) begin
          lookup_resp_t arrival;
          arrival.packet                    = make_packet(below(NP));
          arrival.line                      = line;
          arrival.line_valid                = 1'b0;
          error_expected[arrival.packet.id] = arrival.packet;
          lookup_queue[slice].push_back(arrival);
        end
        event_queue[slice].push_back('{line: line, kind: LINE_FILL_ERROR});
      end
      wait_cycles(LIST_LENGTH * 4 + 20);
      event_together = 1'b1;
      wait_cycles(2);
      event_together = 1'b0;
      wait_cycles(LIST_LENGTH * NS * 12 + 100);
    end
    wait_cycles(500);
    if (error_expected.size() != 0) begin
      fail($sformatf("%0d packets on failed lines got no error verdict", error_expected.size()));
    end

    // Packets of a flow run one at a time, in arrival order
    for (int round = 0; round < 6; round++) begin
      for (int slice = 0; slice < NS; slice++) begin
        for (int flow = 0; flow < FLOW_LINES; flow ++) begin
          line_t line;
          line = '0;
          if (NS > 1) line[WAY_W+SET_W+:SLICE_W] = SLICE_W'(slice);
          line[WAY_W+:SET_W] = SET_W'(flow % CFG.sets_per_slice);
          line[WAY_W-1:0]    = WAY_W'(round % CFG.lines_per_set);
          for (int n = 0; n < FLOW_LENGTH; n++) begin
            lookup_resp_t arrival;
            arrival.packet     = make_packet(below(NP));
            arrival.line       = line;
            arrival.line_valid = 1'b1;
            flow_order[line].push_back(arrival.packet.id);
            flow_packet[arrival.packet.id] = arrival.packet;
            lookup_queue[slice].push_back(arrival);
          end
        end
      end
      bypass_percent  = (ALL_IDS >= 256) ? 30 : 0;
      handoff_percent = 70;
      wait_cycles(LIST_LENGTH * 80);
      bypass_percent  = 0;
      handoff_percent = 100;
      wait_cycles(400);
    end
    for (int waited = 0; (waited < 20000) && (flow_handoffs < FLOW_PACKETS); waited++) begin
      @(posedge clk);
    end
    wait_cycles(200);
    if (flow_handoffs != FLOW_PACKETS) begin
      fail($sformatf("%0d of %0d flow packets handed off", flow_handoffs, FLOW_PACKETS));
    end
    if ((retires != flow_handoffs) || (retire_writes != retires) || (line_held.size() != 0)) begin
      fail($sformatf(
           "%0d retirements and %0d context writes for %0d flow hand-offs",
           retires,
           retire_writes,
           flow_handoffs
           ));
    end
    if (outstanding.size() != 0) fail("bypass packets left after the flow run");

    // Every slice takes packets of one port at once, each on a line of its
    // own, under hand-off back-pressure
    begin
      int unsigned held_before;
      int          started;
      held_before     = lookups_held;
      handoff_percent = 70;
      for (int n = 0; n < STORE_PACKETS; n++) begin
        for (int slice = 0; slice < NS; slice++) begin
          lookup_resp_t arrival;
          line_t        line;
          line = '0;
          if (NS > 1) line[WAY_W+SET_W+:SLICE_W] = SLICE_W'(slice);
          line[WAY_W+:SET_W] = SET_W'(n % CFG.sets_per_slice);
          line[WAY_W-1:0]    = WAY_W'((n / CFG.sets_per_slice) % CFG.lines_per_set);
          arrival.packet     = make_packet(STORE_PORT);
          arrival.line       = line;
          arrival.line_valid = 1'b1;
          flow_order[line].push_back(arrival.packet.id);
          flow_packet[arrival.packet.id] = arrival.packet;
          lookup_queue[slice].push_back(arrival);
        end
      end
      started = int'(cycle);
      for (int waited = 0;
           (waited < 20000) && (flow_handoffs < FLOW_PACKETS + NS * STORE_PACKETS);
           waited++) begin
        @(posedge clk);
      end
      handoff_percent = 100;
      started = int'(cycle) - started;
      for (int waited = 0; (waited < 20000) && (retires < flow_handoffs); waited++) begin
        @(posedge clk);
      end
      wait_cycles(200);
      if ((flow_handoffs != FLOW_PACKETS + NS * STORE_PACKETS) || (flow_packet.size() != 0)) begin
        fail($sformatf("%0d of %0d packets of one port handed off",
                       flow_handoffs - FLOW_PACKETS, NS * STORE_PACKETS));
      end
      if ((retires != flow_handoffs) || (retire_writes != retires) || (line_held.size() != 0)) begin
        fail($sformatf("%0d retirements and %0d context writes for %0d flow hand-offs",
                       retires, retire_writes, flow_handoffs));
      end
      $display("%0d packets of one port over %0d slices in %0d cycles, lookups held %0d cycles",
               NS * STORE_PACKETS, NS, started, lookups_held - held_before);
    end

    // Counters
    if (no_flow_counted != no_flow_expected) begin
      fail($sformatf(
           "no_flow counted %0d, %0d bypass packets taken", no_flow_counted, no_flow_expected));
    end
    if (fill_errors_counted != errors_seen) begin
      fail($sformatf(
           "fill_error_verdict counted %0d for %0d error verdicts", fill_errors_counted, errors_seen
           ));
    end
    if (release_writes != errors_seen) begin
      fail($sformatf("%0d release-only writes for %0d error verdicts", release_writes, errors_seen
           ));
    end
    if ((bypass_taken == 0) || (errors_seen != 8 * NS * LIST_LENGTH)) begin
      fail($sformatf("bypass %0d, errors %0d", bypass_taken, errors_seen));
    end
    $display("bypass packets %0d, hand-offs %0d, flow hand-offs %0d, error verdicts %0d",
             bypass_taken, handoffs, flow_handoffs, errors_seen);
    $display("PASS");
    $finish;
  end

endmodule
