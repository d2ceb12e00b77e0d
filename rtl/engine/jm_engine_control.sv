// =============================================================================
// jm_engine_control.sv : next offset, key, stack and packet end
// =============================================================================

module jm_engine_control
  import jm_pkg::*;
  import jm_engine_pkg::*;
(
    // Result in its operand stage
    // Some action and packet fields are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input action_t             action,
    input packet_info_t        info,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                hit,
    input reg_t                operand_a,
    input key_state_t          key,
    input stack_state_t        stack,
    input offset_t             offset,
    input reg_t                searches,
    input logic         [15:0] search_budget,

    // Outcome
    output logic                         dest_writable,
    output offset_t                      next_offset,
    output len_t                         next_snap,
    output logic         [TIMEOUT_W-1:0] next_timeout,
    output key_state_t                   next_key,
    output stack_state_t                 next_stack,
    output logic                         stack_error,
    output logic                         end_packet,
    output end_reason_e                  end_reason
);

  // ===========================================================================
  // Constants
  // ===========================================================================

  localparam int unsigned REGS = NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS;
  localparam logic [OPERAND_W-1:0] REG_LIMIT = OPERAND_W'(REGS);
  localparam int unsigned MIN_SNAP = 64;
  localparam int unsigned MAX_TIMEOUT_SHIFT = 16;
  localparam logic [STACK_COUNT_W-1:0] FULL_STACK = STACK_COUNT_W'(STACK_DEPTH);

  // Destination
  always_comb begin
    logic [OPERAND_W-1:0] dest;
    dest = action.dest;
    if (dest < OPERAND_W'(NUM_FLOW_REGS)) begin
      dest_writable = info.has_flow;
    end else begin
      dest_writable = (dest < REG_LIMIT);
    end
  end

  // Seek
  function automatic offset_t saturate(input logic [OFFSET_W:0] sum);
    return sum[OFFSET_W] ? '1 : sum[OFFSET_W-1:0];
  endfunction


  always_comb begin
    offset_t amount;
    amount = action.seek_amount;
    unique case (action.seek_op)
      SEEK_HOLD: next_offset = offset;
      SEEK_FORWARD: next_offset = saturate({1'b0, offset} + {1'b0, amount});
      SEEK_ABSOLUTE: next_offset = amount;
      SEEK_L3: next_offset = saturate((OFFSET_W + 1)'(info.l3_offset) + {1'b0, amount});
      SEEK_L4: next_offset = saturate((OFFSET_W + 1)'(info.l4_offset) + {1'b0, amount});
      SEEK_PAYLOAD: next_offset = saturate((OFFSET_W + 1)'(info.payload_offset) + {1'b0, amount});
      SEEK_REGISTER: next_offset = saturate({1'b0, operand_a[OFFSET_W-1:0]} + {1'b0, amount});
      default: next_offset = OFFSET_W'(info.length);
    endcase
  end

  // Snap length and timeout

  always_comb begin
    logic [4:0] shift;
    if (operand_a >= REG_W'(info.length)) begin
      next_snap = info.length;
    end else if (operand_a < REG_W'(MIN_SNAP)) begin
      next_snap = (info.length < LEN_W'(MIN_SNAP)) ? info.length : LEN_W'(MIN_SNAP);
    end else begin
      next_snap = LEN_W'(operand_a);
    end
    shift = (action.immediate[4:0] > 5'(MAX_TIMEOUT_SHIFT))
            ? 5'(MAX_TIMEOUT_SHIFT) : action.immediate[4:0];
    next_timeout = TIMEOUT_W'(operand_a) << shift;
  end

  // Channel, state and stack

  always_comb begin
    frame_t                     caller;
    frame_t                     callee;
    logic   [  STACK_COUNT_W:0] flow_depth;
    logic                       flow_call;
    logic   [STACK_COUNT_W-1:0] depth;

    depth = stack.depth;
    caller = '{channel: key.channel, state: action.next_state};
    flow_call = (action.next_channel == FLOW_CHANNEL);
    flow_depth = (STACK_COUNT_W + 1)'(depth) + 1'b1 + (STACK_COUNT_W + 1)'(stack.saved_depth);

    next_key = key;
    next_key.state = action.next_state;
    next_key.event_code = action.next_event;
    next_stack = stack;
    stack_error = 1'b0;
    callee = '{channel: action.next_channel, state: '0};

    unique case (action.chan_op)
      CHAN_GOTO: next_key.channel = action.next_channel;

      CHAN_CALL: begin
        if (flow_call) begin
          // Resume the flow's saved frame with its saved frames above it. A
          // null context starts as the class's new-flow frame, so it takes
          // the same path.
          stack_error = stack.flow_active || (flow_depth > (STACK_COUNT_W + 1)'(STACK_DEPTH));
          callee = stack.saved;
          next_stack.depth = STACK_COUNT_W'(flow_depth);
          next_stack.flow_active = 1'b1;
          next_stack.flow_base = depth + 1'b1;
          for (int unsigned slot = 0; slot < STACK_DEPTH; slot++) begin
            if (STACK_COUNT_W'(slot) == depth) begin
              next_stack.frames[slot] = caller;
            end
            for (int unsigned saved = 0; saved < SAVED_FRAMES; saved++) begin
              if ((32'(depth) + 1 + saved == slot) && (saved < 32'(stack.saved_depth))) begin
                next_stack.frames[slot] = stack.saved_frames[saved];
              end
            end
          end
        end else begin
          stack_error      = (depth == FULL_STACK);
          next_stack.depth = depth + 1'b1;
          for (int unsigned slot = 0; slot < STACK_DEPTH; slot++) begin
            if (STACK_COUNT_W'(slot) == depth) begin
              next_stack.frames[slot] = caller;
            end
          end
        end
        next_key.channel = callee.channel;
        next_key.state   = callee.state;
      end

      CHAN_RETURN: begin
        stack_error      = (depth == '0);
        next_stack.depth = depth - 1'b1;
        for (int unsigned slot = 0; slot < STACK_DEPTH; slot++) begin
          if (STACK_COUNT_W'(slot + 1) == depth) begin
            next_key.channel = stack.frames[slot].channel;
            next_key.state   = stack.frames[slot].state;
          end
        end
        // Leaving the flow frame saves where the flow continues
        if (stack.flow_active && (depth == stack.flow_base)) begin
          next_stack.flow_active  = 1'b0;
          next_stack.saved        = caller;
          next_stack.saved_depth  = '0;
          next_stack.saved_frames = '0;
        end
      end

      default: ;
    endcase
  end

  // Packet end
  logic budget_reached;

  assign budget_reached = (search_budget != '0) && (searches >= REG_W'(search_budget));

  always_comb begin
    end_packet = 1'b1;
    if (!hit) begin
      end_reason = END_NO_MATCH;
    end else if (stack_error) begin
      end_reason = END_STACK;
    end else if (action.opcode == OP_FINISH) begin
      end_reason = END_FINISH;
    end else if (budget_reached) begin
      end_reason = END_BUDGET;
    end else begin
      end_reason = END_FINISH;
      end_packet = 1'b0;
    end
  end

endmodule
