// =============================================================================
// jm_tb_bank_tests.svh : top-level tests of the two program banks
// =============================================================================

// Included inside class jm_tests

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------

  localparam reg_t MARK_A = 32'hA0;
  localparam reg_t MARK_B = 32'hB0;
  localparam int   MARK_RING = 1;
  localparam int   EVENT_RING = 2;
  localparam int   LOOP_ENTRY = 40;
  localparam int   MARK_ENTRY = 1;

  function jm_program read_program(string name);
    string     error;
    jm_program prog = new();
    if (!prog.load({programs_dir, "/", name, ".hex"}, error)) jm_report::error(error);
    return prog;
  endfunction

  // A program file into a bank, with its PROGRAM and budget settings
  task load_bank(string name, int bank, int number, bit default_keep, output jm_program prog);
    prog = read_program(name);
    prog.number = program_t'(number);
    prog.default_keep = default_keep;
    env.load_program(prog, bank);
  endtask

  // Both mark programs, the captures to MARK_RING and the events to the
  // given ring (a disabled one drops them). Ring 0 takes the packets that end
  // with the default verdict, the runaways.
  task start_marks(int number_a, int number_b, int event_ring = 15, int data_log2 = 18, int desc_log2 = 14);
    jm_program prog;
    bring_up();
    env.model.lazy = 1;
    load_bank("mark_a", 0, number_a, 1, prog);
    load_bank("mark_b", 1, number_b, 1, prog);
    env.configure_ring(0);
    env.configure_ring(MARK_RING, data_log2, desc_log2);
    if (event_ring != 15) env.configure_ring(event_ring);
    env.configure_block(1, 0, 48'd1_000_000_000, event_ring, 15);
    go();
  endtask

  // A frame of flow f with some payload
  function bytes_t mark_frame(int flow, int payload_bytes = 200);
    return flow_frame(flow, payload_bytes, flow % 3 == 0);
  endfunction

  // A frame whose program loops until its loop entry or its budget ends it
  function bytes_t runaway_frame(int n);
    return plain_frame(n, 8'h99);
  endfunction

  // Sum of the engines' finished counters
  task read_finished(output longint unsigned total);
    logic [31:0] value;
    total = 0;
    for (int e = 0; e < 4; e++) begin
      env.csr.read_ok(CSR_COUNTER_BASE + 16'h80 + 16'(32 * e), value);
      total += value;
    end
  endtask

  // Starts a packet that runs away on the active bank and, with no other
  // traffic, checks that it has not ended after a while
  task start_runaway(int n, bit alone = 1);
    longint unsigned finished;
    void'(env.send(n % 4, runaway_frame(n), -1, 2));
    env.wait_ports_idle();
    repeat (600) @(env.ctrl.monitor);
    if (!alone) return;
    read_finished(finished);
    jm_report::check(finished + 1 == env.model.counts.engine[ENGINE_FINISHED],
                     $sformatf("runaway: %0d packets finished of %0d accepted, expected all but the runaway", finished,
                               env.model.counts.engine[ENGINE_FINISHED]));
  endtask

  task expect_status(logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] status;
    env.read_status(status);
    jm_report::check((status & mask) == value, $sformatf("%s: STATUS %08h, expected %08h under mask %08h", what, status,
                                                         value, mask));
  endtask

  // Pending swap with the new bank active
  task expect_pending(string what);
    logic [31:0] mask = (32'h1 << STATUS_SWAP_PENDING) | (32'h1 << STATUS_SWAP_DONE) | (32'h1 << STATUS_ACTIVE_BANK);
    expect_status(mask, (32'h1 << STATUS_SWAP_PENDING) | (32'(env.model.active_bank()) << STATUS_ACTIVE_BANK), what);
  endtask

  // A write that must be refused with SLVERR and flag BANK_REJECTED
  task write_refused(logic [15:0] address, logic [31:0] data, string what);
    logic [1:0] response;
    env.csr.write(address, data, response);
    jm_report::check(response == 2'b10, $sformatf("%s: write %04h = %08h got response %0d, expected SLVERR", what, address,
                                                  data, response));
    env.check_irq(32'h1 << IRQ_BANK_REJECTED, 0, what);
    jm_bank_cover::note(BANK_OLD_WRITE_REFUSED);
  endtask

  // A write that must be taken without BANK_REJECTED
  task write_taken(logic [15:0] address, logic [31:0] data, string what);
    env.csr.write_ok(address, data);
    env.check_irq(0, 32'h1 << IRQ_BANK_REJECTED, what);
  endtask

  // Records of a ring: G0 names the bank, and a flow's records, in the order
  // of their MAC times, change bank no more often than swaps were taken
  function void check_marks(int ring, reg_t marks[2], int swaps, output longint unsigned on_bank[2]);
    int bank_at[int][longint unsigned];
    int worst = 0;
    on_bank = '{0, 0};
    foreach (env.rings.rings[ring].received[i]) begin
      jm_record record = env.rings.rings[ring].received[i];
      trailer_t trailer;
      if (record.kind != KIND_CAPTURE) continue;
      trailer = trailer_t'(unpack_bytes(record.bytes, record.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      on_bank[trailer.flags.bank]++;

      // Frames without a flow are the runaways, which end before the mark
      if (!trailer.flags.flow_valid) continue;
      if (trailer.globals[0] != marks[trailer.flags.bank])
        jm_report::error($sformatf("ring %0d: %s on bank %0d carries G0 %08h, expected %08h", ring, record.label,
                                   trailer.flags.bank, trailer.globals[0], marks[trailer.flags.bank]));
      if (!trailer.flags.transient) bank_at[int'(trailer.flow_index)][trailer.mac_time] = trailer.flags.bank;
    end
    foreach (bank_at[flow]) begin
      int changes = 0;
      int last = -1;
      int row[longint unsigned] = bank_at[flow];
      foreach (row[mac_time]) begin
        if (last >= 0 && row[mac_time] != last) changes++;
        last = row[mac_time];
      end
      if (changes > worst) worst = changes;
    end
    jm_report::info($sformatf("ring %0d: %0d records on bank 0, %0d on bank 1, %0d flows, at most %0d bank changes a flow",
                              ring, on_bank[0], on_bank[1], bank_at.num(), worst));
    if (worst > swaps)
      jm_report::error($sformatf("ring %0d: a flow changed bank %0d times over %0d swaps", ring, worst, swaps));
  endfunction

  // ---------------------------------------------------------------------------
  // Swap under four-port line rate
  // ---------------------------------------------------------------------------

  task bank_swap_line_rate();
    int              frames = 2400;
    int              flows = 96;
    longint unsigned first_cycle;
    longint unsigned on_bank[2];
    longint unsigned no_cell;
    longint unsigned no_id;
    real             offered;
    env.max_cycles = 300_000;
    start_marks(3, 3);
    for (int f = 0; f < flows; f++) void'(env.send(f % 4, mark_frame(f, 466), -1, 2));
    env.wait_drained();

    // 512-byte frames paced at 100 Gb/s on every port; the swap a third in
    foreach (env.macs[p]) env.macs[p].pace = 1;
    first_cycle = env.cycle;
    for (int n = 0; n < frames; n++) void'(env.send(n % 4, mark_frame(n % flows, 466)));
    while (env.macs[0].sent < frames / 12) @(env.ctrl.monitor);
    env.swap_banks();
    jm_report::check(env.macs[0].queue.size() > 0, "bank_swap_line_rate: the swap ended after the traffic");
    if (env.macs[0].queue.size() > 0) jm_bank_cover::note(BANK_SWAP_LINE_RATE);
    env.wait_ports_idle();
    foreach (env.macs[p]) env.macs[p].pace = 0;
    offered = frames * (512 + 20) * 8.0 / ((env.cycle - first_cycle) * 2.083);
    jm_report::info($sformatf("bank_swap_line_rate: %0d frames offered in %0d cycles (%0.1f Gb/s), swap done at cycle %0d",
                              frames, env.cycle - first_cycle, offered, env.swap_done_cycles[0]));
    if (offered < 396.0) jm_report::error($sformatf("bank_swap_line_rate: offered only %0.1f Gb/s", offered));
    env.wait_drained();
    read_port_counter(PORT_NO_CELL, no_cell);
    read_port_counter(PORT_NO_ID, no_id);
    jm_report::check(no_cell == 0 && no_id == 0, $sformatf("bank_swap_line_rate: %0d frames dropped as no_cell, %0d as no_id",
                                                           no_cell, no_id));
    check_marks(MARK_RING, '{MARK_A, MARK_B}, 1, on_bank);
    jm_report::check(on_bank[0] > 0 && on_bank[1] > 0, "bank_swap_line_rate: records on one bank only");
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Program number: restart or continue across a swap
  // ---------------------------------------------------------------------------

  // A TCP frame of flow f whose payload is exactly the text, so that no
  // padding follows it
  function bytes_t text_frame(int flow, string text);
    return tcp_frame(32'h0a300000 + flow, 32'h0a310001, 16'(2000 + flow), 16'd80, text.len(), text);
  endfunction

  // Flows first to first + count - 1 carry "abcdefgh" in three packets: the
  // first ends on "a" before the swap, the second ("bcdefg") is sent around
  // it and the third ("h") after SWAP_DONE
  task pattern_across_swap(int first, int count);
    for (int f = first; f < first + count; f++) void'(env.send(f % 4, text_frame(f, "zzzzzzzzzzzzzzzza"), -1, 2));
    env.wait_drained();
    for (int f = first; f < first + count; f++) void'(env.send((f + 1) % 4, text_frame(f, "bcdefg"), -1, 6));
    while (env.macs[0].queue.size() > count / 8) @(env.ctrl.monitor);
    env.swap_banks();
    for (int f = first; f < first + count; f++) void'(env.send((f + 2) % 4, text_frame(f, "hzzzzz"), -1, 2));
    env.wait_drained();
  endtask

  // Captures of ring r
  function int captures_on(int ring);
    int count = 0;
    foreach (env.rings.rings[ring].received[i]) if (env.rings.rings[ring].received[i].kind == KIND_CAPTURE) count++;
    return count;
  endfunction

  // Packets that took a context last written in another epoch, restarted
  // or continued
  function void count_restarts(int first_order, output int restarted, output int continued);
    int last_epoch[int];
    restarted = 0;
    continued = 0;
    foreach (env.model.outcomes[i]) begin
      jm_outcome outcome = env.model.outcomes[i];
      int        flow = outcome.flow.flow_index;
      if (outcome.packet.order < first_order || !outcome.flow.has_flow) continue;
      if (last_epoch.exists(flow) && last_epoch[flow] != outcome.epoch && !outcome.flow.new_flow) begin
        if (outcome.restarted) restarted++;
        else continued++;
      end
      last_epoch[flow] = outcome.epoch;
    end
  endfunction

  task bank_program_restart();
    jm_program prog;
    int        flows = 24;
    int        first_order;
    int        restarted;
    int        continued;
    env.max_cycles = 200_000;
    bring_up();
    env.model.lazy = 1;
    load_bank("p2_a", 0, 1, 0, prog);
    load_bank("p2_b", 1, 2, 0, prog);
    for (int r = 2; r <= 5; r++) env.configure_ring(r);
    env.configure_block(0, 0, 48'd1_000_000_000, 3);
    go();

    // Other numbers: a flow that reaches bank 1 starts again there, so no
    // match completes at all
    first_order = env.model.packets;
    pattern_across_swap(0, flows);
    count_restarts(first_order, restarted, continued);
    jm_report::info($sformatf("bank_program_restart: numbers 1 and 2: %0d packets restarted, %0d continued, %0d matches",
                              restarted, continued, captures_on(2) + captures_on(4)));
    jm_report::check(restarted == flows && continued == 0,
                     $sformatf("bank_program_restart: %0d restarts and %0d continued contexts across numbers 1 and 2",
                               restarted, continued));
    jm_report::check(captures_on(2) + captures_on(4) == 0,
                     $sformatf("bank_program_restart: %0d matches completed across a restart", captures_on(2) + captures_on(4)));
    if (restarted > 0) jm_bank_cover::note(BANK_RESTART);

    // Equal numbers: bank 0 takes the encoding of bank 1, and flows continue
    // across the swap, so every match completes on one bank or the other
    load_bank("p2_c", 0, 2, 0, prog);
    first_order = env.model.packets;
    pattern_across_swap(flows, flows);
    count_restarts(first_order, restarted, continued);
    jm_report::info($sformatf("bank_program_restart: numbers 2 and 2: %0d packets restarted, %0d continued, %0d matches on bank 0",
                              restarted, continued, captures_on(5)));
    jm_report::check(restarted == 0 && continued == flows,
                     $sformatf("bank_program_restart: %0d restarts and %0d continued contexts across equal numbers",
                               restarted, continued));
    jm_report::check(captures_on(5) == flows,
                     $sformatf("bank_program_restart: %0d of %0d matches completed on bank 0 across equal numbers",
                               captures_on(5), flows));
    if (continued > 0) jm_bank_cover::note(BANK_CONTINUE);
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  // ---------------------------------------------------------------------------
  // Junk writes to the standby bank under traffic
  // ---------------------------------------------------------------------------

  // One random write to a register of the standby bank, model included
  task standby_junk(int bank);
    jm_program   prog;
    logic [31:0] word = $urandom;
    int          index = $urandom_range(511);
    case ($urandom_range(5))
      0, 1: begin
        tcam_entry_t entry;
        action_t     action;
        entry.value = {$urandom, $urandom, $urandom, $urandom};
        entry.mask = {$urandom, $urandom, $urandom, $urandom};
        action = {$urandom, $urandom, $urandom};
        env.write_entry(index, entry, action, 1, bank);
        prog = env.model.bank_for_write(bank);
        prog.set_entry(index, entry, action);
      end
      2: begin
        env.invalidate_entry(index, bank);
        prog = env.model.bank_for_write(bank);
        prog.valid[index] = 0;
      end
      3: begin
        int c = index % 16;
        bit new_flow = index[4];
        env.csr.write_ok(class_register(bank, c, new_flow), word);
        prog = env.model.bank_for_write(bank);
        if (new_flow) prog.classes[c].new_flow = frame_t'(word[23:0]);
        else prog.classes[c].entry = frame_t'(word[23:0]);
      end
      4: begin
        env.csr.write_ok(bank_register(bank, BANK_PROGRAM), word);
        prog = env.model.bank_for_write(bank);
        prog.number = word[3:0];
        prog.default_keep = word[PROGRAM_DEFAULT_KEEP];
      end
      default: begin
        env.csr.write_ok(bank_register(bank, BANK_SEARCH_BUDGET), word);
        prog = env.model.bank_for_write(bank);
        prog.budget = word[15:0];
      end
    endcase
  endtask

  task bank_standby_junk();
    jm_program       prog;
    longint unsigned on_bank[2];
    int              writes = 0;
    logic [31:0]     value;
    bit              traffic_done = 0;
    env.max_cycles = 300_000;
    start_marks(1, 1);

    fork
      begin
        for (int n = 0; n < 600; n++) void'(env.send(n % 4, mark_frame(n % 80, 60 + (n % 7) * 90), -1, n % 3));
        env.wait_ports_idle();
        traffic_done = 1;
      end
      while (!traffic_done) begin
        standby_junk(1);
        writes++;
        if (env.model.unresolved() > 0) jm_bank_cover::note(BANK_STANDBY_WRITE);
      end
    join
    env.wait_drained();
    jm_report::info($sformatf("bank_standby_junk: %0d writes to bank 1 under traffic", writes));
    check_marks(MARK_RING, '{MARK_A, MARK_B}, 0, on_bank);
    jm_report::check(on_bank[1] == 0 && on_bank[0] == env.model.counts.engine[ENGINE_KEPT],
                     $sformatf("bank_standby_junk: %0d records on bank 0 and %0d on bank 1 of %0d kept", on_bank[0],
                               on_bank[1], env.model.counts.engine[ENGINE_KEPT]));

    // The junk reads back as written
    prog = env.model.banks[1];
    env.csr.read_ok(bank_register(1, BANK_PROGRAM), value);
    jm_report::check(value == program_word(prog.number, prog.default_keep),
                     $sformatf("PROGRAM[1] reads %08h after the junk writes", value));
    env.csr.read_ok(bank_register(1, BANK_SEARCH_BUDGET), value);
    jm_report::check(value == 32'(prog.budget), $sformatf("SEARCH_BUDGET[1] reads %08h after the junk writes", value));
    for (int c = 0; c < 16; c++) begin
      env.csr.read_ok(class_register(1, c), value);
      jm_report::check(value == 32'(prog.classes[c].entry), $sformatf("CLASS_ENTRY[1][%0d] reads %08h", c, value));
      env.csr.read_ok(class_register(1, c, 1), value);
      jm_report::check(value == 32'(prog.classes[c].new_flow), $sformatf("CLASS_NEW_FLOW[1][%0d] reads %08h", c, value));
    end

    // The bank is loaded over the junk and takes over
    load_bank("mark_b", 1, 1, 1, prog);
    for (int n = 0; n < 80; n++) void'(env.send(n % 4, mark_frame(n % 80, 200), -1, 2));
    repeat (200) @(env.ctrl.monitor);
    env.swap_banks();
    for (int n = 0; n < 80; n++) void'(env.send(n % 4, mark_frame(n % 80, 200), -1, 2));
    env.wait_drained();
    check_marks(MARK_RING, '{MARK_A, MARK_B}, 1, on_bank);
    jm_report::check(on_bank[1] > 0, "bank_standby_junk: no record on bank 1 after the swap");
  endtask

  // ---------------------------------------------------------------------------
  // Refused swaps and old-bank writes
  // ---------------------------------------------------------------------------

  task bank_refusals();
    jm_program   prog;
    logic [31:0] value;
    logic [31:0] class_word;
    logic [1:0]  response;
    logic [31:0] program_0;
    longint unsigned on_bank[2];
    env.max_cycles = 200_000;
    start_marks(1, 1, EVENT_RING);
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, mark_frame(n, 100), -1, 2));
    env.wait_drained();
    env.csr.read_ok(bank_register(0, BANK_PROGRAM), program_0);
    env.csr.read_ok(class_register(0, 5), class_word);
    start_runaway(100);

    // The runaway holds bank 0, so the swap stays pending
    env.write_swap(1);
    repeat (50) @(env.ctrl.monitor);
    expect_pending("after the swap");
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, mark_frame(n, 120), -1, 2));

    // A second swap is ignored and flagged
    env.write_swap(0);
    env.check_irq(32'h1 << IRQ_SWAP_REJECTED, 32'h1 << IRQ_BANK_REJECTED, "second swap while pending");
    expect_pending("after a second swap");
    jm_bank_cover::note(BANK_SWAP_REFUSED);

    // With a barrier: the barrier starts, and waits for the runaway
    env.write_swap(0, 32'h1 << COMMAND_BARRIER);
    env.check_irq(32'h1 << IRQ_SWAP_REJECTED, 0, "swap with a barrier while pending");
    expect_status(32'h1 << STATUS_BARRIER_DONE, 0, "barrier written with a refused swap");
    jm_bank_cover::note(BANK_SWAP_WITH_COMMAND);

    // With a table clear, refused while the block runs: the clear's answer,
    // and the swap still flagged
    env.csr.write(CSR_COMMAND, (32'h1 << COMMAND_SWAP) | (32'h1 << COMMAND_TABLE_CLEAR), response);
    jm_report::check(response == 2'b10, $sformatf("swap with a table clear while enabled: response %0d, expected SLVERR",
                                                  response));
    env.check_irq(32'h1 << IRQ_SWAP_REJECTED, 0, "swap with a refused table clear");
    expect_status(32'h1 << STATUS_CLEAR_BUSY, 0, "table clear written with a swap");
    expect_pending("after a swap with a table clear");

    // Writes of the old bank are refused and change nothing
    write_refused(bank_register(0, BANK_PROGRAM), program_word(4'd9, 0), "PROGRAM[0] while pending");
    write_refused(class_register(0, 5), 32'h00AB_C123, "CLASS_ENTRY[0][5] while pending");
    write_refused(class_register(0, 5, 1), 32'h00AB_C123, "CLASS_NEW_FLOW[0][5] while pending");
    begin
      tcam_entry_t entry = env.model.banks[0].entry[MARK_ENTRY];
      action_t     action = env.model.banks[0].action[MARK_ENTRY];
      action.immediate = 24'hEE;
      env.stage_entry(MARK_ENTRY, entry, action, 0);
      write_refused(CSR_ENTRY_COMMAND, 32'h1, "entry WRITE of bank 0 while pending");
      env.csr.read_ok(CSR_STATUS, value);
      jm_report::check(!value[STATUS_ENTRY_BUSY], $sformatf("STATUS %08h: a refused entry write started", value));
    end
    env.csr.read_ok(bank_register(0, BANK_PROGRAM), value);
    jm_report::check(value == program_0, $sformatf("PROGRAM[0] reads %08h after a refused write, was %08h", value,
                                                   program_0));
    env.csr.read_ok(class_register(0, 5), value);
    jm_report::check(value == class_word, $sformatf("CLASS_ENTRY[0][5] reads %08h after a refused write", value));

    // The new bank takes writes as usual
    write_taken(bank_register(1, BANK_SEARCH_BUDGET), 32'h0, "SEARCH_BUDGET[1] while pending");

    // INVALIDATE of an old-bank entry and its budget are taken; the budget
    // ends the runaway and the swap completes
    env.csr.write_ok(CSR_ENTRY_INDEX, 32'h0000_0000 | 32'd300);
    write_taken(CSR_ENTRY_COMMAND, 32'h2, "entry INVALIDATE of bank 0 while pending");
    env.wait_entry_idle();
    prog = env.model.bank_for_write(0);
    prog.valid[300] = 0;
    jm_bank_cover::note(BANK_OLD_INVALIDATE_TAKEN);
    expect_pending("after an old-bank invalidate");
    prog = env.model.bank_for_write(0);
    prog.budget = 30;
    write_taken(bank_register(0, BANK_SEARCH_BUDGET), 32'd30, "SEARCH_BUDGET[0] while pending");
    jm_bank_cover::note(BANK_OLD_BUDGET_TAKEN);
    begin
      bit done;
      env.wait_swap_done(5000, done);
    end
    expect_status(32'h1 << STATUS_BARRIER_DONE, 32'h1 << STATUS_BARRIER_DONE, "barrier after the runaway ended");
    env.csr.read_ok(CSR_IRQ_STATUS, value);
    env.csr.write_ok(CSR_IRQ_STATUS, value & (32'h1 << IRQ_BARRIER_DONE));

    // Bank 0 is standby now and takes writes; its budget goes back to 0
    env.set_budget(0, 0);
    env.check_irq(0, 32'h1 << IRQ_BANK_REJECTED, "SEARCH_BUDGET[0] as standby");
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, mark_frame(n, 140), -1, 2));
    env.wait_drained();

    // Back to bank 0: the refused writes left its program as it was
    env.swap_banks();
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, mark_frame(n, 160), -1, 2));
    env.wait_drained();
    check_marks(MARK_RING, '{MARK_A, MARK_B}, 2, on_bank);
    jm_report::check(on_bank[0] > 0 && on_bank[1] > 0, "bank_refusals: records on one bank only");
  endtask

  // ---------------------------------------------------------------------------
  // A runaway on the old bank, stopped by invalidating its loop
  // ---------------------------------------------------------------------------

  task bank_runaway();
    jm_program       prog;
    logic [31:0]     status;
    longint unsigned stopped_at;
    longint unsigned on_bank[2];
    bit              done;
    env.max_cycles = 200_000;
    start_marks(1, 1, EVENT_RING);
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, mark_frame(n, 100), -1, 2));
    env.wait_drained();
    start_runaway(200);
    env.write_swap(1);

    // No SWAP_DONE while the runaway holds bank 0, whatever else runs
    for (int n = 0; n < 60; n++) void'(env.send(n % 4, mark_frame(n, 120), -1, 4));
    for (int k = 0; k < 40; k++) begin
      env.read_status(status);
      if (status[STATUS_SWAP_DONE] || !status[STATUS_SWAP_PENDING]) begin
        jm_report::error($sformatf("bank_runaway: STATUS %08h while a packet runs on the old bank", status));
        break;
      end
      repeat (100) @(env.ctrl.monitor);
    end

    // The loop entry of bank 0 is invalidated, which ends the runaway
    prog = env.model.bank_for_write(0);
    prog.valid[LOOP_ENTRY] = 0;
    env.csr.write_ok(CSR_ENTRY_INDEX, 32'(LOOP_ENTRY));
    write_taken(CSR_ENTRY_COMMAND, 32'h2, "INVALIDATE of the loop entry on the old bank");
    stopped_at = env.cycle;
    jm_bank_cover::note(BANK_OLD_INVALIDATE_TAKEN);
    env.wait_swap_done(2000, done);
    if (done) begin
      jm_bank_cover::note(BANK_RUNAWAY_STOPPED);
      jm_report::info($sformatf("bank_runaway: SWAP_DONE seen %0d cycles after the invalidate",
                                env.swap_done_cycles[0] - stopped_at));
    end
    env.wait_drained();
    check_marks(MARK_RING, '{MARK_A, MARK_B}, 1, on_bank);
    jm_report::check(on_bank[1] > 0, "bank_runaway: no record on the new bank");
  endtask

  // ---------------------------------------------------------------------------
  // Swaps at many offsets against busy traffic
  // ---------------------------------------------------------------------------

  task bank_swap_handoff();
    int              swaps = 16;
    bit              traffic_done = 0;
    longint unsigned on_bank[2];
    env.max_cycles = 400_000;
    start_marks(1, 1);
    env.model.check_markers = 1;
    env.set_global(4, 32'h4D00_0000);
    env.model.markers[0] = 32'h4D00_0000;
    fork
      begin
        for (int n = 0; n < 2400; n++) void'(env.send(n % 4, mark_frame(n % 200, 60 + (n % 5) * 40), -1, 2 + n % 3));
        env.wait_ports_idle();
        traffic_done = 1;
      end
      begin
        repeat (400) @(env.ctrl.monitor);
        for (int k = 0; k < swaps && !traffic_done; k++) begin
          bit   done;
          reg_t marker = 32'h4D00_0000 + k + 1;
          repeat ((k * 7) % 23) @(env.ctrl.monitor);
          env.write_swap(1);
          env.wait_swap_done(5000, done);
          if (!done) break;
          env.set_global(4, marker);
          env.model.markers[env.model.swaps_done] = marker;
        end
      end
    join
    env.wait_drained();
    jm_report::info($sformatf("bank_swap_handoff: %0d swaps done under traffic", env.swap_done_cycles.size()));
    jm_report::check(env.swap_done_cycles.size() >= 8, $sformatf("bank_swap_handoff: only %0d swaps under traffic",
                                                                 env.swap_done_cycles.size()));
    check_marks(MARK_RING, '{MARK_A, MARK_B}, env.swap_done_cycles.size(), on_bank);
  endtask

  // ---------------------------------------------------------------------------
  // Swap written while an entry update is in progress
  // ---------------------------------------------------------------------------

  // ENTRY_COMMAND and the swap written back to back, then STATUS: the swap
  // waits while the update runs
  task swap_behind_update(int index, tcam_entry_t entry, action_t action, int bank);
    logic [31:0] status;
    env.stage_entry(index, entry, action, bank);
    env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
    env.write_swap(1);
    env.read_status(status);
    if (status[STATUS_ENTRY_BUSY] && status[STATUS_SWAP_PENDING]) jm_bank_cover::note(BANK_SWAP_ENTRY_BUSY);
    if (status[STATUS_ENTRY_BUSY] && status[STATUS_ACTIVE_BANK] == env.model.active_bank())
      jm_report::error($sformatf("STATUS %08h: the bank flipped while an entry update was in progress", status));
  endtask

  task bank_swap_update();
    jm_program       prog;
    jm_program       files[2];
    bit              traffic_done = 0;
    longint unsigned on_bank[2];
    env.max_cycles = 300_000;
    start_marks(1, 1);
    files = '{read_program("mark_a"), read_program("mark_b")};

    // Bank 1 lacks its mark entry, so a packet that ran on it without the
    // update would end without a match
    prog = env.model.bank_for_write(1);
    prog.valid[MARK_ENTRY] = 0;
    env.invalidate_entry(MARK_ENTRY, 1);
    fork
      begin
        for (int n = 0; n < 1200; n++) void'(env.send(n % 4, mark_frame(n % 120, 100 + (n % 3) * 150), -1, 4 + n % 3));
        env.wait_ports_idle();
        traffic_done = 1;
      end
      begin
        repeat (300) @(env.ctrl.monitor);
        for (int round = 0; round < 8 && !traffic_done; round++) begin
          bit          done;
          int          standby = 1 - env.model.active_bank();
          int          active = env.model.active_bank();
          jm_program   next;
          if (round % 2 == 0) begin
            // The standby bank's mark entry, then the swap
            next = env.model.bank_for_write(standby);
            next.set_entry(MARK_ENTRY, files[standby].entry[MARK_ENTRY], files[standby].action[MARK_ENTRY]);
            swap_behind_update(MARK_ENTRY, next.entry[MARK_ENTRY], next.action[MARK_ENTRY], standby);
          end else begin
            // An ordered rewrite of an active entry with its own content
            jm_program current = env.model.banks[active];
            next = env.model.bank_for_write(standby);
            next.set_entry(MARK_ENTRY, files[standby].entry[MARK_ENTRY], files[standby].action[MARK_ENTRY]);
            env.write_entry(MARK_ENTRY, next.entry[MARK_ENTRY], next.action[MARK_ENTRY], 1, standby);
            swap_behind_update(3, current.entry[3], current.action[3], active);
          end
          env.wait_swap_done(5000, done);
          if (!done) break;

          // The old bank loses its mark entry again while standby
          next = env.model.bank_for_write(active);
          next.valid[MARK_ENTRY] = 0;
          env.invalidate_entry(MARK_ENTRY, active);
          repeat (200 + 37 * round) @(env.ctrl.monitor);
        end
      end
    join
    env.wait_drained();
    check_marks(MARK_RING, '{MARK_A, MARK_B}, env.swap_done_cycles.size(), on_bank);
    jm_report::check(on_bank[0] > 0 && on_bank[1] > 0, "bank_swap_update: records on one bank only");
    jm_report::check(env.model.counts.engine[ENGINE_NO_MATCH] == 0,
                     $sformatf("bank_swap_update: %0d packets ran on a bank without its mark entry",
                               env.model.counts.engine[ENGINE_NO_MATCH]));
  endtask

  // ---------------------------------------------------------------------------
  // Reset with a swap pending
  // ---------------------------------------------------------------------------

  task bank_reset_pending();
    logic [31:0]     value;
    longint unsigned on_bank[2];
    env.max_cycles = 200_000;
    start_marks(1, 1);
    for (int n = 0; n < 20; n++) void'(env.send(n % 4, mark_frame(n, 100), -1, 2));
    env.wait_drained();
    start_runaway(300);
    env.write_swap(1);
    repeat (50) @(env.ctrl.monitor);
    expect_pending("before the reset");

    // Reset with the runaway still running and the swap pending
    env.scoreboard.make_optional(MARK_RING);
    env.apply_reset(16);
    env.wait_reset_done();
    foreach (env.rings.rings[r]) env.rings.rings[r].received.delete();
    jm_bank_cover::note(BANK_RESET_PENDING);
    env.read_status(value);
    jm_report::check(value == 32'h1, $sformatf("STATUS reads %08h after a reset with a swap pending", value));
    env.csr.read_ok(CSR_IRQ_STATUS, value);
    jm_report::check(value == 32'h0, $sformatf("IRQ_STATUS reads %08h after the reset", value));
    for (int b = 0; b < PROGRAM_BANKS; b++) begin
      env.csr.read_ok(bank_register(b, BANK_PROGRAM), value);
      jm_report::check(value == 0, $sformatf("PROGRAM[%0d] reads %08h after the reset", b, value));
      env.csr.read_ok(class_register(b, 5), value);
      jm_report::check(value == 0, $sformatf("CLASS_ENTRY[%0d][5] reads %08h after the reset", b, value));
    end

    // Up again without loading: every packet misses and takes the default
    // verdict, kept here (to ring 0) so that its bank shows
    env.memory.store.delete();
    env.memory.garbage = 0;
    env.set_time(env.block_time);
    env.csr.write64(CSR_TABLE_BASE_LO, TABLE_BASE);
    env.csr.write_ok(CSR_TABLE_SIZE, env.table_log2);
    env.configure_ring(0);
    env.configure_block(1);
    env.write_program_settings(1, 0, 1, 0);
    go();
    for (int n = 0; n < 24; n++) void'(env.send(n % 4, mark_frame(n, 100), -1, 2));
    env.wait_drained();
    env.swap_banks();
    for (int n = 0; n < 24; n++) void'(env.send(n % 4, mark_frame(n, 100), -1, 2));
    env.wait_drained();
    check_marks(0, '{32'h0, 32'h0}, 1, on_bank);
    jm_report::check(env.model.counts.engine[ENGINE_NO_MATCH] == 48 && on_bank[0] == 24 && on_bank[1] == 24,
                     $sformatf("bank_reset_pending: %0d packets missed, %0d kept on bank 0 and %0d on bank 1, expected 48, 24 and 24",
                               env.model.counts.engine[ENGINE_NO_MATCH], on_bank[0], on_bank[1]));
  endtask

  // ---------------------------------------------------------------------------
  // Back-to-back swaps
  // ---------------------------------------------------------------------------

  task bank_back_to_back();
    bit              traffic_done = 0;
    longint unsigned on_bank[2];
    env.max_cycles = 300_000;
    start_marks(1, 1, EVENT_RING);
    fork
      begin
        for (int n = 0; n < 1000; n++) void'(env.send(n % 4, mark_frame(n % 90, 60 + (n % 4) * 100), -1, n % 3));
        env.wait_ports_idle();
        traffic_done = 1;
      end
      begin
        bit done;
        repeat (300) @(env.ctrl.monitor);

        // Each swap written as soon as the last one is done
        for (int k = 0; k < 6; k++) begin
          env.write_swap(1);
          env.wait_swap_done(5000, done);
          if (!done) break;
          if (k > 0) jm_bank_cover::note(BANK_SWAP_AFTER_DONE);
        end

        // A second swap while the first is held pending by a runaway
        start_runaway(500, 0);
        env.write_swap(1);
        env.write_swap(0);
        env.check_irq(32'h1 << IRQ_SWAP_REJECTED, 0, "second swap written back to back");
        expect_pending("after a second swap back to back");
        env.set_budget(env.model.old_bank(), 16'd25);
        env.wait_swap_done(5000, done);
        env.set_budget(env.model.old_bank(), 16'd0);
        env.write_swap(1);
        env.wait_swap_done(5000, done);
      end
    join
    env.wait_drained();
    check_marks(MARK_RING, '{MARK_A, MARK_B}, env.swap_done_cycles.size(), on_bank);
    jm_report::check(env.swap_done_cycles.size() == 8, $sformatf("bank_back_to_back: %0d swaps completed, expected 8",
                                                                 env.swap_done_cycles.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Swap while a capture ring is full
  // ---------------------------------------------------------------------------

  task bank_ring_full();
    logic [31:0]     value;
    longint unsigned full_before;
    longint unsigned full_after;
    longint unsigned counts[4];
    env.max_cycles = 200_000;
    start_marks(1, 1, EVENT_RING, 12, 8);

    // The capture ring fills: its host stops reading. The events, one a
    // packet, name the bank of every packet.
    env.rings.rings[MARK_RING].consume = 0;
    env.scoreboard.lossy[MARK_RING] = 1;
    for (int n = 0; n < 160; n++) void'(env.send(n % 4, mark_frame(n % 40, 100), -1, 2));
    env.wait_drained();
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * MARK_RING + 4 * RING_FULL), value);
    full_before = value;
    jm_report::check(full_before > 0, "bank_ring_full: the capture ring never filled");

    // The swap under traffic with the ring full
    for (int n = 0; n < 160; n++) void'(env.send(n % 4, mark_frame(n % 40, 120), -1, 3));
    repeat (400) @(env.ctrl.monitor);
    env.swap_banks();
    env.wait_drained();
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * MARK_RING + 4 * RING_FULL), value);
    full_after = value;
    jm_report::check(full_after > full_before, "bank_ring_full: no capture met the full ring after the swap");
    if (full_after > full_before) jm_bank_cover::note(BANK_SWAP_RING_FULL);

    // Every capture was admitted or counted at admission
    for (int c = 0; c < 4; c++) begin
      env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * MARK_RING + 4 * c), value);
      counts[c] = value;
    end
    jm_report::check(counts[RING_RECORD] + counts[RING_FULL] + counts[RING_OVERLOAD] ==
                     env.model.counts.ring[MARK_RING][RING_RECORD],
                     $sformatf("bank_ring_full: ring %0d record %0d, ring_full %0d, overload %0d, expected %0d offered",
                               MARK_RING, counts[RING_RECORD], counts[RING_FULL], counts[RING_OVERLOAD],
                               env.model.counts.ring[MARK_RING][RING_RECORD]));
    env.check_ring_counters = 0;

    // The host reads again; what it finds was expected
    env.rings.rings[MARK_RING].consume = 1;
    env.scoreboard.make_optional(MARK_RING);
    env.scoreboard.lossy[MARK_RING] = 0;
    env.wait_drained();
  endtask
