// =============================================================================
// jm_model_parse.svh : header parse, flow key and hashes
// =============================================================================

typedef struct {
  parse_t    parse;
  flow_key_t key;
} parse_result_t;

// 38-byte key serialization for the table hash
function automatic bytes_t key_bytes(flow_key_t key);
  bytes_t out;
  for (int k = 15; k >= 0; k--) out.push_back(key.src_addr[8*k+:8]);
  for (int k = 15; k >= 0; k--) out.push_back(key.dst_addr[8*k+:8]);
  out.push_back(key.src_port[15:8]);
  out.push_back(key.src_port[7:0]);
  out.push_back(key.dst_port[15:8]);
  out.push_back(key.dst_port[7:0]);
  out.push_back(key.protocol);
  out.push_back({7'd0, key.ipv6});
  return out;
endfunction

function automatic logic [31:0] table_hash(flow_key_t key);
  bytes_t serial = key_bytes(key);
  return crc32c(serial);
endfunction

// Both directions of a conversation give the same value
function automatic logic [31:0] symmetric_hash(flow_key_t key);
  flow_key_t ordered = key;
  if ({key.dst_addr, key.dst_port} < {key.src_addr, key.src_port}) begin
    ordered.src_addr = key.dst_addr;
    ordered.src_port = key.dst_port;
    ordered.dst_addr = key.src_addr;
    ordered.dst_port = key.src_port;
  end
  return table_hash(ordered);
endfunction

function automatic logic [127:0] get_addr(const ref bytes_t data, input int at, int count);
  logic [127:0] value = '0;
  for (int k = 0; k < count; k++) value = {value[119:0], (at + k < data.size()) ? data[at+k] : 8'h00};
  return value;
endfunction

// -----------------------------------------------------------------------------
// Frame parse
// -----------------------------------------------------------------------------

function automatic parse_result_t parse_frame(const ref bytes_t frame);
  parse_result_t result;
  parse_t        p = '0;
  flow_key_t     key = '0;
  int            length = frame.size();
  int            at = 12;
  int            tags = 0;
  logic [15:0]   ether_type;
  int            l3;
  int            l4;
  int            payload;
  logic [7:0]    protocol;
  logic          later_fragment = 1'b0;

  // VLAN tags
  ether_type = get16(frame, at);
  while (tags < 2 && (ether_type == 16'h8100 || ether_type == 16'h88A8)) begin
    tags++;
    at += 4;
    ether_type = get16(frame, at);
  end
  l3 = 14 + 4 * tags;
  p.flow_class.l2 = l2_type_e'(tags);
  p.l3_offset = 8'(l3);
  p.l4_offset = 8'(l3);
  p.payload_offset = 8'(l3);
  p.flow_class.l3 = L3_OTHER;
  p.flow_class.l4 = L4_NONE;

  if (ether_type == 16'h0800) begin
    int ihl = frame[l3] & 8'h0F;
    if ((frame[l3] >> 4) != 4 || ihl < 5) begin
      p.flow_class.l3 = L3_MALFORMED;
    end else begin
      logic [15:0] fragment_field = get16(frame, l3 + 6);
      p.flow_class.l3 = L3_IPV4;
      p.flow_class.ip_options = (ihl > 5);
      p.flow_class.fragment = fragment_field[13] || (fragment_field[12:0] != 0);
      later_fragment = (fragment_field[12:0] != 0);
      p.flow_class.later_fragment = later_fragment;
      protocol = frame[l3+9];
      key.src_addr = get_addr(frame, l3 + 12, 4);
      key.dst_addr = get_addr(frame, l3 + 16, 4);
      key.protocol = protocol;
      l4 = l3 + 4 * ihl;
    end
  end else if (ether_type == 16'h86DD) begin
    if ((frame[l3] >> 4) != 6) begin
      p.flow_class.l3 = L3_MALFORMED;
    end else begin
      p.flow_class.l3 = L3_IPV6;
      protocol = frame[l3+6];
      key.src_addr = get_addr(frame, l3 + 8, 16);
      key.dst_addr = get_addr(frame, l3 + 24, 16);
      key.protocol = protocol;
      key.ipv6 = 1'b1;
      l4 = l3 + 40;
    end
  end

  // Transport, and the bytes the parser must read
  if (p.flow_class.l3 == L3_IPV4 || p.flow_class.l3 == L3_IPV6) begin
    int needed = l4;
    payload = l4;
    if (later_fragment) begin
      p.flow_class.l4 = L4_NONE;
    end else if (protocol == 8'd6 || protocol == 8'd17) begin
      p.flow_class.l4 = (protocol == 8'd6) ? L4_TCP : L4_UDP;
      key.src_port = get16(frame, l4);
      key.dst_port = get16(frame, l4 + 2);
      needed = l4 + ((protocol == 8'd6) ? 13 : 4);
      if (protocol == 8'd17) payload = l4 + 8;
      else payload = l4 + 4 * (get16(frame, l4 + 12) >> 12);
    end else begin
      p.flow_class.l4 = L4_OTHER;
    end
    if (needed > length) p.flow_class.l3 = L3_MALFORMED;
    p.l4_offset = 8'(l4);
    p.payload_offset = 8'(payload);
  end

  // Malformed and non-IP frames: zero key, offsets at L3
  if (p.flow_class.l3 == L3_IPV4 || p.flow_class.l3 == L3_IPV6) begin
    p.flow_valid = 1'b1;
  end else begin
    l2_type_e    l2 = p.flow_class.l2;
    l3_type_e    l3_type = p.flow_class.l3;
    key = '0;
    p.flow_class = '0;
    p.flow_class.l2 = l2;
    p.flow_class.l3 = l3_type;
    p.flow_class.truncated = (l3_type == L3_MALFORMED);
    p.l4_offset = 8'(l3);
    p.payload_offset = 8'(l3);
  end
  p.table_hash = table_hash(key);
  p.sym_hash = symmetric_hash(key);

  result.parse = p;
  result.key = key;
  return result;
endfunction
