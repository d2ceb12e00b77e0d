// =============================================================================
// jm_window.sv : per-thread data windows and packet prefetch
// =============================================================================

module jm_window
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG         = JM_CFG_FULL,
    parameter  type         read_t      = buf_read_t,
    parameter  int unsigned OUTSTANDING = 16,
    localparam int unsigned T           = CFG.threads_per_engine,
    localparam int unsigned TW          = (T > 1) ? $clog2(T) : 1
) (
    input logic clk,
    input logic rst_n,

    // Thread start at hand-off
    input logic             start_valid,
    input logic    [TW-1:0] start_thread,
    input pkt_id_t          start_id,
    input cell_t            start_first_cell,
    input len_t             start_length,

    // New offset at write-back
    input logic             seek_valid,
    input logic    [TW-1:0] seek_thread,
    input logic    [ T-1:0] seek_select,
    input offset_t          seek_offset,
    input len_t             seek_length,

    // Packet end at write-back
    input logic         finish_valid,
    input logic [T-1:0] finish_select,

    // Windows toward the key
    output logic [T-1:0]       window_valid,
    output logic [T-1:0][63:0] window_data,
    output logic [T-1:0]       window_quiet,
    output logic [T-1:0]       window_fresh,

    // Packet buffer reads
    output logic               read_valid,
    input  logic               read_ready,
    output read_t              read_req,
    input  logic               read_data_valid,
    input  logic  [BEAT_W-1:0] read_data
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned WINDOW_BYTES = 8;
  localparam int unsigned LANE_W = $clog2(BEAT_BYTES);
  localparam int unsigned CELL_BEATS = BEATS_PER_CELL;
  localparam int unsigned SLOTS = CELL_BEATS / 2 + 1;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned STORE_DEPTH = SLOTS << TW;
  localparam int unsigned STORE_AW = SLOT_W + TW;
  localparam int unsigned BEAT_COUNT_W = BEAT_IDX_W + 1;
  localparam int unsigned INFLIGHT_W = 3;
  localparam int unsigned LOAD_W = $clog2(CELL_BEATS);
  localparam int unsigned LOAD_COUNT_W = LOAD_W + 2;
  localparam logic [SLOT_W-1:0] PREFETCH_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [BEAT_COUNT_W-1:0] FIRST_PREFETCH = BEAT_COUNT_W'(CELL_BEATS);

  typedef logic [BEAT_IDX_W-1:0] beat_t;
  typedef logic [BEAT_COUNT_W-1:0] beat_count_t;

  typedef struct packed {
    logic [TW-1:0] thread;
    beat_t         beat;
  } tag_t;

  // ===========================================================================
  // Per-thread state
  // ===========================================================================

  pkt_id_t                                        id_q           [T];
  cell_t                                          first_cell_q   [T];
  beat_count_t                                    beat_count_q   [T];
  offset_t                                        offset_q       [T];
  logic        [             1:0][BEAT_IDX_W-1:0] slot_beat_q    [T];
  logic        [             1:0]                 request_q      [T];
  logic        [             1:0][INFLIGHT_W-1:0] inflight_q     [T];
  logic                                           loading_q      [T];
  logic        [      LOAD_W-1:0]                 load_beat_q    [T];
  logic        [      LOAD_W-1:0]                 load_last_q    [T];
  logic        [LOAD_COUNT_W-1:0]                 load_inflight_q[T];
  logic        [             1:0]                 wait_q         [T];
  logic        [            63:0]                 data_q         [T];
  logic        [WINDOW_BYTES-1:0]                 past_end_q     [T];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic logic [STORE_AW-1:0] store_address(input logic [BEAT_COUNT_W-1:0] beat,
                                                        input logic [TW-1:0] thread);
    logic [SLOT_W-1:0] slot;
    slot = (beat < FIRST_PREFETCH) ? SLOT_W'(beat[LOAD_W-1:1]) : PREFETCH_SLOT;
    return {slot, thread};
  endfunction

  // ===========================================================================
  // Seek classification
  // ===========================================================================

  // The low beat holds the window's first byte, the high beat the one after
  logic        [LANE_W-1:0] seek_lane;
  logic                     seek_straddle;
  beat_count_t              seek_beat       [2];
  logic        [       1:0] seek_within;
  logic        [       1:0] seek_in_cell;
  logic        [       1:0] seek_slot_match;
  logic        [       1:0] seek_slot_busy;
  logic        [       1:0] seek_present;
  logic        [       1:0] seek_fetch;
  logic        [       1:0] seek_wait;
  logic        [       1:0] seek_parity;
  beat_count_t              seek_beat_count;

  assign seek_lane     = seek_offset[LANE_W-1:0];
  assign seek_straddle = (32'(seek_lane) + WINDOW_BYTES) > BEAT_BYTES;
  assign seek_beat[0]  = BEAT_COUNT_W'(seek_offset[OFFSET_W-1:LANE_W]);
  assign seek_beat[1]  = seek_beat[0] + 1'b1;
  // Thread state of the seeking thread
  // The one-hot select comes from a register, so no decoder of the thread
  // number drives every per-thread mux of the seek path.
  beat_t [1:0] seek_slot_beat;
  logic  [1:0] seek_request;
  logic  [1:0] seek_inflight;

  always_comb begin
    seek_beat_count = '0;
    seek_slot_beat  = '0;
    seek_request    = '0;
    seek_inflight   = '0;
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (seek_select[thread]) begin
        seek_beat_count |= beat_count_q[thread];
        seek_slot_beat |= slot_beat_q[thread];
        seek_request |= request_q[thread];
        seek_inflight[0] |= (inflight_q[thread][0] != '0);
        seek_inflight[1] |= (inflight_q[thread][1] != '0);
      end
    end
  end

  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      seek_parity[half] = seek_beat[half][0];
      seek_within[half] = seek_beat[half] < seek_beat_count;
      seek_in_cell[half] = seek_beat[half] < FIRST_PREFETCH;
      seek_slot_match[half] = BEAT_COUNT_W'(seek_slot_beat[seek_parity[half]]) == seek_beat[half];
      seek_slot_busy[half] = seek_request[seek_parity[half]] || seek_inflight[seek_parity[half]];
      seek_present[half]    = !seek_within[half] || seek_in_cell[half]
                              || (seek_slot_match[half] && !seek_slot_busy[half]);
      seek_fetch[half]      = seek_valid && seek_within[half] && !seek_in_cell[half]
                              && !seek_slot_match[half];
    end
    seek_wait[0] = !seek_present[0];
    seek_wait[1] = seek_straddle && !seek_present[1];
  end

  // Byte positions of the new window
  // A byte is past the end when the length is at most its offset. The
  // compare is split above the low three bits of the offset, so each byte
  // adds its index to those bits only and no carry runs the whole offset.
  localparam int unsigned INDEX_W = $clog2(WINDOW_BYTES);
  localparam int unsigned UPPER_W = OFFSET_W - INDEX_W;

  logic [WINDOW_BYTES-1:0] seek_byte_high;
  logic [WINDOW_BYTES-1:0] seek_byte_past_end;
  logic [     UPPER_W-1:0] length_upper;
  logic [     UPPER_W-1:0] offset_upper;
  logic [     UPPER_W-1:0] offset_carry;
  logic                    length_below;
  logic                    length_equal;
  logic                    length_next;

  assign length_upper = seek_length[OFFSET_W-1:INDEX_W];
  assign offset_upper = seek_offset[OFFSET_W-1:INDEX_W];
  assign length_below = length_upper < offset_upper;
  assign length_equal = length_upper == offset_upper;

  // Upper length one above the upper offset, with the carries of the
  // increment formed in parallel
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < UPPER_W; bit_index++) begin
      offset_carry[bit_index] = 1'b1;
      for (int unsigned below = 0; below < bit_index; below++) begin
        offset_carry[bit_index] &= offset_upper[below];
      end
    end
    length_next = !(&offset_upper) && (length_upper == (offset_upper ^ offset_carry));
  end

  always_comb begin
    logic [INDEX_W:0] lower;
    logic             lower_fits;
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      seek_byte_high[index] = (32'(seek_lane) + index) >= BEAT_BYTES;
      lower = {1'b0, seek_offset[INDEX_W-1:0]} + (INDEX_W + 1)'(index);
      lower_fits = seek_length[INDEX_W-1:0] <= lower[INDEX_W-1:0];
      seek_byte_past_end[index] = lower[INDEX_W]
          ? (length_below || length_equal || (length_next && lower_fits))
          : (length_below || (length_equal && lower_fits));
    end
  end

  // ===========================================================================
  // Response register
  // ===========================================================================

  // Read data is registered before it is stored or merged, so the tag FIFO
  // read and the byte select fall in separate cycles.
  logic              response_valid_q;
  tag_t              response_tag_q;
  logic [BEAT_W-1:0] response_data_q;
  tag_t              fifo_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_valid_q <= 1'b0;
    end else begin
      response_valid_q <= read_data_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_data_valid) begin
      response_tag_q  <= fifo_tag;
      response_data_q <= read_data;
    end
  end

  // ===========================================================================
  // First-cell and prefetch store
  // ===========================================================================

  // Even and odd beats live in separate RAMs, so a window that straddles two
  // beats reads both in one cycle. Slots 0 to 3 hold the first cell and the
  // last slot holds the prefetched beat of that parity.
  logic [         1:0]             store_write;
  logic [STORE_AW-1:0]             store_write_address;
  logic [STORE_AW-1:0]             store_read_address  [2];
  logic [         1:0][BEAT_W-1:0] store_read_data;

  logic                            response_in_cell;

  assign response_in_cell = BEAT_COUNT_W'(response_tag_q.beat) < FIRST_PREFETCH;
  assign store_write_address = store_address(
      BEAT_COUNT_W'(response_tag_q.beat), response_tag_q.thread
  );

  always_comb begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      store_write[parity] = response_valid_q && (response_tag_q.beat[0] == parity[0]);
      store_read_address[parity] =
          store_address((seek_parity[0] == parity[0]) ? seek_beat[0] : seek_beat[1], seek_thread);
    end
  end

  for (genvar parity = 0; parity < 2; parity++) begin : g_store
    jm_ram_1r1w #(
        .DEPTH(STORE_DEPTH),
        .WIDTH(BEAT_W)
    ) u_store (
        .clk  (clk),
        .we   (store_write[parity]),
        .waddr(store_write_address),
        .wdata(response_data_q),
        .re   (seek_valid),
        .raddr(store_read_address[parity]),
        .rdata(store_read_data[parity])
    );
  end

  // Store read stage
  logic                    fill_valid_q;
  logic [          TW-1:0] fill_thread_q;
  logic [      LANE_W-1:0] fill_lane_q;
  logic                    fill_low_parity_q;
  logic [WINDOW_BYTES-1:0] fill_enable_q;
  logic [WINDOW_BYTES-1:0] fill_zero_q;
  logic [WINDOW_BYTES-1:0] fill_high_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= seek_valid;
    end
  end

  // Thread filled in the previous cycle
  logic [T-1:0] fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= fill_valid_q ? (T'(1) << fill_thread_q) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (seek_valid) begin
      fill_thread_q     <= seek_thread;
      fill_lane_q       <= seek_lane;
      fill_low_parity_q <= seek_parity[0];
      fill_high_q       <= seek_byte_high;
      fill_zero_q       <= seek_byte_past_end;
      for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
        fill_enable_q[index] <= seek_byte_past_end[index] || !seek_wait[seek_byte_high[index]];
      end
    end
  end

  // Byte select from the two beats
  logic [WINDOW_BYTES-1:0][7:0] fill_bytes;

  always_comb begin
    logic [BEAT_W-1:0] beat_data;
    logic [LANE_W-1:0] lane;
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      lane                             = fill_lane_q + LANE_W'(index);
      beat_data                        = store_read_data[fill_low_parity_q^fill_high_q[index]];
      fill_bytes[WINDOW_BYTES-1-index] = fill_zero_q[index] ? 8'h00 : beat_data[8*lane+:8];
    end
  end

  // ===========================================================================
  // Responses merged into waiting windows
  // ===========================================================================

  logic                                             response_seek;
  logic        [      LANE_W-1:0]                   response_lane;
  beat_count_t                                      response_beat;
  beat_count_t                                      response_beat_before;
  logic        [             1:0]                   seek_hit;
  logic        [WINDOW_BYTES-1:0]                   seek_merge;
  logic        [           T-1:0][             1:0] response_hit;
  logic        [           T-1:0][WINDOW_BYTES-1:0] merge_enable;
  logic        [WINDOW_BYTES-1:0][             7:0] merge_bytes;

  // A response for the thread seeking in this cycle is matched against the
  // new window, so a beat that lands during the seek is not missed.
  assign response_seek = seek_valid && seek_select[response_tag_q.thread];
  assign response_lane = response_seek ? seek_lane : offset_q[response_tag_q.thread][LANE_W-1:0];

  // Hits against every thread's stored window and against the seek
  // Each thread compares the response beat with its own offset, and the seek
  // picks between the two hits late, so neither the response tag nor the
  // seek selects a thread's state ahead of the compares. The high beat is
  // matched as the response beat less one, which takes the adder off the
  // seek side.
  assign response_beat = BEAT_COUNT_W'(response_tag_q.beat);
  assign response_beat_before = response_beat - 1'b1;

  always_comb begin
    seek_hit[0] = seek_wait[0] && (response_beat == seek_beat[0]);
    seek_hit[1] = seek_wait[1] && (response_beat_before == seek_beat[0]);
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      seek_merge[index] = seek_hit[seek_byte_high[index]] && !seek_byte_past_end[index];
    end
    for (int unsigned thread = 0; thread < T; thread++) begin
      beat_count_t       low_beat;
      logic        [1:0] stored_hit;
      logic              here;
      logic              seeking;
      logic              stored_merge;
      low_beat = BEAT_COUNT_W'(offset_q[thread][OFFSET_W-1:LANE_W]);
      stored_hit[0] = wait_q[thread][0] && (response_beat == low_beat);
      stored_hit[1] = wait_q[thread][1] && (response_beat_before == low_beat);
      here = response_valid_q && (response_tag_q.thread == TW'(thread));
      seeking = seek_valid && seek_select[thread];
      response_hit[thread] = !here ? '0 : seeking ? seek_hit : stored_hit;
      for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
        stored_merge = stored_hit[(32'(offset_q[thread][LANE_W-1:0]) + index) >= BEAT_BYTES]
                       && !past_end_q[thread][index];
        merge_enable[thread][index] = here && (seeking ? seek_merge[index] : stored_merge);
      end
    end
  end

  always_comb begin
    logic [LANE_W-1:0] lane;
    for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
      lane = response_lane + LANE_W'(index);
      merge_bytes[WINDOW_BYTES-1-index] = response_data_q[8*lane+:8];
    end
  end

  // ===========================================================================
  // Read requests
  // ===========================================================================

  logic    [        2*T-1:0] slot_request;
  logic    [        2*T-1:0] slot_grant;
  logic                      slot_grant_valid;
  // The parity of a slot grant is taken from the one-hot grant
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [$clog2(2*T)-1:0] slot_grant_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [          T-1:0] load_request;
  logic    [          T-1:0] load_grant;
  logic                      load_grant_valid;
  logic    [         TW-1:0] load_grant_index;
  logic                      tag_ready;
  logic                      read_fire;
  logic                      issue;
  logic                      issue_slot;
  logic    [         TW-1:0] issue_thread;
  pkt_id_t                   issue_id;
  cell_t                     issue_first_cell;
  tag_t                      issue_tag;
  logic                      pending_valid_q;
  read_t                     pending_req_q;
  tag_t                      pending_tag_q;

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      slot_request[2*thread]   = request_q[thread][0];
      slot_request[2*thread+1] = request_q[thread][1];
      load_request[thread]     = loading_q[thread];
    end
  end

  jm_rr_arb #(
      .N(2 * T)
  ) u_slot_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (slot_request),
      .advance    (issue && issue_slot),
      .grant      (slot_grant),
      .grant_valid(slot_grant_valid),
      .grant_index(slot_grant_index)
  );

  jm_rr_arb #(
      .N(T)
  ) u_load_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (load_request),
      .advance    (issue && !issue_slot),
      .grant      (load_grant),
      .grant_valid(load_grant_valid),
      .grant_index(load_grant_index)
  );

  // Prefetch and far reads go ahead of first-cell loads
  assign issue_slot   = slot_grant_valid;
  assign issue_thread = issue_slot ? slot_grant_index[TW:1] : load_grant_index;

  // Request fields by AND-OR on the one-hot grants
  // A mux on the thread number would wait for the grant's encoder.
  always_comb begin
    issue_tag.thread = issue_thread;
    issue_tag.beat   = '0;
    issue_id         = '0;
    issue_first_cell = '0;
    for (int unsigned thread = 0; thread < T; thread++) begin
      logic chosen;
      chosen = issue_slot ? (slot_grant[2*thread] || slot_grant[2*thread+1]) : load_grant[thread];
      if (issue_slot) begin
        for (int unsigned parity = 0; parity < 2; parity++) begin
          issue_tag.beat |= slot_grant[2*thread+parity] ? slot_beat_q[thread][parity] : '0;
        end
      end else begin
        issue_tag.beat |= load_grant[thread] ? BEAT_IDX_W'(load_beat_q[thread]) : '0;
      end
      issue_id |= chosen ? id_q[thread] : '0;
      issue_first_cell |= chosen ? first_cell_q[thread] : '0;
    end
  end

  // Request register
  // The arbiters' choice moves with every seek and start, so it is captured
  // here and held until the packet buffer takes it. A read counts as issued
  // from the capture on.
  assign issue = (slot_grant_valid || load_grant_valid) && (!pending_valid_q || read_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_valid_q <= 1'b0;
    end else if (!pending_valid_q || read_fire) begin
      pending_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      pending_tag_q            <= issue_tag;
      pending_req_q.id         <= issue_id;
      pending_req_q.first_cell <= issue_first_cell;
      pending_req_q.beat       <= issue_tag.beat;
    end
  end

  // The tag FIFO only fills on a taken read, so its ready cannot fall while
  // a read waits.
  assign read_valid = pending_valid_q && tag_ready;
  assign read_fire  = read_valid && read_ready;
  assign read_req   = pending_req_q;

  // Tags of reads in flight, data returns in request order
  logic                             tag_valid;
  logic [$clog2(OUTSTANDING+1)-1:0] tag_level;

  jm_fifo #(
      .T    (tag_t),
      .DEPTH(OUTSTANDING)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_fire),
      .in_ready (tag_ready),
      .in_data  (pending_tag_q),
      .out_valid(tag_valid),
      .out_ready(read_data_valid),
      .out_data (fifo_tag),
      .level    (tag_level)
  );

  // ===========================================================================
  // State update
  // ===========================================================================

  beat_count_t start_beat_count;

  assign start_beat_count = BEAT_COUNT_W'((32'(start_length) + BEAT_BYTES - 1) >> LANE_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        request_q[thread]       <= '0;
        inflight_q[thread]      <= '0;
        loading_q[thread]       <= 1'b0;
        load_inflight_q[thread] <= '0;
        wait_q[thread]          <= '0;
      end
    end else begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        logic       here_start;
        logic       here_seek;
        logic       here_load;
        logic       here_response;
        logic       here_finish;
        logic [1:0] next_wait;
        here_start    = start_valid && (start_thread == TW'(thread));
        here_seek     = seek_valid && seek_select[thread];
        here_load     = issue && !issue_slot && load_grant[thread];
        here_response = response_valid_q && (response_tag_q.thread == TW'(thread));
        here_finish   = finish_valid && finish_select[thread];

        // Slot requests and reads in flight
        for (int unsigned parity = 0; parity < 2; parity++) begin
          logic set_request;
          logic issued;
          logic returned;
          set_request = 1'b0;
          if (here_start) begin
            set_request = (32'(start_beat_count) > CELL_BEATS + parity);
          end
          if (here_seek) begin
            for (int unsigned half = 0; half < 2; half++) begin
              set_request |= seek_fetch[half] && (seek_parity[half] == parity[0]);
            end
          end
          issued   = issue && slot_grant[2*thread+parity];
          returned = here_response && !response_in_cell && (response_tag_q.beat[0] == parity[0]);
          if (set_request) begin
            request_q[thread][parity] <= 1'b1;
          end else if (issued || here_finish) begin
            request_q[thread][parity] <= 1'b0;
          end
          if (issued && !returned) begin
            inflight_q[thread][parity] <= inflight_q[thread][parity] + 1'b1;
          end else if (returned && !issued) begin
            inflight_q[thread][parity] <= inflight_q[thread][parity] - 1'b1;
          end
        end

        // First-cell loads
        if (here_start) begin
          loading_q[thread] <= (start_beat_count != '0);
        end else if (here_load && (load_beat_q[thread] == load_last_q[thread])) begin
          loading_q[thread] <= 1'b0;
        end
        if (here_load && !(here_response && response_in_cell)) begin
          load_inflight_q[thread] <= load_inflight_q[thread] + 1'b1;
        end else if (here_response && response_in_cell && !here_load) begin
          load_inflight_q[thread] <= load_inflight_q[thread] - 1'b1;
        end

        // Waits for beats still to arrive
        next_wait = here_seek ? seek_wait : wait_q[thread];
        next_wait &= ~response_hit[thread];
        if (here_start) begin
          next_wait = {1'b0, start_beat_count != '0};
        end
        wait_q[thread] <= next_wait;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (start_valid && (start_thread == TW'(thread))) begin
        id_q[thread] <= start_id;
        first_cell_q[thread] <= start_first_cell;
        beat_count_q[thread] <= start_beat_count;
        offset_q[thread] <= '0;
        slot_beat_q[thread][0] <= BEAT_IDX_W'(CELL_BEATS);
        slot_beat_q[thread][1] <= BEAT_IDX_W'(CELL_BEATS + 1);
        load_beat_q[thread] <= '0;
        load_last_q[thread]    <= (start_beat_count >= FIRST_PREFETCH)
                                  ? LOAD_W'(CELL_BEATS - 1) : LOAD_W'(start_beat_count - 1'b1);
        data_q[thread] <= '0;
        for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
          past_end_q[thread][index] <= (32'(index) >= 32'(start_length));
        end
      end else begin
        if (seek_valid && seek_select[thread]) begin
          offset_q[thread]   <= seek_offset;
          past_end_q[thread] <= seek_byte_past_end;
          for (int unsigned half = 0; half < 2; half++) begin
            if (seek_fetch[half]) begin
              slot_beat_q[thread][seek_parity[half]] <= seek_beat[half][BEAT_IDX_W-1:0];
            end
          end
        end
        if (issue && !issue_slot && load_grant[thread]) begin
          load_beat_q[thread] <= load_beat_q[thread] + 1'b1;
        end
        for (int unsigned index = 0; index < WINDOW_BYTES; index++) begin
          if (fill_valid_q && (fill_thread_q == TW'(thread)) && fill_enable_q[index]) begin
            data_q[thread][8*(WINDOW_BYTES-1-index)+:8] <= fill_bytes[WINDOW_BYTES-1-index];
          end else if (merge_enable[thread][index]) begin
            data_q[thread][8*(WINDOW_BYTES-1-index)+:8] <= merge_bytes[WINDOW_BYTES-1-index];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      window_valid[thread] = !loading_q[thread] && (load_inflight_q[thread] == '0)
                             && (wait_q[thread] == '0)
                             && !(fill_valid_q && (fill_thread_q == TW'(thread)));
      window_data[thread] = data_q[thread];
      window_quiet[thread] = (request_q[thread] == '0) && (inflight_q[thread][0] == '0)
                             && (inflight_q[thread][1] == '0);
      window_fresh[thread] = fresh_q[thread] && window_valid[thread];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  tags_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(tag_level) <= OUTSTANDING)
  else $error("%m: %0d reads in flight", tag_level);

  response_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) read_data_valid |-> tag_valid)
  else $error("%m: read data without a request in flight");

  request_inside_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (BEAT_COUNT_W'(issue_tag.beat) < beat_count_q[issue_thread]))
  else $error("%m: read of beat %0d at or past the packet end", issue_tag.beat);

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && !read_ready |=> read_valid && $stable(
      read_req
  ))
  else $error("%m: read request changed or withdrawn before it was taken");

  no_seek_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n)
      seek_valid |-> !loading_q[seek_thread] && (load_inflight_q[seek_thread] == '0))
  else $error("%m: seek on thread %0d before its first cell is loaded", seek_thread);

  seek_select_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      seek_valid |-> (seek_select == (T'(1) << seek_thread)))
  else $error("%m: seek select disagrees with thread %0d", seek_thread);

  start_on_quiet_thread :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> window_quiet[start_thread])
  else $error("%m: start on thread %0d with reads of its last packet out", start_thread);

  no_seek_during_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(seek_valid && start_valid && (seek_thread == start_thread)))
  else $error("%m: seek and start on one thread");

  for (genvar thread = 0; thread < T; thread++) begin : g_thread_checks
    slot_reads_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        (inflight_q[thread][0] != '1) && (inflight_q[thread][1] != '1))
    else $error("%m: slot read count of thread %0d saturated", thread);

    window_not_filled_while_waiting :
    assert property (@(posedge clk) disable iff (!rst_n)
        window_valid[thread] |-> (wait_q[thread] == '0))
    else $error("%m: window of thread %0d valid with beats missing", thread);
  end
`endif

endmodule
