// =============================================================================
// jm_model_util.svh : byte strings, CRCs and struct packing
// =============================================================================

typedef byte unsigned bytes_t[$];

// -----------------------------------------------------------------------------
// CRCs
// -----------------------------------------------------------------------------

// CRC-32C (Castagnoli), reflected, init and final xor all ones
function automatic logic [31:0] crc32c(const ref bytes_t data);
  logic [31:0] crc = 32'hFFFF_FFFF;
  foreach (data[i]) begin
    crc ^= 32'(data[i]);
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'h82F6_3B78) : (crc >> 1);
  end
  return ~crc;
endfunction

// Ethernet FCS, sent least significant byte first
function automatic logic [31:0] crc32_ethernet(const ref bytes_t data);
  logic [31:0] crc = 32'hFFFF_FFFF;
  foreach (data[i]) begin
    crc ^= 32'(data[i]);
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

function automatic void append_fcs(ref bytes_t frame);
  logic [31:0] fcs = crc32_ethernet(frame);
  for (int i = 0; i < 4; i++) frame.push_back(fcs[8*i+:8]);
endfunction

// -----------------------------------------------------------------------------
// Packing of host and memory records
// -----------------------------------------------------------------------------

// Host records and memory records are stored with record byte k holding
// bits [8k+7:8k] of the packed struct.
function automatic bytes_t pack_bytes(logic [1023:0] value, int count);
  bytes_t out;
  for (int k = 0; k < count; k++) out.push_back(value[8*k+:8]);
  return out;
endfunction

function automatic logic [1023:0] unpack_bytes(const ref bytes_t data, input int first, int count);
  logic [1023:0] value = '0;
  for (int k = 0; k < count; k++) value[8*k+:8] = data[first+k];
  return value;
endfunction

function automatic logic [15:0] get16(const ref bytes_t data, input int at);
  logic [15:0] value = '0;
  for (int k = 0; k < 2; k++) value = {value[7:0], (at + k < data.size()) ? data[at+k] : 8'h00};
  return value;
endfunction

function automatic logic [31:0] get32(const ref bytes_t data, input int at);
  return {get16(data, at), get16(data, at + 2)};
endfunction

function automatic logic [63:0] get64(const ref bytes_t data, input int at);
  return {get32(data, at), get32(data, at + 4)};
endfunction

function automatic string hex_bytes(const ref bytes_t data, input int first, int count);
  string text = "";
  for (int k = first; k < first + count && k < data.size(); k++) text = {text, $sformatf("%02x", data[k])};
  return text;
endfunction

// Saturating addition on the 14-bit offset
function automatic logic [OFFSET_W-1:0] offset_add(longint unsigned base, longint unsigned amount);
  longint unsigned sum = base + amount;
  return (sum > 16383) ? 14'h3FFF : OFFSET_W'(sum);
endfunction
