// =============================================================================
// jm_tb_swap_random.svh : random stress of program loads and swaps
// =============================================================================

// Included inside class jm_tests, after the bank tests

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  // Searches of the longest path of every program this test loads: the
  // opening event and snap and the eight of the mark path
  localparam int RANDOM_PATH_SEARCHES = 10;

  // A swap is done once every engine holds the new bank, one cycle after the
  // flip, and the last thread on the old bank has ended. That thread was
  // handed off by then and has at most RANDOM_PATH_SEARCHES searches left,
  // 12 cycles apart (windows near, the programs never seek), or one search
  // once its runaway is stopped. The specification gives no figure for the
  // hand-off and retirement overhead nor for the entry update that the flip
  // may wait for, so SWAP_ALLOWANCE stands for both.
  localparam int SWAP_ALLOWANCE = 400;
  localparam int SWAP_BOUND     = 1 + RANDOM_PATH_SEARCHES * 12 + SWAP_ALLOWANCE;

  // Every packet opens with an event in its own state, so that each has a
  // record naming its bank whatever its verdict, and a snap of 64 bytes, so
  // that a packet kept by the default verdict makes a short record too. A
  // runaway leaves for its loop first, so that it has none until it is
  // stopped. The mark path's own event becomes a no-op, which halves the
  // event records.
  localparam int OPEN_STATE       = 12'h020;
  localparam int SNAP_STATE       = 12'h021;
  localparam int OPEN_LOOP_ENTRY  = 9;
  localparam int OPEN_EVENT_ENTRY = 10;
  localparam int OPEN_SNAP_ENTRY  = 11;
  localparam int MARK_EVENT_ENTRY = 5;

  // Junk entries sit on channels no packet reaches
  localparam logic [11:0] JUNK_CHANNEL = 12'h800;
  localparam int          LOOP_KIND    = 8'h99;

  // ---------------------------------------------------------------------------
  // State of the run
  // ---------------------------------------------------------------------------

  jm_program       swap_template;
  int unsigned     swap_checks;
  bit              swap_traffic_stop;
  int              swap_flows;
  int              swap_runaways;
  int              runaway_port;
  time_t           runaway_mac_time;

  // Swap view: written and not yet seen done, the bank it leaves, held by a
  // runaway, the cycle from which the bound runs (once known, or at the end
  // of the update it waits for), and whether the flip may still wait for an
  // update accepted before the swap
  bit              swap_open;
  int              swap_old;
  bit              swap_hold;
  longint unsigned swap_release;
  bit              swap_release_known;
  bit              swap_release_update;
  bit              swap_update_before;
  bit              swap_flip_known;
  longint unsigned swap_longest;
  longint unsigned swap_held_longest;

  // Counts of what the run did
  int unsigned     op_loads;
  int unsigned     op_loads_behind;
  int unsigned     op_standby_writes;
  int unsigned     op_swaps;
  int unsigned     op_back_to_back;
  int unsigned     op_held;
  int unsigned     op_refused;
  int unsigned     op_old_taken;
  int unsigned     op_active_writes;
  int unsigned     op_barriers;
  int unsigned     op_status_reads;

  function void swap_expect(bit condition, string message);
    swap_checks++;
    jm_report::check(condition, {"bank_swap_random: ", message});
  endfunction

  // ---------------------------------------------------------------------------
  // Program variants
  // ---------------------------------------------------------------------------

  function reg_t random_mark();
    return 32'h0010_0000 | 32'($urandom_range(20'hFFFFF));
  endfunction

  // An entry on a channel that no packet of these programs reaches
  function tcam_entry_t junk_entry();
    tcam_entry_t entry;
    search_key_t value = search_key_t'({$urandom, $urandom, $urandom, $urandom});
    search_key_t mask = search_key_t'({$urandom, $urandom, $urandom, $urandom});
    value.channel = JUNK_CHANNEL | 12'($urandom_range(12'h7FF));
    mask.channel = '1;
    entry.value = value;
    entry.mask = mask;
    return entry;
  endfunction

  function int junk_index();
    int index;
    do index = $urandom_range(OPEN_SNAP_ENTRY + 1, 511); while (index == LOOP_ENTRY);
    return index;
  endfunction

  // Flow layer channel of a variant
  function int flow_channel(int pick);
    return pick ? 4 : 2;
  endfunction

  function logic [15:0] random_budget();
    int pick = $urandom_range(99);
    if (pick < 50) return 16'd0;
    if (pick < 85) return 16'($urandom_range(RANDOM_PATH_SEARCHES, 40));
    return 16'($urandom_range(2, RANDOM_PATH_SEARCHES - 1));
  endfunction

  // Entries a variant writes, in load order
  function void variant_entries(ref int list[$]);
    list = swap_template.loaded_entries;
    list.push_back(OPEN_LOOP_ENTRY);
    list.push_back(OPEN_SNAP_ENTRY);
    list.push_back(OPEN_EVENT_ENTRY);
  endfunction

  // The mark program over what the bank holds, with its own mark, flow
  // layer channel, number, default verdict and budget
  function void apply_variant(jm_program prog, reg_t mark, int flow_channel, program_t number, bit default_keep,
                              logic [15:0] budget);
    foreach (swap_template.loaded_entries[i]) begin
      int index = swap_template.loaded_entries[i];
      prog.set_entry(index, swap_template.entry[index], swap_template.action[index]);
    end
    prog.action[MARK_ENTRY].immediate = mark[23:0];
    prog.action[MARK_EVENT_ENTRY].opcode = OP_NOP;
    begin
      search_key_t value = search_key_t'(swap_template.entry[0].value);
      value.state = state_t'(OPEN_STATE);
      prog.set_entry(OPEN_LOOP_ENTRY, '{value: value, mask: swap_template.entry[0].mask}, swap_template.action[0]);
      value = search_key_t'(swap_template.entry[MARK_ENTRY].value);
      value.state = state_t'(OPEN_STATE);
      prog.set_entry(OPEN_EVENT_ENTRY, '{value: value, mask: swap_template.entry[MARK_ENTRY].mask},
                     make_action(CHAN_STAY, SNAP_STATE, 0, OP_EVENT, 0, SRC_IMMEDIATE, 0, int'(mark[23:0])));
      value.state = state_t'(SNAP_STATE);
      prog.set_entry(OPEN_SNAP_ENTRY, '{value: value, mask: swap_template.entry[MARK_ENTRY].mask},
                     make_action(CHAN_STAY, 0, 0, OP_SNAP, 0, SRC_IMMEDIATE, 0, 64));
    end
    for (int index = 7; index <= 8; index++) begin
      search_key_t value = search_key_t'(prog.entry[index].value);
      value.channel = channel_t'(flow_channel);
      prog.entry[index].value = value;
    end
    foreach (prog.classes[c]) begin
      prog.classes[c].entry = '{channel: 12'd1, state: state_t'(OPEN_STATE)};
      prog.classes[c].new_flow = '{channel: channel_t'(flow_channel), state: 12'd0};
    end
    prog.number = number;
    prog.default_keep = default_keep;
    prog.budget = budget;
  endfunction

  // ---------------------------------------------------------------------------
  // Status and interrupts
  // ---------------------------------------------------------------------------

  // One STATUS read against the swap rules. Returns whether SWAP_DONE of
  // the open swap was seen, and does its bookkeeping.
  task read_swap_status(output bit done_now, output logic [31:0] status);
    logic [31:0] irq;
    int          active = env.model.active_bank();
    longint unsigned issued = env.cycle;
    done_now = 0;
    env.read_status(status);
    op_status_reads++;
    swap_expect(!(status[STATUS_SWAP_PENDING] && status[STATUS_SWAP_DONE]),
                $sformatf("STATUS %08h with SWAP_PENDING and SWAP_DONE both set", status));
    if (!swap_open) begin
      swap_expect(!status[STATUS_SWAP_PENDING] && status[STATUS_ACTIVE_BANK] == active &&
                  status[STATUS_SWAP_DONE] == (env.swap_done_cycles.size() > 0),
                  $sformatf("STATUS %08h with no swap open after %0d swaps, expected bank %0d active", status,
                            env.swap_done_cycles.size(), active));
      return;
    end

    // An update accepted before the swap holds the flip back
    if (swap_update_before && status[STATUS_ENTRY_BUSY]) begin
      swap_expect(status[STATUS_SWAP_PENDING] && status[STATUS_ACTIVE_BANK] == swap_old,
                  $sformatf("STATUS %08h: the bank flipped while the update written before the swap was in progress",
                            status));
      if (status[STATUS_SWAP_PENDING]) jm_bank_cover::note(BANK_SWAP_ENTRY_BUSY);
      return;
    end
    if (swap_flip_known || status[STATUS_SWAP_DONE])
      swap_expect(status[STATUS_ACTIVE_BANK] == active,
                  $sformatf("STATUS %08h: bank %0d not active after the flip", status, active));
    if (!status[STATUS_ENTRY_BUSY]) begin
      if (swap_release_update && !swap_release_known) begin
        swap_release = env.cycle;
        swap_release_known = 1;
      end
      swap_release_update = 0;
      swap_update_before = 0;
      swap_flip_known = 1;
    end
    if (status[STATUS_ACTIVE_BANK] == active) swap_flip_known = 1;

    if (status[STATUS_SWAP_PENDING]) begin
      if (swap_release_known)
        swap_expect(issued <= swap_release + SWAP_BOUND,
                    $sformatf("swap to bank %0d still pending %0d cycles after its release, bound %0d", active,
                              issued - swap_release, SWAP_BOUND));
      return;
    end
    swap_expect(status[STATUS_SWAP_DONE], $sformatf("STATUS %08h: neither SWAP_PENDING nor SWAP_DONE after a swap",
                                                    status));
    if (!status[STATUS_SWAP_DONE]) return;

    done_now = 1;
    swap_open = 0;
    jm_report::debug($sformatf("swap %0d done, STATUS %08h", env.swaps_accepted, status));
    env.model.swap_done_seen();
    env.swap_done_cycles.push_back(env.cycle);
    if (swap_release_known && env.cycle - swap_release > swap_longest) swap_longest = env.cycle - swap_release;
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(irq[IRQ_SWAP_DONE] && !irq[IRQ_SWAP_REJECTED] && !irq[IRQ_BANK_REJECTED],
                $sformatf("IRQ_STATUS %08h after SWAP_DONE, expected SWAP_DONE alone of the swap bits", irq));
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE);
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(!irq[IRQ_SWAP_DONE], $sformatf("IRQ_STATUS %08h: SWAP_DONE not cleared by its write", irq));
  endtask

  // Accepted swap, written right away. With no update in progress the flip
  // is in the cycle of the write's response, so every later read shows the
  // new bank. A held swap's bound starts when its runaway is stopped.
  task random_swap(bit held = 0);
    bit          done;
    logic [31:0] status;
    swap_old = env.model.active_bank();
    env.write_swap(1);
    op_swaps++;
    jm_report::debug($sformatf("swap %0d written, bank %0d to %0d, update before it %0d, held %0d", env.swaps_accepted,
                               swap_old, 1 - swap_old, swap_update_before, held));
    swap_open = 1;
    swap_hold = held;
    swap_release = env.cycle;
    swap_release_known = !held && !swap_update_before;
    swap_release_update = !held && swap_update_before;
    swap_flip_known = !swap_update_before;
    read_swap_status(done, status);
  endtask

  // Polls until the open swap is done; the writes in between are those a
  // swap may meet whether it is still pending or not
  task finish_swap(int unsigned limit = 3000);
    bit          done = 0;
    logic [31:0] status;
    if (!swap_open) return;
    for (int unsigned n = 0; n < limit && !done; n++) begin
      read_swap_status(done, status);
      if (done) break;
      if (status[STATUS_ENTRY_BUSY]) continue;
      case ($urandom_range(9))
        0: neutral_active_write();
        1: old_bank_taken_write();
        default: repeat ($urandom_range(1, 12)) @(env.ctrl.monitor);
      endcase
    end
    if (!done) begin
      jm_report::error($sformatf("bank_swap_random: SWAP_DONE not seen in %0d polls, STATUS %08h", limit, status));
      swap_traffic_stop = 1;
      env.finish();
    end
  endtask

  // IRQ_STATUS bits and the block interrupt, which follows the enabled ones
  // within two cycles, then the bits cleared
  task check_reject_irq(logic [31:0] set_bits, logic [31:0] clear_bits, string what);
    logic [31:0] irq;
    repeat (3) @(env.ctrl.monitor);
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect((irq & set_bits) == set_bits && (irq & clear_bits) == 0,
                $sformatf("%s: IRQ_STATUS %08h, expected bits %08h set and %08h clear", what, irq, set_bits,
                          clear_bits));
    swap_expect(env.ctrl.monitor.irq_block == ((irq & env.irq_enable) != 0),
                $sformatf("%s: irq_block %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", what,
                          env.ctrl.monitor.irq_block, irq, env.irq_enable));
    env.csr.write_ok(CSR_IRQ_STATUS, irq & (set_bits | clear_bits) & ~(32'h1 << IRQ_SWAP_DONE));
    repeat (3) @(env.ctrl.monitor);
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(env.ctrl.monitor.irq_block == ((irq & env.irq_enable) != 0),
                $sformatf("%s: irq_block %0d after the clear, IRQ_STATUS %08h", what, env.ctrl.monitor.irq_block, irq));
  endtask

  // ---------------------------------------------------------------------------
  // Register operations
  // ---------------------------------------------------------------------------

  // A whole variant into the standby bank. With behind set, the last entry's
  // update is still running when the swap is written.
  task load_standby(bit behind);
    int          standby = 1 - env.model.active_bank();
    jm_program   prog = env.model.bank_for_write(standby);
    int          list[$];
    int          last;
    variant_entries(list);
    last = list[list.size() - 1];
    apply_variant(prog, random_mark(), flow_channel($urandom_range(1)), program_t'($urandom_range(1, 3)),
                  $urandom_range(1), random_budget());
    jm_report::debug($sformatf("load of bank %0d: mark %h, flow channel %0d, number %0d, default keep %0d, budget %0d",
                               standby, prog.action[MARK_ENTRY].immediate, prog.classes[0].new_flow.channel,
                               prog.number, prog.default_keep, prog.budget));
    for (int c = 0; c < 16; c++) env.write_class(c, prog.classes[c], standby);
    env.csr.write_ok(bank_register(standby, BANK_PROGRAM), program_word(prog.number, prog.default_keep));
    env.csr.write_ok(bank_register(standby, BANK_SEARCH_BUDGET), 32'(prog.budget));
    foreach (list[i]) begin
      int index = list[i];
      if (index == last) continue;
      env.write_entry(index, prog.entry[index], prog.action[index], 1, standby);
    end
    env.stage_entry(last, prog.entry[last], prog.action[last], standby);
    env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
    op_loads++;
    if (behind) begin
      swap_update_before = 1;
      op_loads_behind++;
      random_swap();
      jm_bank_cover::note(BANK_SWAP_AFTER_LOAD);
      return;
    end
    env.wait_entry_idle();
  endtask

  // One write of the standby bank, through the rule of its register
  task standby_write(output bit update_running);
    int          standby = 1 - env.model.active_bank();
    jm_program   prog = env.model.bank_for_write(standby);
    int          index;
    update_running = 0;
    op_standby_writes++;
    case ($urandom_range(7))
      0, 1: begin
        index = MARK_ENTRY;
        prog.action[MARK_ENTRY].immediate = random_mark();
        prog.valid[MARK_ENTRY] = 1;
        env.stage_entry(index, prog.entry[index], prog.action[index], standby);
        env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
        update_running = 1;
      end
      2: begin
        index = junk_index();
        prog.set_entry(index, junk_entry(), action_t'({$urandom, $urandom, $urandom}));
        env.stage_entry(index, prog.entry[index], prog.action[index], standby);
        env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
        update_running = 1;
      end
      3: begin
        index = junk_index();
        prog.valid[index] = 0;
        env.csr.write_ok(CSR_ENTRY_INDEX, (32'(standby) << ENTRY_INDEX_BANK) | 32'(index));
        env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h2);
        update_running = 1;
      end
      4: begin
        // One layer entry moved to the other flow channel
        search_key_t value;
        index = 7 + $urandom_range(1);
        value = search_key_t'(prog.entry[index].value);
        value.channel = channel_t'(flow_channel($urandom_range(1)));
        prog.entry[index].value = value;
        prog.valid[index] = 1;
        env.stage_entry(index, prog.entry[index], prog.action[index], standby);
        env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
        update_running = 1;
      end
      5: begin
        prog.number = program_t'($urandom_range(1, 3));
        prog.default_keep = $urandom_range(1);
        env.csr.write_ok(bank_register(standby, BANK_PROGRAM), program_word(prog.number, prog.default_keep));
      end
      6: begin
        prog.budget = random_budget();
        env.csr.write_ok(bank_register(standby, BANK_SEARCH_BUDGET), 32'(prog.budget));
      end
      default: begin
        int c = $urandom_range(15);
        prog.classes[c].new_flow = '{channel: channel_t'(flow_channel($urandom_range(1))), state: 12'd0};
        env.csr.write_ok(class_register(standby, c, 1), {8'h0, prog.classes[c].new_flow});
      end
    endcase
    jm_report::debug($sformatf("standby write of bank %0d: mark %h, layer channels %0d %0d, new-flow channels %0d, number %0d, default keep %0d, budget %0d",
                               standby, prog.action[MARK_ENTRY].immediate, prog.entry[7].value[35:24],
                               prog.entry[8].value[35:24], prog.classes[0].new_flow.channel, prog.number,
                               prog.default_keep, prog.budget));
    if (env.model.unresolved() > 0) jm_bank_cover::note(BANK_STANDBY_WRITE);
  endtask

  // A write of the active bank that no packet can tell: a junk entry, or a
  // register written with its own value
  task neutral_active_write();
    int          active = env.model.active_bank();
    jm_program   prog = env.model.bank_for_write(active);
    int          index;
    logic [1:0]  response;
    logic [31:0] irq;
    op_active_writes++;
    case ($urandom_range(2))
      0: begin
        index = junk_index();
        prog.set_entry(index, junk_entry(), action_t'({$urandom, $urandom, $urandom}));
        env.write_entry(index, prog.entry[index], prog.action[index], 1, active);
      end
      1: begin
        env.csr.write(bank_register(active, BANK_PROGRAM), program_word(prog.number, prog.default_keep), response);
        swap_expect(response == 2'b00, $sformatf("PROGRAM[%0d] while active: response %0d", active, response));
      end
      default: begin
        int c = $urandom_range(15);
        env.csr.write(class_register(active, c), {8'h0, prog.classes[c].entry}, response);
        swap_expect(response == 2'b00, $sformatf("CLASS_ENTRY[%0d][%0d] while active: response %0d", active, c,
                                                 response));
      end
    endcase
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(!irq[IRQ_BANK_REJECTED], $sformatf("IRQ_STATUS %08h after a write of the active bank %0d", irq,
                                                   active));
  endtask

  // A junk entry of the active bank, an ordered update, with the swap
  // written while it may still be in progress, so that the flip waits
  task ordered_write_then_swap();
    int        active = env.model.active_bank();
    jm_program prog = env.model.bank_for_write(active);
    int        index = junk_index();
    op_active_writes++;
    prog.set_entry(index, junk_entry(), action_t'({$urandom, $urandom, $urandom}));
    env.stage_entry(index, prog.entry[index], prog.action[index], active);
    env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h1);
    swap_update_before = 1;
    random_swap();
  endtask

  // Writes to the old bank that a pending swap takes, and that change no
  // packet: a junk entry invalidated, or a budget that no path reaches
  task old_bank_taken_write();
    int          old = swap_old;
    jm_program   prog = env.model.bank_for_write(old);
    logic [31:0] irq;
    if (!env.model.swap_maybe_pending()) return;
    op_old_taken++;
    if ($urandom_range(1) || prog.budget inside {[1 : RANDOM_PATH_SEARCHES - 1]}) begin
      int index = junk_index();
      prog.valid[index] = 0;
      env.csr.write_ok(CSR_ENTRY_INDEX, (32'(old) << ENTRY_INDEX_BANK) | 32'(index));
      env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h2);
      env.wait_entry_idle();
    end else begin
      prog.budget = (prog.budget == 0) ? 16'd0 : 16'($urandom_range(RANDOM_PATH_SEARCHES, 40));
      env.csr.write_ok(bank_register(old, BANK_SEARCH_BUDGET), 32'(prog.budget));
    end
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(!irq[IRQ_BANK_REJECTED], $sformatf("IRQ_STATUS %08h after a write that bank %0d takes while old", irq,
                                                   old));
    jm_bank_cover::note(BANK_OLD_INVALIDATE_TAKEN);
  endtask

  // A barrier under traffic, polled until done
  task random_barrier();
    bit          done;
    logic [31:0] irq;
    op_barriers++;
    env.csr.write_ok(CSR_COMMAND, 32'h1 << COMMAND_BARRIER);
    env.csr.wait_for(CSR_STATUS, 32'h1 << STATUS_BARRIER_DONE, 32'h1 << STATUS_BARRIER_DONE, 500, "barrier", done);
    swap_checks++;
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(irq[IRQ_BARRIER_DONE], $sformatf("IRQ_STATUS %08h after BARRIER_DONE", irq));
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_BARRIER_DONE);
  endtask

  // ---------------------------------------------------------------------------
  // A swap held pending by a runaway
  // ---------------------------------------------------------------------------

  // Sends a frame that loops on the active bank and waits until a barrier
  // shows it running: the barrier's snapshot holds it and never completes,
  // while every other packet ends within its few searches
  task start_held_runaway(output bit running);
    int          active = env.model.active_bank();
    jm_program   prog = env.model.bank_for_write(active);
    jm_tx_frame  frame;
    logic [31:0] status;
    running = 0;
    if (prog.budget != 0 && prog.budget < RANDOM_PATH_SEARCHES) return;

    // The loop entry and a zero budget; neither changes another packet
    if (!prog.valid[LOOP_ENTRY] || prog.entry[LOOP_ENTRY] != swap_template.entry[LOOP_ENTRY]) begin
      prog.set_entry(LOOP_ENTRY, swap_template.entry[LOOP_ENTRY], swap_template.action[LOOP_ENTRY]);
      env.write_entry(LOOP_ENTRY, prog.entry[LOOP_ENTRY], prog.action[LOOP_ENTRY], 1, active);
    end
    if (prog.budget != 0) begin
      prog.budget = 0;
      env.csr.write_ok(bank_register(active, BANK_SEARCH_BUDGET), 32'h0);
    end

    runaway_port = $urandom_range(3);
    frame = env.send(runaway_port, plain_frame(swap_runaways++, 8'(LOOP_KIND)), -1, 1);
    runaway_mac_time = frame.mac_time;
    while (!env.accept_cycle.exists(frame.mac_time)) @(env.ctrl.monitor);
    for (int attempt = 0; attempt < 4 && !running; attempt++) begin
      repeat (200) @(env.ctrl.monitor);
      env.csr.write_ok(CSR_COMMAND, 32'h1 << COMMAND_BARRIER);
      op_barriers++;
      running = 1;
      for (int n = 0; n < 30; n++) begin
        repeat (50) @(env.ctrl.monitor);
        env.read_status(status);
        if (status[STATUS_BARRIER_DONE]) begin
          running = 0;
          break;
        end
      end
    end
    swap_expect(running, "a runaway on the active bank never held a barrier");
  endtask

  // The runaway held a barrier before the swap, so it took the bank that
  // was active then. With no record until it is stopped, and none at all
  // when its bank drops it, the model is told so.
  function void bound_runaway();
    string name = env.model.capture_name(runaway_port, runaway_mac_time);
    if (!env.model.by_capture.exists(name)) begin
      jm_report::error($sformatf("bank_swap_random: runaway at %0d on port %0d unknown to the model", runaway_mac_time,
                                 runaway_port));
      return;
    end
    env.model.by_capture[name].hi = env.model.swaps_written();
  endfunction

  task held_swap();
    bit          running;
    bit          done;
    int          old;
    jm_program   prog;
    logic [31:0] value;
    logic [31:0] status;
    logic [31:0] irq;
    logic [1:0]  response;
    start_held_runaway(running);
    if (!running) return;
    op_held++;
    bound_runaway();
    random_swap(1);
    old = swap_old;
    do begin
      read_swap_status(done, status);
      swap_expect(!done && status[STATUS_SWAP_PENDING], $sformatf("STATUS %08h while a runaway holds bank %0d", status,
                                                                  old));
      if (done) return;
    end while (status[STATUS_ENTRY_BUSY]);

    // Refused and taken writes, in random order
    repeat ($urandom_range(3, 8)) begin
      prog = env.model.banks[old];
      case ($urandom_range(7))
        0: begin
          env.write_swap(0);
          check_reject_irq(32'h1 << IRQ_SWAP_REJECTED, 32'h1 << IRQ_BANK_REJECTED, "second swap while pending");
          jm_bank_cover::note(BANK_SWAP_REFUSED);
          op_refused++;
        end
        1: begin
          // With a barrier, which starts a new snapshot holding the runaway
          env.write_swap(0, 32'h1 << COMMAND_BARRIER);
          check_reject_irq(32'h1 << IRQ_SWAP_REJECTED, 0, "swap with a barrier while pending");
          env.read_status(status);
          swap_expect(!status[STATUS_BARRIER_DONE], $sformatf("STATUS %08h: barrier done with the runaway running",
                                                              status));
          jm_bank_cover::note(BANK_SWAP_WITH_COMMAND);
          op_refused++;
        end
        2: begin
          env.write_swap(0, 32'h1 << COMMAND_TABLE_CLEAR, 2'b10);
          check_reject_irq(32'h1 << IRQ_SWAP_REJECTED, 32'h1 << IRQ_BANK_REJECTED, "swap with a table clear");
          env.read_status(status);
          swap_expect(!status[STATUS_CLEAR_BUSY], $sformatf("STATUS %08h: a refused table clear started", status));
          op_refused++;
        end
        3: begin
          env.csr.write(bank_register(old, BANK_PROGRAM), program_word(program_t'($urandom), $urandom_range(1)),
                        response);
          swap_expect(response == 2'b10, $sformatf("PROGRAM[%0d] while old: response %0d", old, response));
          check_reject_irq(32'h1 << IRQ_BANK_REJECTED, 0, "PROGRAM of the old bank");
          env.csr.read_ok(bank_register(old, BANK_PROGRAM), value);
          swap_expect(value == program_word(prog.number, prog.default_keep),
                      $sformatf("PROGRAM[%0d] reads %08h after a refused write", old, value));
          jm_bank_cover::note(BANK_OLD_WRITE_REFUSED);
          op_refused++;
        end
        4: begin
          int c = $urandom_range(15);
          bit new_flow = $urandom_range(1);
          env.csr.write(class_register(old, c, new_flow), {8'h0, 24'($urandom)}, response);
          swap_expect(response == 2'b10, $sformatf("class register %0d of bank %0d while old: response %0d", c, old,
                                                   response));
          check_reject_irq(32'h1 << IRQ_BANK_REJECTED, 0, "class register of the old bank");
          env.csr.read_ok(class_register(old, c, new_flow), value);
          swap_expect(value == {8'h0, new_flow ? prog.classes[c].new_flow : prog.classes[c].entry},
                      $sformatf("class register %0d of bank %0d reads %08h after a refused write", c, old, value));
          jm_bank_cover::note(BANK_OLD_WRITE_REFUSED);
          op_refused++;
        end
        5: begin
          // The mark entry with another mark: refused, so packets that run
          // on this bank later still carry the mark the model holds
          action_t action = prog.action[MARK_ENTRY];
          action.immediate = random_mark();
          env.stage_entry(MARK_ENTRY, prog.entry[MARK_ENTRY], action, old);
          env.csr.write(CSR_ENTRY_COMMAND, 32'h1, response);
          swap_expect(response == 2'b10, $sformatf("entry WRITE of bank %0d while old: response %0d", old, response));
          env.read_status(status);
          swap_expect(!status[STATUS_ENTRY_BUSY], $sformatf("STATUS %08h: a refused entry write started", status));
          check_reject_irq(32'h1 << IRQ_BANK_REJECTED, 0, "entry WRITE of the old bank");
          jm_bank_cover::note(BANK_OLD_WRITE_REFUSED);
          op_refused++;
        end
        6: old_bank_taken_write();
        default: neutral_active_write();
      endcase
      read_swap_status(done, status);
      swap_expect(!done && status[STATUS_SWAP_PENDING], $sformatf("STATUS %08h while a runaway holds bank %0d", status,
                                                                  old));
      if (done) return;
    end
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(!irq[IRQ_SWAP_DONE], $sformatf("IRQ_STATUS %08h: SWAP_DONE while a runaway holds the old bank", irq));

    // The runaway is stopped through its budget or its loop entry, and the
    // bound runs from there
    prog = env.model.bank_for_write(old);
    if ($urandom_range(1)) begin
      prog.budget = 16'($urandom_range(RANDOM_PATH_SEARCHES, 40));
      env.csr.write_ok(bank_register(old, BANK_SEARCH_BUDGET), 32'(prog.budget));
      jm_bank_cover::note(BANK_OLD_BUDGET_TAKEN);
      swap_release = env.cycle;
      swap_release_known = 1;
      swap_hold = 0;
    end else begin
      prog.valid[LOOP_ENTRY] = 0;
      env.csr.write_ok(CSR_ENTRY_INDEX, (32'(old) << ENTRY_INDEX_BANK) | 32'(LOOP_ENTRY));
      env.csr.write_ok(CSR_ENTRY_COMMAND, 32'h2);
      jm_bank_cover::note(BANK_OLD_INVALIDATE_TAKEN);
      swap_release_update = 1;
      swap_release_known = 0;
      swap_hold = 0;
    end
    env.check_irq(0, 32'h1 << IRQ_BANK_REJECTED, "write that stops the runaway");
    swap_checks++;
    finish_swap();
    jm_bank_cover::note(BANK_RUNAWAY_STOPPED);
    if (swap_longest > swap_held_longest) swap_held_longest = swap_longest;

    // The barrier held by the runaway completes with it
    env.csr.wait_for(CSR_STATUS, 32'h1 << STATUS_BARRIER_DONE, 32'h1 << STATUS_BARRIER_DONE, 100,
                     "barrier held by the runaway", done);
    swap_checks++;
    env.csr.read_ok(CSR_IRQ_STATUS, irq);
    swap_expect(irq[IRQ_BARRIER_DONE], $sformatf("IRQ_STATUS %08h after the runaway's barrier", irq));
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_BARRIER_DONE);
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // Frames on many flows over the four ports, in bursts of random spacing,
  // with a few frames without a flow. A port sends at most a third of its
  // line rate, so that the records stay within the host bus: a packet whose
  // records are all dropped at admission leaves its bank, and so its flow's
  // later contexts, open to the model.
  task random_traffic(int frames);
    int n = 0;
    while (n < frames && !swap_traffic_stop) begin
      int burst = $urandom_range(4, 24);
      int spacing = ($urandom_range(3) == 0) ? 0 : $urandom_range(8, 60);
      for (int k = 0; k < burst && n < frames; k++, n++) begin
        int     port = $urandom_range(3);
        bytes_t data;
        int     beats;
        while (env.macs[port].queue.size() >= 2) @(env.ctrl.monitor);
        if ($urandom_range(99) < 4) data = plain_frame(n, 8'($urandom_range(8'h98)));
        else data = mark_frame($urandom_range(swap_flows - 1), $urandom_range(20, 600));
        beats = (data.size() + 4 + BEAT_BYTES - 1) / BEAT_BYTES;
        void'(env.send(port, data, -1, 2 * beats + $urandom_range(spacing)));
      end
      repeat ($urandom_range(20, 400)) @(env.ctrl.monitor);
    end
    env.wait_ports_idle();
  endtask

  // ---------------------------------------------------------------------------
  // The test
  // ---------------------------------------------------------------------------

  task bank_swap_random();
    bit              traffic_done = 0;
    jm_program       prog;
    int              restarted;
    int              continued;
    int              frames = 3000;
    int              first_order;
    longint unsigned records;
    env.max_cycles = 1_500_000;
    swap_flows = $urandom_range(64, 200);
    swap_template = read_program("mark_a");

    // Both banks start from variants of the mark program
    bring_up();
    env.model.lazy = 1;
    for (int b = 0; b < PROGRAM_BANKS; b++) begin
      prog = env.model.bank_for_write(b);
      apply_variant(prog, random_mark(), flow_channel(b), program_t'(b + 1), 1, 16'd0);
      env.load_program(prog, b);
    end
    env.configure_ring(0);
    env.configure_ring(MARK_RING, 18, 14);
    env.configure_ring(EVENT_RING, 18, 14);
    env.configure_block(1, 0, 48'd1_000_000_000, EVENT_RING, 15, $urandom_range(8, 64));
    env.irq_enable = (32'h1 << IRQ_SWAP_REJECTED) | (32'h1 << IRQ_BANK_REJECTED);
    env.csr.write_ok(CSR_IRQ_ENABLE, env.irq_enable);
    go();
    first_order = env.model.packets;
    jm_report::info($sformatf("bank_swap_random: %0d frames over %0d flows, swap bound %0d cycles", frames, swap_flows,
                              SWAP_BOUND));

    fork
      begin
        random_traffic(frames);
        traffic_done = 1;
      end
      begin
        repeat (300) @(env.ctrl.monitor);
        while (!traffic_done) begin
          int pick = $urandom_range(99);
          if (pick < 20) begin
            load_standby($urandom_range(1));
          end else if (pick < 40) begin
            bit running;
            repeat ($urandom_range(1, 4)) begin
              standby_write(running);
              if (!running) continue;
              if ($urandom_range(2) == 0) begin
                swap_update_before = 1;
                random_swap();
                break;
              end
              env.wait_entry_idle();
            end
          end else if (pick < 50) begin
            repeat ($urandom_range(400)) @(env.ctrl.monitor);
            random_swap();
          end else if (pick < 60) begin
            ordered_write_then_swap();
          end else if (pick < 75) begin
            held_swap();
          end else if (pick < 85) begin
            random_barrier();
          end else begin
            neutral_active_write();
          end

          // Every swap is seen done; some are followed at once by more
          if (swap_open) begin
            finish_swap();
            while ($urandom_range(2) == 0) begin
              random_swap();
              op_back_to_back++;
              jm_bank_cover::note(BANK_SWAP_AFTER_DONE);
              finish_swap();
            end
          end
          begin
            bit          done;
            logic [31:0] status;
            read_swap_status(done, status);
          end
        end
      end
    join
    env.wait_drained();

    // Every packet resolved before the counts and the table
    env.model.settle(3);
    env.scoreboard.check_replays();
    env.report_model_problems();

    // What the run did and what it checked
    count_restarts(first_order, restarted, continued);
    if (restarted > 0) jm_bank_cover::note(BANK_RESTART);
    if (continued > 0) jm_bank_cover::note(BANK_CONTINUE);
    records = 0;
    foreach (env.scoreboard.matched[r]) records += env.scoreboard.matched[r];
    jm_report::info($sformatf("bank_swap_random: %0d swaps (%0d back to back, %0d held by a runaway), %0d loads (%0d with the swap behind the last entry), %0d standby writes, %0d writes of the active bank, %0d taken and %0d refused writes while pending, %0d barriers",
                              env.swap_done_cycles.size(), op_back_to_back, op_held, op_loads, op_loads_behind,
                              op_standby_writes, op_active_writes, op_old_taken, op_refused, op_barriers));
    jm_report::info($sformatf("bank_swap_random: longest swap %0d cycles from its release (%0d held), bound %0d",
                              swap_longest, swap_held_longest, SWAP_BOUND));
    jm_report::info($sformatf("bank_swap_random: %0d packets restarted their flow by program number and %0d continued it across a swap",
                              restarted, continued));
    jm_report::info($sformatf("bank_swap_random: %0d register checks over %0d STATUS reads, %0d records matched, %0d packets resolved to their bank",
                              swap_checks, op_status_reads, records, env.model.lazy_resolved));
    for (int r = 0; r <= EVENT_RING; r++) begin
      logic [31:0] value;
      env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_OVERLOAD), value);
      jm_report::info($sformatf("bank_swap_random: ring %0d dropped %0d records as overload", r, value));
    end
    swap_expect(env.swap_done_cycles.size() == env.swaps_accepted,
                $sformatf("%0d swaps accepted, %0d seen done", env.swaps_accepted, env.swap_done_cycles.size()));
    swap_expect(env.swap_done_cycles.size() >= 10 && op_held >= 2 && op_refused >= 4,
                $sformatf("only %0d swaps, %0d held and %0d refused writes", env.swap_done_cycles.size(), op_held,
                          op_refused));
    swap_expect(restarted > 0 && continued > 0,
                $sformatf("%0d restarted and %0d continued flows", restarted, continued));
    swap_expect(env.scoreboard.bank_records[0] > 0 && env.scoreboard.bank_records[1] > 0,
                $sformatf("records on bank 0: %0d, bank 1: %0d", env.scoreboard.bank_records[0],
                          env.scoreboard.bank_records[1]));
    env.set_enable(0);
    env.flush_and_check_table();
  endtask
