// =============================================================================
// tb_verdict.sv : verdict unit test against a release and trailer model
// =============================================================================

module tb_verdict;

  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_FULL;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned SOURCES = NE + 1;
  localparam int unsigned LANES = CAPTURE_LANES;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned PHASE_CYCLE_LIMIT = 60000;
  localparam int unsigned TRAILER_W = 256;

  localparam int unsigned RELEASE_BOUND =
      jm_verdict_pkg::release_bound(CFG.num_ports, CFG.num_engines, CFG.ids_per_port);
  localparam int unsigned WATCHED_PORT = 0;
  localparam int unsigned PARTNER_PORT = WATCHED_PORT + LANES;
  localparam int unsigned ARRANGED = 2 * SOURCES;

  // Release rate of the drop phase, in hundredths of a packet per cycle
  localparam int unsigned LANE_RATE_TARGET = 190;
  localparam int unsigned RATE_WARMUP_CYCLES = 200;

  // The reset is driven from the initial block and starts with a falling
  // edge, because neither a declaration initializer nor a random start value
  // makes an edge for the asynchronous reset to see.
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================

  logic         [     NE-1:0] verdict_valid;
  logic         [     NE-1:0] verdict_ready;
  verdict_msg_t [     NE-1:0] verdict;
  logic                       error_valid;
  logic                       error_ready;
  verdict_msg_t               error;
  logic         [  LANES-1:0] capture_valid;
  logic         [  LANES-1:0] capture_ready;
  capture_req_t [  LANES-1:0] capture;
  logic         [  LANES-1:0] release_valid;
  logic         [  LANES-1:0] release_ready;
  release_t     [  LANES-1:0] release_req;

  logic         [SOURCES-1:0] source_valid;
  logic         [SOURCES-1:0] source_ready;
  verdict_msg_t [SOURCES-1:0] source_msg;

  jm_verdict #(
      .CFG(CFG)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict      (verdict),
      .error_valid  (error_valid),
      .error_ready  (error_ready),
      .error        (error),
      .capture_valid(capture_valid),
      .capture_ready(capture_ready),
      .capture      (capture),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_req  (release_req)
  );

  // Engines are sources 0 to NE-1, the error path is source NE
  assign verdict_valid = source_valid[NE-1:0];
  assign verdict       = source_msg[NE-1:0];
  assign error_valid   = source_valid[NE];
  assign error         = source_msg[NE];
  assign source_ready  = {error_ready, verdict_ready};

  // ===========================================================================
  // Model state
  // ===========================================================================

  // Packets are known by port and local ID while they are in the unit. The
  // kept and dropped queues hold local IDs in sequence order, and the
  // outstanding queue the packets of the port from the oldest one not yet
  // seen at an output. A local ID can return and be reused while an older
  // entry still names it, so entries carry the sequence number as well.
  typedef struct {
    int unsigned local_id;
    seq_t        seq;
  } waiting_t;

  verdict_msg_t     packet_of        [NP][IDS];
  bit               in_use           [NP][IDS];
  bit               taken            [NP][IDS];
  bit               delivered        [NP][IDS];
  int unsigned      free_ids         [NP][$];
  int unsigned      unsent           [NP][$];
  int unsigned      kept_order       [NP][$];
  int unsigned      dropped_order    [NP][$];
  waiting_t         outstanding      [NP][$];
  seq_t             next_seq         [NP];

  // Traffic of the running phase
  int unsigned      packets_left;
  int unsigned      generate_percent;
  int unsigned      keep_percent;
  int unsigned      error_percent;
  int unsigned      source_percent;
  int unsigned      capture_ready_percent;
  int unsigned      release_ready_percent;
  int unsigned      reorder_span;
  bit               newest_first;

  // Directed traffic: each source offers its own queue in order, and a
  // source with a stream port adds a packet of that port whenever it is free
  bit               directed;
  verdict_msg_t     directed_queue   [SOURCES][$];
  int               stream_port      [SOURCES];

  // Release wait of the watched packet in flowing cycles, counted as the
  // top-level checker counts it
  int unsigned      flowing;
  int unsigned      taken_at         [NP][IDS];
  int unsigned      watch_ids        [$];
  bit               watch_done;
  int unsigned      watch_wait;

  // Results
  int unsigned      errors;
  int unsigned      cycle;
  int unsigned      generated;
  int unsigned      kept_seen;
  int unsigned      kept_bank        [PROGRAM_BANKS];
  int unsigned      dropped_seen;
  int unsigned      both_release_lanes;
  int unsigned      rate_cycles;
  int unsigned      rate_releases;
  bit               rate_window;

  function automatic void fail(string message);
    errors++;
    $display("FAIL: %s (cycle %0d)", message, cycle);
  endfunction

  function automatic int unsigned in_flight();
    int unsigned count;
    count = 0;
    for (int unsigned port = 0; port < NP; port++) begin
      count += IDS - free_ids[port].size();
    end
    return count;
  endfunction

  function automatic void clear_model();
    for (int unsigned port = 0; port < NP; port++) begin
      free_ids[port].delete();
      unsent[port].delete();
      kept_order[port].delete();
      dropped_order[port].delete();
      outstanding[port].delete();
      next_seq[port] = '0;
      for (int unsigned local_id = 0; local_id < IDS; local_id++) begin
        in_use[port][local_id]    = 1'b0;
        taken[port][local_id]     = 1'b0;
        delivered[port][local_id] = 1'b0;
        free_ids[port].push_back(local_id);
      end
    end
  endfunction

  // ===========================================================================
  // Expected outputs
  // ===========================================================================

  function automatic ring_t expected_ring(verdict_msg_t message);
    if (message.verdict.ring_from_hash) return ring_t'(message.packet.parse.sym_hash % NR);
    return message.verdict.ring;
  endfunction

  function automatic len_t expected_captured(verdict_msg_t message);
    if (int'(message.verdict.snap_length) < int'(message.packet.length)) begin
      return message.verdict.snap_length;
    end
    return message.packet.length;
  endfunction

  // Trailer bits as the record layout gives them
  function automatic logic [TRAILER_W-1:0] expected_trailer(verdict_msg_t message);
    logic [TRAILER_W-1:0] bits;
    bits          = '0;
    bits[255:224] = message.globals[3];
    bits[223:192] = message.globals[2];
    bits[191:160] = message.globals[1];
    bits[159:128] = message.globals[0];
    bits[127:64]  = message.packet.mac_time;
    bits[63:40]   = message.packet.parse.flow_valid ? 24'(message.flow_index) : 24'hFF_FFFF;
    bits[39:26]   = message.packet.length;
    bits[25:12]   = expected_captured(message);
    bits[11:10]   = message.packet.id[PKT_ID_W-1-:PORT_W];
    bits[9]       = message.new_flow;
    bits[8]       = message.transient;
    bits[7]       = message.packet.parse.flow_valid;
    bits[6]       = message.verdict.explicit_verdict;
    bits[5:3]     = message.verdict.reason;
    bits[2]       = message.verdict.ring_from_hash;
    bits[1]       = message.bank;
    return bits;
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  function automatic verdict_msg_t new_packet(int unsigned port, int unsigned local_id);
    verdict_msg_t message;
    message                          = '0;
    message.packet.id                = pkt_id_t'((port << LOCAL_ID_W) | local_id);
    message.packet.seq               = next_seq[port];
    message.packet.length            = len_t'($urandom_range(60, CFG.max_frame_bytes));
    if ($urandom_range(0, 9) == 0) message.packet.length = len_t'($urandom_range(1, 63));
    message.packet.first_cell        = cell_t'($urandom);
    message.packet.cell_count        = CELL_IDX_W'($urandom_range(1, CFG.max_cells_per_packet));
    message.packet.mac_time          = {$urandom, $urandom};
    message.packet.arrival_time      = {$urandom, $urandom};
    message.packet.parse.flow_valid  = ($urandom_range(0, 3) != 0);
    message.packet.parse.sym_hash    = $urandom;
    message.packet.parse.table_hash  = $urandom;
    message.verdict.keep             = ($urandom_range(0, 99) < keep_percent);
    message.verdict.explicit_verdict = 1'($urandom);
    message.verdict.reason           = end_reason_e'($urandom_range(0, 4));
    message.verdict.ring_from_hash   = 1'($urandom);
    message.verdict.ring             = ring_t'($urandom);
    case ($urandom_range(0, 3))
      0:       message.verdict.snap_length = len_t'($urandom);
      1:       message.verdict.snap_length = message.packet.length;
      default: message.verdict.snap_length = len_t'($urandom_range(64, 2048));
    endcase
    message.flow_index = flow_index_t'($urandom);
    message.new_flow   = 1'($urandom);
    message.transient  = 1'($urandom);
    // The bank copies a random bit that the trailer does not hold, so the
    // random sequence of the release bound runs stays as it was
    message.bank       = message.packet.arrival_time[0];
    for (int unsigned index = 0; index < NUM_PACKET_GLOBALS; index++) begin
      message.globals[index] = $urandom;
    end
    return message;
  endfunction

  // A new packet of the port, next in sequence, under one of its free IDs
  function automatic int unsigned admit(int unsigned port, int unsigned pick);
    int unsigned local_id;
    local_id = free_ids[port][pick];
    free_ids[port].delete(pick);
    packet_of[port][local_id] = new_packet(port, local_id);
    in_use[port][local_id]    = 1'b1;
    taken[port][local_id]     = 1'b0;
    delivered[port][local_id] = 1'b0;
    outstanding[port].push_back('{local_id: local_id, seq: next_seq[port]});
    if (packet_of[port][local_id].verdict.keep) kept_order[port].push_back(local_id);
    else dropped_order[port].push_back(local_id);
    next_seq[port]++;
    generated++;
    return local_id;
  endfunction

  // New packets enter in sequence order while their port has a free ID
  function automatic void generate_packets();
    for (int unsigned port = 0; port < NP; port++) begin
      if (packets_left == 0 || free_ids[port].size() == 0) continue;
      if ($urandom_range(0, 99) >= generate_percent) continue;
      unsent[port].push_back(admit(port, $urandom_range(0, free_ids[port].size() - 1)));
      packets_left--;
    end
  endfunction

  // A verdict of a random port, out of sequence order within the span
  function automatic bit pick_verdict(output verdict_msg_t message);
    int unsigned ports[$];
    int unsigned port;
    int unsigned span;
    int unsigned pick;
    for (int unsigned index = 0; index < NP; index++) begin
      if (unsent[index].size() != 0) ports.push_back(index);
    end
    if (ports.size() == 0) return 1'b0;
    port = ports[$urandom_range(0, ports.size() - 1)];
    span = (unsent[port].size() < reorder_span) ? unsent[port].size() : reorder_span;
    pick = newest_first ? unsent[port].size() - 1 : $urandom_range(0, span - 1);
    message = packet_of[port][unsent[port][pick]];
    unsent[port].delete(pick);
    return 1'b1;
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================

  // An outstanding entry stands for a packet still in the unit
  function automatic bit waiting(int unsigned port, waiting_t entry);
    return in_use[port][entry.local_id] && !delivered[port][entry.local_id]
        && packet_of[port][entry.local_id].packet.seq == entry.seq;
  endfunction

  // Every earlier packet of the port must have given its verdict before a
  // packet leaves, and each packet leaves exactly once.
  function automatic bit leave(pkt_id_t id, string lane_name);
    int unsigned port;
    int unsigned local_id;
    port     = int'(id[PKT_ID_W-1-:PORT_W]);
    local_id = int'(id[LOCAL_ID_W-1:0]);
    if (port >= NP || !in_use[port][local_id] || delivered[port][local_id]) begin
      fail($sformatf("%s: packet %0h is not in the unit", lane_name, id));
      return 1'b0;
    end
    if (!taken[port][local_id]) begin
      fail($sformatf("%s: packet %0h leaves before its verdict", lane_name, id));
    end
    for (int unsigned index = 0; index < outstanding[port].size(); index++) begin
      waiting_t earlier;
      earlier = outstanding[port][index];
      if (earlier.local_id == local_id && earlier.seq == packet_of[port][local_id].packet.seq) break;
      if (waiting(port, earlier) && !taken[port][earlier.local_id]) begin
        fail($sformatf("%s: sequence %0d of port %0d leaves before the verdict of sequence %0d",
                       lane_name, packet_of[port][local_id].packet.seq, port, earlier.seq));
        break;
      end
    end
    delivered[port][local_id] = 1'b1;
    if (watch_ids.size() != 0 && port == WATCHED_PORT && local_id == watch_ids[$]) begin
      int unsigned last_in;
      last_in = 0;
      foreach (watch_ids[index]) begin
        if (taken_at[port][watch_ids[index]] > last_in) last_in = taken_at[port][watch_ids[index]];
      end
      watch_wait = flowing - last_in;
      watch_done = 1'b1;
    end
    while (outstanding[port].size() != 0 && !waiting(port, outstanding[port][0])) begin
      void'(outstanding[port].pop_front());
    end
    return 1'b1;
  endfunction

  function automatic void return_id(pkt_id_t id);
    int unsigned port;
    int unsigned local_id;
    port     = int'(id[PKT_ID_W-1-:PORT_W]);
    local_id = int'(id[LOCAL_ID_W-1:0]);
    in_use[port][local_id] = 1'b0;
    free_ids[port].push_back(local_id);
  endfunction

  function automatic void check_capture(int unsigned lane, capture_req_t item);
    int unsigned          port;
    int unsigned          local_id;
    verdict_msg_t         message;
    logic [TRAILER_W-1:0] trailer_bits;
    string                name;
    name = $sformatf("capture lane %0d", lane);
    if (!leave(item.id, name)) return;
    port     = int'(item.id[PKT_ID_W-1-:PORT_W]);
    local_id = int'(item.id[LOCAL_ID_W-1:0]);
    message  = packet_of[port][local_id];
    if (kept_order[port].size() == 0 || kept_order[port][0] != local_id) begin
      fail($sformatf("%s: kept sequence %0d of port %0d out of order", name,
                     message.packet.seq, port));
    end else begin
      void'(kept_order[port].pop_front());
    end
    if (!message.verdict.keep) fail($sformatf("%s: dropped packet %0h captured", name, item.id));
    if (item.first_cell !== message.packet.first_cell || item.cell_count !== message.packet.cell_count)
      fail($sformatf("%s: cells of %0h", name, item.id));
    if (item.ring !== expected_ring(message))
      fail($sformatf("%s: ring %0d of %0h, expected %0d", name, item.ring, item.id,
                     expected_ring(message)));
    if (item.captured_length !== expected_captured(message))
      fail($sformatf("%s: captured length %0d of %0h, expected %0d", name, item.captured_length,
                     item.id, expected_captured(message)));
    trailer_bits = TRAILER_W'(item.trailer);
    if (trailer_bits !== expected_trailer(message))
      fail($sformatf("%s: trailer of %0h is %h, expected %h", name, item.id, trailer_bits,
                     expected_trailer(message)));
    kept_seen++;
    kept_bank[message.bank]++;
    return_id(item.id);
  endfunction

  function automatic void check_release(int unsigned lane, release_t item);
    int unsigned  port;
    int unsigned  local_id;
    verdict_msg_t message;
    string        name;
    name = $sformatf("release lane %0d", lane);
    if (!leave(item.id, name)) return;
    port     = int'(item.id[PKT_ID_W-1-:PORT_W]);
    local_id = int'(item.id[LOCAL_ID_W-1:0]);
    message  = packet_of[port][local_id];
    if (dropped_order[port].size() == 0 || dropped_order[port][0] != local_id) begin
      fail($sformatf("%s: dropped sequence %0d of port %0d out of order", name,
                     message.packet.seq, port));
    end else begin
      void'(dropped_order[port].pop_front());
    end
    if (message.verdict.keep) fail($sformatf("%s: kept packet %0h released", name, item.id));
    if (item.first_cell !== message.packet.first_cell || item.cell_count !== message.packet.cell_count)
      fail($sformatf("%s: cells of %0h", name, item.id));
    dropped_seen++;
    return_id(item.id);
  endfunction

  // ===========================================================================
  // Clocked testbench
  // ===========================================================================

  // Handshakes are sampled at the edge with the values before it, and the
  // next inputs are driven with nonblocking assignments.
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end

    if (!rst_n) begin
      clear_model();
      source_valid  <= '0;
      capture_ready <= '0;
      release_ready <= '0;
    end else begin
      logic [SOURCES-1:0] busy;
      int unsigned        releases;

      if ((&capture_ready) && (&release_ready)) flowing++;

      // Outputs of the last cycle
      releases = 0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (capture_valid[lane] && capture_ready[lane]) check_capture(lane, capture[lane]);
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (release_valid[lane] && release_ready[lane]) begin
          check_release(lane, release_req[lane]);
          releases++;
        end
      end
      if (releases == LANES) both_release_lanes++;
      if (rate_window) begin
        rate_cycles++;
        rate_releases += releases;
      end

      // Verdicts taken
      busy = source_valid;
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (source_valid[index] && source_ready[index]) begin
          int unsigned port;
          int unsigned local_id;
          port     = int'(source_msg[index].packet.id[PKT_ID_W-1-:PORT_W]);
          local_id = int'(source_msg[index].packet.id[LOCAL_ID_W-1:0]);
          taken[port][local_id]    = 1'b1;
          taken_at[port][local_id] = flowing;
          busy[index]              = 1'b0;
        end
      end

      generate_packets();

      // Next verdicts, the error path taking its share
      for (int unsigned index = 0; index < SOURCES; index++) begin
        verdict_msg_t message;
        int unsigned  percent;
        percent = (index == NE) ? error_percent : source_percent;
        if (busy[index]) continue;
        if (directed) begin
          if (directed_queue[index].size() == 0 && stream_port[index] >= 0
              && free_ids[stream_port[index]].size() != 0) begin
            directed_queue[index].push_back(
                packet_of[stream_port[index]][admit(stream_port[index], 0)]);
          end
          if (directed_queue[index].size() != 0) begin
            source_msg[index] <= directed_queue[index].pop_front();
            busy[index] = 1'b1;
          end
          continue;
        end
        if ($urandom_range(0, 99) >= percent) continue;
        if (pick_verdict(message)) begin
          source_msg[index] <= message;
          busy[index] = 1'b1;
        end
      end
      source_valid <= busy;

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        capture_ready[lane] <= ($urandom_range(0, 99) < capture_ready_percent);
        release_ready[lane] <= ($urandom_range(0, 99) < release_ready_percent);
      end
    end
  end

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic set_traffic(int unsigned packets, int unsigned generate_chance,
                             int unsigned keep_chance, int unsigned error_chance,
                             int unsigned source_chance, int unsigned capture_chance,
                             int unsigned release_chance, int unsigned span, bit newest);
    packets_left          = packets;
    generate_percent      = generate_chance;
    keep_percent          = keep_chance;
    error_percent         = error_chance;
    source_percent        = source_chance;
    capture_ready_percent = capture_chance;
    release_ready_percent = release_chance;
    reorder_span          = span;
    newest_first          = newest;
  endtask

  // Waits until every packet of the phase has left and its ID is back
  task automatic drain(string phase);
    int unsigned start;
    start = cycle;
    while (packets_left != 0 || in_flight() != 0) begin
      @(posedge clk);
      if (cycle - start > PHASE_CYCLE_LIMIT) begin
        fail($sformatf("%s: %0d packets still in the unit", phase, in_flight()));
        return;
      end
    end
    repeat (20) @(posedge clk);
    for (int unsigned port = 0; port < NP; port++) begin
      if (kept_order[port].size() != 0 || dropped_order[port].size() != 0)
        fail($sformatf("%s: port %0d has packets that never left", phase, port));
      if (free_ids[port].size() != IDS)
        fail($sformatf("%s: port %0d has %0d IDs back of %0d", phase, port,
                       free_ids[port].size(), IDS));
    end
    if (capture_valid != '0 || release_valid != '0)
      fail($sformatf("%s: output valid with the unit empty", phase));
    $display("%s: %0d packets, %0d kept, %0d dropped", phase, generated, kept_seen, dropped_seen);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    #2 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    if (capture_valid != '0 || release_valid != '0 || verdict_ready != '0 || error_ready)
      fail("outputs or ready asserted in reset");
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Worst case of the release bound
  // The watched port's whole window is in, and the partner port of its lane
  // keeps a kept packet at its queue head throughout, so every release of
  // the watched port can wait one cycle for the partner. The watched
  // packet is the newest of the window. The oldest verdict is handed in
  // last, to the skid entry of the error source behind another verdict of
  // the port, while every engine source holds two more of the port ahead
  // of it in the round robin, so it waits for two rounds of the port's
  // arbiter before the table can release anything.
  task automatic release_bound();
    int unsigned backlog[$];
    int unsigned partner[$];
    int unsigned start;

    set_traffic(0, 0, 100, 0, 0, 100, 100, 1, 1'b0);
    watch_ids.delete();
    watch_done = 1'b0;
    // One packet of the watched port leaves first, so that the lane's
    // arbiter favours the partner port when both heads arrive together
    @(negedge clk);
    directed_queue[NE].push_back(packet_of[WATCHED_PORT][admit(WATCHED_PORT, 0)]);
    directed = 1'b1;
    while (kept_seen == 0) @(posedge clk);
    @(negedge clk);
    for (int unsigned index = 0; index < IDS; index++) begin
      partner.push_back(admit(PARTNER_PORT, 0));
      backlog.push_back(admit(WATCHED_PORT, 0));
    end

    // Both windows fill except for their oldest packets. The watched port's
    // verdicts come from the error source alone, so its arbiter turns back
    // to the first engine.
    for (int unsigned index = 1; index < IDS; index++) begin
      directed_queue[NE-1].push_back(packet_of[PARTNER_PORT][partner[index]]);
      if (index < IDS - ARRANGED || index == IDS - 1) begin
        directed_queue[NE].push_back(packet_of[WATCHED_PORT][backlog[index]]);
      end
    end
    start = cycle;
    while (directed_queue[NE-1].size() != 0 || directed_queue[NE].size() != 0
           || source_valid != '0) begin
      @(posedge clk);
      if (cycle - start > PHASE_CYCLE_LIMIT) begin
        fail("release bound: windows not filled");
        return;
      end
    end
    repeat (20) @(posedge clk);
    if (kept_seen != 1) fail("release bound: a packet left before its older verdicts were in");

    // Arrangement, all offered in one cycle
    @(negedge clk);
    for (int unsigned index = 0; index < NE; index++) begin
      directed_queue[index].push_back(packet_of[WATCHED_PORT][backlog[IDS-ARRANGED+2*index]]);
      directed_queue[index].push_back(packet_of[WATCHED_PORT][backlog[IDS-ARRANGED+2*index+1]]);
    end
    directed_queue[NE].push_back(packet_of[WATCHED_PORT][backlog[IDS-2]]);
    directed_queue[NE].push_back(packet_of[WATCHED_PORT][backlog[0]]);
    directed_queue[NE-1].push_back(packet_of[PARTNER_PORT][partner[0]]);
    stream_port[NE-1] = PARTNER_PORT;
    foreach (backlog[index]) watch_ids.push_back(backlog[index]);

    start = cycle;
    while (!watch_done) begin
      @(posedge clk);
      if (cycle - start > PHASE_CYCLE_LIMIT) begin
        fail("release bound: watched packet never left");
        return;
      end
    end
    stream_port[NE-1] = -1;
    $display("release bound: watched packet left %0d flowing cycles after its verdicts were in, bound %0d",
             watch_wait, RELEASE_BOUND);
    if (watch_wait > RELEASE_BOUND) begin
      fail($sformatf("release bound: wait of %0d cycles past the bound of %0d", watch_wait,
                     RELEASE_BOUND));
    end
    drain("release bound");
    directed = 1'b0;
  endtask

  initial begin
    errors        = 0;
    cycle         = 0;
    generated     = 0;
    kept_seen     = 0;
    dropped_seen  = 0;
    rate_window   = 1'b0;
    rate_cycles   = 0;
    rate_releases = 0;
    both_release_lanes = 0;
    directed      = 1'b0;
    flowing       = 0;
    watch_done    = 1'b0;
    watch_wait    = 0;
    for (int unsigned index = 0; index < SOURCES; index++) stream_port[index] = -1;
    source_valid  = '0;
    source_msg    = '0;
    capture_ready = '0;
    release_ready = '0;
    set_traffic(0, 0, 0, 0, 0, 0, 0, 1, 1'b0);
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

`ifdef TB_RELEASE_BOUND
    release_bound();
`else
    // Mixed verdicts, random order and back-pressure everywhere
    set_traffic(6000, 60, 50, 20, 70, 60, 60, 24, 1'b0);
    drain("mixed");

    // The whole window of a port in use, newest verdict first
    set_traffic(3000, 90, 50, 30, 90, 50, 50, 1, 1'b1);
    drain("window");

    // Kept only under heavy capture back-pressure
    set_traffic(3000, 70, 100, 20, 80, 15, 50, 8, 1'b0);
    drain("kept");

    // Dropped only at full rate: two released packets per cycle
    set_traffic(8000, 100, 0, 100, 100, 100, 100, 4, 1'b0);
    repeat (RATE_WARMUP_CYCLES) @(posedge clk);
    rate_window = 1'b1;
    wait (packets_left == 0);
    rate_window = 1'b0;
    drain("dropped");
    if (rate_cycles == 0 || rate_releases * 100 < LANE_RATE_TARGET * rate_cycles)
      fail($sformatf("drop rate %0d packets in %0d cycles, below %0d.%02d per cycle",
                     rate_releases, rate_cycles, LANE_RATE_TARGET / 100, LANE_RATE_TARGET % 100));
    $display("dropped: %0d packets in %0d cycles", rate_releases, rate_cycles);

    // Reset under traffic, then traffic again from sequence 0
    set_traffic(4000, 80, 50, 20, 80, 60, 60, 16, 1'b0);
    repeat ($urandom_range(300, 900)) @(posedge clk);
    if (in_flight() == 0) fail("no packet in the unit at the reset");
    apply_reset(3);
    set_traffic(3000, 70, 50, 20, 70, 50, 50, 16, 1'b0);
    drain("after reset");

    if (both_release_lanes == 0) fail("no cycle with both release lanes taken");
    if (kept_bank[0] == 0 || kept_bank[1] == 0)
      fail($sformatf("captures of bank 0 %0d, of bank 1 %0d", kept_bank[0], kept_bank[1]));
`endif
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
