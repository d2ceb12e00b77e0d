// =============================================================================
// jm_tb_front_tests.svh : short transport headers and ingress drop classes
// =============================================================================

// Included inside class jm_tests

  // ---------------------------------------------------------------------------
  // parse_short_l4
  // ---------------------------------------------------------------------------

  // Whether the transport header of a frame of short_l4.pcap is cut, by the
  // byte count of the parser's header rule, from the frame's own bytes
  static function bit transport_cut(const ref bytes_t frame, output int l3_offset);
    int          tags = 0;
    logic [15:0] ether_type = get16(frame, 12);
    int          l4_offset;
    logic [7:0]  protocol;
    bit          later_fragment = 0;
    while (tags < 2 && (ether_type == 16'h8100 || ether_type == 16'h88A8)) begin
      tags++;
      ether_type = get16(frame, 12 + 4 * tags);
    end
    l3_offset = 14 + 4 * tags;
    if (ether_type == 16'h0800) begin
      l4_offset = l3_offset + 4 * (frame[l3_offset] & 8'h0F);
      protocol = frame[l3_offset+9];
      later_fragment = get16(frame, l3_offset + 6) & 16'h1FFF ? 1'b1 : 1'b0;
    end else begin
      l4_offset = l3_offset + 40;
      protocol = frame[l3_offset+6];
    end
    if (later_fragment) return l4_offset > frame.size();
    if (protocol == 8'd6) return l4_offset + 13 > frame.size();
    return l4_offset + 4 > frame.size();
  endfunction

  // Every frame runs the parse-report program, which sends its flow class,
  // l4_offset and payload_offset as events, and keeps it with l3_offset in
  // G0 and F0 in G3 on ring 4 with a flow or ring 5 without. The model's
  // parse of each frame is first held against the header rule.
  task parse_short_l4();
    jm_program    prog;
    jm_pcap_frame frames[$];
    int           cut = 0;
    int           whole = 0;
    bring_up();
    load_program_named("nonflow", prog);
    env.configure_ring(4);
    env.configure_ring(5);
    env.configure_ring(6);
    env.configure_block(0, 0, 48'd1_000_000_000, 6);
    go();
    if (!read_case("short_l4.pcap", frames)) return;

    // Model against the rule
    foreach (frames[i]) begin
      bytes_t        data = frames[i].data;
      parse_result_t parsed;
      int            l3_offset;
      bit            short_header;
      append_fcs(data);
      parsed = parse_frame(data);
      short_header = transport_cut(data, l3_offset);
      if (short_header) begin
        cut++;
        jm_report::check(parsed.parse.flow_class.l2 == l2_type_e'((l3_offset - 14) / 4) &&
                         parsed.parse.flow_class.l3 == L3_MALFORMED && parsed.parse.flow_class.l4 == L4_NONE &&
                         !parsed.parse.flow_class.fragment && !parsed.parse.flow_class.later_fragment &&
                         !parsed.parse.flow_class.ip_options && parsed.parse.flow_class.truncated &&
                         !parsed.parse.flow_valid &&
                         parsed.parse.l3_offset == 8'(l3_offset) && parsed.parse.l4_offset == 8'(l3_offset) &&
                         parsed.parse.payload_offset == 8'(l3_offset) && parsed.key == '0,
                         $sformatf("short_l4 frame %0d of %0d bytes: model parse %p for a cut header", i, data.size(),
                                   parsed.parse));
      end else begin
        whole++;
        jm_report::check(parsed.parse.flow_valid && parsed.parse.flow_class.l3 inside {L3_IPV4, L3_IPV6},
                         $sformatf("short_l4 frame %0d of %0d bytes: model parse %p for a whole header", i, data.size(),
                                   parsed.parse));
      end
    end
    jm_report::info($sformatf("short_l4: %0d frames with the transport header cut, %0d whole", cut, whole));
    jm_report::check(cut >= 150 && whole >= 100, "short_l4.pcap holds too few frames on either side of the limit");

    // Lengths of 60 bytes and up, FCS included and no padding. Four frames
    // at a time, so that the event records are not dropped as overload.
    foreach (frames[i]) begin
      bytes_t data = frames[i].data;
      append_fcs(data);
      void'(env.send(i % 4, data, i, $urandom_range(4), 0, 0));
      if (i % 4 == 3) begin
        env.wait_ports_idle();
        repeat (300) @(env.ctrl.monitor);
      end
    end
    env.wait_drained();
    env.tshark_check({cases_dir, "/short_l4.pcap"});
  endtask

  // ---------------------------------------------------------------------------
  // drop_class_order
  // ---------------------------------------------------------------------------

  // One frame alone on a port, and the one port counter it must move
  task expect_class(int port, bytes_t data, port_counter_e expected, string what, bit fcs_error = 0,
                    bit add_fcs = 1);
    logic [31:0] start_counts[8];
    logic [31:0] end_counts[8];
    string       moves = "";
    bit          wrong = 0;
    for (int c = 0; c < 8; c++) env.csr.read_ok(CSR_COUNTER_BASE + 16'(32 * port + 4 * c), start_counts[c]);
    void'(env.send(port, data, -1, 0, fcs_error, add_fcs));
    env.wait_ports_idle();
    env.settle_frame();
    repeat (16) @(env.ctrl.monitor);
    for (int c = 0; c < 8; c++) begin
      env.csr.read_ok(CSR_COUNTER_BASE + 16'(32 * port + 4 * c), end_counts[c]);
      if (end_counts[c] != start_counts[c]) moves = {moves, $sformatf(" %s +%0d", jm_env::counter_name("port", c),
                                                           end_counts[c] - start_counts[c])};
      if (end_counts[c] - start_counts[c] != ((c == int'(expected)) ? 1 : 0)) wrong = 1;
    end
    if (wrong)
      jm_report::error($sformatf("port %0d, %s: expected %s +1, observed%s", port, what,
                                 jm_env::counter_name("port", expected), (moves == "") ? " no count" : moves));
    else jm_report::info($sformatf("port %0d, %s: counted as %s", port, what, jm_env::counter_name("port", expected)));
  endtask

  // A frame that fails several checks, in each class ahead of no_cell and no_id
  task expect_first_classes(int port, int flow, string limit);
    bytes_t runt_two;
    bytes_t runt_one;
    for (int k = 0; k < 59; k++) runt_two.push_back(8'(k));
    for (int k = 0; k < 20; k++) runt_one.push_back(8'(k));
    expect_class(port, payload_frame(flow, 9700), PORT_GIANT, {"giant of 9,700 bytes with ", limit});
    expect_class(port, payload_frame(flow + 1, 9604, 1), PORT_GIANT,
                 {"giant of 9,604 bytes with a bad FCS and ", limit}, 1);
    expect_class(port, payload_frame(flow + 2, 64), PORT_BAD_FCS, {"bad FCS of 64 bytes with ", limit}, 1);
    expect_class(port, payload_frame(flow + 3, 1500), PORT_BAD_FCS, {"bad FCS of 1,500 bytes with ", limit}, 1);
    expect_class(port, payload_frame(flow + 4, 9600), PORT_BAD_FCS, {"bad FCS of 9,600 bytes with ", limit}, 1);
    expect_class(port, runt_two, PORT_RUNT, {"runt of 59 bytes in two beats with ", limit}, 0, 0);
    expect_class(port, runt_two, PORT_RUNT, {"runt of 59 bytes with a bad FCS and ", limit}, 1, 0);
    expect_class(port, runt_one, PORT_RUNT, {"runt of 20 bytes in one beat with ", limit}, 0, 0);
  endtask

  // Fills are held at the memory, so no packet with a flow is released.
  // Port 0 first runs out of packet IDs, then the packet buffer is filled
  // until port 2 drops a jumbo frame and port 3 a frame of one cell. A port
  // that has just dropped a good frame as no_id or no_cell then takes giant,
  // bad-FCS and runt frames, which must be counted in those classes, and one
  // more good frame, which must meet the same limit again.
  task drop_class_order();
    jm_program prog;
    int        count;
    bring_up();
    load_program_named("alu", prog);
    for (int r = 0; r < 16; r++) begin
      if (r == 1) env.configure_ring(1, 18, 14);
      else env.configure_ring(r);
    end
    env.configure_block(0, 0, 48'd1_000_000_000, 2, 3, 8);
    go();

    // Packet IDs of port 0
    env.memory.r_valid_percent = 0;
    env.pool_hold();
    for (int n = 0; n < PORT_PACKET_IDS - env.pool_id_margin; n++)
      void'(env.send(0, payload_frame(n % 32, 64 + 32 * (n % 3))));
    env.wait_ports_idle();
    count = env.expected_port[0][PORT_NO_ID];
    for (int n = 0; n < env.pool_id_margin + 16 && env.expected_port[0][PORT_NO_ID] == count; n++)
      send_settled(0, payload_frame(n % 32, 64));
    if (env.expected_port[0][PORT_NO_ID] == count) begin
      jm_report::error("drop_class_order: port 0 never dropped a frame as no_id");
      return;
    end
    expect_first_classes(0, 500, "no packet ID free");
    expect_class(0, payload_frame(3, 64), PORT_NO_ID, "frame of 64 bytes with no packet ID free");
    expect_class(1, payload_frame(40, 64), PORT_ACCEPTED, "frame of 64 bytes beside the empty pool of port 0");
    env.memory.r_valid_percent = 100;
    env.pool_release();
    wait_released();

    // Packet buffer: 212 frames of 38 cells leave 136 of the 8,192 cells
    env.memory.r_valid_percent = 0;
    env.pool_hold();
    env.pool_cell_margin = 2 * 3;
    for (int n = 0; n < 212; n++) void'(env.send(n % 4, payload_frame(300 + n % 24, 9600, n % 2)));
    env.wait_ports_idle();
    count = env.expected_port[2][PORT_NO_CELL];
    for (int n = 0; n < 8 && env.expected_port[2][PORT_NO_CELL] == count; n++)
      send_settled(2, payload_frame(330 + n, 9600));
    if (env.expected_port[2][PORT_NO_CELL] == count) begin
      jm_report::error("drop_class_order: port 2 never dropped a jumbo frame as no_cell");
      return;
    end

    // Frames of one cell until port 3 finds none. No free cell then lies
    // outside the stashes, and the stash of port 3 is empty.
    count = env.expected_port[3][PORT_NO_CELL];
    for (int n = 0; n < 64 && env.expected_port[3][PORT_NO_CELL] == count; n++) send_settled(3, payload_frame(340 + n, 64));
    if (env.expected_port[3][PORT_NO_CELL] == count) begin
      jm_report::error("drop_class_order: port 3 never dropped a frame of one cell as no_cell");
      return;
    end
    expect_first_classes(3, 540, "no cell free");
    expect_class(3, payload_frame(4, 64), PORT_NO_CELL, "frame of 64 bytes with no cell free");

    // Port 2 reaches at most the two cells of its own stash, so frames of
    // 38 cells run out at their first beat or soon after
    expect_class(2, payload_frame(520, 9700), PORT_GIANT, "giant of 9,700 bytes with at most two cells free");
    expect_class(2, payload_frame(521, 9600), PORT_BAD_FCS, "bad FCS of 9,600 bytes with at most two cells free", 1);
    expect_class(2, payload_frame(522, 9600), PORT_NO_CELL, "frame of 9,600 bytes with at most two cells free");
    env.memory.r_valid_percent = 100;
    env.pool_release();
    wait_released();

    // Recovery on every port
    for (int n = 0; n < 8; n++) void'(env.send(n % 4, payload_frame(n % 20, (n % 4 == 0) ? 9600 : 64 + 61 * n), -1, 1));
    wait_released();
    env.set_enable(0);
    env.flush_and_check_table();
    env.final_quiet = 1000;
  endtask
