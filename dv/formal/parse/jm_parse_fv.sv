// =============================================================================
// jm_parse_fv.sv : parser ordering proof harness
// =============================================================================

module jm_parse_fv
  import jm_pkg::*;
#(
    parameter int unsigned BOUND = 24
) (
    input logic clk,
    input logic rst_n,

    input logic    [1:0]      header_valid,
    input logic    [1:0][1:0] header_index,
    input logic    [1:0]      frame_end_valid,
    input logic    [1:0]      frame_end_accepted,
    input pkt_id_t [1:0]      frame_end_id,
    input seq_t    [1:0]      frame_end_seq,
    input logic               lookup_ready,
    input logic    [1:0]      bypass_ready,
    input logic    [1:0]      first_pick,
    input logic    [1:0]      second_pick,
    input logic               watch_port,
    input logic    [2:0]      watch_slot
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Header bytes, times and lengths are tied off. Only the flow-valid bit of
  // the parse result steers a packet, and it is a free cut point instead.
  header_beat_t [NP-1:0] header;
  frame_end_t   [NP-1:0] frame_end;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      header[port]               = '0;
      header[port].index         = header_index[port];
      frame_end[port]            = '0;
      frame_end[port].accepted   = frame_end_accepted[port];
      frame_end[port].packet.id  = frame_end_id[port];
      frame_end[port].packet.seq = frame_end_seq[port];
    end
  end

  logic        [NP-1:0] bypass_valid;
  pkt_t        [NP-1:0] bypass;
  logic                 lookup_valid;
  lookup_req_t          lookup;
  logic                 oldest_valid;
  time_t                oldest_time;

  jm_parse #(
      .CFG(CFG)
  ) u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .lookup_valid   (lookup_valid),
      .lookup_ready   (lookup_ready),
      .lookup         (lookup),
      .bypass_valid   (bypass_valid),
      .bypass_ready   (bypass_ready),
      .bypass         (bypass),
      .oldest_valid   (oldest_valid),
      .oldest_time    (oldest_time)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

  // Watched packet slot
  logic       watch_port_q;
  logic [2:0] watch_slot_q;

  logic [NP-1:0] arrival;
  logic [NP-1:0] arrival_well_formed;
  logic [NP-1:0] arrival_slot_free;
  logic [NP-1:0] arrival_id_unique;
  logic          lookup_fire;
  logic          lookup_known;
  logic          lookup_in_order;
  logic [NP-1:0] bypass_fire;
  logic [NP-1:0] bypass_known;
  logic          watch_pending;
  logic [   5:0] watch_wait;

  jm_parse_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_end_valid    (frame_end_valid),
      .frame_end          (frame_end),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup_packet      (lookup.packet),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .watch_port         (watch_port_q),
      .watch_slot         (watch_slot_q),
      .arrival            (arrival),
      .arrival_well_formed(arrival_well_formed),
      .arrival_slot_free  (arrival_slot_free),
      .arrival_id_unique  (arrival_id_unique),
      .lookup_fire        (lookup_fire),
      .lookup_known       (lookup_known),
      .lookup_in_order    (lookup_in_order),
      .bypass_fire        (bypass_fire),
      .bypass_known       (bypass_known),
      .watch_pending      (watch_pending),
      .watch_wait         (watch_wait)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // The watched slot is taken from free inputs in the first cycle and then
  // held, so it stands for any constant. A register that only holds itself
  // would be folded to a constant by the optimization of the proof script.
  always_ff @(posedge clk) begin
    if (!started_q) begin
      watch_port_q <= watch_port;
      watch_slot_q <= watch_slot;
    end
  end

