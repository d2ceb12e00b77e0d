// =============================================================================
// jm_verdict_fv.sv : verdict release proof harness
// =============================================================================

module jm_verdict_fv
  import jm_pkg::*;
  import jm_verdict_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [              1:0] source_valid,
    input pkt_id_t [              1:0] source_id,
    input seq_t    [              1:0] source_seq,
    input logic    [              1:0] source_keep,
    input logic    [CAPTURE_LANES-1:0] capture_ready,
    input logic    [CAPTURE_LANES-1:0] release_ready,
    input logic                        watch_port,
    input logic    [              2:0] watch_slot
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned SOURCES = CFG.num_engines + 1;
  localparam int unsigned BOUND = release_bound(CFG.num_ports, CFG.num_engines, CFG.ids_per_port);

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Only the packet ID, sequence number and keep bit steer a verdict. The
  // other fields are carried to the outputs unchanged and are tied off.
  verdict_msg_t [SOURCES-1:0] source;
  logic                       verdict_valid;
  verdict_msg_t               verdict;
  logic                       error_valid;
  verdict_msg_t               error;

  always_comb begin
    for (int unsigned index = 0; index < SOURCES; index++) begin
      source[index]              = '0;
      source[index].packet.id    = source_id[index];
      source[index].packet.seq   = source_seq[index];
      source[index].verdict.keep = source_keep[index];
    end
  end

  assign verdict_valid = source_valid[0];
  assign verdict       = source[0];
  assign error_valid   = source_valid[1];
  assign error         = source[1];

  logic                             verdict_ready;
  logic                             error_ready;
  logic         [CAPTURE_LANES-1:0] capture_valid;
  capture_req_t [CAPTURE_LANES-1:0] capture;
  logic         [CAPTURE_LANES-1:0] release_valid;
  release_t     [CAPTURE_LANES-1:0] release_req;

  jm_verdict #(
      .CFG(CFG)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict      (verdict),
      .error_valid  (error_valid),
      .error_ready  (error_ready),
      .error        (error),
      .capture_valid(capture_valid),
      .capture_ready(capture_ready),
      .capture      (capture),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_req  (release_req)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The watched slot is taken from free inputs in the first cycle and then
  // held, so it stands for any constant. A register that only holds itself
  // would be folded to a constant by the optimization of the proof script.
  logic       watch_port_q;
  logic [2:0] watch_slot_q;

  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_port_q <= watch_port;
      watch_slot_q <= watch_slot;
    end
  end

  logic [      SOURCES-1:0] source_ready;
  logic [      SOURCES-1:0] source_well_formed;
  logic [      SOURCES-1:0] source_fresh;
  logic [      SOURCES-1:0] source_id_unique;
  logic                     sources_distinct;
  logic [CAPTURE_LANES-1:0] capture_fire;
  logic [CAPTURE_LANES-1:0] capture_known;
  logic [CAPTURE_LANES-1:0] release_fire;
  logic [CAPTURE_LANES-1:0] release_known;
  logic                     lanes_distinct;
  logic                     watch_waiting;
  logic [              5:0] watch_wait;

  assign source_ready = {error_ready, verdict_ready};

  jm_verdict_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .source_valid      (source_valid),
      .source_ready      (source_ready),
      .source            (source),
      .capture_valid     (capture_valid),
      .capture_ready     (capture_ready),
      .capture           (capture),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .watch_port        (watch_port_q),
      .watch_slot        (watch_slot_q),
      .source_well_formed(source_well_formed),
      .source_fresh      (source_fresh),
      .source_id_unique  (source_id_unique),
      .sources_distinct  (sources_distinct),
      .capture_fire      (capture_fire),
      .capture_known     (capture_known),
      .release_fire      (release_fire),
      .release_known     (release_known),
      .lanes_distinct    (lanes_distinct),
      .watch_waiting     (watch_waiting),
      .watch_wait        (watch_wait)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Offers are well formed and held until taken
  always_comb begin
    if (rst_n) begin
      assume (sources_distinct);
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (source_valid[index]) begin
          assume (source_well_formed[index]);
          assume (source_fresh[index]);
          assume (source_id_unique[index]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if ($past(source_valid[index] && !source_ready[index])) begin
          assume (source_valid[index] && (source[index] == $past(source[index])));
        end
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Each open verdict of the shadow sits in exactly one place of the unit: an
  // input register, the table write stage or the table while its sequence
  // number is at or past the read pointer, and the table read, the outcome
  // queue or a lane register once it has been read. Places before the read
  // pointer keep sequence order, so their slots follow from the pointer.
  // Table words are decoded with the unit's own entry type, and queue
  // entries are read field by field through the hierarchy, so a change of
  // either layout reaches these checks.

  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SLOT_W = $clog2(IDS);
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned INPUTS = 2 * SOURCES;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [SLOT_W:0] span_t;

  if (NP > CAPTURE_LANES) begin : g_lane_check
    $error("the invariants take one port per lane");
  end

  // Input registers, head then second entry of each source. Entries are
  // held oldest first, then the arrival register.
  logic         [ INPUTS-1:0] input_valid;
  verdict_msg_t [ INPUTS-1:0] input_item;
  logic         [SOURCES-1:0] input_slice_ok;

  for (genvar index = 0; index < SOURCES; index++) begin : g_input
    logic         [1:0] hold_valid;
    verdict_msg_t [1:0] hold;
    logic               arrival_valid;
    verdict_msg_t       arrival;

    assign hold_valid = u_verdict.g_source[index].u_input.hold_valid_q;
    assign hold = u_verdict.g_source[index].u_input.hold_q;
    assign arrival_valid = u_verdict.g_source[index].u_input.arrival_valid_q;
    assign arrival = u_verdict.g_source[index].u_input.arrival_q;

    assign input_valid[2*index] = hold_valid[0] || arrival_valid;
    assign input_valid[2*index+1] = hold_valid[0] && (hold_valid[1] || arrival_valid);
    assign input_item[2*index] = hold_valid[0] ? hold[0] : arrival;
    assign input_item[2*index+1] = hold_valid[1] ? hold[1] : arrival;
    assign input_slice_ok[index] = (!hold_valid[1] || hold_valid[0])
        && !(hold_valid[1] && arrival_valid);
  end

  logic [INPUTS-1:0] input_well_formed;
  always_comb begin
    for (int unsigned index = 0; index < INPUTS; index++) begin
      input_well_formed[index] = !input_valid[index]
          || ((32'(input_item[index].packet.id[PKT_ID_W-1-:PORT_W]) < NP)
              && ((input_item[index].packet.id[LOCAL_ID_W-1:0] >> SLOT_W) == '0));
    end
  end

  // Open verdicts hold distinct IDs within a port
  logic [NP-1:0] ids_distinct;
  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      ids_distinct[port] = 1'b1;
      for (int unsigned first = 0; first < IDS; first++) begin
        for (int unsigned second = first + 1; second < IDS; second++) begin
          if (u_shadow.delivered_q[port][first] && u_shadow.delivered_q[port][second]
              && (u_shadow.id_q[port][first] == u_shadow.id_q[port][second])) begin
            ids_distinct[port] = 1'b0;
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NP; port++) begin : g_port
    localparam int unsigned LANE = port % CAPTURE_LANES;

    seq_t                           base;
    seq_t                           next;
    seq_t                           after;
    span_t                          read_count;
    span_t                          leaving;
    logic                           pending;
    logic           [          2:0] level;
    logic           [          1:0] fifo_read;
    logic           [          1:0] fifo_write;
    logic           [      IDS-1:0] valid;
    logic                           write_enable;
    slot_t                          write_slot;
    verdict_entry_t                 write_entry;
    verdict_entry_t [      IDS-1:0] table_entry;
    verdict_entry_t                 read_entry;
    logic           [OUT_DEPTH-1:0] fifo_keep;
    pkt_id_t        [OUT_DEPTH-1:0] fifo_capture_id;
    pkt_id_t        [OUT_DEPTH-1:0] fifo_release_id;
    logic           [          3:0] lane_valid;
    pkt_id_t        [          3:0] lane_id;
    logic                           lane_ok;
    logic                           pipe_ok;
    logic           [      IDS-1:0] slot_ok;
    logic           [          3:0] lane_entry_known;
    logic           [OUT_DEPTH-1:0] fifo_ok;

    assign base         = u_shadow.base_q[port];
    assign next         = u_verdict.g_port[port].next_seq_q;
    assign after        = u_verdict.g_port[port].after_seq_q;
    assign pending      = u_verdict.g_port[port].read_pending_q;
    assign level        = u_verdict.g_port[port].u_out.g_flops.level_q;
    assign fifo_read    = u_verdict.g_port[port].u_out.g_flops.read_pointer_q;
    assign fifo_write   = u_verdict.g_port[port].u_out.g_flops.write_pointer_q;
    assign valid        = u_verdict.g_port[port].valid_q;
    assign write_enable = u_verdict.g_port[port].write_enable_q;
    assign write_slot   = u_verdict.g_port[port].write_slot_q;
    assign write_entry  = u_verdict.g_port[port].write_entry_q;
    assign read_entry   = verdict_entry_t'(u_verdict.g_port[port].u_table.g_flops.rdata_q);

    for (genvar slot = 0; slot < IDS; slot++) begin : g_table
      assign table_entry[slot] = verdict_entry_t'(u_verdict.g_port[port].u_table.g_flops.mem_q[slot]);
    end

    for (genvar entry = 0; entry < OUT_DEPTH; entry++) begin : g_fifo
      assign fifo_keep[entry] = u_verdict.g_port[port].u_out.g_flops.entry_q[entry].keep;
      assign fifo_capture_id[entry] = u_verdict.g_port[port].u_out.g_flops.entry_q[entry].capture.id;
      assign fifo_release_id[entry] =
          u_verdict.g_port[port].u_out.g_flops.entry_q[entry].release_item.id;
    end

    // Lane registers, capture head and second entry, then release head and
    // second entry
    logic [1:0] capture_level;
    logic       capture_read;
    logic [1:0] release_level;
    logic       release_read;

    assign capture_level = u_verdict.g_lane[LANE].u_capture.g_flops.level_q;
    assign capture_read = u_verdict.g_lane[LANE].u_capture.g_flops.read_pointer_q;
    assign release_level = u_verdict.g_lane[LANE].u_release.g_flops.level_q;
    assign release_read = u_verdict.g_lane[LANE].u_release.g_flops.read_pointer_q;

    assign lane_valid = {
      release_level == 2'd2, release_level != 2'd0, capture_level == 2'd2, capture_level != 2'd0
    };
    assign lane_id = {
      u_verdict.g_lane[LANE].u_release.g_flops.entry_q[!release_read].id,
      u_verdict.g_lane[LANE].u_release.g_flops.entry_q[release_read].id,
      u_verdict.g_lane[LANE].u_capture.g_flops.entry_q[!capture_read].id,
      u_verdict.g_lane[LANE].u_capture.g_flops.entry_q[capture_read].id
    };
    assign lane_ok = (capture_level <= 2'd2) && (release_level <= 2'd2)
        && (u_verdict.g_lane[LANE].u_capture.g_flops.write_pointer_q == 1'(capture_read + capture_level))
        && (u_verdict.g_lane[LANE].u_release.g_flops.write_pointer_q == 1'(release_read + release_level))
        && (u_verdict.g_lane[LANE].u_capture.in_ready_q == (capture_level != 2'd2))
        && (u_verdict.g_lane[LANE].u_release.in_ready_q == (release_level != 2'd2));

    // Read pointer, outcome queue and the count of read verdicts still open
    assign read_count = span_t'(next - base);
    assign leaving = read_count - span_t'(pending) - span_t'(level);
    assign pipe_ok = (seq_t'(next - base) <= seq_t'(IDS)) && (after == next + 1'b1)
        && (u_verdict.g_port[port].head_valid_q == valid[next[SLOT_W-1:0]])
        && (level <= 3'(OUT_DEPTH)) && (fifo_write == fifo_read + level[1:0])
        && (u_verdict.g_port[port].u_out.in_ready_q == (level != 3'(OUT_DEPTH)))
        && (4'(pending) + 4'(level) <= 4'(read_count))
        && (4'(pending) + 4'(level) <= 4'(OUT_DEPTH));

    // Every slot of the window
    always_comb begin
      for (int unsigned slot = 0; slot < IDS; slot++) begin
        slot_t   offset;
        logic    read;
        logic    open;
        logic    kept;
        pkt_id_t id;
        logic [2:0] places;
        logic [2:0] lane_matches;
        offset        = slot_t'(slot) - base[SLOT_W-1:0];
        read          = (span_t'(offset) < read_count);
        open          = u_shadow.delivered_q[port][slot];
        kept          = u_shadow.keep_q[port][slot];
        id            = {PORT_W'(port), (LOCAL_ID_W - SLOT_W)'(0), u_shadow.id_q[port][slot]};
        slot_ok[slot] = 1'b1;

        // Shadow bookkeeping
        if (u_shadow.done_q[port][slot] && (!read || open)) begin
          slot_ok[slot] = 1'b0;
        end
        if (read && !open && !u_shadow.done_q[port][slot]) begin
          slot_ok[slot] = 1'b0;
        end

        // Places before the read pointer
        places = 3'(valid[slot]) + 3'(write_enable && (write_slot == slot_t'(slot)));
        for (int unsigned index = 0; index < INPUTS; index++) begin
          if (input_valid[index] && (input_item[index].packet.id[PKT_ID_W-1-:PORT_W] == PORT_W'(port))
              && (input_item[index].packet.seq[SLOT_W-1:0] == slot_t'(slot))) begin
            places = places + 3'd1;
            if ((input_item[index].packet.id != id)
                || (input_item[index].verdict.keep != kept)) begin
              slot_ok[slot] = 1'b0;
            end
          end
        end
        if (places != 3'(open && !read)) begin
          slot_ok[slot] = 1'b0;
        end
        if (valid[slot] && ((table_entry[slot].id != id)
            || (table_entry[slot].verdict.keep != kept))) begin
          slot_ok[slot] = 1'b0;
        end
        if (write_enable && (write_slot == slot_t'(slot))
            && ((write_entry.id != id) || (write_entry.verdict.keep != kept))) begin
          slot_ok[slot] = 1'b0;
        end

        // Lane registers hold the open verdicts read before the queue. A
        // slot that is not open may keep a stale ID, so only open slots count.
        lane_matches = '0;
        for (int unsigned entry = 0; entry < 4; entry++) begin
          if (open && lane_valid[entry] && (lane_id[entry] == id)) begin
            lane_matches = lane_matches + 3'd1;
            if (kept != (entry < 2)) begin
              slot_ok[slot] = 1'b0;
            end
          end
        end
        if (open && (lane_matches != 3'(span_t'(offset) < leaving))) begin
          slot_ok[slot] = 1'b0;
        end
      end
    end

    // Every lane register entry is an open verdict of the port
    always_comb begin
      for (int unsigned entry = 0; entry < 4; entry++) begin
        lane_entry_known[entry] = !lane_valid[entry];
        for (int unsigned slot = 0; slot < IDS; slot++) begin
          if (u_shadow.delivered_q[port][slot] && (lane_id[entry]
              == {PORT_W'(port), (LOCAL_ID_W - SLOT_W)'(0), u_shadow.id_q[port][slot]})) begin
            lane_entry_known[entry] = 1'b1;
          end
        end
      end
    end

    // Outcome queue and table read, in sequence order up to the read pointer
    always_comb begin
      for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
        slot_t       slot;
        logic  [1:0] place;
        slot = slot_t'(next - seq_t'(pending) - seq_t'(level) + seq_t'(entry));
        place = 2'(fifo_read + 2'(entry));
        fifo_ok[entry] = (3'(entry) >= level) || (u_shadow.delivered_q[port][slot]
            && (fifo_capture_id[place] == {PORT_W'(port), (LOCAL_ID_W - SLOT_W)'(0), u_shadow.id_q[port][slot]})
            && (fifo_release_id[place] == fifo_capture_id[place])
            && (fifo_keep[place] == u_shadow.keep_q[port][slot]));
      end
    end

    logic  read_ok;
    slot_t read_slot;
    assign read_slot = slot_t'(next - 1'b1);
    assign read_ok = !pending || (u_shadow.delivered_q[port][read_slot]
        && (read_entry.id == {PORT_W'(port), (LOCAL_ID_W - SLOT_W)'(0), u_shadow.id_q[port][read_slot]})
        && (read_entry.verdict.keep == u_shadow.keep_q[port][read_slot]));

    // Flowing cycles left for the watched packet
    // Each open verdict up to the watched one needs at most a fixed number of
    // flowing cycles to leave the outcome queue, set by its place, and the
    // queue lets one out per flowing cycle, so the chain below takes the
    // larger of the verdict's own delay and one more than its predecessor's.
    // A lane skid entry can hold back the queue head for the first flowing
    // cycle.
    logic          blocked;
    logic    [4:0] remaining;
    slot_t         watch_offset;
    pkt_id_t       watch_id;

    assign blocked = lane_valid[1] || lane_valid[3];
    assign watch_offset = watch_slot_q - base[SLOT_W-1:0];
    assign watch_id = {PORT_W'(port), (LOCAL_ID_W - SLOT_W)'(0), u_shadow.id_q[port][watch_slot_q]};

    always_comb begin
      logic [4:0] chain;
      logic       started;
      chain   = '0;
      started = 1'b0;
      for (int unsigned step = 0; step < IDS; step++) begin
        slot_t       slot;
        logic  [4:0] delay;
        slot  = base[SLOT_W-1:0] + slot_t'(step);
        delay = 5'd8;
        if (span_t'(step) < read_count - span_t'(pending)) begin
          delay = 5'd1 + 5'(blocked);
        end else if (span_t'(step) < read_count) begin
          delay = 5'd2;
        end else if (valid[slot]) begin
          delay = 5'd3;
        end else if (write_enable && (write_slot == slot)) begin
          delay = 5'd4;
        end else begin
          for (int unsigned index = 0; index < INPUTS; index++) begin
            if (input_valid[index]
                && (input_item[index].packet.id[PKT_ID_W-1-:PORT_W] == PORT_W'(port))
                && (input_item[index].packet.seq[SLOT_W-1:0] == slot)) begin
              delay = 5'd5 + 5'(index % 2 == 1) * 5'd2 + 5'(!u_verdict.source_ready[index/2]);
            end
          end
        end
        if ((span_t'(step) >= leaving) && (slot_t'(step) <= watch_offset)) begin
          chain   = (started && (chain + 5'd1 > delay)) ? chain + 5'd1 : delay;
          started = 1'b1;
        end
      end
      if (span_t'(watch_offset) < leaving) begin
        remaining = 5'd2;
        if ((lane_valid[0] && (lane_id[0] == watch_id)) || (lane_valid[2] && (lane_id[2] == watch_id))) begin
          remaining = 5'd1;
        end
      end else begin
        remaining = chain + 5'd1;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (watch_waiting && (watch_port_q == 1'(port))) begin
          watched_wait_within_reach : assert (7'(watch_wait) + 7'(remaining) <= 7'(BOUND));
        end
        pointers_consistent : assert (pipe_ok);
        lane_registers_consistent : assert (lane_ok);
        window_consistent : assert (&slot_ok);
        lane_entries_open : assert (&lane_entry_known);
        queue_entries_open : assert (&fifo_ok);
        table_read_open : assert (read_ok);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      input_registers_consistent : assert ((&input_slice_ok) && (&input_well_formed));
      open_ids_distinct : assert (&ids_distinct);
      wait_within_bound : assert (watch_wait <= 6'(BOUND));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      one_outcome_per_packet_per_cycle : assert (lanes_distinct);
      packet_released_within_bound : assert (watch_wait <= 6'(BOUND));
    end
  end

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      if (rst_n && capture_fire[lane]) begin
        capture_of_kept_packet : assert (capture_known[lane]);
      end
      if (rst_n && release_fire[lane]) begin
        release_of_dropped_packet : assert (release_known[lane]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The properties' antecedents occur: outcomes on both kinds of lane, a
  // watched packet that leaves after a long wait, and a packet slot taken a
  // second time
  always_comb begin
    if (rst_n) begin
      capture_taken : cover (|capture_fire);
      release_taken : cover (|release_fire);
      watched_left_after_wait : cover (!watch_waiting && (watch_wait >= 6'd8));
      slot_reused : cover (source_valid[0] && source_ready[0] && (source_seq[0] >= seq_t'(IDS)));
    end
  end

endmodule
