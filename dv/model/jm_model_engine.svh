// =============================================================================
// jm_model_engine.svh : per-packet program execution
// =============================================================================

// Block settings the model needs
class jm_model_config;
  bit          enable;
  logic [47:0] default_timeout = 48'd1_000_000_000;
  reg_t        globals[16];
  ring_t       event_ring;
  ring_t       flow_end_ring;
endclass

// One accepted packet
class jm_packet;
  bytes_t        data;
  int            port;
  int            seq;
  time_t         mac_time;
  time_t         arrival_time;
  parse_result_t parsed;
  int            order;
endclass

// What the block must do with one packet
class jm_outcome;
  jm_packet        packet;
  verdict_t        verdict;
  jm_flow_handle   flow;
  reg_t            globals[NUM_PACKET_GLOBALS];
  event_record_t   events[$];
  int              searches;
  frame_t          saved;
  string           trace[$];

  // The program did not end within the model's search limit
  bit              runaway;

  // Bank of the thread, its program number, and the swap epoch it ran in
  bank_t           bank;
  program_t        program_number;
  int              epoch;

  // The context was restarted because its program number differs
  bit              restarted;
  flow_ctx_t       ctx_out;
endclass

class jm_engine_model;
  jm_model_config cfg;
  bit             tracing;

  // Longest program run before the model gives up
  int unsigned    search_limit = 200000;

  // Thread state
  local state_t      state;
  local channel_t    channel;
  local event_t      event_code;
  local logic        flag_zero, flag_carry, flag_negative, flag_overflow;
  local int          offset;
  local frame_t      stack[$];
  local bit          flow_active;
  local int          flow_base;
  local reg_t        thread_regs[NUM_THREAD_REGS];
  local reg_t        packet_globals[NUM_PACKET_GLOBALS];
  local reg_t        flow_regs[NUM_FLOW_REGS];
  local flow_ctx_t   ctx;
  local bit          has_flow;
  local int          searches;
  local jm_packet    packet;
  local logic [63:0] window;
  local jm_program   prog;
  local bank_t       bank;

  function new(jm_model_config cfg);
    this.cfg = cfg;
  endfunction

  local function logic [63:0] window_at(int at);
    logic [63:0] data = '0;
    for (int k = 0; k < 8; k++) begin
      data = data << 8;
      if (at + k < packet.data.size()) data[7:0] = packet.data[at+k];
    end
    return data;
  endfunction

  local function search_key_t build_key();
    search_key_t key;
    key.data = window;
    key.state = state;
    key.channel = channel;
    key.flow_class = packet.parsed.parse.flow_class;
    key.event_code = event_code;
    key.flag_zero = flag_zero;
    key.flag_carry = flag_carry;
    key.flag_negative = flag_negative;
    key.flag_overflow = flag_overflow;
    key.end_of_packet = (offset >= packet.data.size());
    key.port = port_t'(packet.port);
    key.flow_valid = packet.parsed.parse.flow_valid;
    return key;
  endfunction

  local function reg_t read_operand(logic [OPERAND_W-1:0] address, logic [IMM_W-1:0] immediate);
    if (address < 6'h10) return has_flow ? flow_regs[address[3:0]] : '0;
    if (address < 6'h20) return thread_regs[address[3:0]];
    if (address < 6'h24) return packet_globals[address[1:0]];
    if (address < 6'h30) return cfg.globals[address[3:0]];
    case (address)
      SRC_IMMEDIATE:   return {{8{immediate[23]}}, immediate};
      SRC_WINDOW_HIGH: return window[63:32];
      SRC_WINDOW_LOW:  return window[31:0];
      SRC_LENGTH:      return packet.data.size();
      SRC_OFFSET:      return offset;
      SRC_L3_OFFSET:   return packet.parsed.parse.l3_offset;
      SRC_L4_OFFSET:   return packet.parsed.parse.l4_offset;
      SRC_PAYLOAD:     return packet.parsed.parse.payload_offset;
      SRC_PORT:        return packet.port;
      SRC_TIME_LOW:    return packet.arrival_time[31:0];
      SRC_TIME_HIGH:   return packet.arrival_time[63:32];
      SRC_CLASS:       return packet.parsed.parse.flow_class;
      SRC_SEARCHES:    return searches;
      default:         return '0;
    endcase
  endfunction

  local function void write_operand(logic [OPERAND_W-1:0] address, reg_t value);
    if (address < 6'h10) begin
      if (has_flow) flow_regs[address[3:0]] = value;
    end else if (address < 6'h20) begin
      thread_regs[address[3:0]] = value;
    end else if (address < 6'h24) begin
      packet_globals[address[1:0]] = value;
    end
  endfunction

  local function void set_flags(reg_t result, logic carry, logic overflow);
    flag_zero = (result == 0);
    flag_negative = result[31];
    flag_carry = carry;
    flag_overflow = overflow;
  endfunction

  local function void alu(opcode_e opcode, logic [OPERAND_W-1:0] dest, reg_t a, reg_t b);
    logic [32:0] wide;
    reg_t        result;
    case (opcode)
      OP_ADD: begin
        wide = {1'b0, a} + {1'b0, b};
        result = wide[31:0];
        set_flags(result, wide[32], (a[31] == b[31]) && (result[31] != a[31]));
      end
      OP_SUB, OP_CMP: begin
        wide = {1'b0, a} + {1'b0, ~b} + 33'd1;
        result = wide[31:0];
        set_flags(result, wide[32], (a[31] != b[31]) && (result[31] != a[31]));
      end
      OP_AND, OP_TST: begin
        result = a & b;
        set_flags(result, 1'b0, 1'b0);
      end
      OP_OR: begin
        result = a | b;
        set_flags(result, 1'b0, 1'b0);
      end
      OP_XOR: begin
        result = a ^ b;
        set_flags(result, 1'b0, 1'b0);
      end
      OP_SHL: begin
        result = a << b[4:0];
        set_flags(result, 1'b0, 1'b0);
      end
      OP_SHR: begin
        result = a >> b[4:0];
        set_flags(result, 1'b0, 1'b0);
      end
      OP_MOV: begin
        result = a;
        set_flags(result, 1'b0, 1'b0);
      end
      default: return;
    endcase
    if (opcode != OP_CMP && opcode != OP_TST) write_operand(dest, result);
  endfunction

  local function event_record_t event_record(reg_t value, jm_flow_handle flow);
    event_record_t record = '0;
    record.arrival_time = packet.arrival_time;
    record.flow_index = (flow.has_flow) ? flow.flow_index : 32'hFFFF_FFFF;
    record.value = value;
    record.state = state;
    record.channel = channel;
    record.event_code = event_code;
    record.program_number = prog.number;
    record.bank = bank;
    record.packet = pkt_id_t'(packet.port) << LOCAL_ID_W;
    record.port = port_t'(packet.port);
    record.seq = seq_t'(packet.seq);
    return record;
  endfunction

  // ---------------------------------------------------------------------------
  // Run one packet on one bank; flow is the context handle (has_flow = 0 for a
  // null context). Nothing outside the outcome is changed.
  // ---------------------------------------------------------------------------

  function jm_outcome run(jm_packet pkt, jm_flow_handle flow, jm_program bank_program, bank_t thread_bank,
                          output flow_ctx_t ctx_out);
    jm_outcome     outcome = new();
    class_start_t  start;
    logic [3:0]    class_index;
    verdict_t      verdict = '0;
    bit            done = 0;
    end_reason_e   reason = END_FINISH;
    logic [13:0]   snap;
    bit            keep = 0;
    bit            explicit_verdict = 0;

    packet = pkt;
    prog = bank_program;
    bank = thread_bank;
    outcome.packet = pkt;
    outcome.flow = flow;
    outcome.bank = thread_bank;
    outcome.program_number = prog.number;
    has_flow = flow.has_flow;
    class_index = pkt.parsed.parse.flow_class[9:6];
    start = prog.classes[class_index];
    ctx = flow.ctx;

    // A new context, or one written by another program, starts from the
    // bank's new-flow frame with stack and flow registers zero; the timeout
    // stays as handed over
    if (!has_flow) begin
      ctx = '0;
      ctx.state = start.new_flow.state;
      ctx.channel = start.new_flow.channel;
    end else if (flow.new_flow || flow.program_number != prog.number) begin
      ctx.state = start.new_flow.state;
      ctx.channel = start.new_flow.channel;
      ctx.depth = '0;
      ctx.frames = '0;
      ctx.regs = '0;
      outcome.restarted = !flow.new_flow;
    end
    foreach (flow_regs[i]) flow_regs[i] = ctx.regs[i];

    // Thread start
    state = start.entry.state;
    channel = start.entry.channel;
    event_code = 4'd1;
    {flag_zero, flag_carry, flag_negative, flag_overflow} = '0;
    offset = 0;
    stack.delete();
    flow_active = 0;
    flow_base = 0;
    foreach (thread_regs[i]) thread_regs[i] = '0;
    foreach (packet_globals[i]) packet_globals[i] = '0;
    searches = 0;
    snap = LEN_W'(pkt.data.size());
    verdict.ring = '0;

    while (!done) begin
      search_key_t key;
      int          index;
      action_t     result;
      reg_t        a;
      reg_t        b;
      logic [IMM_W-1:0] immediate;

      window = window_at(offset);
      key = build_key();
      searches++;
      index = prog.lookup(key);
      if (tracing) outcome.trace.push_back($sformatf("search %0d key %028h -> %0d", searches, key, index));
      if (index < 0) begin
        reason = END_NO_MATCH;
        break;
      end
      result = prog.action[index];
      immediate = result.immediate;

      // Operands, then the stack check before anything is applied
      a = read_operand(result.src_a, immediate);
      b = read_operand(result.src_b, immediate);
      if (result.chan_op == CHAN_CALL) begin
        int saved_depth = (result.next_channel == FLOW_CHANNEL) ? ctx.depth : 0;
        if ((result.next_channel == FLOW_CHANNEL && flow_active) || stack.size() + 1 + saved_depth > STACK_DEPTH) begin
          reason = END_STACK;
          break;
        end
      end
      if (result.chan_op == CHAN_RETURN && stack.size() == 0) begin
        reason = END_STACK;
        break;
      end

      case (result.opcode)
        OP_ADD, OP_SUB, OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR, OP_MOV, OP_CMP, OP_TST:
          alu(result.opcode, result.dest, a, b);
        OP_KEEP: begin
          keep = 1;
          explicit_verdict = 1;
          verdict.ring_from_hash = immediate[KEEP_RING_FROM_HASH];
          verdict.ring = immediate[KEEP_RING_FROM_HASH] ? ring_t'(pkt.parsed.parse.sym_hash) : ring_t'(immediate);
        end
        OP_DROP: begin
          keep = 0;
          explicit_verdict = 1;
        end
        OP_SNAP: begin
          longint unsigned wanted = (a < 64) ? 64 : a;
          snap = (wanted > pkt.data.size()) ? LEN_W'(pkt.data.size()) : LEN_W'(wanted);
        end
        OP_EVENT: outcome.events.push_back(event_record(a, flow));
        OP_TIMEOUT: if (has_flow) begin
          int shift = (immediate[4:0] > 16) ? 16 : immediate[4:0];
          ctx.timeout = 48'({16'd0, a} << shift);
        end
        OP_FINISH: begin
          done = 1;
          reason = END_FINISH;
        end
        default: ;
      endcase

      // Seek
      case (result.seek_op)
        SEEK_FORWARD:  offset = offset_add(offset, result.seek_amount);
        SEEK_ABSOLUTE: offset = result.seek_amount;
        SEEK_L3:       offset = offset_add(pkt.parsed.parse.l3_offset, result.seek_amount);
        SEEK_L4:       offset = offset_add(pkt.parsed.parse.l4_offset, result.seek_amount);
        SEEK_PAYLOAD:  offset = offset_add(pkt.parsed.parse.payload_offset, result.seek_amount);
        SEEK_REGISTER: offset = offset_add(a[13:0], result.seek_amount);
        SEEK_END:      offset = pkt.data.size();
        default: ;
      endcase

      // State, channel, event and stack
      case (result.chan_op)
        CHAN_STAY: begin
          state = result.next_state;
          event_code = result.next_event;
        end
        CHAN_GOTO: begin
          state = result.next_state;
          channel = result.next_channel;
          event_code = result.next_event;
        end
        CHAN_CALL: begin
          frame_t caller;
          int     saved_depth = (result.next_channel == FLOW_CHANNEL) ? ctx.depth : 0;
          caller.channel = channel;
          caller.state = result.next_state;
          stack.push_back(caller);
          event_code = result.next_event;
          if (result.next_channel == FLOW_CHANNEL) begin
            flow_active = 1;
            flow_base = stack.size();
            for (int i = 0; i < saved_depth; i++) stack.push_back(ctx.frames[i]);
            channel = ctx.channel;
            state = ctx.state;
          end else begin
            channel = result.next_channel;
            state = '0;
          end
        end
        CHAN_RETURN: begin
          frame_t popped;
          if (flow_active && stack.size() == flow_base) begin
            ctx.channel = channel;
            ctx.state = result.next_state;
            ctx.depth = '0;
            ctx.frames = '0;
            flow_active = 0;
          end
          popped = stack.pop_back();
          channel = popped.channel;
          state = popped.state;
          event_code = result.next_event;
        end
      endcase

      if (!done && prog.budget != 0 && searches >= prog.budget) begin
        reason = END_BUDGET;
        done = 1;
      end
      if (!done && searches >= search_limit) begin
        outcome.trace.push_back("model search limit reached");
        outcome.runaway = 1;
        reason = END_BUDGET;
        done = 1;
      end
    end

    // Save the flow layer if the packet ended inside it
    if (flow_active) begin
      ctx.channel = channel;
      ctx.state = state;
      ctx.depth = DEPTH_W'(stack.size() - flow_base);
      ctx.frames = '0;
      for (int i = flow_base; i < stack.size(); i++) ctx.frames[i-flow_base] = stack[i];
    end
    foreach (flow_regs[i]) ctx.regs[i] = flow_regs[i];
    ctx_out = ctx;

    verdict.reason = reason;
    verdict.explicit_verdict = explicit_verdict;
    verdict.keep = explicit_verdict ? keep : prog.default_keep;
    if (reason == END_STACK || reason == END_FILL) begin
      verdict.keep = 0;
      verdict.explicit_verdict = 0;
    end
    verdict.snap_length = snap;
    outcome.verdict = verdict;
    outcome.globals = packet_globals;
    outcome.searches = searches;
    outcome.saved.channel = ctx.channel;
    outcome.saved.state = ctx.state;
    outcome.ctx_out = ctx;
    return outcome;
  endfunction
endclass
