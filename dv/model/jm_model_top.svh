// =============================================================================
// jm_model_top.svh : block model in arrival order
// =============================================================================

// Counter indices, in register order
typedef enum int {
  PORT_ACCEPTED, PORT_RUNT, PORT_GIANT, PORT_BAD_FCS, PORT_NO_CELL, PORT_NO_ID, PORT_DISABLED, PORT_RESYNC
} port_counter_e;

typedef enum int {
  ENGINE_FINISHED, ENGINE_KEPT, ENGINE_DROPPED, ENGINE_DEFAULT, ENGINE_NO_MATCH, ENGINE_BUDGET, ENGINE_STACK,
  ENGINE_EVENT
} engine_counter_e;

typedef enum int {
  SLICE_HIT, SLICE_MISS, SLICE_INSERT_FAIL, SLICE_FLOW_END, SLICE_EXPIRED, SLICE_FILL_ERROR, SLICE_WRITEBACK_ERROR,
  SLICE_STALL
} slice_counter_e;

typedef enum int {RING_RECORD, RING_FULL, RING_OVERLOAD, RING_DISABLED} ring_counter_e;

typedef enum int {
  MISC_FLOW_BUS, MISC_HOST_BUS, MISC_FILL_VERDICT, MISC_NO_FLOW, MISC_CONFIG_REJECTED, MISC_RING_UNKNOWN
} misc_counter_e;

// Slice sums are kept beside the per-slice values; lookups and cold lookups
// bound hit and miss, which depend on what the cache still holds
class jm_counts;
  longint unsigned port       [4][8];
  longint unsigned engine     [8];
  longint unsigned slice      [8];
  longint unsigned slices     [4][8];
  longint unsigned lookups    [4];
  longint unsigned cold       [4];
  longint unsigned ring       [16][4];
  longint unsigned ring_bytes [16];
  longint unsigned offered    [16];
  longint unsigned misc       [6];
  string           cold_keys  [4][$];
endclass

// A packet whose bank the model takes from its records
class jm_lazy_packet;
  jm_packet      packet;
  jm_flow_handle flow;
  string         flow_name;

  // Epochs the packet may have run in: swaps known done at its acceptance,
  // and swaps written before its first record was seen (-1 while open)
  int            lo;
  int            hi = -1;

  // Bank of its first record, -1 while none was seen
  int            bank = -1;

  // Records seen before the packet could be resolved
  jm_record      stash[$];
endclass

// -----------------------------------------------------------------------------
// Banks and swaps
// -----------------------------------------------------------------------------
//
// Epoch e is the time between the flip of swap e and the flip of swap e + 1,
// epoch 0 starting at reset; epoch_bank[e] is the bank active in it. A thread
// takes its bank at hand-off, which the ports do not show, so with lazy set
// the model takes the bank of each packet from the bank bit of its first
// record (trailer or event record) and checks it against these rules:
//
//   1. A packet runs in an epoch no earlier than the swaps whose SWAP_DONE
//      software had seen when the packet was accepted, so every packet
//      accepted after SWAP_DONE runs on the new bank.
//   2. It runs in an epoch no later than the swaps written before its first
//      record was delivered, so a packet whose record came before a SWAP
//      write ran on the bank that was active before it.
//   3. The packets of one flow run one at a time in arrival order, so their
//      epochs never decrease: a flow's records change bank once per swap at
//      most, and never back unless a second swap was written.
//
// The epoch is the one of these that the bank bit names; when two do (two
// swaps apart), the lowest whose program gives the observed records is taken.
// While the records seen so far fit two epochs that would give different
// records or context, the packet waits for the rest of its records.
// A packet whose records were all dropped at admission and whose epochs
// differ takes, at the end, the lowest epoch from which the flow's later
// packets give their own records.
// The expected records are then computed exactly from that epoch's program,
// in arrival order per flow. A packet without a record (dropped, or its
// record dropped at admission) is resolved once the block is idle, when the
// epochs it may have run in all give it the same verdict, events and context.
//
// Limits: while a flow has unresolved packets, the model does not follow a
// TIMEOUT action of an earlier one into the expiry of a later one, nor a
// flow-end record of that flow, nor GLOBAL writes; each is reported.

