// =============================================================================
// jm_engine.sv : sixteen threads, search issue, ALU and actions
// =============================================================================

module jm_engine
  import jm_pkg::*;
  import jm_engine_pkg::*;
#(
    parameter jm_cfg_t     CFG          = JM_CFG_FULL,
    parameter int unsigned ENGINE       = 0,
    parameter type         handoff_in_t = handoff_t,
    parameter type         retire_out_t = retire_t,
    parameter type         verdict_t_   = verdict_msg_t,
    parameter type         read_t       = buf_read_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input bank_t                                                      active_bank,
    input program_cfg_t [     PROGRAM_BANKS-1:0]                      programs,
    input class_start_t [     PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start,
    input reg_t         [NUM_SHARED_GLOBALS-1:0]                      shared_globals,

    // Packets from dispatch
    input  logic        handoff_valid,
    output logic        handoff_ready,
    input  handoff_in_t handoff,

    // Program store search port
    output logic                      search_valid,
    output search_key_t               search_key,
    output bank_t                     search_bank,
    output thread_t                   search_tag,
    input  logic                      search_hold,
    input  logic                      result_valid,
    input  thread_t                   result_tag,
    input  logic                      result_hit,
    // Results are applied by action, the entry index is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ENTRY_W-1:0] result_index,
    /* verilator lint_on UNUSEDSIGNAL */
    input  action_t                   result_action,

    // Packet buffer reads for the window
    output logic               read_valid,
    input  logic               read_ready,
    output read_t              read_req,
    input  logic               read_data_valid,
    input  logic  [BEAT_W-1:0] read_data,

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

    // Status
    output logic          [CFG.threads_per_engine-1:0] thread_busy,
    output bank_t         [CFG.threads_per_engine-1:0] thread_bank,
    output bank_t                                      engine_bank,
    output engine_stats_t                              stats
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned T = CFG.threads_per_engine;
  localparam int unsigned TW = (T > 1) ? $clog2(T) : 1;
  localparam int unsigned CLASS_INDEX_W = $clog2(CFG.num_classes);

  // ===========================================================================
  // Hand-off
  // ===========================================================================

  logic         [ T-1:0] busy;
  logic         [ T-1:0] free;
  logic                  start_valid;
  logic         [TW-1:0] start_thread;
  packet_info_t [ T-1:0] packet_info;
  class_start_t          start_class;

  // Lowest free thread takes the packet
  assign free          = ~busy;
  assign handoff_ready = (free != '0);
  assign start_valid   = handoff_valid && handoff_ready;

  always_comb begin
    start_thread = '0;
    for (int thread = T - 1; thread >= 0; thread--) begin
      if (free[thread]) begin
        start_thread = TW'(thread);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (start_valid && (start_thread == TW'(thread))) begin
        packet_info[thread] <= '{
            length: handoff.packet.length,
            l3_offset: handoff.packet.parse.l3_offset,
            l4_offset: handoff.packet.parse.l4_offset,
            payload_offset: handoff.packet.parse.payload_offset,
            port: handoff.packet.id[PKT_ID_W-1-:PORT_W],
            arrival_time: handoff.packet.arrival_time,
            flow_class: handoff.packet.parse.flow_class,
            hash_ring: handoff.packet.parse.sym_hash[RING_W-1:0],
            id: handoff.packet.id,
            seq: handoff.packet.seq,
            flow_index: handoff.flow.flow_index,
            has_flow: handoff.has_flow
        };
      end
    end
  end

  assign thread_busy = busy;

  // ===========================================================================
  // Program bank
  // ===========================================================================

  bank_t                         engine_bank_q;
  bank_t     [            T-1:0] thread_bank_q;
  program_t                      start_number;
  logic      [CLASS_INDEX_W-1:0] start_class_index;
  logic                          start_restart;
  logic                          start_resume;
  flow_ctx_t                     start_context;

  // A thread's bank loads at the edge that sets its busy bit, so the
  // register block sees both together: a thread that took the old bank shows
  // busy no later than the engine shows the new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_bank_q <= '0;
      thread_bank_q <= '0;
    end else begin
      engine_bank_q <= active_bank;
      for (int unsigned thread = 0; thread < T; thread++) begin
        if (start_valid && (start_thread == TW'(thread))) begin
          thread_bank_q[thread] <= engine_bank_q;
        end
      end
    end
  end

  assign engine_bank = engine_bank_q;
  assign thread_bank = thread_bank_q;

  // Class entry and program of the bank taken
  assign start_class_index = handoff.packet.parse.flow_class[9:6];
  assign start_class = class_start[engine_bank_q][start_class_index];
  assign start_number = programs[engine_bank_q].number;

  // A new context, or one last run under another program, starts over
  assign start_restart = handoff.flow.new_flow || (handoff.flow.program_number != start_number);
  assign start_resume = handoff.has_flow && !start_restart;

  // Context the thread starts from, also for a null context
  always_comb begin
    start_context = handoff.flow.ctx;
    if (!start_resume) begin
      start_context         = '0;
      start_context.timeout = handoff.flow.ctx.timeout;
      start_context.state   = start_class.new_flow.state;
      start_context.channel = start_class.new_flow.channel;
    end
  end

  // ===========================================================================
  // Window
  // ===========================================================================

  logic    [ T-1:0]       window_valid;
  logic    [ T-1:0]       window_quiet;
  logic    [ T-1:0]       window_fresh;
  logic                   finish_valid;
  logic    [ T-1:0]       finish_select;
  logic    [ T-1:0][63:0] window_data;
  logic                   seek_valid;
  logic    [TW-1:0]       seek_thread;
  logic    [ T-1:0]       seek_select;
  offset_t                seek_offset;
  len_t                   seek_length;

  jm_window #(
      .CFG   (CFG),
      .read_t(read_t)
  ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_thread    (start_thread),
      .start_id        (handoff.packet.id),
      .start_first_cell(handoff.packet.first_cell),
      .start_length    (handoff.packet.length),
      .seek_valid      (seek_valid),
      .seek_thread     (seek_thread),
      .seek_select     (seek_select),
      .seek_offset     (seek_offset),
      .seek_length     (seek_length),
      .finish_valid    (finish_valid),
      .finish_select   (finish_select),
      .window_valid    (window_valid),
      .window_data     (window_data),
      .window_quiet    (window_quiet),
      .window_fresh    (window_fresh),
      .read_valid      (read_valid),
      .read_ready      (read_ready),
      .read_req        (read_req),
      .read_data_valid (read_data_valid),
      .read_data       (read_data)
  );

  // ===========================================================================
  // Execution
  // ===========================================================================

  logic           [ T-1:0]                         ready;
  logic                                            issue_valid;
  logic           [TW-1:0]                         issue_thread;
  key_state_t     [ T-1:0]                         key_state;
  logic           [ T-1:0]                         event_pending;
  event_capture_t [ T-1:0]                         event_capture;
  logic                                            event_taken_valid;
  logic           [TW-1:0]                         event_taken_thread;
  logic           [ T-1:0]                         done;
  outcome_t       [ T-1:0]                         outcome;
  stack_state_t   [ T-1:0]                         stack_state;
  reg_t           [ T-1:0][     NUM_FLOW_REGS-1:0] flow_regs;
  reg_t           [ T-1:0][NUM_PACKET_GLOBALS-1:0] packet_globals;
  logic                                            free_valid;
  logic           [TW-1:0]                         free_thread;

  jm_engine_exec #(
      .CFG(CFG)
  ) u_exec (
      .clk               (clk),
      .rst_n             (rst_n),
      .programs          (programs),
      .thread_bank       (thread_bank_q),
      .shared_globals    (shared_globals),
      .start_valid       (start_valid),
      .start_thread      (start_thread),
      .start_entry       (start_class.entry),
      .start_length      (handoff.packet.length),
      .start_ctx         (start_context),
      .packet_info       (packet_info),
      .issue_valid       (issue_valid),
      .issue_thread      (issue_thread),
      .result_valid      (result_valid),
      .result_tag        (result_tag),
      .result_hit        (result_hit),
      .result_action     (result_action),
      .window_valid      (window_valid),
      .window_quiet      (window_quiet),
      .window_data       (window_data),
      .seek_valid        (seek_valid),
      .seek_thread       (seek_thread),
      .seek_select       (seek_select),
      .seek_offset       (seek_offset),
      .seek_length       (seek_length),
      .finish_valid      (finish_valid),
      .finish_select     (finish_select),
      .ready             (ready),
      .busy              (busy),
      .key_state         (key_state),
      .event_pending     (event_pending),
      .event_capture     (event_capture),
      .event_taken_valid (event_taken_valid),
      .event_taken_thread(event_taken_thread),
      .done              (done),
      .outcome           (outcome),
      .stack_state       (stack_state),
      .flow_regs         (flow_regs),
      .packet_globals    (packet_globals),
      .free_valid        (free_valid),
      .free_thread       (free_thread)
  );

  // ===========================================================================
  // Search issue
  // ===========================================================================

  search_key_t [T-1:0] keys;

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      keys[thread] = '{
          data: window_data[thread],
          state: key_state[thread].state,
          channel: key_state[thread].channel,
          flow_class: packet_info[thread].flow_class,
          event_code: key_state[thread].event_code,
          flag_zero: key_state[thread].flag_zero,
          flag_carry: key_state[thread].flag_carry,
          flag_negative: key_state[thread].flag_negative,
          flag_overflow: key_state[thread].flag_overflow,
          end_of_packet: key_state[thread].end_of_packet,
          port: packet_info[thread].port,
          flow_valid: packet_info[thread].has_flow
      };
    end
  end

  jm_engine_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .ready       (ready),
      .fresh       (window_fresh),
      .keys        (keys),
      .banks       (thread_bank_q),
      .issue_valid (issue_valid),
      .issue_thread(issue_thread),
      .search_valid(search_valid),
      .search_key  (search_key),
      .search_bank (search_bank),
      .search_tag  (search_tag),
      .search_hold (search_hold)
  );

  // ===========================================================================
  // Retirement and events
  // ===========================================================================

  jm_engine_retire #(
      .CFG         (CFG),
      .retire_out_t(retire_out_t),
      .verdict_t_  (verdict_t_)
  ) u_retire (
      .clk               (clk),
      .rst_n             (rst_n),
      .programs          (programs),
      .thread_bank       (thread_bank_q),
      .start_valid       (start_valid),
      .start_thread      (start_thread),
      .start_packet      (handoff.packet),
      .start_line        (handoff.line),
      .start_new_flow    (handoff.flow.new_flow),
      .start_transient   (handoff.flow.transient),
      .packet_info       (packet_info),
      .key_state         (key_state),
      .done              (done),
      .outcome           (outcome),
      .stack_state       (stack_state),
      .flow_regs         (flow_regs),
      .packet_globals    (packet_globals),
      .event_pending     (event_pending),
      .event_capture     (event_capture),
      .free_valid        (free_valid),
      .free_thread       (free_thread),
      .event_taken_valid (event_taken_valid),
      .event_taken_thread(event_taken_thread),
      .retire_valid      (retire_valid),
      .retire_ready      (retire_ready),
      .retire            (retire),
      .verdict_valid     (verdict_valid),
      .verdict_ready     (verdict_ready),
      .verdict           (verdict),
      .event_valid       (event_valid),
      .event_ready       (event_ready),
      .event_record      (event_record),
      .stats             (stats)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  handoff_to_free_thread :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy[start_thread])
  else $error("%m: engine %0d handed a packet to busy thread %0d", ENGINE, start_thread);

  handoff_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      handoff_valid && !handoff_ready |=> handoff_valid)
  else $error("%m: engine %0d hand-off withdrawn before acceptance", ENGINE);

  busy_from_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |=> busy[$past(start_thread)])
  else $error("%m: engine %0d thread not busy after hand-off", ENGINE);

  handoff_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !$isunknown(
      handoff.packet.parse.flow_class
  ))
  else $error("%m: engine %0d hand-off with unknown flow class", ENGINE);

  search_bank_of_thread :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_valid |-> (32'(search_tag) < T) && (search_bank == thread_bank_q[TW'(search_tag)]))
  else $error("%m: engine %0d search of thread %0d in the wrong bank", ENGINE, search_tag);

  for (genvar thread = 0; thread < T; thread++) begin : g_thread_checks
    bank_from_engine :
    assert property (@(posedge clk) disable iff (!rst_n)
        start_valid && (start_thread == TW'(thread)) |=> thread_bank_q[thread] == $past(
        engine_bank_q
    ))
    else $error("%m: engine %0d thread %0d did not take the engine's bank", ENGINE, thread);

    bank_kept_while_busy :
    assert property (@(posedge clk) disable iff (!rst_n) busy[thread] && $past(
        busy[thread]
    ) |-> $stable(
        thread_bank_q[thread]
    ))
    else $error("%m: engine %0d thread %0d changed bank while busy", ENGINE, thread);
  end
`endif

endmodule
