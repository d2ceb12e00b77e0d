// =============================================================================
// jm_bank_search_shadow.sv : searches of an engine's threads in flight
// =============================================================================

module jm_bank_search_shadow
  import jm_pkg::*;
#(
    parameter int unsigned THREADS = 4
) (
    input logic clk,
    input logic rst_n,

    // Search port of one engine
    input logic    search_valid,
    input thread_t search_tag,
    input bank_t   search_bank,
    input logic    search_hold,
    input logic    result_valid,
    input thread_t result_tag,

    // Per thread, a search sent and its result not yet back, and its bank
    output logic  [THREADS-1:0] in_flight,
    output bank_t [THREADS-1:0] flight_bank,

    // Results come back only for searches in flight
    output logic result_known
);

  logic  [THREADS-1:0] in_flight_q;
  bank_t [THREADS-1:0] flight_bank_q;
  logic                sent;

  // Sent only while the hold is low
  assign sent = search_valid && !search_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight_q <= '0;
    end else begin
      for (int unsigned thread = 0; thread < THREADS; thread++) begin
        if (sent && (search_tag == thread_t'(thread))) begin
          in_flight_q[thread] <= 1'b1;
        end else if (result_valid && (result_tag == thread_t'(thread))) begin
          in_flight_q[thread] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < THREADS; thread++) begin
      if (sent && (search_tag == thread_t'(thread))) begin
        flight_bank_q[thread] <= search_bank;
      end
    end
  end

  assign in_flight    = in_flight_q;
  assign flight_bank  = flight_bank_q;
  assign result_known = !result_valid || ((32'(result_tag) < THREADS) && in_flight_q[result_tag]);

endmodule
