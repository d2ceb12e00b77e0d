// =============================================================================
// jm_cover_flowctx.sv : fill sharing and ordering rules of one slice
// =============================================================================

// Decide stage of a slice
module jm_cover_flowctx_decide
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     stat_hit,
    input logic     stat_miss,
    input logic     stat_insert_fail,
    input logic     hit_pending,
    input logic     fill_alloc,
    input logic     lookup_fail,
    input logic     decide_valid,
    input op_kind_e decide_kind,
    input logic     rule_two_held
);

  // A lookup that finds its flow on a pending line waits on that line's fill,
  // and a miss on a new line that allocates no fill shares its bucket's fill. Rule 2 is counted
  // when a decision sees a line that a fill in flight keeps in the cache.
  covergroup cg_flowctx_decide with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins merged_flow    = {0};
      bins merged_bucket  = {1};
      bins insert_fail    = {2};
      bins set_full       = {3};
      bins rule_two_lookup = {4};
      bins rule_two_scan  = {5};
      bins rule_two_flush = {6};
    }
  endgroup

  cg_flowctx_decide decide_cov = new();

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (stat_miss && hit_pending) decide_cov.sample(0);
      if (stat_miss && !fill_alloc && !hit_pending) decide_cov.sample(1);
      if (stat_insert_fail) decide_cov.sample(2);
      if (lookup_fail) decide_cov.sample(3);
      if (decide_valid && rule_two_held) begin
        case (decide_kind)
          OP_LOOKUP:       decide_cov.sample(4);
          OP_PASS, OP_AGE: decide_cov.sample(5);
          OP_FLUSH:        decide_cov.sample(6);
          default: ;
        endcase
      end
    end
  end

endmodule

// Fill entries and write tracker of a slice
module jm_cover_flowctx_fill
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  int unsigned WRITES = 16,
    localparam int unsigned WID_W  = (WRITES > 1) ? $clog2(WRITES) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             alloc_valid,
    input bucket_t          alloc_bucket,
    input logic             write_alloc_valid,
    input bucket_t          write_alloc_bucket,
    input logic [WID_W-1:0] write_alloc_id,
    input logic             write_done_valid,
    input logic [WID_W-1:0] write_done_id
);

  logic    [WRITES-1:0] write_busy_q;
  bucket_t [WRITES-1:0] write_bucket_q;

  // Rule 1 holds a new fill while a write to its bucket awaits its response
  covergroup cg_flowctx_rule_one with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins fill_free = {0};
      bins fill_held = {1};
    }
  endgroup

  cg_flowctx_rule_one rule_one = new();

  always_ff @(posedge clk) begin
    logic held;
    if (!rst_n) begin
      write_busy_q <= '0;
    end else begin
      if (alloc_valid) begin
        held = 1'b0;
        for (int unsigned entry = 0; entry < WRITES; entry++) begin
          if (write_busy_q[entry] && (write_bucket_q[entry] == alloc_bucket)) held = 1'b1;
        end
        rule_one.sample(held ? 1 : 0);
      end
      if (write_done_valid) write_busy_q[write_done_id] <= 1'b0;
      if (write_alloc_valid) begin
        write_busy_q[write_alloc_id]   <= 1'b1;
        write_bucket_q[write_alloc_id] <= write_alloc_bucket;
      end
    end
  end

endmodule
