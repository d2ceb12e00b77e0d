// =============================================================================
// jm_engine_retire.sv : retirement, verdicts and event records
// =============================================================================

module jm_engine_retire
  import jm_pkg::*;
  import jm_engine_pkg::*;
#(
    parameter  jm_cfg_t     CFG          = JM_CFG_FULL,
    parameter  type         retire_out_t = retire_t,
    parameter  type         verdict_t_   = verdict_msg_t,
    localparam int unsigned T            = CFG.threads_per_engine,
    localparam int unsigned TW           = (T > 1) ? $clog2(T) : 1
) (
    input logic clk,
    input logic rst_n,

    // Program banks
    // The search budgets are read elsewhere
    /* verilator lint_off UNUSEDSIGNAL */
    input program_cfg_t [PROGRAM_BANKS-1:0] programs,
    /* verilator lint_on UNUSEDSIGNAL */
    input bank_t        [            T-1:0] thread_bank,

    // Packet record written at hand-off
    input logic           start_valid,
    input logic  [TW-1:0] start_thread,
    input pkt_t           start_packet,
    input line_t          start_line,
    input logic           start_new_flow,
    input logic           start_transient,

    // Thread state
    input packet_info_t   [T-1:0]                         packet_info,
    input key_state_t     [T-1:0]                         key_state,
    input logic           [T-1:0]                         done,
    input outcome_t       [T-1:0]                         outcome,
    input stack_state_t   [T-1:0]                         stack_state,
    input reg_t           [T-1:0][     NUM_FLOW_REGS-1:0] flow_regs,
    input reg_t           [T-1:0][NUM_PACKET_GLOBALS-1:0] packet_globals,
    input logic           [T-1:0]                         event_pending,
    input event_capture_t [T-1:0]                         event_capture,

    // Thread release
    output logic          free_valid,
    output logic [TW-1:0] free_thread,
    output logic          event_taken_valid,
    output logic [TW-1:0] event_taken_thread,

    // Retirement
    output logic        retire_valid,
    input  logic        retire_ready,
    output retire_out_t retire,
    output logic        verdict_valid,
    input  logic        verdict_ready,
    output verdict_t_   verdict,

    // Event records
    output logic          event_valid,
    input  logic          event_ready,
    output event_record_t event_record,

    // Statistics
    output engine_stats_t stats
);

  // ===========================================================================
  // Packet records
  // ===========================================================================

  typedef struct packed {
    pkt_t  packet;
    line_t line;
    logic  new_flow;
    logic  transient;
  } record_t;

  record_t record_write;
  record_t record_read;
  logic    pick;
  logic    [TW-1:0] pick_index;

  assign record_write = '{
          packet: start_packet,
          line: start_line,
          new_flow: start_new_flow,
          transient: start_transient
      };

  jm_ram_1r1w #(
      .DEPTH(T),
      .WIDTH($bits(record_t))
  ) u_records (
      .clk  (clk),
      .we   (start_valid),
      .waddr(start_thread),
      .wdata(record_write),
      .re   (pick),
      .raddr(pick_index),
      .rdata(record_read)
  );

  // ===========================================================================
  // Retirement pick
  // ===========================================================================

  logic          pick_valid_q;
  logic [TW-1:0] pick_thread_q;
  logic          out_busy_q;
  logic [TW-1:0] out_thread_q;
  logic          retire_valid_q;
  logic          verdict_valid_q;
  logic          out_complete;
  logic [ T-1:0] retire_request;
  logic [ T-1:0] pick_grant;
  logic          pick_grant_valid;
  logic [ T-1:0] picked_q;
  logic [ T-1:0] leaving_q;

  assign out_complete = out_busy_q && (!retire_valid_q || retire_ready)
                        && (!verdict_valid_q || verdict_ready);

  // Threads in the pick and output stages, one-hot
  // The requests are masked by these copies rather than by thread compares
  // behind pick_valid_q, whose load enables give it a large fan-out.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q  <= '0;
      leaving_q <= '0;
    end else begin
      picked_q <= pick ? pick_grant : '0;
      if (pick_valid_q) begin
        leaving_q <= picked_q;
      end else if (out_complete) begin
        leaving_q <= '0;
      end
    end
  end

  assign retire_request = done & ~picked_q & ~leaving_q;

  jm_rr_arb #(
      .N(T)
  ) u_pick_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (retire_request),
      .advance    (pick),
      .grant      (pick_grant),
      .grant_valid(pick_grant_valid),
      .grant_index(pick_index)
  );

  // One packet at a time moves from pick to the output stage
  assign pick = pick_grant_valid && !pick_valid_q && (!out_busy_q || out_complete);

  // ===========================================================================
  // Retire and verdict contents
  // ===========================================================================

  // Context save: inside the flow layer the current frame and the frames
  // above the flow frame are kept, otherwise the saved frame stands.
  flow_ctx_t saved_context;

  always_comb begin
    stack_state_t                     stack;
    // The context takes state and channel only
    /* verilator lint_off UNUSEDSIGNAL */
    key_state_t                       key;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         [STACK_COUNT_W-1:0] above;
    stack = stack_state[pick_thread_q];
    key   = key_state[pick_thread_q];
    above = stack.depth - stack.flow_base;

    saved_context.timeout = stack.timeout;
    saved_context.regs    = flow_regs[pick_thread_q];
    if (stack.flow_active) begin
      saved_context.state   = key.state;
      saved_context.channel = key.channel;
      saved_context.depth   = DEPTH_W'(above);
      saved_context.frames  = '0;
      for (int unsigned saved = 0; saved < SAVED_FRAMES; saved++) begin
        for (int unsigned slot = 1; slot < STACK_DEPTH; slot++) begin
          if ((saved < 32'(above)) && (32'(stack.flow_base) + saved == slot)) begin
            saved_context.frames[saved] = stack.frames[slot];
          end
        end
      end
    end else begin
      saved_context.state   = stack.saved.state;
      saved_context.channel = stack.saved.channel;
      saved_context.depth   = stack.saved_depth;
      saved_context.frames  = stack.saved_frames;
    end
  end

  verdict_t     verdict_value;
  bank_t        pick_bank;
  // The search budget is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  program_cfg_t pick_program;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pick_bank    = thread_bank[pick_thread_q];
  assign pick_program = programs[pick_bank];

  always_comb begin
    outcome_t result;
    result = outcome[pick_thread_q];
    verdict_value = '{
        keep: result.keep,
        explicit_verdict: result.explicit_verdict,
        reason: result.reason,
        ring_from_hash: result.ring_from_hash,
        ring: result.ring,
        snap_length: result.snap_length
    };
    if (result.reason == END_STACK) begin
      verdict_value.keep             = 1'b0;
      verdict_value.explicit_verdict = 1'b0;
    end else if (!result.explicit_verdict) begin
      verdict_value.keep = pick_program.default_keep;
    end
    if (!verdict_value.keep) begin
      verdict_value.ring_from_hash = 1'b0;
      verdict_value.ring           = '0;
    end
  end

  retire_out_t retire_q;
  verdict_t_   verdict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q    <= 1'b0;
      out_busy_q      <= 1'b0;
      retire_valid_q  <= 1'b0;
      verdict_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick;
      if (pick_valid_q) begin
        out_busy_q      <= 1'b1;
        retire_valid_q  <= 1'b1;
        verdict_valid_q <= 1'b1;
      end else begin
        if (out_complete) begin
          out_busy_q <= 1'b0;
        end
        if (retire_ready) begin
          retire_valid_q <= 1'b0;
        end
        if (verdict_ready) begin
          verdict_valid_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick) begin
      pick_thread_q <= pick_index;
    end
    if (pick_valid_q) begin
      out_thread_q            <= pick_thread_q;
      retire_q.has_flow       <= packet_info[pick_thread_q].has_flow;
      retire_q.line           <= record_read.line;
      retire_q.last_seen      <= packet_info[pick_thread_q].arrival_time;
      retire_q.program_number <= pick_program.number;
      retire_q.ctx            <= saved_context;
      verdict_q.packet        <= record_read.packet;
      verdict_q.verdict       <= verdict_value;
      verdict_q.flow_index    <= packet_info[pick_thread_q].flow_index;
      verdict_q.new_flow      <= record_read.new_flow;
      verdict_q.transient     <= record_read.transient;
      verdict_q.bank          <= pick_bank;
      verdict_q.globals       <= packet_globals[pick_thread_q];
    end
  end

  assign retire_valid  = retire_valid_q;
  assign retire        = retire_q;
  assign verdict_valid = verdict_valid_q;
  assign verdict       = verdict_q;
  assign free_valid    = out_complete;
  assign free_thread   = out_thread_q;

  // ===========================================================================
  // Event records
  // ===========================================================================

  // A record once shown is held on its thread until accepted
  logic          event_lock_q;
  logic [TW-1:0] event_lock_thread_q;
  // The index selects, the one-hot grant is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ T-1:0] event_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          event_grant_valid;
  logic [TW-1:0] event_grant_index;
  logic [TW-1:0] event_thread;

  jm_rr_arb #(
      .N(T)
  ) u_event_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_pending),
      .advance    (event_valid && event_ready && !event_lock_q),
      .grant      (event_grant),
      .grant_valid(event_grant_valid),
      .grant_index(event_grant_index)
  );

  assign event_thread = event_lock_q ? event_lock_thread_q : event_grant_index;
  assign event_valid  = event_lock_q || event_grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_lock_q <= 1'b0;
    end else if (event_ready) begin
      event_lock_q <= 1'b0;
    end else if (event_valid) begin
      event_lock_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!event_lock_q) begin
      event_lock_thread_q <= event_grant_index;
    end
  end

  always_comb begin
    // Event records take some packet fields only
    /* verilator lint_off UNUSEDSIGNAL */
    packet_info_t   info;
    /* verilator lint_on UNUSEDSIGNAL */
    event_capture_t capture;
    bank_t          bank;
    info = packet_info[event_thread];
    capture = event_capture[event_thread];
    bank = thread_bank[event_thread];
    event_record = '{
        arrival_time: info.arrival_time,
        flow_index: info.has_flow ? 32'(info.flow_index) : '1,
        value: capture.value,
        state: capture.state,
        channel: capture.channel,
        event_code: capture.event_code,
        program_number: programs[bank].number,
        packet: info.id,
        port: info.port,
        reserved_b: '0,
        bank: bank,
        seq: info.seq,
        reserved_c: '0
    };
  end

  assign event_taken_valid  = event_valid && event_ready;
  assign event_taken_thread = event_thread;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats <= '0;
    end else begin
      stats <= '0;
      if (verdict_valid_q && verdict_ready) begin
        stats.finished <= 1'b1;
        stats.kept <= verdict_q.verdict.keep;
        stats.dropped <= !verdict_q.verdict.keep;
        stats.default_verdict <= !verdict_q.verdict.explicit_verdict
                                 && (verdict_q.verdict.reason != END_STACK);
        stats.no_match <= (verdict_q.verdict.reason == END_NO_MATCH);
        stats.budget <= (verdict_q.verdict.reason == END_BUDGET);
        stats.stack_error <= (verdict_q.verdict.reason == END_STACK);
      end
      stats.event_record <= event_valid && event_ready;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [T-1:0] retired_q;

  // One retirement per hand-off
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        if (start_valid && (start_thread == TW'(thread))) begin
          retired_q[thread] <= 1'b0;
        end else if (retire_valid && retire_ready && (out_thread_q == TW'(thread))) begin
          retired_q[thread] <= 1'b1;
        end
      end
    end
  end

  pick_copies_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      (picked_q == (pick_valid_q ? (T'(1) << pick_thread_q) : '0))
      && (leaving_q == (out_busy_q ? (T'(1) << out_thread_q) : '0)))
  else $error("%m: one-hot pick or output thread disagrees with its number");

  retire_once_per_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid_q |-> !retired_q[out_thread_q])
  else $error("%m: second retirement for thread %0d", out_thread_q);

  retired_thread_not_restarted :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && out_busy_q |-> (start_thread != out_thread_q))
  else $error("%m: hand-off to thread %0d while it retires", start_thread);

  event_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      event_valid && !event_ready |=> event_valid && $stable(
      event_record
  ))
  else $error("%m: event record changed before it was accepted");

  retire_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid && !retire_ready |=> retire_valid && $stable(
      retire
  ))
  else $error("%m: retirement changed before it was accepted");

  verdict_held_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      verdict_valid && !verdict_ready |=> verdict_valid && $stable(
      verdict
  ))
  else $error("%m: verdict changed before it was accepted");

  no_retire_with_event_pending :
  assert property (@(posedge clk) disable iff (!rst_n) out_busy_q |-> !event_pending[out_thread_q])
  else $error("%m: thread %0d retires with an event record pending", out_thread_q);
`endif

endmodule
