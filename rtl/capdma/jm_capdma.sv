// =============================================================================
// jm_capdma.sv : capture rings, staging blocks and host writes
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     capture_t     = capture_req_t,
    parameter type     pair_t        = buf_pair_read_t,
    parameter type     release_req_t = release_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration and ring state
    // Only the ring selection and the idle time are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  block_cfg_t                       cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ring_cfg_t    [CFG.num_rings-1:0] ring_cfg,
    output ring_status_t [CFG.num_rings-1:0] ring_status,
    output logic         [CFG.num_rings-1:0] ring_irq,
    input  logic         [CFG.num_rings-1:0] ring_irq_clear,

    // Kept packets
    input  logic     [CAPTURE_LANES-1:0] capture_valid,
    output logic     [CAPTURE_LANES-1:0] capture_ready,
    input  capture_t [CAPTURE_LANES-1:0] capture,

    // Packet buffer reads
    output logic                 read_valid,
    input  logic                 read_ready,
    output pair_t                read_req,
    input  logic                 read_data_valid,
    input  logic  [2*BEAT_W-1:0] read_data,

    // Copied or refused packets back to the packet buffer
    output logic         [CAPTURE_LANES-1:0] release_valid,
    input  logic         [CAPTURE_LANES-1:0] release_ready,
    output release_req_t [CAPTURE_LANES-1:0] release_req,

    // Event and flow-end records
    input  logic             [CFG.num_engines-1:0] event_valid,
    output logic             [CFG.num_engines-1:0] event_ready,
    input  event_record_t    [CFG.num_engines-1:0] event_record,
    input  logic                                   flow_end_valid,
    output logic                                   flow_end_ready,
    input  flow_end_record_t                       flow_end,

    // Host AXI4 master, writes only
    output logic [   HOST_ID_W-1:0] m_host_awid,
    output logic [  AXI_ADDR_W-1:0] m_host_awaddr,
    output logic [             7:0] m_host_awlen,
    output logic [             2:0] m_host_awsize,
    output logic [             1:0] m_host_awburst,
    output logic                    m_host_awvalid,
    input  logic                    m_host_awready,
    output logic [  AXI_DATA_W-1:0] m_host_wdata,
    output logic [AXI_DATA_W/8-1:0] m_host_wstrb,
    output logic                    m_host_wlast,
    output logic                    m_host_wvalid,
    input  logic                    m_host_wready,
    input  logic [   HOST_ID_W-1:0] m_host_bid,
    input  logic [             1:0] m_host_bresp,
    input  logic                    m_host_bvalid,
    output logic                    m_host_bready,

    // Statistics
    output ring_stats_t [CFG.num_rings-1:0] stats,
    output stat_count_t                     ring_unknown,
    output logic                            bus_error
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned SB = CFG.staging_blocks;
  localparam int unsigned LANES = 2;
  localparam int unsigned CANDIDATES = CAPTURE_LANES + 3;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned DESC_DEPTH = desc_depth(CFG.max_bursts);
  localparam int unsigned DROP_DEPTH = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned MISC_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(SB + 1);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned STAGE_AW = $clog2(SB * BEATS_PER_BLOCK);
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned UNIT_W = UNIT_BYTES * 8;
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned ROOM_W = OFFSET32_W + 3;

  // Record sources: the two capture lanes, then flow-end and event records
  localparam logic [SOURCE_W-1:0] SOURCE_FLOW_END = SOURCE_W'(CAPTURE_LANES);
  localparam logic [SOURCE_W-1:0] SOURCE_EVENT = SOURCE_W'(CAPTURE_LANES + 1);

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_RUN,
    RING_DRAIN
  } ring_state_e;

  // Write side of a ring after an admission
  typedef struct packed {
    ring_offset_t position;
    ring_offset_t pass_end;
    ring_offset_t to_end;
  } ring_place_t;

  // Write side after a record placed at the current position (fit) or at the
  // start of the next pass. A pass starts on a multiple of the area, which is
  // at least 4 KB, so the record length only adds into the bits above 4 KB.
  function automatic ring_place_t place_after(ring_place_t place, ring_offset_t size,
                                              ring_offset_t area, ring_offset_t skip_to_end,
                                              ring_offset_t skip_step, logic fit);
    ring_place_t next;
    if (fit) begin
      next.position = place.position + size;
      next.pass_end = (size == place.to_end) ? place.pass_end + area : place.pass_end;
      next.to_end   = (size == place.to_end) ? area : place.to_end - size;
    end else begin
      next.position = {
        place.pass_end[OFFSET32_W-1:12] + (OFFSET32_W - 12)'(size[15:12]), size[11:0]
      };
      next.pass_end = place.pass_end + skip_step;
      next.to_end = skip_to_end;
    end
    return next;
  endfunction

  // Record length against the area of its ring
  typedef struct packed {
    logic [ROOM_W-1:0] size_over;
    ring_offset_t      skip_to_end;
    ring_offset_t      skip_step;
  } length_prep_t;

  // Ring state read ahead for a lane, with the record of the ring still
  // settling from the cycle before
  typedef struct packed {
    ring_offset_t       used;
    ring_offset_t       used_pass;
    ring_offset_t       desc_used;
    ring_offset_t       area;
    ring_offset_t       desc_area;
    logic [COUNT_W-1:0] pending;
    logic               run;
    logic               settle;
    logic               settle_skip;
    ring_offset_t       settle_size;
    ring_offset_t       settle_step;
    logic [ROOM_W-1:0]  size_over;
    ring_offset_t       skip_to_end;
    ring_offset_t       skip_step;
  } lane_view_t;

  // Sign of a sum that holds a limit as its negative less one, so it is set
  // when the rest is within the limit. The operands cannot make it wrap.
  function automatic logic fits_in(ring_offset_t a, ring_offset_t b, ring_offset_t c,
                                   logic [ROOM_W-1:0] rest);
    logic [ROOM_W-1:0] total;
    total = ROOM_W'(a) + ROOM_W'(b) + ROOM_W'(c) + rest;
    return total[ROOM_W-1];
  endfunction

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
  // Event and flow-end queues
  // ===========================================================================

  logic             [   NE-1:0] event_in_ready;
  logic             [   NE-1:0] event_head_valid;
  event_record_t    [   NE-1:0] event_head;
  logic             [   NE-1:0] event_pop;
  logic             [   NE-1:0] event_lost;
  logic             [   NE-1:0] event_grant;
  logic                         event_grant_valid;
  logic                         event_take;
  logic                         flow_end_in_ready;
  logic                         flow_end_head_valid;
  flow_end_record_t             flow_end_head;
  logic                         flow_end_take;
  logic                         flow_end_lost;

  for (genvar engine = 0; engine < NE; engine++) begin : g_event
    jm_fifo #(
        .T    (event_record_t),
        .DEPTH(MISC_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (event_valid[engine] && event_ready[engine]),
        .in_ready (event_in_ready[engine]),
        .in_data  (event_record[engine]),
        .out_valid(event_head_valid[engine]),
        .out_ready(event_pop[engine]),
        .out_data (event_head[engine]),
        .level    ()
    );
    assign event_lost[engine] = event_valid[engine] && event_ready[engine]
        && !event_in_ready[engine];
  end

  jm_rr_arb #(
      .N(NE)
  ) u_event_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (event_head_valid),
      .advance    (event_take),
      .grant      (event_grant),
      .grant_valid(event_grant_valid),
      .grant_index()
  );

  assign event_pop = event_take ? event_grant : '0;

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
      .T    (flow_end_record_t),
      .DEPTH(MISC_DEPTH)
  ) u_flow_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow_end_valid && flow_end_ready),
      .in_ready (flow_end_in_ready),
      .in_data  (flow_end),
      .out_valid(flow_end_head_valid),
      .out_ready(flow_end_take),
      .out_data (flow_end_head),
      .level    ()
  );

  assign flow_end_lost = flow_end_valid && flow_end_ready && !flow_end_in_ready;


  // ===========================================================================
  // Ring configuration copies
  // ===========================================================================

  // Read pointers and sizes are registered before use. The pointers are then
  // those of the cycle in which the record was offered. Enable takes a second
  // register, so that an idle ring has reset its write side to the new sizes
  // when it starts.
  logic [NR-1:0] enable_in_q;
  logic [NR-1:0] enable_q;
  ring_offset_t [NR-1:0] area_q;
  ring_offset_t [NR-1:0] desc_area_q;
  ring_offset_t [NR-1:0] data_read_q;
  ring_offset_t [NR-1:0] desc_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_in_q <= '0;
      enable_q    <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        enable_in_q[index] <= ring_cfg[index].enable;
      end
      enable_q <= enable_in_q;
    end
  end

  ring_t event_ring_q;
  ring_t flow_end_ring_q;

  always_ff @(posedge clk) begin
    event_ring_q    <= cfg.event_ring;
    flow_end_ring_q <= cfg.flow_end_ring;
    for (int unsigned index = 0; index < NR; index++) begin
      area_q[index]      <= ring_offset_t'(1) << ring_cfg[index].data_size_log2;
      desc_area_q[index] <= ring_offset_t'(1) << ring_cfg[index].desc_size_log2;
      data_read_q[index] <= ring_cfg[index].data_read;
      desc_read_q[index] <= ring_cfg[index].desc_read;
    end
  end

  // ===========================================================================
  // Ring admission state
  // ===========================================================================

  ring_state_e  [        NR-1:0]               ring_state_q;
  ring_offset_t [        NR-1:0]               admit_pos_q;
  ring_offset_t [        NR-1:0]               pass_end_q;
  ring_offset_t [        NR-1:0]               to_end_q;
  ring_offset_t [        NR-1:0]               admit_desc_q;
  ring_offset_t [        NR-1:0]               used_q;
  ring_offset_t [        NR-1:0]               used_pass_q;
  ring_offset_t [        NR-1:0]               desc_used_q;
  logic         [        NR-1:0][ COUNT_W-1:0] pending_q;
  logic         [        NR-1:0][ COUNT_W-1:0] in_copy_q;
  logic         [  CREDIT_W-1:0]               credit_q;
  logic                                        parity_q;
  logic         [        NR-1:0]               ring_restart;
  logic         [        NR-1:0]               ring_open;
  logic         [        NR-1:0]               ring_bursts_busy;
  logic         [        NR-1:0]               ring_draining;
  logic         [        NR-1:0]               ring_has_records;
  ring_place_t  [        NR-1:0]               ring_place;
  logic         [        NR-1:0]               ring_settling;
  logic         [     LANES-1:0][      NR-1:0] settle_q;
  ring_offset_t [     LANES-1:0]               last_read_q;
  logic         [     LANES-1:0]               admit;
  ring_place_t  [     LANES-1:0]               result_fit_place;
  ring_place_t  [     LANES-1:0]               result_skip_place;
  ring_offset_t [     LANES-1:0]               result_pass_step;
  logic         [     LANES-1:0]               result_skip;
  ring_place_t  [     LANES-1:0]               last_place;
  ring_place_t  [     LANES-1:0]               last_fit_place_q;
  ring_place_t  [     LANES-1:0]               last_skip_place_q;
  ring_offset_t [     LANES-1:0]               last_pass_step_q;
  logic         [     LANES-1:0]               last_skip_q;
  ring_offset_t [     LANES-1:0]               last_size_q;

  // ===========================================================================
  // Candidates and lanes
  // ===========================================================================

  // The held capture first, then the captures, a flow-end and an event record
  logic         [CANDIDATES-1:0]               candidate_valid;
  record_t      [CANDIDATES-1:0]               candidate;
  logic         [CANDIDATES-1:0][SOURCE_W-1:0] candidate_source;
  logic         [     LANES-1:0]               pick_valid;
  logic         [     LANES-1:0][SOURCE_W-1:0] pick_source;
  record_t      [     LANES-1:0]               pick;
  logic                                        hold_next;
  logic                                        hold_valid_q;
  record_t                                     hold_q;
  logic         [     LANES-1:0]               pick_forward;
  logic         [     LANES-1:0]               pick_forward_lane;
  ring_place_t  [     LANES-1:0]               pick_place;
  logic         [     LANES-1:0]               lane_valid;
  logic         [     LANES-1:0][SOURCE_W-1:0] lane_source;
  record_t      [     LANES-1:0]               lane;
  logic         [     LANES-1:0]               lane_forward_q;
  ring_place_t  [     LANES-1:0]               lane_forward_fit_place_q;
  ring_place_t  [     LANES-1:0]               lane_forward_skip_place_q;
  logic         [     LANES-1:0]               lane_forward_skip_q;
  ring_offset_t [     LANES-1:0]               lane_forward_size_q;
  ring_offset_t [     LANES-1:0]               lane_forward_step_q;
  ring_place_t  [     LANES-1:0]               lane_place;
  lane_view_t   [     LANES-1:0]               pick_view;
  length_prep_t [CANDIDATES-1:0]               candidate_prep;
  length_prep_t [     LANES-1:0]               pick_prep;
  lane_view_t   [     LANES-1:0]               lane_view;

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
        ring: flow_end_ring_q,
        start: '0,
        size: RECORD_LEN_W'(2 * UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: flow_end_head
    };

    candidate_valid[CAPTURE_LANES+2] = event_grant_valid;
    candidate_source[CAPTURE_LANES+2] = SOURCE_EVENT;
    candidate[CAPTURE_LANES+2] = '{
        kind: KIND_EVENT,
        ring: event_ring_q,
        start: '0,
        size: RECORD_LEN_W'(UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: {{UNIT_W{1'b0}}, event_pick}
    };
  end

  // Record length against its ring's area, for every candidate at once and
  // ahead of the lane select
  always_comb begin
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      ring_offset_t size;
      ring_offset_t area;
      size = ring_offset_t'(candidate[index].size);
      area = area_q[candidate[index].ring[RING_IW-1:0]];
      candidate_prep[index].size_over = ROOM_W'(size) + ~ROOM_W'(area);
      candidate_prep[index].skip_to_end = (size == area) ? area : area - size;
      candidate_prep[index].skip_step = (size == area) ? area << 1 : area;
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

  // Ring write side read ahead of admission. A lane now in admission on the
  // same ring is forwarded from its result in the next cycle instead.
  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      logic [RING_IW-1:0] ring;
      ring = pick[index].ring[RING_IW-1:0];
      pick_place[index] = ring_place[ring];
      pick_view[index] = '{
          used: used_q[ring],
          used_pass: used_pass_q[ring],
          desc_used: desc_used_q[ring],
          area: area_q[ring],
          desc_area: desc_area_q[ring],
          pending: pending_q[ring],
          run: enable_q[ring] && (ring_state_q[ring] == RING_RUN),
          settle: 1'b0,
          settle_skip: 1'b0,
          settle_size: '0,
          settle_step: '0,
          size_over: pick_prep[index].size_over,
          skip_to_end: pick_prep[index].skip_to_end,
          skip_step: pick_prep[index].skip_step
      };
      for (int unsigned other = 0; other < LANES; other++) begin
        if (settle_q[other][ring]) begin
          pick_view[index].settle      = 1'b1;
          pick_view[index].settle_skip = last_skip_q[other];
          pick_view[index].settle_size = last_size_q[other];
          pick_view[index].settle_step = last_pass_step_q[other];
        end
      end


      pick_forward[index]      = 1'b0;
      pick_forward_lane[index] = 1'b0;
      for (int unsigned other = 0; other < LANES; other++) begin
        if (lane_valid[other] && (lane[other].ring == pick[index].ring)) begin
          pick_forward[index]      = 1'b1;
          pick_forward_lane[index] = 1'(other);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
      lane_forward_q <= '0;
      hold_valid_q <= 1'b0;
    end else begin
      lane_valid   <= pick_valid;
      hold_valid_q <= hold_next;
      for (int unsigned index = 0; index < LANES; index++) begin
        lane_forward_q[index] <= pick_forward[index] && admit[pick_forward_lane[index]];
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_source <= pick_source;
    lane        <= pick;
    for (int unsigned index = 0; index < LANES; index++) begin
      lane_forward_fit_place_q[index] <= result_fit_place[pick_forward_lane[index]];
      lane_forward_skip_place_q[index] <= result_skip_place[pick_forward_lane[index]];
      lane_forward_skip_q[index] <= result_skip[pick_forward_lane[index]];
      lane_forward_size_q[index] <= ring_offset_t'(lane[pick_forward_lane[index]].size);
      lane_forward_step_q[index] <= result_pass_step[pick_forward_lane[index]];
    end
    lane_place <= pick_place;
    lane_view  <= pick_view;
    hold_q     <= candidate[CAPTURE_LANES];
  end

  // ===========================================================================
  // Admission
  // ===========================================================================

  // The differences to the read pointers are two cycles old when a lane uses
  // them. The records admitted to its ring since then are added back from
  // their lane results, so every room check is one sum and its sign.
  logic    [   LANES-1:0]                     refuse_full;
  logic    [   LANES-1:0]                     refuse_overload;
  logic    [   LANES-1:0]                     refuse_disabled;
  logic    [   LANES-1:0]                     lane_queue;
  logic    [   LANES-1:0][      CREDIT_W-1:0] lane_blocks;
  record_t [   LANES-1:0]                     admitted;
  logic    [         1:0]                     record_room;
  logic    [         1:0]                     record_push;
  logic    [         1:0]                     record_in_ready;
  logic    [         1:0][RECORD_LEVEL_W-1:0] record_level;
  logic    [   LANES-1:0]                     dec_valid_q;
  logic    [   LANES-1:0]                     dec_admit_q;
  logic    [   LANES-1:0]                     dec_full_q;
  logic    [   LANES-1:0]                     dec_overload_q;
  logic    [   LANES-1:0]                     dec_disabled_q;
  logic    [   LANES-1:0]                     dec_queue_q;
  logic    [   LANES-1:0][      SOURCE_W-1:0] dec_source_q;
  record_t [   LANES-1:0]                     dec_record_q;
  logic    [   LANES-1:0][      CREDIT_W-1:0] dec_blocks_q;
  logic    [CREDIT_W-1:0]                     credit_free;

  // A push decided last cycle is still on its way into its queue
  always_comb begin
    for (int unsigned queue = 0; queue < 2; queue++) begin
      logic pushing;
      pushing = 1'b0;
      for (int unsigned index = 0; index < LANES; index++) begin
        pushing |= dec_admit_q[index] && (dec_queue_q[index] == queue[0]);
      end
      record_room[queue] = (32'(record_level[queue]) + 32'(pushing)) < RECORD_DEPTH;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      lane_view_t                  view;
      ring_place_t                 place_forward;
      logic                        fit_forward;
      logic                        fit_ahead;
      logic                        skip_last;
      ring_offset_t                used_settle;
      ring_offset_t                used_last;
      ring_offset_t                pass_settle;
      ring_offset_t                pass_last;
      logic                        forward;

      ring_place_t                 place;
      ring_offset_t                size;
      ring_offset_t                area;
      ring_offset_t                used;

      ring_offset_t                desc_total;
      logic         [        12:0] start_low;
      logic         [         3:0] regions;
      logic         [CREDIT_W-1:0] needed;
      logic                        fit;
      logic                        exact_fill;
      logic                        open;
      logic                        sane;
      logic                        data_room;
      logic                        desc_room;
      logic                        credit_room;
      logic                        queue_room;

      view = lane_view[index];
      forward = lane_forward_q[index];
      place_forward = lane_forward_skip_q[index] ? lane_forward_skip_place_q[index]
          : lane_forward_fit_place_q[index];
      place = forward ? place_forward : lane_place[index];
      size = ring_offset_t'(lane[index].size);
      area = view.area;

      // Room in the data and descriptor areas, from the differences two
      // cycles back and the records of the two cycles since
      skip_last = forward && lane_forward_skip_q[index];
      used = (skip_last || (view.settle && view.settle_skip)) ? view.used_pass : view.used;
      used_settle = skip_last ? (view.settle ? view.settle_step : '0)
          : (view.settle ? view.settle_size : '0);
      used_last = forward ? lane_forward_size_q[index] : '0;
      pass_settle = view.settle ? view.settle_step : '0;
      pass_last = forward ? lane_forward_step_q[index] : '0;
      desc_total = view.desc_used + DESC_BYTES + (view.settle ? DESC_BYTES : 0)
          + (forward ? DESC_BYTES : 0);
      fit_forward = size <= place_forward.to_end;
      fit_ahead = size <= lane_place[index].to_end;
      fit = forward ? fit_forward : fit_ahead;
      sane = fits_in(used, used_settle, used_last, ~ROOM_W'(area));
      data_room = sane && (size <= area) &&
          (fit ? fits_in(used, used_settle, used_last, view.size_over) :
           fits_in(view.used_pass, pass_settle, pass_last, view.size_over));
      desc_room = desc_total <= view.desc_area;

      // Staging blocks for every 4 KB region the record reaches past an open one
      open = fit && (place.position[11:0] != '0);
      start_low = fit ? {1'b0, place.position[11:0]} : '0;
      regions = 4'((16'(start_low) + lane[index].size - 1'b1) >> 12);
      needed = CREDIT_W'(32'(regions) + 32'(!open));
      lane_blocks[index] = needed;
      credit_room = (index == 0) ? (credit_free >= needed)
          : (32'(credit_free) >= 32'(needed) + (lane_valid[0] ? 32'(lane_blocks[0]) : 0));
      queue_room  = (index == 0) ? record_room[parity_q]
          : (lane_valid[0] ? (&record_room) : record_room[parity_q]);

      // Write side after the record, placed here and at the next pass. Both
      // are registered and selected from the register, which keeps the fit
      // decision out of the adders.
      result_skip[index] = !fit;
      result_fit_place[index] =
          place_after(place, size, area, view.skip_to_end, view.skip_step, 1'b1);
      result_skip_place[index] =
          place_after(place, size, area, view.skip_to_end, view.skip_step, 1'b0);
      exact_fill = size == place.to_end;
      if (fit) begin
        result_pass_step[index] = exact_fill ? area : '0;
      end else begin
        result_pass_step[index] = view.skip_step;
      end
      admitted[index]        = lane[index];
      admitted[index].start  = fit ? place.position : place.pass_end;

      admit[index]           = 1'b0;
      refuse_full[index]     = 1'b0;
      refuse_overload[index] = 1'b0;
      refuse_disabled[index] = 1'b0;
      if (lane_valid[index] && (32'(lane[index].ring) < NR)) begin
        if (!view.run) begin
          refuse_disabled[index] = 1'b1;
        end else if (!data_room || !desc_room) begin
          refuse_full[index] = 1'b1;
        end else if (!credit_room
                     || (32'(view.pending) + 32'(view.settle) + 32'(forward) >= DESC_DEPTH)
                     || !queue_room) begin
          refuse_overload[index] = 1'b1;
        end else begin
          admit[index] = 1'b1;
        end
      end
    end
  end

  // The second lane takes the other queue when the first is admitted
  assign lane_queue[0] = parity_q;
  assign lane_queue[1] = parity_q ^ admit[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q       <= '0;
      dec_valid_q    <= '0;
      dec_admit_q    <= '0;
      dec_full_q     <= '0;
      dec_overload_q <= '0;
      dec_disabled_q <= '0;
    end else begin
      for (int unsigned index = 0; index < LANES; index++) begin
        for (int unsigned ring = 0; ring < NR; ring++) begin
          settle_q[index][ring] <= admit[index] && (32'(lane[index].ring) == ring);
        end
      end
      dec_valid_q    <= lane_valid;
      dec_admit_q    <= admit;
      dec_full_q     <= refuse_full;
      dec_overload_q <= refuse_overload;
      dec_disabled_q <= refuse_disabled;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < LANES; index++) begin
      last_size_q[index] <= ring_offset_t'(lane[index].size);
    end
    last_fit_place_q  <= result_fit_place;
    last_skip_place_q <= result_skip_place;
    // The pointer the ring's register copy holds in the next cycle
    for (int unsigned index = 0; index < LANES; index++) begin
      last_read_q[index] <= ring_cfg[lane[index].ring[RING_IW-1:0]].data_read;
    end
    last_pass_step_q <= result_pass_step;
    last_skip_q      <= result_skip;
    dec_queue_q      <= lane_queue;
    dec_source_q     <= lane_source;
    dec_record_q     <= admitted;
    dec_blocks_q     <= lane_blocks;
  end

  // Decisions take effect from their register
  record_t [1:0] record_in;

  always_comb begin
    record_push = '0;
    record_in   = '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (dec_admit_q[index]) begin
        record_push[dec_queue_q[index]] = 1'b1;
        record_in[dec_queue_q[index]]   = dec_record_q[index];
      end
    end
  end

  // ===========================================================================
  // Record queues
  // ===========================================================================

  logic    [1:0] record_out_valid;
  logic    [1:0] record_out_ready;
  record_t [1:0] record_out;

  for (genvar queue = 0; queue < 2; queue++) begin : g_record_queue
    jm_fifo #(
        .T    (record_t),
        .DEPTH(RECORD_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (record_push[queue]),
        .in_ready (record_in_ready[queue]),
        .in_data  (record_in[queue]),
        .out_valid(record_out_valid[queue]),
        .out_ready(record_out_ready[queue]),
        .out_data (record_out[queue]),
        .level    (record_level[queue])
    );
  end

  // ===========================================================================
  // Ring state
  // ===========================================================================

  logic                 record_done;
  ring_t                record_done_ring;
  logic                 block_freed;
  logic                 desc_retire_valid;
  ring_t                desc_retire_ring;
  logic  [   2:0]       desc_retire_count;

  for (genvar index = 0; index < LANES; index++) begin : g_last_place
    assign last_place[index] = last_skip_q[index] ? last_skip_place_q[index]
        : last_fit_place_q[index];
  end

  // The write side of a ring as the lanes see it: decisions of the last cycle
  // are written from their register, and read from there meanwhile.
  always_comb begin
    for (int unsigned index = 0; index < NR; index++) begin
      ring_restart[index] = (ring_state_q[index] == RING_IDLE) && enable_q[index];
      ring_draining[index] = (ring_state_q[index] == RING_DRAIN);
      ring_has_records[index] = (in_copy_q[index] != '0);
      ring_settling[index] = 1'b0;
      ring_place[index] = '{
          position: admit_pos_q[index],
          pass_end: pass_end_q[index],
          to_end: to_end_q[index]
      };
      for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
        if (settle_q[lane_index][index]) begin
          ring_settling[index] = 1'b1;
          ring_place[index]    = last_place[lane_index];
        end
      end
    end
  end

  // A finished record leaves its ring's count a cycle later, which only
  // holds back a flush or the end of a drain by that cycle
  logic  record_done_q;
  ring_t record_done_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q <= 1'b0;
    end else begin
      record_done_q <= record_done;
    end
  end

  always_ff @(posedge clk) begin
    record_done_ring_q <= record_done_ring;
  end

  assign credit_free =  credit_q - (dec_admit_q[0] ? dec_blocks_q[0] : '0)
      - (dec_admit_q[1] ? dec_blocks_q[1] : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= {NR{RING_IDLE}};
      admit_pos_q  <= '0;
      pass_end_q   <= '0;
      to_end_q     <= '0;
      admit_desc_q <= '0;
      pending_q    <= '0;
      in_copy_q    <= '0;
      credit_q     <= CREDIT_W'(SB);
      parity_q     <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        admit_pos_q[index] <= ring_place[index].position;
        pass_end_q[index]  <= ring_place[index].pass_end;
        to_end_q[index]    <= ring_place[index].to_end;
        if (ring_settling[index]) begin
          admit_desc_q[index] <= admit_desc_q[index] + DESC_BYTES;
        end
        pending_q[index] <= pending_q[index] + COUNT_W'(ring_settling[index])
            - ((desc_retire_valid && (32'(desc_retire_ring) == index))
            ? COUNT_W'(desc_retire_count) : '0);
        in_copy_q[index] <= in_copy_q[index] + COUNT_W'(ring_settling[index])
                        - COUNT_W'(record_done_q && (32'(record_done_ring_q) == index));

        case (ring_state_q[index])
          RING_IDLE: begin
            pass_end_q[index] <= area_q[index];
            to_end_q[index]   <= area_q[index];
            if (enable_q[index]) begin
              admit_pos_q[index]  <= '0;
              admit_desc_q[index] <= '0;
              ring_state_q[index] <= RING_RUN;
            end
          end
          RING_RUN: begin
            if (!enable_q[index]) begin
              ring_state_q[index] <= RING_DRAIN;
            end
          end
          default: begin
            if ((pending_q[index] == '0) && (in_copy_q[index] == '0) && !ring_settling[index]
                && !ring_open[index] && !ring_bursts_busy[index]) begin
              ring_state_q[index] <= RING_IDLE;
            end
          end
        endcase
      end

      credit_q <= credit_q - (dec_admit_q[0] ? dec_blocks_q[0] : '0)
          - (dec_admit_q[1] ? dec_blocks_q[1] : '0) + CREDIT_W'(block_freed);
      parity_q <= parity_q ^ (^admit);
    end
  end

  // Differences to the read pointers, a cycle behind the write side. A ring
  // still settling takes the difference of its lane result. Both results of
  // a lane are subtracted and selected after, so that no select lies ahead
  // of a subtraction.
  ring_offset_t [LANES-1:0] settle_used;
  ring_offset_t [LANES-1:0] settle_used_pass;

  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      settle_used[index] = last_skip_q[index]
          ? difference(last_skip_place_q[index].position, last_read_q[index])
          : difference(last_fit_place_q[index].position, last_read_q[index]);
      settle_used_pass[index] = last_skip_q[index]
          ? difference(last_skip_place_q[index].pass_end, last_read_q[index])
          : difference(last_fit_place_q[index].pass_end, last_read_q[index]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NR; index++) begin
      ring_offset_t used;
      ring_offset_t used_pass;
      ring_offset_t desc_used;
      used      = difference(admit_pos_q[index], data_read_q[index]);
      used_pass = difference(pass_end_q[index], data_read_q[index]);
      desc_used = admit_desc_q[index] - desc_read_q[index];
      for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
        if (settle_q[lane_index][index]) begin
          used      = settle_used[lane_index];
          used_pass = settle_used_pass[lane_index];
          desc_used = admit_desc_q[index] - desc_read_q[index] + DESC_BYTES;
        end
      end
      used_q[index]      <= used;
      used_pass_q[index] <= used_pass;
      desc_used_q[index] <= desc_used;
    end
  end

  for (genvar index = 0; index < NR; index++) begin : g_status
    assign ring_status[index].data_write = admit_pos_q[index];
    assign ring_status[index].desc_write = admit_desc_q[index];
    assign ring_status[index].idle       = (ring_state_q[index] == RING_IDLE);
  end

  // ===========================================================================
  // Statistics
  // ===========================================================================

  // Lanes of one cycle, lost event records and a lost flow-end record can
  // meet on one ring, so each field carries the count of the cycle.
  // Records for a ring past the configured count only occur below the full
  // size, whose ring field reaches every ring.
  stat_count_t unknown_count;

  always_comb begin
    unknown_count = '0;
    for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
      if (dec_valid_q[lane_index] && (32'(dec_record_q[lane_index].ring) >= NR)) begin
        unknown_count = unknown_count + 1'b1;
      end
    end
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (event_lost[engine] && (32'(event_ring_q) >= NR)) begin
        unknown_count = unknown_count + 1'b1;
      end
    end
    if (flow_end_lost && (32'(flow_end_ring_q) >= NR)) begin
      unknown_count = unknown_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats        <= '0;
      ring_unknown <= '0;
    end else begin
      ring_unknown <= unknown_count;
      for (int unsigned index = 0; index < NR; index++) begin
        ring_stats_t add;
        add = '0;
        for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
          if (dec_valid_q[lane_index] && (32'(dec_record_q[lane_index].ring) == index)) begin
            add.record    = add.record + stat_count_t'(dec_admit_q[lane_index]);
            add.ring_full = add.ring_full + stat_count_t'(dec_full_q[lane_index]);
            add.overload  = add.overload + stat_count_t'(dec_overload_q[lane_index]);
            add.disabled  = add.disabled + stat_count_t'(dec_disabled_q[lane_index]);
          end
        end
        for (int unsigned engine = 0; engine < NE; engine++) begin
          if (event_lost[engine] && (32'(event_ring_q) == index)) begin
            add.overload = add.overload + 1'b1;
          end
        end
        if (flow_end_lost && (32'(flow_end_ring_q) == index)) begin
          add.overload = add.overload + 1'b1;
        end
        stats[index] <= add;
      end
    end
  end

  // ===========================================================================
  // Releases
  // ===========================================================================

  logic         [CAPTURE_LANES-1:0] drop_push;
  logic         [CAPTURE_LANES-1:0] drop_in_ready;
  logic         [CAPTURE_LANES-1:0] drop_valid;
  logic         [CAPTURE_LANES-1:0] drop_pop;
  release_req_t [CAPTURE_LANES-1:0] drop_head;
  release_req_t [CAPTURE_LANES-1:0] drop_item;
  logic                             copy_release_valid;
  logic                             copy_release_ready;
  release_req_t                     copy_release;
  logic                             done_valid;
  logic                             done_pop;
  release_req_t                     done_head;
  logic         [CAPTURE_LANES-1:0] out_in_valid;
  logic         [CAPTURE_LANES-1:0] out_in_ready;
  release_req_t [CAPTURE_LANES-1:0] out_in;

  // A refused capture is released on the lane it came in on
  always_comb begin
    drop_push = '0;
    drop_item = '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (dec_valid_q[index] && (32'(dec_source_q[index]) < CAPTURE_LANES)
          && !dec_admit_q[index]) begin
        drop_push[dec_source_q[index][0]] = 1'b1;
        drop_item[dec_source_q[index][0]] = '{
            id: dec_record_q[index].id,
            first_cell: dec_record_q[index].first_cell,
            cell_count: dec_record_q[index].cell_count
        };
      end
    end
  end

  for (genvar index = 0; index < CAPTURE_LANES; index++) begin : g_drop
    jm_fifo #(
        .T    (release_req_t),
        .DEPTH(DROP_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (drop_push[index]),
        .in_ready (drop_in_ready[index]),
        .in_data  (drop_item[index]),
        .out_valid(drop_valid[index]),
        .out_ready(drop_pop[index]),
        .out_data (drop_head[index]),
        .level    ()
    );
  end

  jm_fifo #(
      .T    (release_req_t),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_release_valid),
      .in_ready (copy_release_ready),
      .in_data  (copy_release),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .level    ()
  );

  always_comb begin
    logic done_taken;
    done_taken   = 1'b0;
    out_in_valid = '0;
    out_in       = '0;
    drop_pop     = '0;
    done_pop     = 1'b0;
    for (int unsigned index = 0; index < CAPTURE_LANES; index++) begin
      if (drop_valid[index]) begin
        out_in_valid[index] = 1'b1;
        out_in[index]       = drop_head[index];
        drop_pop[index]     = out_in_ready[index];
      end else if (done_valid && !done_taken) begin
        out_in_valid[index] = 1'b1;
        out_in[index]       = done_head;
        done_pop            = out_in_ready[index];
        done_taken          = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < CAPTURE_LANES; index++) begin : g_release
    jm_reg_slice #(
        .T(release_req_t)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_in_valid[index]),
        .in_ready (out_in_ready[index]),
        .in_data  (out_in[index]),
        .out_valid(release_valid[index]),
        .out_ready(release_ready[index]),
        .out_data (release_req[index])
    );
  end

  // ===========================================================================
  // Copy engine and host writer
  // ===========================================================================

  logic                          burst_valid;
  logic                          burst_ready;
  block_burst_t                  burst;
  logic                          desc_valid;
  logic                          desc_ready;
  desc_entry_t                   desc;
  logic                          desc_out_valid;
  logic                          desc_out_ready;
  desc_entry_t                   desc_out;
  logic                          block_retire_valid;
  block_id_t                     block_retire;
  logic                          staging_read;
  logic         [  STAGE_AW-1:0] staging_read_addr;
  logic         [AXI_DATA_W-1:0] staging_rdata;

  jm_capdma_copy #(
      .CFG          (CFG),
      .pair_t       (pair_t),
      .release_req_t(release_req_t)
  ) u_copy (
      .clk               (clk),
      .rst_n             (rst_n),
      .block_idle_cycles (cfg.block_idle_cycles),
      .ring_draining     (ring_draining),
      .ring_has_records  (ring_has_records),
      .ring_open         (ring_open),
      .record_valid      (record_out_valid),
      .record_ready      (record_out_ready),
      .record            (record_out),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_req          (read_req),
      .read_data_valid   (read_data_valid),
      .read_data         (read_data),
      .burst_valid       (burst_valid),
      .burst_ready       (burst_ready),
      .burst             (burst),
      .desc_valid        (desc_valid),
      .desc_ready        (desc_ready),
      .desc              (desc),
      .release_valid     (copy_release_valid),
      .release_ready     (copy_release_ready),
      .release_req       (copy_release),
      .record_done       (record_done),
      .record_done_ring  (record_done_ring),
      .block_retire_valid(block_retire_valid),
      .block_retire      (block_retire),
      .block_freed       (block_freed),
      .staging_read      (staging_read),
      .staging_read_addr (staging_read_addr),
      .staging_rdata     (staging_rdata)
  );

  // Descriptor entries pass a register slice between the copy engine and the
  // host writer, so that the per-ring queue select does not gate a copy step.
  jm_reg_slice #(
      .T(desc_entry_t)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_ready),
      .in_data  (desc),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out)
  );

  jm_capdma_host #(
      .CFG(CFG)
  ) u_host (
      .clk               (clk),
      .rst_n             (rst_n),
      .ring_cfg          (ring_cfg),
      .ring_restart      (ring_restart),
      .burst_valid       (burst_valid),
      .burst_ready       (burst_ready),
      .burst             (burst),
      .desc_valid        (desc_out_valid),
      .desc_ready        (desc_out_ready),
      .desc              (desc_out),
      .staging_read      (staging_read),
      .staging_read_addr (staging_read_addr),
      .staging_rdata     (staging_rdata),
      .block_retire_valid(block_retire_valid),
      .block_retire      (block_retire),
      .desc_retire_valid (desc_retire_valid),
      .desc_retire_ring  (desc_retire_ring),
      .desc_retire_count (desc_retire_count),
      .ring_bursts_busy  (ring_bursts_busy),
      .ring_irq          (ring_irq),
      .ring_irq_clear    (ring_irq_clear),
      .bus_error         (bus_error),
      .m_host_awid       (m_host_awid),
      .m_host_awaddr     (m_host_awaddr),
      .m_host_awlen      (m_host_awlen),
      .m_host_awsize     (m_host_awsize),
      .m_host_awburst    (m_host_awburst),
      .m_host_awvalid    (m_host_awvalid),
      .m_host_awready    (m_host_awready),
      .m_host_wdata      (m_host_wdata),
      .m_host_wstrb      (m_host_wstrb),
      .m_host_wlast      (m_host_wlast),
      .m_host_wvalid     (m_host_wvalid),
      .m_host_wready     (m_host_wready),
      .m_host_bid        (m_host_bid),
      .m_host_bresp      (m_host_bresp),
      .m_host_bvalid     (m_host_bvalid),
      .m_host_bready     (m_host_bready)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((NR & (NR - 1)) == 0)
    else $fatal(1, "%m: ring count %0d is not a power of two", NR);
  end

  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q) <= SB)
  else $error("%m: staging credit %0d past %0d blocks", credit_q, SB);

  drop_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) (drop_push & ~drop_in_ready) == '0)
  else $error("%m: release queue overflow");

  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (record_push & ~record_in_ready) == '0)
  else $error("%m: record queue overflow");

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

  lanes_on_different_rings :
  assert property (@(posedge clk) disable iff (!rst_n)
      &lane_valid |-> (lane[0].ring != lane[1].ring))
  else $error("%m: two lanes for one ring");

  admission_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {admit[0], refuse_full[0], refuse_overload[0], refuse_disabled[0]}
  ) && $onehot0(
      {admit[1], refuse_full[1], refuse_overload[1], refuse_disabled[1]}
  ))
  else $error("%m: record both admitted and refused");

  for (genvar index = 0; index < NR; index++) begin : g_ring_checks
    admitted_only_when_running :
    assert property (@(posedge clk) disable iff (!rst_n)
        (admit[0] && (32'(lane[0].ring) == index)) || (admit[1] && (32'(lane[1].ring) == index))
        |-> ring_state_q[index] == RING_RUN)
    else $error("%m: record admitted to ring %0d while not running", index);

    pending_covers_copy :
    assert property (@(posedge clk) disable iff (!rst_n) in_copy_q[index] <= pending_q[index])
    else $error("%m: ring %0d has more records in copy than pending", index);

    pass_starts_on_block :
    assert property (@(posedge clk) disable iff (!rst_n) pass_end_q[index][11:0] == '0)
    else $error("%m: ring %0d pass end off a 4 KB boundary", index);

    data_size_supported :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_state_q[index] == RING_RUN |-> (ring_cfg[index].data_size_log2 >= 5'd12))
    else $error("%m: ring %0d data area under 4 KB", index);
  end
`endif

endmodule
