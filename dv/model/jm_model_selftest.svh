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
  return failures;
endfunction
