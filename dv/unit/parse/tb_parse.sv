// =============================================================================
// tb_parse.sv : header parser and slice order testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_parse;
  import jm_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SEED = 32'h0BAD_F00D;
  localparam int unsigned FRAMES = 20000;
  localparam int unsigned END_DELAY = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned HELD_FLOW_FRAMES = 6;
  localparam int unsigned LATE_FLOW_FRAMES = 2;
  localparam int unsigned PASSING_FRAMES = 40000;
  localparam int unsigned HELD_WATCHDOG_CYCLES = 200000;
  localparam logic [159:0] HELD_IPV4 = 160'h4500002E_12344000_40060000_0A010203_0A040506;
  localparam logic [159:0] HELD_TCP = 160'hC35001BB_00000001_00000000_5010FFFF_00000000;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b1;

  logic         [NP-1:0] header_valid;
  header_beat_t [NP-1:0] header;
  logic         [NP-1:0] frame_end_valid;
  frame_end_t   [NP-1:0] frame_end;
  logic         [NS-1:0] lookup_valid;
  logic         [NS-1:0] lookup_ready;
  lookup_req_t  [NS-1:0] lookup;
  logic         [NP-1:0] bypass_valid;
  logic         [NP-1:0] bypass_ready;
  pkt_t         [NP-1:0] bypass;
  logic         [NS-1:0] oldest_valid;
  time_t        [NS-1:0] oldest_time;

  always #1 clk = !clk;

  // Reset falls after time zero and before the first clock edge, so that
  // every register sees the edge instead of keeping its start value until
  // that clock edge, where the assertions would sample it.
  initial #0.5 rst_n = 1'b0;

  jm_parse #(
      .CFG(CFG)
  ) dut (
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

  int unsigned cycle = 0;

  task automatic fail(input string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, "FAIL: %s", reason);
  endtask

  // ===========================================================================
  // Reference parser
  // ===========================================================================

  logic [31:0] crc_table[256];

  function automatic void build_crc_table();
    for (int value = 0; value < 256; value++) begin
      logic [31:0] entry;
      entry = 32'(value);
      repeat (8) entry = entry[0] ? ((entry >> 1) ^ 32'h82F63B78) : (entry >> 1);
      crc_table[value] = entry;
    end
  endfunction

  function automatic logic [31:0] crc_of(byte unsigned bytes[$]);
    logic [31:0] crc;
    crc = 32'hFFFFFFFF;
    foreach (bytes[index]) crc = (crc >> 8) ^ crc_table[(crc[7:0]^bytes[index])];
    return ~crc;
  endfunction

  function automatic void push_key(ref byte unsigned bytes[$], input logic [127:0] first_addr,
                                   input logic [127:0] second_addr, input logic [15:0] first_port,
                                   input logic [15:0] second_port, input logic [7:0] protocol,
                                   input logic ipv6);
    for (int index = 15; index >= 0; index--) bytes.push_back(first_addr[8*index+:8]);
    for (int index = 15; index >= 0; index--) bytes.push_back(second_addr[8*index+:8]);
    bytes.push_back(first_port[15:8]);
    bytes.push_back(first_port[7:0]);
    bytes.push_back(second_port[15:8]);
    bytes.push_back(second_port[7:0]);
    bytes.push_back(protocol);
    bytes.push_back({7'd0, ipv6});
  endfunction

  // Expected parse of a frame, written from the parsing rules alone
  function automatic lookup_req_t reference(byte unsigned frame[$], int unsigned length,
                                            pkt_t packet);
    lookup_req_t  result;
    int unsigned  tags;
    int unsigned  l3;
    int unsigned  l4;
    int unsigned  payload;
    int unsigned  ethertype;
    bit           malformed;
    bit           is_ip;
    bit           fragment;
    bit           later;
    bit           options;
    int unsigned  protocol;
    l3_type_e     l3_type;
    l4_type_e     l4_type;
    flow_key_t    key;
    byte unsigned serial    [$];
    bit           swap;

    tags = 0;
    if ({frame[12], frame[13]} == 16'h8100 || {frame[12], frame[13]} == 16'h88A8) begin
      tags = 1;
      if ({frame[16], frame[17]} == 16'h8100 || {frame[16], frame[17]} == 16'h88A8) tags = 2;
    end
    l3        = 14 + 4 * tags;
    ethertype = {frame[l3-2], frame[l3-1]};
    malformed = 0;
    fragment  = 0;
    later     = 0;
    options   = 0;
    protocol  = 0;
    key       = '0;
    l4        = l3;
    l3_type   = L3_OTHER;
    l4_type   = L4_NONE;

    if (ethertype == 16'h0800) begin
      int unsigned ihl;
      ihl = frame[l3] & 15;
      if ((frame[l3] >> 4) != 4 || ihl < 5 || l3 + 4 * ihl > length) begin
        malformed = 1;
      end else begin
        l3_type  = L3_IPV4;
        l4       = l3 + 4 * ihl;
        options  = ihl > 5;
        later    = (((frame[l3+6] & 8'h1F) << 8) | frame[l3+7]) != 0;
        fragment = later || ((frame[l3+6] & 8'h20) != 0);
        protocol = frame[l3+9];
        for (int index = 0; index < 4; index++) begin
          key.src_addr[31-8*index-:8] = frame[l3+12+index];
          key.dst_addr[31-8*index-:8] = frame[l3+16+index];
        end
      end
    end else if (ethertype == 16'h86DD) begin
      if ((frame[l3] >> 4) != 6 || l3 + 40 > length) begin
        malformed = 1;
      end else begin
        l3_type  = L3_IPV6;
        l4       = l3 + 40;
        protocol = frame[l3+6];
        key.ipv6 = 1;
        for (int index = 0; index < 16; index++) begin
          key.src_addr[127-8*index-:8] = frame[l3+8+index];
          key.dst_addr[127-8*index-:8] = frame[l3+24+index];
        end
      end
    end

    is_ip   = (l3_type == L3_IPV4 || l3_type == L3_IPV6);
    payload = l4;
    if (is_ip && !later && protocol == 6 && l4 + 13 > length) malformed = 1;
    if (is_ip && !later && protocol == 17 && l4 + 4 > length) malformed = 1;
    if (is_ip && !malformed) begin
      key.protocol = 8'(protocol);
      if (later) begin
        l4_type = L4_NONE;
      end else if (protocol == 6 || protocol == 17) begin
        l4_type      = (protocol == 6) ? L4_TCP : L4_UDP;
        key.src_port = {frame[l4], frame[l4+1]};
        key.dst_port = {frame[l4+2], frame[l4+3]};
        if (protocol == 17) payload = l4 + 8;
        else payload = l4 + 4 * (frame[l4+12] >> 4);
      end else begin
        l4_type = L4_OTHER;
      end
    end
    if (!is_ip || malformed) begin
      key     = '0;
      l4      = l3;
      payload = l3;
    end
    if (malformed) begin
      l3_type  = L3_MALFORMED;
      l4_type  = L4_NONE;
      fragment = 0;
      later    = 0;
      options  = 0;
    end

    push_key(serial, key.src_addr, key.dst_addr, key.src_port, key.dst_port, key.protocol,
             key.ipv6);
    result.packet                  = packet;
    result.packet.parse.table_hash = crc_of(serial);
    serial.delete();
    swap = {key.dst_addr, key.dst_port} < {key.src_addr, key.src_port};
    if (swap)
      push_key(serial, key.dst_addr, key.src_addr, key.dst_port, key.src_port, key.protocol,
               key.ipv6);
    else
      push_key(serial, key.src_addr, key.dst_addr, key.src_port, key.dst_port, key.protocol,
               key.ipv6);
    result.packet.parse.sym_hash                  = crc_of(serial);
    result.packet.parse.flow_valid                = is_ip && !malformed;
    result.packet.parse.flow_class.l2             = l2_type_e'(tags);
    result.packet.parse.flow_class.l3             = l3_type;
    result.packet.parse.flow_class.l4             = l4_type;
    result.packet.parse.flow_class.fragment       = fragment;
    result.packet.parse.flow_class.later_fragment = later;
    result.packet.parse.flow_class.ip_options     = options;
    result.packet.parse.flow_class.truncated      = malformed;
    result.packet.parse.flow_class.reserved       = '0;
    result.packet.parse.l3_offset                 = 8'(l3);
    result.packet.parse.l4_offset                 = 8'(l4);
    result.packet.parse.payload_offset            = 8'(payload);
    result.key                                    = key;
    return result;
  endfunction

  // ===========================================================================
  // Frame builder
  // ===========================================================================

  int unsigned kind_count[8];

  function automatic void build_frame(output byte unsigned frame[$], output int unsigned length);
    int unsigned kind;
    int unsigned tags;
    int unsigned l3;
    int unsigned header_end;
    frame.delete();
    kind = $urandom_range(0, 7);
    kind_count[kind]++;
    tags = $urandom_range(0, 2);
    for (int index = 0; index < 12; index++) frame.push_back(8'($urandom()));
    for (int tag = 0; tag < tags; tag++) begin
      logic [15:0] tpid;
      tpid = $urandom_range(0, 1) ? 16'h8100 : 16'h88A8;
      frame.push_back(tpid[15:8]);
      frame.push_back(tpid[7:0]);
      frame.push_back(8'($urandom()));
      frame.push_back(8'($urandom()));
    end
    l3 = frame.size() + 2;
    case (kind)
      0: begin  // not IP
        logic [15:0] ethertype;
        ethertype = 16'($urandom());
        if (ethertype == 16'h0800 || ethertype == 16'h86DD) ethertype = 16'h0806;
        frame.push_back(ethertype[15:8]);
        frame.push_back(ethertype[7:0]);
        header_end = l3;
      end
      1, 2, 3, 4: begin  // IPv4, options, fragments, malformed variants
        int unsigned ihl;
        int unsigned protocol;
        int unsigned choice;
        frame.push_back(8'h08);
        frame.push_back(8'h00);
        ihl = (kind == 2) ? $urandom_range(6, 15) : 5;
        choice = $urandom_range(0, 9);
        protocol = (choice < 4) ? 6 : (choice < 8) ? 17 : $urandom_range(0, 255);
        frame.push_back(8'(kind == 4 && $urandom_range(0, 1) ? {4'($urandom_range(0, 15
                        )), 4'(ihl)} : {4'd4, (kind == 4) ? 4'($urandom_range(0, 4)) : 4'(ihl)}));
        for (int index = 1; index < 4 * ihl; index++) frame.push_back(8'($urandom()));
        frame[l3+6] = (kind == 3) ? 8'($urandom()) : 8'($urandom() & 32'h40);
        frame[l3+7] = (kind == 3) ? 8'($urandom_range(0, 1) ? 0 : $urandom()) : 8'd0;
        frame[l3+9] = 8'(protocol);
        header_end  = l3 + 4 * ihl;
      end
      5, 6: begin  // IPv6
        int unsigned choice;
        frame.push_back(8'h86);
        frame.push_back(8'hDD);
        frame.push_back(8'h60 | 8'($urandom_range(0, 15)));
        for (int index = 1; index < 40; index++) frame.push_back(8'($urandom()));
        choice = $urandom_range(0, 9);
        frame[l3+6] = (choice < 4) ? 8'd6 : (choice < 8) ? 8'd17 : 8'($urandom());
        if (kind == 6 && $urandom_range(0, 3) == 0) frame[l3] = 8'h40;
        header_end = l3 + 40;
      end
      default: begin  // symmetric pairs: ports and addresses from a small set
        frame.push_back(8'h08);
        frame.push_back(8'h00);
        frame.push_back(8'h45);
        for (int index = 1; index < 20; index++) frame.push_back(8'($urandom()));
        frame[l3+6] = 8'd0;
        frame[l3+7] = 8'd0;
        frame[l3+9] = 8'd6;
        for (int index = 12; index < 20; index++) frame[l3+index] = 8'($urandom_range(1, 2));
        header_end = l3 + 20;
      end
    endcase
    // L4 header and payload
    for (int index = 0; index < 20; index++)
    frame.push_back(8'($urandom_range(0, 3) == 0 ? 1 : $urandom()));
    if ($urandom_range(0, 7) == 0) begin
      length = $urandom_range(60, (header_end + 6 > 60) ? header_end + 6 : 60);
    end else if ($urandom_range(0, 1)) begin
      length = $urandom_range(60, 100);
    end else begin
      length = $urandom_range(60, 1600);
    end
    while (frame.size() < 96 || frame.size() < length) frame.push_back(8'($urandom()));
  endfunction

  // One TCP flow, and frames of no flow, both of the minimum length
  function automatic void build_held_frame(output byte unsigned frame[$],
                                           output int unsigned length, input bit flow);
    frame.delete();
    length = 60;
    for (int index = 0; index < 12; index++) frame.push_back(8'(index + 1));
    frame.push_back(8'h08);
    frame.push_back(flow ? 8'h00 : 8'h06);
    if (flow) begin
      for (int index = 19; index >= 0; index--) frame.push_back(HELD_IPV4[8*index+:8]);
      for (int index = 19; index >= 0; index--) frame.push_back(HELD_TCP[8*index+:8]);
    end
    while (frame.size() < 96) frame.push_back(8'h00);
  endfunction

  // Short transport headers: every tag count, IHL and fragment kind, with
  // lengths around the last transport byte the parser must read
  class directed_frame_c;
    byte unsigned bytes [$];
    int unsigned  length;
  endclass

  directed_frame_c directed_queue[NP][$];
  int unsigned     directed_cut;

  function automatic void build_short_frames();
    int unsigned port;
    port = 0;
    directed_cut = 0;
    for (int unsigned tags = 0; tags < 3; tags++) begin
      for (int unsigned ihl = 4; ihl < 16; ihl++) begin
        for (int unsigned protocol = 6; protocol <= 17; protocol += 11) begin
          for (int unsigned fragment = 0; fragment < 3; fragment++) begin
            int unsigned l3;
            int unsigned l4;
            int unsigned needed;
            // IHL 4 stands for IPv6, which has no fragment field
            if (ihl == 4 && fragment != 0) continue;
            l3     = 14 + 4 * tags;
            l4     = (ihl == 4) ? l3 + 40 : l3 + 4 * ihl;
            needed = (protocol == 6) ? 13 : 4;
            for (int unsigned length = (l4 > 60) ? l4 - 1 : 60; length <= l4 + 14; length++) begin
              directed_frame_c item;
              item = new();
              for (int index = 0; index < 96; index++) item.bytes.push_back(8'($urandom()));
              for (int tag = 0; tag < tags; tag++) begin
                item.bytes[12+4*tag] = 8'h81;
                item.bytes[13+4*tag] = 8'h00;
              end
              if (ihl == 4) begin
                item.bytes[l3-2] = 8'h86;
                item.bytes[l3-1] = 8'hDD;
                item.bytes[l3]   = 8'h60;
                item.bytes[l3+6] = 8'(protocol);
              end else begin
                item.bytes[l3-2] = 8'h08;
                item.bytes[l3-1] = 8'h00;
                item.bytes[l3]   = 8'(8'h40 | ihl);
                item.bytes[l3+6] = (fragment == 1) ? 8'h20 : 8'h40;
                item.bytes[l3+7] = (fragment == 2) ? 8'h10 : 8'h00;
                item.bytes[l3+9] = 8'(protocol);
              end
              item.length = length;
              if (fragment != 2 && length >= l4 + 4 && length < l4 + needed) directed_cut++;
              directed_queue[port].push_back(item);
              port = (port + 1) % NP;
            end
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Port drivers
  // ===========================================================================

  typedef struct {
    lookup_req_t     wanted;
    int unsigned     slice;
    bit flow;
    longint unsigned order;
  } pending_t;

  pending_t        slice_expect        [NS] [  $];
  pending_t        bypass_expect       [NP] [  $];
  bit              id_busy             [NP] [IDS];
  int unsigned     seq_next            [NP];
  int unsigned     frames_sent = 0;
  int unsigned     frames_done = 0;
  int unsigned     lookups_seen = 0;
  int unsigned     bypass_seen = 0;
  bit              traffic_on = 1'b0;
  longint unsigned order_next = 0;

  // Held-flow case: frames queued per port (1 for the flow), lookups seen
  bit              held_queue          [NP] [  $];
  bit              held_frame          [NP];
  int unsigned     directed_sent = 0;
  int unsigned     directed_truncated = 0;
  bit              hold_lookups = 1'b0;
  bit              held_on = 1'b0;
  pkt_id_t         held_seen           [ $];

  // Per port: beats of the current frame, and frame ends in flight
  typedef struct {
    int unsigned due;
    bit          accepted;
    lookup_req_t wanted;
    bit flow;
  } end_item_t;

  end_item_t    ends          [NP] [$];
  byte unsigned current       [NP] [$];
  int unsigned  current_length[NP];
  int unsigned  beat_index    [NP];
  int unsigned  beats_total   [NP];
  bit           in_frame      [NP];

  function automatic int free_id(int unsigned port);
    for (int id = 0; id < IDS; id++) begin
      if (!id_busy[port][id]) return id;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    bit id_wait;
    if (!rst_n) begin
      header_valid    <= '0;
      frame_end_valid <= '0;
    end else begin
      header_valid    <= '0;
      frame_end_valid <= '0;
      for (int port = 0; port < NP; port++) begin
        // Frame ends, a fixed delay after the last beat
        if (ends[port].size() != 0 && ends[port][0].due == cycle) begin
          end_item_t item;
          item = ends[port].pop_front();
          frame_end_valid[port]    <= 1'b1;
          frame_end[port].accepted <= item.accepted;
          frame_end[port].packet   <= item.wanted.packet;
          frame_end[port].packet.parse <= '0;
          if (item.accepted) begin
            pending_t entry;
            entry.wanted = item.wanted;
            entry.flow   = item.flow;
            entry.slice  = (NS > 1) ? (item.wanted.packet.parse.table_hash % NS) : 0;
            entry.order  = order_next++;
            if (item.flow) slice_expect[entry.slice].push_back(entry);
            else bypass_expect[port].push_back(entry);
          end
        end

        // Beats
        if (!in_frame[port] && directed_queue[port].size() != 0) begin
          directed_frame_c item;
          item = directed_queue[port].pop_front();
          current[port]        = item.bytes;
          current_length[port] = item.length;
          in_frame[port]       = 1'b1;
          held_frame[port]     = 1'b1;
          beat_index[port]     = 0;
          beats_total[port]    = (current_length[port] + 31) / 32;
          directed_sent++;
        end else if (!in_frame[port] && held_queue[port].size() != 0) begin
          build_held_frame(current[port], current_length[port], held_queue[port].pop_front());
          in_frame[port]    = 1'b1;
          held_frame[port]  = 1'b1;
          beat_index[port]  = 0;
          beats_total[port] = (current_length[port] + 31) / 32;
        end else if (!in_frame[port] && traffic_on && frames_sent < FRAMES && $urandom_range(
                0, 2
            ) != 0) begin
          build_frame(current[port], current_length[port]);
          in_frame[port]    = 1'b1;
          held_frame[port]  = 1'b0;
          beat_index[port]  = 0;
          beats_total[port] = (current_length[port] + 31) / 32;
          frames_sent++;
        end
        // A held-case or directed frame ends only with a free ID, and is
        // always accepted
        id_wait = held_frame[port] && (beat_index[port] + 1 == beats_total[port]) &&
            (free_id(port) < 0);
        if (in_frame[port] && !id_wait && (held_frame[port] || $urandom_range(0, 7) != 0)) begin
          if (beat_index[port] < 3) begin
            logic [BEAT_W-1:0] data;
            for (int index = 0; index < 32; index++) begin
              data[8*index+:8] = current[port][32*beat_index[port]+index];
            end
            header_valid[port] <= 1'b1;
            header[port].index <= 2'(beat_index[port]);
            header[port].data  <= data;
          end
          beat_index[port]++;
          if (beat_index[port] == beats_total[port]) begin
            end_item_t   item;
            pkt_t        packet;
            int unsigned id;
            bit          found;
            found = 1'b0;
            if (held_frame[port]) begin
              id    = free_id(port);
              found = 1'b1;
            end
            for (int step = 0; step < 16 && !found; step++) begin
              id = $urandom_range(0, IDS - 1);
              if (!id_busy[port][id]) found = 1'b1;
            end
            item.accepted = found && (held_frame[port] || ($urandom_range(0, 9) != 0));
            packet = '0;
            packet.id = pkt_id_t'((port << LOCAL_ID_W) | id);
            packet.seq = seq_t'(seq_next[port]);
            packet.length = len_t'(current_length[port]);
            packet.first_cell = cell_t'($urandom());
            packet.cell_count = CELL_IDX_W'((current_length[port] + 255) / 256);
            packet.mac_time = {$urandom(), $urandom()};
            packet.arrival_time = 64'(cycle) * 2;
            item.wanted = reference(current[port], current_length[port], packet);
            if (held_frame[port] && item.wanted.packet.parse.flow_class.truncated) directed_truncated++;
            item.flow = item.wanted.packet.parse.flow_valid;
            item.due = cycle + END_DELAY;
            if (item.accepted) begin
              id_busy[port][id] = 1'b1;
              seq_next[port]++;
            end
            ends[port].push_back(item);
            in_frame[port] = 1'b0;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Output checks
  // ===========================================================================

  int unsigned stall_slice = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      lookup_ready <= '0;
      bypass_ready <= '0;
    end else begin
      for (int slice = 0; slice < NS; slice++) begin
        if (lookup_valid[slice] && lookup_ready[slice]) begin
          pending_t entry;
          if (slice_expect[slice].size() == 0)
            fail($sformatf("slice %0d: unexpected lookup", slice));
          entry = slice_expect[slice].pop_front();
          if (lookup[slice] !== entry.wanted)
            fail($sformatf(
                 "slice %0d: packet %h got %p expected %p",
                 slice,
                 entry.wanted.packet.id,
                 lookup[slice],
                 entry.wanted
                 ));
          id_busy[entry.wanted.packet.id >> LOCAL_ID_W][entry.wanted.packet.id[LOCAL_ID_W-1:0]] = 1'b0;
          if (held_on) held_seen.push_back(entry.wanted.packet.id);
          lookups_seen++;
          frames_done++;
        end
        // Long stalls on one slice fill its queues
        if (hold_lookups) lookup_ready[slice] <= 1'b0;
        else if ((cycle / 3000) % 4 == 1 && slice == stall_slice) lookup_ready[slice] <= 1'b0;
        else lookup_ready[slice] <= ($urandom_range(0, 3) != 0);
      end
      for (int port = 0; port < NP; port++) begin
        if (bypass_valid[port] && bypass_ready[port]) begin
          pending_t entry;
          if (bypass_expect[port].size() == 0) fail($sformatf("port %0d: unexpected bypass", port));
          entry = bypass_expect[port].pop_front();
          if (bypass[port] !== entry.wanted.packet)
            fail($sformatf(
                 "port %0d bypass: got %p expected %p", port, bypass[port], entry.wanted.packet));
          id_busy[port][entry.wanted.packet.id[LOCAL_ID_W-1:0]] = 1'b0;
          bypass_seen++;
          frames_done++;
        end
        bypass_ready[port] <= ($urandom_range(0, 3) != 0);
      end
      if (cycle % 12000 == 0) stall_slice = $urandom_range(0, NS - 1);
    end
  end

  // Oldest: none before the first frame, and never later than a packet
  // still waiting for its lookup
  always @(posedge clk) begin
    if (rst_n && frames_sent == 0 && oldest_valid != '0) begin
      fail($sformatf("oldest valid %b before any frame", oldest_valid));
    end
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (slice_expect[slice].size() != 0) begin
          longint unsigned waiting;
          waiting = slice_expect[slice][0].wanted.packet.arrival_time;
          if (64'(cycle) * 2 > waiting + 2 * (END_DELAY + 2)) begin
            if (!oldest_valid[slice]) fail($sformatf("slice %0d: oldest not valid", slice));
            if (oldest_time[slice] > waiting)
              fail($sformatf(
                   "slice %0d: oldest %0d after waiting packet %0d",
                   slice,
                   oldest_time[slice],
                   waiting
                   ));
          end
        end
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  int unsigned watchdog_limit = WATCHDOG_CYCLES;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_limit) fail("watchdog: cycle limit reached");
  end

  task automatic wait_ports_idle();
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int port = 0; port < NP; port++) begin
        busy |= (held_queue[port].size() != 0) || in_frame[port] || (ends[port].size() != 0)
            || (bypass_expect[port].size() != 0);
      end
    end while (busy);
    repeat (20) @(posedge clk);
  endtask

  // A flow packet of port 0 waits at a queue head behind held lookups while
  // more than 2^15 frames of no flow pass on the other ports. A later packet
  // of the flow on port 1 must still be looked up after it.
  task automatic run_held_flow();
    lookup_req_t  wanted;
    byte unsigned frame  [$];
    int unsigned  length;
    int unsigned  slice;
    int unsigned  start;

    watchdog_limit = cycle + HELD_WATCHDOG_CYCLES;
    start = cycle;
    build_held_frame(frame, length, 1'b1);
    wanted = reference(frame, length, '0);
    if (!wanted.packet.parse.flow_valid) fail("held case: the flow frame has no flow");
    slice = (NS > 1) ? (wanted.packet.parse.table_hash % NS) : 0;
    held_seen.delete();
    held_on = 1'b1;
    hold_lookups = 1'b1;
    repeat (2) @(posedge clk);

    repeat (HELD_FLOW_FRAMES) held_queue[0].push_back(1'b1);
    wait_ports_idle();
    for (int frame_index = 0; frame_index < PASSING_FRAMES; frame_index++) begin
      held_queue[1+frame_index%(NP-1)].push_back(1'b0);
    end
    wait_ports_idle();
    repeat (LATE_FLOW_FRAMES) held_queue[1].push_back(1'b1);
    wait_ports_idle();

    if (held_seen.size() != 0) fail("held case: a lookup was taken while held");
    if (slice_expect[slice].size() != HELD_FLOW_FRAMES + LATE_FLOW_FRAMES)
      fail($sformatf("held case: %0d flow packets waiting", slice_expect[slice].size()));
    hold_lookups = 1'b0;
    while (slice_expect[slice].size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
    held_on = 1'b0;

    // Arrival order from this testbench's own record: every port 0 packet first
    if (held_seen.size() != HELD_FLOW_FRAMES + LATE_FLOW_FRAMES)
      fail($sformatf("held case: %0d lookups", held_seen.size()));
    foreach (held_seen[index]) begin
      int unsigned port;
      port = 32'(held_seen[index] >> LOCAL_ID_W);
      if (port != ((index < HELD_FLOW_FRAMES) ? 0 : 1))
        fail($sformatf("held case: lookup %0d is from port %0d", index, port));
    end
    $display("parse held case: %0d frames passed a waiting flow packet in %0d cycles",
             PASSING_FRAMES, cycle - start);
  endtask

  // Frames cut inside the transport bytes the parser must read are
  // malformed, and every result is checked against the reference
  task automatic run_short_headers();
    int unsigned total;
    watchdog_limit = cycle + HELD_WATCHDOG_CYCLES;
    build_short_frames();
    total = 0;
    for (int port = 0; port < NP; port++) total += directed_queue[port].size();
    directed_sent      = 0;
    directed_truncated = 0;
    wait_ports_idle();
    for (int slice = 0; slice < NS; slice++) begin
      while (slice_expect[slice].size() != 0) @(posedge clk);
    end
    if (directed_sent != total) fail($sformatf("short headers: %0d of %0d frames sent", directed_sent, total));
    if (directed_cut == 0 || directed_truncated < directed_cut)
      fail($sformatf("short headers: %0d malformed, %0d cut in the transport header",
                     directed_truncated, directed_cut));
    $display("parse short headers: %0d frames, %0d malformed, %0d of them cut in the transport header",
             total, directed_truncated, directed_cut);
  endtask

  initial begin
    int unsigned accepted;
    process::self().srandom(SEED);
    build_crc_table();
    header    = '0;
    frame_end = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    traffic_on = 1'b1;
    wait (frames_sent >= FRAMES);
    traffic_on = 1'b0;
    repeat (20000) @(posedge clk);
    for (int slice = 0; slice < NS; slice++) begin
      if (slice_expect[slice].size() != 0)
        fail($sformatf("slice %0d: %0d lookups missing", slice, slice_expect[slice].size()));
    end
    for (int port = 0; port < NP; port++) begin
      if (bypass_expect[port].size() != 0)
        fail($sformatf("port %0d: %0d bypass packets missing", port, bypass_expect[port].size()));
    end
    for (int kind = 0; kind < 8; kind++) begin
      if (kind_count[kind] == 0) fail($sformatf("frame kind %0d never built", kind));
    end
    if (lookups_seen == 0 || bypass_seen == 0) fail("no lookups or no bypass packets");
    $display("parse: %0d frames, %0d lookups, %0d bypass in %0d cycles", frames_sent, lookups_seen,
             bypass_seen, cycle);
    run_held_flow();
    run_short_headers();
    $display("PASS");
    $finish;
  end

endmodule
