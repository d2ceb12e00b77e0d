// =============================================================================
// jm_csr_time.sv : block time counter, fixed-point increment
// =============================================================================

module jm_csr_time
  import jm_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic  [31:0] increment,
    input  logic         load,
    input  time_t        load_value,
    output time_t        block_time
);

  localparam int unsigned FRACTION_W = 24;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WHOLE_W = WORD_W - FRACTION_W;

  logic [FRACTION_W-1:0] fraction_q;
  logic                  fraction_carry_q;
  logic [    WORD_W-1:0] low_q;
  logic                  low_carry_q;
  logic [    WORD_W-1:0] high_q;
  logic [    WORD_W-1:0] high_next_q;
  logic [  FRACTION_W:0] fraction_sum;
  logic [      WORD_W:0] low_sum;

  // Carry pipeline
  // The 88-bit sum is cut into three stages so that no add is wider than 33
  // bits. The fraction carry reaches the nanoseconds one cycle late, which
  // keeps the count monotonic and its rate exact. The high word is kept both
  // as is and plus one, so a low-word carry only selects between them.
  assign fraction_sum = {1'b0, fraction_q} + {1'b0, increment[FRACTION_W-1:0]};
  assign low_sum = {1'b0, low_q} + {{(WORD_W - WHOLE_W + 1) {1'b0}}, increment[WORD_W-1:FRACTION_W]}
                 + {{WORD_W{1'b0}}, fraction_carry_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fraction_q       <= '0;
      fraction_carry_q <= 1'b0;
      low_q            <= '0;
      low_carry_q      <= 1'b0;
      high_q           <= '0;
      high_next_q      <= {{(WORD_W - 1) {1'b0}}, 1'b1};
    end else if (load) begin
      fraction_q       <= '0;
      fraction_carry_q <= 1'b0;
      low_q            <= load_value[WORD_W-1:0];
      low_carry_q      <= 1'b0;
      high_q           <= load_value[TIME_W-1:WORD_W];
      high_next_q      <= load_value[TIME_W-1:WORD_W] + 1'b1;
    end else begin
      fraction_q       <= fraction_sum[FRACTION_W-1:0];
      fraction_carry_q <= fraction_sum[FRACTION_W];
      low_q            <= low_sum[WORD_W-1:0];
      low_carry_q      <= low_sum[WORD_W];
      if (low_carry_q) begin
        high_q      <= high_next_q;
        high_next_q <= high_next_q + 1'b1;
      end
    end
  end

  assign block_time = {low_carry_q ? high_next_q : high_q, low_q};

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  high_next_follows :
  assert property (@(posedge clk) disable iff (!rst_n) high_next_q == high_q + 1'b1)
  else $error("%m: high word copy out of step");

  time_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      load
  ) |-> block_time >= $past(
      block_time
  ))
  else $error("%m: block time went back");
`endif

endmodule
