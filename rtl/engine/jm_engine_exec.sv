// =============================================================================
// jm_engine_exec.sv : result pipeline and per-thread execution state
// =============================================================================

module jm_engine_exec
  import jm_pkg::*;
  import jm_engine_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned T   = CFG.threads_per_engine,
    localparam int unsigned TW  = (T > 1) ? $clog2(T) : 1
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    // Only the search budgets are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input program_cfg_t [     PROGRAM_BANKS-1:0] programs,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_t        [                 T-1:0] thread_bank,
    input reg_t         [NUM_SHARED_GLOBALS-1:0] shared_globals,

    // Thread start
    input logic                  start_valid,
    input logic         [TW-1:0] start_thread,
    input frame_t                start_entry,
    input len_t                  start_length,
    input flow_ctx_t             start_ctx,
    input packet_info_t [ T-1:0] packet_info,

    // Search issue and results
    input logic             issue_valid,
    input logic    [TW-1:0] issue_thread,
    input logic             result_valid,
    input thread_t          result_tag,
    input logic             result_hit,
    input action_t          result_action,

    // Window
    input  logic    [ T-1:0]       window_valid,
    input  logic    [ T-1:0][63:0] window_data,
    input  logic    [ T-1:0]       window_quiet,
    output logic                   seek_valid,
    output logic    [TW-1:0]       seek_thread,
    output logic    [ T-1:0]       seek_select,
    output offset_t                seek_offset,
    output len_t                   seek_length,
    output logic                   finish_valid,
    output logic    [ T-1:0]       finish_select,

    // Thread status and key fields
    output logic       [T-1:0] ready,
    output logic       [T-1:0] busy,
    output key_state_t [T-1:0] key_state,

    // Event records
    output logic           [ T-1:0] event_pending,
    output event_capture_t [ T-1:0] event_capture,
    input  logic                    event_taken_valid,
    input  logic           [TW-1:0] event_taken_thread,

    // Retirement
    output logic         [ T-1:0]                         done,
    output outcome_t     [ T-1:0]                         outcome,
    output stack_state_t [ T-1:0]                         stack_state,
    output reg_t         [ T-1:0][     NUM_FLOW_REGS-1:0] flow_regs,
    output reg_t         [ T-1:0][NUM_PACKET_GLOBALS-1:0] packet_globals,
    input  logic                                          free_valid,
    input  logic         [TW-1:0]                         free_thread
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned REGS = NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS;
  localparam int unsigned RW = $clog2(REGS);
  localparam int unsigned SHARED_IW = $clog2(NUM_SHARED_GLOBALS);
  localparam logic [OPERAND_W-1:0] REG_LIMIT = OPERAND_W'(REGS);
  localparam logic [OPERAND_W-1:0] SHARED_LIMIT = OPERAND_W'(NUM_FLOW_REGS + NUM_THREAD_REGS
                                                             + NUM_GLOBALS);
  localparam logic [STACK_COUNT_W-1:0] FULL_STACK = STACK_COUNT_W'(STACK_DEPTH);
  localparam event_t START_EVENT = EVENT_W'(1);

  // ===========================================================================
  // Thread state
  // ===========================================================================

  logic                    busy_q                [T];
  logic                    searching_q           [T];
  logic                    done_q                [T];
  logic                    event_q               [T];
  key_state_t              key_q                 [T];
  offset_t                 offset_q              [T];
  stack_state_t            stack_q               [T];
  outcome_t                outcome_q             [T];
  event_capture_t          capture_q             [T];
  reg_t                    searches_q            [T];

  // ===========================================================================
  // Registers
  // ===========================================================================

  logic           [RW-1:0] operand_index_a;
  logic           [RW-1:0] operand_index_b;
  reg_t                    register_a;
  reg_t                    register_b;
  logic                    register_write;
  logic           [TW-1:0] register_write_thread;
  logic           [RW-1:0] register_write_index;
  reg_t                    register_write_data;

  // ===========================================================================
  // Result register
  // ===========================================================================

  logic                    r_valid_q;
  logic           [TW-1:0] r_tag_q;
  logic                    r_hit_q;
  action_t                 r_action_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= result_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid) begin
      r_tag_q    <= TW'(result_tag);
      r_hit_q    <= result_hit;
      r_action_q <= result_action;
    end
  end

  // ===========================================================================
  // Operand read
  // ===========================================================================

  function automatic logic [RW-1:0] register_index(input logic [OPERAND_W-1:0] address);
    return (address < REG_LIMIT) ? RW'(address) : '0;
  endfunction

  // The shared globals are padded to a power of two, so every value of the
  // index selects an entry.
  function automatic reg_t shared_value(input logic [SHARED_IW-1:0] index,
                                        input reg_t [NUM_SHARED_GLOBALS-1:0] globals);
    reg_t [(1<<SHARED_IW)-1:0] padded;
    padded = '0;
    padded[NUM_SHARED_GLOBALS-1:0] = globals;
    return padded[index];
  endfunction

  function automatic reg_t source_value(
      input logic [OPERAND_W-1:0] address, input reg_t register_value,
      // Operands read some packet fields only
      /* verilator lint_off UNUSEDSIGNAL */
      input packet_info_t info,
      /* verilator lint_on UNUSEDSIGNAL */
      input offset_t offset, input logic [63:0] window, input reg_t searches,
      input logic [IMM_W-1:0] immediate, input reg_t [NUM_SHARED_GLOBALS-1:0] globals);
    if (address < REG_LIMIT) begin
      return register_value;
    end
    if (address < SHARED_LIMIT) begin
      return shared_value(SHARED_IW'(address - REG_LIMIT), globals);
    end
    unique case (address)
      SRC_IMMEDIATE:   return REG_W'($signed(immediate));
      SRC_WINDOW_HIGH: return window[63:32];
      SRC_WINDOW_LOW:  return window[31:0];
      SRC_LENGTH:      return REG_W'(info.length);
      SRC_OFFSET:      return REG_W'(offset);
      SRC_L3_OFFSET:   return REG_W'(info.l3_offset);
      SRC_L4_OFFSET:   return REG_W'(info.l4_offset);
      SRC_PAYLOAD:     return REG_W'(info.payload_offset);
      SRC_PORT:        return REG_W'(info.port);
      SRC_TIME_LOW:    return info.arrival_time[31:0];
      SRC_TIME_HIGH:   return info.arrival_time[63:32];
      SRC_CLASS:       return REG_W'(info.flow_class);
      SRC_SEARCHES:    return searches;
      default:         return '0;
    endcase
  endfunction

  // Register addresses go to the register file with the result, and the
  // values come back in the next cycle
  assign operand_index_a = register_index(result_action.src_a);
  assign operand_index_b = register_index(result_action.src_b);

  logic             o_valid_q;
  logic    [TW-1:0] o_tag_q;
  logic             o_hit_q;
  // Fields not needed after decode
  /* verilator lint_off UNUSEDSIGNAL */
  action_t          o_action_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg_t             o_a_q;
  reg_t             o_b_q;
  logic             o_subtract_q;
  logic    [  15:0] o_budget_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_valid_q <= 1'b0;
    end else begin
      o_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      o_tag_q <= r_tag_q;
      o_hit_q <= r_hit_q;
      o_action_q <= r_action_q;
      o_subtract_q <= (r_action_q.opcode == OP_SUB) || (r_action_q.opcode == OP_CMP);
      o_budget_q <= programs[thread_bank[r_tag_q]].search_budget;
      o_a_q <= source_value(
          r_action_q.src_a,
          register_a,
          packet_info[r_tag_q],
          offset_q[r_tag_q],
          window_data[r_tag_q],
          searches_q[r_tag_q],
          r_action_q.immediate,
          shared_globals
      );
      o_b_q <= source_value(
          r_action_q.src_b,
          register_b,
          packet_info[r_tag_q],
          offset_q[r_tag_q],
          window_data[r_tag_q],
          searches_q[r_tag_q],
          r_action_q.immediate,
          shared_globals
      );
    end
  end

  // ===========================================================================
  // ALU, seek and control
  // ===========================================================================

  // Seeks and snap read some packet fields only
  /* verilator lint_off UNUSEDSIGNAL */
  packet_info_t o_info;
  /* verilator lint_on UNUSEDSIGNAL */
  key_state_t   o_key;
  stack_state_t o_stack;
  offset_t      o_offset;

  assign o_info   = packet_info[o_tag_q];
  assign o_key    = key_q[o_tag_q];
  assign o_stack  = stack_q[o_tag_q];
  assign o_offset = offset_q[o_tag_q];

  // ALU
  reg_t alu_result;
  logic alu_write;
  logic alu_flags_valid;
  logic alu_zero;
  logic alu_carry;
  logic alu_negative;
  logic alu_overflow;

  jm_engine_alu u_alu (
      .opcode       (o_action_q.opcode),
      .subtract     (o_subtract_q),
      .operand_a    (o_a_q),
      .operand_b    (o_b_q),
      .result       (alu_result),
      .write        (alu_write),
      .flags_valid  (alu_flags_valid),
      .flag_zero    (alu_zero),
      .flag_carry   (alu_carry),
      .flag_negative(alu_negative),
      .flag_overflow(alu_overflow)
  );

  // Offset, key, stack and packet end
  logic                         dest_writable;
  offset_t                      next_offset;
  len_t                         next_snap;
  logic         [TIMEOUT_W-1:0] next_timeout;
  key_state_t                   next_key;
  stack_state_t                 next_stack;
  logic                         stack_error;
  logic                         end_packet;
  end_reason_e                  end_reason;

  jm_engine_control u_control (
      .action       (o_action_q),
      .info         (o_info),
      .hit          (o_hit_q),
      .operand_a    (o_a_q),
      .key          (o_key),
      .stack        (o_stack),
      .offset       (o_offset),
      .searches     (searches_q[o_tag_q]),
      .search_budget(o_budget_q),
      .dest_writable(dest_writable),
      .next_offset  (next_offset),
      .next_snap    (next_snap),
      .next_timeout (next_timeout),
      .next_key     (next_key),
      .next_stack   (next_stack),
      .stack_error  (stack_error),
      .end_packet   (end_packet),
      .end_reason   (end_reason)
  );

  // ===========================================================================
  // Write-back register
  // ===========================================================================

  logic                         a_valid_q;
  logic         [       TW-1:0] a_tag_q;
  logic                         a_hit_q;
  opcode_e                      a_opcode_q;
  logic         [    IMM_W-1:0] a_immediate_q;
  logic                         a_end_q;
  end_reason_e                  a_reason_q;
  logic                         a_stack_error_q;
  reg_t                         a_result_q;
  logic                         a_write_q;
  logic         [       RW-1:0] a_dest_q;
  logic                         a_flags_valid_q;
  logic         [          3:0] a_flags_q;
  offset_t                      a_offset_q;
  logic                         a_end_of_packet_q;
  len_t                         a_length_q;
  logic         [        T-1:0] a_select_q;
  len_t                         a_snap_q;
  logic         [TIMEOUT_W-1:0] a_timeout_q;
  reg_t                         a_value_q;
  // Flags and end of packet come from their own registers
  /* verilator lint_off UNUSEDSIGNAL */
  key_state_t                   a_key_q;
  /* verilator lint_on UNUSEDSIGNAL */
  stack_state_t                 a_stack_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= o_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (o_valid_q) begin
      a_tag_q           <= o_tag_q;
      a_hit_q           <= o_hit_q;
      a_opcode_q        <= o_action_q.opcode;
      a_immediate_q     <= o_action_q.immediate;
      a_end_q           <= end_packet;
      a_reason_q        <= end_reason;
      a_stack_error_q   <= stack_error;
      a_result_q        <= alu_result;
      a_write_q         <= alu_write && dest_writable;
      a_dest_q          <= RW'(o_action_q.dest);
      a_flags_valid_q   <= alu_flags_valid;
      a_flags_q         <= {alu_zero, alu_carry, alu_negative, alu_overflow};
      a_offset_q        <= next_offset;
      a_end_of_packet_q <= (next_offset >= OFFSET_W'(o_info.length));
      a_length_q        <= o_info.length;
      a_select_q        <= T'(1) << o_tag_q;
      a_snap_q          <= next_snap;
      a_timeout_q       <= next_timeout;
      a_value_q         <= o_a_q;
      a_key_q           <= next_key;
      a_stack_q         <= next_stack;
    end
  end

  // ===========================================================================
  // Write-back
  // ===========================================================================

  // One thread issues per cycle, so one incrementer serves every count
  reg_t issue_searches;

  assign issue_searches = searches_q[issue_thread] + 1'b1;

  logic write_back;
  logic apply;

  // A miss or a stack error applies nothing of its result
  assign write_back            = a_valid_q;
  assign apply                 = a_valid_q && a_hit_q && !a_stack_error_q;

  assign register_write        = apply && a_write_q;
  assign register_write_thread = a_tag_q;
  assign register_write_index  = a_dest_q;
  assign register_write_data   = a_result_q;

  assign seek_valid            = write_back && !a_end_q;
  assign seek_thread           = a_tag_q;
  assign seek_select           = a_select_q;
  assign seek_offset           = a_offset_q;
  assign seek_length           = a_length_q;
  assign finish_valid          = write_back && a_end_q;
  assign finish_select         = a_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        busy_q[thread]      <= 1'b0;
        searching_q[thread] <= 1'b0;
        done_q[thread]      <= 1'b0;
        event_q[thread]     <= 1'b0;
      end
    end else begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        if (start_valid && (start_thread == TW'(thread))) begin
          busy_q[thread] <= 1'b1;
        end else if (free_valid && (free_thread == TW'(thread))) begin
          busy_q[thread] <= 1'b0;
        end

        if (issue_valid && (issue_thread == TW'(thread))) begin
          searching_q[thread] <= 1'b1;
        end else if (write_back && (a_tag_q == TW'(thread))) begin
          searching_q[thread] <= 1'b0;
        end

        if (write_back && a_end_q && (a_tag_q == TW'(thread))) begin
          done_q[thread] <= 1'b1;
        end else if (free_valid && (free_thread == TW'(thread))) begin
          done_q[thread] <= 1'b0;
        end

        if (apply && (a_opcode_q == OP_EVENT) && (a_tag_q == TW'(thread))) begin
          event_q[thread] <= 1'b1;
        end else if (event_taken_valid && (event_taken_thread == TW'(thread))) begin
          event_q[thread] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (start_valid && (start_thread == TW'(thread))) begin
        key_q[thread]                 <= '0;
        key_q[thread].state           <= start_entry.state;
        key_q[thread].channel         <= start_entry.channel;
        key_q[thread].event_code      <= START_EVENT;
        key_q[thread].end_of_packet   <= (start_length == '0);
        offset_q[thread]              <= '0;
        stack_q[thread]               <= '0;
        stack_q[thread].timeout       <= start_ctx.timeout;
        stack_q[thread].saved         <= '{channel: start_ctx.channel, state: start_ctx.state};
        stack_q[thread].saved_depth   <= start_ctx.depth;
        stack_q[thread].saved_frames  <= start_ctx.frames;
        outcome_q[thread]             <= '0;
        outcome_q[thread].snap_length <= start_length;
        searches_q[thread]            <= '0;
      end else begin
        if (issue_valid && (issue_thread == TW'(thread))) begin
          searches_q[thread] <= issue_searches;
        end

        if (write_back && (a_tag_q == TW'(thread))) begin
          outcome_q[thread].reason <= a_reason_q;
          if (apply) begin
            offset_q[thread]            <= a_offset_q;
            key_q[thread].end_of_packet <= a_end_of_packet_q;
            if (a_flags_valid_q) begin
              {key_q[thread].flag_zero, key_q[thread].flag_carry, key_q[thread].flag_negative,
               key_q[thread].flag_overflow} <= a_flags_q;
            end
            key_q[thread].state      <= a_key_q.state;
            key_q[thread].channel    <= a_key_q.channel;
            key_q[thread].event_code <= a_key_q.event_code;
            stack_q[thread]          <= a_stack_q;

            // Actions
            unique case (a_opcode_q)
              OP_KEEP: begin
                outcome_q[thread].keep <= 1'b1;
                outcome_q[thread].explicit_verdict <= 1'b1;
                outcome_q[thread].ring_from_hash <= a_immediate_q[KEEP_RING_FROM_HASH];
                outcome_q[thread].ring             <= a_immediate_q[KEEP_RING_FROM_HASH]
                                                      ? packet_info[thread].hash_ring
                                                      : a_immediate_q[RING_W-1:0];
              end
              OP_DROP: begin
                outcome_q[thread].keep             <= 1'b0;
                outcome_q[thread].explicit_verdict <= 1'b1;
              end
              OP_SNAP: outcome_q[thread].snap_length <= a_snap_q;
              OP_TIMEOUT: begin
                stack_q[thread].timeout <= a_timeout_q;
              end
              OP_EVENT: begin
                capture_q[thread] <= '{
                    value: a_value_q,
                    state: key_q[thread].state,
                    channel: key_q[thread].channel,
                    event_code: key_q[thread].event_code
                };
              end
              default: ;
            endcase
          end
        end
      end
    end
  end

  // ===========================================================================
  // Register file
  // ===========================================================================

  jm_engine_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .load_valid    (start_valid),
      .load_thread   (start_thread),
      .load_flow_regs(start_ctx.regs),
      .read_valid    (result_valid),
      .read_thread   (TW'(result_tag)),
      .read_index_a  (operand_index_a),
      .read_index_b  (operand_index_b),
      .read_data_a   (register_a),
      .read_data_b   (register_b),
      .write_valid   (register_write),
      .write_thread  (register_write_thread),
      .write_index   (register_write_index),
      .write_data    (register_write_data),
      .flow_regs     (flow_regs),
      .packet_globals(packet_globals)
  );

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      busy[thread] = busy_q[thread];
      ready[thread]         = busy_q[thread] && !done_q[thread] && !searching_q[thread]
                              && !event_q[thread] && window_valid[thread];
      key_state[thread] = key_q[thread];
      event_pending[thread] = event_q[thread];
      event_capture[thread] = capture_q[thread];
      // Reads still out for the packet must return before it is released
      done[thread] = done_q[thread] && !event_q[thread] && window_quiet[thread];
      outcome[thread] = outcome_q[thread];
      stack_state[thread] = stack_q[thread];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The ALU's subtract select is decoded a stage ahead of its opcode
  subtract_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      o_valid_q |-> o_subtract_q == ((o_action_q.opcode == OP_SUB) || (o_action_q.opcode == OP_CMP)))
  else $error("%m: subtract select disagrees with opcode %0d", o_action_q.opcode);

  result_for_searching_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> (32'(result_tag) < T) && searching_q[TW'(result_tag)])
  else $error("%m: result for thread %0d without a search in flight", result_tag);

  issue_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> ready[issue_thread])
  else $error("%m: search issued for thread %0d that is not ready", issue_thread);

  start_only_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy_q[start_thread])
  else $error("%m: hand-off to busy thread %0d", start_thread);

  free_only_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_valid |-> busy_q[free_thread] && done_q[free_thread] && !event_q[free_thread])
  else $error("%m: thread %0d freed before its packet ended", free_thread);

  event_taken_only_when_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_taken_valid |-> event_q[event_taken_thread])
  else $error("%m: event taken from thread %0d with none pending", event_taken_thread);

  for (genvar thread = 0; thread < T; thread++) begin : g_thread_checks
    stack_depth_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[thread] |-> (stack_q[thread].depth <= FULL_STACK))
    else $error("%m: stack depth %0d of thread %0d out of range", stack_q[thread].depth, thread);

    flow_base_below_depth :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy_q[thread] && stack_q[thread].flow_active |->
        (stack_q[thread].flow_base != '0) && (stack_q[thread].flow_base <= stack_q[thread].depth))
    else $error("%m: flow frame of thread %0d outside the stack", thread);

    one_search_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        searching_q[thread] |-> !(issue_valid && (issue_thread == TW'(thread))))
    else $error("%m: second search in flight on thread %0d", thread);

    idle_thread_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        !busy_q[thread] |-> !searching_q[thread] && !event_q[thread] && !done_q[thread])
    else $error("%m: free thread %0d holds work", thread);
  end
`endif

endmodule
