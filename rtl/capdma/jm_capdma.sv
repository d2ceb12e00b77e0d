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
    output logic                            bus_error
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned SB = CFG.staging_blocks;
  localparam int unsigned LANES = 2;
  localparam int unsigned CANDIDATES = CAPTURE_LANES + 2;
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned DESC_DEPTH = 2 * CFG.max_bursts;
  localparam int unsigned DROP_DEPTH = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned MISC_DEPTH = 2;
  localparam int unsigned CREDIT_W = $clog2(SB + 1);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned STAT_W = 3;
  localparam int unsigned STAGE_AW = $clog2(SB * BEATS_PER_BLOCK);
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned NE_IW = (NE > 1) ? $clog2(NE) : 1;
  localparam int unsigned UNIT_W = UNIT_BYTES * 8;
  localparam int unsigned DESC_BYTES = 16;

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_RUN,
    RING_DRAIN
  } ring_state_e;

  // ===========================================================================
  // Input registers and ready
  // ===========================================================================

  logic                         running_q;
  logic     [CAPTURE_LANES-1:0] capture_valid_q;
  capture_t [CAPTURE_LANES-1:0] capture_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q       <= 1'b0;
      capture_valid_q <= '0;
    end else begin
      running_q       <= 1'b1;
      capture_valid_q <= capture_valid & capture_ready;
    end
  end

  always_ff @(posedge clk) begin
    capture_q <= capture;
  end

  // Capture, event and flow-end inputs never wait: what cannot be admitted is
  // dropped and counted.
  assign capture_ready  = {CAPTURE_LANES{running_q}};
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
  logic             [NE_IW-1:0] event_grant_index;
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
      .grant_index(event_grant_index)
  );

  assign event_pop = event_take ? event_grant : '0;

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
  // Candidates and lanes
  // ===========================================================================

  // Captures first, then a flow-end record, then an event record
  logic    [CANDIDATES-1:0]                         candidate_valid;
  record_t [CANDIDATES-1:0]                         candidate;
  logic    [     LANES-1:0]                         pick_valid;
  logic    [     LANES-1:0][$clog2(CANDIDATES)-1:0] pick_source;
  record_t [     LANES-1:0]                         pick;
  logic    [     LANES-1:0]                         lane_valid;
  logic    [     LANES-1:0][$clog2(CANDIDATES)-1:0] lane_source;
  record_t [     LANES-1:0]                         lane;

  always_comb begin
    for (int unsigned index = 0; index < CAPTURE_LANES; index++) begin
      logic [FRAME_UNIT_W-1:0] unit_total;
      unit_total = FRAME_UNIT_W'((32'(capture_q[index].captured_length) + UNIT_BYTES - 1) >> 5);
      candidate_valid[index] = capture_valid_q[index];
      candidate[index].kind = KIND_CAPTURE;
      candidate[index].ring = capture_q[index].ring;
      candidate[index].start = '0;
      candidate[index].size = RECORD_LEN_W'((32'(unit_total) + 1) << 5);
      candidate[index].frame_units = unit_total;
      candidate[index].captured_length = capture_q[index].captured_length;
      candidate[index].id = capture_q[index].id;
      candidate[index].first_cell = capture_q[index].first_cell;
      candidate[index].cell_count = capture_q[index].cell_count;
      candidate[index].payload = {{UNIT_W{1'b0}}, capture_q[index].trailer};
    end

    candidate_valid[CAPTURE_LANES] = flow_end_head_valid;
    candidate[CAPTURE_LANES] = '{
        kind: KIND_FLOW_END,
        ring: cfg.flow_end_ring,
        start: '0,
        size: RECORD_LEN_W'(2 * UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: flow_end_head
    };

    candidate_valid[CAPTURE_LANES+1] = event_grant_valid;
    candidate[CAPTURE_LANES+1] = '{
        kind: KIND_EVENT,
        ring: cfg.event_ring,
        start: '0,
        size: RECORD_LEN_W'(UNIT_BYTES),
        frame_units: '0,
        captured_length: '0,
        id: '0,
        first_cell: '0,
        cell_count: '0,
        payload: {{UNIT_W{1'b0}}, event_head[event_grant_index]}
    };
  end

  always_comb begin
    int unsigned used;
    used        = 0;
    pick_valid  = '0;
    pick_source = '0;
    pick        = '0;
    for (int unsigned index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index] && (used < LANES)) begin
        pick_valid[used]  = 1'b1;
        pick_source[used] = $clog2(CANDIDATES)'(index);
        pick[used]        = candidate[index];
        used++;
      end
    end
  end

  // Lane registers
  // The picked records are registered ahead of admission, so that the
  // candidate select and the ring arithmetic fall in separate cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid <= '0;
    end else begin
      lane_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    lane_source <= pick_source;
    lane        <= pick;
  end

  always_comb begin
    flow_end_take = 1'b0;
    event_take    = 1'b0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (pick_valid[index] && (32'(pick_source[index]) == CAPTURE_LANES)) begin
        flow_end_take = 1'b1;
      end
      if (pick_valid[index] && (32'(pick_source[index]) == CAPTURE_LANES + 1)) begin
        event_take = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Ring admission state
  // ===========================================================================

  ring_state_e  [      NR-1:0]               ring_state_q;
  ring_offset_t [      NR-1:0]               admit_pos_q;
  ring_offset_t [      NR-1:0]               admit_desc_q;
  logic         [      NR-1:0][ COUNT_W-1:0] pending_q;
  logic         [      NR-1:0][ COUNT_W-1:0] in_copy_q;
  logic         [CREDIT_W-1:0]               credit_q;
  logic                                      parity_q;
  logic         [      NR-1:0]               ring_restart;
  logic         [      NR-1:0]               ring_open;
  logic         [      NR-1:0]               ring_bursts_busy;
  logic         [      NR-1:0]               ring_draining;
  logic         [      NR-1:0]               ring_has_records;

  // ===========================================================================
  // Admission
  // ===========================================================================

  logic         [         1:0]               record_in_ready;
  logic         [         1:0]               record_push;
  record_t      [         1:0]               record_in;
  logic         [   LANES-1:0]               admit;
  logic         [   LANES-1:0]               refuse_full;
  logic         [   LANES-1:0]               refuse_overload;
  logic         [   LANES-1:0]               refuse_disabled;
  ring_offset_t [   LANES-1:0]               lane_end;
  logic         [   LANES-1:0][CREDIT_W-1:0] lane_blocks;
  record_t      [   LANES-1:0]               admitted;
  logic         [   LANES-1:0]               lane_queue;

  always_comb begin
    logic [CREDIT_W-1:0] credit;
    credit          = credit_q;
    admit           = '0;
    refuse_full     = '0;
    refuse_overload = '0;
    refuse_disabled = '0;
    lane_end        = '0;
    lane_blocks     = '0;
    admitted        = lane;
    lane_queue      = '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      logic         [RING_IW-1:0] ring;
      logic                       same;
      ring_offset_t               position;
      ring_offset_t               desc_position;
      logic         [COUNT_W-1:0] pending;
      logic         [       32:0] area;
      ring_offset_t               offset;
      ring_offset_t               pad;
      ring_offset_t               start;
      ring_offset_t               finish;
      logic         [       32:0] used;
      logic         [       32:0] desc_used;
      logic         [       19:0] regions;
      logic         [       31:0] blocks;
      logic                       open;
      logic                       data_room;
      logic                       desc_room;
      logic                       credit_room;
      ring = lane[index].ring[RING_IW-1:0];
      same = (index == 1) && admit[0] && (lane[0].ring == lane[1].ring);
      position = same ? lane_end[0] : admit_pos_q[ring];
      desc_position = same ? admit_desc_q[ring] + DESC_BYTES : admit_desc_q[ring];
      pending = pending_q[ring] + COUNT_W'(same);
      area = 33'd1 << ring_cfg[ring].data_size_log2;
      offset = position & ring_offset_t'(area - 1'b1);
      pad           = ((33'(offset) + 33'(lane[index].size)) > area)
          ? ring_offset_t'(area - 33'(offset)) : '0;
      start = position + pad;
      finish = start + ring_offset_t'(lane[index].size);
      used = 33'(finish - ring_cfg[ring].data_read);
      desc_used = 33'(desc_position + DESC_BYTES - ring_cfg[ring].desc_read);
      open = (position[11:0] != '0) && (pad == '0);
      regions = 20'((finish - 1'b1) >> 12);
      regions = regions - start[31:12];
      blocks = 32'(regions) + 1 - 32'(open);
      data_room = (used <= area) && (33'(lane[index].size) <= area);
      desc_room = desc_used <= (33'd1 << ring_cfg[ring].desc_size_log2);
      credit_room = (32'(credit) >= blocks);
      lane_queue[index] = parity_q ^ (index == 1 && admit[0]);
      lane_end[index] = finish;
      lane_blocks[index] = CREDIT_W'(blocks);
      admitted[index].start = start;
      if (lane_valid[index] && (32'(lane[index].ring) < NR)) begin
        if (ring_state_q[ring] != RING_RUN) begin
          refuse_disabled[index] = 1'b1;
        end else if (!data_room || !desc_room) begin
          refuse_full[index] = 1'b1;
        end else if (!credit_room || (32'(pending) >= DESC_DEPTH)
                     || !record_in_ready[lane_queue[index]]) begin
          refuse_overload[index] = 1'b1;
        end else begin
          admit[index] = 1'b1;
          credit       = credit - CREDIT_W'(blocks);
        end
      end
    end
  end

  always_comb begin
    record_push = '0;
    record_in   = '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (admit[index]) begin
        record_push[lane_queue[index]] = 1'b1;
        record_in[lane_queue[index]]   = admitted[index];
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
        .level    ()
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
  logic  [NR-1:0][31:0] data_write;
  logic  [NR-1:0][31:0] desc_write;

  always_comb begin
    for (int unsigned index = 0; index < NR; index++) begin
      ring_restart[index]     = (ring_state_q[index] == RING_IDLE) && ring_cfg[index].enable;
      ring_draining[index]    = (ring_state_q[index] == RING_DRAIN);
      ring_has_records[index] = (in_copy_q[index] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_state_q <= {NR{RING_IDLE}};
      admit_pos_q  <= '0;
      admit_desc_q <= '0;
      pending_q    <= '0;
      in_copy_q    <= '0;
      credit_q     <= CREDIT_W'(SB);
      parity_q     <= 1'b0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        logic [COUNT_W-1:0] admitted_count;
        admitted_count = '0;
        for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
          if (admit[lane_index] && (32'(lane[lane_index].ring) == index)) begin
            admitted_count = admitted_count + 1'b1;
            admit_pos_q[index] <= lane_end[lane_index];
          end
        end
        admit_desc_q[index] <= admit_desc_q[index] + (ring_offset_t'(admitted_count) << 4);
        pending_q[index] <= pending_q[index] + admitted_count
            - ((desc_retire_valid && (32'(desc_retire_ring) == index))
            ? COUNT_W'(desc_retire_count) : '0);
        in_copy_q[index] <= in_copy_q[index] + admitted_count
            - COUNT_W'(record_done && (32'(record_done_ring) == index));

        case (ring_state_q[index])
          RING_IDLE: begin
            if (ring_cfg[index].enable) begin
              ring_state_q[index] <= RING_RUN;
              admit_pos_q[index]  <= '0;
              admit_desc_q[index] <= '0;
            end
          end
          RING_RUN: begin
            if (!ring_cfg[index].enable) begin
              ring_state_q[index] <= RING_DRAIN;
            end
          end
          default: begin
            if ((pending_q[index] == '0) && (in_copy_q[index] == '0) && !ring_open[index]
                && !ring_bursts_busy[index]) begin
              ring_state_q[index] <= RING_IDLE;
            end
          end
        endcase
      end

      credit_q <= credit_q - (admit[0] ? lane_blocks[0] : '0)
          - (admit[1] ? lane_blocks[1] : '0) + CREDIT_W'(block_freed);
      parity_q <= parity_q ^ (^admit);
    end
  end

  for (genvar index = 0; index < NR; index++) begin : g_status
    assign ring_status[index].data_write = data_write[index];
    assign ring_status[index].desc_write = desc_write[index];
    assign ring_status[index].idle       = (ring_state_q[index] == RING_IDLE);
  end

  // ===========================================================================
  // Statistics
  // ===========================================================================

  // Two lanes can hit one counter in a cycle, so events wait here and leave
  // one per cycle.
  logic [NR-1:0][3:0][STAT_W-1:0] stat_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_pending_q <= '0;
      stats          <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        logic [3:0][STAT_W-1:0] add;
        add = '0;
        for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
          if (lane_valid[lane_index] && (32'(lane[lane_index].ring) == index)) begin
            add[3] = add[3] + STAT_W'(admit[lane_index]);
            add[2] = add[2] + STAT_W'(refuse_full[lane_index]);
            add[1] = add[1] + STAT_W'(refuse_overload[lane_index]);
            add[0] = add[0] + STAT_W'(refuse_disabled[lane_index]);
          end
        end
        for (int unsigned engine = 0; engine < NE; engine++) begin
          if (event_lost[engine] && (32'(cfg.event_ring) == index)) begin
            add[1] = add[1] + 1'b1;
          end
        end
        if (flow_end_lost && (32'(cfg.flow_end_ring) == index)) begin
          add[1] = add[1] + 1'b1;
        end
        for (int unsigned field = 0; field < 4; field++) begin
          logic [STAT_W+1:0] total;
          total = (STAT_W + 2)'(stat_pending_q[index][field]) + (STAT_W + 2)'(add[field]);
          stats[index][field] <= (total != '0);
          total = (total != '0) ? total - 1'b1 : total;
          stat_pending_q[index][field] <= (total > (STAT_W + 2)'({STAT_W{1'b1}}))
              ? '1 : STAT_W'(total);
        end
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
      if (lane_valid[index] && (32'(lane_source[index]) < CAPTURE_LANES) && !admit[index]) begin
        drop_push[lane_source[index][0]] = 1'b1;
        drop_item[lane_source[index][0]] = '{
            id: lane[index].id,
            first_cell: lane[index].first_cell,
            cell_count: lane[index].cell_count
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

  // Descriptor entries are queued between the copy engine and the host
  // writer, so that the per-ring queue select does not gate a copy step.
  jm_fifo #(
      .T    (desc_entry_t),
      .DEPTH(2)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_valid),
      .in_ready (desc_ready),
      .in_data  (desc),
      .out_valid(desc_out_valid),
      .out_ready(desc_out_ready),
      .out_data (desc_out),
      .level    ()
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
      .data_write        (data_write),
      .desc_write        (desc_write),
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

  capture_ready_outside_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> (capture_ready == '1))
  else $error("%m: capture_ready dropped");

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

    data_size_supported :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_state_q[index] == RING_RUN |-> (ring_cfg[index].data_size_log2 >= 5'd12))
    else $error("%m: ring %0d data area under 4 KB", index);
  end
`endif

endmodule
