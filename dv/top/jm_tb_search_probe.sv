// =============================================================================
// jm_tb_search_probe.sv : search-to-search times at the program store pins
// =============================================================================

module jm_tb_search_probe
  import jm_pkg::*;
  import jm_tb_pkg::*;
#(
    parameter int unsigned ENGINES = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic        [ENGINES-1:0]  search_valid,
    input search_key_t [ENGINES-1:0]  search_key,
    input thread_t     [ENGINES-1:0]  search_tag,
    input logic                       search_hold,
    input logic        [ENGINES-1:0]  result_valid,
    input thread_t     [ENGINES-1:0]  result_tag,
    input logic        [ENGINES-1:0]  result_hit,
    input action_t     [ENGINES-1:0]  result_action
);
  localparam int unsigned THREADS = ENGINES * 16;

  longint unsigned cycle;
  longint unsigned issued_at [THREADS];
  bit              in_packet [THREADS];
  bit              far_result[THREADS];

  // A search continues its packet unless the previous result missed or
  // finished. A budget end is not seen here, so budgets stay off while the
  // probe is read.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int t = 0; t < THREADS; t++) in_packet[t] <= 1'b0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        automatic int thread = e * 16 + int'(search_tag[e]);
        if (search_valid[e] && !search_hold) begin
          if (in_packet[thread]) jm_search_stats::add(far_result[thread], cycle - issued_at[thread]);
          issued_at[thread] <= cycle;
        end
      end
      for (int e = 0; e < ENGINES; e++) begin
        automatic int thread = e * 16 + int'(result_tag[e]);
        if (result_valid[e]) begin
          in_packet[thread] <= result_hit[e] && result_action[e].opcode != OP_FINISH;
          far_result[thread] <= result_action[e].seek_op == SEEK_ABSOLUTE &&
                                result_action[e].seek_amount >= OFFSET_W'(jm_search_stats::far_from);
        end
      end
    end
  end
endmodule
