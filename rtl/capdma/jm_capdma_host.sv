// =============================================================================
// jm_capdma_host.sv : host write bursts and in-order retirement
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_host
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL,
    localparam int unsigned NR = CFG.num_rings,
    localparam int unsigned STAGE_AW = $clog2(CFG.staging_blocks * BEATS_PER_BLOCK)
) (
    input logic clk,
    input logic rst_n,

    // Ring configuration and restart on enable
    input ring_cfg_t [NR-1:0] ring_cfg,
    input logic      [NR-1:0] ring_restart,

    // Requests from the copy engine
    input  logic         burst_valid,
    output logic         burst_ready,
    input  block_burst_t burst,
    input  logic         desc_valid,
    input  desc_entry_t  desc,

    // Staging reads
    output logic                  staging_read,
    output logic [  STAGE_AW-1:0] staging_read_addr,
    input  logic [AXI_DATA_W-1:0] staging_rdata,

    // Completion
    output logic               block_retire_valid,
    output block_id_t          block_retire,
    output logic               desc_retire_valid,
    output ring_t              desc_retire_ring,
    output logic      [   2:0] desc_retire_count,
    output logic      [NR-1:0] ring_bursts_busy,
    output logic      [NR-1:0] ring_irq,
    input  logic      [NR-1:0] ring_irq_clear,
    output logic               bus_error,

    // Host AXI4 master, writes only
    output logic [   HOST_ID_W-1:0] m_host_awid,
    output logic [  AXI_ADDR_W-1:0] m_host_awaddr,
    output logic [             7:0] m_host_awlen,
    output logic [             2:0] m_host_awsize,
    output logic [             1:0] m_host_awburst,
    output logic                    m_host_awvalid,
    input  logic                    m_host_awready,
    output logic [  AXI_DATA_W-1:0] m_host_wdata,
    output logic [AXI_DATA_W/8-1:0] m_host_wstrb,
    output logic                    m_host_wlast,
    output logic                    m_host_wvalid,
    input  logic                    m_host_wready,
    input  logic [   HOST_ID_W-1:0] m_host_bid,
    input  logic [             1:0] m_host_bresp,
    input  logic                    m_host_bvalid,
    output logic                    m_host_bready
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned MB = CFG.max_bursts;
  localparam int unsigned SLOT_W = (MB > 1) ? $clog2(MB) : 1;
  localparam int unsigned SLOT_COUNT_W = $clog2(MB + 1);
  localparam int unsigned BURST_DEPTH = 4;
  localparam int unsigned WOUT_DEPTH = 4;
  localparam int unsigned WJOB_DEPTH = 4;
  localparam int unsigned DATA_AHEAD = 2;
  localparam int unsigned DATA_AHEAD_W = $clog2(DATA_AHEAD + 1);
  localparam int unsigned WOUT_LEVEL_W = $clog2(WOUT_DEPTH + 1);
  localparam int unsigned RING_IW = (NR > 1) ? $clog2(NR) : 1;

  typedef struct packed {
    logic         is_desc;
    ring_t        ring;
    block_id_t    block;
    ring_offset_t end_offset;
    logic [2:0]   count;
  } slot_t;

  typedef struct packed {
    logic                   is_desc;
    block_id_t              block;
    logic [SLOT_UNIT_W-1:0] first_unit;
    logic [FILL_W-1:0]      end_unit;
  } wjob_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]   data;
    logic [AXI_DATA_W/8-1:0] strb;
    logic                    last;
  } wbeat_t;

  typedef struct packed {
    logic [HOST_ID_W-1:0]  id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
  } aw_t;

  // ===========================================================================
  // Ring configuration copy
  // ===========================================================================

  // Bases and sizes only change while a ring is idle, and the interrupt
  // settings may take effect a cycle late, so all are read from a register.
  ring_cfg_t [NR-1:0] cfg_q;

  always_ff @(posedge clk) begin
    cfg_q <= ring_cfg;
  end

  // ===========================================================================
  // Data burst queue
  // ===========================================================================

  logic         burst_head_valid;
  logic         burst_head_pop;
  block_burst_t burst_head;

  jm_fifo #(
      .T    (block_burst_t),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_valid),
      .in_ready (burst_ready),
      .in_data  (burst),
      .out_valid(burst_head_valid),
      .out_ready(burst_head_pop),
      .out_data (burst_head),
      .level    ()
  );

  // ===========================================================================
  // Descriptors and ring progress
  // ===========================================================================

  logic                            desc_aw_valid;
  logic                            desc_aw_take;
  logic         [  AXI_ADDR_W-1:0] desc_aw_addr;
  ring_t                           desc_aw_ring;
  ring_offset_t                    desc_aw_end;
  logic         [             2:0] desc_aw_count;
  logic                            desc_beat_valid;
  logic                            desc_beat_pop;
  logic         [  AXI_DATA_W-1:0] desc_beat_data;
  logic         [AXI_DATA_W/8-1:0] desc_beat_strb;
  logic                            retired_q;
  slot_t                           retired_entry_q;
  logic                            response_q;
  logic         [      SLOT_W-1:0] response_slot_q;
  logic                            response_desc;
  ring_t                           response_ring;
  logic         [             2:0] response_count;

  jm_capdma_desc #(
      .CFG(CFG)
  ) u_desc (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_cfg        (cfg_q),
      .ring_restart    (ring_restart),
      .desc_valid      (desc_valid),
      .desc            (desc),
      .burst_push      (burst_valid && burst_ready),
      .burst_ring      (burst.ring),
      .desc_aw_valid   (desc_aw_valid),
      .desc_aw_take    (desc_aw_take),
      .desc_aw_addr    (desc_aw_addr),
      .desc_aw_ring    (desc_aw_ring),
      .desc_aw_end     (desc_aw_end),
      .desc_aw_count   (desc_aw_count),
      .desc_beat_valid (desc_beat_valid),
      .desc_beat_pop   (desc_beat_pop),
      .desc_beat_data  (desc_beat_data),
      .desc_beat_strb  (desc_beat_strb),
      .retired_valid   (retired_q),
      .retired_desc    (retired_entry_q.is_desc),
      .retired_ring    (retired_entry_q.ring),
      .retired_end     (retired_entry_q.end_offset),
      .delivered_valid (response_q && response_desc),
      .delivered_ring  (response_ring),
      .delivered_count (response_count),
      .ring_bursts_busy(ring_bursts_busy),
      .ring_irq        (ring_irq),
      .ring_irq_clear  (ring_irq_clear)
  );

  // ===========================================================================
  // Write address issue
  // ===========================================================================

  logic      [      SLOT_W-1:0] issue_slot_q;
  logic      [      SLOT_W-1:0] retire_slot_q;
  logic      [SLOT_COUNT_W-1:0] slots_used_q;
  slot_t                        slot_q          [MB];
  logic      [          MB-1:0] done_q;
  logic                         aw_in_valid;
  logic                         aw_in_ready;
  aw_t                          aw_in;
  aw_t                          aw_out;
  logic                         issue;
  logic                         issue_desc;
  slot_t                        issue_entry;
  wjob_t                        issue_job;
  logic                         wjob_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  ring_cfg_t                    burst_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [             5:0] first_beat;
  logic      [             5:0] last_beat;
  logic      [  AXI_ADDR_W-1:0] burst_area_mask;

  assign burst_cfg = cfg_q[burst_head.ring[RING_IW-1:0]];
  assign first_beat = 6'(burst_head.first_unit >> 1);
  assign last_beat = 6'((burst_head.end_unit - 1'b1) >> 1);
  assign burst_area_mask = (AXI_ADDR_W'(1) << burst_cfg.data_size_log2) - 1'b1;

  // Descriptor beats go first, they hold back the host's view of the ring.
  // Data bursts are issued at most two ahead of the W channel, so that a
  // descriptor released by a response waits for two bursts at most.
  logic [DATA_AHEAD_W-1:0] data_jobs_q;
  logic                    data_room;

  assign data_room = 32'(data_jobs_q) < DATA_AHEAD;
  assign issue_desc = desc_aw_valid;
  assign aw_in_valid = (desc_aw_valid || (burst_head_valid && data_room))
      && (32'(slots_used_q) < MB) && wjob_in_ready;
  assign issue = aw_in_valid && aw_in_ready;
  assign desc_aw_take = issue && issue_desc;
  assign burst_head_pop = issue && !issue_desc;

  always_comb begin
    aw_in.id = HOST_ID_W'(issue_slot_q);
    if (issue_desc) begin
      aw_in.addr = desc_aw_addr;
      aw_in.len = '0;
      issue_entry = '{
          is_desc: 1'b1,
          ring: desc_aw_ring,
          block: '0,
          end_offset: desc_aw_end,
          count: desc_aw_count
      };
      issue_job = '{is_desc: 1'b1, block: '0, first_unit: '0, end_unit: '0};
    end else begin
      aw_in.addr = (burst_cfg.data_base & ~burst_area_mask)
          | ((AXI_ADDR_W'(burst_head.region_start) & burst_area_mask)
          | AXI_ADDR_W'({first_beat, 6'd0}));
      aw_in.len = 8'(last_beat - first_beat);
      issue_entry = '{
          is_desc: 1'b0,
          ring: burst_head.ring,
          block: burst_head.block,
          end_offset: burst_head.end_offset,
          count: '0
      };
      issue_job = '{
          is_desc: 1'b0,
          block: burst_head.block,
          first_unit: burst_head.first_unit,
          end_unit: burst_head.end_unit
      };
    end
  end

  jm_reg_slice #(
      .T(aw_t)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_in_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(m_host_awvalid),
      .out_ready(m_host_awready),
      .out_data (aw_out)
  );

  assign m_host_awid    = aw_out.id;
  assign m_host_awaddr  = aw_out.addr;
  assign m_host_awlen   = aw_out.len;
  assign m_host_awsize  = 3'd6;
  assign m_host_awburst = 2'b01;

  // ===========================================================================
  // Write data
  // ===========================================================================

  logic                      wjob_valid;
  logic                      wjob_pop;
  wjob_t                     wjob;
  logic   [             5:0] wbeat_q;
  logic                      wbeat_started_q;
  logic   [             5:0] wjob_first_beat;
  logic   [             5:0] wjob_last_beat;
  logic   [             5:0] wbeat;
  logic                      wstep;
  logic                      wstage_valid_q;
  logic                      wstage_staging_q;
  logic   [AXI_DATA_W/8-1:0] wstage_strb_q;
  logic                      wstage_last_q;
  logic   [  AXI_DATA_W-1:0] wstage_desc_q;
  logic                      wout_in_ready;
  logic   [WOUT_LEVEL_W-1:0] wout_level;
  wbeat_t                    wout_in;
  wbeat_t                    wout_head;
  logic   [             6:0] unit_low;
  logic   [AXI_DATA_W/8-1:0] wstrb;

  jm_fifo #(
      .T    (wjob_t),
      .DEPTH(WJOB_DEPTH)
  ) u_wjobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue),
      .in_ready (wjob_in_ready),
      .in_data  (issue_job),
      .out_valid(wjob_valid),
      .out_ready(wjob_pop),
      .out_data (wjob),
      .level    ()
  );

  assign wjob_first_beat = 6'(wjob.first_unit >> 1);
  assign wjob_last_beat = 6'((wjob.end_unit - 1'b1) >> 1);
  assign wbeat = wbeat_started_q ? wbeat_q : wjob_first_beat;
  assign unit_low = {wbeat, 1'b0};

  // A beat is issued only when the output queue has room for it
  assign wstep = wjob_valid && ((32'(wout_level) + 32'(wstage_valid_q)) < WOUT_DEPTH)
      && (!wjob.is_desc || desc_beat_valid);
  assign wjob_pop = wstep && (wjob.is_desc || (wbeat == wjob_last_beat));
  assign desc_beat_pop = wstep && wjob.is_desc;

  assign staging_read = wstep && !wjob.is_desc;
  assign staging_read_addr = STAGE_AW'({wjob.block, wbeat});

  // Strobes cover the units [first_unit, end_unit) of the block
  always_comb begin
    for (int unsigned half = 0; half < 2; half++) begin
      wstrb[half*UNIT_BYTES+:UNIT_BYTES] =
          ((FILL_W'(unit_low) + FILL_W'(half)) >= FILL_W'(wjob.first_unit))
          && ((FILL_W'(unit_low) + FILL_W'(half)) < wjob.end_unit) ? '1 : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbeat_started_q <= 1'b0;
      wstage_valid_q  <= 1'b0;
      data_jobs_q     <= '0;
    end else begin
      data_jobs_q <= data_jobs_q + DATA_AHEAD_W'(issue && !issue_desc)
          - DATA_AHEAD_W'(wjob_pop && !wjob.is_desc);
      if (wstep) begin
        wbeat_started_q <= !wjob_pop;
      end
      wstage_valid_q <= wstep;
    end
  end

  always_ff @(posedge clk) begin
    if (wstep) begin
      wbeat_q <= wbeat + 1'b1;
    end
  end

  // The stage loads in every cycle and is read only behind wstage_valid_q.
  // An enable would put the job queue's read select on 600 flops.
  always_ff @(posedge clk) begin
    wstage_staging_q <= !wjob.is_desc;
    wstage_strb_q    <= wjob.is_desc ? desc_beat_strb : wstrb;
    wstage_last_q    <= wjob_pop;
    wstage_desc_q    <= desc_beat_data;
  end

  assign wout_in = '{
          data: wstage_staging_q ? staging_rdata : wstage_desc_q,
          strb: wstage_strb_q,
          last: wstage_last_q
      };

  jm_fifo #(
      .T    (wbeat_t),
      .DEPTH(WOUT_DEPTH)
  ) u_wout (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wstage_valid_q),
      .in_ready (wout_in_ready),
      .in_data  (wout_in),
      .out_valid(m_host_wvalid),
      .out_ready(m_host_wready),
      .out_data (wout_head),
      .level    (wout_level)
  );

  // The queue entries have no reset, so WLAST is held low without WVALID to
  // keep it known in reset and until the first beat
  assign m_host_wdata = wout_head.data;
  assign m_host_wstrb = wout_head.strb;
  assign m_host_wlast = m_host_wvalid && wout_head.last;

  // ===========================================================================
  // Write responses and in-order retirement
  // ===========================================================================

  logic  retire;
  slot_t retire_entry;
  logic  running_q;
  logic  response_taken;

  // Responses are taken from the first cycle after reset, never during it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign m_host_bready  = running_q;
  assign response_taken = m_host_bvalid && running_q;
  assign retire         = (slots_used_q != '0) && done_q[retire_slot_q];
  assign retire_entry   = slot_q[retire_slot_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q  <= '0;
      retire_slot_q <= '0;
      slots_used_q  <= '0;
      done_q        <= '0;
      bus_error     <= 1'b0;
    end else begin
      if (issue) begin
        issue_slot_q <= (32'(issue_slot_q) == MB - 1) ? '0 : issue_slot_q + 1'b1;
      end
      if (retire) begin
        retire_slot_q         <= (32'(retire_slot_q) == MB - 1) ? '0 : retire_slot_q + 1'b1;
        done_q[retire_slot_q] <= 1'b0;
      end
      if (response_taken) begin
        done_q[SLOT_W'(m_host_bid)] <= 1'b1;
      end
      slots_used_q <= slots_used_q + SLOT_COUNT_W'(issue) - SLOT_COUNT_W'(retire);
      bus_error    <= response_taken && ((m_host_bresp == 2'b10) || (m_host_bresp == 2'b11));
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_q[issue_slot_q] <= issue_entry;
    end
  end

  // A response is looked up in its slot from a register. The slot is read
  // before it can retire and be issued again.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      response_q <= 1'b0;
    end else begin
      response_q <= response_taken;
    end
  end

  always_ff @(posedge clk) begin
    response_slot_q <= SLOT_W'(m_host_bid);
  end

  assign response_desc  = slot_q[response_slot_q].is_desc;
  assign response_ring  = slot_q[response_slot_q].ring;
  assign response_count = slot_q[response_slot_q].count;

  // Retired writes take effect from a register, a cycle after their slot
  // frees, which keeps the slot array select off the ring updates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retired_q <= 1'b0;
    end else begin
      retired_q <= retire;
    end
  end

  always_ff @(posedge clk) begin
    retired_entry_q <= retire_entry;
  end

  assign block_retire_valid = retired_q && !retired_entry_q.is_desc;
  assign block_retire       = retired_entry_q.block;
  assign desc_retire_valid  = retired_q && retired_entry_q.is_desc;
  assign desc_retire_ring   = retired_entry_q.ring;
  assign desc_retire_count  = retired_entry_q.count;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (MB <= (1 << HOST_ID_W))
    else $fatal(1, "%m: %0d bursts exceed the AXI ID width", MB);
  end

  response_for_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_bvalid |-> !done_q[SLOT_W'(m_host_bid)]
      && (((SLOT_COUNT_W'(SLOT_W'(m_host_bid) - retire_slot_q) & SLOT_COUNT_W'(MB - 1))
      < slots_used_q) || (MB == 1)))
  else $error("%m: write response for an idle ID %0d", m_host_bid);

  // A descriptor response is counted for the ring interrupts in the next
  // cycle, from its slot before the slot can be issued again
  slot_t response_check_q;

  always_ff @(posedge clk) begin
    response_check_q <= slot_q[SLOT_W'(m_host_bid)];
  end

  desc_response_counted_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      response_taken && slot_q[SLOT_W'(m_host_bid)].is_desc |=> response_q && response_desc
      && (slot_q[response_slot_q] == response_check_q))
  else $error("%m: descriptor response not counted in the next cycle");

  bid_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_host_bvalid |-> (32'(m_host_bid) < MB))
  else $error("%m: write response ID out of range");

  slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slots_used_q) <= MB)
  else $error("%m: more bursts than slots");

  data_ahead_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(data_jobs_q) <= DATA_AHEAD)
  else $error("%m: more data bursts ahead of the W channel than allowed");

  wdata_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) wstage_valid_q |-> wout_in_ready)
  else $error("%m: write data queue overflow");

  data_burst_inside_area :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !issue_desc |-> (aw_in.addr >= (burst_cfg.data_base & ~burst_area_mask))
      && ((aw_in.addr + ((AXI_ADDR_W'(aw_in.len) + 1) << 6))
      <= ((burst_cfg.data_base & ~burst_area_mask) + burst_area_mask + 1'b1)))
  else $error("%m: data burst outside the ring area");

  aw_within_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_awvalid |-> ((32'(m_host_awaddr[11:0]) + ((32'(m_host_awlen) + 1) << 6)) <= 32'h1000))
  else $error("%m: burst crosses a 4 KB boundary");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_awvalid && !m_host_awready |=> m_host_awvalid && $stable(
      m_host_awaddr
  ))
  else $error("%m: write address changed before it was taken");

  w_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_host_wvalid && !m_host_wready |=> m_host_wvalid && $stable(
      m_host_wdata
  ) && $stable(
      m_host_wstrb
  ) && $stable(
      m_host_wlast
  ))
  else $error("%m: write data changed before it was taken");
`endif

endmodule
