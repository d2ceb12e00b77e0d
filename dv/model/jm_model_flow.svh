// =============================================================================
// jm_model_flow.svh : flow table of two-way buckets
// =============================================================================

class jm_flow_record;
  flow_key_t key;
  time_t     last_seen;
  flow_ctx_t ctx;
  program_t  program_number;

  function flow_record_t packed_record();
    flow_record_t record = '0;
    record.valid = 1'b1;
    record.program_number = program_number;
    record.key = key;
    record.last_seen = last_seen;
    record.ctx = ctx;
    return record;
  endfunction
endclass

// Context handed to a packet
class jm_flow_handle;
  bit        has_flow;
  bit        new_flow;
  bit        transient;
  int        flow_index;
  flow_key_t key;
  flow_ctx_t ctx;
  program_t  program_number;
endclass

class jm_flow_table;
  int unsigned   size_log2 = 16;
  jm_flow_record records[int unsigned];
  flow_end_record_t ended[$];
  int unsigned   insert_failures;
  int unsigned   expired_count;
  int unsigned   inserted;

  function int unsigned bucket_of(flow_key_t key);
    logic [31:0] hash = table_hash(key);
    return hash & ((32'd1 << (size_log2 - 1)) - 1);
  endfunction

  function void clear();
    records.delete();
  endfunction

  function int count();
    return records.num();
  endfunction

  static function bit expired(time_t arrival, time_t last_seen, logic [47:0] timeout);
    time_t age = arrival - last_seen;
    return age > {16'd0, timeout};
  endfunction

  function flow_end_record_t end_record(int unsigned index, flow_end_reason_e reason);
    flow_end_record_t record = '0;
    jm_flow_record    flow = records[index];
    record.key = flow.key;
    record.flow_index = index;
    record.last_seen = flow.last_seen;
    record.state = flow.ctx.state;
    record.channel = flow.ctx.channel;
    record.reason = reason;
    record.reg0 = flow.ctx.regs[0];
    record.program_number = flow.program_number;
    return record;
  endfunction

  // The engine applies the new-flow frame of its bank
  function flow_ctx_t new_context(logic [47:0] timeout);
    flow_ctx_t ctx = '0;
    ctx.timeout = timeout;
    return ctx;
  endfunction

  // Hand-off: hit, expiry, insertion or insert failure
  function jm_flow_handle take(flow_key_t key, time_t arrival, logic [47:0] timeout);
    jm_flow_handle handle = new();
    int unsigned   bucket = bucket_of(key);
    int            free_way = -1;
    handle.has_flow = 1'b1;
    handle.key = key;

    for (int way = 0; way < 2; way++) begin
      int unsigned index = bucket * 2 + way;
      if (records.exists(index) && records[index].key == key) begin
        handle.flow_index = index;
        if (expired(arrival, records[index].last_seen, records[index].ctx.timeout)) begin
          ended.push_back(end_record(index, FLOW_END_HANDOFF));
          expired_count++;
          records[index].ctx = new_context(timeout);
          records[index].program_number = '0;
          handle.new_flow = 1'b1;
        end
        handle.ctx = records[index].ctx;
        handle.program_number = records[index].program_number;
        return handle;
      end
    end

    // Insert into an empty way, or reclaim an expired one
    for (int way = 0; way < 2 && free_way < 0; way++) begin
      int unsigned index = bucket * 2 + way;
      if (!records.exists(index)) free_way = way;
    end
    for (int way = 0; way < 2 && free_way < 0; way++) begin
      int unsigned index = bucket * 2 + way;
      if (expired(arrival, records[index].last_seen, records[index].ctx.timeout)) begin
        ended.push_back(end_record(index, FLOW_END_RECLAIM));
        expired_count++;
        free_way = way;
      end
    end

    handle.new_flow = 1'b1;
    handle.ctx = new_context(timeout);
    if (free_way < 0) begin
      handle.transient = 1'b1;
      handle.flow_index = bucket * 2;
      insert_failures++;
      return handle;
    end
    handle.flow_index = bucket * 2 + free_way;
    records[handle.flow_index] = new();
    records[handle.flow_index].key = key;
    records[handle.flow_index].ctx = handle.ctx;
    records[handle.flow_index].last_seen = arrival;
    inserted++;
    return handle;
  endfunction

  function void retire(jm_flow_handle handle, flow_ctx_t ctx, program_t number, time_t arrival);
    if (!handle.has_flow || handle.transient) return;
    records[handle.flow_index].ctx = ctx;
    records[handle.flow_index].program_number = number;
    records[handle.flow_index].last_seen = arrival;
  endfunction

  // Context as the previous packet of the flow left it
  function void refresh(jm_flow_handle handle);
    if (!handle.has_flow || handle.transient || handle.new_flow || !records.exists(handle.flow_index)) return;
    handle.ctx = records[handle.flow_index].ctx;
    handle.program_number = records[handle.flow_index].program_number;
  endfunction

  // Scanner sweep against one reference time
  function void sweep(time_t now);
    int unsigned doomed[$];
    foreach (records[index]) begin
      if (expired(now, records[index].last_seen, records[index].ctx.timeout)) doomed.push_back(index);
    end
    foreach (doomed[i]) begin
      ended.push_back(end_record(doomed[i], FLOW_END_SCANNER));
      expired_count++;
      records.delete(doomed[i]);
    end
  endfunction
endclass
