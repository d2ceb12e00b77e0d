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
  longint unsigned misc       [6];
  string           cold_keys  [4][$];
endclass

class jm_model;
  jm_model_config cfg;
  jm_program      prog;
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

  function new();
    cfg = new();
    prog = new("empty");
    table_model = new();
    engine = new(cfg, prog);
    counts = new();
  endfunction

  function void set_program(jm_program next);
    prog = next;
    engine.prog = next;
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
      count_slice(slice, SLICE_FLOW_END);
      if (flow_end.reason == FLOW_END_HANDOFF) count_slice(slice, SLICE_EXPIRED);
      host_record(flow_end_host_record(flow_end, cfg.flow_end_ring));
    end
  endfunction

  // The cache is emptied by a flush, a table clear and a reset
  function void cache_emptied();
    maybe_cached.delete();
  endfunction

  function void host_record(jm_record record);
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

  // ---------------------------------------------------------------------------
  // One accepted packet, in arrival order
  // ---------------------------------------------------------------------------

  function jm_outcome process(jm_packet packet);
    jm_outcome     outcome;
    jm_flow_handle flow;
    flow_ctx_t     ctx;
    logic [3:0]    class_index = packet.parsed.parse.flow_class[9:6];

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
      flow = table_model.take(packet.parsed.key, packet.arrival_time, prog.classes[class_index].new_flow,
                              cfg.default_timeout);
      if (flow.transient) count_slice(table_model.bucket_of(packet.parsed.key) & 3, SLICE_INSERT_FAIL);
    end else begin
      flow = new();
      counts.misc[MISC_NO_FLOW]++;
    end
    drain_flow_ends();

    outcome = engine.run(packet, flow, ctx);
    table_model.retire(flow, ctx, packet.arrival_time);

    counts.engine[ENGINE_FINISHED]++;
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

    foreach (outcome.events[i]) begin
      jm_record record = event_host_record(outcome.events[i], cfg.event_ring);
      record.index = i;
      record.label = $sformatf("%s (event %0d of the packet)", record.label, i);
      host_record(record);
    end
    if (outcome.verdict.keep) host_record(capture_record(outcome));
    outcomes.push_back(outcome);
    return outcome;
  endfunction

  // Scanner sweep with every flow unreferenced
  function void sweep(time_t now);
    table_model.sweep(now);
    drain_flow_ends();
  endfunction
endclass
