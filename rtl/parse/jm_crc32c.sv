// =============================================================================
// jm_crc32c.sv : CRC-32C of the flow key serialization
// =============================================================================

module jm_crc32c #(
    parameter int unsigned BYTES = 38
) (
    input  logic [BYTES*8-1:0] data,
    output logic [       31:0] crc
);

  localparam int unsigned DATA_W = BYTES * 8;

  // Castagnoli polynomial, reflected
  localparam logic [31:0] POLY = 32'h82F6_3B78;

  typedef logic [31:0][DATA_W:0] terms_t;

  // Each CRC bit is the XOR of a fixed set of data bits and a constant. The
  // bytewise shift register is run once on sets of terms (bit DATA_W stands
  // for the constant one), so that each output becomes a flat XOR tree. A
  // loop over the bytes in the logic itself left a chain of several hundred
  // gates.
  function automatic terms_t crc_terms();
    terms_t state;
    terms_t next;
    for (int unsigned term = 0; term < 32; term++) begin
      state[term] = '0;
      state[term][DATA_W] = 1'b1;
    end
    for (int unsigned byte_index = 0; byte_index < BYTES; byte_index++) begin
      for (int unsigned term = 0; term < 8; term++) begin
        state[term][(BYTES-1-byte_index)*8+term] ^= 1'b1;
      end
      for (int unsigned step = 0; step < 8; step++) begin
        for (int unsigned term = 0; term < 32; term++) begin
          next[term] = (term < 31) ? state[term+1] : '0;
          if (POLY[term]) begin
            next[term] ^= state[0];
          end
        end
        state = next;
      end
    end
    return state;
  endfunction

  localparam terms_t TERMS = crc_terms();

  always_comb begin
    for (int unsigned term = 0; term < 32; term++) begin
      crc[term] = ~(^(data & TERMS[term][DATA_W-1:0]) ^ TERMS[term][DATA_W]);
    end
  end

endmodule
