// =============================================================================
// jm_tb_ring_churn.svh : random ring reconfiguration under kept traffic
// =============================================================================

  // ---------------------------------------------------------------------------
  // State of the churned rings
  // ---------------------------------------------------------------------------

  // Rings 0 to 3 take every packet, by bits [1:0] of frame byte 5
  int              churn_epochs[4];
  longint unsigned churn_taken[4];
  longint unsigned churn_pruned[4];
  longint unsigned churn_delivered_start[4];
  int              churn_mode[4];
  bit              churn_release_pending[4];

  // Configuration words as last written: bases, sizes
  logic [31:0]     churn_config[4][6];

  // Rings disabled whose IDLE rise the test has not yet acknowledged
  bit              churn_idle_expected[4];
  time             churn_disable_time[4];
  time             churn_idle_clear_time;

  // Interrupt settings and the window since the last RING_IRQ clear
  int unsigned     churn_irq_count[4];
  int unsigned     churn_irq_timer[4];
  bit              churn_irq_window[4];
  bit              churn_irq_spans_enable[4];
  time             churn_irq_clear_start[4];
  time             churn_irq_clear_end[4];

  longint unsigned churn_until;
  int              churn_running;
  bit              churn_done;
  int              churn_frames;
  semaphore        churn_lock;
  longint unsigned churn_checks[string];
  longint unsigned churn_failures[string];

  // The first four failures of a kind are shown, so that one frequent
  // failure cannot hide the others behind the report's limit
  function void churn_check(string kind, bit condition, string message);
    if (!churn_checks.exists(kind)) begin
      churn_checks[kind] = 0;
      churn_failures[kind] = 0;
    end
    churn_checks[kind]++;
    if (condition) return;
    churn_failures[kind]++;
    if (churn_failures[kind] <= 4) jm_report::error(message);
  endfunction

  // ---------------------------------------------------------------------------
  // Program and traffic
  // ---------------------------------------------------------------------------

  // The first search keeps the packet to the ring named by frame byte 5, and
  // the second finishes it. Entries match the event code only, so a saved
  // flow context cannot change the outcome.
  function jm_program churn_program();
    jm_program   prog = new("churn");
    search_key_t value;
    search_key_t mask;
    for (int c = 0; c < 16; c++) begin
      prog.classes[c].entry = '{channel: 12'd1, state: 12'd0};
      prog.classes[c].new_flow = '{channel: 12'd1, state: 12'd0};
    end
    for (int r = 0; r < 4; r++) begin
      value = '0;
      mask = '0;
      value.event_code = event_t'(1);
      mask.event_code = '1;
      value.data[17:16] = 2'(r);
      mask.data[17:16] = 2'b11;
      prog.set_entry(r, '{value: value, mask: mask}, make_action(CHAN_STAY, 0, 0, OP_KEEP, 0, 0, 0, r));
    end
    value = '0;
    mask = '0;
    mask.event_code = '1;
    prog.set_entry(4, '{value: value, mask: mask}, make_action(CHAN_STAY, 0, 0, OP_FINISH));
    return prog;
  endfunction

  // Mostly mid-size frames, some of minimum size, and some whose records are
  // longer than the smallest data area
  function bytes_t churn_frame();
    int     roll = $urandom_range(99);
    int     payload;
    bytes_t frame;
    if (roll < 10) payload = 0;
    else if (roll < 15) payload = $urandom_range(4200, 6000);
    else payload = $urandom_range(1, 1460);
    frame = flow_frame($urandom_range(63), payload, $urandom_range(1));
    frame[5] = {frame[5][7:2], 2'($urandom_range(3))};
    return frame;
  endfunction

  task churn_traffic();
    while (env.cycle < churn_until) begin
      for (int p = 0; p < 4; p++)
        if (env.macs[p].queue.size() < 2) begin
          void'(env.send(p, churn_frame(), -1, $urandom_range(4)));
          churn_frames++;
        end
      @(env.ctrl.monitor);
    end
    churn_running--;
  endtask

  // ---------------------------------------------------------------------------
  // Host side of one ring
  // ---------------------------------------------------------------------------

  // Captures of a port arrive in sequence order, so a record passed over by
  // a later one of its port was dropped and can leave the expected list
  function void churn_prune(int r);
    for (int i = env.model.expected[r].size() - 1; i >= 0; i--)
      if (env.model.expected[r][i].skipped) begin
        env.model.expected[r].delete(i);
        churn_pruned[r]++;
      end
  endfunction

  // Read pointers after consumption: both in either order, the data pointer
  // alone, or none yet
  task churn_release(int r);
    jm_ring          ring = env.rings.rings[r];
    longint unsigned data_pointer = ring.data_position;
    longint unsigned desc_pointer = ring.desc_count * DESCRIPTOR_BYTES;
    int              roll = $urandom_range(99);
    if (roll < 10) begin
      churn_release_pending[r] = 1;
      return;
    end
    if (roll < 25) begin
      ring.release_to(data_pointer, ring.desc_released);
      env.csr.write_ok(ring_register(r, RING_DATA_READ), 32'(data_pointer));
      churn_release_pending[r] = 1;
      return;
    end
    ring.release_to(data_pointer, desc_pointer);
    if (roll < 40) begin
      env.csr.write_ok(ring_register(r, RING_DESC_READ), 32'(desc_pointer));
      env.csr.write_ok(ring_register(r, RING_DATA_READ), 32'(data_pointer));
    end else begin
      env.csr.write_ok(ring_register(r, RING_DATA_READ), 32'(data_pointer));
      env.csr.write_ok(ring_register(r, RING_DESC_READ), 32'(desc_pointer));
    end
    churn_release_pending[r] = 0;
  endtask

  // One step of the host: fast, slow, or stalled so that the ring fills
  task churn_host_step(int r);
    jm_ring ring = env.rings.rings[r];
    int     taken = 0;
    if ($urandom_range(99) < 3) begin
      int roll = $urandom_range(99);
      churn_mode[r] = (roll < 50) ? 0 : (roll < 75) ? 1 : 2;
    end
    case (churn_mode[r])
      0: begin
        repeat ($urandom_range(8, 40)) @(env.ctrl.monitor);
        taken = env.rings.consume_ring(ring);
      end
      1: begin
        repeat ($urandom_range(100, 400)) @(env.ctrl.monitor);
        taken = env.rings.consume_ring(ring, 1);
      end
      default: repeat (50) @(env.ctrl.monitor);
    endcase
    if (taken > 0) churn_prune(r);
    if (taken > 0 || churn_release_pending[r]) churn_release(r);
  endtask

  // ---------------------------------------------------------------------------
  // Interrupt moderation
  // ---------------------------------------------------------------------------

  // RING_IRQ against the deliveries since the last clear. Deliveries while the
  // clear was in flight may or may not count, and the bit may lag its cause
  // by a few cycles.
  function void churn_judge_irq(int r, bit value, time read_start, time read_end);
    int unsigned     count = churn_irq_count[r];
    int unsigned     timer = churn_irq_timer[r];
    longint unsigned upper = 0;
    longint unsigned lower = 0;
    time             first_upper = 0;
    time             first_lower = 0;
    time             last_before = 0;
    bit              may_set;
    bit              must_set;
    string           context_text;
    string           deliveries = "";
    for (int i = env.rings.delivery_time[r].size() - 1; i >= 0; i--) begin
      time at = env.rings.delivery_time[r][i];
      if (at < churn_irq_clear_start[r]) begin
        last_before = at;
        break;
      end
      if (at > read_end) continue;
      upper++;
      first_upper = at;
      if (upper <= 16) deliveries = $sformatf(" %0d%s", at / 1000, deliveries);
      if (at > churn_irq_clear_end[r] && at + 8 * CLOCK_PS <= read_start) begin
        lower++;
        first_lower = at;
      end
    end
    may_set = (count != 0 && upper >= count) ||
              (timer != 0 && upper != 0 && read_end >= first_upper + (longint'(timer) - 2) * CLOCK_PS);
    must_set = (count != 0 && lower >= count) ||
               (timer != 0 && lower != 0 && read_start >= first_lower + (longint'(timer) + 8) * CLOCK_PS);
    context_text = $sformatf("IRQ_COUNT %0d, IRQ_TIMER %0d, %0d to %0d descriptors delivered since the clear", count,
                             timer, lower, upper);
    context_text = {context_text, $sformatf("; clear written from %0d to %0d ns, RING_IRQ read from %0d to %0d ns",
                                            churn_irq_clear_start[r] / 1000, churn_irq_clear_end[r] / 1000,
                                            read_start / 1000, read_end / 1000)};
    if (deliveries == "") deliveries = " none";
    context_text = {context_text, $sformatf("; deliveries at ns%s, the last before the clear at %0d ns", deliveries,
                                            last_before / 1000)};
    if (env.irq_rise[r].size() > 0)
      context_text = {context_text, $sformatf("; irq_ring last rose at %0d ns", env.irq_rise[r][$] / 1000)};
    if (churn_irq_spans_enable[r]) context_text = {context_text, "; the window spans a ring enable"};
    if (value) churn_check("ring_irq_set_by_cause", may_set, $sformatf("ring %0d: RING_IRQ set without a cause (%s)",
                                                                       r, context_text));
    else churn_check("ring_irq_set_when_due", !must_set, $sformatf("ring %0d: RING_IRQ clear though due (%s)", r,
                                                                   context_text));
  endfunction

  // Reads and judges RING_IRQ, sometimes changes the settings under traffic,
  // and clears the bit to open a new window
  task churn_irq(int r);
    logic [31:0] value;
    time         read_start = $time;
    env.csr.read_ok(ring_register(r, RING_IRQ), value);
    if (churn_irq_window[r]) churn_judge_irq(r, value[0], read_start, $time);
    if ($urandom_range(2) == 0) begin
      int roll = $urandom_range(99);
      churn_irq_count[r] = (roll < 25) ? 0 : (roll < 40) ? 1 : $urandom_range(2, 12);
      roll = $urandom_range(99);
      churn_irq_timer[r] = (roll < 40) ? 0 : $urandom_range(100, 3000);
      env.csr.write_ok(ring_register(r, RING_IRQ_COUNT), churn_irq_count[r]);
      env.csr.write_ok(ring_register(r, RING_IRQ_TIMER), churn_irq_timer[r]);
      churn_irq_window[r] = 0;
      jm_report::debug($sformatf("ring %0d: IRQ_COUNT %0d and IRQ_TIMER %0d written by %0d ns", r, churn_irq_count[r],
                                 churn_irq_timer[r], $time / 1000));
    end
    if ($urandom_range(4) == 0) return;
    churn_irq_clear_start[r] = $time;
    env.csr.write_ok(ring_register(r, RING_IRQ), 1);
    churn_irq_clear_end[r] = $time;
    churn_irq_window[r] = 1;
    jm_report::debug($sformatf("ring %0d: RING_IRQ %0d read and cleared from %0d to %0d ns", r, value[0],
                               read_start / 1000, $time / 1000));
    churn_irq_spans_enable[r] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Refused configuration writes
  // ---------------------------------------------------------------------------

  // A base, size or ENABLE write to a ring that is enabled, or disabled with a
  // host write still unanswered so that IDLE is surely 0. The lock keeps the
  // IRQ_STATUS bit and the counter to one writer at a time.
  task churn_refuse(int r, bit enabled);
    logic [15:0] offsets[7] = '{RING_DATA_BASE_LO, RING_DATA_BASE_HI, RING_DATA_SIZE, RING_DESC_BASE_LO,
                                RING_DESC_BASE_HI, RING_DESC_SIZE, RING_CTRL};
    string       names[7] = '{"DATA_BASE_LO", "DATA_BASE_HI", "DATA_SIZE", "DESC_BASE_LO", "DESC_BASE_HI",
                              "DESC_SIZE", "RING_CTRL.ENABLE"};
    int          which = $urandom_range(6);
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] desc_write_before;
    logic [1:0]  response;
    int          serial = -1;
    string       state = enabled ? "enabled" : "disabled with a host write unanswered";
    string       kind;
    case (which)
      2: data = $urandom_range(12, 30);
      5: data = $urandom_range(8, 24);
      6: data = 1;
      default: data = $urandom;
    endcase
    kind = (which == 6) ? (enabled ? "refused_enable_while_enabled" : "refused_enable_while_draining") :
           (enabled ? "refused_config_while_enabled" : "refused_config_while_draining");

    churn_lock.get();
    if (!enabled) begin
      serial = env.rings.unanswered_write(r, 200);
      if (serial < 0) begin
        churn_lock.put();
        return;
      end
    end
    if (which == 6 && enabled) env.csr.read_ok(ring_register(r, RING_DESC_WRITE), desc_write_before);
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_CONFIG_REJECTED);
    env.csr.write(ring_register(r, offsets[which]), data, response);
    if (!enabled && !env.rings.still_unanswered(serial))
      jm_report::error($sformatf("ring %0d: host write %0d answered during the %s probe, so IDLE was not known",
                                 r, serial, names[which]));
    churn_check(kind, response == 2'b10, $sformatf("ring %0d: %s = %08h written while %s: response %0d, expected SLVERR",
                                                   r, names[which], data, state, response));
    if (response == 2'b10) begin
      env.config_rejected++;
      env.csr.read_ok(ring_register(r, RING_STATUS), value);
      churn_check("config_rejected_status", value[1],
                  $sformatf("ring %0d: RING_STATUS %08h without CONFIG_REJECTED after a refused %s write", r, value,
                            names[which]));
      env.csr.read_ok(CSR_IRQ_STATUS, value);
      churn_check("config_rejected_irq", value[IRQ_CONFIG_REJECTED],
                  $sformatf("ring %0d: IRQ_STATUS %08h without CONFIG_REJECTED after a refused %s write", r, value,
                            names[which]));
    end
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h310, value);
    churn_check("config_rejected_counter", value == 32'(env.config_rejected),
                $sformatf("config_rejected counter %0d, expected %0d", value, env.config_rejected));

    // No effect
    env.csr.read_ok(ring_register(r, offsets[which]), value);
    if (which == 6)
      churn_check("refused_write_no_effect", value == 32'(enabled),
                  $sformatf("ring %0d: RING_CTRL reads %08h after a refused ENABLE write while %s", r, value, state));
    else
      churn_check("refused_write_no_effect", value == churn_config[r][which],
                  $sformatf("ring %0d: %s reads %08h after a refused write of %08h, configured %08h", r, names[which],
                            value, data, churn_config[r][which]));
    if (which == 6 && enabled) begin
      env.csr.read_ok(ring_register(r, RING_DESC_WRITE), value);
      churn_check("refused_write_no_effect", value >= desc_write_before,
                  $sformatf("ring %0d: DESC_WRITE went from %0d to %0d over a refused ENABLE write", r,
                            desc_write_before, value));
    end
    churn_lock.put();
  endtask

  // ---------------------------------------------------------------------------
  // Ring change
  // ---------------------------------------------------------------------------

  function void churn_drop_regions(int r);
    jm_ring ring = env.rings.rings[r];
    for (int i = env.host.regions.size() - 1; i >= 0; i--)
      if (env.host.regions[i].base == ring.data_base || env.host.regions[i].base == ring.desc_base)
        env.host.regions.delete(i);
  endfunction

  // New areas, one of three places per ring, down to the smallest sizes.
  // Base bits below the area size are set at random, since the ring must
  // take them as zero. The enable must clear whatever the read pointers hold.
  task churn_enable(int r, bit quick);
    jm_ring          ring = env.rings.rings[r];
    int              data_log2 = ($urandom_range(99) < 35) ? 12 : $urandom_range(13, 16);
    int              desc_log2 = ($urandom_range(99) < 35) ? 8 : $urandom_range(9, 12);
    int              place = churn_epochs[r] % 3;
    longint unsigned data_base = HOST_DATA_BASE + HOST_RING_STRIDE * r + 64'h0100_0000 * place;
    longint unsigned desc_base = HOST_DESC_BASE + HOST_RING_STRIDE * r + 64'h0100_0000 * place;
    logic [31:0]     value;
    logic [15:0]     offsets[6] = '{RING_DATA_BASE_LO, RING_DATA_BASE_HI, RING_DATA_SIZE, RING_DESC_BASE_LO,
                                    RING_DESC_BASE_HI, RING_DESC_SIZE};
    int              pointer_choice;
    logic [31:0]     data_read;
    logic [31:0]     desc_read;
    string           before_text;
    churn_epochs[r]++;
    env.rings.start(r, data_base, data_log2, desc_base, desc_log2);
    ring.manual = 1;
    ring.consume = 1;
    churn_release_pending[r] = 0;
    env.host.regions.push_back('{base: data_base, size: 64'd1 << data_log2, name: $sformatf("ring %0d data", r)});
    env.host.regions.push_back('{base: desc_base, size: 64'd1 << desc_log2, name: $sformatf("ring %0d descriptors", r)});
    churn_config[r][0] = data_base[31:0];
    churn_config[r][1] = data_base[63:32];
    churn_config[r][2] = data_log2;
    churn_config[r][3] = desc_base[31:0];
    churn_config[r][4] = desc_base[63:32];
    churn_config[r][5] = desc_log2;
    if ($urandom_range(1)) churn_config[r][0] |= $urandom & ((32'h1 << data_log2) - 1);
    if ($urandom_range(1)) churn_config[r][3] |= $urandom & ((32'h1 << desc_log2) - 1);
    foreach (offsets[i]) env.csr.write_ok(ring_register(r, offsets[i]), churn_config[r][i]);

    // Read pointers before the enable: junk, zero, or left from the last epoch
    pointer_choice = $urandom_range(2);
    if (pointer_choice < 2) begin
      data_read = (pointer_choice == 0) ? $urandom : 0;
      desc_read = (pointer_choice == 0) ? $urandom : 0;
      env.csr.write_ok(ring_register(r, RING_DATA_READ), data_read);
      env.csr.write_ok(ring_register(r, RING_DESC_READ), desc_read);
    end
    before_text = (pointer_choice == 2) ? "left from the last epoch" :
                  $sformatf("%08h and %08h written before the enable", data_read, desc_read);

    env.csr.write_ok(ring_register(r, RING_CTRL), 1);
    ring.enabled = 1;
    churn_delivered_start[r] = env.rings.delivered[r];
    churn_irq_spans_enable[r] = 1;
    jm_report::debug($sformatf("ring %0d: epoch %0d, data 2^%0d at %h, descriptors 2^%0d at %h", r, churn_epochs[r],
                               data_log2, data_base, desc_log2, desc_base));
    if (quick) return;

    // Pointers and status restart
    env.csr.read_ok(ring_register(r, RING_STATUS), value);
    churn_check("enable_status", value[1:0] == 2'b00,
                $sformatf("ring %0d: RING_STATUS %08h after enable, expected IDLE and CONFIG_REJECTED clear", r, value));
    env.csr.read_ok(ring_register(r, RING_DATA_READ), value);
    churn_check("enable_read_pointers", value == 0,
                $sformatf("ring %0d: DATA_READ %08h after enable, read pointers %s", r, value, before_text));
    env.csr.read_ok(ring_register(r, RING_DESC_READ), value);
    churn_check("enable_read_pointers", value == 0,
                $sformatf("ring %0d: DESC_READ %08h after enable, read pointers %s", r, value, before_text));
  endtask

  // Disable, a refused write while draining, IDLE, and the epoch's accounts
  task churn_disable(int r);
    jm_ring          ring = env.rings.rings[r];
    logic [31:0]     value;
    bit              idle = 0;
    longint unsigned start_cycle;
    churn_idle_expected[r] = 1;
    churn_disable_time[r] = $time;
    env.csr.write_ok(ring_register(r, RING_CTRL), 0);
    if ($urandom_range(99) < 80) churn_refuse(r, 0);

    // The host goes on reading while the ring drains
    start_cycle = env.cycle;
    while (!idle) begin
      env.csr.read_ok(ring_register(r, RING_STATUS), value);
      if (value[0]) begin
        idle = 1;
        break;
      end
      if (env.cycle - start_cycle > 60000) break;
      churn_host_step(r);
    end
    churn_check("idle_rises", idle, $sformatf("ring %0d: not IDLE %0d cycles after disable", r, env.cycle - start_cycle));
    churn_check("idle_after_responses", env.rings.ring_quiet(r),
                $sformatf("ring %0d: IDLE read while a host write of the ring was unanswered", r));
    if (churn_idle_clear_time < churn_disable_time[r]) begin
      env.csr.read_ok(CSR_IRQ_STATUS, value);
      churn_check("ring_idle_irq", value[IRQ_RING_IDLE],
                  $sformatf("ring %0d: IDLE without IRQ_STATUS.RING_IDLE (IRQ_STATUS %08h)", r, value));
    end
    churn_idle_clear_time = $time;
    env.csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_RING_IDLE);
    churn_idle_expected[r] = 0;

    // Every admitted record is in memory with its descriptor
    ring.consume = 1;
    void'(env.rings.consume_ring(ring));
    churn_prune(r);
    churn_taken[r] += ring.desc_count;
    churn_check("epoch_descriptors", ring.desc_count == ring.desc_written,
                $sformatf("ring %0d: %0d descriptors written, %0d consumed after IDLE", r, ring.desc_written,
                          ring.desc_count));
    churn_check("epoch_delivered", env.rings.delivered[r] - churn_delivered_start[r] == ring.desc_count,
                $sformatf("ring %0d: %0d descriptors answered in the epoch, %0d consumed", r,
                          env.rings.delivered[r] - churn_delivered_start[r], ring.desc_count));
    env.csr.read_ok(ring_register(r, RING_DESC_WRITE), value);
    churn_check("epoch_write_pointers", value == 32'(ring.desc_count * DESCRIPTOR_BYTES),
                $sformatf("ring %0d: DESC_WRITE %0d after IDLE, %0d descriptors consumed", r, value, ring.desc_count));
    env.csr.read_ok(ring_register(r, RING_DATA_WRITE), value);
    churn_check("epoch_write_pointers", value == 32'(ring.data_position),
                $sformatf("ring %0d: DATA_WRITE %0d after IDLE, records end at %0d", r, value, ring.data_position));
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_RECORD), value);
    churn_check("record_counter", value == 32'(churn_taken[r]),
                $sformatf("ring %0d: record counter %0d, %0d records consumed in %0d epochs", r, value, churn_taken[r],
                          churn_epochs[r]));
    ring.enabled = 0;
    churn_drop_regions(r);
  endtask

  // Enable, serve, disable and reconfigure until the end of traffic. A
  // disable may follow its enable at once.
  task churn_ring(int r);
    while (env.cycle < churn_until) begin
      bit              quick;
      longint unsigned dwell_end;
      quick = $urandom_range(99) < 15;
      churn_enable(r, quick);
      dwell_end = quick ? 0 : env.cycle + $urandom_range(300, 5000);
      while (env.cycle < dwell_end) begin
        int roll;
        churn_host_step(r);
        roll = $urandom_range(99);
        if (roll < 5) churn_irq(r);
        else if (roll < 8) churn_refuse(r, 1);
      end
      churn_disable(r);
      repeat ($urandom_range(0, 600)) @(env.ctrl.monitor);
    end
    churn_running--;
  endtask

  // IRQ_ENABLE holds RING_IDLE alone, so irq_block rises with it. Some ring
  // must then have been disabled and have every host write answered.
  task churn_idle_monitor();
    logic previous = 1'b0;
    while (!churn_done) begin
      @(env.ctrl.monitor);
      if (env.ctrl.monitor.irq_block === 1'b1 && previous !== 1'b1) begin
        bit found = 0;
        for (int r = 0; r < 4; r++) if (churn_idle_expected[r] && env.rings.ring_quiet(r)) found = 1;
        churn_check("ring_idle_rise", found,
                    $sformatf("irq_block rose with RING_IDLE while no disabled ring had every host write answered"));
      end
      previous = env.ctrl.monitor.irq_block;
    end
  endtask

  // ---------------------------------------------------------------------------
  // ring_churn
  // ---------------------------------------------------------------------------

  task ring_churn();
    longint unsigned cycles = 45_000;
    longint unsigned tail[4];
    longint unsigned offered_before[4];
    logic [31:0]     value;
    logic [31:0]     counts[4];
    longint unsigned total_checks = 0;
    int              block_idle;
    void'($value$plusargs("CHURN_CYCLES=%d", cycles));
    env.max_cycles = cycles + 200_000;

    bring_up();
    env.load_program(churn_program());
    block_idle = $urandom_range(16, 400);
    env.configure_block(0, 0, 48'd1_000_000_000, 0, 0, block_idle);
    env.check_ring_counters = 0;
    for (int r = 0; r < 4; r++) env.model.ring_draining[r] = 1;
    env.csr.write_ok(CSR_IRQ_ENABLE, 32'h1 << IRQ_RING_IDLE);
    env.irq_enable = 32'h1 << IRQ_RING_IDLE;
    churn_lock = new(1);

    // Host bus timing of the seed
    env.host.aw_ready_percent = $urandom_range(50, 100);
    env.host.w_ready_percent = $urandom_range(50, 100);
    env.host.jitter = $urandom_range(0, 200);
    jm_report::info($sformatf("ring_churn: BLOCK_IDLE %0d, host awready %0d%%, wready %0d%%, response jitter %0d cycles",
                              block_idle, env.host.aw_ready_percent, env.host.w_ready_percent, env.host.jitter));
    go();
    for (int p = 0; p < 4; p++) env.macs[p].pace = 1;

    churn_until = env.cycle + cycles;
    churn_running = 5;
    fork
      churn_traffic();
      churn_ring(0);
      churn_ring(1);
      churn_ring(2);
      churn_ring(3);
      churn_idle_monitor();
    join_none
    while (churn_running != 0) @(env.ctrl.monitor);
    churn_done = 1;
    env.wait_ports_idle();
    env.wait_finished();

    // Every ring disabled: a tail of frames is dropped as disabled, and
    // nothing reaches the host
    foreach (offered_before[r]) offered_before[r] = env.model.counts.offered[r];
    for (int n = 0; n < 40; n++) void'(env.send(n % 4, churn_frame(), -1, 2));
    churn_frames += 40;
    env.wait_ports_idle();
    env.wait_finished();
    repeat (3000) @(env.ctrl.monitor);
    foreach (tail[r]) tail[r] = env.model.counts.offered[r] - offered_before[r];
    churn_check("host_quiet_at_end", env.host.quiet(), "host writes still in flight with every ring disabled and idle");

    // Admitted and dropped records balance what the model offered
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        env.csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * c), value);
        counts[c] = value;
      end
      churn_check("record_counter", counts[RING_RECORD] == 32'(churn_taken[r]),
                  $sformatf("ring %0d: record counter %0d, %0d records consumed", r, counts[RING_RECORD],
                            churn_taken[r]));
      churn_check("offered_balance", 64'(counts[RING_RECORD]) + counts[RING_FULL] + counts[RING_OVERLOAD] +
                                         counts[RING_DISABLED] == env.model.counts.offered[r],
                  $sformatf("ring %0d: record %0d + ring_full %0d + overload %0d + disabled %0d, %0d offered", r,
                            counts[RING_RECORD], counts[RING_FULL], counts[RING_OVERLOAD], counts[RING_DISABLED],
                            env.model.counts.offered[r]));
      churn_check("missing_are_drops", env.model.expected[r].size() + churn_pruned[r] ==
                                           64'(counts[RING_FULL]) + counts[RING_OVERLOAD] + counts[RING_DISABLED],
                  $sformatf("ring %0d: %0d expected records never delivered, %0d counted as dropped", r,
                            env.model.expected[r].size() + churn_pruned[r],
                            64'(counts[RING_FULL]) + counts[RING_OVERLOAD] + counts[RING_DISABLED]));
      churn_check("tail_disabled", counts[RING_DISABLED] >= tail[r],
                  $sformatf("ring %0d: disabled counter %0d, %0d records offered after the last disable", r,
                            counts[RING_DISABLED], tail[r]));
      jm_report::info($sformatf("ring %0d: %0d epochs, %0d offered, %0d delivered, %0d ring_full, %0d overload, %0d disabled",
                                r, churn_epochs[r], env.model.counts.offered[r], counts[RING_RECORD], counts[RING_FULL],
                                counts[RING_OVERLOAD], counts[RING_DISABLED]));
    end
    env.csr.read_ok(CSR_COUNTER_BASE + 16'h310, value);
    churn_check("config_rejected_counter", value == 32'(env.config_rejected),
                $sformatf("config_rejected counter %0d, expected %0d", value, env.config_rejected));

    jm_report::info($sformatf("ring_churn: %0d frames, %0d cycles of churn, %0d records matched", churn_frames, cycles,
                              env.scoreboard.matched[0] + env.scoreboard.matched[1] + env.scoreboard.matched[2] +
                              env.scoreboard.matched[3]));
    foreach (churn_checks[kind]) begin
      jm_report::info($sformatf("ring_churn: %0d checks of %s, %0d failed", churn_checks[kind], kind,
                                churn_failures[kind]));
      total_checks += churn_checks[kind];
      if (churn_failures[kind] > 4)
        jm_report::error($sformatf("ring_churn: %0d failures of %s, the first four shown", churn_failures[kind], kind));
    end
    jm_report::info($sformatf("ring_churn: %0d checks of the host writes against the read pointers",
                              env.rings.checks_done));
    total_checks += env.rings.checks_done;
    jm_report::info($sformatf("ring_churn: %0d checks in all", total_checks));
    if (churn_epochs[0] + churn_epochs[1] + churn_epochs[2] + churn_epochs[3] < 8)
      jm_report::error("ring_churn: fewer than eight ring epochs in the run");
  endtask
