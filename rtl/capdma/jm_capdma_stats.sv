// =============================================================================
// jm_capdma_stats.sv : ring counters and unknown-ring count
// =============================================================================

module jm_capdma_stats
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG   = JM_CFG_FULL,
    localparam int unsigned NR    = CFG.num_rings,
    localparam int unsigned NE    = CFG.num_engines,
    localparam int unsigned LANES = ADMIT_LANES
) (
    input logic clk,
    input logic rst_n,

    // Admission decisions
    input logic  [LANES-1:0] decided,
    input logic  [LANES-1:0] decided_admit,
    input logic  [LANES-1:0] decided_full,
    input logic  [LANES-1:0] decided_overload,
    input logic  [LANES-1:0] decided_disabled,
    input ring_t [LANES-1:0] decided_ring,

    // Records lost at the inputs and their rings
    input logic  [NE-1:0] event_lost,
    input logic           flow_end_lost,
    input ring_t          event_ring,
    input ring_t          flow_end_ring,

    // Rings that admit records
    input logic [NR-1:0] ring_running,

    // Counts of the cycle
    output ring_stats_t [NR-1:0] stats,
    output stat_count_t          ring_unknown
);

  // ===========================================================================
  // Counts
  // ===========================================================================

  // Lanes of one cycle, lost event records and a lost flow-end record can
  // meet on one ring, so each field carries the count of the cycle.
  // Records for a ring past the configured count only occur below the full
  // size, whose ring field reaches every ring.
  stat_count_t unknown_count;

  always_comb begin
    unknown_count = '0;
    for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
      if (decided[lane_index] && (32'(decided_ring[lane_index]) >= NR)) begin
        unknown_count = unknown_count + 1'b1;
      end
    end
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (event_lost[engine] && (32'(event_ring) >= NR)) begin
        unknown_count = unknown_count + 1'b1;
      end
    end
    if (flow_end_lost && (32'(flow_end_ring) >= NR)) begin
      unknown_count = unknown_count + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats        <= '0;
      ring_unknown <= '0;
    end else begin
      ring_unknown <= unknown_count;
      for (int unsigned index = 0; index < NR; index++) begin
        ring_stats_t add;
        add = '0;
        for (int unsigned lane_index = 0; lane_index < LANES; lane_index++) begin
          if (decided[lane_index] && (32'(decided_ring[lane_index]) == index)) begin
            add.record    = add.record + stat_count_t'(decided_admit[lane_index]);
            add.ring_full = add.ring_full + stat_count_t'(decided_full[lane_index]);
            add.overload  = add.overload + stat_count_t'(decided_overload[lane_index]);
            add.disabled  = add.disabled + stat_count_t'(decided_disabled[lane_index]);
          end
        end

        // A record lost at its input is counted as admission would count
        // it, and admission tests the ring's enable before its room.
        for (int unsigned engine = 0; engine < NE; engine++) begin
          if (event_lost[engine] && (32'(event_ring) == index)) begin
            if (ring_running[index]) begin
              add.overload = add.overload + 1'b1;
            end else begin
              add.disabled = add.disabled + 1'b1;
            end
          end
        end
        if (flow_end_lost && (32'(flow_end_ring) == index)) begin
          if (ring_running[index]) begin
            add.overload = add.overload + 1'b1;
          end else begin
            add.disabled = add.disabled + 1'b1;
          end
        end
        stats[index] <= add;
      end
    end
  end

endmodule
