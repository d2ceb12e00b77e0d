// =============================================================================
// jm_crc32c.sv : CRC-32C of the flow key serialization
// =============================================================================

module jm_crc32c #(
    parameter int unsigned BYTES = 38
) (
    input  logic [BYTES*8-1:0] data,
    output logic [       31:0] crc
);

  // Castagnoli polynomial, reflected
  localparam logic [31:0] POLY = 32'h82F6_3B78;

  // Byte 0 is the most significant byte of data. The loop is unrolled into
  // an XOR network by synthesis.
  always_comb begin
    logic [31:0] state;
    state = '1;
    for (int unsigned index = 0; index < BYTES; index++) begin
      state = state ^ {24'd0, data[(BYTES-1-index)*8+:8]};
      for (int unsigned bit_index = 0; bit_index < 8; bit_index++) begin
        state = state[0] ? ((state >> 1) ^ POLY) : (state >> 1);
      end
    end
    crc = ~state;
  end

endmodule
