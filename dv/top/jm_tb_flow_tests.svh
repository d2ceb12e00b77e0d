// =============================================================================
// jm_tb_flow_tests.svh : flow memory read order and table clear tests
// =============================================================================

  // ---------------------------------------------------------------------------
  // Shared steps
  // ---------------------------------------------------------------------------

  // Flows numbered from first, per_slice of them in each cache slice
  function void flows_by_slice(int first, int per_slice, int payload_bytes, ref bytes_t flows[$]);
    int taken[4] = '{0, 0, 0, 0};
    for (int n = first; flows.size() < 4 * per_slice; n++) begin
      bytes_t frame = flow_frame(n, payload_bytes);
      int     slice = env.model.table_model.bucket_of(parse_frame(frame).key) & 3;
      if (taken[slice] == per_slice) continue;
      taken[slice]++;
      flows.push_back(frame);
    end
  endfunction

  function longint unsigned bucket_address(bytes_t frame);
    return TABLE_BASE + 64'(env.model.table_model.bucket_of(parse_frame(frame).key)) * 256;
  endfunction

  function int reads_of(bytes_t frame);
    longint unsigned block = bucket_address(frame) >> 8;
    return env.memory.bucket_reads.exists(block) ? env.memory.bucket_reads[block] : 0;
  endfunction

  // F0 of the flow's record in memory, or -1 when neither way holds the key
  function longint record_count(bytes_t frame);
    flow_key_t key = parse_frame(frame).key;
    for (int way = 0; way < 2; way++) begin
      flow_record_t record = env.memory.record_at(bucket_address(frame) + 128 * way);
      if (record.valid && record.key == key) return record.ctx.regs[0];
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Fills with read data interleaved between IDs
  // ---------------------------------------------------------------------------

  // The counter program's F0 and event records show a fill assembled from
  // the wrong beats, but only once the buckets hold records, so the flows
  // are flushed to memory and filled again under each read order.
  task fill_interleave();
    jm_program       prog;
    bytes_t          victim;
    bytes_t          others[$];
    longint unsigned beats_before;
    env.max_cycles = 900_000;
    bring_up();
    env.memory.jitter = 300;
    env.memory.write_latency = 400;
    load_program_named("counter", prog);
    configure_all_rings();
    env.configure_block(0);
    go();

    // New flows, beats of the open fills in turn
    env.memory.interleave = INTERLEAVE_TURNS;
    for (int n = 0; n < 400; n++) void'(env.send(n % 4, flow_frame(n % 160, 64 + n % 200), -1, 0));
    env.wait_drained();
    env.set_enable(0);
    env.flush_and_check_table();
    jm_report::info($sformatf("fill_interleave: %0d beats interleaved, at most %0d fills open at once",
                              env.memory.interleaved_beats, env.memory.max_reads_open));

    // The same flows filled from their records, in turn
    beats_before = env.memory.interleaved_beats;
    go();
    for (int n = 0; n < 400; n++) void'(env.send(n % 4, flow_frame((7 * n) % 160, 64 + n % 150), -1, 0));
    env.wait_drained();
    check_interleaved("records filled in turn", beats_before);

    // At random with gaps in the read data, old and new flows mixed, and
    // five flows of one cache set so that the first is evicted and filled again
    env.memory.interleave = INTERLEAVE_RANDOM;
    env.memory.r_valid_percent = 70;
    beats_before = env.memory.interleaved_beats;
    victim = frame_in_set(1, 10'h2A5, 100);
    for (int n = 0; n < 5; n++) others.push_back(frame_in_set(100 + n, 10'h2A5, 100, n));
    for (int n = 0; n < 400; n++) begin
      void'(env.send(n % 4, flow_frame((n % 3 == 0) ? 200 + n : (3 * n) % 160, 64 + n % 120), -1, n % 2));
      if (n % 40 == 0) begin
        void'(env.send(0, victim, -1, 1));
        foreach (others[i]) void'(env.send(1 + i % 3, others[i], -1, 1));
      end
    end
    env.wait_drained();
    check_interleaved("old and new flows at random", beats_before);
    env.set_enable(0);
    env.flush_and_check_table();

    // Every flow filled from its record once more, at random
    beats_before = env.memory.interleaved_beats;
    go();
    for (int n = 0; n < 480; n++) void'(env.send(n % 4, flow_frame((n % 3 == 0) ? 200 + n : n % 160, 64), -1, 0));
    void'(env.send(0, victim, -1, 1));
    env.wait_drained();
    env.memory.r_valid_percent = 100;
    check_interleaved("records filled at random", beats_before);
    env.set_enable(0);
    env.flush_and_check_table();
  endtask

  // The phase must have read beats of one fill between those of another
  function void check_interleaved(string phase, longint unsigned beats_before);
    longint unsigned beats = env.memory.interleaved_beats - beats_before;
    jm_report::info($sformatf("fill_interleave: %s, %0d beats interleaved", phase, beats));
    jm_report::check(beats > 0, $sformatf("fill_interleave: %s, no read beat interleaved", phase));
  endfunction

  // ---------------------------------------------------------------------------
  // Table clear with lines in the cache
  // ---------------------------------------------------------------------------

  // Disable, wait for READY and clear without a flush. Every bucket is
  // zeroed and no record is written back.
  task clear_without_flush(string what);
    bit              done;
    longint unsigned writes_before;
    env.set_enable(0);
    env.csr.wait_for(CSR_STATUS, 32'h1 << STATUS_READY, 32'h1 << STATUS_READY, 20000, {what, ": READY"}, done);
    writes_before = env.memory.record_writes;
    env.table_clear(env.table_log2);
    jm_report::check(env.memory.record_writes == writes_before,
                     $sformatf("%s: %0d records written back during the clear", what,
                               env.memory.record_writes - writes_before));
  endtask

  // One packet of each flow after the clear: a fill of its zeroed bucket,
  // a new context, G0 = F0 = 1 in the trailer and F0 = 1 in memory after a
  // flush
  task expect_new_contexts(string what, bytes_t flows[$]);
    int reads_before[$];
    foreach (flows[i]) reads_before.push_back(reads_of(flows[i]));
    go();
    foreach (flows[i]) void'(env.send(i % 4, flows[i], -1, 2));
    env.wait_drained();
    foreach (flows[i])
      jm_report::check(reads_of(flows[i]) > reads_before[i],
                       $sformatf("%s: no fill of bucket at %h after the clear", what, bucket_address(flows[i])));
    env.set_enable(0);
    env.flush_and_check_table();
    foreach (flows[i]) begin
      longint count = record_count(flows[i]);
      jm_report::check(count == 1, $sformatf("%s: flow of bucket at %h has F0 = %0d in memory after the flush, expected 1",
                                             what, bucket_address(flows[i]), count));
    end
  endtask

  task clear_cached();
    jm_program prog;
    bytes_t    flows[$];
    bytes_t    resident[$];
    bytes_t    fresh[$];
    env.max_cycles = 1_500_000;
    bring_up();
    load_program_named("flowcount", prog);
    env.configure_ring(0);
    env.configure_block(0);
    go();

    // Flow K (the first) and one more in each slice, three packets each,
    // so that each line holds F0 = 3
    flows_by_slice(0, 2, 40, flows);
    for (int round = 0; round < 3; round++) foreach (flows[i]) void'(env.send(i % 4, flows[i], -1, 2));
    env.wait_drained();
    clear_without_flush("clear_cached: lines of three packets");
    expect_new_contexts("clear_cached: lines of three packets", flows);

    // Lines filled from records in memory and lines of new flows, cleared
    // as soon as the last frame is in
    resident = flows;
    flows_by_slice(1000, 8, 60, fresh);
    go();
    for (int round = 0; round < 2; round++) begin
      foreach (resident[i]) void'(env.send(i % 4, resident[i], -1, 0));
      foreach (fresh[i]) void'(env.send((i + 1) % 4, fresh[i], -1, 0));
    end
    env.wait_ports_idle();
    clear_without_flush("clear_cached: right after traffic");
    foreach (fresh[i]) resident.push_back(fresh[i]);
    expect_new_contexts("clear_cached: right after traffic", resident);
  endtask
