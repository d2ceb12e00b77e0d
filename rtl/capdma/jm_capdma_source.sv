// =============================================================================
// jm_capdma_source.sv : record inputs and the two admission lanes
// =============================================================================

// FIFO levels and the arbiter's index are left open where only the handshake
// is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_source
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG       = JM_CFG_FULL,
    parameter  type         capture_t = capture_req_t,
    localparam int unsigned NR        = CFG.num_rings,
    localparam int unsigned NE        = CFG.num_engines,
    localparam int unsigned LANES     = ADMIT_LANES
) (
    input logic clk,
    input logic rst_n,

    // Ring selection and data area sizes
    input ring_t                 event_ring,
    input ring_t                 flow_end_ring,
    input ring_offset_t [NR-1:0] area,

    // Kept packets
    input  logic     [CAPTURE_LANES-1:0] capture_valid,
    output logic     [CAPTURE_LANES-1:0] capture_ready,
    input  capture_t [CAPTURE_LANES-1:0] capture,

    // Event and flow-end records
    input  logic             [NE-1:0] event_valid,
    output logic             [NE-1:0] event_ready,
    input  event_record_t    [NE-1:0] event_record,
    input  logic                      flow_end_valid,
    output logic                      flow_end_ready,
    input  flow_end_record_t          flow_end,

    // Records for the admission lanes
    output logic         [LANES-1:0]               pick_valid,
    output logic         [LANES-1:0][SOURCE_W-1:0] pick_source,
    output record_t      [LANES-1:0]               pick,
    output length_prep_t [LANES-1:0]               pick_prep,

    // Records lost for want of queue room
    output logic [NE-1:0] event_lost,
    output logic          flow_end_lost
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned CANDIDATES = CAPTURE_LANES + 3;
  localparam int unsigned MISC_DEPTH = 2;
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned UNIT_W = UNIT_BYTES * 8;

  // ===========================================================================
  // Input registers and ready
  // ===========================================================================

  logic                         running_q;
  logic                         capture_open_q;
  logic     [CAPTURE_LANES-1:0] capture_valid_q;
  capture_t [CAPTURE_LANES-1:0] capture_q;
  logic     [CAPTURE_LANES-1:0] capture_take;

  assign capture_take = capture_valid & capture_ready;

  // A ring takes one record per cycle. Two captures for one ring are admitted
  // in consecutive cycles, so the capture inputs pause for the second one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      capture_open_q  <= 1'b1;
      capture_valid_q <= '0;
    end else begin
      running_q       <= 1'b1;
      capture_open_q  <= !((&capture_take) && (capture[0].ring == capture[1].ring));
      capture_valid_q <= capture_take;
    end
  end

  always_ff @(posedge clk) begin
    capture_q <= capture;
  end

  // Event and flow-end inputs never wait. What cannot be queued is dropped
  // and counted.
  assign capture_ready  = {CAPTURE_LANES{running_q && capture_open_q}};
  assign event_ready    = {NE{running_q}};
  assign flow_end_ready = running_q;

  // ===========================================================================
  // Event and flow-end input registers
  // ===========================================================================

  // Records enter a plain register before their queues. The input's hold
  // padding then sits on a path with no logic and one load, not at both
  // entries of a queue.
  logic             [NE-1:0] event_valid_q;
  event_record_t    [NE-1:0] event_record_q;
  logic                      flow_end_valid_q;
  flow_end_record_t          flow_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid_q    <= '0;
      flow_end_valid_q <= 1'b0;
    end else begin
      event_valid_q    <= event_valid & event_ready;
      flow_end_valid_q <= flow_end_valid && flow_end_ready;
    end
  end

  always_ff @(posedge clk) begin
    event_record_q <= event_record;
    flow_end_q     <= flow_end;
  end

  // ===========================================================================
  // Event and flow-end queues
  // ===========================================================================

  logic             [NE-1:0] event_in_ready;
  logic             [NE-1:0] event_head_valid;
  event_record_t    [NE-1:0] event_head;
  logic             [NE-1:0] event_pop;
  logic             [NE-1:0] event_grant;
  logic                      event_grant_valid;
  logic                      event_stage_in_ready;
  logic                      event_stage_push;
  logic                      event_stage_valid;
  event_record_t             event_stage;
  logic                      event_take;
  logic                      flow_end_in_ready;
  logic                      flow_end_head_valid;
  flow_end_record_t          flow_end_head;
  logic                      flow_end_take;

  for (genvar engine = 0; engine < NE; engine++) begin : g_event
    jm_fifo #(
        .T    (event_record_t),
        .DEPTH(MISC_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (event_valid_q[engine]),
        .in_ready (event_in_ready[engine]),
        .in_data  (event_record_q[engine]),
        .out_valid(event_head_valid[engine]),
        .out_ready(event_pop[engine]),
        .out_data (event_head[engine]),
        .level    ()
    );
    assign event_lost[engine] = event_valid_q[engine] && !event_in_ready[engine];
  end

  // The arbiter fills a two-entry stage ahead of the lanes. Its grant then
  // ends at the stage's flops, off the lane select, and an event record
  // reaches the lanes one cycle later.
  jm_rr_arb #(
      .N(NE)
  ) u_event_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_head_valid),
      .advance    (event_stage_push),
      .grant      (event_grant),
      .grant_valid(event_grant_valid),
      .grant_index()
  );

  assign event_stage_push = event_grant_valid && event_stage_in_ready;
  assign event_pop = event_stage_push ? event_grant : '0;

  // The grant is one-hot, which keeps the select inside the engine count
  event_record_t event_pick;

  always_comb begin
    event_pick = '0;
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (event_grant[engine]) begin
        event_pick = event_pick | event_head[engine];
      end
    end
  end

  jm_fifo #(
      .T    (event_record_t),
      .DEPTH(MISC_DEPTH)
  ) u_event_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (event_grant_valid),
      .in_ready (event_stage_in_ready),
      .in_data  (event_pick),
      .out_valid(event_stage_valid),
      .out_ready(event_take),
      .out_data (event_stage),
      .level    ()
  );

  jm_fifo #(
      .T    (flow_end_record_t),
      .DEPTH(MISC_DEPTH)
  ) u_flow_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow_end_valid_q),
      .in_ready (flow_end_in_ready),
      .in_data  (flow_end_q),
      .out_valid(flow_end_head_valid),
      .out_ready(flow_end_take),
      .out_data (flow_end_head),
      .level    ()
  );

  assign flow_end_lost = flow_end_valid_q && !flow_end_in_ready;


  // ===========================================================================
  // Candidates and lanes
  // ===========================================================================

  // The held capture first, then the captures, a flow-end and an event record
  logic         [CANDIDATES-1:0]               candidate_valid;
  record_t      [CANDIDATES-1:0]               candidate;
  logic         [CANDIDATES-1:0][SOURCE_W-1:0] candidate_source;
  length_prep_t [CANDIDATES-1:0]               candidate_prep;
  logic                                        hold_next;
  logic                                        hold_valid_q;
  record_t                                     hold_q;

  always_comb begin
    for (int unsigned index = 0; index < CAPTURE_LANES; index++) begin
      logic [FRAME_UNIT_W-1:0] unit_total;
      unit_total = FRAME_UNIT_W'((32'(capture_q[index].captured_length) + UNIT_BYTES - 1) >> 5);
      candidate_valid[index+1] = capture_valid_q[index];
      candidate_source[index+1] = SOURCE_W'(index);
      candidate[index+1].kind = KIND_CAPTURE;
      candidate[index+1].ring = capture_q[index].ring;
      candidate[index+1].start = '0;
      candidate[index+1].size = RECORD_LEN_W'((32'(unit_total) + 1) << 5);
      candidate[index+1].frame_units = unit_total;
      candidate[index+1].captured_length = capture_q[index].captured_length;
      candidate[index+1].id = capture_q[index].id;
      candidate[index+1].first_cell = capture_q[index].first_cell;
      candidate[index+1].cell_count = capture_q[index].cell_count;
      candidate[index+1].payload = {{UNIT_W{1'b0}}, capture_q[index].trailer};
    end

    // Only the second capture of a pair is ever held
    candidate_valid[0] = hold_valid_q;
    candidate_source[0] = SOURCE_W'(CAPTURE_LANES - 1);
    candidate[0] = hold_q;

    candidate_valid[CAPTURE_LANES+1] = flow_end_head_valid;
    candidate_source[CAPTURE_LANES+1] = SOURCE_FLOW_END;
    candidate[CAPTURE_LANES+1] = '{
        kind: KIND_FLOW_END,
        ring: flow_end_ring,
        start: '0,
        size: RECORD_LEN_W'(2 * UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: flow_end_head
    };

    candidate_valid[CAPTURE_LANES+2] = event_stage_valid;
    candidate_source[CAPTURE_LANES+2] = SOURCE_EVENT;
    candidate[CAPTURE_LANES+2] = '{
        kind: KIND_EVENT,
        ring: event_ring,
        start: '0,
        size: RECORD_LEN_W'(UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: {{UNIT_W{1'b0}}, event_stage}
    };
  end

  // Record length against its ring's area, for every candidate at once and
  // ahead of the lane select
  always_comb begin
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      ring_offset_t size;
      ring_offset_t ring_area;
      size = ring_offset_t'(candidate[index].size);
      ring_area = area[candidate[index].ring[RING_IW-1:0]];
      candidate_prep[index].size_over = prefix_sum(ROOM_W'(size), ~ROOM_W'(ring_area), 1'b0);
      candidate_prep[index].skip_to_end = (size == ring_area) ? ring_area
          : offset_sub(ring_area, size);
      candidate_prep[index].skip_step = (size == ring_area) ? ring_area << 1 : ring_area;
    end
  end

  // Two lanes, never for one ring. A second capture for the ring of the first
  // is held for the next cycle, and flow-end and event records wait in their
  // queues.
  always_comb begin
    int unsigned used;
    used        = 0;
    pick_valid  = '0;
    pick_source = '0;
    pick        = '0;
    pick_prep   = '0;
    hold_next   = 1'b0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index]) begin
        if ((used < LANES) && !((used == 1) && (candidate[index].ring == pick[0].ring))) begin
          pick_valid[used] = 1'b1;
          pick_source[used] = candidate_source[index];
          pick[used] = candidate[index];
          pick_prep[used] = candidate_prep[index];
          used++;
        end else if (index == CAPTURE_LANES) begin
          hold_next = 1'b1;
        end
      end
    end
  end

  always_comb begin
    flow_end_take = 1'b0;
    event_take    = 1'b0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (pick_valid[index] && (pick_source[index] == SOURCE_FLOW_END)) begin
        flow_end_take = 1'b1;
      end
      if (pick_valid[index] && (pick_source[index] == SOURCE_EVENT)) begin
        event_take = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= hold_next;
    end
  end

  always_ff @(posedge clk) begin
    hold_q <= candidate[CAPTURE_LANES];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  capture_pause_only_after_pair :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !capture_ready[0] |-> $past(
      &capture_take
  ))
  else $error("%m: capture_ready dropped without a pair for one ring");

  hold_only_without_captures :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q |-> (capture_valid_q == '0))
  else $error("%m: held capture met new captures");
`endif

endmodule
