// =============================================================================
// jm_capdma_admit.sv : ring admission, write pointers and record queues
// =============================================================================

module jm_capdma_admit
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG   = JM_CFG_FULL,
    localparam int unsigned NR    = CFG.num_rings,
    localparam int unsigned LANES = ADMIT_LANES
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration, registered but for the enable and data read pointer
    input ring_cfg_t    [NR-1:0] ring_cfg,
    input logic         [NR-1:0] enable,
    input ring_offset_t [NR-1:0] data_area,
    input ring_offset_t [NR-1:0] desc_area,
    input ring_offset_t [NR-1:0] data_read,
    input ring_offset_t [NR-1:0] desc_read,

    // Records for the lanes
    input logic         [LANES-1:0]               pick_valid,
    input logic         [LANES-1:0][SOURCE_W-1:0] pick_source,
    input record_t      [LANES-1:0]               pick,
    input length_prep_t [LANES-1:0]               pick_prep,

    // Decisions, a cycle after admission
    output logic    [LANES-1:0]               decided,
    output logic    [LANES-1:0]               decided_admit,
    output logic    [LANES-1:0]               decided_full,
    output logic    [LANES-1:0]               decided_overload,
    output logic    [LANES-1:0]               decided_disabled,
    output logic    [LANES-1:0][SOURCE_W-1:0] decided_source,
    output record_t [LANES-1:0]               decided_record,

    // Admitted records, alternating between the two queues
    output logic    [1:0] record_valid,
    input  logic    [1:0] record_ready,
    output record_t [1:0] record,

    // Progress of the copy engine and the host writer
    input logic           record_done,
    input ring_t          record_done_ring,
    input logic           block_freed,
    input logic           desc_retire_valid,
    input ring_t          desc_retire_ring,
    input logic  [   2:0] desc_retire_count,
    input logic  [NR-1:0] ring_open,
    input logic  [NR-1:0] ring_bursts_busy,

    // Ring state
    output logic         [NR-1:0] ring_restart,
    output logic         [NR-1:0] ring_draining,
    output logic         [NR-1:0] ring_running,
    output logic         [NR-1:0] ring_has_records,
    output ring_status_t [NR-1:0] ring_status
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned SB = CFG.staging_blocks;
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned RECORD_LEVEL_W = $clog2(RECORD_DEPTH + 1);
  localparam int unsigned DESC_DEPTH = desc_depth(CFG.max_bursts);
  localparam int unsigned CREDIT_W = $clog2(SB + 1);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned DESC_BYTES = 16;

  typedef enum logic [1:0] {
    RING_IDLE,
    RING_START,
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
      next.position = offset_add(place.position, size);
      next.pass_end = (size == place.to_end) ? offset_add(place.pass_end, area) : place.pass_end;
      next.to_end   = (size == place.to_end) ? area : offset_sub(place.to_end, size);
    end else begin
      next.position = offset_add({place.pass_end[OFFSET32_W-1:12], 12'h000}, size);
      next.pass_end = offset_add(place.pass_end, skip_step);
      next.to_end   = skip_to_end;
    end
    return next;
  endfunction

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
    return prefix_sign(ROOM_W'(a), ROOM_W'(b), ROOM_W'(c), rest);
  endfunction

  // ===========================================================================
  // Ring admission state
  // ===========================================================================

  ring_state_e  [      NR-1:0]               ring_state_q;
  ring_offset_t [      NR-1:0]               admit_pos_q;
  ring_offset_t [      NR-1:0]               pass_end_q;
  ring_offset_t [      NR-1:0]               to_end_q;
  ring_offset_t [      NR-1:0]               admit_desc_q;
  ring_offset_t [      NR-1:0]               used_now;
  ring_offset_t [      NR-1:0]               used_pass_now;
  ring_offset_t [      NR-1:0]               desc_used_q;
  logic         [      NR-1:0][ COUNT_W-1:0] pending_q;
  logic         [      NR-1:0][ COUNT_W-1:0] in_copy_q;
  logic         [CREDIT_W-1:0]               credit_q;
  logic                                      parity_q;
  ring_place_t  [      NR-1:0]               ring_place;
  logic         [      NR-1:0]               ring_settling;
  logic         [   LANES-1:0][      NR-1:0] settle_q;
  ring_offset_t [   LANES-1:0]               last_read_q;
  logic         [   LANES-1:0]               admit;
  ring_place_t  [   LANES-1:0]               result_fit_place;
  ring_place_t  [   LANES-1:0]               result_skip_place;
  ring_offset_t [   LANES-1:0]               result_pass_step;
  logic         [   LANES-1:0]               result_skip;
  ring_place_t  [   LANES-1:0]               last_place;
  ring_place_t  [   LANES-1:0]               last_fit_place_q;
  ring_place_t  [   LANES-1:0]               last_skip_place_q;
  ring_offset_t [   LANES-1:0]               last_pass_step_q;
  logic         [   LANES-1:0]               last_skip_q;
  ring_offset_t [   LANES-1:0]               last_size_q;

  // ===========================================================================
  // Lanes
  // ===========================================================================

  logic         [   LANES-1:0]               pick_forward;
  logic         [   LANES-1:0]               pick_forward_lane;
  ring_place_t  [   LANES-1:0]               pick_place;
  logic         [   LANES-1:0]               lane_valid;
  logic         [   LANES-1:0][SOURCE_W-1:0] lane_source;
  record_t      [   LANES-1:0]               lane;
  logic         [   LANES-1:0]               lane_forward_q;
  ring_place_t  [   LANES-1:0]               lane_forward_fit_place_q;
  ring_place_t  [   LANES-1:0]               lane_forward_skip_place_q;
  logic         [   LANES-1:0]               lane_forward_skip_q;
  ring_offset_t [   LANES-1:0]               lane_forward_size_q;
  ring_offset_t [   LANES-1:0]               lane_forward_step_q;
  ring_place_t  [   LANES-1:0]               lane_place;
  lane_view_t   [   LANES-1:0]               pick_view;
  lane_view_t   [   LANES-1:0]               lane_view;

  // Ring write side read ahead of admission. A lane now in admission on the
  // same ring is forwarded from its result in the next cycle instead.
  always_comb begin
    for (int unsigned index = 0; index < LANES; index++) begin
      logic [RING_IW-1:0] ring;
      ring = pick[index].ring[RING_IW-1:0];
      pick_place[index] = ring_place[ring];
      pick_view[index] = '{
          used: used_now[ring],
          used_pass: used_pass_now[ring],
          desc_used: desc_used_q[ring],
          area: data_area[ring],
          desc_area: desc_area[ring],
          pending: pending_q[ring],
          run: ring_running[ring],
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
    end else begin
      lane_valid <= pick_valid;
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
  logic    [   LANES-1:0][      CREDIT_W-1:0] lane_blocks_here;
  logic    [   LANES-1:0][      CREDIT_W-1:0] lane_blocks_skip;
  logic                                       first_fit;
  record_t [   LANES-1:0]                     admitted;
  logic    [         1:0]                     record_room;
  logic    [         1:0]                     record_push;
  logic    [         1:0]                     record_in_ready;
  logic    [         1:0][RECORD_LEVEL_W-1:0] record_level;
  record_t [         1:0]                     record_in;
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
      ring_offset_t                size_less;
      logic         [         3:0] regions_here;
      logic         [         3:0] regions_skip;
      logic         [         3:0] credit_fits;
      logic                        fit;
      logic                        exact_fill;
      logic                        open_here;
      logic                        sane;
      logic                        data_room;
      logic                        desc_room;
      logic                        credit_room;
      logic                        queue_room;
      logic                        descriptors_full;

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
      desc_total = offset_add(view.desc_used, ring_offset_t'(DESC_BYTES)
          * (ring_offset_t'(1) + ring_offset_t'(view.settle) + ring_offset_t'(forward)));
      fit_forward = lane_forward_skip_q[index]
          ? offset_at_most(size, lane_forward_skip_place_q[index].to_end)
          : offset_at_most(size, lane_forward_fit_place_q[index].to_end);
      fit_ahead = offset_at_most(size, lane_place[index].to_end);
      fit = forward ? fit_forward : fit_ahead;
      sane = fits_in(used, used_settle, used_last, ~ROOM_W'(area));
      data_room = sane && (size <= area) &&
          (fit ? fits_in(used, used_settle, used_last, view.size_over) :
           fits_in(view.used_pass, pass_settle, pass_last, view.size_over));
      desc_room = offset_at_most(desc_total, view.desc_area);

      // Staging blocks for every 4 KB region the record reaches past an open
      // one. Both placements are counted and checked against the credit, and
      // the fit decision selects late.
      size_less = offset_sub(size, 1);
      open_here = place.position[11:0] != '0;
      regions_here = 4'(offset_add(ring_offset_t'(place.position[11:0]), size_less) >> 12);
      regions_skip = 4'(size_less >> 12);
      lane_blocks_here[index] = CREDIT_W'(32'(regions_here) + 32'(!open_here));
      lane_blocks_skip[index] = CREDIT_W'(32'(regions_skip) + 1);
      if (index == 0) begin
        first_fit = fit;
      end
      lane_blocks[index] = fit ? lane_blocks_here[index] : lane_blocks_skip[index];
      for (int unsigned choice = 0; choice < 4; choice++) begin
        logic [CREDIT_W-1:0] own;
        logic [CREDIT_W-1:0] first;
        own = choice[0] ? lane_blocks_here[index] : lane_blocks_skip[index];
        first = choice[1] ? lane_blocks_here[0] : lane_blocks_skip[0];
        credit_fits[choice] = (index == 0) ? (credit_free >= own)
            : (32'(credit_free) >= 32'(own) + (lane_valid[0] ? 32'(first) : 0));
      end
      credit_room = credit_fits[{first_fit, fit}];
      queue_room  = (index == 0) ? record_room[parity_q]
          : (lane_valid[0] ? (&record_room) : record_room[parity_q]);

      // Descriptor count against the depth less the records still settling,
      // as constant compares
      case ({view.settle, forward})
        2'b00:   descriptors_full = 32'(view.pending) >= DESC_DEPTH;
        2'b11:   descriptors_full = 32'(view.pending) >= DESC_DEPTH - 2;
        default: descriptors_full = 32'(view.pending) >= DESC_DEPTH - 1;
      endcase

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
                     || descriptors_full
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
        .out_valid(record_valid[queue]),
        .out_ready(record_ready[queue]),
        .out_data (record[queue]),
        .level    (record_level[queue])
    );
  end

  // ===========================================================================
  // Ring state
  // ===========================================================================

  for (genvar index = 0; index < LANES; index++) begin : g_last_place
    assign last_place[index] = last_skip_q[index] ? last_skip_place_q[index]
        : last_fit_place_q[index];
  end

  // The write side of a ring as the lanes see it: decisions of the last cycle
  // are written from their register, and read from there meanwhile.
  always_comb begin
    for (int unsigned index = 0; index < NR; index++) begin
      ring_restart[index] = (ring_state_q[index] == RING_START) && enable[index];
      ring_draining[index] = (ring_state_q[index] == RING_DRAIN);
      ring_running[index] = enable[index] && (ring_state_q[index] == RING_RUN);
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

      // A record admitted last cycle is counted in copy only from the next
      // one. It counts here already, so that a drain flush cannot close the
      // block that the record is about to write.
      ring_has_records[index] = (in_copy_q[index] != '0) || ring_settling[index];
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

        // The enable is taken from the register input here, a cycle ahead of
        // its copy, so that IDLE and the write pointers are cleared even when
        // a disable follows at once. The ring runs on the copy, which always
        // follows two cycles later.
        case (ring_state_q[index])
          RING_IDLE: begin
            pass_end_q[index] <= data_area[index];
            to_end_q[index]   <= data_area[index];
            if (ring_cfg[index].enable) begin
              admit_pos_q[index]  <= '0;
              admit_desc_q[index] <= '0;
              ring_state_q[index] <= RING_START;
            end
          end
          RING_START: begin
            pass_end_q[index] <= data_area[index];
            to_end_q[index]   <= data_area[index];
            if (enable[index]) begin
              ring_state_q[index] <= RING_RUN;
            end
          end
          RING_RUN: begin
            if (!enable[index]) begin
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
  // a lane are registered and selected after the register, so that each
  // subtraction runs from flops to flops.
  ring_offset_t [   NR-1:0]         base_used_q;
  ring_offset_t [   NR-1:0]         base_used_pass_q;
  ring_offset_t [LANES-1:0]         fit_used_q;
  ring_offset_t [LANES-1:0]         skip_used_q;
  ring_offset_t [LANES-1:0]         fit_used_pass_q;
  ring_offset_t [LANES-1:0]         skip_used_pass_q;
  logic         [LANES-1:0][NR-1:0] late_settle_q;
  logic         [LANES-1:0]         late_skip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_settle_q <= '0;
    end else begin
      late_settle_q <= settle_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < NR; index++) begin
      ring_offset_t desc_used;
      base_used_q[index]      <= offset_sub(admit_pos_q[index], data_read[index]);
      base_used_pass_q[index] <= offset_sub(pass_end_q[index], data_read[index]);
      desc_used = offset_sub(admit_desc_q[index], desc_read[index]);
      for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
        if (settle_q[lane_index][index]) begin
          desc_used = offset_add(desc_used, ring_offset_t'(DESC_BYTES));
        end
      end
      desc_used_q[index] <= desc_used;
    end
    for (int unsigned index = 0; index < LANES; index++) begin
      fit_used_q[index]       <= offset_sub(last_fit_place_q[index].position, last_read_q[index]);
      skip_used_q[index]      <= offset_sub(last_skip_place_q[index].position, last_read_q[index]);
      fit_used_pass_q[index]  <= offset_sub(last_fit_place_q[index].pass_end, last_read_q[index]);
      skip_used_pass_q[index] <= offset_sub(last_skip_place_q[index].pass_end, last_read_q[index]);
    end
    late_skip_q <= last_skip_q;
  end

  always_comb begin
    for (int unsigned index = 0; index < NR; index++) begin
      used_now[index]      = base_used_q[index];
      used_pass_now[index] = base_used_pass_q[index];
      for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
        if (late_settle_q[lane_index][index]) begin
          used_now[index] = late_skip_q[lane_index] ? skip_used_q[lane_index]
              : fit_used_q[lane_index];
          used_pass_now[index] = late_skip_q[lane_index] ? skip_used_pass_q[lane_index]
              : fit_used_pass_q[lane_index];
        end
      end
    end
  end

  for (genvar index = 0; index < NR; index++) begin : g_status
    assign ring_status[index].data_write = admit_pos_q[index];
    assign ring_status[index].desc_write = admit_desc_q[index];
    assign ring_status[index].idle       = (ring_state_q[index] == RING_IDLE);
  end

  assign decided          = dec_valid_q;
  assign decided_admit    = dec_admit_q;
  assign decided_full     = dec_full_q;
  assign decided_overload = dec_overload_q;
  assign decided_disabled = dec_disabled_q;
  assign decided_source   = dec_source_q;
  assign decided_record   = dec_record_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  credit_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(credit_q) <= SB)
  else $error("%m: staging credit %0d past %0d blocks", credit_q, SB);

  record_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (record_push & ~record_in_ready) == '0)
  else $error("%m: record queue overflow");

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
