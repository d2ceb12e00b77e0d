// =============================================================================
// jm_tb_tests.svh : top-level tests
// =============================================================================

class jm_tests;
  jm_env env;
  string cases_dir = "dv/tests/cases";
  string programs_dir = "dv/programs";

  function new(jm_env env);
    this.env = env;
    void'($value$plusargs("CASES=%s", cases_dir));
    void'($value$plusargs("PROGRAMS=%s", programs_dir));
  endfunction

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------

  function bit read_case(string name, ref jm_pcap_frame frames[$]);
    return jm_pcap::read({cases_dir, "/", name}, frames);
  endfunction

  task load_program_named(string name, output jm_program prog);
    env.load_program_file({programs_dir, "/", name, ".hex"}, prog);
  endtask

  // Reset and frozen time. The clear of a 64K table takes 131K cycles, so most
  // tests start from zeroed flow memory instead, which leaves the table in the
  // state a clear would; smoke, reset_mid_frame, aging and insert_curve clear
  // random memory.
  task bring_up(bit clear = 0, int unsigned table_log2 = 16);
    env.wait_reset_done();
    env.set_time(env.block_time);
    if (clear || $test$plusargs("CLEAR")) begin
      env.table_clear(table_log2);
    end else begin
      env.memory.garbage = 0;
      env.table_log2 = table_log2;
      env.model.table_model.size_log2 = table_log2;
      env.memory.regions.push_back('{base: TABLE_BASE, size: (64'd1 << table_log2) * 128, name: "flow table"});
      env.csr.write64(CSR_TABLE_BASE_LO, TABLE_BASE);
      env.csr.write_ok(CSR_TABLE_SIZE, table_log2);
    end
  endtask

  // Enable with idle ports and absorb the resynchronization frame
  task go();
    env.set_enable(1);
    env.resync_ports();
  endtask

  // One input file round robin over the ports
  task send_case(jm_pcap_frame frames[$], int ports = 4, int max_gap = 4);
    foreach (frames[i]) void'(env.send(i % ports, frames[i].data, i, $urandom_range(max_gap)));
  endtask

  // ---------------------------------------------------------------------------
  // smoke
  // ---------------------------------------------------------------------------

  task smoke();
    logic [31:0]  value;
    logic [31:0]  later;
    logic [1:0]   response;
    jm_program    prog = new("keep-all");
    jm_pcap_frame frames[$];
    search_key_t  zero = '0;
    logic [15:0]  former[2] = '{CSR_FORMER_BUDGET, CSR_FORMER_CLASS};

    env.wait_reset_done();

    // Reset values
    env.csr.read_ok(CSR_ID, value);
    jm_report::check(value == JM_ID_VALUE, $sformatf("ID reads %08h", value));
    env.csr.read_ok(CSR_CTRL, value);
    jm_report::check(value == 0, $sformatf("CTRL reads %08h after reset", value));
    env.csr.read_ok(CSR_STATUS, value);
    jm_report::check(value == 1, $sformatf("STATUS reads %08h after reset", value));
    env.csr.read_ok(CSR_TABLE_SIZE, value);
    jm_report::check(value == 32'h10, $sformatf("TABLE_SIZE reads %08h after reset", value));
    env.csr.read_ok(CSR_IRQ_STATUS, value);
    jm_report::check(value == 0, $sformatf("IRQ_STATUS reads %08h after reset", value));
    env.csr.read_ok(CSR_IRQ_ENABLE, value);
    jm_report::check(value == 0, $sformatf("IRQ_ENABLE reads %08h after reset", value));
    for (int b = 0; b < PROGRAM_BANKS; b++) begin
      env.csr.read_ok(bank_register(b, BANK_SEARCH_BUDGET), value);
      jm_report::check(value == 0, $sformatf("SEARCH_BUDGET[%0d] reads %08h after reset", b, value));
      env.csr.read_ok(bank_register(b, BANK_PROGRAM), value);
      jm_report::check(value == 0, $sformatf("PROGRAM[%0d] reads %08h after reset", b, value));
      env.csr.read_ok(class_register(b, 15, 1), value);
      jm_report::check(value == 0, $sformatf("CLASS_NEW_FLOW[%0d][15] reads %08h after reset", b, value));
    end
    foreach (former[i]) begin
      env.csr.read(former[i], value, response);
      jm_report::check(response == 2'b10 && value == 0,
                       $sformatf("read of the former register %04h gave %08h response %0d", former[i], value, response));
    end
    env.csr.read_ok(CSR_SCAN_INTERVAL, value);
    jm_report::check(value == 0, $sformatf("SCAN_INTERVAL reads %08h after reset", value));
    env.csr.read_ok(CSR_TIME_INCREMENT, value);
    jm_report::check(value == TIME_INCREMENT_RESET, $sformatf("TIME_INCREMENT reads %08h after reset", value));
    for (int r = 0; r < 16; r++) begin
      logic [31:0] expected[5] = '{32'h0, 32'h1, 32'hC, 32'h8, 32'h0};
      logic [15:0] offsets[5] = '{RING_CTRL, RING_STATUS, RING_DATA_SIZE, RING_DESC_SIZE, RING_IRQ};
      foreach (offsets[i]) begin
        env.csr.read_ok(ring_register(r, offsets[i]), value);
        jm_report::check(value == expected[i], $sformatf("ring %0d register %02h reads %08h after reset", r,
                                                         offsets[i], value));
      end
    end
    env.csr.read(16'h0FFC, value, response);
    jm_report::check(response == 2'b10 && value == 0,
                     $sformatf("undefined address read gave %08h response %0d", value, response));
    env.csr.write(CSR_ID, 32'h1234_5678, response);
    jm_report::check(response == 2'b10, $sformatf("write to ID gave response %0d", response));
    env.csr.read_ok(CSR_ID, value);
    jm_report::check(value == JM_ID_VALUE, $sformatf("ID reads %08h after a write", value));

    // Block time runs at the reset increment: 1000 cycles are 2083 ns
    env.csr.read_ok(CSR_TIME_LO, value);
    repeat (1000) @(env.ctrl.monitor);
    env.csr.read_ok(CSR_TIME_LO, later);
    jm_report::check(later - value >= 2060 && later - value <= 2110,
                     $sformatf("block time advanced %0d ns in 1000 cycles", later - value));

    env.set_time(env.block_time);
    env.irq_enable = 32'h1;
    env.csr.write_ok(CSR_IRQ_ENABLE, env.irq_enable);
    env.table_clear();
    env.irq_enable = 0;
    env.csr.write_ok(CSR_IRQ_ENABLE, 0);

    // One entry matching everything; the default verdict keeps
    prog.classes[0].entry = '{channel: 12'd1, state: 12'd0};
    for (int c = 0; c < 16; c++) prog.classes[c] = prog.classes[0];
    prog.set_entry(0, '{value: zero, mask: zero}, make_action(CHAN_STAY, 0, 0, OP_FINISH));
    env.load_program(prog);
    env.configure_ring(0, 16, 12, 4);
    env.configure_block(1);
    go();

    if (!read_case("smoke.pcap", frames)) return;
    for (int p = 0; p < 4; p++) foreach (frames[i]) void'(env.send(p, frames[i].data, i, $urandom_range(3)));
    env.wait_drained();
    env.tshark_check({cases_dir, "/smoke.pcap"});

    // Descriptor count interrupt, cleared by software
    jm_report::check(env.ctrl.monitor.irq_ring == 16'h0001, $sformatf("irq_ring %04h after %0d records with IRQ_COUNT 4",
                                                                    env.ctrl.monitor.irq_ring, env.rings.records_seen));
    env.csr.read_ok(ring_register(0, RING_IRQ), value);
    jm_report::check(value == 1, $sformatf("RING_IRQ[0] reads %08h", value));
    env.csr.write_ok(ring_register(0, RING_IRQ), 1);
    repeat (4) @(env.ctrl.monitor);
    jm_report::check(env.ctrl.monitor.irq_ring == 16'h0, $sformatf("irq_ring %04h after clearing", env.ctrl.monitor.irq_ring));
  endtask

  // IPv4 frames without FCS; the payload starts with the given text
  static function bytes_t ip_frame(logic [7:0] protocol, logic [31:0] source, logic [31:0] destination,
                                   logic [15:0] source_port, logic [15:0] destination_port, int payload_bytes,
                                   string first = "");
    bytes_t      frame = '{8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02,
                           8'h08, 8'h00};
    int          header = (protocol == 8'd6) ? 20 : 8;
    logic [15:0] total = 16'(20 + header + payload_bytes);
    frame = {frame, 8'h45, 8'h00, total[15:8], total[7:0], 8'h00, 8'h01, 8'h40, 8'h00, 8'h40, protocol, 8'h00,
             8'h00};
    for (int k = 3; k >= 0; k--) frame.push_back(source[8*k+:8]);
    for (int k = 3; k >= 0; k--) frame.push_back(destination[8*k+:8]);
    frame = {frame, source_port[15:8], source_port[7:0], destination_port[15:8], destination_port[7:0]};
    if (protocol == 8'd6)
      frame = {frame, 8'h00, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00, 8'h00, 8'h50, 8'h18, 8'h20, 8'h00, 8'h00,
               8'h00, 8'h00, 8'h00};
    else
      frame = {frame, 8'(header + payload_bytes >> 8), 8'(header + payload_bytes), 8'h00, 8'h00};
    for (int k = 0; k < payload_bytes; k++) frame.push_back((k < first.len()) ? first.getc(k) : 8'(8'h6B + k % 15));
    return frame;
  endfunction

  static function bytes_t tcp_frame(logic [31:0] source, logic [31:0] destination, logic [15:0] source_port,
                                    logic [15:0] destination_port, int payload_bytes, string first = "");
    return ip_frame(8'd6, source, destination, source_port, destination_port, payload_bytes, first);
  endfunction

  static function bytes_t udp_frame(logic [31:0] source, logic [31:0] destination, logic [15:0] source_port,
                                    logic [15:0] destination_port, int payload_bytes, string first = "");
    return ip_frame(8'd17, source, destination, source_port, destination_port, payload_bytes, first);
  endfunction

  // Two frames whose last beats arrive on two ports in consecutive cycles
  task send_pair(int port_a, bytes_t data_a, int source_a, int port_b, bytes_t data_b, int source_b);
    jm_tx_frame first;
    jm_tx_frame second;
    int         beats_a;
    int         beats_b;
    env.wait_ports_idle();
    first = env.send(port_a, data_a, source_a);
    second = env.send(port_b, data_b, source_b);
    beats_a = (first.data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    beats_b = (second.data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    if (beats_a + 1 >= beats_b) second.gap = beats_a + 1 - beats_b;
    else first.gap = beats_b - beats_a - 1;
  endtask

  // ---------------------------------------------------------------------------
  // Reference programs
  // ---------------------------------------------------------------------------

  task cellcount();
    jm_program    prog;
    jm_pcap_frame frames[$];
    string        watched = {"(ip.src==10.1.0.1 && ip.dst==10.2.0.1) || (ip.src==10.1.0.2 && ip.dst==10.2.0.2) || ",
                             "(ip.src==10.1.0.3 && ip.dst==10.2.0.3)"};
    bring_up();
    load_program_named("cellcount", prog);
    env.configure_ring(1);
    env.configure_ring(2);
    env.configure_ring(3);
    env.configure_block(0, 0, 48'd1_000_000_000, 3);
    go();
    if (!read_case("cellcount.pcap", frames)) return;
    send_case(frames);
    env.wait_drained();
    env.tshark_check({cases_dir, "/cellcount.pcap"});
    env.tshark_check({cases_dir, "/cellcount.pcap"}, watched);
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  task pattern1();
    jm_program    prog;
    jm_pcap_frame frames[$];
    bring_up();
    load_program_named("pattern1", prog);
    env.configure_ring(1);
    env.configure_block(0);
    go();
    if (!read_case("pattern1.pcap", frames)) return;
    send_case(frames);
    env.wait_drained();
    env.tshark_check({cases_dir, "/pattern1.pcap"});
    env.tshark_check({cases_dir, "/pattern1.pcap"}, "frame contains \"abcdefgh\"");
  endtask

  // Frames 2k and 2k+1 are one flow with the string split between them
  task pattern2();
    jm_program    prog;
    jm_pcap_frame frames[$];
    int           flows;
    bring_up();
    load_program_named("pattern2", prog);
    env.configure_ring(2);
    env.configure_ring(3);
    env.configure_block(0, 0, 48'd1_000_000_000, 3);
    go();
    if (!read_case("pattern2.pcap", frames)) return;
    flows = frames.size() / 2;

    // Both packets of a new flow one cycle apart on two ports, context missing
    for (int f = 0; f < flows / 2; f++)
      send_pair(f % 4, frames[2*f].data, 2 * f, (f + 1) % 4, frames[2*f+1].data, 2 * f + 1);
    env.wait_drained();

    // Second halves resume from contexts written back to memory
    for (int f = flows / 2; f < flows; f++) void'(env.send(f % 4, frames[2*f].data, 2 * f));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
    go();
    for (int f = flows / 2; f < flows; f++) void'(env.send((f + 2) % 4, frames[2*f+1].data, 2 * f + 1));
    env.wait_drained();
    env.tshark_check({cases_dir, "/pattern2.pcap"});
  endtask

  // ---------------------------------------------------------------------------
  // Frames without a flow, malformed headers and ingress drops
  // ---------------------------------------------------------------------------

  task nonflow_mix();
    jm_program    prog;
    jm_pcap_frame frames[$];
    bytes_t       runt;
    bytes_t       giant;
    bytes_t       largest;
    bring_up();
    load_program_named("nonflow", prog);
    env.configure_ring(4);
    env.configure_ring(5);
    env.configure_ring(6);
    env.configure_block(0, 0, 48'd1_000_000_000, 6);
    go();
    if (!read_case("nonflow_mix.pcap", frames)) return;
    send_case(frames, 4, 2);

    // Ingress drops between good frames
    for (int k = 0; k < 55; k++) runt.push_back(8'(k));
    largest = frames[2].data;
    while (largest.size() < 9596) largest.push_back(8'h5A);
    giant = largest;
    giant.push_back(8'h5B);
    void'(env.send(0, runt, -1, 1, 0, 0));
    void'(env.send(1, frames[8].data, 8, 0, 1));
    void'(env.send(2, giant, -1, 3));
    void'(env.send(3, largest, -1, 0));
    send_case(frames, 4, 0);
    env.wait_drained();
    env.tshark_check({cases_dir, "/nonflow_mix.pcap"});
  endtask

  // Three frames on one port, far apart: the shortest parse check
  task parse_probe();
    jm_program    prog;
    jm_pcap_frame frames[$];
    bring_up();
    load_program_named("nonflow", prog);
    env.configure_ring(4);
    env.configure_ring(5);
    env.configure_ring(6);
    env.configure_block(0, 0, 48'd1_000_000_000, 6);
    go();
    if (!read_case("smoke.pcap", frames)) return;
    for (int i = 0; i < 3; i++) begin
      void'(env.send(0, frames[i].data, i, 0));
      env.wait_drained();
    end

    // Back to back on one port
    for (int i = 0; i < 6; i++) void'(env.send(0, flow_frame(i, 10 + i), -1, 0));
    env.wait_drained();
  endtask

  // Directed probe for short cases: +PROBE_BYTES, +PROBE_COUNT, +PROBE_GAP, +PROBE_PORTS
  task probe();
    jm_program prog;
    int        bytes = 64;
    int        count = 1;
    int        gap = 50;
    int        ports = 1;
    void'($value$plusargs("PROBE_BYTES=%d", bytes));
    void'($value$plusargs("PROBE_COUNT=%d", count));
    void'($value$plusargs("PROBE_GAP=%d", gap));
    void'($value$plusargs("PROBE_PORTS=%d", ports));
    bring_up();
    load_program_named("nonflow", prog);
    env.configure_ring(4);
    env.configure_ring(5);
    env.configure_ring(6);
    env.configure_block(0, 0, 48'd1_000_000_000, 6);
    go();
    for (int n = 0; n < count; n++) void'(env.send(n % ports, flow_frame(n, bytes - 58), -1, gap));
    env.wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Budget, no match and call stack limits
  // ---------------------------------------------------------------------------

  task budget_nomatch_stack();
    jm_program prog;
    bytes_t    frame;
    bring_up();
    load_program_named("budget", prog);
    env.configure_ring(7);
    env.configure_ring(8);
    env.configure_block(1, 20);
    go();

    // UDP runs into the budget; TCP destination ports 1 to 6 pick the path
    frame = udp_frame(32'h0a0b0001, 32'h0a0b0002, 100, 200, 300);
    void'(env.send(0, frame));
    for (int path = 1; path <= 6; path++) begin
      frame = tcp_frame(32'h0a0c0001, 32'h0a0c0002, 16'(1000 + path), 16'(path), 40, "A");
      void'(env.send(path % 4, frame));
    end

    // One flow: three layers deep, then an overflow with a caller layer, then a resume
    frame = tcp_frame(32'h0a0d0001, 32'h0a0d0002, 5555, 4, 40, "A");
    void'(env.send(1, frame, -1, 20));
    env.wait_drained();
    frame = tcp_frame(32'h0a0d0001, 32'h0a0d0002, 5555, 4, 40, "B");
    void'(env.send(2, frame));
    env.wait_drained();
    frame = tcp_frame(32'h0a0d0001, 32'h0a0d0002, 5555, 4, 40, "A");
    void'(env.send(3, frame));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Reset in mid-traffic and mid-frame
  // ---------------------------------------------------------------------------

  // Keep-all with the default verdict, to one ring
  function jm_program keep_all();
    jm_program   prog = new("keep-all");
    search_key_t zero = '0;
    for (int c = 0; c < 16; c++) prog.classes[c].entry = '{channel: 12'd1, state: 12'd0};
    prog.set_entry(0, '{value: zero, mask: zero}, make_action(CHAN_STAY, 0, 0, OP_FINISH));
    return prog;
  endfunction

  task start_keep_all(int ring = 0);
    env.load_program(keep_all());
    env.configure_ring(ring);
    env.configure_block(1);
    go();
  endtask

  // Flows 0..count-1 with distinct addresses
  function bytes_t flow_frame(int flow, int payload_bytes, bit udp = 0, int direction = 0);
    logic [31:0] a = 32'h0b00_0000 + flow;
    logic [31:0] b = 32'h0c00_0000 + flow;
    logic [15:0] pa = 16'(10000 + flow % 50000);
    logic [15:0] pb = 16'(80 + flow % 7);
    if (direction) return udp ? udp_frame(b, a, pb, pa, payload_bytes) : tcp_frame(b, a, pb, pa, payload_bytes);
    return udp ? udp_frame(a, b, pa, pb, payload_bytes) : tcp_frame(a, b, pa, pb, payload_bytes);
  endfunction

  task reset_mid_frame();
    time          accept_edge;
    logic [31:0]  value;
    logic [1:0]   response;
    bit           aw_seen;

    bring_up(1);
    start_keep_all(0);

    for (int round = 0; round < 1; round++) begin
      // Long frames on every port, then reset while each is mid-frame
      for (int p = 0; p < 4; p++) for (int n = 0; n < 6; n++) void'(env.send(p, flow_frame(16 * p + n, 1400), -1, 0));
      repeat (150 + 37 * round) @(env.ctrl.monitor);
      for (int p = 0; p < 4; p++)
        if (env.partial[p].size() == 0) jm_report::error($sformatf("port %0d not mid-frame at reset", p));
      env.scoreboard.make_optional(0);

      // A register write waits at the port through reset
      fork
        begin
          env.apply_reset(12 + 5 * round);
        end
        begin
          repeat (3) @(env.ctrl.monitor);
          env.csr.write(CSR_IRQ_ENABLE, 32'h7F, response);
        end
      join

      // The first cycle after the synchronized reset takes both
      accept_edge = env.release_time + 3 * CLOCK_PS;
      repeat (6) @(env.ctrl.monitor);
      for (int p = 0; p < 4; p++)
        if (env.first_transfer_time[p] != accept_edge)
          jm_report::error($sformatf("port %0d: first beat after reset taken at %0t, expected %0t", p,
                                     env.first_transfer_time[p], accept_edge));
      if (env.csr.last_aw_time != accept_edge)
        jm_report::error($sformatf("register write after reset accepted at %0t, expected %0t", env.csr.last_aw_time,
                                   accept_edge));
      env.in_reset = 0;
      env.csr.read_ok(CSR_IRQ_ENABLE, value);
      jm_report::check(value == 32'h7F, $sformatf("IRQ_ENABLE written in the first cycle reads %08h", value));
      env.csr.write_ok(CSR_IRQ_ENABLE, 0);

      // Everything again from a cleared table; ports drop one frame each
      env.wait_ports_idle();
      env.set_time(env.block_time);
      env.table_clear();
      start_keep_all(0);
      for (int p = 0; p < 4; p++) for (int n = 0; n < 3; n++) void'(env.send(p, flow_frame(16 * p + n, 200 + 100 * n), -1, 2));
      env.wait_drained();
    end
  endtask

  // A read and a write of IRQ_ENABLE presented together from inside reset, so
  // that both are taken in the first cycle after it. The read returns the
  // value before the write.
  task first_cycle_accesses(output time ar_time, output time aw_time, output time w_time,
                            output logic [31:0] read_value, output logic [1:0] read_response,
                            output logic [1:0] write_response);
    virtual jm_axil_if bus = env.csr.vif;
    bit ar_done = 0;
    bit aw_done = 0;
    bit w_done = 0;
    bit r_done = 0;
    bit b_done = 0;
    int waited = 0;
    env.csr.lock.get();
    bus.master.araddr <= CSR_IRQ_ENABLE;
    bus.master.arvalid <= 1'b1;
    bus.master.rready <= 1'b1;
    bus.master.awaddr <= CSR_IRQ_ENABLE;
    bus.master.awvalid <= 1'b1;
    bus.master.wdata <= 32'h0000_007F;
    bus.master.wstrb <= 4'hF;
    bus.master.wvalid <= 1'b1;
    bus.master.bready <= 1'b1;
    while (!(r_done && b_done) && waited < 4000) begin
      @(bus.master);
      waited++;
      if (!ar_done && bus.master.arready) begin
        ar_done = 1;
        ar_time = $time;
        bus.master.arvalid <= 1'b0;
      end
      if (!aw_done && bus.master.awready) begin
        aw_done = 1;
        aw_time = $time;
        bus.master.awvalid <= 1'b0;
      end
      if (!w_done && bus.master.wready) begin
        w_done = 1;
        w_time = $time;
        bus.master.wvalid <= 1'b0;
      end
      if (!r_done && bus.master.rvalid) begin
        r_done = 1;
        read_value = bus.master.rdata;
        read_response = bus.master.rresp;
        bus.master.rready <= 1'b0;
      end
      if (!b_done && bus.master.bvalid) begin
        b_done = 1;
        write_response = bus.master.bresp;
        bus.master.bready <= 1'b0;
      end
    end
    if (!(r_done && b_done)) jm_report::error("accesses of the first cycle after reset got no response");
    env.csr.lock.put();
  endtask

  // Reset of the block alone, with the flow memory and host keeping their
  // state: idle and drained first, as the reset section requires. Registers
  // and counters return to their reset values, a read, a write and a frame on
  // every port are taken in the first cycle, and the block runs again.
  task reset_alone();
    time             ar_time;
    time             aw_time;
    time             w_time;
    time             accept_edge;
    logic [31:0]     value;
    logic [1:0]      read_response;
    logic [1:0]      write_response;
    bit              done;
    logic [15:0]     changed[10] = '{CSR_CTRL, CSR_IRQ_ENABLE, CSR_BANK_BASE + BANK_SEARCH_BUDGET, CSR_RING_SELECT,
                                      CSR_BLOCK_IDLE, CSR_GLOBAL_BASE, CSR_TIME_INCREMENT, CSR_SCAN_INTERVAL,
                                      CSR_BANK_BASE + BANK_PROGRAM, CSR_BANK_BASE + BANK_CLASS};
    logic [31:0]     reset_values[10] = '{32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, TIME_INCREMENT_RESET, 32'h0, 32'h0,
                                         32'h0};
    bring_up();
    start_keep_all(0);
    env.csr.write_ok(CSR_IRQ_ENABLE, 32'h41);
    env.set_budget(0, 16'd500);
    env.csr.write_ok(CSR_GLOBAL_BASE, 32'hCAFE_0001);
    for (int n = 0; n < 24; n++) void'(env.send(n % 4, flow_frame(n, 100 + 40 * n), -1, 2));
    env.wait_drained();

    // Idle, drained and every ring idle
    env.set_enable(0);
    env.csr.write_ok(ring_register(0, RING_CTRL), 0);
    env.csr.wait_for(ring_register(0, RING_STATUS), 32'h1, 32'h1, 2000, "ring idle", done);
    env.csr.wait_for(CSR_STATUS, 32'h1, 32'h1, 2000, "READY", done);
    env.rings.rings[0].enabled = 0;
    env.wait_drained();

    // A frame waits on every port and both accesses wait on the register port
    for (int p = 0; p < 4; p++) void'(env.send(p, flow_frame(40 + p, 300), -1, 0));
    fork
      env.apply_reset(10, 0);
      begin
        repeat (2) @(env.ctrl.monitor);
        first_cycle_accesses(ar_time, aw_time, w_time, value, read_response, write_response);
      end
    join
    accept_edge = env.release_time + 3 * CLOCK_PS;
    jm_report::check(ar_time == accept_edge && aw_time == accept_edge && w_time == accept_edge,
                     $sformatf("register accesses taken at %0t, %0t and %0t, expected %0t", ar_time, aw_time, w_time,
                               accept_edge));
    jm_report::check(read_response == 2'b00 && value == 32'h0,
                     $sformatf("IRQ_ENABLE read in the first cycle: %08h response %0d, expected the reset value",
                               value, read_response));
    jm_report::check(write_response == 2'b00, $sformatf("IRQ_ENABLE write in the first cycle: response %0d",
                                                        write_response));
    for (int p = 0; p < 4; p++)
      if (env.first_transfer_time[p] != accept_edge)
        jm_report::error($sformatf("port %0d: first beat after reset taken at %0t, expected %0t", p,
                                   env.first_transfer_time[p], accept_edge));
    env.wait_reset_done();
    env.csr.read_ok(CSR_IRQ_ENABLE, value);
    jm_report::check(value == 32'h7F, $sformatf("IRQ_ENABLE written in the first cycle reads %08h", value));
    env.csr.write_ok(CSR_IRQ_ENABLE, 0);

    // Reset values of the registers that were changed
    foreach (changed[i]) begin
      if (changed[i] == CSR_IRQ_ENABLE) continue;
      env.csr.read_ok(changed[i], value);
      jm_report::check(value == reset_values[i], $sformatf("register %04h reads %08h after reset, expected %08h",
                                                           changed[i], value, reset_values[i]));
    end
    env.csr.read_ok(CSR_STATUS, value);
    jm_report::check(value == 32'h1, $sformatf("STATUS reads %08h after reset", value));
    env.csr.read_ok(ring_register(0, RING_STATUS), value);
    jm_report::check(value == 32'h1, $sformatf("ring 0 status reads %08h after reset", value));
    env.csr.read_ok(ring_register(0, RING_DESC_WRITE), value);
    jm_report::check(value == 32'h0, $sformatf("ring 0 DESC_WRITE reads %08h after reset", value));

    // The frames of the first cycle resynchronize; every counter starts again
    env.wait_ports_idle();
    env.check_every_counter();

    // Up again on a zeroed table
    env.memory.store.delete();
    env.memory.garbage = 0;
    env.set_time(env.block_time);
    env.csr.write64(CSR_TABLE_BASE_LO, TABLE_BASE);
    env.csr.write_ok(CSR_TABLE_SIZE, env.table_log2);
    start_keep_all(1);
    for (int n = 0; n < 16; n++) void'(env.send(n % 4, flow_frame(n, 64 + 50 * n), -1, 2));
    env.wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Program store rewrite under traffic with a ring full
  // ---------------------------------------------------------------------------

  task ring_full_rewrite();
    jm_program   prog;
    jm_program   next;
    bit          done;
    logic [31:0] value;
    longint unsigned udp_sent;

    bring_up();
    load_program_named("rewrite", prog);
    env.configure_ring(1, 12, 8);
    env.configure_ring(2);
    env.configure_ring(3);
    env.configure_block(0);
    go();

    // Ring 1 fills: its host stops reading
    env.rings.rings[1].consume = 0;
    env.scoreboard.lossy[1] = 1;
    env.scoreboard.lossy[2] = 1;
    env.scoreboard.ring_alias[2] = 1;
    for (int n = 0; n < 200; n += 4) begin
      for (int k = n; k < n + 4; k++) begin
        void'(env.send(k % 4, flow_frame(k, 100 + (k % 5) * 100, k % 3 != 0), -1, k % 3));
        if (k % 3 != 0) udp_sent++;
      end
      env.wait_ports_idle();
      env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 + 4 * RING_FULL), value);
      if (value != 0) break;
    end

    // Entry 5 moves UDP to ring 2 while frames keep coming
    for (int k = 200; k < 240; k++) begin
      void'(env.send(k % 4, flow_frame(k, 100 + (k % 5) * 100, k % 3 != 0), -1, k % 3));
      if (k % 3 != 0) udp_sent++;
    end
    repeat (50) @(env.ctrl.monitor);
    next = prog.copy();
    next.action[5] = make_action(CHAN_STAY, 1, 0, OP_KEEP, 0, 0, 0, 2);
    env.write_entry(5, next.entry[5], next.action[5]);
    env.csr.write_ok(CSR_COMMAND, 32'h4);
    env.csr.wait_for(CSR_STATUS, 32'h1 << STATUS_BARRIER_DONE, 32'h1 << STATUS_BARRIER_DONE, 2000, "barrier", done);
    env.wait_ports_idle();
    env.model.set_program(next);
    env.scoreboard.lossy[2] = 0;

    // After the barrier every UDP packet goes to ring 2
    for (int n = 240; n < 280; n++) begin
      void'(env.send(n % 4, flow_frame(n, 300, n % 3 != 0), -1, 1));
      if (n % 3 != 0) udp_sent++;
    end
    env.wait_drained();

    // No search saw a gap: every UDP packet was kept explicitly
    env.check_ring_counters = 0;
    for (int r = 1; r <= 2; r++) begin
      longint unsigned counts[4];
      for (int c = 0; c < 4; c++) begin
        env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * c), value);
        counts[c] = value;
      end
      jm_report::info($sformatf("ring %0d: %0d records, %0d ring full, %0d overload, %0d disabled", r, counts[0],
                                counts[1], counts[2], counts[3]));
      if (r == 1 && counts[1] == 0) jm_report::error("ring 1 never filled");
      udp_sent -= counts[0] + counts[1] + counts[2];
    end
    if (udp_sent != 0) jm_report::error($sformatf("%0d UDP packets neither recorded nor dropped full", udp_sent));
    env.rings.rings[1].consume = 1;
    env.scoreboard.lossy[1] = 0;
    env.scoreboard.lossy[2] = 0;
    for (int i = 0; i < env.model.expected[1].size(); i++) env.model.expected[1][i].optional = 1;
    for (int i = 0; i < env.model.expected[2].size(); i++) env.model.expected[2][i].optional = 1;
    env.wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Ring disable and reconfiguration under traffic
  // ---------------------------------------------------------------------------

  task ring_disable_reconfig();
    logic [31:0] value;
    logic [1:0]  response;
    bit          done;
    bring_up();
    start_keep_all(0);
    for (int n = 0; n < 80; n++) void'(env.send(n % 4, flow_frame(n, 64 + 40 * (n % 9)), -1, 2));
    for (int wait_cycles = 0; wait_cycles < 4000 && env.rings.rings[0].desc_count < 10; wait_cycles++)
      @(env.ctrl.monitor);

    // Disable under traffic: the ring drains and reports idle
    env.csr.write_ok(ring_register(0, RING_CTRL), 0);
    env.scoreboard.make_optional(0);
    env.model.ring_draining[0] = 1;
    env.wait_ports_idle();
    env.csr.wait_for(ring_register(0, RING_STATUS), 32'h1, 32'h1, 4000, "ring idle", done);
    env.wait_drained();
    env.model.ring_draining[0] = 0;
    env.model.ring_enabled[0] = 0;
    env.rings.rings[0].enabled = 0;
    jm_report::info($sformatf("ring 0 idle after %0d records", env.rings.rings[0].desc_count));

    // Records of the first pass dropped at admission are optional now, so
    // their counts stay out of the final comparison
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(4 * RING_FULL), value);
    env.settled_drops[0] = value;
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(4 * RING_OVERLOAD), value);
    env.settled_drops[0] += value;

    // Reconfigure to new areas; the old ones must stay untouched
    env.host.regions.delete();
    begin
      longint unsigned data_base = HOST_DATA_BASE + 64'h0800_0000;
      longint unsigned desc_base = HOST_DESC_BASE + 64'h0800_0000;
      env.rings.start(0, data_base, 15, desc_base, 10);
      env.host.regions.push_back('{base: data_base, size: 64'd1 << 15, name: "ring 0 data"});
      env.host.regions.push_back('{base: desc_base, size: 64'd1 << 10, name: "ring 0 descriptors"});
      env.csr.write64(ring_register(0, RING_DATA_BASE_LO), data_base);
      env.csr.write_ok(ring_register(0, RING_DATA_SIZE), 15);
      env.csr.write64(ring_register(0, RING_DESC_BASE_LO), desc_base);
      env.csr.write_ok(ring_register(0, RING_DESC_SIZE), 10);

      // The enable restarts the read pointers with the write pointers, so
      // they are not written here, as software changing a ring does
      env.csr.write_ok(ring_register(0, RING_CTRL), 1);
      env.rings.rings[0].enabled = 1;
      env.model.ring_enabled[0] = 1;
      env.csr.read_ok(ring_register(0, RING_DATA_READ), value);
      jm_report::check(value == 0, $sformatf("DATA_READ %08h after the enable", value));
      env.csr.read_ok(ring_register(0, RING_DESC_READ), value);
      jm_report::check(value == 0, $sformatf("DESC_READ %08h after the enable", value));

      // Configuration writes to an enabled ring are refused
      env.csr.write(ring_register(0, RING_DATA_BASE_LO), 32'h1234_0000, response);
      jm_report::check(response == 2'b10, $sformatf("DATA_BASE_LO write to an enabled ring: response %0d", response));
      env.csr.read_ok(ring_register(0, RING_STATUS), value);
      jm_report::check(value[1], $sformatf("RING_STATUS %08h: CONFIG_REJECTED not set", value));
      env.csr.read_ok(ring_register(0, RING_DATA_BASE_LO), value);
      jm_report::check(value == data_base[31:0], $sformatf("DATA_BASE_LO changed to %08h while enabled", value));
    end
    for (int n = 0; n < 60; n++) void'(env.send(n % 4, flow_frame(n, 64 + 40 * (n % 9)), -1, 2));
    env.wait_drained();
    env.check_ring_counters = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Flow table: fills, eviction, aging and insertion
  // ---------------------------------------------------------------------------

  // A flow frame whose table bucket has the given low bits
  function bytes_t frame_in_set(int flow, logic [9:0] set_bits, int payload_bytes, int salt = 0);
    for (int port = 0; port < 65536; port++) begin
      bytes_t        frame = tcp_frame(32'h0d00_0000 + flow, 32'h0e00_0000 + salt, 16'(port), 16'd443, payload_bytes);
      parse_result_t parsed = parse_frame(frame);
      if (parsed.parse.table_hash[9:0] == set_bits) return frame;
    end
    jm_report::error("no flow found for a cache set");
    return tcp_frame(0, 0, 0, 0, payload_bytes);
  endfunction

  // Two new flows of one bucket end in the same cycle on ports 3 and 2: the
  // lower port is earlier in arrival order and takes way 0. Source port 14014
  // puts the second flow in the bucket of the first (12911 of a 64K table).
  task insert_order();
    jm_program    prog;
    bytes_t       first = tcp_frame(32'h0a140001, 32'h0a150001, 1000, 443, 40);
    bytes_t       second = tcp_frame(32'h0a140002, 32'h0a150001, 14014, 443, 40);
    jm_tx_frame   frames[2];
    bring_up();
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0);
    go();
    if (env.model.table_model.bucket_of(parse_frame(first).key) != env.model.table_model.bucket_of(parse_frame(second).key))
      jm_report::error("insert_order: the two flows are not in one bucket");
    env.wait_ports_idle();
    frames[0] = env.send(3, first);
    frames[1] = env.send(2, second);
    env.wait_drained();

    // Again with two more new flows of the same cache set on ports 0 and 1 and
    // fills answered out of order. Source port 29363 shares bucket 21023.
    env.memory.jitter = 300;
    env.memory.write_latency = 400;
    first = tcp_frame(32'h0a140003, 32'h0a150001, 1000, 443, 40);
    second = tcp_frame(32'h0a140004, 32'h0a150001, 29363, 443, 40);
    env.wait_ports_idle();
    void'(env.send(0, frame_in_set(7, 10'd543, 40, 1)));
    void'(env.send(1, frame_in_set(8, 10'd543, 40, 2)));
    void'(env.send(3, first));
    void'(env.send(2, second));
    env.wait_drained();

    // Port 1 ends ten cycles before port 0, and both flows share one fill of
    // bucket 1150. Port 1 is earlier in arrival order and takes way 0.
    env.memory.jitter = 0;
    first = tcp_frame(32'h0a140005, 32'h0a150001, 1000, 443, 40);
    second = tcp_frame(32'h0a140006, 32'h0a150001, 14014, 443, 40);
    if (env.model.table_model.bucket_of(parse_frame(first).key) != env.model.table_model.bucket_of(parse_frame(second).key))
      jm_report::error("insert_order: the last two flows are not in one bucket");
    env.wait_ports_idle();
    void'(env.send(1, first));
    void'(env.send(0, second, -1, 10));
    env.wait_drained();

    // The same behind four packets of one flow of the slice (bucket 25614) on
    // port 0, so that port 0's queue waits while port 1's packet is looked up
    first = tcp_frame(32'h0a140007, 32'h0a150001, 1000, 443, 40);
    second = tcp_frame(32'h0a140008, 32'h0a150001, 32459, 443, 40);
    if (env.model.table_model.bucket_of(parse_frame(first).key) != env.model.table_model.bucket_of(parse_frame(second).key))
      jm_report::error("insert_order: the queued pair is not in one bucket");
    env.wait_ports_idle();
    for (int n = 0; n < 4; n++) void'(env.send(0, frame_in_set(9, 10'h1A6, 40), -1, 1));
    void'(env.send(0, second));
    void'(env.send(1, first, -1, 10));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  // Every fill is held while five new flows of one cache set of slice 1 fill
  // the set, so the fifth stalls the slice, and port 0 queues many more
  // packets of the four flows that hold lines behind it. Flow F of slice 2
  // then sends a packet on port 0 and a later one on port 1. F's packets must
  // still run in arrival order, which the per-flow count of the counter
  // program shows.
  task slice_stall_order();
    localparam int QUEUED = 120;
    jm_program   prog;
    bytes_t      stalled[5];
    bytes_t      flow_f;
    logic [15:0] stall_address = CSR_COUNTER_BASE + 16'h100 + 16'(32 * 1 + 4 * SLICE_STALL);
    logic [31:0] stalls_before;
    logic [31:0] stalls_after;
    bring_up();
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0);
    go();

    foreach (stalled[i]) stalled[i] = frame_in_set(500 + i, 10'h2A5, 40, i);
    flow_f = frame_in_set(600, 10'h0F2, 40);
    env.csr.read_ok(stall_address, stalls_before);

    // Slice 1 stalls on a full set and port 0 queues behind it
    env.memory.r_valid_percent = 0;
    foreach (stalled[i]) void'(env.send(0, stalled[i], -1, 1));
    for (int n = 0; n < QUEUED; n++) void'(env.send(0, stalled[n % 4], -1, 0));

    // F on port 0, then on port 1 once port 0 is idle
    void'(env.send(0, flow_f, -1, 0));
    env.wait_ports_idle();
    void'(env.send(1, flow_f, -1, 0));
    env.wait_ports_idle();
    repeat (200) @(env.ctrl.monitor);
    env.csr.read_ok(stall_address, stalls_after);
    jm_report::info($sformatf("slice_stall_order: slice 1 stalled for %0d cycles with fills held",
                              stalls_after - stalls_before));
    jm_report::check(stalls_after > stalls_before,
                     $sformatf("slice_stall_order: slice 1 stall counter %0d before, %0d with fills held", stalls_before,
                               stalls_after));

    env.memory.r_valid_percent = 100;
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  task configure_all_rings(int event_ring = 0);
    for (int r = 0; r < 16; r++) env.configure_ring(r);
  endtask

  task fill_reorder();
    jm_program prog;
    bytes_t    victim;
    bytes_t    others[$];
    bring_up();
    env.memory.jitter = 300;
    env.memory.write_latency = 400;
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0);
    go();

    // Many flows with fills answered out of order
    for (int n = 0; n < 200; n++) void'(env.send(n % 4, flow_frame(n % 50, 64 + n % 200), -1, n % 2));
    env.wait_drained();

    // Five flows of one cache set: the fifth evicts the first, which returns at once
    victim = frame_in_set(1, 10'h2A5, 100);
    for (int n = 0; n < 5; n++) others.push_back(frame_in_set(100 + n, 10'h2A5, 100, n));
    for (int round = 0; round < 6; round++) begin
      void'(env.send(0, victim, -1, 1));
      foreach (others[i]) void'(env.send(1 + i % 3, others[i], -1, 1));
      void'(env.send(0, victim, -1, 0));
    end
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();

    // A fill answered with an error drops the waiting packet and keeps memory
    begin
      parse_result_t   parsed = parse_frame(victim);
      longint unsigned bucket = env.model.table_model.bucket_of(parsed.key);
      logic [31:0]     status;
      go();
      env.csr.write_ok(CSR_IRQ_STATUS, 32'hFFFF_FFFF);
      env.memory.fail_read[(TABLE_BASE >> 8) + bucket] = 1;
      env.model.fill_errors[$sformatf("%h", parsed.key)] = 1;
      void'(env.send(2, victim));
      env.wait_drained();
      env.memory.fail_read.delete();
      env.csr.read_ok(CSR_IRQ_STATUS, status);
      jm_report::check(status[3], $sformatf("IRQ_STATUS %08h: FLOW_BUS_ERROR not set after a fill error", status));
      env.csr.read_ok(CSR_COUNTER_BASE + 16'h308, status);
      jm_report::check(status == 1, $sformatf("fill_error_verdict counter %0d, expected 1", status));
      void'(env.send(3, victim));
      env.wait_drained();
    end
  endtask

  task aging();
    jm_program       prog;
    bytes_t          flows[4];
    longint unsigned timeout = 10_000;
    int unsigned     scan_interval = 1;
    int unsigned     sweep_margin = 20_000;
    int unsigned     buckets;
    int unsigned     sweep_cycles;
    bring_up(1);
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0, 0, timeout, 0, 15);
    env.check_slice_counters = 1;
    go();
    foreach (flows[f]) flows[f] = flow_frame(300 + f, 80);

    // Flows 0 and 1 resident, 2 and 3 only in memory
    foreach (flows[f]) void'(env.send(f, flows[f]));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
    go();
    for (int f = 0; f < 2; f++) void'(env.send(f, flows[f]));
    env.wait_drained();

    // A gap of exactly the timeout keeps the flow, resident or filled
    env.memory.read_latency = 800;
    env.advance_time(timeout);
    void'(env.send(0, flows[0]));
    void'(env.send(2, flows[2]));
    env.wait_drained();

    // One nanosecond more ends it, also while the packet waits on its fill
    env.advance_time(1);
    void'(env.send(1, flows[1]));
    void'(env.send(3, flows[3]));
    env.wait_drained();
    env.memory.read_latency = 192;

    // Scanner: a full sweep ends every remaining flow. The model's records
    // are expected before the scanner starts, because they arrive during it.
    // A sweep takes buckets x SCAN_INTERVAL cycles, and never less than the
    // four read beats of every bucket on the one read data channel. The
    // margin covers the reads and zero writes still out when it ends.
    buckets      = 1 << (env.table_log2 - 1);
    sweep_cycles = buckets * ((scan_interval > 4) ? scan_interval : 4) + sweep_margin;
    env.advance_time(timeout * 3);
    env.model.sweep(env.block_time);
    env.csr.write_ok(CSR_SCAN_INTERVAL, scan_interval);
    repeat (sweep_cycles) @(env.ctrl.monitor);
    env.csr.write_ok(CSR_SCAN_INTERVAL, 0);
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  task far_seek();
    jm_program prog;
    bring_up();
    load_program_named("farseek", prog);
    env.configure_ring(1);
    env.configure_ring(2);
    env.configure_block(0, 0, 48'd1_000_000_000, 2);
    go();
    for (int i = 0; i < 4; i++) begin
      int     sizes[4] = '{9554, 1400, 18, 6000};
      bytes_t frame = udp_frame(32'h0a0f0001, 32'h0a0f0002, 16'(i), 16'd7, sizes[i]);
      for (int k = 42; k < frame.size(); k++) frame[k] = 8'($urandom);
      void'(env.send(i, frame));
    end
    env.wait_drained();
  endtask

  task bidir_conversations();
    jm_program prog;
    logic [31:0] value;
    bring_up();
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0, 0, 48'd1_000_000_000, 0);
    env.check_slice_counters = 1;
    go();
    for (int round = 0; round < 3; round++)
      for (int c = 0; c < 150; c++) begin
        void'(env.send((2 * c) % 4, flow_frame(c, 20 + round, c % 2, 0), -1, 0));
        void'(env.send((2 * c + 1) % 4, flow_frame(c, 30 + round, c % 2, 1), -1, 0));
      end
    env.wait_drained();
    jm_report::check(env.model.counts.slice[SLICE_INSERT_FAIL] == 0,
                     $sformatf("model predicts %0d insert failures", env.model.counts.slice[SLICE_INSERT_FAIL]));
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  task insert_curve();
    jm_program       prog;
    int              total = 0;
    logic [31:0]     value;
    longint unsigned failures;
    int              steps[4] = '{8192, 8192, 8192, 8192};
    env.max_cycles = 700_000;
    bring_up(1);
    load_program_named("touch", prog);
    env.configure_block(0);
    env.check_slice_counters = 1;
    go();
    foreach (steps[s]) begin
      for (int n = 0; n < steps[s]; n++) begin
        // Every packet misses, so the rate stays well under the fill rate
        void'(env.send(n % 4, flow_frame(total, 6, 1), -1, 18));
        total++;
      end
      env.wait_ports_idle();
      repeat (3000) @(env.ctrl.monitor);
      failures = 0;
      for (int slice = 0; slice < 4; slice++) begin
        env.csr.read_ok(CSR_COUNTER_BASE + 16'h100 + 16'(32 * slice + 4 * SLICE_INSERT_FAIL), value);
        failures += value;
      end
      $display("INSERT_CURVE load %0.1f%% flows %0d insert_failures %0d (%0.1f%%) model %0d (%0.1f%%)",
               100.0 * total / (1 << env.table_log2), total, failures, 100.0 * failures / total,
               env.model.counts.slice[SLICE_INSERT_FAIL], 100.0 * env.model.counts.slice[SLICE_INSERT_FAIL] / total);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Logic and shift operations, program timeouts, flush behind held fills
  // ---------------------------------------------------------------------------

  // A flow frame of the given length, FCS included, with a random payload
  function bytes_t payload_frame(int flow, int length, bit udp = 0);
    int     headers = udp ? 42 : 54;
    bytes_t frame = flow_frame(flow, length - headers - 4, udp);
    for (int k = headers; k < frame.size(); k++) frame[k] = 8'($urandom);
    return frame;
  endfunction

  // Flow f carries f % 4 + 1 packets at first, and the program sets its
  // timeout to its packet count x 4,096 ns. Lengths 1,024 to 1,087 take the
  // event path of the comparison.
  task alu_flush();
    jm_program   prog;
    int          lengths[6] = '{64, 300, 1023, 1024, 1087, 1500};
    int          held;
    bit          done;
    logic [31:0] status;
    bring_up();
    env.memory.jitter = 300;
    env.memory.write_latency = 400;
    load_program_named("alu", prog);
    configure_all_rings();
    env.configure_block(1, 0, 48'd1_000_000_000, 2, 3);
    env.check_slice_counters = 1;
    go();

    for (int round = 0; round < 4; round++)
      for (int f = 0; f < 32; f++)
        if (round <= f % 4)
          void'(env.send((f + round) % 4, payload_frame(f, lengths[(f+round)%6], f % 3 == 0), -1, f % 3));
    env.wait_drained();

    // After exactly 8,192 ns flows of one packet have expired and flows of
    // two have not. One nanosecond past 12,288 ns then ends flows of three
    // packets and keeps flows of four.
    env.advance_time(8192);
    for (int f = 0; f < 32; f++) void'(env.send(f % 4, payload_frame(f, lengths[f%6], f % 3 == 0), -1, 1));
    env.wait_drained();
    env.advance_time(12289);
    for (int f = 0; f < 32; f++) void'(env.send(f % 4, payload_frame(f, lengths[(f+1)%6], f % 3 == 0), -1, 1));
    env.wait_drained();

    // New flows miss and their fills are held at the memory, then a cache
    // flush must wait for those lines while later lookups wait for the flush
    env.memory.r_valid_percent = 0;
    for (int f = 100; f < 124; f++) void'(env.send(f % 4, payload_frame(f, lengths[f%6], f % 2), -1, 2));
    env.wait_ports_idle();
    repeat (300) @(env.ctrl.monitor);
    held = env.memory.read_queue.size();
    jm_report::info($sformatf("alu_flush: %0d fills held at the memory before the flush", held));
    jm_report::check(held > 0, "alu_flush: no fill was outstanding at the flush");
    env.csr.write_ok(CSR_COMMAND, 32'h2);
    env.model.cache_emptied();
    for (int f = 0; f < 12; f++) void'(env.send(f % 4, payload_frame(f, lengths[f%6], f % 3 == 0), -1, 1));
    env.wait_ports_idle();
    repeat (2000) @(env.ctrl.monitor);
    env.csr.read_ok(CSR_STATUS, status);
    jm_report::check(status[STATUS_FLUSH_BUSY] && !status[STATUS_FLUSH_DONE],
                     $sformatf("alu_flush: STATUS %08h with fills held, expected FLUSH_BUSY and not FLUSH_DONE", status));
    env.memory.r_valid_percent = 100;
    env.csr.wait_for(CSR_STATUS, 32'h1 << STATUS_FLUSH_DONE, 32'h1 << STATUS_FLUSH_DONE, 5000, "cache flush", done);
    env.csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(status[1], $sformatf("alu_flush: IRQ_STATUS %08h without FLUSH_DONE after the flush", status));
    env.csr.write_ok(CSR_IRQ_STATUS, status);
    env.wait_drained();

    // Every flow again, then the table against the model
    for (int f = 0; f < 32; f++) void'(env.send(f % 4, payload_frame(f, lengths[(f+2)%6], f % 3 == 0), -1, 0));
    for (int f = 100; f < 124; f++) void'(env.send(f % 4, payload_frame(f, lengths[(f+3)%6], f % 2), -1, 0));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();

    // Eight flows expire in the second round and sixteen in the third
    jm_report::info($sformatf("alu_flush: %0d packets, %0d kept, %0d events, %0d flows ended at hand-off",
                              env.model.counts.engine[ENGINE_FINISHED], env.model.counts.engine[ENGINE_KEPT],
                              env.model.counts.engine[ENGINE_EVENT], env.model.counts.slice[SLICE_EXPIRED]));
    jm_report::check(env.model.counts.slice[SLICE_EXPIRED] == 24,
                     $sformatf("alu_flush: the model ended %0d flows at hand-off, the timeouts give 24",
                               env.model.counts.slice[SLICE_EXPIRED]));
    jm_report::check(env.model.counts.engine[ENGINE_EVENT] > 0, "alu_flush: no packet took the event path");
  endtask

  // ---------------------------------------------------------------------------
  // Packet IDs and packet buffer run out
  // ---------------------------------------------------------------------------

  // Waits until every record has arrived or is counted as dropped at
  // admission, so that such drops do not cost the drain's whole quiet time
  task wait_released(int unsigned limit = 20000);
    longint unsigned start;
    longint unsigned drops;
    logic [31:0]     value;
    env.wait_ports_idle();
    env.wait_finished();
    start = env.cycle;
    forever begin
      drops = 0;
      for (int r = 0; r < 16; r++) begin
        if (env.scoreboard.lossy[r]) continue;
        env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_FULL), value);
        drops += value;
        env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_OVERLOAD), value);
        drops += value;
      end
      if (env.scoreboard.outstanding() <= drops && env.memory.quiet() && env.host.quiet()) break;
      if (env.cycle - start > limit) break;
      repeat (200) @(env.ctrl.monitor);
    end
    jm_report::info($sformatf("%0d records outstanding, %0d dropped at admission so far", env.scoreboard.outstanding(),
                              drops));
    repeat (2 * env.rings.poll_interval + 50) @(env.ctrl.monitor);
  endtask

  // Frames one at a time on a port, each settled before the next
  task send_settled(int port, bytes_t frame);
    void'(env.send(port, frame));
    env.wait_ports_idle();
    env.settle_frame();
  endtask

  // Every fill is held at the memory, so no packet runs and none is released.
  // First port 0 runs out of packet IDs with small frames, then kept jumbo
  // frames fill the packet buffer. Each time the fills are then answered,
  // every accepted packet must reach its verdict and record, and the block
  // must take traffic as before.
  task exhaustion();
    jm_program prog;
    int        count;
    int        one_cell;
    bring_up();
    load_program_named("alu", prog);
    for (int r = 0; r < 16; r++) begin
      if (r == 1) env.configure_ring(1, 18, 14);
      else env.configure_ring(r);
    end
    env.configure_block(0, 0, 48'd1_000_000_000, 2, 3, 8);
    go();

    // Packet IDs of port 0, then a frame on port 1, which has its own
    env.memory.r_valid_percent = 0;
    env.pool_hold();
    for (int n = 0; n < PORT_PACKET_IDS - env.pool_id_margin; n++)
      void'(env.send(0, payload_frame(n % 32, 64 + 32 * (n % 3))));
    env.wait_ports_idle();
    for (int n = 0; n < env.pool_id_margin + 16; n++) send_settled(0, payload_frame(n % 32, 64));
    send_settled(1, payload_frame(40, 64));
    count = env.expected_port[0][PORT_NO_ID];
    jm_report::info($sformatf("exhaustion: port 0 accepted %0d frames and dropped %0d as no_id",
                              env.expected_port[0][PORT_ACCEPTED], count));
    jm_report::check(count >= 16, $sformatf("exhaustion: only %0d of the 16 frames past the IDs dropped as no_id",
                                            count));
    env.memory.r_valid_percent = 100;
    env.pool_release();
    wait_released();

    // Packet buffer: 212 frames of 38 cells on four ports leave 136 of the
    // 8,192 cells. Port 2 takes jumbo frames until one is dropped, and then
    // port 3 takes frames of one cell until one is dropped. Near the limit a
    // frame is decided from the count, because only the two cells held ready
    // by each other port can be out of its reach.
    env.memory.r_valid_percent = 0;
    env.pool_hold();
    env.pool_cell_margin = 2 * 3;
    for (int n = 0; n < 212; n++) void'(env.send(n % 4, payload_frame(300 + n % 24, 9600, n % 2)));
    env.wait_ports_idle();
    count = env.expected_port[2][PORT_NO_CELL];
    for (int n = 0; n < 8 && env.expected_port[2][PORT_NO_CELL] == count; n++)
      send_settled(2, payload_frame(330 + n, 9600));
    jm_report::info($sformatf("exhaustion: %0d cells free by the count after the first no_cell drop", env.cells_free));
    count = env.expected_port[3][PORT_NO_CELL];
    one_cell = 0;
    for (int n = 0; n < 48 && env.expected_port[3][PORT_NO_CELL] == count; n++) begin
      send_settled(3, payload_frame(340 + n, 64));
      if (env.expected_port[3][PORT_NO_CELL] == count) one_cell++;
    end
    send_settled(0, payload_frame(399, 9600));
    count = 0;
    for (int p = 0; p < 4; p++) count += env.expected_port[p][PORT_NO_CELL];
    jm_report::info($sformatf("exhaustion: then %0d frames of one cell accepted, %0d cells free by the count, %0d frames dropped as no_cell",
                              one_cell, env.cells_free, count));
    jm_report::check(count >= 3, $sformatf("exhaustion: only %0d frames dropped as no_cell", count));
    env.memory.r_valid_percent = 100;
    env.pool_release();
    wait_released();

    // Recovery on every port
    for (int n = 0; n < 24; n++)
      void'(env.send(n % 4, payload_frame(n % 20, (n % 6 == 0) ? 9600 : 64 + 61 * n, n % 2), -1, 1));
    wait_released();
    env.set_enable(0);
    env.flush_and_check_table();
    env.final_quiet = 1000;
  endtask

  // ---------------------------------------------------------------------------
  // Every counter after a mixed run
  // ---------------------------------------------------------------------------

  function longint unsigned bucket_block(const ref bytes_t frame);
    parse_result_t parsed = parse_frame(frame);
    return (TABLE_BASE >> 8) + env.model.table_model.bucket_of(parsed.key);
  endfunction

  function string key_name(const ref bytes_t frame);
    parse_result_t parsed = parse_frame(frame);
    return $sformatf("%h", parsed.key);
  endfunction

  // A ring register write that the block must refuse
  task ring_write_refused(int r, logic [15:0] offset, logic [31:0] data);
    logic [1:0]  response;
    logic [31:0] status;
    env.csr.write(ring_register(r, offset), data, response);
    jm_report::check(response == 2'b10, $sformatf("ring %0d register %02h written while enabled: response %0d", r,
                                                  offset, response));
    env.config_rejected++;
    env.csr.read_ok(ring_register(r, RING_STATUS), status);
    jm_report::check(status[1], $sformatf("ring %0d: RING_STATUS %08h without CONFIG_REJECTED", r, status));
  endtask

  // Frame indexes follow the layout in make_cases.py: 0-3 ARP, 4-7 malformed,
  // 8-40 paths 1 to 11, 41-45 one bucket, 46-47 fill errors, 48 write-back error
  task counters();
    localparam int FULL_RING = 10;
    localparam int OFF_RING = 9;
    jm_program       prog;
    jm_pcap_frame    frames[$];
    bytes_t          runt;
    bytes_t          giant;
    bytes_t          largest;
    logic [31:0]     status;
    longint unsigned timeout = 1_000_000;

    bring_up();
    if (!read_case("counters.pcap", frames)) return;
    load_program_named("counters", prog);
    for (int r = 0; r < 16; r++) if (r != OFF_RING && r != FULL_RING) env.configure_ring(r);
    env.configure_ring(FULL_RING, 12, 8);
    env.rings.rings[FULL_RING].consume = 0;
    env.scoreboard.lossy[FULL_RING] = 1;
    env.ring_capacity[FULL_RING] = (1 << 8) / DESCRIPTOR_BYTES;
    env.configure_block(1, 30, timeout, 2, 3);

    // Before enable a port resynchronizes on its first frame and drops the next
    void'(env.send(0, frames[8].data));
    void'(env.send(0, frames[9].data));
    void'(env.send(1, frames[10].data));
    env.wait_ports_idle();
    go();

    // Frames without a flow, four handed off together, three times
    for (int round = 0; round < 3; round++) begin
      env.wait_ports_idle();
      for (int p = 0; p < 4; p++) void'(env.send(p, frames[p].data, p));
      env.wait_ports_idle();
      for (int p = 0; p < 4; p++) void'(env.send(p, frames[4+p].data, 4 + p));
    end

    // Every path twice, then the full ring offered 24 records of one length
    for (int pass = 0; pass < 2; pass++)
      for (int i = 8; i <= 40; i++) void'(env.send(i % 4, frames[i].data, i, 2));
    for (int pass = 0; pass < 6; pass++)
      for (int i = 35; i <= 37; i++) void'(env.send(i % 4, frames[i].data, i, 1));

    // Ingress drops between good frames
    for (int k = 0; k < 55; k++) runt.push_back(8'(k));
    largest = frames[8].data;
    while (largest.size() < 9596) largest.push_back(8'h5A);
    giant = largest;
    giant.push_back(8'h5B);
    void'(env.send(0, runt, -1, 1, 0, 0));
    void'(env.send(1, frames[9].data, -1, 0, 1));
    void'(env.send(2, giant, -1, 3));
    void'(env.send(3, largest, -1, 0));

    // Two flows of the shared bucket, one after the other, and the flow
    // whose write-back will fail
    env.wait_drained();
    void'(env.send(0, frames[41].data, 41));
    env.wait_drained();
    void'(env.send(1, frames[42].data, 42));
    void'(env.send(2, frames[48].data, 48));

    // Configuration of enabled rings is refused
    ring_write_refused(1, RING_DATA_BASE_LO, 32'h0);
    ring_write_refused(2, RING_DESC_SIZE, 32'd9);
    env.csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(status[5], $sformatf("IRQ_STATUS %08h without CONFIG_REJECTED", status));
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h20);
    env.wait_drained();

    // The flush writes flow 48 back into an error response
    env.set_enable(0);
    env.memory.fail_write[bucket_block(frames[48].data)] = 1;
    env.flush_and_check_table();
    env.memory.fail_write.delete();

    // Every stored flow has now expired: the next three of the shared bucket
    // reclaim both ways and then find none, two old flows end at hand-off
    env.advance_time(2 * timeout);
    go();
    for (int i = 43; i <= 45; i++) void'(env.send(i % 4, frames[i].data, i, 2));
    void'(env.send(0, frames[8].data, 8, 2));
    void'(env.send(1, frames[38].data, 38, 2));
    env.wait_drained();

    // Fill errors: two packets of one flow and one of another
    env.csr.write_ok(CSR_IRQ_STATUS, 32'hFFFF_FFFF);
    env.memory.fail_read[bucket_block(frames[46].data)] = 1;
    env.memory.fail_read[bucket_block(frames[47].data)] = 1;
    env.model.fill_errors[key_name(frames[46].data)] = 2;
    env.model.fill_errors[key_name(frames[47].data)] = 1;
    void'(env.send(2, frames[46].data, 46));
    void'(env.send(3, frames[46].data, 46));
    void'(env.send(1, frames[47].data, 47));
    env.wait_drained();
    env.memory.fail_read.delete();
    env.csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(status[3], $sformatf("IRQ_STATUS %08h without FLOW_BUS_ERROR after fill errors", status));
    void'(env.send(0, frames[46].data, 46));

    // Four more frames without a flow handed off together
    env.wait_ports_idle();
    for (int p = 0; p < 4; p++) void'(env.send(p, frames[3-p].data, 3 - p));
    env.wait_drained();
    env.tshark_check({cases_dir, "/counters.pcap"});
    env.check_every_counter();
  endtask

  // ---------------------------------------------------------------------------
  // Host bus errors and ring interrupts
  // ---------------------------------------------------------------------------

  task host_bus_error();
    logic [31:0]     status;
    longint unsigned slave_errors = 0;
    longint unsigned decode_errors = 0;
    bring_up();
    env.load_program(keep_all());
    env.configure_ring(0);
    env.configure_block(1);
    env.irq_enable = 32'h10;
    env.csr.write_ok(CSR_IRQ_ENABLE, env.irq_enable);
    go();

    // SLVERR on part of the second data block, DECERR on the second descriptor block
    env.host.fail_write[(HOST_DATA_BASE + 4096) >> 8] = 1;
    env.host.fail_write[(HOST_DESC_BASE + 256) >> 8] = 1;
    env.host.fail_code[(HOST_DESC_BASE + 256) >> 8] = 2'b11;
    for (int n = 0; n < 60; n++) void'(env.send(n % 4, flow_frame(n, 250), -1, 2));
    env.wait_drained();
    foreach (env.host.failed_writes[i]) begin
      if (env.host.failed_writes[i].response == 2'b10) slave_errors++;
      else decode_errors++;
    end
    jm_report::info($sformatf("host_bus_error: %0d SLVERR and %0d DECERR responses given", slave_errors, decode_errors));
    if (slave_errors == 0 || decode_errors == 0) jm_report::error("host_bus_error: an error response was never given");
    env.csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(status[4], $sformatf("IRQ_STATUS %08h without HOST_BUS_ERROR", status));
    jm_report::check(env.ctrl.monitor.irq_block === 1'b1, "irq_block low with HOST_BUS_ERROR enabled and set");
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h10);
    repeat (4) @(env.ctrl.monitor);
    jm_report::check(env.ctrl.monitor.irq_block === 1'b0, "irq_block high after HOST_BUS_ERROR was cleared");

    // The ring carries on with answered writes
    env.host.fail_write.delete();
    env.host.fail_code.delete();
    for (int n = 60; n < 90; n++) void'(env.send(n % 4, flow_frame(n, 250), -1, 2));
    env.wait_drained();
    env.csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(!status[4], $sformatf("IRQ_STATUS %08h: HOST_BUS_ERROR set again without an error", status));
    env.check_every_counter();
  endtask

  // Sends one frame to ring 0 and waits until its descriptor is answered
  task deliver_one(int n, output time at);
    longint unsigned previous = env.rings.delivered[0];
    void'(env.send(n % 4, flow_frame(n, 100)));
    while (env.rings.delivered[0] == previous) @(env.ctrl.monitor);
    at = env.rings.delivery_time[0][$];
  endtask

  // One rise of irq_ring[0] since the count given, within a window after a time
  function void check_rise(int rises_before, time since, int earliest, int latest, string what);
    int cycles;
    if (env.irq_rise[0].size() != rises_before + 1) begin
      jm_report::error($sformatf("%s: irq_ring[0] rose %0d times, expected once", what,
                                 env.irq_rise[0].size() - rises_before));
      return;
    end
    cycles = int'((longint'(env.irq_rise[0][$]) - longint'(since)) / longint'(CLOCK_PS));
    jm_report::info($sformatf("%s: irq_ring[0] rose %0d cycles after the reference", what, cycles));
    if (cycles < earliest || cycles > latest)
      jm_report::error($sformatf("%s: irq_ring[0] rose %0d cycles after the reference, expected %0d to %0d", what,
                                 cycles, earliest, latest));
  endfunction

  task clear_ring_irq();
    int falls = env.irq_fall[0].size();
    env.csr.write_ok(ring_register(0, RING_IRQ), 1);
    repeat (4) @(env.ctrl.monitor);
    jm_report::check(env.ctrl.monitor.irq_ring[0] === 1'b0 && env.irq_fall[0].size() == falls + 1,
                     "irq_ring[0] did not fall once after RING_IRQ was cleared");
  endtask

  // Interrupt moderation: the count, the timer, both, and neither. A rise may
  // come in the cycle of the answer that sets RING_IRQ and up to the two
  // cycles that the output follows its source, plus the register stage.
  task ring_irq();
    localparam int TIMER = 2000;
    time         at;
    time         first;
    int          rises;
    logic [31:0] value;
    int          n = 0;
    bring_up();
    env.load_program(keep_all());
    env.configure_ring(0, 16, 12, 0, TIMER);
    env.configure_block(1);
    go();

    // Timer alone: from the first descriptor after the clear, and stopped by a clear
    rises = env.irq_rise[0].size();
    deliver_one(n++, first);
    repeat (300) @(env.ctrl.monitor);
    deliver_one(n++, at);
    repeat (TIMER + 20) @(env.ctrl.monitor);
    check_rise(rises, first, TIMER - 1, TIMER + 4, "timer of 2000 cycles");
    clear_ring_irq();
    rises = env.irq_rise[0].size();
    repeat (2 * TIMER) @(env.ctrl.monitor);
    jm_report::check(env.irq_rise[0].size() == rises, "irq_ring[0] rose after a clear without a descriptor");

    // Count of five, twice, the second after a clear restarts the count
    env.csr.write_ok(ring_register(0, RING_IRQ_TIMER), 0);
    env.csr.write_ok(ring_register(0, RING_IRQ_COUNT), 5);
    for (int round = 0; round < 2; round++) begin
      rises = env.irq_rise[0].size();
      for (int k = 1; k <= 4; k++) begin
        deliver_one(n++, at);
        repeat (8) @(env.ctrl.monitor);
        if (env.irq_rise[0].size() != rises) begin
          jm_report::error($sformatf("irq_ring[0] rose at descriptor %0d of round %0d with IRQ_COUNT 5", k, round));
          rises = env.irq_rise[0].size();
          clear_ring_irq();
        end
      end
      env.csr.read_ok(ring_register(0, RING_IRQ), value);
      jm_report::check(value == 0, $sformatf("RING_IRQ[0] reads %08h after four descriptors", value));
      deliver_one(n++, at);
      repeat (8) @(env.ctrl.monitor);
      check_rise(rises, at, 0, 4, "count of 5");
      env.csr.read_ok(ring_register(0, RING_IRQ), value);
      jm_report::check(value == 1, $sformatf("RING_IRQ[0] reads %08h after five descriptors", value));
      if (round == 0) begin
        deliver_one(n++, at);
        deliver_one(n++, at);
        repeat (8) @(env.ctrl.monitor);
        jm_report::check(env.ctrl.monitor.irq_ring[0] === 1'b1, "irq_ring[0] fell without a clear");
      end
      clear_ring_irq();
    end

    // Count of three ahead of a long timer
    env.csr.write_ok(ring_register(0, RING_IRQ_COUNT), 3);
    env.csr.write_ok(ring_register(0, RING_IRQ_TIMER), 100_000);
    rises = env.irq_rise[0].size();
    for (int k = 0; k < 3; k++) deliver_one(n++, at);
    repeat (8) @(env.ctrl.monitor);
    check_rise(rises, at, 0, 4, "count of 3 with a timer");
    clear_ring_irq();

    // Both off
    env.csr.write_ok(ring_register(0, RING_IRQ_COUNT), 0);
    env.csr.write_ok(ring_register(0, RING_IRQ_TIMER), 0);
    rises = env.irq_rise[0].size();
    for (int k = 0; k < 8; k++) deliver_one(n++, at);
    repeat (200) @(env.ctrl.monitor);
    jm_report::check(env.irq_rise[0].size() == rises, "irq_ring[0] rose with count and timer off");
    for (int r = 1; r < 16; r++)
      jm_report::check(env.irq_rise[r].size() == 0, $sformatf("irq_ring[%0d] rose without its ring enabled", r));
  endtask

  // ---------------------------------------------------------------------------
  // Targets
  // ---------------------------------------------------------------------------

  // A missed target fails the test, so that it is listed
  function void target_line(string name, real figure, string unit, bit met);
    string verdict = met ? "met" : "missed";
    $display("TARGET %s %0.2f %s %s", name, figure, unit, verdict);
    if (!met) jm_report::error($sformatf("target %s missed: %0.2f %s", name, figure, unit));
  endfunction

  // Sum of one port counter over the ports
  task read_port_counter(port_counter_e which, output longint unsigned total);
    logic [31:0] value;
    total = 0;
    for (int p = 0; p < 4; p++) begin
      env.csr.read_ok(CSR_COUNTER_BASE + 16'(32 * p + 4 * which), value);
      total += value;
    end
  endtask

  // Line-rate frames on every port: hot flows hit, the rest are new
  // Flows of one cache slice (table hash bucket bits [1:0]), from a first number
  function void flows_of_slice(int slice, int first, int count, int frame_bytes, ref int flows[$]);
    for (int flow = first; flows.size() < count; flow++) begin
      bytes_t        frame = flow_frame(flow, frame_bytes - 46, 1);
      parse_result_t parsed = parse_frame(frame);
      if ((env.model.table_model.bucket_of(parsed.key) & 3) == slice) flows.push_back(flow);
    end
  endfunction

  // A skew of s percent sends that share of the packets, hits and misses
  // alike, to slice 0 and spreads the rest evenly over slices 1 to 3
  task line_rate(string name, string program_name, int frame_bytes, int frames, int miss_percent,
                 int skew_percent = -1);
    jm_program       prog;
    int              hot = 256;
    int              fresh = 100000;
    int              hot_of[4][$];
    int              fresh_of[4][$];
    longint unsigned dropped;
    longint unsigned accepted;
    longint unsigned first_cycle;
    longint unsigned no_cell;
    real             offered;
    bring_up();
    load_program_named(program_name, prog);
    env.configure_block(0);
    go();

    // Warm the cache with the hot flows
    if (skew_percent >= 0) begin
      for (int slice = 0; slice < 4; slice++) begin
        flows_of_slice(slice, 0, hot / 4, frame_bytes, hot_of[slice]);
        flows_of_slice(slice, fresh, frames * miss_percent / 100 + 64, frame_bytes, fresh_of[slice]);
      end
      for (int f = 0; f < hot; f++) void'(env.send(f % 4, flow_frame(hot_of[f%4][f/4], frame_bytes - 46, 1), -1, 4));
    end else begin
      for (int f = 0; f < hot; f++) void'(env.send(f % 4, flow_frame(f, frame_bytes - 46, 1), -1, 4));
    end
    env.wait_drained();

    foreach (env.macs[p]) env.macs[p].pace = 1;
    first_cycle = env.cycle;
    for (int n = 0; n < frames; n++) begin
      int flow = $urandom_range(hot - 1);
      bit miss = $urandom_range(99) < miss_percent;
      if (skew_percent >= 0) begin
        int slice = ($urandom_range(99) < skew_percent) ? 0 : 1 + $urandom_range(2);
        flow = miss ? fresh_of[slice].pop_front() : hot_of[slice][$urandom_range(hot_of[slice].size() - 1)];
      end else if (miss) begin
        flow = fresh++;
      end
      void'(env.send(n % 4, flow_frame(flow, frame_bytes - 46, 1)));
    end
    env.wait_ports_idle();
    foreach (env.macs[p]) env.macs[p].pace = 0;
    offered = frames * (frame_bytes + 20) * 8.0 / ((env.cycle - first_cycle) * 2.083);
    jm_report::info($sformatf("%s: %0d frames of %0d bytes offered in %0d cycles (%0.1f Gb/s)", name, frames,
                              frame_bytes, env.cycle - first_cycle, offered));
    if (offered < 396.0) jm_report::error($sformatf("%s: offered only %0.1f Gb/s", name, offered));
    env.wait_drained();
    read_port_counter(PORT_NO_CELL, no_cell);
    read_port_counter(PORT_NO_ID, dropped);
    dropped += no_cell;
    read_port_counter(PORT_ACCEPTED, accepted);
    target_line(name, dropped, "dropped_frames", dropped == 0);
    if (dropped != 0) begin
      // The model cannot tell which frames the block dropped
      env.scoreboard.lossy = '{default: 1};
      jm_report::error($sformatf("%s: %0d of %0d frames dropped at ingress", name, dropped, accepted + dropped));
      return;
    end

    // Every flow counted its packets
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  task target_64b();
    env.max_cycles = 200_000;
    line_rate("target_64b", "touch", 64, 4000, 10);
  endtask

  // The same with 40% of the packets on one flow cache slice
  task target_64b_skew();
    env.max_cycles = 200_000;
    line_rate("target_64b_skew", "touch", 64, 4000, 10, 40);
  endtask

  task target_512b();
    env.max_cycles = 200_000;
    line_rate("target_512b", "walk16", 512, 2000, 40);
  endtask

  // Kept 1,500-byte frames at line rate on the given ports into ring 0 (2 MiB
  // of data, 1,024 descriptors), host writes answered after 1 us. The window
  // opens after the warm-up and closes when a port has started its last
  // frame. The offered rate of a port is taken between its first and last
  // frame starts in the window. Delivered traffic counts the frame bytes of capture descriptors
  // written in the window, utilization the cycles with a W beat accepted.
  task capture_load(string name, int ports, int frames_per_port, int warmup, output real delivered,
                    output real utilization, output real offered);
    longint unsigned open_cycle;
    longint unsigned close_cycle;
    longint unsigned busy_open;
    longint unsigned busy_close;
    time             open_time;
    time             close_time;
    longint unsigned bytes = 0;
    longint unsigned started = 0;
    env.max_cycles = 400_000;
    bring_up();
    env.host.write_latency = 480;
    env.host.w_ready_percent = 100;
    env.load_program(keep_all());
    env.configure_ring(0, 21, 14);
    env.configure_block(1, 0, 48'd1_000_000_000, 0, 0, 16);
    go();

    for (int p = 0; p < ports; p++) env.macs[p].pace = 1;
    for (int n = 0; n < frames_per_port; n++)
      for (int p = 0; p < ports; p++) void'(env.send(p, flow_frame((n * ports + p) % 64, 1500 - 46, 1)));
    repeat (warmup) @(env.ctrl.monitor);
    open_cycle = env.cycle;
    open_time = $time;
    busy_open = env.host.busy_write_cycles;
    while (env.macs[0].queue.size() > 0 && env.macs[ports-1].queue.size() > 0) @(env.ctrl.monitor);
    close_cycle = env.cycle;
    close_time = $time;
    busy_close = env.host.busy_write_cycles;
    offered = 0;
    for (int p = 0; p < ports; p++) begin
      time first_start = 0;
      time last_start = 0;
      int  count = 0;
      foreach (env.macs[p].start_time[i])
        if (env.macs[p].start_time[i] >= open_time && env.macs[p].start_time[i] < close_time) begin
          if (count == 0) first_start = env.macs[p].start_time[i];
          last_start = env.macs[p].start_time[i];
          count++;
        end
      started += count;
      if (count > 1) offered += (count - 1) * (1500 + WIRE_OVERHEAD_BYTES) * 8.0 / ((last_start - first_start) / 1000.0);
    end
    env.wait_ports_idle();
    foreach (env.rings.capture_written_time[i])
      if (env.rings.capture_written_time[i] > open_time && env.rings.capture_written_time[i] <= close_time)
        bytes += env.rings.capture_written_bytes[i];
    delivered = bytes * 8.0 / ((close_time - open_time) / 1000.0);
    utilization = 100.0 * (busy_close - busy_open) / (close_cycle - open_cycle);
    jm_report::info($sformatf("%s: %0d ports offered %0.1f Gb/s in a window of %0d cycles (%0t) after %0d of warm-up, %0d frames",
                              name, ports, offered, close_cycle - open_cycle, close_time - open_time, warmup,
                              started));
    env.wait_drained();
  endtask

  task target_capture();
    real delivered;
    real utilization;
    real offered;
    capture_load("target_capture", 4, 400, 4000, delivered, utilization, offered);
    target_line("target_capture_delivered", delivered, "Gb/s", delivered >= 200.0);
    target_line("target_capture_write_utilization", utilization, "%", utilization >= 90.0);
  endtask

  // Exactly 200 Gb/s offered: every record delivered, nothing dropped at admission
  task capture_200g();
    real         delivered;
    real         utilization;
    real         offered;
    logic [31:0] value;
    int          frames_per_port = 300;
    capture_load("capture_200g", 2, frames_per_port, 5000, delivered, utilization, offered);
    if (offered < 198.0 || offered > 202.0) jm_report::error($sformatf("capture_200g: offered %0.2f Gb/s", offered));
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(4 * RING_FULL), value);
    jm_report::check(value == 0, $sformatf("capture_200g: %0d records dropped as ring full", value));
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(4 * RING_OVERLOAD), value);
    jm_report::check(value == 0, $sformatf("capture_200g: %0d records dropped as overload", value));
    jm_report::check(env.scoreboard.matched[0] == 2 * frames_per_port,
                     $sformatf("capture_200g: %0d of %0d records delivered", env.scoreboard.matched[0],
                               2 * frames_per_port));
    // Frame bytes at 200 Gb/s of 1,500-byte frames on the wire are 197.4 Gb/s
    target_line("capture_200g_delivered", delivered, "Gb/s",
                env.scoreboard.matched[0] == 2 * frames_per_port && env.scoreboard.outstanding_on(0) == 0);
    jm_report::info($sformatf("capture_200g: host write-data utilization %0.1f%%", utilization));
  endtask

  // Search-to-search time of one thread after a far seek, under 4 x 100 Gb/s
  // of kept 1,500-byte frames. Each packet makes four far seeks (absolute
  // offsets 1024, 300, 1300 and 600) and one search after a hold. Times are
  // taken at the program store pins over a window after the warm-up.
  task far_seek_load();
    jm_program       prog;
    longint unsigned far_count, far_sum, far_max;
    longint unsigned near_count, near_sum, near_max;
    real             far_mean;
    real             near_mean;
    env.max_cycles = 300_000;
    bring_up();
    env.host.write_latency = 480;
    load_program_named("farload", prog);
    env.configure_ring(0, 21, 14);
    env.configure_block(0, 0, 48'd1_000_000_000, 0, 0, 16);
    go();
    foreach (env.macs[p]) env.macs[p].pace = 1;
    for (int n = 0; n < 250; n++)
      for (int p = 0; p < 4; p++) void'(env.send(p, flow_frame((n * 4 + p) % 256, 1500 - 46, 1)));
    repeat (3000) @(env.ctrl.monitor);
    jm_search_stats::clear();
    while (env.macs[0].queue.size() > 0 && env.macs[3].queue.size() > 0) @(env.ctrl.monitor);
    far_count = jm_search_stats::far_count;
    far_sum = jm_search_stats::far_sum;
    far_max = jm_search_stats::far_max;
    near_count = jm_search_stats::near_count;
    near_sum = jm_search_stats::near_sum;
    near_max = jm_search_stats::near_max;
    env.wait_ports_idle();
    foreach (env.macs[p]) env.macs[p].pace = 0;
    if (far_count == 0 || near_count == 0) begin
      jm_report::error($sformatf("far_seek_load: %0d far and %0d near searches measured", far_count, near_count));
      return;
    end
    far_mean = real'(far_sum) / far_count;
    near_mean = real'(near_sum) / near_count;
    $display("FIGURE far_seek_loop mean %0.2f max %0d cycles over %0d searches (no bound stated)", far_mean, far_max,
             far_count);
    $display("FIGURE far_seek_latency mean %0.2f max %0d cycles beyond the 12-cycle loop", far_mean - 12.0,
             far_max - 12);
    target_line("far_seek_load_near_loop", near_max, "cycles", near_max <= 12);
    jm_report::info($sformatf("far_seek_load: near searches mean %0.2f max %0d cycles over %0d searches", near_mean,
                              near_max, near_count));
    env.wait_drained();
  endtask

  // Loop time from the latency difference of two packets alone in the block
  // Latency from acceptance to descriptor of one frame, 0 when either is
  // missing
  function longint unsigned frame_latency(string name, jm_tx_frame frame);
    if (!env.accept_cycle.exists(frame.mac_time) || !env.rings.descriptor_cycle.exists(frame.mac_time)) begin
      jm_report::error($sformatf("%s: packet at %0d accepted %0d, descriptor seen %0d", name, frame.mac_time,
                                 env.accept_cycle.exists(frame.mac_time),
                                 env.rings.descriptor_cycle.exists(frame.mac_time)));
      return 0;
    end
    return env.rings.descriptor_cycle[frame.mac_time] - env.accept_cycle[frame.mac_time];
  endfunction

  // The loop program in both banks. Each bank's loop is measured alone, from
  // two packets of 10 and 410 searches, and then with a 410-search packet on
  // each bank running at once across a swap.
  task search_loop();
    jm_program       prog;
    int              budgets[2] = '{10, 410};
    longint unsigned latency[2][2];
    longint unsigned overlap[2];
    jm_tx_frame      frame;
    jm_tx_frame      long_frames[2];
    logic     [31:0] status;
    bit              done;
    real             loop[2];
    real             mixed[2];
    real             worst;
    bring_up();
    env.model.lazy = 1;
    for (int bank = 1; bank >= 0; bank--) load_bank("loop", bank, 1, 1, prog);
    env.configure_ring(0);
    env.configure_block(1, 10, 48'd1_000_000_000, 0, 0, 4);
    go();

    // Each bank alone
    for (int bank = 0; bank < 2; bank++) begin
      for (int k = 0; k < 2; k++) begin
        env.set_budget(bank, 16'(budgets[k]));
        frame = env.send(0, udp_frame(32'h0a100001, 32'h0a100002, 1, 2, 20));
        env.wait_drained();
        latency[bank][k] = frame_latency("search_loop", frame);
      end
      loop[bank] = real'(latency[bank][1] - latency[bank][0]) / (budgets[1] - budgets[0]);
      jm_report::info($sformatf("search_loop: bank %0d latency %0d cycles at %0d searches, %0d at %0d", bank,
                                latency[bank][0], budgets[0], latency[bank][1], budgets[1]));
      if (bank == 0) env.swap_banks();
    end

    // Both banks at once: a packet on bank 1, the swap back to bank 0 while
    // it runs, and a packet on bank 0 once the flip is seen
    env.set_budget(0, 16'(budgets[1]));
    long_frames[1] = env.send(0, udp_frame(32'h0a100001, 32'h0a100002, 1, 2, 20));
    while (!env.accept_cycle.exists(long_frames[1].mac_time)) @(env.ctrl.monitor);
    env.write_swap(1);
    do env.read_status(status); while (status[STATUS_ACTIVE_BANK] != 1'b0);
    long_frames[0] = env.send(1, udp_frame(32'h0a100003, 32'h0a100004, 3, 4, 20));
    env.wait_swap_done(20000, done);
    jm_report::check(done, "search_loop: no SWAP_DONE after the packet on the old bank ended");
    env.wait_drained();
    for (int bank = 0; bank < 2; bank++) begin
      overlap[bank] = frame_latency("search_loop", long_frames[bank]);
      mixed[bank]   = real'(overlap[bank] - latency[bank][0]) / (budgets[1] - budgets[0]);
    end
    if (env.rings.descriptor_cycle.exists(long_frames[1].mac_time) && env.accept_cycle.exists(long_frames[0].mac_time)
        && env.rings.descriptor_cycle[long_frames[1].mac_time] > env.accept_cycle[long_frames[0].mac_time] + 400)
      jm_bank_cover::note(BANK_LOOP_MIXED);
    else jm_report::error("search_loop: the packets of the two banks did not run at once");
    jm_report::info($sformatf("search_loop: both banks at once, %0d cycles on bank 1 and %0d on bank 0 at %0d searches",
                              overlap[1], overlap[0], budgets[1]));

    worst = loop[0];
    foreach (loop[bank]) if (loop[bank] > worst) worst = loop[bank];
    foreach (mixed[bank]) if (mixed[bank] > worst) worst = mixed[bank];
    jm_report::info($sformatf("search_loop: loop %0.2f and %0.2f cycles alone, %0.2f and %0.2f with both banks busy",
                              loop[0], loop[1], mixed[0], mixed[1]));
    target_line("search_loop", worst, "cycles", worst <= 12.0);
  endtask

  // ---------------------------------------------------------------------------
  // Window reads against a run of writes to one packet buffer bank
  // ---------------------------------------------------------------------------

  // A frame without a flow, two beats with the FCS unless it is made longer.
  // The last byte of the destination address tells the program what to do.
  static function bytes_t plain_frame(int n, logic [7:0] kind, int bytes = 60);
    bytes_t frame = '{8'h02, 8'h00, 8'h00, 8'h00, 8'h00, kind, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h04, 8'h88,
                      8'hB5};
    while (frame.size() < bytes) frame.push_back(8'(n + frame.size()));
    return frame;
  endfunction

  // Cells 16 to 19 of every 32 are given back early. They start at banks 0
  // to 3, one start bank in each free-list bank.
  static function bit early_cell(int number);
    return number % 32 >= 16 && number % 32 < 20;
  endfunction

  // A run of writes to one packet buffer bank, with window reads against it.
  // Never-used cells are handed out in order before returned ones, so port 0
  // alone walks the whole buffer: frames with a bad FCS give back at once the
  // cells that start at banks 0 to 3, and kept-waiting TCP frames hold every
  // other cell behind fills that memory does not answer. Each free-list bank
  // is then left with cells of one start bank. Two-beat frames back to back
  // on all four ports write banks 1, 2 and 3 about once a cycle each, while
  // long frames read windows in the first two beats of their later cells.
  task bank_run();
    jm_program       prog;
    int              cells[$];
    int              first;
    int              run_frames = 240;
    int              long_at[6] = '{8, 40, 72, 104, 136, 168};
    longint unsigned held = 0;
    longint unsigned longs = 0;
    longint unsigned no_cell;
    longint unsigned no_id;
    void'($value$plusargs("RUN_FRAMES=%d", run_frames));
    env.max_cycles = 200_000;
    bring_up();
    load_program_named("bankrun", prog);
    env.configure_block(0);
    go();
    jm_bank_stats::clear();
    jm_search_stats::clear();

    // Cells in the order port 0 takes them: its two ready cells, then the
    // counter past the ready cells of every port
    cells = '{0, 4};
    for (int c = 2 * 4; c < BUFFER_CELLS; c++) cells.push_back(c);

    // One frame for each run of early or held cells, 28 cells at most
    env.memory.r_valid_percent = 0;
    first = 0;
    while (first < cells.size()) begin
      int count = 1;
      bit early = early_cell(cells[first]);
      while (first + count < cells.size() && early_cell(cells[first+count]) == early) count++;
      if (early) begin
        void'(env.send(0, plain_frame(first, 8'h03, count * BUFFER_CELL_BYTES - 20), -1, 0, 1));
      end else begin
        void'(env.send(0, tcp_frame(32'h0a200000 + held % 8, 32'h0a210001, 16'(held % 8), 16'd80,
                                    count * BUFFER_CELL_BYTES - 74), -1, 0));
        held++;
      end
      first += count;
    end
    env.wait_ports_idle();
    jm_report::info($sformatf("bank_run: %0d frames of port 0 wait on their fills", held));

    // The run, long frames staggered over the ports
    for (int n = 0; n < run_frames; n++)
      for (int p = 0; p < 4; p++) begin
        bit long_frame = 0;
        foreach (long_at[i]) if (n == long_at[i] + 4 * p) long_frame = 1;
        if (long_frame) begin
          void'(env.send(p, plain_frame(n, 8'h05, 1496), -1, 0));
          longs++;
        end else begin
          void'(env.send(p, plain_frame(n, 8'h03), -1, 0));
        end
      end
    env.wait_ports_idle();
    repeat (2000) @(env.ctrl.monitor);
    env.memory.r_valid_percent = 100;
    env.wait_drained();

    read_port_counter(PORT_NO_CELL, no_cell);
    read_port_counter(PORT_NO_ID, no_id);
    $display("FIGURE bank_run window read latency max %0d cycles over %0d reads alone, %0d over all %0d reads",
             jm_bank_stats::alone_latency_max, jm_bank_stats::alone_reads, jm_bank_stats::latency_max,
             jm_bank_stats::reads);
    $display("FIGURE bank_run longest run of writes to one bank %0d cycles (bank %0d, cycle %0d)",
             jm_bank_stats::run_max, jm_bank_stats::run_max_bank, jm_bank_stats::run_max_cycle);
    jm_report::check(no_cell == 0 && no_id == 0, $sformatf("bank_run: %0d frames dropped as no_cell and %0d as no_id",
                                                           no_cell, no_id));
    jm_report::check(jm_search_stats::far_count >= 16 * longs,
                     $sformatf("bank_run: %0d searches after a far seek, %0d long frames make 16 each",
                               jm_search_stats::far_count, longs));
  endtask

  `include "jm_tb_bank_tests.svh"
  `include "jm_tb_ring_churn.svh"
  `include "jm_tb_swap_random.svh"
  `include "jm_tb_front_tests.svh"
  `include "jm_tb_flow_tests.svh"

  // ---------------------------------------------------------------------------
  // Dispatch
  // ---------------------------------------------------------------------------

  task run(string name);
    env.test_name = name;
    case (name)
      "smoke": smoke();
      "cellcount": cellcount();
      "pattern1": pattern1();
      "pattern2": pattern2();
      "nonflow_mix": nonflow_mix();
      "parse_probe": parse_probe();
      "probe": probe();
      "budget_nomatch_stack": budget_nomatch_stack();
      "reset_mid_frame": reset_mid_frame();
      "reset_alone": reset_alone();
      "ring_full_rewrite": ring_full_rewrite();
      "ring_disable_reconfig": ring_disable_reconfig();
      "ring_churn": ring_churn();
      "fill_reorder": fill_reorder();
      "insert_order": insert_order();
      "slice_stall_order": slice_stall_order();
      "aging": aging();
      "far_seek": far_seek();
      "bidir_conversations": bidir_conversations();
      "insert_curve": insert_curve();
      "target_64b": target_64b();
      "target_512b": target_512b();
      "target_64b_skew": target_64b_skew();
      "target_capture": target_capture();
      "capture_200g": capture_200g();
      "far_seek_load": far_seek_load();
      "search_loop": search_loop();
      "counters": counters();
      "host_bus_error": host_bus_error();
      "ring_irq": ring_irq();
      "alu_flush": alu_flush();
      "exhaustion": exhaustion();
      "bank_run": bank_run();
      "bank_swap_line_rate": bank_swap_line_rate();
      "bank_program_restart": bank_program_restart();
      "bank_standby_junk": bank_standby_junk();
      "bank_refusals": bank_refusals();
      "bank_runaway": bank_runaway();
      "bank_swap_handoff": bank_swap_handoff();
      "bank_swap_update": bank_swap_update();
      "bank_reset_pending": bank_reset_pending();
      "bank_back_to_back": bank_back_to_back();
      "bank_ring_full": bank_ring_full();
      "bank_swap_random": bank_swap_random();
      "parse_short_l4": parse_short_l4();
      "drop_class_order": drop_class_order();
      "fill_interleave": fill_interleave();
      "clear_cached": clear_cached();
      default: begin
        jm_report::error($sformatf("unknown test '%s'", name));
        env.finish_now();
      end
    endcase
    env.finish();
  endtask
endclass
