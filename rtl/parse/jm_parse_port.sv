// =============================================================================
// jm_parse_port.sv : header parser of one port, fixed latency
// =============================================================================

module jm_parse_port
  import jm_pkg::*;
#(
    parameter type         end_t           = frame_end_t,
    parameter int unsigned FRAME_END_DELAY = frame_end_delay(MAX_PORTS),
    parameter int unsigned STAGE_W         = 3
) (
    input logic clk,
    input logic rst_n,

    // From ingress
    input logic         header_valid,
    input header_beat_t header,
    input logic         frame_end_valid,
    input end_t         frame_end,

    // Descriptor, six cycles after the frame end
    output logic        desc_valid,
    output lookup_req_t desc,

    // Oldest packet in the pipeline, and a frame end accepted now
    output logic                arriving,
    output logic                busy,
    output logic  [STAGE_W-1:0] busy_stage,
    output time_t               busy_time
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // A frame end trails a two-beat frame's first beat by the frame end delay
  // and one cycle, and frames start at most every other cycle.
  localparam int unsigned SLOTS = 1 << $clog2(FRAME_END_DELAY / 2 + 1);
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned HEADER_BYTES = 3 * BEAT_BYTES;
  localparam int unsigned L3_BYTES = 40;
  localparam int unsigned KEY_BYTES = 38;
  localparam int unsigned OFFSET_MAX = 255;
  localparam int unsigned TCP_BYTES = 13;
  localparam int unsigned UDP_BYTES = 4;

  localparam logic [15:0] TPID_CUSTOMER = 16'h8100;
  localparam logic [15:0] TPID_SERVICE = 16'h88A8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [7:0] PROTOCOL_TCP = 8'd6;
  localparam logic [7:0] PROTOCOL_UDP = 8'd17;

  typedef logic [HEADER_BYTES-1:0][7:0] header_bytes_t;

  // ===========================================================================
  // Header slots
  // ===========================================================================

  // A frame's beats land in the slot opened by its beat 0. Frame ends come
  // back in frame order a few cycles later, so they take slots in order.
  logic [SLOT_W-1:0] write_slot_q;
  logic [SLOT_W-1:0] current_slot_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic [  SLOT_W:0] open_q;
  logic [SLOT_W-1:0] beat_slot;

  assign beat_slot = (header.index == 2'd0) ? write_slot_q : current_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q   <= '0;
      current_slot_q <= '0;
      read_slot_q    <= '0;
      open_q         <= '0;
    end else begin
      if (header_valid && (header.index == 2'd0)) begin
        write_slot_q   <= write_slot_q + 1'b1;
        current_slot_q <= write_slot_q;
      end
      if (frame_end_valid) begin
        read_slot_q <= read_slot_q + 1'b1;
      end
      open_q <= open_q + (SLOT_W + 1)'(header_valid && (header.index == 2'd0))
          - (SLOT_W + 1)'(frame_end_valid);
    end
  end

  // One slot RAM per header beat, read whole at the frame end into stage 1
  header_bytes_t s1_header_q;

  for (genvar beat = 0; beat < 3; beat++) begin : g_slot
    jm_ram_1r1w #(
        .DEPTH(SLOTS),
        .WIDTH(BEAT_W)
    ) u_slots (
        .clk  (clk),
        .we   (header_valid && (32'(header.index) == beat)),
        .waddr(beat_slot),
        .wdata(header.data),
        .re   (frame_end_valid),
        .raddr(read_slot_q),
        .rdata(s1_header_q[beat*BEAT_BYTES+:BEAT_BYTES])
    );
  end

  // ===========================================================================
  // Stage 1: frame end
  // ===========================================================================

  logic s1_valid_q;
  pkt_t s1_packet_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= frame_end_valid && frame_end.accepted;
    end
  end

  always_ff @(posedge clk) begin
    s1_packet_q <= frame_end.packet;
  end

  // ===========================================================================
  // Stage 2: VLAN tags and L3 window
  // ===========================================================================

  logic                                  s2_valid_q;
  pkt_t                                  s2_packet_q;
  header_bytes_t                         s2_header_q;
  l2_type_e                              s2_l2_q;
  logic          [            15:0]      s2_ethertype_q;
  logic          [HDR_OFFSET_W-1:0]      s2_l3_offset_q;
  logic          [    L3_BYTES-1:0][7:0] s2_l3_q;

  logic          [            15:0]      tpid_outer;
  logic          [            15:0]      tpid_inner;
  logic                                  tag_outer;
  logic                                  tag_inner;
  logic          [             1:0]      tags;

  assign tpid_outer = {s1_header_q[12], s1_header_q[13]};
  assign tpid_inner = {s1_header_q[16], s1_header_q[17]};
  assign tag_outer  = (tpid_outer == TPID_CUSTOMER) || (tpid_outer == TPID_SERVICE);
  assign tag_inner  = tag_outer && ((tpid_inner == TPID_CUSTOMER) || (tpid_inner == TPID_SERVICE));
  assign tags       = 2'(tag_outer) + 2'(tag_inner);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s2_packet_q    <= s1_packet_q;
    s2_header_q    <= s1_header_q;
    s2_l2_q        <= l2_type_e'(tags);
    s2_ethertype_q <= {s1_header_q[12+4*tags], s1_header_q[13+4*tags]};
    s2_l3_offset_q <= HDR_OFFSET_W'(14 + 4 * 32'(tags));
    for (int unsigned index = 0; index < L3_BYTES; index++) begin
      s2_l3_q[index] <= s1_header_q[14+4*32'(tags)+index];
    end
  end

  // ===========================================================================
  // Stage 3: IPv4 and IPv6 headers
  // ===========================================================================

  logic                             s3_valid_q;
  pkt_t                             s3_packet_q;
  header_bytes_t                    s3_header_q;
  l2_type_e                         s3_l2_q;
  l3_type_e                         s3_l3_q;
  logic          [HDR_OFFSET_W-1:0] s3_l3_offset_q;
  logic          [HDR_OFFSET_W-1:0] s3_l4_offset_q;
  logic                             s3_fragment_q;
  logic                             s3_later_fragment_q;
  logic                             s3_options_q;
  logic          [           127:0] s3_source_q;
  logic          [           127:0] s3_destination_q;
  logic          [             7:0] s3_protocol_q;

  l3_type_e                         l3;
  logic          [  HDR_OFFSET_W:0] l4_offset;
  logic          [             3:0] ihl;
  logic          [            12:0] fragment_offset;
  logic                             more_fragments;
  logic          [           127:0] source;
  logic          [           127:0] destination;

  assign ihl             = s2_l3_q[0][3:0];
  assign more_fragments  = s2_l3_q[6][5];
  assign fragment_offset = {s2_l3_q[6][4:0], s2_l3_q[7]};

  always_comb begin
    l3        = L3_OTHER;
    l4_offset = (HDR_OFFSET_W + 1)'(s2_l3_offset_q);
    if (s2_ethertype_q == ETHERTYPE_IPV4) begin
      l4_offset = (HDR_OFFSET_W + 1)'(s2_l3_offset_q) + (HDR_OFFSET_W + 1)'({ihl, 2'b00});
      if ((s2_l3_q[0][7:4] != 4'd4) || (ihl < 4'd5)
          || (LEN_W'(l4_offset) > s2_packet_q.length)) begin
        l3 = L3_MALFORMED;
      end else begin
        l3 = L3_IPV4;
      end
    end else if (s2_ethertype_q == ETHERTYPE_IPV6) begin
      l4_offset = (HDR_OFFSET_W + 1)'(s2_l3_offset_q) + (HDR_OFFSET_W + 1)'(40);
      if ((s2_l3_q[0][7:4] != 4'd6) || (LEN_W'(l4_offset) > s2_packet_q.length)) begin
        l3 = L3_MALFORMED;
      end else begin
        l3 = L3_IPV6;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s3_packet_q         <= s2_packet_q;
    s3_header_q         <= s2_header_q;
    s3_l2_q             <= s2_l2_q;
    s3_l3_q             <= l3;
    s3_l3_offset_q      <= s2_l3_offset_q;
    s3_l4_offset_q      <= HDR_OFFSET_W'(l4_offset);
    s3_fragment_q       <= (l3 == L3_IPV4) && (more_fragments || (fragment_offset != '0));
    s3_later_fragment_q <= (l3 == L3_IPV4) && (fragment_offset != '0);
    s3_options_q        <= (l3 == L3_IPV4) && (ihl > 4'd5);
    s3_source_q         <= source;
    s3_destination_q    <= destination;
    s3_protocol_q       <= (l3 == L3_IPV6) ? s2_l3_q[6] : s2_l3_q[9];
  end

  // Addresses are big-endian on the wire
  always_comb begin
    source      = '0;
    destination = '0;
    if (l3 == L3_IPV6) begin
      for (int unsigned index = 0; index < 16; index++) begin
        source[127-8*index-:8]      = s2_l3_q[8+index];
        destination[127-8*index-:8] = s2_l3_q[24+index];
      end
    end else begin
      for (int unsigned index = 0; index < 4; index++) begin
        source[31-8*index-:8]      = s2_l3_q[12+index];
        destination[31-8*index-:8] = s2_l3_q[16+index];
      end
    end
  end

  // ===========================================================================
  // Stage 4: L4 ports, payload offset, key and class
  // ===========================================================================

  logic                              s4_valid_q;
  pkt_t                              s4_packet_q;
  flow_key_t                         s4_key_q;

  logic        [           3:0][7:0] l4_bytes;
  logic        [           3:0]      tcp_data_offset;
  logic                              ip;
  logic                              ports_wanted;
  logic        [        LEN_W-1:0]   ports_needed;
  logic                              ports_truncated;
  l4_type_e                          l4;
  logic        [HDR_OFFSET_W:0]      payload_offset;
  flow_class_t                       flow_class;
  logic                              malformed;
  flow_key_t                         key;
  parse_t                            parse;

  // L4 starts at byte 82 at most, so the TCP bytes read here end in the header
  always_comb begin
    for (int unsigned index = 0; index < 4; index++) begin
      l4_bytes[index] = ((32'(s3_l4_offset_q) + index) < HEADER_BYTES)
          ? s3_header_q[7'(32'(s3_l4_offset_q) + index)] : 8'd0;
    end
    tcp_data_offset = ((32'(s3_l4_offset_q) + 12) < HEADER_BYTES)
        ? s3_header_q[7'(32'(s3_l4_offset_q) + 12)][7:4] : 4'd0;
  end

  assign ip = (s3_l3_q == L3_IPV4) || (s3_l3_q == L3_IPV6);
  assign ports_wanted = ip && !s3_later_fragment_q
      && ((s3_protocol_q == PROTOCOL_TCP) || (s3_protocol_q == PROTOCOL_UDP));
  assign ports_needed = (s3_protocol_q == PROTOCOL_TCP) ? LEN_W'(TCP_BYTES) : LEN_W'(UDP_BYTES);
  assign ports_truncated = ports_wanted
      && ((LEN_W'(s3_l4_offset_q) + ports_needed) > s3_packet_q.length);
  assign malformed = (s3_l3_q == L3_MALFORMED) || ports_truncated;

  always_comb begin
    l4             = L4_NONE;
    payload_offset = (HDR_OFFSET_W + 1)'(s3_l4_offset_q);
    if (ip && !malformed && !s3_later_fragment_q) begin
      if (s3_protocol_q == PROTOCOL_TCP) begin
        l4             = L4_TCP;
        payload_offset = (HDR_OFFSET_W + 1)'(s3_l4_offset_q)
            + (HDR_OFFSET_W + 1)'({tcp_data_offset, 2'b00});
      end else if (s3_protocol_q == PROTOCOL_UDP) begin
        l4             = L4_UDP;
        payload_offset = (HDR_OFFSET_W + 1)'(s3_l4_offset_q) + (HDR_OFFSET_W + 1)'(8);
      end else begin
        l4 = L4_OTHER;
      end
    end
  end

  always_comb begin
    flow_class.l2             = s3_l2_q;
    flow_class.l3             = malformed ? L3_MALFORMED : s3_l3_q;
    flow_class.l4             = l4;
    flow_class.fragment       = !malformed && s3_fragment_q;
    flow_class.later_fragment = !malformed && s3_later_fragment_q;
    flow_class.ip_options     = !malformed && s3_options_q;
    flow_class.truncated      = malformed;
    flow_class.reserved       = '0;

    key                       = '0;
    if (ip && !malformed) begin
      key.src_addr = s3_source_q;
      key.dst_addr = s3_destination_q;
      key.protocol = s3_protocol_q;
      key.ipv6     = (s3_l3_q == L3_IPV6);
      if ((l4 == L4_TCP) || (l4 == L4_UDP)) begin
        key.src_port = {l4_bytes[0], l4_bytes[1]};
        key.dst_port = {l4_bytes[2], l4_bytes[3]};
      end
    end

    parse.flow_valid = ip && !malformed;
    parse.flow_class = flow_class;
    parse.l3_offset  = s3_l3_offset_q;
    if (ip && !malformed) begin
      parse.l4_offset = s3_l4_offset_q;
      parse.payload_offset = (payload_offset > (HDR_OFFSET_W + 1)'(OFFSET_MAX))
          ? HDR_OFFSET_W'(OFFSET_MAX) : HDR_OFFSET_W'(payload_offset);
    end else begin
      parse.l4_offset      = s3_l3_offset_q;
      parse.payload_offset = s3_l3_offset_q;
    end
    parse.table_hash = '0;
    parse.sym_hash   = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s4_packet_q       <= s3_packet_q;
    s4_packet_q.parse <= parse;
    s4_key_q          <= key;
  end

  // ===========================================================================
  // Stage 5: serializations, symmetric order
  // ===========================================================================

  logic                        s5_valid_q;
  pkt_t                        s5_packet_q;
  flow_key_t                   s5_key_q;
  logic      [KEY_BYTES*8-1:0] s5_table_bytes_q;
  logic      [KEY_BYTES*8-1:0] s5_sym_bytes_q;
  logic                        swap;

  assign swap = {s4_key_q.dst_addr, s4_key_q.dst_port} < {s4_key_q.src_addr, s4_key_q.src_port};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s5_packet_q <= s4_packet_q;
    s5_key_q <= s4_key_q;
    s5_table_bytes_q <= {
      s4_key_q.src_addr,
      s4_key_q.dst_addr,
      s4_key_q.src_port,
      s4_key_q.dst_port,
      s4_key_q.protocol,
      7'd0,
      s4_key_q.ipv6
    };
    s5_sym_bytes_q <= swap ? {
      s4_key_q.dst_addr,
      s4_key_q.src_addr,
      s4_key_q.dst_port,
      s4_key_q.src_port,
      s4_key_q.protocol,
      7'd0,
      s4_key_q.ipv6
    } : {
      s4_key_q.src_addr,
      s4_key_q.dst_addr,
      s4_key_q.src_port,
      s4_key_q.dst_port,
      s4_key_q.protocol,
      7'd0,
      s4_key_q.ipv6
    };
  end

  // ===========================================================================
  // Stage 6: hashes
  // ===========================================================================

  logic               s6_valid_q;
  lookup_req_t        s6_desc_q;
  logic        [31:0] table_hash;
  logic        [31:0] sym_hash;

  jm_crc32c #(
      .BYTES(KEY_BYTES)
  ) u_table_crc (
      .data(s5_table_bytes_q),
      .crc (table_hash)
  );

  jm_crc32c #(
      .BYTES(KEY_BYTES)
  ) u_sym_crc (
      .data(s5_sym_bytes_q),
      .crc (sym_hash)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    s6_desc_q.packet                  <= s5_packet_q;
    s6_desc_q.packet.parse.table_hash <= table_hash;
    s6_desc_q.packet.parse.sym_hash   <= sym_hash;
    s6_desc_q.key                     <= s5_key_q;
  end

  assign desc_valid = s6_valid_q;
  assign desc       = s6_desc_q;

  // ===========================================================================
  // Oldest packet in flight
  // ===========================================================================

  assign arriving   = frame_end_valid && frame_end.accepted;

  // Every port has the same latency, so the deepest busy stage of all the
  // ports holds the oldest packet
  always_comb begin
    busy       = 1'b1;
    busy_stage = '0;
    busy_time  = s1_packet_q.arrival_time;
    if (s6_valid_q) begin
      busy_stage = STAGE_W'(6);
      busy_time  = s6_desc_q.packet.arrival_time;
    end else if (s5_valid_q) begin
      busy_stage = STAGE_W'(5);
      busy_time  = s5_packet_q.arrival_time;
    end else if (s4_valid_q) begin
      busy_stage = STAGE_W'(4);
      busy_time  = s4_packet_q.arrival_time;
    end else if (s3_valid_q) begin
      busy_stage = STAGE_W'(3);
      busy_time  = s3_packet_q.arrival_time;
    end else if (s2_valid_q) begin
      busy_stage = STAGE_W'(2);
      busy_time  = s2_packet_q.arrival_time;
    end else if (s1_valid_q) begin
      busy_stage = STAGE_W'(1);
    end else begin
      busy = 1'b0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (STAGE_W >= 3)
    else $fatal(1, "%m: stage width %0d cannot number six stages", STAGE_W);
    assert (14 + 4 * 2 + 4 * 15 + TCP_BYTES <= HEADER_BYTES)
    else $fatal(1, "%m: the last TCP byte lies past the %0d header bytes", HEADER_BYTES);
  end

  frame_end_has_header :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end_valid |-> (open_q != '0))
  else $error("%m: frame end without a header");

  slots_never_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_q) <= SLOTS)
  else $error("%m: more than %0d frames between beat 0 and frame end", SLOTS);

  transport_bytes_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      s4_valid_q && ((s4_packet_q.parse.flow_class.l4 == L4_TCP)
      || (s4_packet_q.parse.flow_class.l4 == L4_UDP))
      |-> ((LEN_W'(s4_packet_q.parse.l4_offset)
      + LEN_W'((s4_packet_q.parse.flow_class.l4 == L4_TCP) ? TCP_BYTES : UDP_BYTES))
      <= s4_packet_q.length))
  else $error("%m: transport header of a flow packet cut short");

  header_index_known :
  assert property (@(posedge clk) disable iff (!rst_n) header_valid |-> (header.index != 2'd3))
  else $error("%m: header beat index 3");

  frame_end_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(frame_end_valid))
  else $error("%m: frame_end_valid unknown");
`endif

endmodule
