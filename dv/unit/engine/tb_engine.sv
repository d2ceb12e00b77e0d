// =============================================================================
// tb_engine.sv : engine unit test against a reference interpreter
// =============================================================================

module tb_engine;

  import jm_pkg::*;

`ifdef JM_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  // ===========================================================================
  // Settings
  // ===========================================================================

  localparam int unsigned T = CFG.threads_per_engine;
  localparam int unsigned STORE_LATENCY = 5;
  localparam int unsigned BUFFER_LATENCY = 8;
  localparam int unsigned ENTRIES = 256;
  localparam int unsigned IDS = 2048;
  localparam int unsigned FLOWS = 8;
  localparam int unsigned LOOP_LIMIT = 12;
  localparam int unsigned PASS_LIMIT = 8;
  localparam longint unsigned WATCHDOG = 2_000_000;
  localparam longint unsigned SEED = 64'h4A4D_0D3E_5EED_0001;

  // Channels of the directed programs
  localparam channel_t CH_ENTRY = 12'h010;
  localparam channel_t CH_LAYER_A = 12'h020;
  localparam channel_t CH_LAYER_B = 12'h030;
  localparam channel_t CH_DEPTH = 12'h040;
  localparam channel_t CH_EMPTY = 12'h050;
  localparam channel_t CH_WALK = 12'h200;
  localparam channel_t CH_OPERANDS = 12'h060;
  localparam int unsigned TIMEOUT_SHIFT = 20;
  localparam channel_t CH_RANDOM = 12'h100;
  localparam channel_t CH_STACK = 12'h070;
  localparam channel_t CH_TWICE = 12'h080;
  localparam channel_t CH_TWICE_FLOW = 12'h090;
  localparam channel_t CH_SAME = 12'h0A0;
  localparam channel_t CH_FAR = 12'h300;
  localparam channel_t CH_RESTART = 12'h0B0;
  localparam channel_t CH_RESTART_NEW = 12'h0C0;
  localparam channel_t CH_RESTART_OLD = 12'h0D0;
  localparam channel_t CH_BUDGET = 12'h0E0;
  localparam program_t NUMBER_0 = 4'd3;
  localparam program_t NUMBER_1 = 4'd9;
  localparam int unsigned SAME_FIRST_BEAT = 10;
  localparam longint unsigned HANG_LIMIT = 5000;
  // Back-to-back searches holding both banks that phase 12 must reach; at
  // the proof size four threads cannot search in every cycle
  localparam int unsigned MIXED_RUN_MIN = (T >= 16) ? 64 : 2;

  // ===========================================================================
  // Clock, reset, watchdog
  // ===========================================================================

  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  // Reset falls after time zero and before the first clock edge, so that
  // every register sees the edge instead of keeping its start value until
  // that clock edge, where the assertions would sample it.
  initial #0.5 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "FAIL: watchdog after %0d cycles", cycle);
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  bank_t                                                       active_bank;
  program_cfg_t  [     PROGRAM_BANKS-1:0]                      programs;
  class_start_t  [     PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start;
  reg_t          [NUM_SHARED_GLOBALS-1:0]                      shared_globals;
  logic                                                        handoff_valid;
  logic                                                        handoff_ready;
  handoff_t                                                    handoff;
  logic                                                        search_valid;
  search_key_t                                                 search_key;
  bank_t                                                       search_bank;
  thread_t                                                     search_tag;
  logic                                                        search_hold;
  logic                                                        result_valid;
  thread_t                                                     result_tag;
  logic                                                        result_hit;
  logic          [           ENTRY_W-1:0]                      result_index;
  action_t                                                     result_action;
  logic                                                        read_valid;
  logic                                                        read_ready;
  buf_read_t                                                   read_req;
  logic                                                        read_data_valid;
  logic          [            BEAT_W-1:0]                      read_data;
  logic                                                        retire_valid;
  logic                                                        retire_ready;
  retire_t                                                     retire;
  logic                                                        verdict_valid;
  logic                                                        verdict_ready;
  verdict_msg_t                                                verdict;
  logic                                                        event_valid;
  logic                                                        event_ready;
  event_record_t                                               event_record;
  logic          [                 T-1:0]                      thread_busy;
  bank_t         [                 T-1:0]                      thread_bank;
  bank_t                                                       engine_bank;
  engine_stats_t                                               stats;

  jm_engine #(
      .CFG   (CFG),
      .ENGINE(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .active_bank    (active_bank),
      .programs       (programs),
      .class_start    (class_start),
      .shared_globals (shared_globals),
      .handoff_valid  (handoff_valid),
      .handoff_ready  (handoff_ready),
      .handoff        (handoff),
      .search_valid   (search_valid),
      .search_key     (search_key),
      .search_bank    (search_bank),
      .search_tag     (search_tag),
      .search_hold    (search_hold),
      .result_valid   (result_valid),
      .result_tag     (result_tag),
      .result_hit     (result_hit),
      .result_index   (result_index),
      .result_action  (result_action),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_req       (read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .retire_valid   (retire_valid),
      .retire_ready   (retire_ready),
      .retire         (retire),
      .verdict_valid  (verdict_valid),
      .verdict_ready  (verdict_ready),
      .verdict        (verdict),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_record   (event_record),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .engine_bank    (engine_bank),
      .stats          (stats)
  );

  // ===========================================================================
  // Random numbers
  // ===========================================================================

  // The hand-off driver and the sinks draw from streams of their own. They
  // run at the same clock edge as the stimulus, and the simulators order
  // those processes differently, so one shared stream would make the two
  // simulators' runs differ.
  localparam longint unsigned GAP_SEED = SEED ^ 64'h0000_0000_0000_6A70;
  localparam longint unsigned SINK_SEED = SEED ^ 64'h0000_0000_5349_4E4B;
  localparam longint unsigned BANK_SEED = SEED ^ 64'h0000_0000_4241_4E4B;

  longint unsigned random_state = SEED;
  longint unsigned gap_state = GAP_SEED;
  longint unsigned sink_state = SINK_SEED;
  longint unsigned bank_state = BANK_SEED;

  function automatic longint unsigned xorshift(input longint unsigned state);
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic int unsigned random32();
    random_state = xorshift(random_state);
    return random_state[31:0];
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return random32() % limit;
  endfunction

  function automatic int unsigned gap_below(input int unsigned limit);
    gap_state = xorshift(gap_state);
    return gap_state[31:0] % limit;
  endfunction

  function automatic int unsigned sink_below(input int unsigned limit);
    sink_state = xorshift(sink_state);
    return sink_state[31:0] % limit;
  endfunction

  function automatic int unsigned bank_below(input int unsigned limit);
    bank_state = xorshift(bank_state);
    return bank_state[31:0] % limit;
  endfunction

  // ===========================================================================
  // Program store model
  // ===========================================================================

  // Each bank holds a program of its own; the programming tasks below write
  // the bank named by program_bank.
  logic        [KEY_W-1:0] entry_value         [PROGRAM_BANKS] [ENTRIES];
  logic        [KEY_W-1:0] entry_mask          [PROGRAM_BANKS] [ENTRIES];
  logic                    entry_valid         [PROGRAM_BANKS] [ENTRIES];
  action_t                 entry_action        [PROGRAM_BANKS] [ENTRIES];
  int unsigned             entry_count         [PROGRAM_BANKS];
  bank_t                   program_bank = 1'b0;

  function automatic void clear_program();
    for (int index = 0; index < ENTRIES; index++) begin
      entry_valid[program_bank][index] = 1'b0;
    end
    entry_count[program_bank] = 0;
  endfunction

  function automatic search_key_t key_any();
    return '0;
  endfunction

  // Adds an entry matching channel and state, plus extra fields given by mask
  function automatic void add_entry(input channel_t channel, input state_t state,
                                    input search_key_t extra_value, input search_key_t extra_mask,
                                    input action_t action);
    search_key_t value;
    search_key_t mask;
    int unsigned index;
    value         = extra_value;
    mask          = extra_mask;
    value.channel = channel;
    value.state   = state;
    mask.channel  = '1;
    mask.state    = '1;
    index         = entry_count[program_bank];
    if (index >= ENTRIES) $fatal(1, "FAIL: program of bank %0d too large", program_bank);
    entry_value[program_bank][index]  = value & mask;
    entry_mask[program_bank][index]   = mask;
    entry_valid[program_bank][index]  = 1'b1;
    entry_action[program_bank][index] = action;
    entry_count[program_bank]++;
  endfunction

  function automatic action_t plain(input state_t next_state);
    action_t action;
    action            = '0;
    action.next_state = next_state;
    action.chan_op    = CHAN_STAY;
    action.seek_op    = SEEK_HOLD;
    action.opcode     = OP_NOP;
    return action;
  endfunction

  function automatic logic lookup(input bank_t bank, input search_key_t key,
                                  output int unsigned index);
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (entry_valid[bank][entry]
          && (((key ^ entry_value[bank][entry]) & entry_mask[bank][entry]) == '0)) begin
        index = entry;
        return 1'b1;
      end
    end
    index = 0;
    return 1'b0;
  endfunction

  // Fixed-latency pipeline answering searches from the bank each names. A
  // search is taken only in a cycle without the hold.
  logic        store_valid[STORE_LATENCY];
  thread_t     store_tag  [STORE_LATENCY];
  bank_t       store_bank [STORE_LATENCY];
  logic        store_hit  [STORE_LATENCY];
  int unsigned store_index[STORE_LATENCY];

  always @(posedge clk) begin
    int unsigned index;
    logic        hit;
    for (int stage = STORE_LATENCY - 1; stage > 0; stage--) begin
      store_valid[stage] <= store_valid[stage-1];
      store_tag[stage]   <= store_tag[stage-1];
      store_bank[stage]  <= store_bank[stage-1];
      store_hit[stage]   <= store_hit[stage-1];
      store_index[stage] <= store_index[stage-1];
    end
    hit = lookup(search_bank, search_key, index);
    store_valid[0] <= rst_n && search_valid && !search_hold;
    store_tag[0]   <= search_tag;
    store_bank[0]  <= search_bank;
    store_hit[0]   <= hit;
    store_index[0] <= index;
  end

  assign result_valid = store_valid[STORE_LATENCY-1];
  assign result_tag = store_tag[STORE_LATENCY-1];
  assign result_hit = store_hit[STORE_LATENCY-1];
  assign result_index = ENTRY_W'(store_index[STORE_LATENCY-1]);
  assign result_action = store_hit[STORE_LATENCY-1]
      ? entry_action[store_bank[STORE_LATENCY-1]][store_index[STORE_LATENCY-1]] : '0;

  initial begin
    for (int stage = 0; stage < STORE_LATENCY; stage++) begin
      store_valid[stage] = 1'b0;
    end
  end

  // ===========================================================================
  // Packets
  // ===========================================================================

  typedef struct {
    pkt_t              packet;
    logic              has_flow;
    int unsigned flow;
    line_t             line;
    flow_ctx_t         ctx;
    program_t          program_number;
    flow_index_t       flow_index;
    logic              new_flow;
    logic              transient;
    bank_t             bank;
    logic              bank_free;
  } packet_case_t;

  typedef struct {
    logic [7:0]  bytes[$];
    int unsigned length;
    cell_t       first_cell;
  } packet_data_t;

  packet_case_t        cases                           [          IDS];
  logic          [7:0] packet_bytes                    [          IDS] [$];
  search_key_t         expect_keys                     [          IDS] [$];
  offset_t             expect_offset                   [          IDS] [$];
  event_record_t       expect_events                   [          IDS] [$];
  verdict_msg_t        expect_verdict                  [          IDS];
  retire_t             expect_retire                   [          IDS];
  logic                in_flight                       [          IDS];
  longint              beat_arrival                    [          IDS] [int];

  flow_ctx_t           flow_ctx                        [        FLOWS];
  program_t            flow_program                    [        FLOWS];
  logic                flow_started                    [        FLOWS];
  int unsigned         next_local_id = 0;

  // Bank a packet is modelled in, and packets whose bank is settled only
  // when a thread takes them
  bank_t               packet_bank = 1'b0;
  logic                loose_packets = 1'b0;
  int unsigned         other_program_percent = 0;

  // Context handed with the next packets, in place of the flow's own
  logic                craft_context = 1'b0;
  flow_ctx_t           craft_ctx;
  program_t            craft_program;
  logic                craft_new_flow;
  int unsigned         packets_made = 0;
  int unsigned         packets_done = 0;

  // ===========================================================================
  // Coverage of the reference interpreter
  // ===========================================================================

  int unsigned         cover_opcode                    [           32];
  int unsigned         cover_seek                      [            8];
  int unsigned         cover_source                    [           18];
  int unsigned         cover_reason                    [            8];
  int unsigned         cover_chan                      [            4];
  int unsigned         cover_depth4 = 0;
  int unsigned         cover_call_overflow = 0;
  int unsigned         cover_return_empty = 0;
  int unsigned         cover_flow_resume_frames = 0;
  int unsigned         cover_flow_leave = 0;
  int unsigned         cover_flow_end_inside = 0;
  int unsigned         cover_flow_no_context = 0;
  int unsigned         cover_default = 0;
  int unsigned         cover_write_discarded = 0;
  int unsigned         cover_past_end = 0;
  int unsigned         cover_nonflow_start_event = 0;
  int unsigned         cover_flow_call_active = 0;
  int unsigned         cover_flow_leave_no_context = 0;
  int unsigned         cover_stack_discard = 0;
  int unsigned         cover_search_held_one = 0;
  int unsigned         cover_search_held_several = 0;
  int unsigned         cover_restart_new               [PROGRAM_BANKS];
  int unsigned         cover_new_same_number           [PROGRAM_BANKS];
  int unsigned         cover_restart_program           [PROGRAM_BANKS];
  int unsigned         cover_resume                    [PROGRAM_BANKS];
  int unsigned         cover_null_context              [PROGRAM_BANKS];
  int unsigned         cover_budget_bank               [PROGRAM_BANKS];
  int unsigned         cover_default_bank              [PROGRAM_BANKS];
  int unsigned         cover_event_bank                [PROGRAM_BANKS];

  function automatic int unsigned source_class(input logic [5:0] address);
    if (address < 6'h10) return 0;
    if (address < 6'h20) return 1;
    if (address < 6'h24) return 2;
    if (address < 6'h30) return 3;
    if (address <= 6'h3C) return 4 + (address - 6'h30);
    return 17;
  endfunction

  // ===========================================================================
  // Reference interpreter
  // ===========================================================================

  function automatic logic [63:0] model_window(input int id, input int unsigned offset);
    logic [63:0] data;
    data = '0;
    for (int index = 0; index < 8; index++) begin
      if (offset + index < cases[id].packet.length) begin
        data[63-8*index-:8] = packet_bytes[id][offset+index];
      end
    end
    return data;
  endfunction

  function automatic int unsigned clamp_offset(input longint unsigned value);
    return (value > 16383) ? 16383 : int'(value);
  endfunction

  function automatic void run_model(input int id);
    packet_case_t pc;
    state_t       state;
    channel_t     channel;
    event_t       event_code;
    logic zero, carry, negative, overflow;
    int unsigned offset;
    frame_t      stack       [ 4];
    int unsigned depth;
    logic        flow_active;
    int unsigned flow_base;
    flow_ctx_t   ctx;
    reg_t        flow_reg    [16];
    reg_t        thread_reg  [16];
    reg_t        global_reg  [ 4];
    int unsigned searches;
    logic keep, explicit_verdict, ring_from_hash;
    ring_t       ring;
    int unsigned snap;
    end_reason_e reason;
    search_key_t key;
    int unsigned index;
    action_t     action;
    reg_t a, b, result;
    logic          write;
    int unsigned   length;
    int unsigned   class_index;
    event_record_t record;
    verdict_msg_t  message;
    retire_t       retirement;
    bank_t         bank;
    program_cfg_t  settings;
    class_start_t  start;
    logic          restart;
    logic          resume;

    pc                                = cases[id];
    length                            = pc.packet.length;
    class_index                       = pc.packet.parse.flow_class[9:6];
    bank                              = pc.bank;
    settings                          = programs[bank];
    start                             = class_start[bank][class_index];
    state                             = start.entry.state;
    channel                           = start.entry.channel;
    event_code                        = 4'd1;
    {zero, carry, negative, overflow} = '0;
    offset                            = 0;
    depth                             = 0;
    flow_active                       = 1'b0;
    flow_base                         = 0;

    // A new context, or one left by another program, starts over from the
    // bank's new-flow frame with the timeout it was handed. A null context
    // acts as a new context that is never saved.
    restart                           = pc.new_flow || (pc.program_number != settings.number);
    resume                            = pc.has_flow && !restart;
    ctx                               = pc.ctx;
    if (!resume) begin
      ctx         = '0;
      ctx.timeout = pc.ctx.timeout;
      ctx.state   = start.new_flow.state;
      ctx.channel = start.new_flow.channel;
    end
    if (!pc.has_flow) cover_null_context[bank]++;
    else if (pc.new_flow) begin
      cover_restart_new[bank]++;
      if (pc.program_number == settings.number) cover_new_same_number[bank]++;
    end else if (restart) cover_restart_program[bank]++;
    else cover_resume[bank]++;
    for (int r = 0; r < 16; r++) begin
      flow_reg[r]   = resume ? pc.ctx.regs[r] : '0;
      thread_reg[r] = '0;
    end
    for (int r = 0; r < 4; r++) global_reg[r] = '0;
    searches         = 0;
    keep             = 1'b0;
    explicit_verdict = 1'b0;
    ring_from_hash   = 1'b0;
    ring             = '0;
    snap             = length;
    expect_keys[id].delete();
    expect_offset[id].delete();
    expect_events[id].delete();

    forever begin
      logic        stack_error;
      logic        finish;
      int unsigned new_offset;
      state_t      next_state;
      channel_t    next_channel;

      key = '{
          data: model_window(id, offset),
          state: state,
          channel: channel,
          flow_class: pc.packet.parse.flow_class,
          event_code: event_code,
          flag_zero: zero,
          flag_carry: carry,
          flag_negative: negative,
          flag_overflow: overflow,
          end_of_packet: offset >= length,
          port: pc.packet.id[10:9],
          flow_valid: pc.has_flow
      };
      expect_keys[id].push_back(key);
      expect_offset[id].push_back(offset_t'(offset));
      if (offset >= length) cover_past_end++;
      searches++;
      if (searches > 100000) $fatal(1, "FAIL: interpreter runs away on packet %0d", id);

      if (!lookup(bank, key, index)) begin
        reason = END_NO_MATCH;
        break;
      end
      action = entry_action[bank][index];

      // Operands, values before this result
      begin
        reg_t value[2];
        logic [5:0] address[2];
        address[0] = action.src_a;
        address[1] = action.src_b;
        for (int side = 0; side < 2; side++) begin
          logic [5:0] s;
          s = address[side];
          cover_source[source_class(s)]++;
          if (s < 6'h10) value[side] = flow_reg[s];
          else if (s < 6'h20) value[side] = thread_reg[s-6'h10];
          else if (s < 6'h24) value[side] = global_reg[s-6'h20];
          else if (s < 6'h30) value[side] = shared_globals[s-6'h24];
          else begin
            case (s)
              6'h30:   value[side] = {{8{action.immediate[23]}}, action.immediate};
              6'h31:   value[side] = key.data[63:32];
              6'h32:   value[side] = key.data[31:0];
              6'h33:   value[side] = length;
              6'h34:   value[side] = offset;
              6'h35:   value[side] = pc.packet.parse.l3_offset;
              6'h36:   value[side] = pc.packet.parse.l4_offset;
              6'h37:   value[side] = pc.packet.parse.payload_offset;
              6'h38:   value[side] = pc.packet.id[10:9];
              6'h39:   value[side] = pc.packet.arrival_time[31:0];
              6'h3A:   value[side] = pc.packet.arrival_time[63:32];
              6'h3B:   value[side] = pc.packet.parse.flow_class;
              6'h3C:   value[side] = searches;
              default: value[side] = 0;
            endcase
          end
        end
        a = value[0];
        b = value[1];
      end
      cover_opcode[action.opcode]++;

      // Stack check, before anything of the result is applied
      stack_error = 1'b0;
      if (action.chan_op == CHAN_CALL) begin
        if (action.next_channel == 12'hFFF) begin
          if (flow_active) cover_flow_call_active++;
          stack_error = flow_active || (depth + 1 + ctx.depth > 4);
        end else begin
          stack_error = (depth == 4);
        end
        if (stack_error) cover_call_overflow++;
      end else if (action.chan_op == CHAN_RETURN) begin
        stack_error = (depth == 0);
        if (stack_error) cover_return_empty++;
      end
      if (stack_error) begin
        if ((action.opcode != OP_NOP) || (action.seek_op != SEEK_HOLD)) cover_stack_discard++;
        reason = END_STACK;
        break;
      end

      // ALU
      write = 1'b0;
      case (action.opcode)
        OP_ADD: begin
          longint unsigned wide;
          wide     = longint'(a) + longint'(b);
          result   = wide[31:0];
          carry    = wide[32];
          overflow = (a[31] == b[31]) && (result[31] != a[31]);
          write    = 1'b1;
        end
        OP_SUB, OP_CMP: begin
          result   = a - b;
          carry    = (a >= b);
          overflow = (a[31] != b[31]) && (result[31] != a[31]);
          write    = (action.opcode == OP_SUB);
        end
        OP_AND, OP_TST: begin
          result = a & b;
          write  = (action.opcode == OP_AND);
        end
        OP_OR: begin
          result = a | b;
          write  = 1'b1;
        end
        OP_XOR: begin
          result = a ^ b;
          write  = 1'b1;
        end
        OP_SHL: begin
          result = a << b[4:0];
          write  = 1'b1;
        end
        OP_SHR: begin
          result = a >> b[4:0];
          write  = 1'b1;
        end
        OP_MOV: begin
          result = a;
          write  = 1'b1;
        end
        default: result = 0;
      endcase
      if (action.opcode inside {OP_ADD, OP_SUB, OP_CMP, OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR,
                                OP_MOV, OP_TST}) begin
        zero     = (result == 0);
        negative = result[31];
        if (!(action.opcode inside {OP_ADD, OP_SUB, OP_CMP})) begin
          carry    = 1'b0;
          overflow = 1'b0;
        end
      end
      if (write) begin
        if (action.dest < 6'h10) begin
          if (pc.has_flow) flow_reg[action.dest] = result;
          else cover_write_discarded++;
        end else if (action.dest < 6'h20) begin
          thread_reg[action.dest-6'h10] = result;
        end else if (action.dest < 6'h24) begin
          global_reg[action.dest-6'h20] = result;
        end
      end

      // Actions
      case (action.opcode)
        OP_KEEP: begin
          keep = 1'b1;
          explicit_verdict = 1'b1;
          ring_from_hash = action.immediate[4];
          ring = action.immediate[4] ? pc.packet.parse.sym_hash[3:0] : action.immediate[3:0];
        end
        OP_DROP: begin
          keep             = 1'b0;
          explicit_verdict = 1'b1;
        end
        OP_SNAP: begin
          if (length < 64) snap = length;
          else if (a < 64) snap = 64;
          else if (a > length) snap = length;
          else snap = a;
        end
        OP_EVENT: begin
          record                = '0;
          record.arrival_time   = pc.packet.arrival_time;
          record.flow_index     = pc.has_flow ? 32'(pc.flow_index) : '1;
          record.value          = a;
          record.state          = state;
          record.channel        = channel;
          record.event_code     = event_code;
          record.packet         = pc.packet.id;
          record.port           = pc.packet.id[10:9];
          record.seq            = pc.packet.seq;
          record.program_number = settings.number;
          record.bank           = bank;
          expect_events[id].push_back(record);
          cover_event_bank[bank]++;
        end
        OP_TIMEOUT: begin
          int unsigned shift;
          shift = (action.immediate[4:0] > 16) ? 16 : action.immediate[4:0];
          ctx.timeout = 48'(64'(a) << shift);
        end
        default: ;
      endcase
      finish = (action.opcode == OP_FINISH);

      // Seek
      cover_seek[action.seek_op]++;
      case (action.seek_op)
        SEEK_HOLD: new_offset = offset;
        SEEK_FORWARD: new_offset = clamp_offset(offset + action.seek_amount);
        SEEK_ABSOLUTE: new_offset = action.seek_amount;
        SEEK_L3: new_offset = clamp_offset(pc.packet.parse.l3_offset + action.seek_amount);
        SEEK_L4: new_offset = clamp_offset(pc.packet.parse.l4_offset + action.seek_amount);
        SEEK_PAYLOAD:
        new_offset = clamp_offset(pc.packet.parse.payload_offset + action.seek_amount);
        SEEK_REGISTER: new_offset = clamp_offset(a[13:0] + action.seek_amount);
        default: new_offset = length;
      endcase
      offset = new_offset;

      // Channel, state, event and stack
      cover_chan[action.chan_op]++;
      next_state   = action.next_state;
      next_channel = channel;
      case (action.chan_op)
        CHAN_GOTO: next_channel = action.next_channel;
        CHAN_CALL: begin
          stack[depth] = '{channel: channel, state: action.next_state};
          depth++;
          if (action.next_channel == 12'hFFF) begin
            if (!pc.has_flow) cover_flow_no_context++;
            flow_base   = depth;
            flow_active = 1'b1;
            for (int f = 0; f < ctx.depth; f++) begin
              stack[depth] = ctx.frames[f];
              depth++;
            end
            if (ctx.depth > 0) cover_flow_resume_frames++;
            next_channel = ctx.channel;
            next_state   = ctx.state;
          end else begin
            next_channel = action.next_channel;
            next_state   = 0;
          end
          if (depth == 4) cover_depth4++;
        end
        CHAN_RETURN: begin
          if (flow_active && (depth == flow_base)) begin
            ctx.channel = channel;
            ctx.state   = action.next_state;
            ctx.depth   = 0;
            ctx.frames  = '0;
            flow_active = 1'b0;
            cover_flow_leave++;
            if (!pc.has_flow) cover_flow_leave_no_context++;
          end
          depth--;
          next_channel = stack[depth].channel;
          next_state   = stack[depth].state;
        end
        default:   ;
      endcase
      state      = next_state;
      channel    = next_channel;
      event_code = action.next_event;

      if (finish) begin
        reason = END_FINISH;
        break;
      end
      if ((settings.search_budget != 0) && (searches >= settings.search_budget)) begin
        reason = END_BUDGET;
        break;
      end
    end

    cover_reason[reason]++;
    if (reason == END_BUDGET) cover_budget_bank[bank]++;


    // Context at the end
    if (flow_active) begin
      ctx.state   = state;
      ctx.channel = channel;
      ctx.depth   = 2'(depth - flow_base);
      ctx.frames  = '0;
      for (int f = 0; f < depth - flow_base; f++) begin
        ctx.frames[f] = stack[flow_base+f];
      end
      cover_flow_end_inside++;
    end
    for (int r = 0; r < 16; r++) ctx.regs[r] = flow_reg[r];

    message                          = '0;
    message.packet                   = pc.packet;
    message.verdict.reason           = reason;
    message.verdict.explicit_verdict = (reason == END_STACK) ? 1'b0 : explicit_verdict;
    if (reason == END_STACK) message.verdict.keep = 1'b0;
    else if (explicit_verdict) message.verdict.keep = keep;
    else message.verdict.keep = settings.default_keep;
    if (!explicit_verdict && (reason != END_STACK)) begin
      cover_default++;
      cover_default_bank[bank]++;
    end
    if (message.verdict.keep) begin
      message.verdict.ring_from_hash = ring_from_hash;
      message.verdict.ring           = ring;
    end
    message.verdict.snap_length = len_t'(snap);
    message.flow_index          = pc.flow_index;
    message.new_flow            = pc.new_flow;
    message.transient           = pc.transient;
    message.bank                = bank;
    for (int g = 0; g < 4; g++) message.globals[g] = global_reg[g];
    expect_verdict[id]        = message;

    retirement                = '0;
    retirement.has_flow       = pc.has_flow;
    retirement.line           = pc.line;
    retirement.last_seen      = pc.packet.arrival_time;
    retirement.program_number = settings.number;
    retirement.ctx            = ctx;
    expect_retire[id]         = retirement;

    if (pc.has_flow && !pc.bank_free) begin
      flow_ctx[pc.flow]     = ctx;
      flow_program[pc.flow] = settings.number;
    end
  endfunction

  // ===========================================================================
  // Packet generation
  // ===========================================================================

  function automatic int make_packet(input int unsigned class_index, input int unsigned length,
                                     input int flow, input int unsigned port);
    int          id;
    pkt_t        packet;
    logic [11:0] flow_class;
    id = {port[1:0], 9'(next_local_id)};
    next_local_id++;
    if (in_flight[id]) begin
      $fatal(1, "FAIL: packet ID %0d reused while in flight", id);
    end

    flow_class                  = 12'(below(4096));
    flow_class[9:6]             = 4'(class_index);
    packet                      = '0;
    packet.id                   = pkt_id_t'(id);
    packet.seq                  = seq_t'(random32());
    packet.length               = len_t'(length);
    packet.first_cell           = cell_t'(random32());
    packet.cell_count           = 6'((length + CELL_BYTES - 1) / CELL_BYTES);
    packet.mac_time             = {random32(), random32()};
    packet.arrival_time         = {random32(), random32()};
    packet.parse.flow_valid     = (flow >= 0);
    packet.parse.flow_class     = flow_class;
    packet.parse.l3_offset      = 8'(14 + 4 * below(3));
    packet.parse.l4_offset      = packet.parse.l3_offset + 8'(20 + 4 * below(11));
    packet.parse.payload_offset = packet.parse.l4_offset + 8'(below(61));
    packet.parse.table_hash     = random32();
    packet.parse.sym_hash       = random32();

    cases[id].packet            = packet;
    cases[id].has_flow          = (flow >= 0);
    cases[id].flow              = (flow >= 0) ? flow : 0;
    cases[id].line              = line_t'(random32());
    cases[id].flow_index        = flow_index_t'(random32());
    cases[id].new_flow          = 1'b0;
    cases[id].transient         = 1'(below(2));
    cases[id].bank              = packet_bank;
    cases[id].bank_free         = loose_packets;
    cases[id].program_number    = program_t'(random32());
    if ((flow >= 0) && craft_context) begin
      cases[id].ctx            = craft_ctx;
      cases[id].program_number = craft_program;
      cases[id].new_flow       = craft_new_flow;
    end else if ((flow >= 0) && loose_packets) begin
      // A context of its own, not carried to later packets
      cases[id].ctx = '0;
      cases[id].ctx.timeout = 48'(random32());
      case (below(
          4
      ))
        0: begin
          cases[id].new_flow       = 1'b1;
          cases[id].program_number = '0;
        end
        1: cases[id].program_number = programs[0].number;
        2: cases[id].program_number = programs[1].number;
        default: ;
      endcase
      if (!cases[id].new_flow) begin
        cases[id].ctx.state   = 12'(below(8));
        cases[id].ctx.channel = CH_RANDOM + 12'(below(4));
        cases[id].ctx.depth   = 2'(below(4));
        for (int f = 0; f < SAVED_FRAMES; f++) begin
          cases[id].ctx.frames[f] = '{channel: CH_RANDOM + 12'(below(4)), state: 12'(below(8))};
        end
        for (int r = 0; r < 16; r++) cases[id].ctx.regs[r] = random32();
      end
    end else if (flow >= 0) begin
      // The flow cache hands a new context with state, channel, stack and
      // registers zero and program 0
      if (!flow_started[flow]) begin
        flow_ctx[flow]         = '0;
        flow_ctx[flow].timeout = 48'(random32());
        flow_program[flow]     = '0;
        flow_started[flow]     = 1'b1;
        cases[id].new_flow     = 1'b1;
      end
      cases[id].ctx            = flow_ctx[flow];
      cases[id].program_number = flow_program[flow];

      // A record last written under another program
      if (!cases[id].new_flow && (below(100) < other_program_percent)) begin
        cases[id].program_number = flow_program[flow] + program_t'(1 + below(15));
      end
    end else begin
      // Packets without a flow carry a context the engine must ignore
      cases[id].ctx = '0;
      cases[id].ctx.state = 12'(random32());
      for (int r = 0; r < 16; r++) cases[id].ctx.regs[r] = random32();
    end

    packet_bytes[id].delete();
    for (int index = 0; index < length; index++) begin
      packet_bytes[id].push_back(8'(random32()));
    end
    beat_arrival[id].delete();
    if (!loose_packets) run_model(id);
    in_flight[id] = 1'b1;
    packets_made++;
    return id;
  endfunction

  // ===========================================================================
  // Active bank and the engine's copy
  // ===========================================================================

  // The active bank is either held at bank_select or, in flip mode, flipped
  // at random. The engine's bank is the active bank of the cycle before.
  bank_t       bank_select = 1'b0;
  int unsigned flip_percent = 0;
  bank_t       model_engine_bank;
  int unsigned flip_takes = 0;
  int unsigned flips_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
    end else if (flip_percent != 0) begin
      if (bank_below(100) < flip_percent) active_bank <= !active_bank;
    end else begin
      active_bank <= bank_select;
    end
  end

  always @(posedge clk) begin
    model_engine_bank <= rst_n ? active_bank : 1'b0;
    if (rst_n && (engine_bank !== model_engine_bank)) begin
      $fatal(1, "FAIL: engine bank %0d, the active bank of the cycle before was %0d", engine_bank,
             model_engine_bank);
    end
    if (rst_n && (active_bank != model_engine_bank)) flips_seen++;
  end

  // ===========================================================================
  // Hand-off driver
  // ===========================================================================

  int unsigned mode_gaps = 0;
  int unsigned ready_percent = 100;
  int unsigned event_percent = 100;
  int unsigned hold_percent = 0;
  int unsigned hold_left = 0;
  int unsigned read_stall_percent = 0;
  int unsigned read_stall_left = 0;
  int          last_issue_id          [T];
  int          pending_ids            [$];
  int          start_queue            [$];
  int          thread_packet          [T];
  int          handoff_gap = 0;

  function automatic handoff_t build_handoff(input int id);
    handoff_t value;
    value                     = '0;
    value.packet              = cases[id].packet;
    value.has_flow            = cases[id].has_flow;
    value.line                = cases[id].line;
    value.flow.ctx            = cases[id].ctx;
    value.flow.program_number = cases[id].program_number;
    value.flow.flow_index     = cases[id].flow_index;
    value.flow.new_flow       = cases[id].new_flow;
    value.flow.transient      = cases[id].transient;
    return value;
  endfunction

  int current_id;

  always @(posedge clk) begin
    logic take;
    if (!rst_n) begin
      handoff_valid <= 1'b0;
      handoff       <= '0;
    end else begin
      take = handoff_valid && handoff_ready;
      if (take) begin
        // The thread takes the engine's bank of this cycle. A packet made
        // for either bank is modelled now, before its first search.
        if (cases[current_id].bank_free) begin
          cases[current_id].bank = model_engine_bank;
          run_model(current_id);
        end else if (cases[current_id].bank != model_engine_bank) begin
          $fatal(1, "FAIL: test set-up, packet %0d made for bank %0d offered in bank %0d",
                 current_id, cases[current_id].bank, model_engine_bank);
        end
        if (active_bank != model_engine_bank) flip_takes++;
        start_queue.push_back(current_id);
      end
      if (take || !handoff_valid) begin
        if ((pending_ids.size() != 0) && (handoff_gap == 0)) begin
          current_id = pending_ids.pop_front();
          handoff       <= build_handoff(current_id);
          handoff_valid <= 1'b1;
          handoff_gap   <= (mode_gaps != 0) ? gap_below(3) : 0;
        end else begin
          handoff_valid <= 1'b0;
          if (handoff_gap != 0) handoff_gap <= handoff_gap - 1;
        end
      end
    end
  end

  // ===========================================================================
  // Thread start and bank
  // ===========================================================================

  logic  [T-1:0] busy_before;
  bank_t [T-1:0] thread_bank_before;
  logic          taken_before;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [T-1:0] rising;

      // A thread whose busy bit rises took the oldest accepted packet, in
      // the cycle before, with the engine's bank of that cycle
      rising = thread_busy & ~busy_before;
      if ($countones(rising) > 1) $fatal(1, "FAIL: two threads started in one cycle");
      if ((rising != '0) != taken_before) begin
        $fatal(1, "FAIL: busy bits %b rose, hand-off taken in the cycle before %0d", rising,
               taken_before);
      end
      for (int thread = 0; thread < T; thread++) begin
        if (rising[thread]) begin
          if (start_queue.size() == 0)
            $fatal(1, "FAIL: thread %0d busy without a hand-off", thread);
          thread_packet[thread] = start_queue.pop_front();
          last_issue_id[thread] = -1;
          if (thread_bank[thread] !== cases[thread_packet[thread]].bank) begin
            $fatal(1, "FAIL: thread %0d took packet %0d in bank %0d, shows bank %0d", thread,
                   thread_packet[thread], cases[thread_packet[thread]].bank, thread_bank[thread]);
          end
        end else if (thread_busy[thread] && (thread_bank[thread] !== thread_bank_before[thread])) begin
          $fatal(1, "FAIL: thread %0d changed bank while busy with packet %0d", thread,
                 thread_packet[thread]);
        end
      end
      busy_before        <= thread_busy;
      thread_bank_before <= thread_bank;
      taken_before       <= handoff_valid && handoff_ready;
    end else begin
      busy_before  <= '0;
      taken_before <= 1'b0;
    end
  end

  // ===========================================================================
  // Sinks, hold and packet buffer
  // ===========================================================================


  always @(posedge clk) begin
    retire_ready  <= (sink_below(100) < ready_percent);
    verdict_ready <= (sink_below(100) < ready_percent);
    event_ready   <= (sink_below(100) < event_percent);
    read_ready    <= (read_stall_left == 0) && (sink_below(100) < ready_percent);
    if (read_stall_left != 0) begin
      read_stall_left <= read_stall_left - 1;
    end else if (sink_below(1000) < read_stall_percent) begin
      read_stall_left <= 1 + sink_below(16);
    end
    if (hold_left != 0) begin
      hold_left <= hold_left - 1;
    end else if (sink_below(1000) < hold_percent) begin
      hold_left <= 1 + sink_below(5);
    end
  end

  assign search_hold = (hold_left != 0);

  // A search offered under the hold is held, unchanged, until it is taken
  logic        search_waiting = 1'b0;
  search_key_t search_waiting_key;
  bank_t       search_waiting_bank;
  thread_t     search_waiting_tag;
  int unsigned search_waiting_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && search_waiting && (search_valid !== 1'b1)) begin
      $fatal(1, "FAIL: search of thread %0d withdrawn under the hold before it was taken",
             search_waiting_tag);
    end
    if (rst_n && search_waiting && ((search_key !== search_waiting_key)
        || (search_bank !== search_waiting_bank) || (search_tag !== search_waiting_tag))) begin
      $fatal(1, "FAIL: search of thread %0d changed under the hold before it was taken",
             search_waiting_tag);
    end
    if (rst_n && search_valid && !search_hold && search_waiting) begin
      if (search_waiting_cycles == 1) cover_search_held_one++;
      else cover_search_held_several++;
    end
    search_waiting <= rst_n && search_valid && search_hold;
    search_waiting_key <= search_key;
    search_waiting_bank <= search_bank;
    search_waiting_tag <= search_tag;
    search_waiting_cycles <= (rst_n && search_valid && search_hold) ? search_waiting_cycles + 1 : 0;
  end

  typedef struct {
    longint            due;
    logic [BEAT_W-1:0] data;
    int                id;
    int                beat;
  } buffer_response_t;

  buffer_response_t buffer_queue        [$];

  // A read request once offered is held, unchanged, until it is taken
  logic             read_waiting = 1'b0;
  buf_read_t        read_waiting_req;
  int unsigned      read_waits = 0;

  always @(posedge clk) begin
    if (rst_n && read_waiting && !read_valid) begin
      $fatal(1, "FAIL: read request of packet %0d beat %0d withdrawn before it was taken",
             read_waiting_req.id, read_waiting_req.beat);
    end
    if (rst_n && read_waiting && (read_req != read_waiting_req)) begin
      $fatal(1, "FAIL: read request changed from packet %0d beat %0d before it was taken",
             read_waiting_req.id, read_waiting_req.beat);
    end
    read_waiting     <= rst_n && read_valid && !read_ready;
    read_waiting_req <= read_req;
    if (rst_n && read_valid && !read_ready) read_waits++;
  end

  // Extra latency of the beats of one parity past the first cell. Responses
  // stay in order, so a late beat also holds back those behind it.
  int unsigned late_extra = 0;
  logic        late_parity = 1'b1;

  always @(posedge clk) begin
    read_data_valid <= 1'b0;
    if (rst_n && read_valid && read_ready) begin
      buffer_response_t response;
      int id;
      id = read_req.id;
      if (!in_flight[id]) $fatal(1, "FAIL: read for packet %0d not in flight", id);
      if (read_req.first_cell != cases[id].packet.first_cell) begin
        $fatal(1, "FAIL: read for packet %0d with wrong first cell", id);
      end
      if (read_req.beat * BEAT_BYTES >= cases[id].packet.length) begin
        $fatal(1, "FAIL: read of beat %0d past the end of packet %0d (length %0d)", read_req.beat,
               id, cases[id].packet.length);
      end
      response.due = cycle + BUFFER_LATENCY;
      if ((late_extra != 0) && (read_req.beat >= BEATS_PER_CELL)
          && (read_req.beat[0] == late_parity)) begin
        response.due += late_extra;
      end
      response.id   = id;
      response.beat = read_req.beat;
      for (int lane = 0; lane < BEAT_BYTES; lane++) begin
        int position;
        position = read_req.beat * BEAT_BYTES + lane;
        response.data[8*lane+:8] = (position < cases[id].packet.length)
                                   ? packet_bytes[id][position] : 8'hA5;
      end
      buffer_queue.push_back(response);
    end
    if ((buffer_queue.size() != 0) && (buffer_queue[0].due <= cycle)) begin
      buffer_response_t response;
      response = buffer_queue.pop_front();
      read_data_valid <= 1'b1;
      read_data       <= response.data;
      beat_arrival[response.id][response.beat] = cycle;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================

  int unsigned searches_seen = 0;
  int unsigned events_seen = 0;
  int unsigned event_stalls = 0;
  int unsigned far_reads = 0;
  longint      last_issue           [            T];
  longint      last_result          [            T];
  int unsigned loop_cell_max = 0;
  int unsigned loop_far_max = 0;
  int unsigned loop_cell_count = 0;
  int unsigned loop_far_count = 0;
  int unsigned loop_busy_max = 0;
  int unsigned loop_mixed_max = 0;
  int unsigned loop_mixed_count = 0;
  int unsigned loop_bank_max        [PROGRAM_BANKS];
  int unsigned loop_bank_count      [PROGRAM_BANKS];
  int unsigned loop_mixed_bank_max  [PROGRAM_BANKS];
  int unsigned loop_mixed_bank_count[PROGRAM_BANKS];
  int unsigned searches_bank        [PROGRAM_BANKS];
  logic        measure_loops = 1'b0;
  logic        measure_mixed = 1'b0;
  int          verdict_order        [            $];
  retire_t     retire_order         [            $];
  int unsigned stats_finished = 0;
  int unsigned stats_kept = 0;
  int unsigned stats_events = 0;
  int unsigned verdicts_kept = 0;

  function automatic logic needs_far(input int id, input int unsigned offset, input longint since);
    int unsigned beats [2];
    int          count;
    beats[0] = offset / BEAT_BYTES;
    beats[1] = beats[0] + 1;
    count = ((offset % BEAT_BYTES) > BEAT_BYTES - 8) ? 2 : 1;
    for (int half = 0; half < count; half++) begin
      if ((beats[half] >= BEATS_PER_CELL) && beat_arrival[id].exists(
              beats[half]
          ) && (beat_arrival[id][beats[half]] > since)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Searches against the interpreter's keys, once each when taken
      if (search_valid && !search_hold) begin
        int          id;
        int unsigned tag;
        search_key_t expected;
        offset_t     offset;
        tag = search_tag;
        id  = thread_packet[tag];
        if (expect_keys[id].size() == 0) begin
          $fatal(1, "FAIL: packet %0d searched more often than the interpreter", id);
        end
        expected = expect_keys[id].pop_front();
        offset   = expect_offset[id].pop_front();
        if (search_key !== expected) begin
          $fatal(1, "FAIL: packet %0d key %h, expected %h (offset %0d)", id, search_key, expected,
                 offset);
        end
        if (search_bank !== cases[id].bank) begin
          $fatal(1, "FAIL: packet %0d of bank %0d searched bank %0d", id, cases[id].bank,
                 search_bank);
        end
        searches_seen++;
        searches_bank[search_bank]++;
        if (last_issue_id[tag] == id) begin
          int unsigned interval;
          interval = cycle - last_issue[tag];
          if (interval > loop_busy_max) loop_busy_max = interval;
          if (measure_loops) begin
            if (needs_far(id, offset, last_issue[tag])) begin
              loop_far_count++;
              if (interval > loop_far_max) loop_far_max = interval;
            end else begin
              loop_cell_count++;
              if (interval > loop_cell_max) loop_cell_max = interval;
              loop_bank_count[search_bank]++;
              if (interval > loop_bank_max[search_bank]) loop_bank_max[search_bank] = interval;
              if (interval > LOOP_LIMIT) begin
                $fatal(1, "FAIL: in-cell loop of %0d cycles at offset %0d of packet %0d", interval,
                       offset, id);
              end
            end
          end
          if (measure_mixed && !needs_far(id, offset, last_issue[tag])) begin
            loop_mixed_count++;
            if (interval > loop_mixed_max) loop_mixed_max = interval;
            loop_mixed_bank_count[search_bank]++;
            if (interval > loop_mixed_bank_max[search_bank]) begin
              loop_mixed_bank_max[search_bank] = interval;
            end
            if (interval > LOOP_LIMIT) begin
              $fatal(1, "FAIL: near loop of %0d cycles among far reads at offset %0d of packet %0d",
                     interval, offset, id);
            end
          end
        end
        last_issue[tag]    = cycle;
        last_issue_id[tag] = id;
      end

      // Event records
      if (event_valid && !event_ready) event_stalls++;
      if (event_valid && event_ready) begin
        int            id;
        event_record_t expected;
        id = event_record.packet;
        if (expect_events[id].size() == 0) $fatal(1, "FAIL: unexpected event for packet %0d", id);
        expected = expect_events[id].pop_front();
        if (event_record !== expected) begin
          $fatal(1, "FAIL: packet %0d event %h, expected %h", id, event_record, expected);
        end
        // Records of packets without a flow, with the start-of-packet event
        if (!cases[id].has_flow && (event_record.flow_index == '1)
            && (event_record.event_code == 4'd1)) begin
          cover_nonflow_start_event++;
        end
        events_seen++;
      end

      // Verdicts and retirements pair up in order
      if (verdict_valid && verdict_ready) begin
        int id;
        id = verdict.packet.id;
        if (!in_flight[id]) $fatal(1, "FAIL: verdict for packet %0d not in flight", id);
        if (expect_keys[id].size() != 0) begin
          $fatal(1, "FAIL: packet %0d ended with %0d searches missing", id, expect_keys[id].size());
        end
        if (expect_events[id].size() != 0) begin
          $fatal(1, "FAIL: packet %0d ended with %0d events missing", id, expect_events[id].size());
        end
        if (verdict !== expect_verdict[id]) begin
          $fatal(1, "FAIL: packet %0d verdict\n  got      %p\n  expected %p", id, verdict,
                 expect_verdict[id]);
        end
        if (verdict.verdict.keep) verdicts_kept++;
        verdict_order.push_back(id);
      end
      if (retire_valid && retire_ready) begin
        retire_order.push_back(retire);
      end
      while ((verdict_order.size() != 0) && (retire_order.size() != 0)) begin
        int      id;
        retire_t got;
        retire_t expected;
        id       = verdict_order.pop_front();
        got      = retire_order.pop_front();
        expected = expect_retire[id];
        if (!expected.has_flow) begin
          got.ctx                 = '0;
          got.program_number      = '0;
          expected.ctx            = '0;
          expected.program_number = '0;
        end
        if (got !== expected) begin
          $fatal(1, "FAIL: packet %0d retirement\n  got      %p\n  expected %p", id, got, expected);
        end
        in_flight[id] = 1'b0;
        packets_done++;
      end
      if (stats.finished) stats_finished++;
      if (stats.kept) stats_kept++;
      if (stats.event_record) stats_events++;
    end
  end

  // ===========================================================================
  // Searches of both banks
  // ===========================================================================

  // Runs of back-to-back search cycles, and those of them that carry
  // searches of both banks, with the bank changing from one cycle to the next
  int unsigned search_run = 0;
  logic [PROGRAM_BANKS-1:0] search_run_banks = '0;
  int unsigned mixed_run_max = 0;
  int unsigned bank_switches = 0;
  int unsigned mixed_busy_cycles = 0;
  logic search_before = 1'b0;
  bank_t search_bank_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [PROGRAM_BANKS-1:0] busy_banks;
      busy_banks = '0;
      for (int thread = 0; thread < T; thread++) begin
        if (thread_busy[thread]) busy_banks[thread_bank[thread]] = 1'b1;
      end
      if (busy_banks == '1) mixed_busy_cycles++;
      if (search_valid && !search_hold) begin
        search_run++;
        search_run_banks[search_bank] = 1'b1;
        if (search_before && (search_bank != search_bank_before)) bank_switches++;
        if ((search_run_banks == '1) && (search_run > mixed_run_max)) mixed_run_max = search_run;
      end else begin
        search_run       = 0;
        search_run_banks = '0;
      end
      search_before      <= search_valid && !search_hold;
      search_bank_before <= search_bank;
    end else begin
      search_run       = 0;
      search_run_banks = '0;
      search_before <= 1'b0;
    end
  end

  // ===========================================================================
  // Window hazard coverage and hang check
  // ===========================================================================

  // A read response that lands in the cycle its thread seeks to a window
  // needing that beat must be merged into the new window. The count shows
  // that the directed phase reached this case. It is read inside the window,
  // so a netlist run (JM_NETLIST) leaves the count to the RTL run.
  int unsigned same_cycle_merges = 0;
  longint      last_progress         [T];

  always @(posedge clk) begin
    if (rst_n) begin
`ifndef JM_NETLIST
      if (dut.u_window.response_valid_q && dut.u_window.seek_valid
          && (dut.u_window.response_tag_q.thread == dut.u_window.seek_thread)
          && (dut.u_window.response_hit != '0)) begin
        same_cycle_merges++;
      end
`endif
      for (int thread = 0; thread < T; thread++) begin
        if (!thread_busy[thread]
            || (search_valid && !search_hold && (search_tag == thread_t'(thread)))) begin
          last_progress[thread] = cycle;
        end else if (cycle - last_progress[thread] > HANG_LIMIT) begin
          $fatal(1, "FAIL: thread %0d made no progress for %0d cycles on packet %0d", thread,
                 HANG_LIMIT, thread_packet[thread]);
        end
      end
    end else begin
      for (int thread = 0; thread < T; thread++) last_progress[thread] = cycle;
    end
  end

  // ===========================================================================
  // Issue order
  // ===========================================================================

  // A thread whose window was refilled without a read is issued ahead of the
  // waiting threads, until PASS_LIMIT such issues in a row have passed over
  // a waiting thread. The next issue then goes to a waiting thread, so a
  // thread that waits alone is passed over at most PASS_LIMIT times. The
  // ready and fresh threads are read at the issue stage's inputs, which a
  // netlist run (JM_NETLIST) does not have, so the check runs on RTL only.
  int unsigned passed_run = 0;
  int unsigned pass_limit_reached = 0;
  int unsigned passed_alone[T];
  int unsigned passed_alone_max = 0;

`ifndef JM_NETLIST
  always @(posedge clk) begin
    if (!rst_n) begin
      passed_run = 0;
      for (int t = 0; t < T; t++) passed_alone[t] = 0;
    end else if (dut.u_issue.issue_valid) begin
      logic [T-1:0] fresh_ready;
      logic [T-1:0] waiting;
      int unsigned thread;
      fresh_ready = dut.u_issue.ready & dut.u_issue.fresh;
      waiting     = dut.u_issue.ready & ~dut.u_issue.fresh;
      thread      = dut.u_issue.issue_thread;
      if ((passed_run == PASS_LIMIT) && (waiting != '0)) begin
        pass_limit_reached++;
        if (!waiting[thread]) begin
          $fatal(1,
                 "FAIL: thread %0d issued after %0d fresh issues in a row while threads %b waited",
                 thread, PASS_LIMIT, waiting);
        end
      end else if ((fresh_ready != '0) && !fresh_ready[thread]) begin
        $fatal(1, "FAIL: thread %0d issued ahead of fresh thread %b", thread, fresh_ready);
      end
      if (fresh_ready[thread] && (waiting != '0)) begin
        passed_run++;
      end else begin
        passed_run = 0;
      end
      for (int t = 0; t < T; t++) begin
        if ((waiting == (T'(1) << t)) && (thread != t)) begin
          passed_alone[t]++;
          if (passed_alone[t] > passed_alone_max) passed_alone_max = passed_alone[t];
          if (passed_alone[t] > PASS_LIMIT) begin
            $fatal(1, "FAIL: thread %0d waited alone through %0d issues", t, passed_alone[t]);
          end
        end else begin
          passed_alone[t] = 0;
        end
      end
    end
  end
`endif

  // ===========================================================================
  // Programs
  // ===========================================================================

  // A flow layer split over packets while a called layer is active
  task automatic program_nested_flow();
    action_t     action;
    search_key_t value;
    search_key_t mask;

    // Entry: count the packet, then enter the flow layer and return to state 5
    action              = plain(5);
    action.chan_op      = CHAN_CALL;
    action.next_channel = FLOW_CHANNEL;
    action.next_event   = 4'd2;
    action.opcode       = OP_EVENT;
    action.src_a        = SRC_SEARCHES;
    add_entry(CH_ENTRY, 0, key_any(), key_any(), action);

    // Layer A, state 0: call B, to come back at A7
    action              = plain(7);
    action.chan_op      = CHAN_CALL;
    action.next_channel = CH_LAYER_B;
    action.next_event   = 4'd3;
    add_entry(CH_LAYER_A, 0, key_any(), key_any(), action);

    // Layer B, state 0: count in F0
    action = plain(1);
    action.opcode = OP_ADD;
    action.dest = 6'h00;
    action.src_a = 6'h00;
    action.src_b = SRC_IMMEDIATE;
    action.immediate = 24'd1;
    action.seek_op = SEEK_L4;
    action.seek_amount = 14'd2;
    add_entry(CH_LAYER_B, 0, key_any(), key_any(), action);

    // B1: compare F0 with 1
    action = plain(2);
    action.opcode = OP_CMP;
    action.src_a = 6'h00;
    action.src_b = SRC_IMMEDIATE;
    action.immediate = 24'd1;
    add_entry(CH_LAYER_B, 1, key_any(), key_any(), action);

    // B2 on the first packet: end inside B at state 3
    value = '0;
    mask = '0;
    value.flag_zero = 1'b1;
    mask.flag_zero = 1'b1;
    action = plain(3);
    action.opcode = OP_FINISH;
    add_entry(CH_LAYER_B, 2, value, mask, action);

    // B3 on the next packet: return to A7
    action = plain(0);
    action.chan_op    = CHAN_RETURN;
    action.next_event = 4'd4;
    add_entry(CH_LAYER_B, 3, key_any(), key_any(), action);

    // A7: keep to ring 5 and leave the flow layer, resuming later at A9
    action = plain(9);
    action.chan_op   = CHAN_RETURN;
    action.opcode    = OP_KEEP;
    action.immediate = 24'd5;
    add_entry(CH_LAYER_A, 7, key_any(), key_any(), action);

    // A9: drop and leave, resuming later at A0
    action = plain(0);
    action.chan_op = CHAN_RETURN;
    action.opcode = OP_DROP;
    add_entry(CH_LAYER_A, 9, key_any(), key_any(), action);

    // Entry state 5: done
    action = plain(6);
    action.opcode = OP_FINISH;
    add_entry(CH_ENTRY, 5, key_any(), key_any(), action);
  endtask

  // Calls four deep, a fifth call, a flow call too deep and a return on empty
  task automatic program_depth();
    action_t     action;
    search_key_t value;
    search_key_t mask;
    for (int level = 0; level < 4; level++) begin
      action              = plain(1);
      action.chan_op      = CHAN_CALL;
      action.next_channel = CH_DEPTH + 12'(level + 1);
      action.opcode       = OP_MOV;
      action.dest         = 6'h10 + 6'(level);
      action.src_a        = SRC_OFFSET;
      action.seek_op      = SEEK_FORWARD;
      action.seek_amount  = 14'd70;
      add_entry(CH_DEPTH + 12'(level), 0, key_any(), key_any(), action);
      action = plain(1);
      action.chan_op = CHAN_RETURN;
      action.seek_op = SEEK_PAYLOAD;
      add_entry(CH_DEPTH + 12'(level + 1), 1, key_any(), key_any(), action);
    end

    // Depth four reached: port 1 calls again, port 2 calls the flow layer
    value               = '0;
    mask                = '0;
    value.port          = 2'd1;
    mask.port           = '1;
    action              = plain(0);
    action.chan_op      = CHAN_CALL;
    action.next_channel = CH_DEPTH + 12'd5;
    add_entry(CH_DEPTH + 12'd4, 0, value, mask, action);
    value.port = 2'd2;
    action.next_channel = FLOW_CHANNEL;
    add_entry(CH_DEPTH + 12'd4, 0, value, mask, action);
    value.port         = 2'd3;
    action             = plain(1);
    action.seek_op     = SEEK_ABSOLUTE;
    action.seek_amount = 14'd16383;
    action.opcode      = OP_SNAP;
    action.src_a       = SRC_IMMEDIATE;
    action.immediate   = 24'd100;
    add_entry(CH_DEPTH + 12'd4, 0, value, mask, action);
    action = plain(1);
    action.chan_op = CHAN_RETURN;
    action.seek_op = SEEK_END;
    add_entry(CH_DEPTH + 12'd4, 0, key_any(), key_any(), action);

    // Back at the entry: finish
    action = plain(2);
    action.opcode = OP_FINISH;
    add_entry(CH_DEPTH, 1, key_any(), key_any(), action);

    // A return with nothing on the stack
    action = plain(0);
    action.chan_op = CHAN_RETURN;
    add_entry(CH_EMPTY, 0, key_any(), key_any(), action);
  endtask

  // Every operand address as source and destination, every seek kind
  task automatic program_operands();
    action_t action;
    opcode_e opcodes[8] = '{OP_ADD, OP_SUB, OP_XOR, OP_OR, OP_SHL, OP_SHR, OP_MOV, OP_TST};
    for (int address = 0; address < 64; address++) begin
      action             = plain(12'(address + 1));
      action.opcode      = opcodes[address%8];
      action.dest        = 6'(address);
      action.src_a       = 6'(address);
      action.src_b       = 6'(63 - address);
      action.immediate   = 24'(random32());
      action.seek_op     = seek_op_e'(address % 8);
      action.seek_amount = 14'(address * 37);
      add_entry(CH_OPERANDS, 12'(address), key_any(), key_any(), action);
    end
    action              = plain(0);
    action.opcode       = OP_TIMEOUT;
    action.src_a        = 6'h20;
    action.immediate    = 24'(TIMEOUT_SHIFT);
    action.chan_op      = CHAN_GOTO;
    action.next_channel = CH_EMPTY;
    add_entry(CH_OPERANDS, 12'd64, key_any(), key_any(), action);
  endtask

  // Walks forward through the packet with occasional jumps
  task automatic program_walk(input int unsigned step = 5);
    action_t     action;
    search_key_t value;
    search_key_t mask;
    value = '0;
    mask = '0;
    value.end_of_packet = 1'b1;
    mask.end_of_packet = 1'b1;
    action = plain(0);
    action.opcode = OP_FINISH;
    add_entry(CH_WALK, 0, value, mask, action);

    // One window in eight: jump to the offset held in the data, masked
    value             = '0;
    mask              = '0;
    value.data[63:60] = 4'b1011;
    mask.data[63:60]  = '1;
    action            = plain(1);
    action.opcode     = OP_AND;
    action.dest       = 6'h11;
    action.src_a      = SRC_WINDOW_HIGH;
    action.src_b      = SRC_IMMEDIATE;
    action.immediate  = 24'h0007FF;
    add_entry(CH_WALK, 0, value, mask, action);
    action             = plain(0);
    action.seek_op     = SEEK_REGISTER;
    action.src_a       = 6'h11;
    action.seek_amount = 14'd3;
    add_entry(CH_WALK, 1, key_any(), key_any(), action);

    action             = plain(0);
    action.seek_op     = SEEK_FORWARD;
    action.seek_amount = 14'(step);
    add_entry(CH_WALK, 0, key_any(), key_any(), action);
  endtask

  // Far seeks
  // Each port seeks to its own offset past 8 KB, then 250 bytes on, so the
  // windows use the top bit of the frame offset.
  task automatic program_far();
    action_t     action;
    search_key_t value;
    search_key_t mask;
    for (int port = 0; port < 4; port++) begin
      value              = '0;
      mask               = '0;
      value.port         = 2'(port);
      mask.port          = '1;
      action             = plain(1);
      action.seek_op     = SEEK_ABSOLUTE;
      action.seek_amount = 14'(8192 + 300 * port + 13);
      add_entry(CH_FAR, 0, value, mask, action);
    end
    action             = plain(2);
    action.seek_op     = SEEK_FORWARD;
    action.seek_amount = 14'd250;
    add_entry(CH_FAR, 1, key_any(), key_any(), action);
    action        = plain(0);
    action.opcode = OP_FINISH;
    add_entry(CH_FAR, 2, key_any(), key_any(), action);
  endtask

  // A result that fails the stack check carries an operation, an action or
  // a seek, none of which may take effect. Port and flow pick the variant.
  task automatic program_stack_discard();
    action_t     action;
    search_key_t value;
    search_key_t mask;

    // State 0 is applied: G0 := 7
    action           = plain(1);
    action.opcode    = OP_ADD;
    action.dest      = 6'h20;
    action.src_a     = SRC_IMMEDIATE;
    action.src_b     = 6'h3D;
    action.immediate = 24'd7;
    add_entry(CH_STACK, 0, key_any(), key_any(), action);

    // State 1: return on an empty stack
    value              = '0;
    mask               = '0;
    mask.port          = '1;
    mask.flow_valid    = 1'b1;
    action             = plain(2);
    action.chan_op     = CHAN_RETURN;
    action.seek_op     = SEEK_FORWARD;
    action.seek_amount = 14'd100;
    action.src_a       = SRC_IMMEDIATE;
    action.immediate   = 24'd100;
    action.next_event  = 4'd9;

    value.port         = 2'd0;
    value.flow_valid   = 1'b0;
    action.opcode      = OP_ADD;
    action.dest        = 6'h21;
    add_entry(CH_STACK, 1, value, mask, action);
    value.flow_valid = 1'b1;
    action.dest      = 6'h02;
    add_entry(CH_STACK, 1, value, mask, action);

    value.port       = 2'd1;
    value.flow_valid = 1'b0;
    action.opcode    = OP_EVENT;
    add_entry(CH_STACK, 1, value, mask, action);
    value.flow_valid = 1'b1;
    add_entry(CH_STACK, 1, value, mask, action);

    value.port       = 2'd2;
    value.flow_valid = 1'b0;
    action.opcode    = OP_SNAP;
    add_entry(CH_STACK, 1, value, mask, action);
    value.flow_valid = 1'b1;
    add_entry(CH_STACK, 1, value, mask, action);

    value.port       = 2'd3;
    value.flow_valid = 1'b0;
    action.opcode    = OP_KEEP;
    action.immediate = 24'd3;
    add_entry(CH_STACK, 1, value, mask, action);
    value.flow_valid = 1'b1;
    action.opcode    = OP_TIMEOUT;
    action.immediate = 24'd4;
    add_entry(CH_STACK, 1, value, mask, action);
  endtask

  // Calls to the flow channel: port 0 calls again inside the flow layer, port
  // 1 leaves the layer and enters it again from the saved frame.
  task automatic program_flow_twice();
    action_t     action;
    search_key_t value;
    search_key_t mask;

    action              = plain(1);
    action.chan_op      = CHAN_CALL;
    action.next_channel = FLOW_CHANNEL;
    action.next_event   = 4'd2;
    add_entry(CH_TWICE, 0, key_any(), key_any(), action);
    add_entry(CH_TWICE, 1, key_any(), key_any(), action);

    value               = '0;
    mask                = '0;
    mask.port           = '1;
    value.port          = 2'd0;
    action              = plain(3);
    action.chan_op      = CHAN_CALL;
    action.next_channel = FLOW_CHANNEL;
    action.opcode       = OP_KEEP;
    add_entry(CH_TWICE_FLOW, 0, value, mask, action);
    value.port        = 2'd1;
    action            = plain(4);
    action.chan_op    = CHAN_RETURN;
    action.next_event = 4'd3;
    add_entry(CH_TWICE_FLOW, 0, value, mask, action);

    action        = plain(6);
    action.opcode = OP_FINISH;
    add_entry(CH_TWICE_FLOW, 4, key_any(), key_any(), action);
  endtask

  // Seeks into beat b, which also fetches beat b + 1, then one beat forward.
  // The port picks b, so that b + 1 has either parity.
  task automatic program_same_cycle();
    action_t     action;
    search_key_t value;
    search_key_t mask;
    value = '0;
    mask = '0;
    mask.port = '1;
    for (int port = 0; port < 4; port++) begin
      value.port         = 2'(port);
      action             = plain(1);
      action.seek_op     = SEEK_ABSOLUTE;
      action.seek_amount = 14'(BEAT_BYTES * (SAME_FIRST_BEAT + 3 * port) + 8);
      add_entry(CH_SAME, 0, value, mask, action);
    end
    action             = plain(2);
    action.seek_op     = SEEK_FORWARD;
    action.seek_amount = 14'(BEAT_BYTES);
    add_entry(CH_SAME, 1, key_any(), key_any(), action);
    action        = plain(3);
    action.opcode = OP_FINISH;
    add_entry(CH_SAME, 2, key_any(), key_any(), action);
  endtask

  // Context restart: the entry counts the packet in an event record and
  // enters the flow layer. Each bank's new-flow frame copies F0 into a
  // global of its own, and so does the frame of a resumed context.
  task automatic program_restart();
    action_t action;

    action              = plain(1);
    action.chan_op      = CHAN_CALL;
    action.next_channel = FLOW_CHANNEL;
    action.opcode       = OP_EVENT;
    action.src_a        = SRC_SEARCHES;
    add_entry(CH_RESTART, 0, key_any(), key_any(), action);

    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      action         = plain(12'(2 + bank));
      action.chan_op = CHAN_RETURN;
      action.opcode  = OP_MOV;
      action.dest    = 6'h20 + 6'(bank);
      action.src_a   = 6'h00;
      add_entry(CH_RESTART_NEW + 12'(bank), 0, key_any(), key_any(), action);
    end

    action         = plain(5);
    action.chan_op = CHAN_RETURN;
    action.opcode  = OP_MOV;
    action.dest    = 6'h22;
    action.src_a   = 6'h00;
    add_entry(CH_RESTART_OLD, 4, key_any(), key_any(), action);

    action        = plain(7);
    action.opcode = OP_FINISH;
    add_entry(CH_RESTART, 1, key_any(), key_any(), action);
  endtask

  // Steps of 16 bytes to the end of the packet, with no verdict given
  task automatic program_budget();
    action_t     action;
    search_key_t value;
    search_key_t mask;
    value               = '0;
    mask                = '0;
    value.end_of_packet = 1'b1;
    mask.end_of_packet  = 1'b1;
    action              = plain(1);
    action.opcode       = OP_FINISH;
    add_entry(CH_BUDGET, 0, value, mask, action);
    action             = plain(0);
    action.seek_op     = SEEK_FORWARD;
    action.seek_amount = 14'd16;
    add_entry(CH_BUDGET, 0, key_any(), key_any(), action);
  endtask

  // Random entries over four channels and eight states
  function automatic action_t random_action();
    action_t action;
    opcode_e opcodes[17] = '{
        OP_NOP,
        OP_ADD,
        OP_SUB,
        OP_AND,
        OP_OR,
        OP_XOR,
        OP_SHL,
        OP_SHR,
        OP_MOV,
        OP_CMP,
        OP_TST,
        OP_KEEP,
        OP_DROP,
        OP_SNAP,
        OP_EVENT,
        OP_TIMEOUT,
        OP_FINISH
    };
    int unsigned pick;
    action = '0;
    action.next_state = 12'(below(8));
    pick = below(10);
    action.next_channel = (pick < 2) ? FLOW_CHANNEL : CH_RANDOM + 12'(below(4));
    action.next_event = 4'(random32());
    pick = below(100);
    action.chan_op = (pick < 65) ? CHAN_STAY : (pick < 80) ? CHAN_GOTO
                   : (pick < 92) ? CHAN_CALL : CHAN_RETURN;
    action.seek_op = seek_op_e'(below(8));
    pick = below(10);
    action.seek_amount = (pick < 6) ?
        14'(below(48)) : (pick < 9) ? 14'(below(1200)) : 14'(random32());
    pick = below(100);
    action.opcode = (pick < 3) ? OP_FINISH : opcodes[below(16)];
    action.dest = 6'(random32());
    action.src_a = 6'(random32());
    action.src_b = 6'(random32());
    action.immediate = 24'(random32());
    action.reserved = '0;
    return action;
  endfunction

  task automatic program_random();
    search_key_t value;
    search_key_t mask;
    for (int channel = 0; channel < 4; channel++) begin
      for (int state = 0; state < 8; state++) begin
        value = search_key_t'({random32(), random32(), random32(), random32()});
        mask = '0;
        mask.data[below(64)] = 1'b1;
        if (below(2) == 1) mask.flag_zero = 1'b1;
        if (below(3) == 1) mask.flag_carry = 1'b1;
        if (below(3) == 1) mask.end_of_packet = 1'b1;
        if (below(4) == 1) mask.event_code = 4'b0001;
        if (below(4) == 1) mask.flow_valid = 1'b1;
        add_entry(CH_RANDOM + 12'(channel), 12'(state), value, mask, random_action());
        if (below(6) != 0) begin
          add_entry(CH_RANDOM + 12'(channel), 12'(state), key_any(), key_any(), random_action());
        end
      end
    end
  endtask

  // ===========================================================================
  // Phases
  // ===========================================================================

  task automatic wait_done();
    while (packets_done != packets_made) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic send(input int id);
    pending_ids.push_back(id);
  endtask

  task automatic flow_reset();
    for (int flow = 0; flow < FLOWS; flow ++) flow_started[flow] = 1'b0;
  endtask

  localparam int unsigned CLASS_NESTED = 1;
  localparam int unsigned CLASS_DEPTH = 2;
  localparam int unsigned CLASS_EMPTY = 3;
  localparam int unsigned CLASS_WALK = 4;
  localparam int unsigned CLASS_RANDOM = 5;
  localparam int unsigned CLASS_OPERANDS = 6;
  localparam int unsigned CLASS_STACK = 7;
  localparam int unsigned CLASS_TWICE = 8;
  localparam int unsigned CLASS_SAME = 9;
  localparam int unsigned CLASS_FAR = 10;
  localparam int unsigned CLASS_RESTART = 11;
  localparam int unsigned CLASS_BUDGET = 12;

  // Both banks start the classes alike, except for the random programs and
  // the restart test, so that a table read from the wrong bank shows
  task automatic class_tables();
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      for (int c = 0; c < CFG.num_classes; c++) begin
        class_start[bank][c] = '0;
      end
      class_start[bank][CLASS_NESTED].entry     = '{channel: CH_ENTRY, state: 0};
      class_start[bank][CLASS_NESTED].new_flow  = '{channel: CH_LAYER_A, state: 0};
      class_start[bank][CLASS_DEPTH].entry      = '{channel: CH_DEPTH, state: 0};
      class_start[bank][CLASS_DEPTH].new_flow   = '{channel: CH_LAYER_A, state: 9};
      class_start[bank][CLASS_EMPTY].entry      = '{channel: CH_EMPTY, state: 0};
      class_start[bank][CLASS_WALK].entry       = '{channel: CH_WALK, state: 0};
      class_start[bank][CLASS_OPERANDS].entry   = '{channel: CH_OPERANDS, state: 0};
      class_start[bank][CLASS_STACK].entry      = '{channel: CH_STACK, state: 0};
      class_start[bank][CLASS_TWICE].entry      = '{channel: CH_TWICE, state: 0};
      class_start[bank][CLASS_TWICE].new_flow   = '{channel: CH_TWICE_FLOW, state: 0};
      class_start[bank][CLASS_SAME].entry       = '{channel: CH_SAME, state: 0};
      class_start[bank][CLASS_FAR].entry        = '{channel: CH_FAR, state: 0};
      class_start[bank][CLASS_RESTART].entry    = '{channel: CH_RESTART, state: 0};
      class_start[bank][CLASS_RESTART].new_flow = '{channel: CH_RESTART_NEW + 12'(bank), state: 0};
      class_start[bank][CLASS_BUDGET].entry     = '{channel: CH_BUDGET, state: 0};
    end
    class_start[0][CLASS_RANDOM].entry    = '{channel: CH_RANDOM, state: 0};
    class_start[0][CLASS_RANDOM].new_flow = '{channel: CH_RANDOM + 12'd2, state: 3};
    class_start[1][CLASS_RANDOM].entry    = '{channel: CH_RANDOM + 12'd1, state: 0};
    class_start[1][CLASS_RANDOM].new_flow = '{channel: CH_RANDOM + 12'd3, state: 5};
  endtask

  // Makes a bank active once the packets already sent have been taken, and
  // points new packets and the programming tasks at it
  task automatic set_bank(input bank_t bank);
    while ((pending_ids.size() != 0) || handoff_valid) @(posedge clk);
    bank_select = bank;
    repeat (3) @(posedge clk);
    packet_bank  = bank;
    program_bank = bank;
  endtask

  // Flips the active bank at random; packets made meanwhile take the bank
  // of the thread that runs them
  task automatic flip_banks(input int unsigned percent);
    while ((pending_ids.size() != 0) || handoff_valid) @(posedge clk);
    loose_packets = (percent != 0);
    flip_percent  = percent;
    repeat (3) @(posedge clk);
  endtask

  initial begin
    int id;
    int nested[3];
    int unsigned random_packets;
    int unsigned limit_before;

    programs[0] = '{number: NUMBER_0, default_keep: 1'b1, search_budget: 16'd0};
    programs[1] = '{number: NUMBER_1, default_keep: 1'b0, search_budget: 16'd0};
    class_tables();
    for (int g = 0; g < NUM_SHARED_GLOBALS; g++) shared_globals[g] = random32();
    for (int i = 0; i < IDS; i++) in_flight[i] = 1'b0;
    for (int t = 0; t < T; t++) begin
      last_issue_id[t] = -1;
      thread_packet[t] = 0;
    end
    for (int i = 0; i < 32; i++) cover_opcode[i] = 0;
    for (int i = 0; i < 8; i++) begin
      cover_seek[i]   = 0;
      cover_reason[i] = 0;
    end
    for (int i = 0; i < 18; i++) cover_source[i] = 0;
    for (int i = 0; i < 4; i++) cover_chan[i] = 0;
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      cover_restart_new[bank]     = 0;
      cover_new_same_number[bank] = 0;
      cover_restart_program[bank] = 0;
      cover_resume[bank]          = 0;
      cover_null_context[bank]    = 0;
      cover_budget_bank[bank]     = 0;
      cover_default_bank[bank]    = 0;
      cover_event_bank[bank]      = 0;
      loop_bank_max[bank]         = 0;
      loop_bank_count[bank]       = 0;
      loop_mixed_bank_max[bank]   = 0;
      loop_mixed_bank_count[bank] = 0;
      searches_bank[bank]         = 0;
      program_bank                = bank_t'(bank);
      clear_program();
    end
    program_bank = 1'b0;
    flow_reset();

    clear_program();
    program_nested_flow();
    program_depth();
    program_walk();
    program_operands();
    program_stack_discard();
    program_flow_twice();
    program_same_cycle();

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Phase 1: the flow layer split over three packets of one flow
    $display("Phase 1 at cycle %0d", cycle);
    for (int n = 0; n < 3; n++) begin
      nested[n] = make_packet(CLASS_NESTED, 200 + 50 * n, 0, 0);
      send(nested[n]);
      wait_done();
    end
    if (expect_verdict[nested[0]].verdict.explicit_verdict
        || (expect_verdict[nested[0]].verdict.reason != END_FINISH)
        || (expect_retire[nested[0]].ctx.depth != 2'd1)
        || (expect_retire[nested[0]].ctx.channel != CH_LAYER_B)
        || (expect_retire[nested[0]].ctx.frames[0].channel != CH_LAYER_A)
        || (expect_retire[nested[0]].ctx.frames[0].state != 12'd7)) begin
      $fatal(1, "FAIL: first nested packet did not save layer B under A7");
    end
    if (!expect_verdict[nested[1]].verdict.keep || (expect_verdict[nested[1]].verdict.ring != 5)
        || (expect_retire[nested[1]].ctx.depth != 0)
        || (expect_retire[nested[1]].ctx.state != 12'd9)) begin
      $fatal(1, "FAIL: second nested packet did not resume at B3 and return to A7");
    end
    if (expect_verdict[nested[2]].verdict.keep || !expect_verdict[nested[2]].verdict.explicit_verdict) begin
      $fatal(1, "FAIL: third nested packet did not resume at A9");
    end

    // Phase 2: call depth and stack errors, each port and with and without a flow
    $display("Phase 2 at cycle %0d", cycle);
    for (int port = 0; port < 4; port++) begin
      send(make_packet(CLASS_DEPTH, 300 + 40 * port, (port == 2) ? 1 : -1, port));
      send(make_packet(CLASS_DEPTH, 61 + port, -1, port));
    end
    send(make_packet(CLASS_EMPTY, 90, -1, 0));
    send(make_packet(CLASS_NESTED, 120, -1, 1));
    send(make_packet(CLASS_DEPTH, 500, 2, 2));
    for (int n = 0; n < 6; n++) begin
      send(make_packet(CLASS_OPERANDS, 64 + below(4000), (n < 3) ? 3 + n : -1, n % 4));
    end
    wait_done();

    // Phase 2a: a result failing the stack check applies nothing. The model's
    // expectations are checked against the values the rule gives.
    $display("Phase 2a at cycle %0d", cycle);
    flow_reset();
    for (int port = 0; port < 4; port++) begin
      for (int with_flow = 0; with_flow < 2; with_flow++) begin
        id = make_packet(CLASS_STACK, 300 + 16 * port, (with_flow != 0) ? port : -1, port);
        if ((expect_verdict[id].verdict.reason != END_STACK) || expect_verdict[id].verdict.keep
            || (expect_verdict[id].globals[0] != 7) || (expect_verdict[id].globals[1] != 0)
            || (expect_verdict[id].verdict.snap_length != cases[id].packet.length)
            || (expect_events[id].size() != 0)
            || ((with_flow != 0) && ((expect_retire[id].ctx.regs[2] != cases[id].ctx.regs[2])
            || (expect_retire[id].ctx.timeout != cases[id].ctx.timeout)))) begin
          $fatal(1, "FAIL: stack error on port %0d applied part of its result", port);
        end
        send(id);
      end
    end
    wait_done();

    // Phase 2b: flow channel calls inside and after the flow layer
    $display("Phase 2b at cycle %0d", cycle);
    for (int port = 0; port < 2; port++) begin
      for (int with_flow = 0; with_flow < 2; with_flow++) begin
        id = make_packet(CLASS_TWICE, 200, (with_flow != 0) ? 4 + port : -1, port);
        if ((port == 0) && ((expect_verdict[id].verdict.reason != END_STACK)
            || (expect_retire[id].ctx.channel != CH_TWICE_FLOW)
            || (expect_retire[id].ctx.state != 0) || (expect_retire[id].ctx.depth != 0))) begin
          $fatal(1, "FAIL: call inside the flow layer was not a stack error");
        end
        if ((port == 1) && ((expect_verdict[id].verdict.reason != END_FINISH)
            || (expect_retire[id].ctx.channel != CH_TWICE_FLOW)
            || (expect_retire[id].ctx.state != 6))) begin
          $fatal(1, "FAIL: second entry to the flow layer did not resume at its saved state");
        end
        send(id);
      end
    end
    wait_done();

    // Phase 2c: beat b + 1 returns late, across the cycle of the seek into it
    $display("Phase 2c at cycle %0d", cycle);
    for (int extra = 1; extra < 32; extra++) begin
      late_extra = extra;
      for (int port = 0; port < 4; port++) begin
        late_parity = 1'((SAME_FIRST_BEAT + 3 * port + 1) % 2);
        send(make_packet(CLASS_SAME, 700 + below(800), (port < 2) ? port : -1, port));
        wait_done();
      end
      late_parity = extra[0];
      for (int port = 0; port < 4; port++) begin
        send(make_packet(CLASS_SAME, 700 + below(800), -1, port));
      end
      wait_done();
    end
    late_extra = 0;

    // Phase 3: loop measurement, one packet at a time, banks taking turns
    // with a walk of their own
    $display("Phase 3 at cycle %0d", cycle);
    set_bank(1);
    clear_program();
    program_walk(7);
    measure_loops = 1'b1;
    programs[0].search_budget = 16'd400;
    programs[1].search_budget = 16'd400;
    for (int n = 0; n < 16; n++) begin
      set_bank(bank_t'(n % 2));
      send(make_packet(CLASS_WALK, 400 + below(1800), -1, below(4)));
      wait_done();
    end
    measure_loops = 1'b0;

    // Phase 4: random programs under back-pressure, with and without a budget
    $display("Phase 4 at cycle %0d", cycle);
    random_packets = (T > 4) ? 150 : 60;
    other_program_percent = 10;
    for (int round = 0; round < 10; round++) begin
      set_bank(bank_t'(round % 2));
      clear_program();
      program_nested_flow();
      program_depth();
      program_walk();
      program_operands();
      program_stack_discard();
      program_flow_twice();
      program_random();
      flow_reset();
      programs[round%2].search_budget = (round % 3 == 0) ? 16'd40
                                      : (round % 3 == 1) ? 16'd25 : 16'd64;
      programs[round%2].default_keep = round[1];
      programs[round%2].number = (round % 4 < 2) ? ((round % 2 == 0) ? NUMBER_0 : NUMBER_1) : '0;
      mode_gaps = 1;
      ready_percent = 70;
      event_percent = 40;
      hold_percent = 30;
      read_stall_percent = 40;
      for (int n = 0; n < random_packets; n++) begin
        int flow;
        flow = (below(3) == 0) ? -1 : int'(below(FLOWS));
        while (pending_ids.size() > 4) @(posedge clk);
        send(make_packet(
             (below(8) == 0) ? CLASS_WALK : CLASS_RANDOM, 60 + below(2400), flow, below(4)));
      end
      wait_done();
    end
    other_program_percent = 0;
    programs[0].number = NUMBER_0;
    programs[1].number = NUMBER_1;

    // Phase 5: walks with all threads busy
    $display("Phase 5 at cycle %0d", cycle);
    set_bank(0);
    clear_program();
    program_walk();
    programs[0].search_budget = 16'd400;
    programs[1].search_budget = 16'd400;
    ready_percent             = 100;
    event_percent             = 100;
    hold_percent              = 0;
    read_stall_percent        = 0;
    mode_gaps                 = 0;
    for (int n = 0; n < 3 * T; n++) begin
      send(make_packet(CLASS_WALK, 100 + below(3000), -1, below(4)));
    end
    wait_done();

    // Phase 6: windows past 8 KB in frames up to 9,600 bytes
    $display("Phase 6 at cycle %0d", cycle);
    clear_program();
    program_far();
    read_stall_percent = 60;
    for (int n = 0; n < 2 * T; n++) begin
      send(make_packet(CLASS_FAR, 9200 + below(401), -1, below(4)));
    end
    wait_done();

    // Phase 7: near loops while other threads wait on far reads
    // Short walks stay in the first cell, and their windows are ready in the
    // cycles in which the far reads of the other threads return.
    // Threads of both banks run side by side.
    $display("Phase 7 at cycle %0d", cycle);
    for (int bank = PROGRAM_BANKS - 1; bank >= 0; bank--) begin
      set_bank(bank_t'(bank));
      clear_program();
      program_walk(5 + 2 * bank);
      program_far();
    end
    read_stall_percent = 30;
    measure_mixed = 1'b1;
    flip_banks(10);
    for (int n = 0; n < 8 * T; n++) begin
      if (n % 8 == 0) begin
        send(make_packet(CLASS_WALK, 120 + below(137), -1, below(4)));
      end else begin
        send(make_packet(CLASS_FAR, 9200 + below(401), -1, below(4)));
      end
    end
    wait_done();
    flip_banks(0);
    measure_mixed = 1'b0;

    // Phase 8: near loops on all threads but one, whose far reads return
    // while every cycle has a fresh thread, first without and then with holds
    $display("Phase 8 at cycle %0d", cycle);
    limit_before = pass_limit_reached;
    clear_program();
    program_walk();
    program_far();
    read_stall_percent = 0;
    for (int round = 0; round < 2; round++) begin
      hold_percent = (round == 0) ? 0 : 20;
      for (int n = 0; n < T - 1; n++) begin
        send(make_packet(CLASS_WALK, 200 + below(57), -1, below(4)));
      end
      for (int n = 0; n < 2 * T; n++) begin
        send(make_packet(CLASS_FAR, 9200 + below(401), -1, below(4)));
      end
      wait_done();
    end
    hold_percent = 0;
`ifndef JM_NETLIST
    if (pass_limit_reached == limit_before) begin
      $fatal(1, "FAIL: no issue after %0d fresh issues in a row in phase 8", PASS_LIMIT);
    end
    $display("Phase 8: %0d issues to a waiting thread after %0d fresh issues in a row",
             pass_limit_reached - limit_before, PASS_LIMIT);
`endif

    // Phase 9: event records under back-pressure, which the random programs
    // of phase 4 need not reach
    $display("Phase 9 at cycle %0d", cycle);
    clear_program();
    program_nested_flow();
    flow_reset();
    event_percent = 10;
    for (int n = 0; n < 3; n++) begin
      send(make_packet(CLASS_NESTED, 200 + 50 * n, 0, 0));
      wait_done();
    end
    event_percent = 100;

    // Phase 10: the restart rule in each bank. A context restarts when it is
    // new or was left by another program, and is resumed as handed over when
    // its program number is the bank's. The second pass gives both banks
    // program 0, the number of a new context, so that only the new-flow flag
    // tells a new context. The expectations are checked against the values
    // the rule gives.
    $display("Phase 10 at cycle %0d", cycle);
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      set_bank(bank_t'(bank));
      clear_program();
      program_restart();
    end
    flow_reset();
    for (int pass = 0; pass < 2; pass++) begin
      programs[0].number = (pass == 0) ? NUMBER_0 : '0;
      programs[1].number = (pass == 0) ? NUMBER_1 : '0;
      for (int kind = 0; kind < 5; kind++) begin
        for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
          logic restart;
          set_bank(bank_t'(bank));
          craft_context     = 1'b1;
          craft_ctx         = '0;
          craft_new_flow    = (kind == 0);
          craft_program     = '0;
          craft_ctx.timeout = 48'(random32());
          if (kind != 0) begin
            craft_ctx.channel = CH_RESTART_OLD;
            craft_ctx.state   = 12'd4;
            for (int r = 0; r < 16; r++) craft_ctx.regs[r] = random32() | 32'h1;
          end
          case (kind)
            1: begin
              // Frames that a restart must drop
              craft_program = programs[!bank].number;
              craft_ctx.depth = 2'd2;
              craft_ctx.frames[0] = '{channel: CH_RESTART_OLD, state: 12'd4};
              craft_ctx.frames[1] = '{channel: CH_RESTART_OLD, state: 12'd4};
            end
            2: craft_program = programs[bank].number + 4'd5;
            3: craft_program = programs[bank].number;
            default: ;
          endcase
          id = make_packet(CLASS_RESTART, 100 + 8 * kind, (kind == 4) ? -1 : 0, bank);
          craft_context = 1'b0;
          restart = (kind == 0) || (kind == 4) || (craft_program != programs[bank].number);
          if ((expect_verdict[id].bank != bank_t'(bank))
            || (expect_verdict[id].new_flow != (kind == 0))
            || (expect_retire[id].program_number != programs[bank].number)
            || (expect_events[id].size() != 1)
            || (expect_events[id][0].program_number != programs[bank].number)
            || (expect_events[id][0].bank != bank_t'(bank))
            || (restart && ((expect_verdict[id].globals[bank] != 0)
                            || (expect_verdict[id].globals[2] != 0)))
            || (!restart && (expect_verdict[id].globals[2] != craft_ctx.regs[0]))) begin
            $fatal(1, "FAIL: restart case %0d in bank %0d did not model the rule", kind, bank);
          end
          if ((kind != 4) && ((expect_retire[id].ctx.timeout != craft_ctx.timeout)
            || (expect_retire[id].ctx.depth != 0)
            || (restart && ((expect_retire[id].ctx.channel != CH_RESTART_NEW + 12'(bank))
                            || (expect_retire[id].ctx.state != 12'(2 + bank))
                            || (expect_retire[id].ctx.regs != '0)))
            || (!restart && ((expect_retire[id].ctx.channel != CH_RESTART_OLD)
                             || (expect_retire[id].ctx.state != 12'd5)
                             || (expect_retire[id].ctx.regs != craft_ctx.regs))))) begin
            $fatal(1, "FAIL: restart case %0d in bank %0d wrote back the wrong context", kind,
                   bank);
          end
          send(id);
        end
      end
      wait_done();
    end
    programs[0].number = NUMBER_0;
    programs[1].number = NUMBER_1;

    // Phase 11: budget and default verdict of each bank, with packets of
    // both banks running together
    $display("Phase 11 at cycle %0d", cycle);
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      set_bank(bank_t'(bank));
      clear_program();
      program_budget();
    end
    for (int setting = 0; setting < 3; setting++) begin
      case (setting)
        0: begin
          programs[0] = '{number: NUMBER_0, default_keep: 1'b1, search_budget: 16'd10};
          programs[1] = '{number: NUMBER_1, default_keep: 1'b0, search_budget: 16'd17};
        end
        1: begin
          programs[0] = '{number: NUMBER_0, default_keep: 1'b0, search_budget: 16'd0};
          programs[1] = '{number: NUMBER_1, default_keep: 1'b1, search_budget: 16'd5};
        end
        default: begin
          programs[0] = '{number: NUMBER_0, default_keep: 1'b1, search_budget: 16'd33};
          programs[1] = '{number: NUMBER_1, default_keep: 1'b0, search_budget: 16'd0};
        end
      endcase
      for (int n = 0; n < 4; n++) begin
        int unsigned bank;
        int unsigned budget;
        int unsigned walk;
        bank   = n % 2;
        budget = programs[bank].search_budget;
        set_bank(bank_t'(bank));
        id   = make_packet(CLASS_BUDGET, 1000, -1, n);
        // Offsets 0 to 992, then the search at the end of the packet
        walk = 1000 / 16 + 2;
        if (expect_verdict[id].verdict.explicit_verdict
            || (expect_verdict[id].verdict.keep != programs[bank].default_keep)
            || (expect_keys[id].size() != ((budget != 0) ? budget : walk))
            || (expect_verdict[id].verdict.reason != ((budget != 0) ? END_BUDGET : END_FINISH))) begin
          $fatal(1, "FAIL: budget %0d of bank %0d not modelled", budget, bank);
        end
        send(id);
      end
      wait_done();
    end
    programs[0] = '{number: NUMBER_0, default_keep: 1'b1, search_budget: 16'd0};
    programs[1] = '{number: NUMBER_1, default_keep: 1'b0, search_budget: 16'd0};

    // Phase 12: the active bank flips while hand-offs arrive. Every packet
    // runs in the bank that its thread took. Walks first keep a search in
    // every cycle, then random programs run under back-pressure.
    $display("Phase 12 at cycle %0d", cycle);
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      set_bank(bank_t'(bank));
      clear_program();
      program_walk(5 + 2 * bank);
    end
    set_bank(0);
    programs[0].search_budget = 16'd400;
    programs[1].search_budget = 16'd300;
    flip_banks(20);
    for (int n = 0; n < 6 * T; n++) begin
      send(make_packet(CLASS_WALK, 100 + below(3000), (below(2) == 0) ? -1 : 0, below(4)));
    end
    wait_done();
    flip_banks(0);

    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      set_bank(bank_t'(bank));
      clear_program();
      program_nested_flow();
      program_depth();
      program_walk(5 + 2 * bank);
      program_operands();
      program_stack_discard();
      program_flow_twice();
      program_random();
    end
    set_bank(0);
    programs[0]        = '{number: NUMBER_0, default_keep: 1'b1, search_budget: 16'd40};
    programs[1]        = '{number: NUMBER_1, default_keep: 1'b0, search_budget: 16'd25};
    mode_gaps          = 1;
    ready_percent      = 70;
    event_percent      = 40;
    hold_percent       = 30;
    read_stall_percent = 40;
    flip_banks(5);
    for (int n = 0; n < random_packets; n++) begin
      while (pending_ids.size() > 4) @(posedge clk);
      send(make_packet(
           (below(
               8
           ) == 0) ? CLASS_WALK : CLASS_RANDOM,
           60 + below(
               2400
           ),
           (below(
               3
           ) == 0) ? -1 : 0,
           below(
               4)
           ));
    end
    wait_done();
    flip_banks(0);
    mode_gaps          = 0;
    ready_percent      = 100;
    event_percent      = 100;
    hold_percent       = 0;
    read_stall_percent = 0;

    report();
  end

  // ===========================================================================
  // Report
  // ===========================================================================

  task automatic report();
    string missing;
    missing = "";
    for (int op = 0; op < 32; op++) begin
      if ((op <= 10 || (op >= 16 && op <= 21)) && (cover_opcode[op] == 0)) begin
        missing = {missing, $sformatf(" opcode%0d", op)};
      end
    end
    for (int seek = 0; seek < 8; seek++) begin
      if (cover_seek[seek] == 0) missing = {missing, $sformatf(" seek%0d", seek)};
    end
    for (int source = 0; source < 18; source++) begin
      if (cover_source[source] == 0) missing = {missing, $sformatf(" source%0d", source)};
    end
    for (int reason = 0; reason < 4; reason++) begin
      if (cover_reason[reason] == 0) missing = {missing, $sformatf(" reason%0d", reason)};
    end
    for (int op = 0; op < 4; op++) begin
      if (cover_chan[op] == 0) missing = {missing, $sformatf(" chan%0d", op)};
    end
    if (cover_depth4 == 0) missing = {missing, " depth4"};
    if (cover_call_overflow == 0) missing = {missing, " call_overflow"};
    if (cover_return_empty == 0) missing = {missing, " return_empty"};
    if (cover_flow_resume_frames == 0) missing = {missing, " flow_resume_frames"};
    if (cover_flow_leave == 0) missing = {missing, " flow_leave"};
    if (cover_flow_end_inside == 0) missing = {missing, " flow_end_inside"};
    if (cover_flow_no_context == 0) missing = {missing, " flow_call_without_flow"};
    if (cover_default == 0) missing = {missing, " default_verdict"};
    if (cover_write_discarded == 0) missing = {missing, " discarded_flow_write"};
    if (cover_past_end == 0) missing = {missing, " past_end"};
    if (cover_nonflow_start_event == 0) missing = {missing, " nonflow_start_event"};
    if (event_stalls == 0) missing = {missing, " event_backpressure"};
    if (cover_flow_call_active == 0) missing = {missing, " flow_call_while_active"};
    if (cover_flow_leave_no_context == 0) missing = {missing, " flow_leave_without_flow"};
    if (cover_stack_discard == 0) missing = {missing, " stack_error_discard"};
    if (cover_search_held_one == 0) missing = {missing, " search_held_one_hold_cycle"};
    if (cover_search_held_several == 0) missing = {missing, " search_held_several_hold_cycles"};
`ifndef JM_NETLIST
    if (same_cycle_merges == 0) missing = {missing, " same_cycle_merge"};
`endif
    if (loop_far_count == 0) missing = {missing, " far_seek"};
    if (loop_cell_count == 0) missing = {missing, " in_cell_loop"};
    if (loop_mixed_count == 0) missing = {missing, " near_loop_among_far_reads"};
    if (read_waits == 0) missing = {missing, " read_backpressure"};
`ifndef JM_NETLIST
    if (pass_limit_reached == 0) missing = {missing, " pass_limit"};
`endif
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      if (cover_restart_new[bank] == 0) missing = {missing, $sformatf(" restart_new%0d", bank)};
      if (cover_new_same_number[bank] == 0) begin
        missing = {missing, $sformatf(" new_flow_same_number%0d", bank)};
      end
      if (cover_restart_program[bank] == 0) begin
        missing = {missing, $sformatf(" restart_program%0d", bank)};
      end
      if (cover_resume[bank] == 0) missing = {missing, $sformatf(" resume%0d", bank)};
      if (cover_null_context[bank] == 0) missing = {missing, $sformatf(" null_context%0d", bank)};
      if (cover_budget_bank[bank] == 0) missing = {missing, $sformatf(" budget%0d", bank)};
      if (cover_default_bank[bank] == 0) missing = {missing, $sformatf(" default%0d", bank)};
      if (cover_event_bank[bank] == 0) missing = {missing, $sformatf(" event%0d", bank)};
      if (loop_bank_count[bank] == 0) missing = {missing, $sformatf(" in_cell_loop%0d", bank)};
      if (loop_mixed_bank_count[bank] == 0) begin
        missing = {missing, $sformatf(" near_loop_among_far_reads%0d", bank)};
      end
    end
    if (flip_takes == 0) missing = {missing, " handoff_before_flip_reached_engine"};
    if (bank_switches == 0) missing = {missing, " search_bank_switch"};
    if (mixed_busy_cycles == 0) missing = {missing, " threads_of_both_banks"};
    if (mixed_run_max < MIXED_RUN_MIN) missing = {missing, " back_to_back_searches_of_both_banks"};
    if (stats_finished != packets_done) begin
      $fatal(1, "FAIL: %0d finished pulses for %0d packets", stats_finished, packets_done);
    end
    if (stats_kept != verdicts_kept) begin
      $fatal(1, "FAIL: %0d kept pulses for %0d kept verdicts", stats_kept, verdicts_kept);
    end
    if (stats_events != events_seen) begin
      $fatal(1, "FAIL: %0d event record pulses for %0d event records", stats_events, events_seen);
    end

    $display("packets %0d, searches %0d, events %0d (%0d stall cycles)", packets_done,
             searches_seen, events_seen, event_stalls);
    $display("reasons: finish %0d, no match %0d, budget %0d, stack %0d", cover_reason[0],
             cover_reason[1], cover_reason[2], cover_reason[3]);
    $display("searches held under the hold: %0d for one cycle, %0d for several",
             cover_search_held_one, cover_search_held_several);
    $display("loop, one thread: in cell or prefetched max %0d cycles over %0d searches",
             loop_cell_max, loop_cell_count);
    $display("loop, one thread: far seek max %0d cycles over %0d searches", loop_far_max,
             loop_far_count);
    $display("loop, near among far reads: max %0d cycles over %0d searches", loop_mixed_max,
             loop_mixed_count);
    $display("loop, all phases with arbitration waits: max %0d cycles", loop_busy_max);
    for (int bank = 0; bank < PROGRAM_BANKS; bank++) begin
      $display(
          "bank %0d: searches %0d, in-cell loop max %0d over %0d, near among far reads max %0d over %0d",
          bank, searches_bank[bank], loop_bank_max[bank], loop_bank_count[bank],
          loop_mixed_bank_max[bank], loop_mixed_bank_count[bank]);
      $display(
          "bank %0d: new %0d (%0d with the bank's number), restarted by program %0d, resumed %0d, null %0d, budget %0d, default %0d, events %0d",
          bank, cover_restart_new[bank], cover_new_same_number[bank], cover_restart_program[bank],
          cover_resume[bank], cover_null_context[bank], cover_budget_bank[bank],
          cover_default_bank[bank], cover_event_bank[bank]);
    end
    $display("banks: %0d hand-offs in the cycle before a flip reached the engine, %0d flips",
             flip_takes, flips_seen);
    $display(
        "banks: %0d search bank switches between adjacent cycles, %0d cycles with threads of both banks",
        bank_switches, mixed_busy_cycles);
    $display("banks: longest run of back-to-back searches holding both banks %0d cycles",
             mixed_run_max);
`ifndef JM_NETLIST
    $display("responses merged in the cycle of their thread's seek: %0d", same_cycle_merges);
    $display("issues to a waiting thread after %0d fresh issues in a row: %0d", PASS_LIMIT,
             pass_limit_reached);
    $display("issues that passed over a thread waiting alone: max %0d in a row", passed_alone_max);
`else
    $display("netlist run: merge count and issue order are checked in the RTL run only");
`endif
    if (missing != "") begin
      $fatal(1, "FAIL: not exercised:%s", missing);
    end
    $display("PASS");
    $finish;
  endtask

endmodule
