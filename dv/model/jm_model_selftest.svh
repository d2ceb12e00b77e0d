// =============================================================================
// jm_model_selftest.svh : model checks against known values
// =============================================================================

function automatic bytes_t ipv4_tcp_frame(logic [31:0] source, logic [31:0] destination, logic [15:0] source_port,
                                          logic [15:0] destination_port, int payload_bytes);
  bytes_t frame;
  bytes_t header = '{8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02,
                     8'h08, 8'h00};
  logic [15:0] total = 16'(20 + 20 + payload_bytes);
  frame = header;
  frame = {frame, 8'h45, 8'h00, total[15:8], total[7:0], 8'h00, 8'h01, 8'h40, 8'h00, 8'h40, 8'h06, 8'h00, 8'h00};
  for (int k = 3; k >= 0; k--) frame.push_back(source[8*k+:8]);
  for (int k = 3; k >= 0; k--) frame.push_back(destination[8*k+:8]);
  frame = {frame, source_port[15:8], source_port[7:0], destination_port[15:8], destination_port[7:0]};
  frame = {frame, 8'h00, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00, 8'h00, 8'h50, 8'h18, 8'h20, 8'h00, 8'h00,
           8'h00, 8'h00, 8'h00};
  for (int k = 0; k < payload_bytes; k++) frame.push_back(8'(8'h61 + k % 26));
  while (frame.size() < 60) frame.push_back(8'h00);
  append_fcs(frame);
  return frame;
endfunction

function automatic action_t make_action(chan_op_e chan_op, int next_state, int next_channel = 0,
                                        opcode_e opcode = OP_NOP, int dest = 0, int src_a = 0, int src_b = 0,
                                        int immediate = 0, seek_op_e seek_op = SEEK_HOLD, int seek_amount = 0,
                                        int next_event = 0);
  action_t result = '0;
  result.next_state = state_t'(next_state);
  result.next_channel = channel_t'(next_channel);
  result.next_event = event_t'(next_event);
  result.chan_op = chan_op;
  result.seek_op = seek_op;
  result.seek_amount = OFFSET_W'(seek_amount);
  result.opcode = opcode;
  result.dest = OPERAND_W'(dest);
  result.src_a = OPERAND_W'(src_a);
  result.src_b = OPERAND_W'(src_b);
  result.immediate = IMM_W'(immediate);
  return result;
endfunction

// Entry on channel and state, optionally on the event
function automatic tcam_entry_t match_state(int channel, int state, int event_code = -1);
  search_key_t value = '0;
  search_key_t mask = '0;
  value.channel = channel_t'(channel);
  mask.channel = '1;
  value.state = state_t'(state);
  mask.state = '1;
  if (event_code >= 0) begin
    value.event_code = event_t'(event_code);
    mask.event_code = '1;
  end
  return '{value: value, mask: mask};
endfunction

// -----------------------------------------------------------------------------
// Two banks
// -----------------------------------------------------------------------------

// F0 counts the packets of a flow in its flow layer and G1 reports it; G0
// names the bank's program
function automatic jm_program counting_program(int mark, int number);
  jm_program prog = new($sformatf("counting %02h", mark));
  prog.number = program_t'(number);
  prog.classes[5].entry = '{channel: 12'd1, state: 12'd0};
  prog.classes[5].new_flow = '{channel: 12'd2, state: 12'd0};
  prog.set_entry(0, match_state(1, 0), make_action(CHAN_CALL, 1, FLOW_CHANNEL, OP_ADD, 6'h00, 6'h00, 6'h30, 1));
  prog.set_entry(1, match_state(2, 0), make_action(CHAN_RETURN, 5, 0, OP_MOV, 6'h21, 6'h00));
  prog.set_entry(2, match_state(2, 5), make_action(CHAN_RETURN, 5, 0, OP_MOV, 6'h21, 6'h00));
  prog.set_entry(3, match_state(1, 1), make_action(CHAN_STAY, 2, 0, OP_MOV, 6'h20, 6'h30, 0, mark));
  prog.set_entry(4, match_state(1, 2), make_action(CHAN_STAY, 3, 0, OP_KEEP, 0, 0, 0, 3));
  prog.set_entry(5, match_state(1, 3), make_action(CHAN_STAY, 0, 0, OP_FINISH));
  return prog;
endfunction

function automatic jm_model banked_model(int second_number, bit lazy);
  jm_model model = new();
  model.set_bank_program(0, counting_program(8'hA0, 1));
  model.set_bank_program(1, counting_program(8'hB0, second_number));
  model.ring_enabled[3] = 1;
  model.lazy = lazy;
  return model;
endfunction

function automatic jm_packet flow_packet(int n);
  jm_packet packet = new();
  packet.data = ipv4_tcp_frame(32'h0a000001, 32'h0a000002, 16'd1234, 16'd80, 42);
  packet.port = n % 4;
  packet.seq = n;
  packet.mac_time = 1000 + n;
  packet.arrival_time = 5000 + n;
  packet.parsed = parse_frame(packet.data);
  return packet;
endfunction

// Trailer of the capture record of packet n in a model's expectations
function automatic bit expected_trailer(jm_model model, int n, output trailer_t trailer);
  for (int i = 0; i < model.expected[3].size(); i++) begin
    jm_record record = model.expected[3][i];
    if (record.kind == KIND_CAPTURE && record.mac_time == 1000 + n) begin
      trailer = trailer_t'(unpack_bytes(record.bytes, record.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
      return 1;
    end
  end
  return 0;
endfunction

// An observed record through the lazy model; returns the records that did
// not match what the model then expects
function automatic int deliver(jm_model model, jm_record observed);
  jm_record pending[$];
  int       unmatched = 0;
  if (model.claim(observed)) pending = model.replay;
  else pending.push_back(observed);
  model.replay.delete();
  foreach (pending[k]) begin
    bit found = 0;
    for (int i = 0; i < model.expected[3].size() && !found; i++) begin
      if (model.expected[3][i].mac_time == pending[k].mac_time && model.expected[3][i].differs(pending[k]) < 0) begin
        model.expected[3].delete(i);
        found = 1;
      end
    end
    if (!found) unmatched++;
  end
  return unmatched;
endfunction

// Records of three packets of one flow as the block makes them when the
// first runs in epoch 0 and the others in epoch 1
function automatic void block_records(int second_number, ref jm_record records[3]);
  jm_model block = banked_model(second_number, 0);
  for (int n = 0; n < 3; n++) begin
    if (n == 1) block.swap_written();
    void'(block.process(flow_packet(n)));
    records[n] = block.expected[3][block.expected[3].size()-1];
  end
endfunction

function automatic int bank_selftest();
  int        failures = 0;
  jm_model   model;
  trailer_t  trailer;
  jm_record  records[3];
  int        expected_g1[2][3] = '{'{1, 1, 2}, '{1, 2, 3}};

  // A swap between packets: another number restarts the flow, the same
  // number continues it
  for (int same = 0; same < 2; same++) begin
    model = banked_model(same ? 1 : 2, 0);
    for (int n = 0; n < 3; n++) begin
      if (n == 1) begin
        model.swap_written();
        model.swap_done_seen();
      end
      void'(model.process(flow_packet(n)));
      if (!expected_trailer(model, n, trailer) || trailer.globals[1] != expected_g1[same][n] ||
          trailer.flags.bank != (n > 0) || trailer.globals[0] != ((n > 0) ? 32'hB0 : 32'hA0)) begin
        $display("MODEL SELFTEST: numbers %s, packet %0d: G0 %08h G1 %0d bank %0d", same ? "equal" : "differ", n,
                 trailer.globals[0], trailer.globals[1], trailer.flags.bank);
        failures++;
      end
    end
    if (model.table_model.records[model.table_model.bucket_of(flow_packet(0).parsed.key) * 2].program_number !=
        program_t'(same ? 1 : 2)) begin
      $display("MODEL SELFTEST: flow record holds the wrong program number");
      failures++;
    end
  end

  // Lazy: records of the third packet come first and wait for the others
  block_records(2, records);
  model = banked_model(2, 1);
  for (int n = 0; n < 3; n++) void'(model.process(flow_packet(n)));
  model.swap_written();
  failures += deliver(model, records[2]);
  if (model.unresolved() != 3) begin
    $display("MODEL SELFTEST: %0d packets unresolved after the third one's record, expected 3", model.unresolved());
    failures++;
  end
  failures += deliver(model, records[0]);
  failures += deliver(model, records[1]);
  if (model.unresolved() != 0 || model.expected[3].size() != 0 || model.problems.size() != 0) begin
    $display("MODEL SELFTEST: lazy banks: %0d unresolved, %0d expected left, problems %p", model.unresolved(),
             model.expected[3].size(), model.problems);
    failures++;
  end

  // A flow that goes back to the old bank without a second swap is reported
  model = banked_model(2, 1);
  for (int n = 0; n < 3; n++) void'(model.process(flow_packet(n)));
  model.swap_written();
  void'(deliver(model, records[1]));
  void'(deliver(model, records[0]));
  begin
    jm_record back = new();
    trailer_t flags;
    back.kind = KIND_CAPTURE;
    back.port = records[2].port;
    back.mac_time = records[2].mac_time;
    back.bytes = records[2].bytes;
    back.care = records[2].care;
    flags = trailer_t'(unpack_bytes(back.bytes, back.bytes.size() - TRAILER_BYTES, TRAILER_BYTES));
    flags.flags.bank = 1'b0;
    for (int k = 0; k < TRAILER_BYTES; k++) back.bytes[back.bytes.size() - TRAILER_BYTES + k] = flags[8*k+:8];
    void'(deliver(model, back));
  end
  if (model.problems.size() != 1) begin
    $display("MODEL SELFTEST: a flow back on the old bank gave problems %p", model.problems);
    failures++;
  end

  // A packet accepted after SWAP_DONE was seen cannot run on the old bank
  model = banked_model(2, 1);
  model.swap_written();
  model.swap_done_seen();
  void'(model.process(flow_packet(0)));
  block_records(2, records);
  void'(deliver(model, records[0]));
  if (model.problems.size() != 1) begin
    $display("MODEL SELFTEST: a packet after SWAP_DONE on the old bank gave problems %p", model.problems);
    failures++;
  end

  // Without records, an idle block resolves a packet whose epochs agree
  model = banked_model(2, 1);
  model.ring_enabled[3] = 0;
  void'(model.process(flow_packet(0)));
  model.settle(2);
  if (model.unresolved() != 0 || model.counts.engine[ENGINE_KEPT] != 1) begin
    $display("MODEL SELFTEST: an idle block left %0d packets unresolved", model.unresolved());
    failures++;
  end
  return failures;
endfunction

// Returns the number of failed checks and prints each
function automatic int model_selftest();
  int             failures = 0;
  bytes_t         text = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
  flow_key_t      key = '0;
  jm_model        model = new();
  jm_program      prog = new("selftest");
  jm_packet       packet;
  jm_outcome      outcome;
  logic [31:0]    value;
  jm_flow_record  record;
  int             expected_searches[3] = '{5, 3, 5};
  bit             expected_keep[3] = '{1, 0, 1};

  // Known CRC vectors
  value = crc32c(text);
  if (value != 32'hE306_9283) begin
    $display("MODEL SELFTEST: crc32c('123456789') = %08h, expected e3069283", value);
    failures++;
  end
  value = crc32_ethernet(text);
  if (value != 32'hCBF4_3926) begin
    $display("MODEL SELFTEST: crc32('123456789') = %08h, expected cbf43926", value);
    failures++;
  end

  // Key hash and symmetric hash, values from an independent CRC-32C
  key.src_addr = 128'h0a00_0001;
  key.dst_addr = 128'h0a00_0002;
  key.src_port = 16'd1234;
  key.dst_port = 16'd80;
  key.protocol = 8'd6;
  if (table_hash(key) != 32'h62AD_1EB5 || symmetric_hash(key) != 32'h62AD_1EB5) begin
    $display("MODEL SELFTEST: table hash %08h symmetric %08h, expected 62ad1eb5", table_hash(key),
             symmetric_hash(key));
    failures++;
  end
  key.src_addr = 128'h0a00_0002;
  key.dst_addr = 128'h0a00_0001;
  key.src_port = 16'd80;
  key.dst_port = 16'd1234;
  if (table_hash(key) != 32'h57C3_526B || symmetric_hash(key) != 32'h62AD_1EB5) begin
    $display("MODEL SELFTEST: reverse table hash %08h symmetric %08h, expected 57c3526b 62ad1eb5", table_hash(key),
             symmetric_hash(key));
    failures++;
  end

  // Hand-worked program: flow call, return, and a packet that ends in a called layer
  prog.classes[5].entry = '{channel: 12'd1, state: 12'd0};
  prog.classes[5].new_flow = '{channel: 12'd2, state: 12'd0};
  prog.set_entry(0, match_state(1, 0), make_action(CHAN_CALL, 1, FLOW_CHANNEL, OP_ADD, 6'h00, 6'h00, 6'h30, 1, SEEK_HOLD, 0, 2));
  prog.set_entry(1, match_state(2, 0), make_action(CHAN_STAY, 1, 0, OP_ADD, 6'h01, 6'h01, 6'h33));
  prog.set_entry(2, match_state(2, 1), make_action(CHAN_RETURN, 5));
  prog.set_entry(3, match_state(1, 1), make_action(CHAN_STAY, 2, 0, OP_KEEP, 0, 0, 0, 3));
  prog.set_entry(4, match_state(1, 2), make_action(CHAN_STAY, 2, 0, OP_FINISH));
  prog.set_entry(5, match_state(2, 5), make_action(CHAN_CALL, 6, 3, OP_ADD, 6'h02, 6'h02, 6'h30, 1, SEEK_HOLD, 0, 7));
  prog.set_entry(6, match_state(3, 0, 7), make_action(CHAN_STAY, 0, 0, OP_FINISH));
  prog.set_entry(7, match_state(3, 0, 2), make_action(CHAN_RETURN, 0));
  prog.set_entry(8, match_state(2, 6), make_action(CHAN_RETURN, 9, 0, OP_DROP));
  model.set_program(prog);
  model.ring_enabled[3] = 1;

  for (int n = 0; n < 3; n++) begin
    packet = new();
    packet.data = ipv4_tcp_frame(32'h0a000001, 32'h0a000002, 16'd1234, 16'd80, 42);
    packet.port = n;
    packet.seq = n;
    packet.mac_time = 1000 + n;
    packet.arrival_time = 5000 + n;
    packet.parsed = parse_frame(packet.data);
    outcome = model.process(packet);
    if (outcome.searches != expected_searches[n] || outcome.verdict.keep != expected_keep[n] ||
        outcome.verdict.reason != END_FINISH || outcome.flow.new_flow != (n == 0)) begin
      $display("MODEL SELFTEST: packet %0d searches %0d keep %0d reason %0d new %0d", n, outcome.searches,
               outcome.verdict.keep, outcome.verdict.reason, outcome.flow.new_flow);
      failures++;
    end
  end
  if (packet.parsed.parse.flow_class[9:6] != 4'd5 || packet.parsed.parse.payload_offset != 8'd54 ||
      packet.data.size() != 100) begin
    $display("MODEL SELFTEST: parse class %03h payload %0d length %0d", packet.parsed.parse.flow_class,
             packet.parsed.parse.payload_offset, packet.data.size());
    failures++;
  end
  record = model.table_model.records[model.table_model.bucket_of(packet.parsed.key) * 2];
  if (record == null || record.ctx.regs[0] != 3 || record.ctx.regs[1] != 100 || record.ctx.regs[2] != 1 ||
      record.ctx.channel != 2 || record.ctx.state != 9 || record.ctx.depth != 0 || record.last_seen != 5002) begin
    $display("MODEL SELFTEST: flow context after three packets is wrong");
    failures++;
  end
  if (model.expected[3].size() != 2) begin
    $display("MODEL SELFTEST: %0d records on ring 3, expected 2", model.expected[3].size());
    failures++;
  end
  failures += bank_selftest();
  return failures;
endfunction
