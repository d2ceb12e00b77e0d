// =============================================================================
// jm_flowctx_pick.sv : line and way candidates of the decide stage
// =============================================================================

module jm_flowctx_pick
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  int unsigned LINES       = 4,
    parameter  type         set_state_t = logic,
    parameter  type         fill_id_t   = logic,
    localparam int unsigned LINE_BITS   = $clog2(LINES)
) (
    // Assertions only, on the cycles with a lookup or a pass in stage C
    input logic clk,
    input logic rst_n,
    input logic check_lookup,
    input logic check_pass,

    // Forwarded set and the op deciding on it
    input set_state_t                 cur,
    input logic       [    LINES-1:0] line_hit,
    input bucket_t                    op_bucket,
    input fill_id_t                   op_fill,
    input logic       [LINE_BITS-1:0] victim_start,
    input logic                       scan_active,
    input bucket_t                    scan_bucket,

    // Returned bucket
    input flow_record_t [      1:0]      head_record,
    input logic         [LINES-1:0][1:0] fill_equal,
    input logic         [      1:0]      fill_expired,

    // Lookup candidates
    output logic [  LINES-1:0] line_fill_busy,
    output logic [LINE_BITS:0] hit_pick,
    output logic [LINE_BITS:0] free_pick,
    output logic [LINE_BITS:0] clean_pick,
    output logic [LINE_BITS:0] dirty_pick,
    output logic [LINE_BITS:0] share_pick,

    // Pass candidates
    output logic [    LINES-1:0]                pass_mask,
    output logic [LINE_BITS-1:0]                pass_line,
    output logic                                pass_found,
    output logic                                pass_more,
    output logic [          1:0]                way_held,
    output logic [          1:0][LINE_BITS-1:0] way_holder,
    output logic [          1:0]                way_match,
    output logic [          1:0]                way_empty,
    output logic [          1:0]                way_reclaim,
    output logic [    LINES-1:0]                bucket_pending
);

  typedef logic [LINE_BITS-1:0] way_index_t;

  // Lowest set bit at or after a rotating start
  function automatic logic [LINE_BITS:0] first_from(logic [LINES-1:0] mask, way_index_t start);
    logic       [LINE_BITS:0] found;
    way_index_t               index;
    found = '0;
    for (int step = LINES - 1; step >= 0; step--) begin
      index = start + way_index_t'(step);
      if (mask[index]) begin
        found = {1'b1, index};
      end
    end
    return found;
  endfunction

  // ===========================================================================
  // Rule 2
  // ===========================================================================

  // A line whose bucket has a fill outstanding is never removed
  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      line_fill_busy[way] = scan_active && (scan_bucket == cur[way].bucket);
      bucket_pending[way] = cur[way].pending && (cur[way].bucket == op_bucket);
      for (int other = 0; other < LINES; other++) begin
        if (cur[other].pending && (cur[other].bucket == cur[way].bucket)) begin
          line_fill_busy[way] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Lookup candidates
  // ===========================================================================

  logic [LINES-1:0] free_mask;
  logic [LINES-1:0] clean_mask;
  logic [LINES-1:0] dirty_mask;
  logic [LINES-1:0] share_mask;

  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      free_mask[way] = !cur[way].valid && !cur[way].pending && (cur[way].refs == '0);
      clean_mask[way] = cur[way].valid && !cur[way].pending && (cur[way].refs == '0)
                      && !line_fill_busy[way] && (!cur[way].dirty || cur[way].transient);
      dirty_mask[way] = cur[way].valid && !cur[way].pending && (cur[way].refs == '0)
                      && !line_fill_busy[way] && cur[way].dirty && !cur[way].transient;
      share_mask[way] = cur[way].pending && (cur[way].bucket == op_bucket);
    end
    hit_pick   = first_from(line_hit, '0);
    free_pick  = first_from(free_mask, victim_start);
    clean_pick = first_from(clean_mask, victim_start);
    dirty_pick = first_from(dirty_mask, victim_start);
    share_pick = first_from(share_mask, '0);
  end

  // ===========================================================================
  // Pass candidates
  // ===========================================================================

  // Pending lines resolve in arrival order, the line of rank 0 first

  logic [  LINES-1:0] pass_first;
  logic [LINE_BITS:0] pass_pick;
  logic [        1:0] way_claimed;

  always_comb begin
    for (int way = 0; way < LINES; way++) begin
      pass_mask[way] = cur[way].pending && (cur[way].fill == op_fill)
                     && (cur[way].bucket == op_bucket);
      pass_first[way] = pass_mask[way] && (cur[way].rank == '0);
    end
    pass_pick  = first_from((pass_first != '0) ? pass_first : pass_mask, '0);
    pass_found = pass_pick[LINE_BITS];
    pass_line  = pass_pick[LINE_BITS-1:0];
    pass_more  = |(pass_mask & ~(LINES'(1) << pass_line));
    for (int record = 0; record < 2; record++) begin
      way_held[record]    = 1'b0;
      way_holder[record]  = '0;
      way_claimed[record] = 1'b0;
      for (int way = 0; way < LINES; way++) begin
        if (cur[way].valid && !cur[way].transient && (cur[way].bucket == op_bucket)
            && (cur[way].way == record[0])) begin
          way_held[record]   = 1'b1;
          way_holder[record] = way_index_t'(way);
        end
        if (pass_mask[way] && (way_index_t'(way) != pass_line) && fill_equal[way][record]) begin
          way_claimed[record] = 1'b1;
        end
      end
      way_match[record] = head_record[record].valid && fill_equal[pass_line][record]
                        && !way_held[record];
      way_empty[record] = !way_held[record] && !head_record[record].valid;
      way_reclaim[record] = !way_held[record] && head_record[record].valid
                          && fill_expired[record] && !way_claimed[record];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  hit_pick_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_lookup && hit_pick[LINE_BITS] |-> line_hit[hit_pick[LINE_BITS-1:0]])
  else $error("%m: hit pick outside the hit lines");

  victim_picks_in_masks :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_lookup |-> (!free_pick[LINE_BITS] || free_mask[free_pick[LINE_BITS-1:0]])
                   && (!clean_pick[LINE_BITS] || clean_mask[clean_pick[LINE_BITS-1:0]])
                   && (!dirty_pick[LINE_BITS] || dirty_mask[dirty_pick[LINE_BITS-1:0]])
                   && (!share_pick[LINE_BITS] || share_mask[share_pick[LINE_BITS-1:0]]))
  else $error("%m: victim or share pick outside its candidates");

  pass_pick_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_pass |-> (pass_found == (pass_mask != '0))
                             && (!pass_found || pass_mask[pass_line]))
  else $error("%m: pass pick outside the pending lines of the fill");
`endif

endmodule
