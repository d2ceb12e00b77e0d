// =============================================================================
// jm_tb_ring.svh : host ring consumer and record scoreboard
// =============================================================================

// -----------------------------------------------------------------------------
// Scoreboard: observed host records against the model
// -----------------------------------------------------------------------------

class jm_scoreboard;
  jm_model         model;
  longint unsigned matched[16];
  longint unsigned observed_count[16];

  // Rings whose records may be missing (ring full or disabled under traffic)
  bit              lossy[16];

  // Records that may arrive on any ring of a set (program rewritten under traffic)
  int              ring_alias[16];

  // Capture and event records matched, by the bank in them
  longint unsigned bank_records[2];

  function new(jm_model model);
    this.model = model;
    foreach (ring_alias[r]) ring_alias[r] = r;
  endfunction

  local function string describe(jm_record expected, jm_record observed, int at);
    string text = $sformatf("%s: byte %0d of %0d differs", expected.label, at, expected.bytes.size());
    if (at >= 0 && at < observed.bytes.size() && at < expected.bytes.size())
      text = {text, $sformatf(" (expected %02h, observed %02h)", expected.bytes[at], observed.bytes[at])};
    if (observed.bytes.size() != expected.bytes.size())
      text = {text, $sformatf(", observed length %0d", observed.bytes.size())};
    if (expected.kind == KIND_CAPTURE && at >= expected.bytes.size() - TRAILER_BYTES) begin
      trailer_t want = trailer_t'(unpack_bytes(expected.bytes, expected.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      trailer_t got = trailer_t'(unpack_bytes(observed.bytes, observed.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      text = {text, $sformatf("; trailer expected %p observed %p", want, got)};
    end
    return text;
  endfunction

  // A record of a packet whose bank the model takes from its records is
  // held by the model until the packet is resolved, and then checked here
  function void check(jm_record observed);
    if (model.claim(observed)) begin
      check_replays();
      return;
    end
    check_record(observed);
  endfunction

  // Sequence numbers of one port, modulo 2^16. The model may expect the
  // records of a port out of sequence order when it takes their banks from
  // other records.
  static function bit sequence_before(int first, int second);
    int distance = (second - first) & 16'hFFFF;
    return distance != 0 && distance < 32768;
  endfunction

  // Records the model resolved on its own, once the block was idle
  // They were delivered before records already checked, so port order is
  // not checked on them.
  function void check_replays();
    while (model.replay.size() > 0) check_record(model.replay.pop_front(), 0);
  endfunction

  local function void count_bank(jm_record observed);
    if (observed.kind == KIND_CAPTURE && observed.bytes.size() >= TRAILER_BYTES) begin
      trailer_t trailer = trailer_t'(unpack_bytes(observed.bytes, observed.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      bank_records[trailer.flags.bank]++;
    end else if (observed.kind == KIND_EVENT) begin
      event_record_t event_record = event_record_t'(unpack_bytes(observed.bytes, 0, EVENT_BYTES));
      bank_records[event_record.bank]++;
    end
  endfunction

  local function void check_record(jm_record observed, bit in_order = 1);
    int        ring = observed.ring;
    jm_record  candidates[$];
    int        positions[$];
    int        rings[$];
    observed_count[ring]++;
    count_bank(observed);
    if (observed.kind == KIND_EVENT) begin
      check_event(observed);
      return;
    end

    // Same-ring first, then aliases
    for (int r = 0; r < 16; r++) begin
      if (r != ring && ring_alias[r] != ring_alias[ring]) continue;
      for (int i = 0; i < model.expected[r].size(); i++) begin
        jm_record expected = model.expected[r][i];
        bit       same;
        if (expected.kind != observed.kind) continue;
        case (expected.kind)
          KIND_CAPTURE: same = expected.port == observed.port && expected.mac_time == observed.mac_time;
          default:      same = expected.bytes.size() == observed.bytes.size();
        endcase
        if (same) begin
          candidates.push_back(expected);
          positions.push_back(i);
          rings.push_back(r);
        end
      end
    end
    if (candidates.size() == 0) begin
      jm_report::error($sformatf("ring %0d: unexpected %s record (%s)", ring, observed.kind.name(), observed.label));
      return;
    end
    foreach (candidates[c]) begin
      if (candidates[c].differs(observed) < 0) begin
        // Captures of one port keep sequence order within a ring; an earlier
        // one still missing can only have been dropped at admission
        if (observed.kind == KIND_CAPTURE && !lossy[ring] && ring_alias[ring] == ring && in_order) begin
          if (candidates[c].skipped)
            jm_report::error($sformatf("ring %0d: %s delivered after a later capture of its port", ring,
                                       candidates[c].label));
          for (int i = 0; i < model.expected[rings[c]].size(); i++) begin
            jm_record earlier = model.expected[rings[c]][i];
            if (earlier.kind == KIND_CAPTURE && earlier.port == observed.port &&
                sequence_before(earlier.seq, candidates[c].seq))
              earlier.skipped = 1;
          end
        end
        model.expected[rings[c]].delete(positions[c]);
        matched[ring]++;
        return;
      end
    end
    jm_report::error($sformatf("ring %0d: %s", ring, describe(candidates[0], observed, candidates[0].differs(observed))));
    model.expected[rings[0]].delete(positions[0]);
  endfunction

  // Event records of one packet arrive in execution order, and any of them can
  // be dropped at admission. An observed record is matched to the first
  // outstanding record of its packet with the same bytes, and the earlier ones
  // are then taken as dropped. final_check holds them against the ring's
  // ring_full and overload counters.
  local function void check_event(jm_record observed);
    int       ring = observed.ring;
    jm_record candidates[$];
    int       rings[$];
    int       found = -1;

    // Outstanding records of the packet, in execution order
    for (int r = 0; r < 16; r++) begin
      if (r != ring && ring_alias[r] != ring_alias[ring]) continue;
      for (int i = 0; i < model.expected[r].size(); i++) begin
        jm_record expected = model.expected[r][i];
        int       at = candidates.size();
        if (expected.kind != KIND_EVENT || expected.port != observed.port || expected.seq != observed.seq) continue;
        while (at > 0 && candidates[at-1].index > expected.index) at--;
        candidates.insert(at, expected);
        rings.insert(at, r);
      end
    end
    if (candidates.size() == 0) begin
      jm_report::error($sformatf("ring %0d: unexpected EVENT record (%s)", ring, observed.label));
      return;
    end

    // A record dropped as a later one arrived can only come back out of order
    foreach (candidates[c]) begin
      if (!candidates[c].skipped && candidates[c].differs(observed) < 0) begin
        found = c;
        break;
      end
    end
    if (found < 0) begin
      foreach (candidates[c]) begin
        if (candidates[c].skipped && candidates[c].differs(observed) < 0) begin
          jm_report::error($sformatf("ring %0d: %s delivered after a later event of its packet", ring,
                                     candidates[c].label));
          remove(rings[c], candidates[c]);
          return;
        end
      end
      foreach (candidates[c]) begin
        if (!candidates[c].skipped || c == candidates.size() - 1) begin
          found = c;
          break;
        end
      end
      jm_report::error($sformatf("ring %0d: %s", ring, describe(candidates[found], observed,
                                                                candidates[found].differs(observed))));
      remove(rings[found], candidates[found]);
      return;
    end

    // Order holds within one ring only
    if (ring_alias[ring] == ring)
      for (int c = 0; c < found; c++) candidates[c].skipped = 1;
    remove(rings[found], candidates[found]);
    matched[ring]++;
  endfunction

  local function void remove(int ring, jm_record record);
    for (int i = 0; i < model.expected[ring].size(); i++) begin
      if (model.expected[ring][i] == record) begin
        model.expected[ring].delete(i);
        return;
      end
    end
  endfunction

  function int outstanding();
    int count = model.unresolved();
    for (int r = 0; r < 16; r++) begin
      if (lossy[r]) continue;
      for (int i = 0; i < model.expected[r].size(); i++) if (!model.expected[r][i].optional) count++;
    end
    return count;
  endfunction

  function int outstanding_on(int ring);
    int count = 0;
    for (int i = 0; i < model.expected[ring].size(); i++) if (!model.expected[ring][i].optional) count++;
    return count;
  endfunction

  // Records in flight for a ring may or may not arrive from now on
  function void make_optional(int ring);
    for (int i = 0; i < model.expected[ring].size(); i++) model.expected[ring][i].optional = 1;
  endfunction

  // Missing records must match the drops that the block counted at admission
  function void final_check(longint unsigned admission_drops[16]);
    for (int r = 0; r < 16; r++) begin
      int missing = outstanding_on(r);
      if (lossy[r] || missing == 0) continue;
      if (missing == admission_drops[r]) begin
        jm_report::info($sformatf("ring %0d: %0d records missing, all counted as ring full or overload", r, missing));
        continue;
      end
      jm_report::error($sformatf("ring %0d: %0d records missing, %0d counted as ring full or overload", r, missing,
                                 admission_drops[r]));
      missing = 0;
      for (int i = 0; i < model.expected[r].size(); i++) begin
        if (model.expected[r][i].optional) continue;
        if (++missing > 5) break;
        jm_report::error($sformatf("ring %0d: expected %s never arrived", r, model.expected[r][i].label));
      end
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// One host ring as software sees it
// -----------------------------------------------------------------------------

class jm_ring;
  int              index;
  bit              enabled;
  longint unsigned data_base;
  int              data_log2 = 16;
  longint unsigned desc_base;
  int              desc_log2 = 12;

  // Consumer position, free-running
  longint unsigned desc_count;
  longint unsigned data_position;
  longint unsigned desc_written;

  // Software stops reading to let the ring fill
  bit              consume = 1;
  bit              pointers_dirty;
  jm_record        received[$];

  // Read pointers written by the test instead of the polling loop
  bit              manual;

  // Pointers as software last wrote them, and the writer's position taken
  // from the descriptors. Records whose descriptors were written keep their
  // bytes until software releases them.
  longint unsigned data_released;
  longint unsigned desc_released;
  longint unsigned writer_position;
  longint unsigned held_position[$];
  int              held_length[$];

  function longint unsigned data_size();
    return 64'd1 << data_log2;
  endfunction

  function longint unsigned desc_size();
    return 64'd1 << desc_log2;
  endfunction

  function bit in_desc(longint unsigned address);
    return address >= desc_base && address < desc_base + desc_size();
  endfunction

  function bit expected_phase(longint unsigned count);
    return 1'b1 ^ 1'(count * DESCRIPTOR_BYTES >> desc_log2);
  endfunction

  function bit in_data(longint unsigned address);
    return address >= data_base && address < data_base + data_size();
  endfunction

  // Software gives back space; records behind the data pointer lose their hold
  function void release_to(longint unsigned data_pointer, longint unsigned desc_pointer);
    data_released = data_pointer;
    desc_released = desc_pointer;
    while (held_position.size() > 0 && held_position[0] + held_length[0] <= data_released) begin
      void'(held_position.pop_front());
      void'(held_length.pop_front());
    end
  endfunction
endclass

// -----------------------------------------------------------------------------
// Ring consumer for all rings
// -----------------------------------------------------------------------------

class jm_rings extends jm_host_observer;
  jm_ring          rings[16];
  jm_host_memory   host;
  jm_csr_driver    csr;
  jm_scoreboard    scoreboard;
  int unsigned     poll_interval = 16;
  longint unsigned records_seen;
  jm_pcap_frame    captured[$];
  int              source_of[time_t];

  // Cycle of each capture descriptor write, by MAC time
  longint unsigned descriptor_cycle[time_t];

  // Descriptors delivered (write answered) per ring, and when
  longint unsigned delivered[16];
  time             delivery_time[16][$];

  // Frame bytes of capture descriptors written, and when each was written
  longint unsigned capture_bytes_written;
  time             capture_written_time[$];
  int              capture_written_bytes[$];

  function new(jm_host_memory host, jm_csr_driver csr, jm_scoreboard scoreboard);
    this.host = host;
    this.csr = csr;
    this.scoreboard = scoreboard;
    foreach (rings[r]) begin
      rings[r] = new();
      rings[r].index = r;
    end
    host.observer = this;
  endfunction

  // Admission rule of the data and descriptor areas, with the read pointers
  // software has written. A pointer write may reach admission later, so the
  // newest value is the most that the block may use.
  local function void check_room(jm_ring ring, descriptor_t descriptor);
    longint unsigned offset = ring.writer_position % ring.data_size();
    longint unsigned slots = ring.desc_size() / DESCRIPTOR_BYTES;
    if (descriptor.data_offset != offset) begin
      if (descriptor.data_offset == 0 && offset + descriptor.record_length > ring.data_size())
        ring.writer_position += ring.data_size() - offset;
      else
        jm_report::error($sformatf("ring %0d: descriptor %0d places its record at offset %0d, the write pointer is at %0d",
                                   ring.index, ring.desc_written, descriptor.data_offset, offset));
    end
    if (ring.writer_position + descriptor.record_length - ring.data_released > ring.data_size())
      jm_report::error($sformatf("ring %0d: record of descriptor %0d ends at %0d, beyond DATA_READ %0d plus the area",
                                 ring.index, ring.desc_written, ring.writer_position + descriptor.record_length,
                                 ring.data_released));
    if (ring.desc_written >= ring.desc_released / DESCRIPTOR_BYTES + slots)
      jm_report::error($sformatf("ring %0d: descriptor %0d written over one not released (DESC_READ %0d)", ring.index,
                                 ring.desc_written, ring.desc_released));
    ring.held_position.push_back(ring.writer_position);
    ring.held_length.push_back(descriptor.record_length);
    ring.writer_position += descriptor.record_length;
    checks_done++;
  endfunction

  // Data beats of a manual ring never touch a record whose descriptor has
  // been written and that software has not released
  local function void check_data_beat(jm_ring ring, longint unsigned address, logic [63:0] strobe);
    longint unsigned beat_offset = address - ring.data_base;
    foreach (ring.held_position[i]) begin
      longint unsigned first = ring.held_position[i] % ring.data_size();
      longint unsigned last = first + ring.held_length[i];
      if (ring.held_position[i] + ring.held_length[i] <= ring.data_released) continue;
      if (last <= beat_offset || first >= beat_offset + 64) continue;
      for (int k = 0; k < 64; k++) begin
        if (!strobe[k] || beat_offset + k < first || beat_offset + k >= last) continue;
        jm_report::error($sformatf("ring %0d: data write at offset %0d over the record at %0d of %0d bytes, whose descriptor was written and which software has not released",
                                   ring.index, beat_offset + k, first, ring.held_length[i]));
        return;
      end
    end
    checks_done++;
  endfunction

  // Checks made by the manual-ring hooks
  longint unsigned checks_done;

  // No write of the ring waits for its address, data or response
  function bit ring_quiet(int r);
    jm_ring ring = rings[r];
    foreach (host.write_queue[i])
      if (ring.in_data(host.write_queue[i].address) || ring.in_desc(host.write_queue[i].address)) return 0;
    foreach (host.response_queue[i])
      if (ring.in_data(host.response_queue[i].address) || ring.in_desc(host.response_queue[i].address)) return 0;
    foreach (host.pending_bytes[beat])
      if (ring.in_data(beat << 6) || ring.in_desc(beat << 6)) return 0;
    return 1;
  endfunction

  // A write of the ring whose response is still far off, or -1
  function int unanswered_write(int r, int unsigned margin);
    jm_ring ring = rings[r];
    foreach (host.write_queue[i])
      if (ring.in_data(host.write_queue[i].address) || ring.in_desc(host.write_queue[i].address))
        return host.write_queue[i].serial;
    foreach (host.response_queue[i])
      if ((ring.in_data(host.response_queue[i].address) || ring.in_desc(host.response_queue[i].address)) &&
          host.response_queue[i].due > host.cycle + margin)
        return host.response_queue[i].serial;
    return -1;
  endfunction

  function bit still_unanswered(int serial);
    foreach (host.write_queue[i]) if (host.write_queue[i].serial == serial) return 1;
    return host.burst_strobes.exists(serial);
  endfunction

  // Descriptor writes: in record order, after every data beat of the record
  virtual function void on_host_write(longint unsigned address, logic [511:0] data, logic [63:0] strobe);
    foreach (rings[r]) begin
      jm_ring ring = rings[r];
      if (ring.manual && ring.in_data(address)) check_data_beat(ring, address, strobe);
      if (!ring.in_desc(address)) continue;
      for (int lane = 0; lane < 4; lane++) begin
        descriptor_t     descriptor;
        longint unsigned slot;
        longint unsigned expected_slot;
        if (strobe[16*lane+:16] == 16'h0) continue;
        if (strobe[16*lane+:16] != 16'hFFFF)
          jm_report::error($sformatf("ring %0d: descriptor written with partial strobes %04h", r,
                                     strobe[16*lane+:16]));
        descriptor = descriptor_t'(data[128*lane+:128]);
        slot = (address + 16 * lane - ring.desc_base) >> 4;
        expected_slot = ring.desc_written % (ring.desc_size() >> 4);
        if (slot != expected_slot)
          jm_report::error($sformatf("ring %0d: descriptor written to slot %0d, expected slot %0d", r, slot,
                                     expected_slot));
        if (descriptor.phase != ring.expected_phase(ring.desc_written))
          jm_report::error($sformatf("ring %0d: descriptor %0d phase %0d", r, ring.desc_written, descriptor.phase));
        if (ring.manual) check_room(ring, descriptor);
        ring.desc_written++;
        if (descriptor.kind == KIND_CAPTURE && descriptor.record_length >= TRAILER_BYTES) begin
          bytes_t   raw = host.bytes_at(ring.data_base + descriptor.data_offset + descriptor.record_length -
                                        TRAILER_BYTES, TRAILER_BYTES);
          trailer_t trailer = trailer_t'(unpack_bytes(raw, 0, TRAILER_BYTES));
          descriptor_cycle[trailer.mac_time] = host.cycle;
          capture_bytes_written += trailer.wire_length;
          capture_written_time.push_back($time);
          capture_written_bytes.push_back(trailer.wire_length);
          jm_report::debug($sformatf("ring %0d: descriptor of mac_time %0d written", r, trailer.mac_time));
        end
        for (longint unsigned at = descriptor.data_offset; at < descriptor.data_offset + descriptor.record_length;
             at = (at | 63) + 1) begin
          longint unsigned last = descriptor.data_offset + descriptor.record_length;
          int              count = ((at | 63) + 1 > last) ? int'(last - at) : int'(((at | 63) + 1) - at);
          if (!host.responded(ring.data_base + at, count)) begin
            jm_report::error($sformatf("ring %0d: descriptor for offset %0d written before its data at offset %0d was answered",
                                       r, descriptor.data_offset, at));
            break;
          end
        end
      end
    end
  endfunction

  // Interrupt moderation counts descriptors once their write is answered
  virtual function void on_host_response(longint unsigned address, logic [63:0] strobe, logic [1:0] response);
    foreach (rings[r]) begin
      if (!rings[r].in_desc(address)) continue;
      for (int lane = 0; lane < 4; lane++) begin
        if (strobe[16*lane+:16] == 16'h0) continue;
        delivered[r]++;
        delivery_time[r].push_back($time);
      end
    end
  endfunction

  // Takes the valid descriptors of one ring, at most limit unless it is 0
  function int consume_ring(jm_ring ring, int limit = 0);
    int taken = 0;
    while (ring.enabled && ring.consume && (limit == 0 || taken < limit)) begin
      longint unsigned slot_address = ring.desc_base + ((ring.desc_count * DESCRIPTOR_BYTES) % ring.desc_size());
      bytes_t          raw = host.bytes_at(slot_address, DESCRIPTOR_BYTES);
      descriptor_t     descriptor = descriptor_t'(unpack_bytes(raw, 0, DESCRIPTOR_BYTES));
      longint unsigned position = ring.data_position % ring.data_size();
      jm_record        record;
      int              expected_length;
      if (descriptor.phase != ring.expected_phase(ring.desc_count)) break;

      // Padding at the end of the area when the record did not fit
      if (descriptor.data_offset != position) begin
        if (descriptor.data_offset == 0 && position + descriptor.record_length > ring.data_size())
          ring.data_position += ring.data_size() - position;
        else
          jm_report::error($sformatf("ring %0d: record %0d at offset %0d, expected %0d", ring.index, ring.desc_count,
                                     descriptor.data_offset, position));
      end

      record = new();
      record.ring = ring.index;
      record.kind = descriptor.kind;
      record.bytes = host.bytes_at(ring.data_base + descriptor.data_offset, descriptor.record_length);
      case (descriptor.kind)
        KIND_CAPTURE: begin
          trailer_t trailer;
          jm_pcap_frame frame = new();
          if (descriptor.record_length < TRAILER_BYTES) begin
            jm_report::error($sformatf("ring %0d: capture record of %0d bytes", ring.index, descriptor.record_length));
            break;
          end
          trailer = trailer_t'(unpack_bytes(record.bytes, descriptor.record_length - TRAILER_BYTES, TRAILER_BYTES));
          record.port = trailer.port;
          record.mac_time = trailer.mac_time;
          record.label = $sformatf("capture port %0d mac_time %0d", trailer.port, trailer.mac_time);
          expected_length = padded_length(trailer.captured_length) + TRAILER_BYTES;
          for (int k = 0; k < trailer.captured_length; k++) frame.data.push_back(record.bytes[k]);
          if (trailer.captured_length == trailer.wire_length && frame.data.size() >= 4)
            repeat (4) void'(frame.data.pop_back());
          if (source_of.exists(trailer.mac_time)) begin
            frame.seconds = source_of[trailer.mac_time];
            captured.push_back(frame);
          end
        end
        KIND_EVENT: begin
          event_record_t event_record = event_record_t'(unpack_bytes(record.bytes, 0, EVENT_BYTES));
          record.port = event_record.port;
          record.seq = event_record.seq;
          record.label = $sformatf("event port %0d seq %0d", event_record.port, event_record.seq);
          expected_length = EVENT_BYTES;
        end
        KIND_FLOW_END: begin
          record.label = "flow-end";
          expected_length = FLOW_END_BYTES;
        end
        default: begin
          jm_report::error($sformatf("ring %0d: descriptor %0d has kind %0d", ring.index, ring.desc_count,
                                     descriptor.kind));
          expected_length = descriptor.record_length;
        end
      endcase
      if (descriptor.record_length != expected_length)
        jm_report::error($sformatf("ring %0d: %s has record length %0d, expected %0d", ring.index, record.label,
                                   descriptor.record_length, expected_length));
      scoreboard.check(record);
      ring.received.push_back(record);
      ring.desc_count++;
      ring.data_position += descriptor.record_length;
      ring.pointers_dirty = 1;
      records_seen++;
      taken++;
    end
    return taken;
  endfunction

  task run();
    forever begin
      repeat (poll_interval) @(csr.vif.master);
      foreach (rings[r]) begin
        if (rings[r].manual) continue;
        void'(consume_ring(rings[r]));
        if (rings[r].pointers_dirty && rings[r].enabled) begin
          rings[r].pointers_dirty = 0;
          csr.write_ok(ring_register(r, RING_DATA_READ), 32'(rings[r].data_position));
          csr.write_ok(ring_register(r, RING_DESC_READ), 32'(rings[r].desc_count * DESCRIPTOR_BYTES));
        end
      end
    end
  endtask

  // Software side of a ring enable: clear descriptors, reset positions
  function void start(int r, longint unsigned data_base, int data_log2, longint unsigned desc_base, int desc_log2);
    jm_ring ring = rings[r];
    ring.data_base = data_base;
    ring.data_log2 = data_log2;
    ring.desc_base = desc_base;
    ring.desc_log2 = desc_log2;
    ring.desc_count = 0;
    ring.desc_written = 0;
    ring.data_position = 0;
    ring.pointers_dirty = 0;
    ring.data_released = 0;
    ring.desc_released = 0;
    ring.writer_position = 0;
    ring.held_position.delete();
    ring.held_length.delete();
    host.fill(desc_base, ring.desc_size(), 8'h00);
    host.fill(data_base, ring.data_size(), 8'hA5);
  endfunction
endclass