class jm_model;
  jm_model_config cfg;
  jm_flow_table   table_model;
  jm_engine_model engine;
  jm_counts       counts;
  bit             ring_enabled[16];

  // Disabled but not yet idle: a record may be admitted or dropped
  bit             ring_draining[16];

  // Expected host records per ring, in the order the model made them
  jm_record       expected[16][$];
  jm_outcome      outcomes[$];
  int             packets;

  // Flows whose next packets meet a fill error response, by key
  int             fill_errors[string];

  // Keys that a cache line may still hold, so that a lookup may hit
  bit             maybe_cached[string];

  // Program banks as software wrote them, and the program of each epoch
  jm_program      banks[PROGRAM_BANKS];
  int             epoch_bank[$];
  jm_program      epoch_prog[$];
  int             swaps_done;

  // Bank of each packet from its records
  bit             lazy;
  jm_lazy_packet  waiting[string][$];
  int             last_epoch[string];
  jm_lazy_packet  by_capture[string];
  jm_lazy_packet  by_event[string];
  int             null_flows;
  int unsigned    lazy_resolved;

  // Observed records to check again once their packet is resolved
  jm_record       replay[$];

  // G4 value of each epoch, which a packet copies to G1 at its end
  bit             check_markers;
  reg_t           markers[int];

  // Failures found by the model, for the testbench to report
  string          problems[$];

  function new();
    cfg = new();
    table_model = new();
    engine = new(cfg);
    counts = new();
    reset_banks();
  endfunction

  function void problem(string text);
    problems.push_back(text);
  endfunction

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------

  // Reset: bank 0 active, every valid bit and program register cleared
  function void reset_banks();
    foreach (banks[b]) banks[b] = new($sformatf("bank %0d after reset", b));
    epoch_bank.delete();
    epoch_prog.delete();
    epoch_bank.push_back(0);
    epoch_prog.push_back(banks[0]);
    swaps_done = 0;
    waiting.delete();
    last_epoch.delete();
    by_capture.delete();
    by_event.delete();
    replay.delete();
    markers.delete();
  endfunction

  function int swaps_written();
    return epoch_bank.size() - 1;
  endfunction

  function bank_t active_bank();
    return bank_t'(epoch_bank[epoch_bank.size()-1]);
  endfunction

  // Old bank of the last swap, or -1 before the first
  function int old_bank();
    return (epoch_bank.size() > 1) ? epoch_bank[epoch_bank.size()-2] : -1;
  endfunction

  function bit swap_maybe_pending();
    return swaps_done < swaps_written();
  endfunction

  // The program a register write of bank b changes. The active bank and the
  // old bank of a pending swap are changed in place; the standby bank is
  // copied first, so that earlier epochs keep the program they ran.
  function jm_program bank_for_write(int b);
    int last = epoch_bank.size() - 1;
    if (epoch_bank[last] == b) return banks[b];
    if (swap_maybe_pending() && epoch_bank[last-1] == b) return banks[b];
    banks[b] = banks[b].copy();
    return banks[b];
  endfunction

  function void set_bank_program(int b, jm_program next);
    int last = epoch_bank.size() - 1;
    banks[b] = next;
    if (epoch_bank[last] == b) epoch_prog[last] = next;
  endfunction

  function void set_program(jm_program next);
    set_bank_program(active_bank(), next);
  endfunction

  function jm_program active_program();
    return epoch_prog[epoch_prog.size()-1];
  endfunction

  // An accepted SWAP: a new epoch on the other bank
  function void swap_written();
    int        next = 1 - epoch_bank[epoch_bank.size()-1];
    jm_program prog = banks[next].copy();
    banks[next] = prog;
    epoch_bank.push_back(next);
    epoch_prog.push_back(prog);
  endfunction

  function void swap_done_seen();
    swaps_done = swaps_written();
  endfunction

  function void count_slice(int slice, slice_counter_e which);
    counts.slice[which]++;
    counts.slices[slice][which]++;
  endfunction

  // Records to the flow-end ring; only hand-off expiries count as expired
  function void drain_flow_ends();
    while (table_model.ended.size() > 0) begin
      flow_end_record_t flow_end = table_model.ended.pop_front();
      int               slice = (flow_end.flow_index >> 1) & 3;
      string            name = $sformatf("%h", flow_end.key);
      if (waiting.exists(name) && waiting[name].size() > 0)
        problem($sformatf("flow-end record of flow index %0d while the banks of %0d of its packets are unknown",
                          flow_end.flow_index, waiting[name].size()));
      count_slice(slice, SLICE_FLOW_END);
      if (flow_end.reason == FLOW_END_HANDOFF) count_slice(slice, SLICE_EXPIRED);
      host_record(flow_end_host_record(flow_end, cfg.flow_end_ring));
    end
  endfunction

  // The cache is emptied by a flush, a table clear and a reset
  function void cache_emptied();
    maybe_cached.delete();
  endfunction

  // Every record offered to a ring is admitted or counted in exactly one
  // of its drop counters
  function void host_record(jm_record record);
    counts.offered[record.ring]++;
    if (ring_draining[record.ring]) begin
      record.optional = 1;
      expected[record.ring].push_back(record);
      return;
    end
    if (!ring_enabled[record.ring]) begin
      counts.ring[record.ring][RING_DISABLED]++;
      return;
    end
    counts.ring[record.ring][RING_RECORD]++;
    counts.ring_bytes[record.ring] += record.bytes.size();
    expected[record.ring].push_back(record);
  endfunction

  // Host records of one outcome, in the order the block makes them
  function void records_of(jm_outcome outcome, ref jm_record list[$]);
    list.delete();
    foreach (outcome.events[i]) begin
      jm_record record = event_host_record(outcome.events[i], cfg.event_ring);
      record.index = i;
      record.label = $sformatf("%s (event %0d of the packet)", record.label, i);
      list.push_back(record);
    end
    if (outcome.verdict.keep) begin
      jm_record record = capture_record(outcome);
      // G1 holds the G4 marker the packet read, checked on its own
      if (check_markers) for (int k = 0; k < 4; k++) record.care[record.bytes.size() - TRAILER_BYTES + 20 + k] = 8'h00;
      list.push_back(record);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One accepted packet, in arrival order
  // ---------------------------------------------------------------------------

  function jm_outcome process(jm_packet packet);
    jm_outcome     outcome;
    jm_flow_handle flow;
    jm_lazy_packet pending;

    packet.order = packets++;
    counts.port[packet.port][PORT_ACCEPTED]++;

    // Lookups, and those that cannot find a line
    if (packet.parsed.parse.flow_valid) begin
      string key_name = $sformatf("%h", packet.parsed.key);
      int    slice = table_model.bucket_of(packet.parsed.key) & 3;
      counts.lookups[slice]++;
      if (!maybe_cached.exists(key_name)) begin
        counts.cold[slice]++;
        counts.cold_keys[slice].push_back($sformatf("port %0d seq %0d", packet.port, packet.seq));
      end
      if (fill_errors.exists(key_name)) maybe_cached.delete(key_name);
      else maybe_cached[key_name] = 1;
    end

    // Fill error: dropped without running, the context untouched
    if (packet.parsed.parse.flow_valid && fill_errors.exists($sformatf("%h", packet.parsed.key))) begin
      string name = $sformatf("%h", packet.parsed.key);
      outcome = new();
      outcome.packet = packet;
      outcome.flow = new();
      outcome.verdict = '0;
      outcome.verdict.reason = END_FILL;
      counts.misc[MISC_FILL_VERDICT]++;
      if (--fill_errors[name] == 0) fill_errors.delete(name);
      outcomes.push_back(outcome);
      return outcome;
    end

    if (packet.parsed.parse.flow_valid) begin
      flow = table_model.take(packet.parsed.key, packet.arrival_time, cfg.default_timeout);
      if (flow.transient) count_slice(table_model.bucket_of(packet.parsed.key) & 3, SLICE_INSERT_FAIL);
    end else begin
      flow = new();
      counts.misc[MISC_NO_FLOW]++;
    end
    drain_flow_ends();
    counts.engine[ENGINE_FINISHED]++;

    pending = new();
    pending.packet = packet;
    pending.flow = flow;
    pending.flow_name = flow.has_flow ? $sformatf("%h", packet.parsed.key) : $sformatf("null %0d", null_flows);
    null_flows++;
    pending.lo = swaps_done;
    if (!lazy) return commit(pending, swaps_written());

    waiting[pending.flow_name].push_back(pending);
    by_capture[capture_name(packet.port, packet.mac_time)] = pending;
    by_event[event_name(packet.port, packet.seq)] = pending;
    return null;
  endfunction

  static function string capture_name(int port, time_t mac_time);
    return $sformatf("%0d/%0d", port, mac_time);
  endfunction

  static function string event_name(int port, int seq);
    return $sformatf("%0d/%0d", port, seq);
  endfunction

  // Outcome of a packet in one epoch, with the context its flow holds now
  function jm_outcome evaluate(jm_lazy_packet pending, int epoch);
    jm_outcome outcome;
    flow_ctx_t ctx;
    table_model.refresh(pending.flow);
    outcome = engine.run(pending.packet, pending.flow, epoch_prog[epoch], bank_t'(epoch_bank[epoch]), ctx);
    outcome.epoch = epoch;
    return outcome;
  endfunction

  // Runs the packet in its epoch and applies everything it does
  function jm_outcome commit(jm_lazy_packet pending, int epoch);
    jm_outcome outcome = evaluate(pending, epoch);
    jm_record  list[$];
    jm_packet  packet = pending.packet;

    if (lazy && pending.flow.has_flow && outcome.ctx_out.timeout != pending.flow.ctx.timeout &&
        waiting.exists(pending.flow_name) && waiting[pending.flow_name].size() > 1)
      problem($sformatf("port %0d seq %0d sets a flow timeout while later packets of its flow wait for their bank",
                        packet.port, packet.seq));
    if (outcome.runaway)
      problem($sformatf("port %0d seq %0d: the program runs past %0d searches without budget", packet.port,
                        packet.seq, engine.search_limit));
    table_model.retire(pending.flow, outcome.ctx_out, outcome.program_number, packet.arrival_time);

    if (outcome.verdict.keep) counts.engine[ENGINE_KEPT]++;
    else counts.engine[ENGINE_DROPPED]++;
    if (!outcome.verdict.explicit_verdict && outcome.verdict.reason != END_STACK) counts.engine[ENGINE_DEFAULT]++;
    case (outcome.verdict.reason)
      END_NO_MATCH: counts.engine[ENGINE_NO_MATCH]++;
      END_BUDGET:   counts.engine[ENGINE_BUDGET]++;
      END_STACK:    counts.engine[ENGINE_STACK]++;
      default: ;
    endcase
    counts.engine[ENGINE_EVENT] += outcome.events.size();

    records_of(outcome, list);
    foreach (list[i]) host_record(list[i]);
    if (check_markers) check_marker(pending, outcome);
    outcomes.push_back(outcome);
    return outcome;
  endfunction

  // G1 is G4 as the packet read it: the marker of its epoch or of the one
  // before, never one written after the SWAP_DONE that closed its epoch
  function bit marker_allowed(jm_lazy_packet pending, int epoch);
    foreach (pending.stash[i]) begin
      trailer_t trailer;
      jm_record seen = pending.stash[i];
      if (seen.kind != KIND_CAPTURE || seen.bytes.size() < TRAILER_BYTES) continue;
      trailer = trailer_t'(unpack_bytes(seen.bytes, seen.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      if (!((markers.exists(epoch) && trailer.globals[1] == markers[epoch]) ||
            (epoch > 0 && markers.exists(epoch - 1) && trailer.globals[1] == markers[epoch - 1])))
        return 0;
    end
    return 1;
  endfunction

  function void check_marker(jm_lazy_packet pending, jm_outcome outcome);
    foreach (pending.stash[i]) begin
      trailer_t trailer;
      jm_record seen = pending.stash[i];
      if (seen.kind != KIND_CAPTURE || seen.bytes.size() < TRAILER_BYTES) continue;
      trailer = trailer_t'(unpack_bytes(seen.bytes, seen.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      if (!marker_allowed(pending, outcome.epoch))
        problem($sformatf("port %0d seq %0d ran in epoch %0d on bank %0d but read G4 = %08h, written %s",
                          pending.packet.port, pending.packet.seq, outcome.epoch, outcome.bank, trailer.globals[1],
                          marker_epoch(trailer.globals[1])));
    end
  endfunction

  function string marker_epoch(reg_t value);
    foreach (markers[e]) if (markers[e] == value) return $sformatf("after SWAP_DONE of swap %0d", e);
    return "by nobody";
  endfunction

  // ---------------------------------------------------------------------------
  // Banks from records
  // ---------------------------------------------------------------------------

  // Takes an observed record of a packet whose bank is not yet known, and
  // resolves what it can. Records to check again are left in replay.
  function bit claim(jm_record observed);
    jm_lazy_packet pending;
    int            bank;
    if (!lazy) return 0;
    case (observed.kind)
      KIND_CAPTURE: begin
        string name = capture_name(observed.port, observed.mac_time);
        trailer_t trailer;
        if (!by_capture.exists(name) || observed.bytes.size() < TRAILER_BYTES) return 0;
        pending = by_capture[name];
        trailer = trailer_t'(unpack_bytes(observed.bytes, observed.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
        bank = trailer.flags.bank;
      end
      KIND_EVENT: begin
        string name = event_name(observed.port, observed.seq);
        event_record_t event_record;
        if (!by_event.exists(name)) return 0;
        pending = by_event[name];
        event_record = event_record_t'(unpack_bytes(observed.bytes, 0, EVENT_BYTES));
        bank = event_record.bank;
      end
      default: return 0;
    endcase
    if (pending.hi < 0) begin
      pending.hi = swaps_written();
      pending.bank = bank;
    end else if (pending.bank < 0) begin
      pending.bank = bank;
    end else if (pending.bank != bank) begin
      problem($sformatf("port %0d seq %0d: its records name bank %0d and bank %0d", pending.packet.port,
                        pending.packet.seq, pending.bank, bank));
    end
    pending.stash.push_back(observed);
    resolve_flow(pending.flow_name, 0);
    return 1;
  endfunction

  // Latest epoch of a bank at or below a limit, or -1
  function int latest_epoch(int bank, int limit);
    for (int e = limit; e >= 0; e--) if (epoch_bank[e] == bank) return e;
    return -1;
  endfunction

  // The outcome in another epoch does the same as far as counters, rings and
  // the flow table can tell
  function bit same_effect(jm_outcome first, jm_outcome other);
    if (first.verdict.keep != other.verdict.keep || first.verdict.explicit_verdict != other.verdict.explicit_verdict ||
        first.verdict.reason != other.verdict.reason || first.events.size() != other.events.size()) return 0;
    if (first.verdict.keep && first.verdict.ring != other.verdict.ring) return 0;
    if (first.ctx_out != other.ctx_out || first.program_number != other.program_number) return 0;
    return 1;
  endfunction

  // Whether every stashed record is among the records of an outcome, and
  // the G4 marker it read is one its epoch allows
  function bit fits_records(jm_lazy_packet pending, jm_outcome outcome);
    jm_record list[$];
    if (check_markers && !marker_allowed(pending, outcome.epoch)) return 0;
    records_of(outcome, list);
    foreach (pending.stash[i]) begin
      bit found = 0;
      foreach (list[k]) if (list[k].kind == pending.stash[i].kind && list[k].differs(pending.stash[i]) < 0) found = 1;
      if (!found) return 0;
    end
    return 1;
  endfunction

  // Resolves the packets of one flow in arrival order, as far as their
  // records allow. A packet without records is resolved only once the block
  // holds no packet (level 1 and up): at level 1 when one epoch is left, at
  // level 2, when no record can still arrive, when its epochs cannot be told
  // apart, and at level 3 a packet whose epochs still can is reported.
  function void resolve_flow(string name, int level);
    while (waiting.exists(name) && waiting[name].size() > 0) begin
      jm_lazy_packet pending = waiting[name][0];
      int            first = pending.lo;
      int            last = (pending.hi >= 0) ? pending.hi : swaps_written();
      int            chosen = -1;
      int            candidates[$];
      if (last_epoch.exists(name) && last_epoch[name] > first) first = last_epoch[name];

      // A later packet of the flow with a known bank bounds this one
      for (int k = 1; k < waiting[name].size(); k++) begin
        jm_lazy_packet later = waiting[name][k];
        int            bound;
        if (later.bank < 0) continue;
        bound = latest_epoch(later.bank, later.hi);
        if (bound >= first && bound < last) last = bound;
      end

      for (int e = first; e <= last; e++) if (pending.bank < 0 || epoch_bank[e] == pending.bank) candidates.push_back(e);

      if (pending.bank >= 0) begin
        if (candidates.size() == 0) begin
          problem(bank_conflict(pending, first, last));
          chosen = latest_epoch(pending.bank, pending.hi);
          if (chosen < 0) chosen = first;
        end else begin
          int        fitting[$];
          jm_outcome first_fit;
          bit        alike = 1;
          foreach (candidates[i]) if (fits_records(pending, evaluate(pending, candidates[i]))) fitting.push_back(candidates[i]);
          if (fitting.size() == 0) fitting.push_back(candidates[0]);

          // Epochs that its records so far cannot tell apart wait for the
          // rest of them, unless they would give the same. Once every record
          // is in, an epoch that gives no more records than arrived is taken
          // first.
          first_fit = evaluate(pending, fitting[0]);
          for (int i = 1; i < fitting.size(); i++) begin
            jm_outcome other = evaluate(pending, fitting[i]);
            if (!same_effect(first_fit, other) || !same_records(first_fit, other)) alike = 0;
          end
          if (!alike && level < 2) break;
          chosen = fitting[0];
          if (!alike) begin
            int exact[$];
            int later;
            foreach (fitting[i]) begin
              jm_record list[$];
              records_of(evaluate(pending, fitting[i]), list);
              if (list.size() == pending.stash.size()) exact.push_back(fitting[i]);
            end
            if (exact.size() > 0) fitting = exact;
            chosen = fitting[0];
            later = fitting_epoch(name, pending, fitting);
            if (later >= 0) chosen = later;
          end
        end
      end else begin
        jm_outcome lowest;
        bit        alike = 1;
        if (level == 0 || candidates.size() == 0) break;
        pending.hi = last;
        if (candidates.size() > 1 && level == 1) break;
        lowest = evaluate(pending, candidates[0]);
        for (int i = 1; i < candidates.size(); i++) if (!same_effect(lowest, evaluate(pending, candidates[i]))) alike = 0;
        if (!alike && level < 3) break;
        chosen = candidates[0];
        if (!alike) chosen = fitting_epoch(name, pending, candidates);
        if (chosen < 0) begin
          problem($sformatf("port %0d seq %0d: no record tells whether it ran in epoch %0d or %0d, which differ",
                            pending.packet.port, pending.packet.seq, candidates[0], candidates[candidates.size()-1]));
          chosen = candidates[0];
        end
      end

      void'(commit(pending, chosen));
      lazy_resolved++;
      last_epoch[name] = chosen;
      void'(waiting[name].pop_front());
      by_capture.delete(capture_name(pending.packet.port, pending.packet.mac_time));
      by_event.delete(event_name(pending.packet.port, pending.packet.seq));
      foreach (pending.stash[i]) replay.push_back(pending.stash[i]);
    end
    if (waiting.exists(name) && waiting[name].size() == 0) waiting.delete(name);
  endfunction

  // The records of two outcomes are alike byte for byte
  function bit same_records(jm_outcome first, jm_outcome other);
    jm_record mine[$];
    jm_record theirs[$];
    records_of(first, mine);
    records_of(other, theirs);
    if (mine.size() != theirs.size()) return 0;
    foreach (mine[i]) if (mine[i].kind != theirs[i].kind || mine[i].differs(theirs[i]) >= 0) return 0;
    return 1;
  endfunction

  // A packet whose records were all dropped at admission: the lowest of its
  // epochs from whose outcome the flow's later packets, up to the first one
  // with records, can give those records, or -1
  function int fitting_epoch(string name, jm_lazy_packet pending, int candidates[$]);
    foreach (candidates[i]) begin
      jm_outcome outcome = evaluate(pending, candidates[i]);
      if (later_fit(name, 1, outcome, candidates[i])) return candidates[i];
    end
    return -1;
  endfunction

  // Outcome of a packet in one epoch from the context its predecessor left
  function jm_outcome evaluate_after(jm_lazy_packet pending, int epoch, jm_outcome earlier);
    jm_flow_handle flow = new();
    jm_outcome     outcome;
    flow_ctx_t     ctx;
    flow.has_flow = pending.flow.has_flow;
    flow.new_flow = pending.flow.new_flow;
    flow.transient = pending.flow.transient;
    flow.flow_index = pending.flow.flow_index;
    flow.key = pending.flow.key;
    flow.ctx = pending.flow.ctx;
    flow.program_number = pending.flow.program_number;
    if (flow.has_flow && !flow.transient && !flow.new_flow) begin
      flow.ctx = earlier.ctx_out;
      flow.program_number = earlier.program_number;
    end
    outcome = engine.run(pending.packet, flow, epoch_prog[epoch], bank_t'(epoch_bank[epoch]), ctx);
    outcome.epoch = epoch;
    return outcome;
  endfunction

  function bit later_fit(string name, int position, jm_outcome earlier, int epoch);
    jm_lazy_packet later;
    int            last;
    if (position >= waiting[name].size()) return 0;
    later = waiting[name][position];
    last = (later.hi >= 0) ? later.hi : swaps_written();
    for (int e = (later.lo > epoch) ? later.lo : epoch; e <= last; e++) begin
      jm_outcome outcome;
      if (later.bank >= 0 && epoch_bank[e] != later.bank) continue;
      outcome = evaluate_after(later, e, earlier);
      if (later.stash.size() > 0 ? fits_records(later, outcome) : later_fit(name, position + 1, outcome, e)) return 1;
    end
    return 0;
  endfunction

  function string bank_conflict(jm_lazy_packet pending, int first, int last);
    string text = $sformatf("port %0d seq %0d ran on bank %0d, which no epoch from %0d to %0d had", pending.packet.port,
                            pending.packet.seq, pending.bank, first, last);
    if (pending.lo > 0 && first == pending.lo)
      text = {text, $sformatf(" (accepted after SWAP_DONE of swap %0d was seen)", pending.lo)};
    if (first > pending.lo) text = {text, $sformatf(" (an earlier packet of its flow ran in epoch %0d)", first)};
    if (last < pending.hi || (pending.hi >= 0 && last == pending.hi))
      text = {text, $sformatf(" (%0d swaps written before its record or a later packet's)", last)};
    return text;
  endfunction

  // With the block idle every packet has ended, so those without records
  // can be resolved
  function void settle(int level);
    string names[$];
    foreach (waiting[name]) names.push_back(name);
    foreach (names[i]) resolve_flow(names[i], level);
    if (level >= 3 && unresolved() > 0) problem($sformatf("%0d packets left unresolved", unresolved()));
  endfunction

  function int unresolved();
    int count = 0;
    foreach (waiting[name]) count += waiting[name].size();
    return count;
  endfunction

  // Scanner sweep with every flow unreferenced
  function void sweep(time_t now);
    table_model.sweep(now);
    drain_flow_ends();
  endfunction
endclass