`ifdef ANY_START
  // The bound task starts in any state that the proved invariants allow,
  // with the watched packet not yet arrived, instead of from reset
  always_comb begin
    assume (rst_n);
    if (!started_q) begin
      assume (!watch_pending && (watch_wait == '0));
    end
  end
`else
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end
`endif

  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (arrival[port]) begin
          assume (arrival_well_formed[port]);
          assume (arrival_slot_free[port]);
          assume (arrival_id_unique[port]);
        end
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Each waiting packet of the shadow sits in exactly one place of the unit,
  // found by its local ID: a parser stage, the slice or bypass queue, the
  // table read address or data, or an output queue. Queue entries and the
  // read address hold only the ID, so the port table must hold the packet
  // there. The layouts below repeat the unit's local queue structures.
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned ID_W = $clog2(IDS);
  localparam int unsigned STAGES = 6;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned DESC_W = $bits(lookup_req_t);
  localparam int unsigned TILE_W = 46;
  localparam int unsigned COLUMNS = (DESC_W + TILE_W - 1) / TILE_W;
  localparam int unsigned STAMP_W = $clog2(NP * IDS) + 1;

  typedef logic [STAMP_W-1:0] stamp_t;

  typedef struct packed {
    logic [ID_W-1:0] id;
    stamp_t          stamp;
    time_t           arrival_time;
  } entry_t;

  // A packet of the shadow: waiting, with this port and local ID
  function automatic logic packet_known(logic [NP-1:0][IDS-1:0] pending,
                                        logic [NP-1:0][IDS-1:0][ID_W-1:0] ids, pkt_t packet,
                                        int unsigned port);
    logic [ID_W-1:0] slot;
    slot = packet.seq[ID_W-1:0];
    return (32'(packet.id[PKT_ID_W-1-:PORT_W]) == port)
        && (packet.id[LOCAL_ID_W-1:ID_W] == '0)
        && pending[port][slot] && (ids[port][slot] == packet.id[ID_W-1:0]);
  endfunction

  logic [NP-1:0][IDS-1:0]           shadow_pending;
  logic [NP-1:0][IDS-1:0][ID_W-1:0] shadow_id;

  assign shadow_pending = u_shadow.pending_q;
  assign shadow_id      = u_shadow.id_q;

  // Places of one port, counted per local ID
  logic [NP-1:0][IDS-1:0][4:0] places;
  logic [NP-1:0][IDS-1:0]      held;
  logic [NP-1:0]               port_ok;
  logic [NP-1:0]               slice_queue_ok;
  logic [NP-1:0]               slice_push_ok;

  // Slice output queue, shared by the ports
  logic                        slice_out_ok;
  logic [NP-1:0][IDS-1:0][2:0] slice_out_places;
  logic                        slice_issue_ok;

  for (genvar port = 0; port < NP; port++) begin : g_invariant_port
    logic   [   STAGES-1:0]             stage_valid;
    pkt_t   [   STAGES-1:0]             stage_packet;
    logic   [      IDS-1:0][DESC_W-1:0] table_word;
    pkt_t   [      IDS-1:0]             table_packet;
    entry_t [      IDS-1:0]             queue_entry;
    logic   [      IDS-1:0][  ID_W-1:0] bypass_entry;
    pkt_t   [OUT_DEPTH-1:0]             out_entry;
    pkt_t                               read_packet;
    logic   [         15:0]             ok;

    assign stage_valid = {
      u_parse.g_port[port].u_parser.s6_valid_q,
      u_parse.g_port[port].u_parser.s5_valid_q,
      u_parse.g_port[port].u_parser.s4_valid_q,
      u_parse.g_port[port].u_parser.s3_valid_q,
      u_parse.g_port[port].u_parser.s2_valid_q,
      u_parse.g_port[port].u_parser.s1_valid_q
    };
    assign stage_packet = {
      u_parse.g_port[port].u_parser.s6_desc_q.packet,
      u_parse.g_port[port].u_parser.s5_packet_q,
      u_parse.g_port[port].u_parser.s4_packet_q,
      u_parse.g_port[port].u_parser.s3_packet_q,
      u_parse.g_port[port].u_parser.s2_packet_q,
      u_parse.g_port[port].u_parser.s1_packet_q
    };

    for (genvar index = 0; index < IDS; index++) begin : g_entry
      logic [COLUMNS*TILE_W-1:0] padded;
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        assign padded[column*TILE_W+:TILE_W] =
            u_parse.g_port[port].u_table.g_macro.g_row[0].g_column[column].g_32x46.u_macro.mem_q[index];
      end
      assign table_word[index] = padded[DESC_W-1:0];
      assign table_packet[index] = table_word[index][DESC_W-1-:$bits(pkt_t)];
      assign queue_entry[index]  = u_parse.g_port[port].g_slice_queue[0].u_queue.g_flops.entry_q[index];
      assign bypass_entry[index] = u_parse.g_port[port].u_bypass_queue.g_flops.entry_q[index];
    end

    for (genvar index = 0; index < OUT_DEPTH; index++) begin : g_out
      assign out_entry[index] = u_parse.g_bypass[port].u_out.g_flops.entry_q[index];
    end

    assign read_packet = u_parse.table_data[port][DESC_W-1-:$bits(pkt_t)];

    logic [ID_W:0] queue_level;
    logic [ID_W-1:0] queue_read;
    logic [ID_W-1:0] queue_write;
    logic [ID_W:0] bypass_level;
    logic [ID_W-1:0] bypass_read;
    logic [ID_W-1:0] bypass_write;
    logic [2:0] out_level;
    logic [1:0] out_read;
    logic [1:0] out_write;

    assign queue_level  = u_parse.g_port[port].g_slice_queue[0].u_queue.g_flops.level_q;
    assign queue_read   = u_parse.g_port[port].g_slice_queue[0].u_queue.g_flops.read_pointer_q;
    assign queue_write  = u_parse.g_port[port].g_slice_queue[0].u_queue.g_flops.write_pointer_q;
    assign bypass_level = u_parse.g_port[port].u_bypass_queue.g_flops.level_q;
    assign bypass_read  = u_parse.g_port[port].u_bypass_queue.g_flops.read_pointer_q;
    assign bypass_write = u_parse.g_port[port].u_bypass_queue.g_flops.write_pointer_q;
    assign out_level    = u_parse.g_bypass[port].u_out.g_flops.level_q;
    assign out_read     = u_parse.g_bypass[port].u_out.g_flops.read_pointer_q;
    assign out_write    = u_parse.g_bypass[port].u_out.g_flops.write_pointer_q;

    logic address_valid;
    logic address_bypass;
    logic [ID_W-1:0] address;
    logic read_valid;
    logic read_bypass;

    assign address_valid  = u_parse.address_valid_q[port];
    assign address_bypass = u_parse.address_owner_q[port][0];
    assign address        = u_parse.address_q[port];
    assign read_valid     = u_parse.read_pending_q[port];
    assign read_bypass    = u_parse.read_owner_q[port][0];

    // A table word named by a queue entry or the read address
    logic [IDS-1:0] table_known;
    always_comb begin
      for (int unsigned index = 0; index < IDS; index++) begin
        table_known[index] = (table_packet[index].id[ID_W-1:0] == ID_W'(index)) &&
            packet_known(shadow_pending, shadow_id, table_packet[index], port);
      end
    end

    always_comb begin
      ok = '1;

      // Queue bookkeeping
      if ((queue_level > (ID_W + 1)'(IDS)) || (queue_write != queue_read + queue_level[ID_W-1:0])
          || (u_parse.g_port[port].g_slice_queue[0].u_queue.in_ready_q
              != (queue_level != (ID_W + 1)'(IDS)))
          || (u_parse.g_port[port].g_slice_queue[0].occupancy_q != queue_level)) begin
        ok[0] = 1'b0;
      end
      if ((bypass_level > (ID_W + 1)'(IDS)) || (bypass_write != bypass_read + bypass_level[ID_W-1:0])
          || (u_parse.g_port[port].u_bypass_queue.in_ready_q
              != (bypass_level != (ID_W + 1)'(IDS)))) begin
        ok[1] = 1'b0;
      end
      if ((out_level > 3'(OUT_DEPTH)) || (out_write != out_read + out_level[1:0])
          || (u_parse.g_bypass[port].u_out.in_ready_q != (out_level != 3'(OUT_DEPTH)))
          || (32'(out_level) + 32'(address_valid && address_bypass)
              + 32'(read_valid && read_bypass) > OUT_DEPTH)) begin
        ok[2] = 1'b0;
      end

      // Table read data follows the read address
      if (u_parse.g_port[port].u_table.g_macro.read_q != read_valid) begin
        ok[3] = 1'b0;
      end
      if (read_valid && (u_parse.g_port[port].u_table.g_macro.row_q != '0)) begin
        ok[4] = 1'b0;
      end

      // Every place holds a waiting packet
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        if (stage_valid[stage] && !packet_known(
                shadow_pending, shadow_id, stage_packet[stage], port
            )) begin
          ok[5] = 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < IDS; entry++) begin
        logic [ID_W-1:0] slot;
        slot = queue_read + ID_W'(entry);
        if ((entry < 32'(queue_level)) && !table_known[queue_entry[slot].id]) begin
          ok[6] = 1'b0;
        end
        slot = bypass_read + ID_W'(entry);
        if ((entry < 32'(bypass_level)) && !table_known[bypass_entry[slot]]) begin
          ok[7] = 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
        if ((entry < 32'(out_level)) && !packet_known(
                shadow_pending, shadow_id, out_entry[2'(out_read+2'(entry))], port
            )) begin
          ok[8] = 1'b0;
        end
      end
      if (address_valid && !table_known[address]) begin
        ok[9] = 1'b0;
      end
      if (read_valid && !packet_known(shadow_pending, shadow_id, read_packet, port)) begin
        ok[10] = 1'b0;
      end

      // Places per local ID
      for (int unsigned id = 0; id < IDS; id++) begin
        places[port][id] = 5'(slice_out_places[port][id]);
        held[port][id]   = 1'b0;
        for (int unsigned slot = 0; slot < IDS; slot++) begin
          if (shadow_pending[port][slot] && (shadow_id[port][slot] == ID_W'(id))) begin
            held[port][id] = 1'b1;
          end
        end
        for (int unsigned stage = 0; stage < STAGES; stage++) begin
          if (stage_valid[stage] && (stage_packet[stage].id[ID_W-1:0] == ID_W'(id))) begin
            places[port][id] += 5'd1;
          end
        end
        for (int unsigned entry = 0; entry < IDS; entry++) begin
          if ((entry < 32'(queue_level))
              && (queue_entry[ID_W'(queue_read + ID_W'(entry))].id == ID_W'(id))) begin
            places[port][id] += 5'd1;
          end
          if ((entry < 32'(bypass_level))
              && (bypass_entry[ID_W'(bypass_read + ID_W'(entry))] == ID_W'(id))) begin
            places[port][id] += 5'd1;
          end
        end
        for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
          if ((entry < 32'(out_level))
              && (out_entry[2'(out_read + 2'(entry))].id[ID_W-1:0] == ID_W'(id))) begin
            places[port][id] += 5'd1;
          end
        end
        if (address_valid && (address == ID_W'(id))) begin
          places[port][id] += 5'd1;
        end
        if (read_valid && (read_packet.id[ID_W-1:0] == ID_W'(id))) begin
          places[port][id] += 5'd1;
        end
        if (places[port][id] != 5'(held[port][id])) begin
          ok[11] = 1'b0;
        end
      end

      // Waiting packets of a port hold distinct IDs
      for (int unsigned first = 0; first < IDS; first++) begin
        for (int unsigned second = first + 1; second < IDS; second++) begin
          if (shadow_pending[port][first] && shadow_pending[port][second]
              && (shadow_id[port][first] == shadow_id[port][second])) begin
            ok[12] = 1'b0;
          end
        end
      end
    end

    assign port_ok[port] = &ok;
    assign slice_queue_ok[port] = ok[0];
    assign slice_push_ok[port] = !u_parse.queue_push[port][0] || u_parse.queue_in_ready[port][0];
  end

  // Slice output queue and the table reads toward it
  logic        [OUT_DEPTH-1:0] slice_out_valid;
  lookup_req_t [OUT_DEPTH-1:0] slice_out_entry;
  logic        [          2:0] slice_out_level;
  logic        [          1:0] slice_out_read;
  logic        [          1:0] slice_out_write;

  for (genvar index = 0; index < OUT_DEPTH; index++) begin : g_slice_out
    assign slice_out_entry[index] = u_parse.g_slice_out[0].u_out.g_flops.entry_q[index];
  end

  assign slice_out_level = u_parse.g_slice_out[0].u_out.g_flops.level_q;
  assign slice_out_read  = u_parse.g_slice_out[0].u_out.g_flops.read_pointer_q;
  assign slice_out_write = u_parse.g_slice_out[0].u_out.g_flops.write_pointer_q;

  always_comb begin
    logic [NP-1:0] issuing;
    logic [NP-1:0] reading;
    slice_out_ok = (slice_out_level <= 3'(OUT_DEPTH))
        && (slice_out_write == slice_out_read + slice_out_level[1:0])
        && (u_parse.g_slice_out[0].u_out.in_ready_q == (slice_out_level != 3'(OUT_DEPTH)))
        && (32'(slice_out_level) + 32'(u_parse.slice_issue_q[0]) + 32'(u_parse.slice_pending_q[0])
            <= OUT_DEPTH);
    slice_out_places = '0;
    for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
      pkt_t packet;
      packet = slice_out_entry[2'(slice_out_read+2'(entry))].packet;
      if (entry < 32'(slice_out_level)) begin
        logic [PORT_W-1:0] port;
        port = packet.id[PKT_ID_W-1-:PORT_W];
        if ((32'(port) >= NP) || !packet_known(shadow_pending, shadow_id, packet, 32'(port))) begin
          slice_out_ok = 1'b0;
        end else begin
          slice_out_places[port[0]][packet.id[ID_W-1:0]] += 3'd1;
        end
      end
    end
    for (int unsigned port = 0; port < NP; port++) begin
      issuing[port] = u_parse.address_valid_q[port] && !u_parse.address_owner_q[port][0];
      reading[port] = u_parse.read_pending_q[port] && !u_parse.read_owner_q[port][0];
    end
    slice_issue_ok = (u_parse.slice_issue_q[0] == (issuing != '0)) && ((issuing & (issuing - 1'b1)) == '0)
        && (u_parse.slice_pending_q[0] == (reading != '0)) && ((reading & (reading - 1'b1)) == '0);
  end

  always_comb begin
    if (rst_n) begin
      ports_consistent : assert (&port_ok);
      slice_queues_in_step : assert (&slice_queue_ok);
      slice_push_taken : assert (&slice_push_ok);
      slice_output_consistent : assert (slice_out_ok);
      slice_issue_consistent : assert (slice_issue_ok);
    end
  end

  // ===========================================================================
  // Order of a watched pair
  // ===========================================================================

  // Lookup order is proved on two packets picked by free inputs as they
  // arrive: a first one, then one that arrives later, in a later cycle or in
  // the same cycle on the higher port. The picks take every value, so the
  // pair stands for every two packets, and the later one must never be looked
  // up ahead of the first. Each is followed through the unit by its port and
  // local ID. Only the stamps and order tasks read this part.
`ifdef ORDER_INVARIANTS
  localparam int unsigned QUEUED = NP * IDS;
  localparam int unsigned KEY_W = 6;
  localparam int unsigned QUEUE_KEY = OUT_DEPTH + 2;
  localparam int unsigned STAGE_KEY = QUEUE_KEY + 2 * QUEUED;

  typedef logic [KEY_W-1:0] key_t;

  // Picks
  logic            first_take;
  logic            first_take_port;
  logic            second_take;
  logic            second_take_port;
  logic            first_q;
  logic            first_live_q;
  logic            first_port_q;
  logic [ID_W-1:0] first_id_q;
  logic [ID_W-1:0] first_slot_q;
  logic            second_q;
  logic            second_live_q;
  logic            second_port_q;
  logic [ID_W-1:0] second_id_q;
  logic [ID_W-1:0] second_slot_q;
  logic            second_looked_up_q;
  logic            first_looked_up;
  logic            first_leaves;
  logic            second_looked_up;
  logic            second_leaves;

  always_comb begin
    first_take       = !first_q && ((arrival & first_pick) != '0);
    first_take_port  = !(arrival[0] && first_pick[0]);
    second_take      = 1'b0;
    second_take_port = 1'b1;
    if (!second_q && first_q) begin
      second_take      = (arrival & second_pick) != '0;
      second_take_port = !(arrival[0] && second_pick[0]);
    end else if (!second_q && first_take && !first_take_port) begin
      second_take = arrival[1] && second_pick[1];
    end
  end

  function automatic logic leaves(logic port, logic [ID_W-1:0] slot, logic lookup_now,
                                  pkt_t lookup_packet, logic [NP-1:0] bypass_now,
                                  pkt_t [NP-1:0] bypass_packet);
    return (lookup_now && (lookup_packet.id[LOCAL_ID_W] == port)
        && (lookup_packet.seq[ID_W-1:0] == slot))
        || (bypass_now[port] && (bypass_packet[port].seq[ID_W-1:0] == slot));
  endfunction

  assign first_looked_up = leaves(
      first_port_q, first_slot_q, lookup_fire, lookup.packet, '0, bypass
  );
  assign first_leaves = leaves(
      first_port_q, first_slot_q, lookup_fire, lookup.packet, bypass_fire, bypass
  );
  assign second_looked_up = leaves(
      second_port_q, second_slot_q, lookup_fire, lookup.packet, '0, bypass
  );
  assign second_leaves = leaves(
      second_port_q, second_slot_q, lookup_fire, lookup.packet, bypass_fire, bypass
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q            <= 1'b0;
      first_live_q       <= 1'b0;
      second_q           <= 1'b0;
      second_live_q      <= 1'b0;
      second_looked_up_q <= 1'b0;
    end else begin
      if (first_take) begin
        first_q      <= 1'b1;
        first_live_q <= 1'b1;
      end else if (first_live_q && first_leaves) begin
        first_live_q <= 1'b0;
      end
      if (second_take) begin
        second_q      <= 1'b1;
        second_live_q <= 1'b1;
      end else if (second_live_q && second_leaves) begin
        second_live_q      <= 1'b0;
        second_looked_up_q <= second_looked_up;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (first_take) begin
      first_port_q <= first_take_port;
      first_id_q   <= frame_end_id[first_take_port][ID_W-1:0];
      first_slot_q <= frame_end_seq[first_take_port][ID_W-1:0];
    end
    if (second_take) begin
      second_port_q <= second_take_port;
      second_id_q   <= frame_end_id[second_take_port][ID_W-1:0];
      second_slot_q <= frame_end_seq[second_take_port][ID_W-1:0];
    end
  end

  // Stamp ages of the slice queues, by queue slot, so that a slot keeps its
  // index from one cycle to the next
  stamp_t                        stamp_count;
  logic   [QUEUED-1:0]           queued_valid;
  logic   [QUEUED-1:0]           queued_port;
  logic   [QUEUED-1:0][ID_W-1:0] queued_id;
  stamp_t [QUEUED-1:0]           queued_age;

  assign stamp_count = u_parse.stamp_q[0];

  for (genvar port = 0; port < NP; port++) begin : g_queued_port
    for (genvar slot = 0; slot < IDS; slot++) begin : g_queued
      logic [ID_W-1:0] offset;
      assign offset = ID_W'(slot) - g_invariant_port[port].queue_read;
      assign queued_valid[port*IDS+slot] = 32'(offset) < 32'(g_invariant_port[port].queue_level);
      assign queued_port[port*IDS+slot] = 1'(port);
      assign queued_id[port*IDS+slot] = g_invariant_port[port].queue_entry[slot].id;
      assign queued_age[port*IDS+slot] = stamp_count - g_invariant_port[port].queue_entry[slot].stamp;
    end
  end

  // Each queued packet keeps a count of the packets in the other port's
  // queue that are at least as old as itself. It is set at the push to the
  // other queue's next level, and falls with every pop of the other queue,
  // because that queue pops only packets at least as old while this one
  // waits.
  localparam int unsigned OLDER_W = ID_W + 1;

  logic [QUEUED-1:0][OLDER_W-1:0] older_q;
  logic [    NP-1:0][OLDER_W-1:0] queue_level;
  logic [    NP-1:0][OLDER_W-1:0] queue_level_next;
  logic [    NP-1:0]              queue_push;
  logic [    NP-1:0]              queue_pop;
  logic [    NP-1:0][   ID_W-1:0] queue_write;
  logic [    NP-1:0][   ID_W-1:0] queue_read;

  for (genvar port = 0; port < NP; port++) begin : g_queue_view
    assign queue_level[port] = g_invariant_port[port].queue_level;
    assign queue_level_next[port] =
        u_parse.g_port[port].g_slice_queue[0].u_queue.g_flops.level_next;
    assign queue_push[port] = u_parse.queue_push[port][0];
    assign queue_pop[port] = u_parse.queue_pop[port][0];
    assign queue_write[port] = g_invariant_port[port].queue_write;
    assign queue_read[port] = g_invariant_port[port].queue_read;
  end

  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned slot = 0; slot < IDS; slot++) begin
        if (queue_push[port] && (queue_write[port] == ID_W'(slot))) begin
          older_q[port*IDS+slot] <= queue_level_next[1-port];
        end else if (queue_pop[1-port]) begin
          older_q[port*IDS+slot] <= older_q[port*IDS+slot] - 1'b1;
        end
      end
    end
  end

  // A queued packet's age lies between 1 and the queue capacity and falls
  // along its queue, so the wrapped compare of the slice pick is exact. The
  // packets of the other queue are at least as old up to its count and
  // younger after it. Every push cycle since its own left a younger packet
  // in one of the queues, so its age less one is at most the packets behind
  // it plus the younger ones of the other queue.
  logic [QUEUED-1:0] age_ordered;
  logic [QUEUED-1:0] age_counted;

  for (genvar first = 0; first < QUEUED; first++) begin : g_age
    localparam int unsigned PORT = first / IDS;
    localparam int unsigned OTHER = 1 - PORT;

    logic [   ID_W-1:0] offset;
    logic [OLDER_W-1:0] older;
    logic [  KEY_W-1:0] younger;

    assign offset = ID_W'(first % IDS) - queue_read[PORT];
    assign older = older_q[first];
    assign younger = KEY_W'(queue_level[PORT]) - KEY_W'(offset) - 1'b1
        + KEY_W'(queue_level[OTHER]) - KEY_W'(older);

    always_comb begin
      age_ordered[first] = (queued_age[first] != '0) && (32'(queued_age[first]) <= QUEUED);
      age_counted[first] = (older <= queue_level[OTHER])
          && (KEY_W'(queued_age[first]) <= younger + 1'b1);
      for (int unsigned slot = 0; slot < IDS; slot++) begin
        logic [ID_W-1:0] own_offset;
        logic [ID_W-1:0] other_offset;
        own_offset   = ID_W'(slot) - queue_read[PORT];
        other_offset = ID_W'(slot) - queue_read[OTHER];
        if (queued_valid[PORT*IDS+slot]
            && ((own_offset < offset) != (queued_age[PORT*IDS+slot] > queued_age[first]))) begin
          age_ordered[first] = 1'b0;
        end
        if (queued_valid[OTHER*IDS+slot]
            && ((OLDER_W'(other_offset) < older)
                != (queued_age[OTHER*IDS+slot] >= queued_age[first]))) begin
          age_counted[first] = 1'b0;
        end
      end
      age_ordered[first] |= !queued_valid[first];
      age_counted[first] |= !queued_valid[first];
    end
  end

  // The stamps task checks the ages of one watched queue slot, a register
  // that is never written, so it stands for every slot. The ages of every
  // slot are assumed on the cycle before only. The OR with the start flag
  // keeps the proof script from moving that assumption onto the present
  // cycle, which would make it assume what it proves.
  logic [$clog2(QUEUED)-1:0] age_watch_q;
  logic                      ages_held_q;

  always_ff @(posedge clk) begin
    age_watch_q <= age_watch_q;
    ages_held_q <= !rst_n || ((&age_ordered) && (&age_counted));
  end

  always_comb begin
    if (rst_n) begin
      stamp_ages_before : assume (ages_held_q || !started_q);
    end
  end

  // Place of each watched packet on the way to the lookup output, as a key
  // that falls toward the output: the slice output queue from its head, the
  // table read, the table address, the slice queues by stamp age (a tie goes
  // to port 0), then the parser stages from the deepest (a tie goes to port
  // 0). A packet in stages 4 to 6 without a flow is bound for the bypass and
  // has no key.
  localparam int unsigned QUEUE_PLACE = OUT_DEPTH + 2 * NP;
  localparam int unsigned PLACES = QUEUE_PLACE + QUEUED + NP * STAGES;

  pkt_t [NP-1:0]             port_read_packet;
  logic [NP-1:0][STAGES-1:0] port_stage_valid;
  pkt_t [NP-1:0][STAGES-1:0] port_stage_packet;

  for (genvar port = 0; port < NP; port++) begin : g_port_view
    assign port_read_packet[port]  = g_invariant_port[port].read_packet;
    assign port_stage_valid[port]  = g_invariant_port[port].stage_valid;
    assign port_stage_packet[port] = g_invariant_port[port].stage_packet;
  end

  logic [PLACES-1:0]           place_valid;
  logic [PLACES-1:0]           place_port;
  logic [PLACES-1:0][ID_W-1:0] place_id;
  key_t [PLACES-1:0]           place_key;

  always_comb begin
    for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
      pkt_t       packet;
      logic [1:0] offset;
      packet             = slice_out_entry[entry].packet;
      offset             = 2'(entry) - slice_out_read;
      place_valid[entry] = 32'(offset) < 32'(slice_out_level);
      place_port[entry]  = packet.id[LOCAL_ID_W];
      place_id[entry]    = packet.id[ID_W-1:0];
      place_key[entry]   = key_t'(offset);
    end
    for (int unsigned port = 0; port < NP; port++) begin
      place_valid[OUT_DEPTH+port] = u_parse.read_pending_q[port] && !u_parse.read_owner_q[port][0];
      place_port[OUT_DEPTH+port] = 1'(port);
      place_id[OUT_DEPTH+port] = port_read_packet[port].id[ID_W-1:0];
      place_key[OUT_DEPTH+port] = key_t'(OUT_DEPTH);
      place_valid[OUT_DEPTH+NP+port] = u_parse.address_valid_q[port]
          && !u_parse.address_owner_q[port][0];
      place_port[OUT_DEPTH+NP+port] = 1'(port);
      place_id[OUT_DEPTH+NP+port] = u_parse.address_q[port];
      place_key[OUT_DEPTH+NP+port] = key_t'(OUT_DEPTH + 1);
    end
    for (int unsigned entry = 0; entry < QUEUED; entry++) begin
      place_valid[QUEUE_PLACE+entry] = queued_valid[entry];
      place_port[QUEUE_PLACE+entry] = queued_port[entry];
      place_id[QUEUE_PLACE+entry] = queued_id[entry];
      place_key[QUEUE_PLACE+entry]   = key_t'(QUEUE_KEY)
          + key_t'({stamp_t'(QUEUED) - queued_age[entry], 1'b0}) + key_t'(queued_port[entry]);
    end
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        int unsigned place;
        place = QUEUE_PLACE + QUEUED + port * STAGES + stage;
        // A packet in stages 4 to 6 without a flow is bound for the bypass
        place_valid[place] = port_stage_valid[port][stage]
            && ((stage < 3) || port_stage_packet[port][stage].parse.flow_valid);
        place_port[place] = 1'(port);
        place_id[place] = port_stage_packet[port][stage].id[ID_W-1:0];
        place_key[place] = key_t'(STAGE_KEY + 2 * (STAGES - 1 - stage) + port);
      end
    end
  end

  // Places of the watched packets on the way to the lookup output
  logic [PLACES-1:0] first_at;
  logic [PLACES-1:0] second_at;

  always_comb begin
    for (int unsigned place = 0; place < PLACES; place++) begin
      first_at[place] = first_live_q && place_valid[place] && (place_port[place] == first_port_q)
          && (place_id[place] == first_id_q);
      second_at[place] = second_live_q && place_valid[place]
          && (place_port[place] == second_port_q) && (place_id[place] == second_id_q);
    end
  end

  // Each waiting packet is in one place only, so the keys can be merged
  key_t first_key;
  key_t second_key;
  logic pair_ok;

  always_comb begin
    first_key  = '0;
    second_key = '0;
    for (int unsigned place = 0; place < PLACES; place++) begin
      first_key |= first_at[place] ? place_key[place] : '0;
      second_key |= second_at[place] ? place_key[place] : '0;
    end
    pair_ok = (first_at == '0) || (second_at == '0) || (first_key < second_key);
  end

  // The watched packets are waiting packets of the shadow. While both are
  // bound for the lookup output, the first is ahead, and once the second
  // has been looked up, the first is bound for the bypass.
  logic pair_tracked;

  assign pair_tracked = (!first_live_q || first_q) && (!second_q || first_q)
      && (!second_live_q || second_q) && (!second_looked_up_q || second_q)
      && (!first_live_q || (shadow_pending[first_port_q][first_slot_q]
      && (shadow_id[first_port_q][first_slot_q] == first_id_q)))
      && (!second_live_q || (shadow_pending[second_port_q][second_slot_q]
      && (shadow_id[second_port_q][second_slot_q] == second_id_q)));

  always_comb begin
    if (rst_n) begin
      stamp_ages_ordered : assert (&age_ordered);
      stamp_ages_of_watched_slot : assert (age_ordered[age_watch_q] && age_counted[age_watch_q]);
      watched_pair_waiting : assert (pair_tracked);
      watched_pair_in_order : assert (pair_ok);
      first_bypassed_after_second_lookup : assert (!second_looked_up_q || (first_at == '0));
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && first_live_q && first_looked_up) begin
      lookup_of_pair_in_arrival_order : assert (!second_looked_up_q);
    end
  end

  // The first of a pair is looked up while the second waits for its lookup
  always_comb begin
    if (rst_n) begin
      pair_looked_up : cover (first_live_q && first_looked_up && (second_at != '0));
    end
  end

  // ===========================================================================
  // Remaining wait of the watched packet
  // ===========================================================================

  // The wait tasks limit the counted cycles that the watched packet has left
  // by its place and the packets ahead of it, and show that the limit falls
  // in every counted cycle and never rises. Toward the lookup output, every
  // older packet not yet read from the table costs two cycles: its read, and
  // one round-robin turn that the bypass queue of its port can take first.
  // Toward a bypass output, every older packet of the port costs three: its
  // read, a turn of the slice, and a cycle without room in the output queue.
  // Output queue entries and table reads ahead cost one cycle each.
`ifdef WAIT_INVARIANTS
  typedef logic [6:0] wait_t;

  logic [ID_W-1:0] watch_id;

  assign watch_id = shadow_id[watch_port_q][watch_slot_q];

  logic [PLACES-1:0] watch_at;
  key_t              watch_key;

  always_comb begin
    watch_key = '0;
    for (int unsigned place = 0; place < PLACES; place++) begin
      watch_at[place] = watch_pending && place_valid[place]
          && (place_port[place] == watch_port_q) && (place_id[place] == watch_id);
      watch_key |= watch_at[place] ? place_key[place] : '0;
    end
  end

  // Older packets toward the lookup output, not yet read, one bit per ID
  logic [NP-1:0][IDS-1:0] lookup_ahead;
  wait_t                  lookup_ahead_count;

  always_comb begin
    lookup_ahead = '0;
    for (int unsigned place = QUEUE_PLACE; place < PLACES; place++) begin
      if (place_valid[place] && (place_key[place] < watch_key)) begin
        lookup_ahead[place_port[place]][place_id[place]] = 1'b1;
      end
    end
    lookup_ahead[watch_port_q][watch_id] = 1'b0;
    lookup_ahead_count = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        lookup_ahead_count += wait_t'(lookup_ahead[port][id]);
      end
    end
  end

  // Slice output queue and table reads toward it
  wait_t         slice_backlog;
  wait_t         slice_read_backlog;
  logic          slice_full;
  logic [NP-1:0] arbiter_pointer;
  logic          front_turn_lost;

  for (genvar port = 0; port < NP; port++) begin : g_arbiter
    assign arbiter_pointer[port] = u_parse.g_port[port].u_read_arb.pointer_q;
  end

  assign slice_backlog = wait_t'(slice_out_level);
  assign slice_read_backlog = slice_backlog + wait_t'(u_parse.slice_pending_q[0]);
  assign slice_full = (32'(slice_out_level) + 32'(u_parse.slice_issue_q[0])
      + 32'(u_parse.slice_pending_q[0])) == OUT_DEPTH;
  assign front_turn_lost = arbiter_pointer[u_parse.slice_pick[0][1]];

  // Wait toward the lookup output, by place
  wait_t lookup_wait;

  always_comb begin
    lookup_wait = '0;
    for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
      if (watch_at[entry]) begin
        lookup_wait = wait_t'(place_key[entry]) + 1'b1;
      end
    end
    for (int unsigned port = 0; port < NP; port++) begin
      if (watch_at[OUT_DEPTH+port]) begin
        lookup_wait = slice_backlog + 2'd2;
      end
      if (watch_at[OUT_DEPTH+NP+port]) begin
        lookup_wait = slice_read_backlog + 2'd3;
      end
    end
    for (int unsigned entry = 0; entry < QUEUED; entry++) begin
      if (watch_at[QUEUE_PLACE+entry]) begin
        lookup_wait = 2 * lookup_ahead_count + wait_t'(front_turn_lost) + wait_t'(slice_full)
            + 3'd7;
      end
    end
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        if (watch_at[QUEUE_PLACE+QUEUED+port*STAGES+stage]) begin
          lookup_wait = 2 * lookup_ahead_count + wait_t'(15 - stage);
        end
      end
    end
  end

  // Wait toward the bypass output of each port, by place
  wait_t [NP-1:0] bypass_wait;
  logic  [NP-1:0] watch_in_bypass_queue;
  logic  [NP-1:0] watch_in_stage;

  for (genvar port = 0; port < NP; port++) begin : g_bypass_wait
    logic [STAGES-1:0] stage_bypass;
    logic [STAGES-1:0] watch_stage;
    logic [   IDS-1:0] ahead;
    wait_t             ahead_count;
    wait_t             backlog;
    wait_t             in_flight;
    wait_t             port_wait;

    always_comb begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_bypass[stage] = g_invariant_port[port].stage_valid[stage]
            && ((stage < 3) || !g_invariant_port[port].stage_packet[stage].parse.flow_valid);
        watch_stage[stage] = watch_pending && (watch_port_q == 1'(port)) && stage_bypass[stage]
            && (g_invariant_port[port].stage_packet[stage].id[ID_W-1:0] == watch_id);
      end
    end

    // Older packets of the port toward its bypass, not yet read, for a
    // watched packet in a parser stage
    always_comb begin
      ahead = '0;
      for (int unsigned entry = 0; entry < IDS; entry++) begin
        if (entry < 32'(g_invariant_port[port].bypass_level)) begin
          ahead[g_invariant_port[port].bypass_entry[ID_W'(g_invariant_port[port].bypass_read
              + ID_W'(entry))]] = 1'b1;
        end
      end
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        for (int unsigned later = 0; later < stage; later++) begin
          if (watch_stage[later] && stage_bypass[stage]) begin
            ahead[g_invariant_port[port].stage_packet[stage].id[ID_W-1:0]] = 1'b1;
          end
        end
      end
      ahead[watch_id] = 1'b0;
      ahead_count = '0;
      for (int unsigned id = 0; id < IDS; id++) begin
        ahead_count += wait_t'(ahead[id]);
      end
    end

    assign backlog = wait_t'(g_invariant_port[port].out_level);
    assign in_flight = backlog
        + wait_t'(g_invariant_port[port].address_valid && g_invariant_port[port].address_bypass)
        + wait_t'(g_invariant_port[port].read_valid && g_invariant_port[port].read_bypass);

    always_comb begin
      port_wait = '0;
      if (watch_pending && (watch_port_q == 1'(port))) begin
        for (int unsigned entry = 0; entry < OUT_DEPTH; entry++) begin
          if ((entry < 32'(g_invariant_port[port].out_level))
              && (g_invariant_port[port].out_entry[2'(g_invariant_port[port].out_read
              + 2'(entry))].id[ID_W-1:0] == watch_id)) begin
            port_wait = wait_t'(entry + 1);
          end
        end
        if (g_invariant_port[port].read_valid && g_invariant_port[port].read_bypass
            && (g_invariant_port[port].read_packet.id[ID_W-1:0] == watch_id)) begin
          port_wait = backlog + 2'd2;
        end
        if (g_invariant_port[port].address_valid && g_invariant_port[port].address_bypass
            && (g_invariant_port[port].address == watch_id)) begin
          port_wait = backlog
              + wait_t'(g_invariant_port[port].read_valid && g_invariant_port[port].read_bypass)
              + 2'd3;
        end
        for (int unsigned entry = 0; entry < IDS; entry++) begin
          if ((entry < 32'(g_invariant_port[port].bypass_level))
              && (g_invariant_port[port].bypass_entry[ID_W'(g_invariant_port[port].bypass_read
              + ID_W'(entry))] == watch_id)) begin
            port_wait = in_flight + 3 * wait_t'(entry + 1)
                + wait_t'(arbiter_pointer[port] == 1'b0) + 1'b1;
          end
        end
        for (int unsigned stage = 0; stage < STAGES; stage++) begin
          if (watch_stage[stage]) begin
            port_wait = in_flight + 3 * ahead_count + wait_t'(11 - stage);
          end
        end
      end
    end

    assign bypass_wait[port] = port_wait;
    assign watch_in_stage[port] = watch_stage != '0;

    always_comb begin
      watch_in_bypass_queue[port] = 1'b0;
      for (int unsigned entry = 0; entry < IDS; entry++) begin
        if (watch_pending && (watch_port_q == 1'(port))
            && (entry < 32'(g_invariant_port[port].bypass_level))
            && (g_invariant_port[port].bypass_entry[ID_W'(g_invariant_port[port].bypass_read
            + ID_W'(entry))] == watch_id)) begin
          watch_in_bypass_queue[port] = 1'b1;
        end
      end
    end
  end

  wait_t remaining_wait;

  always_comb begin
    remaining_wait = lookup_wait;
    for (int unsigned port = 0; port < NP; port++) begin
      if (bypass_wait[port] > remaining_wait) begin
        remaining_wait = bypass_wait[port];
      end
    end
  end

  // Kind of place the watched packet is in: 0 none, or past the table read,
  // 1 oldest in the slice queues, 2 parser stage, 3 bypass queue, 4 and 5
  // behind an older packet in the slice queues while the oldest is on port 0
  // and port 1
  logic [2:0] wait_place;

  always_comb begin
    wait_place = 3'd0;
    if (watch_at[QUEUE_PLACE+:QUEUED] != '0) begin
      if (lookup_ahead_count == '0) begin
        wait_place = 3'd1;
      end else begin
        wait_place = u_parse.slice_pick[0][1] ? 3'd5 : 3'd4;
      end
    end
    if ((watch_at[QUEUE_PLACE+QUEUED+:NP*STAGES] != '0) || (watch_in_stage != '0)) begin
      wait_place = 3'd2;
    end
    if (watch_in_bypass_queue != '0) begin
      wait_place = 3'd3;
    end
  end

  logic wait_bounded;

  assign wait_bounded = (wait_t'(watch_wait) + remaining_wait) <= wait_t'(BOUND);

`ifdef WAIT_PLACES
  // Each wait task checks the steps out of some kinds of place, given as a
  // mask, and assumes the bound for every kind in the cycle before, as the
  // stamps task does for its slots
  logic [7:0] checked_places;
  logic [2:0] wait_place_q;
  logic       wait_held_q;

  assign checked_places = 8'(`WAIT_PLACES);

  always_ff @(posedge clk) begin
    wait_place_q <= wait_place;
    wait_held_q  <= !rst_n || wait_bounded;
  end

  always_comb begin
    if (rst_n) begin
      wait_bounded_before : assume (wait_held_q || !started_q);
      if (checked_places[wait_place_q]) begin
        wait_within_remaining_bound : assert (wait_bounded);
      end
    end
  end
`else
  always_comb begin
    if (rst_n) begin
      wait_within_remaining_bound : assert (wait_bounded);
    end
  end
`endif
`endif
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (lookup_fire) begin
        lookup_of_waiting_packet : assert (lookup_known);
        lookup_in_arrival_order : assert (lookup_in_order);
      end
      packet_leaves_within_bound : assert (watch_wait <= 6'(BOUND));
    end
  end

  for (genvar port = 0; port < NP; port++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst_n && bypass_fire[port]) begin
        bypass_of_waiting_packet : assert (bypass_known[port]);
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // The properties' antecedents occur: a lookup, a bypass on each port, and
  // a packet slot taken a second time and then looked up
  always_comb begin
    if (rst_n) begin
      lookup_taken : cover (lookup_fire);
      port0_bypass_taken : cover (bypass_fire[0]);
      port1_bypass_taken : cover (bypass_fire[1]);
      slot_reused : cover (arrival[0] && (frame_end_seq[0] >= seq_t'(IDS)));
      reused_slot_looked_up : cover (lookup_fire && (lookup.packet.seq >= seq_t'(IDS)));
    end
  end

endmodule
