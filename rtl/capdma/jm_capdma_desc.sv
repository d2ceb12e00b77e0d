// =============================================================================
// jm_capdma_desc.sv : descriptor beats, ring progress and interrupts
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_desc
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL,
    localparam int unsigned NR = CFG.num_rings
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration, a cycle behind the registers, and restart on enable
    /* verilator lint_off UNUSEDSIGNAL */  // read pointers and data bases unused
    input ring_cfg_t [NR-1:0] ring_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NR-1:0] ring_restart,

    // Descriptors from the copy engine, and data bursts as they are queued
    input logic        desc_valid,
    input desc_entry_t desc,
    input logic        burst_push,
    input ring_t       burst_ring,

    // Descriptor beat write address
    output logic                          desc_aw_valid,
    input  logic                          desc_aw_take,
    output logic         [AXI_ADDR_W-1:0] desc_aw_addr,
    output ring_t                         desc_aw_ring,
    output ring_offset_t                  desc_aw_end,
    output logic         [           2:0] desc_aw_count,

    // Descriptor beat data
    output logic                    desc_beat_valid,
    input  logic                    desc_beat_pop,
    output logic [  AXI_DATA_W-1:0] desc_beat_data,
    output logic [AXI_DATA_W/8-1:0] desc_beat_strb,

    // Writes retired in order
    input logic         retired_valid,
    input logic         retired_desc,
    input ring_t        retired_ring,
    input ring_offset_t retired_end,

    // Descriptor responses as they arrive
    input logic        delivered_valid,
    input ring_t       delivered_ring,
    input logic  [2:0] delivered_count,

    // Ring status
    output logic [NR-1:0] ring_bursts_busy,
    output logic [NR-1:0] ring_irq,
    input  logic [NR-1:0] ring_irq_clear
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned DESC_DEPTH = desc_depth(CFG.max_bursts);
  localparam int unsigned DESC_BYTES = 16;
  localparam int unsigned BEAT_BYTES_HOST = AXI_DATA_W / 8;
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;
  localparam int unsigned BUSY_W = 8;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
  } desc_beat_t;

  // ===========================================================================
  // Descriptor queues, one per ring
  // ===========================================================================

  logic         [NR-1:0] dq_in_ready;
  logic         [NR-1:0] dq_valid;
  logic         [NR-1:0] dq_pop;
  desc_entry_t  [NR-1:0] dq_head;
  logic         [NR-1:0] dq_ready;
  ring_offset_t [NR-1:0] durable_q;
  ring_offset_t [NR-1:0] desc_pos_q;

  for (genvar index = 0; index < NR; index++) begin : g_desc_queue
    jm_fifo #(
        .T    (desc_entry_t),
        .DEPTH(DESC_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (desc_valid && (32'(desc.ring) == index)),
        .in_ready (dq_in_ready[index]),
        .in_data  (desc),
        .out_valid(dq_valid[index]),
        .out_ready(dq_pop[index]),
        .out_data (dq_head[index]),
        .level    ()
    );

    // A descriptor waits for every block up to its record's end
    assign dq_ready[index] = dq_valid[index] && offset_reached(
        durable_q[index], dq_head[index].end_offset
    );
  end

  // ===========================================================================
  // Descriptor beat assembly
  // ===========================================================================

  typedef enum logic [1:0] {
    ASSEMBLE_IDLE,
    ASSEMBLE_GATHER,
    ASSEMBLE_EMIT
  } assemble_e;

  assemble_e                  assemble_q;
  ring_t                      assemble_ring_q;
  logic         [        2:0] assemble_count_q;
  ring_offset_t               assemble_group_q;
  ring_offset_t               assemble_end_q;
  desc_beat_t                 assemble_beat_q;
  logic         [     NR-1:0] assemble_select_q;
  logic         [     NR-1:0] pick_grant;
  logic                       pick_valid;
  logic         [RING_IW-1:0] pick_index;
  logic                       pick_take;
  logic                       gather_ready;
  logic                       gather_pop;
  // The ring field of the queued descriptor is not read
  /* verilator lint_off UNUSEDSIGNAL */
  desc_entry_t                gather_head;
  /* verilator lint_on UNUSEDSIGNAL */
  ring_offset_t               gather_pos;
  logic         [        1:0] gather_lane;
  descriptor_t                gather_desc;
  // Ring configurations are read in part
  /* verilator lint_off UNUSEDSIGNAL */
  ring_cfg_t                  assemble_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       desc_beat_in_ready;
  desc_beat_t                 desc_beat_head;
  logic         [       23:0] desc_mask;

  jm_rr_arb #(
      .N(NR)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (dq_ready),
      .advance    (pick_take),
      .grant      (pick_grant),
      .grant_valid(pick_valid),
      .grant_index(pick_index)
  );

  assign pick_take = (assemble_q == ASSEMBLE_IDLE) && pick_valid;

  // The ring being gathered is selected one-hot, from the arbiter's grant,
  // which keeps an index decode out of the queue pop and its level count.
  always_comb begin
    assemble_cfg = '0;
    gather_pos   = '0;
    gather_head  = '0;
    gather_ready = 1'b0;
    for (int unsigned index = 0; index < NR; index++) begin
      assemble_cfg |= assemble_select_q[index] ? ring_cfg[index] : '0;
      gather_pos |= assemble_select_q[index] ? desc_pos_q[index] : '0;
      gather_head |= assemble_select_q[index] ? dq_head[index] : '0;
      gather_ready |= assemble_select_q[index] && dq_ready[index];
    end
  end

  assign gather_lane = gather_pos[5:4];
  assign gather_pop   = (assemble_q == ASSEMBLE_GATHER) && gather_ready
      && ((assemble_count_q == '0) || (gather_lane != 2'd0));
  assign desc_mask = 24'((32'd1 << assemble_cfg.desc_size_log2) - 1);
  assign dq_pop = gather_pop ? assemble_select_q : '0;

  // The phase bit starts at one and flips on every pass through the area
  always_comb begin
    gather_desc.data_offset = gather_head.start & ((32'd1 << assemble_cfg.data_size_log2) - 1);
    gather_desc.record_length = gather_head.length;
    gather_desc.kind = gather_head.kind;
    gather_desc.phase = !gather_pos[assemble_cfg.desc_size_log2];
    gather_desc.reserved_a = '0;
    gather_desc.reserved_b = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assemble_q        <= ASSEMBLE_IDLE;
      assemble_ring_q   <= '0;
      assemble_select_q <= NR'(1);
      assemble_count_q  <= '0;
    end else begin
      case (assemble_q)
        ASSEMBLE_IDLE: begin
          if (pick_valid) begin
            assemble_q        <= ASSEMBLE_GATHER;
            assemble_ring_q   <= ring_t'(pick_index);
            assemble_select_q <= pick_grant;
            assemble_count_q  <= '0;
          end
        end
        ASSEMBLE_GATHER: begin
          if (gather_pop) begin
            assemble_count_q <= assemble_count_q + 1'b1;
            if (gather_lane == 2'd3) begin
              assemble_q <= ASSEMBLE_EMIT;
            end
          end else begin
            assemble_q <= (assemble_count_q == '0) ? ASSEMBLE_IDLE : ASSEMBLE_EMIT;
          end
        end
        default: begin
          if (desc_aw_take) begin
            assemble_q <= ASSEMBLE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      assemble_beat_q <= '0;
    end
    if (gather_pop) begin
      if (assemble_count_q == '0) begin
        assemble_group_q <= {gather_pos[31:6], 6'd0};
      end
      assemble_end_q <= gather_head.end_offset;
      assemble_beat_q.data[gather_lane*DESC_BYTES*8+:DESC_BYTES*8] <= gather_desc;
      assemble_beat_q.strb[gather_lane*DESC_BYTES+:DESC_BYTES] <= '1;
    end
  end

  jm_fifo #(
      .T    (desc_beat_t),
      .DEPTH(2)
  ) u_desc_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (desc_aw_take),
      .in_ready (desc_beat_in_ready),
      .in_data  (assemble_beat_q),
      .out_valid(desc_beat_valid),
      .out_ready(desc_beat_pop),
      .out_data (desc_beat_head),
      .level    ()
  );

  assign desc_beat_data = desc_beat_head.data;
  assign desc_beat_strb = desc_beat_head.strb;

  // ===========================================================================
  // Descriptor beat write address
  // ===========================================================================

  assign desc_aw_valid = (assemble_q == ASSEMBLE_EMIT) && desc_beat_in_ready;
  assign desc_aw_addr = (assemble_cfg.desc_base & ~AXI_ADDR_W'(desc_mask))
      | AXI_ADDR_W'(assemble_group_q & {8'd0, desc_mask});
  assign desc_aw_ring = assemble_ring_q;
  assign desc_aw_end = assemble_end_q;
  assign desc_aw_count = assemble_count_q;

  // ===========================================================================
  // Ring progress and interrupts
  // ===========================================================================

  logic  [NR-1:0][BUSY_W-1:0] busy_q;
  logic                       burst_push_q;
  ring_t                      burst_push_ring_q;

  // Bursts are counted a cycle after they are queued, and show as busy
  // meanwhile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_push_q <= 1'b0;
    end else begin
      burst_push_q <= burst_push;
    end
  end

  always_ff @(posedge clk) begin
    burst_push_ring_q <= burst_ring;
  end

  logic [NR-1:0][15:0] irq_delivered_q;
  logic [NR-1:0][31:0] irq_elapsed_q;
  logic [NR-1:0]       irq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q          <= '0;
      durable_q       <= '0;
      desc_pos_q      <= '0;
      irq_delivered_q <= '0;
      irq_elapsed_q   <= '0;
      irq_q           <= '0;
    end else begin
      for (int unsigned index = 0; index < NR; index++) begin
        logic [ 2:0] added;
        logic [16:0] delivered;
        logic        started;
        logic [32:0] elapsed;
        logic        count_reached;
        logic        added_reached;
        logic        timer_expired;

        busy_q[index] <= busy_q[index]
            + BUSY_W'(burst_push_q && (32'(burst_push_ring_q) == index))
                        - BUSY_W'(retired_valid && !retired_desc && (32'(retired_ring) == index));

        if (retired_valid && !retired_desc && (32'(retired_ring) == index)) begin
          durable_q[index] <= retired_end;
        end
        if (gather_pop && assemble_select_q[index]) begin
          desc_pos_q[index] <= desc_pos_q[index] + DESC_BYTES;
        end

        // Moderation counts from the last clear. Both outcomes of a clear
        // are formed first and the clear only picks one, because it is an
        // input of the unit and arrives late. Descriptors are counted at
        // their response and not at retirement, which can hold them behind
        // a data burst answered later.
        added = (delivered_valid && (32'(delivered_ring) == index)) ? delivered_count : '0;
        delivered = 17'(irq_delivered_q[index]) + 17'(added);
        started = (irq_delivered_q[index] != '0);
        elapsed = started ? 33'(irq_elapsed_q[index]) + 1'b1 : '0;

        // Pending bit
        count_reached = (ring_cfg[index].irq_count != '0)
            && (delivered >= 17'(ring_cfg[index].irq_count));
        added_reached = (ring_cfg[index].irq_count != '0)
            && (16'(added) >= ring_cfg[index].irq_count);
        timer_expired = (ring_cfg[index].irq_timer != '0) && started
            && (elapsed >= 33'(ring_cfg[index].irq_timer));
        if (ring_irq_clear[index]) begin
          irq_q[index] <= added_reached;
        end else if (count_reached || timer_expired) begin
          irq_q[index] <= 1'b1;
        end

        // Hold the count and the timer at their maximum. With moderation off
        // they run until the next clear, and a wrapped count would stop the timer.
        if (ring_irq_clear[index]) begin
          irq_delivered_q[index] <= 16'(added);
          irq_elapsed_q[index]   <= '0;
        end else begin
          irq_delivered_q[index] <= delivered[16] ? '1 : delivered[15:0];
          irq_elapsed_q[index]   <= elapsed[32] ? '1 : elapsed[31:0];
        end

        if (ring_restart[index]) begin
          durable_q[index]  <= '0;
          desc_pos_q[index] <= '0;
        end
      end
    end
  end

  for (genvar index = 0; index < NR; index++) begin : g_status
    assign ring_bursts_busy[index] = (busy_q[index] != '0)
        || (burst_push_q && (32'(burst_push_ring_q) == index));
  end

  assign ring_irq = irq_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  desc_queue_never_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_valid |-> dq_in_ready[desc.ring[RING_IW-1:0]])
  else $error("%m: descriptor queue of ring %0d full", desc.ring);

  desc_not_before_data :
  assert property (@(posedge clk) disable iff (!rst_n) gather_pop |-> ($signed(
      durable_q[assemble_ring_q[RING_IW-1:0]] - dq_head[assemble_ring_q[RING_IW-1:0]].end_offset
  ) >= 0))
  else $error("%m: descriptor before its data was acknowledged");

  select_matches_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      assemble_select_q == (NR'(1) << assemble_ring_q[RING_IW-1:0]))
  else $error("%m: one-hot ring select differs from the ring index");

  desc_beat_inside_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      desc_aw_take |-> (desc_aw_addr >= (assemble_cfg.desc_base & ~AXI_ADDR_W'(desc_mask)))
      && ((desc_aw_addr + AXI_ADDR_W'(BEAT_BYTES_HOST))
      <= ((assemble_cfg.desc_base & ~AXI_ADDR_W'(desc_mask)) + AXI_ADDR_W'(desc_mask) + 1'b1)))
  else $error("%m: descriptor write outside the ring area");

  desc_take_when_offered :
  assert property (@(posedge clk) disable iff (!rst_n) desc_aw_take |-> desc_aw_valid)
  else $error("%m: descriptor beat taken while none was offered");

  for (genvar index = 0; index < NR; index++) begin : g_irq_checks
    ring_irq_held_until_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        irq_q[index] && !ring_irq_clear[index] |=> irq_q[index])
    else $error("%m: ring interrupt fell without a clear");
  end
`endif

endmodule
