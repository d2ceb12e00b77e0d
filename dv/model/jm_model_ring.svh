// =============================================================================
// jm_model_ring.svh : host records and their expected bytes
// =============================================================================

localparam int unsigned TRAILER_BYTES = 32;
localparam int unsigned EVENT_BYTES = 32;
localparam int unsigned FLOW_END_BYTES = 64;
localparam int unsigned DESCRIPTOR_BYTES = 16;

// Expected or observed host record; care[k] holds the bits of byte k compared
class jm_record;
  int           ring;
  record_kind_e kind;
  bytes_t       bytes;
  byte unsigned care[$];
  int           port;
  time_t        mac_time;
  int           seq;
  int           index;
  string        label;

  // May be missing: its ring was disabled or rewritten while it was in flight
  bit           optional;

  // A later capture of its port or event of its packet arrived first, so this
  // one counts as dropped
  bit           skipped;

  function void add(bytes_t more, bit compare = 1);
    foreach (more[k]) begin
      bytes.push_back(more[k]);
      care.push_back(compare ? 8'hFF : 8'h00);
    end
  endfunction

  // First differing byte, or -1
  function int differs(jm_record observed);
    if (observed.bytes.size() != bytes.size()) return (observed.bytes.size() < bytes.size()) ? observed.bytes.size() : bytes.size();
    foreach (bytes[k]) if (((bytes[k] ^ observed.bytes[k]) & care[k]) != 0) return k;
    return -1;
  endfunction
endclass

function automatic int padded_length(int length);
  return (length + 31) / 32 * 32;
endfunction

function automatic jm_record capture_record(jm_outcome outcome);
  jm_record    record = new();
  trailer_t    trailer = '0;
  jm_packet    packet = outcome.packet;
  int          captured;
  bytes_t      frame_part;
  bytes_t      padding;

  captured = (outcome.verdict.snap_length < packet.data.size()) ? outcome.verdict.snap_length : packet.data.size();
  for (int k = 0; k < captured; k++) frame_part.push_back(packet.data[k]);
  for (int k = captured; k < padded_length(captured); k++) padding.push_back(8'h00);

  for (int g = 0; g < NUM_PACKET_GLOBALS; g++) trailer.globals[g] = outcome.globals[g];
  trailer.mac_time = packet.mac_time;
  trailer.flow_index = outcome.flow.has_flow ? 24'(outcome.flow.flow_index) : 24'hFF_FFFF;
  trailer.wire_length = LEN_W'(packet.data.size());
  trailer.captured_length = LEN_W'(captured);
  trailer.port = port_t'(packet.port);
  trailer.flags.new_flow = outcome.flow.new_flow;
  trailer.flags.transient = outcome.flow.transient;
  trailer.flags.flow_valid = packet.parsed.parse.flow_valid;
  trailer.flags.explicit_verdict = outcome.verdict.explicit_verdict;
  trailer.flags.reason = outcome.verdict.reason;
  trailer.flags.ring_from_hash = outcome.verdict.ring_from_hash;
  trailer.flags.bank = outcome.bank;

  record.kind = KIND_CAPTURE;
  record.ring = outcome.verdict.ring;
  record.port = packet.port;
  record.mac_time = packet.mac_time;
  record.seq = packet.seq;
  record.add(frame_part);
  record.add(padding);
  record.add(pack_bytes(1024'(trailer), TRAILER_BYTES));
  record.label = $sformatf("capture port %0d seq %0d mac_time %0d", packet.port, packet.seq, packet.mac_time);
  return record;
endfunction

function automatic jm_record event_host_record(event_record_t event_record, int ring);
  jm_record      record = new();
  event_record_t masked = event_record;
  bytes_t        all;
  bytes_t        compared;
  record.kind = KIND_EVENT;
  record.ring = ring;
  record.port = event_record.port;
  record.seq = event_record.seq;
  all = pack_bytes(1024'(event_record), EVENT_BYTES);
  // The local part of the packet ID is allocated by the block
  masked = '1;
  masked.packet[LOCAL_ID_W-1:0] = '0;
  compared = pack_bytes(1024'(masked), EVENT_BYTES);
  foreach (all[k]) begin
    record.bytes.push_back(all[k]);
    record.care.push_back(compared[k]);
  end
  record.label = $sformatf("event port %0d seq %0d value %08h", event_record.port, event_record.seq, event_record.value);
  return record;
endfunction

function automatic jm_record flow_end_host_record(flow_end_record_t flow_end, int ring);
  jm_record record = new();
  record.kind = KIND_FLOW_END;
  record.ring = ring;
  record.add(pack_bytes(1024'(flow_end), FLOW_END_BYTES));
  record.label = $sformatf("flow-end index %0d reason %0d", flow_end.flow_index, flow_end.reason);
  return record;
endfunction
