// =============================================================================
// jm_cover_top.sv : cover points on the unit ports of jm_top
// =============================================================================

module jm_cover_top
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned NP  = CFG.num_ports,
    localparam int unsigned NE  = CFG.num_engines,
    localparam int unsigned NS  = CFG.num_slices,
    localparam int unsigned NR  = CFG.num_rings,
    localparam int unsigned NT  = CFG.num_engines * CFG.threads_per_engine
) (
    input logic clk,
    input logic rst_n,
    input logic block_rst_n,

    // Ingress
    input logic [NP-1:0] s_axis_tvalid,
    input logic [NP-1:0] s_axis_tready,
    input logic [NP-1:0] s_axis_tlast,

    // Statistics events
    input port_stats_t   [NP-1:0] port_stats,
    input engine_stats_t [NE-1:0] engine_stats,
    input slice_stats_t  [NS-1:0] slice_stats,
    input ring_stats_t   [NR-1:0] ring_stats,
    input misc_stats_t            misc_stats,

    // Search results
    input logic    [NE-1:0] result_valid,
    input logic    [NE-1:0] result_hit,
    input action_t [NE-1:0] result_action,

    // Verdicts and error verdicts
    input logic         [NE-1:0] verdict_valid,
    input logic         [NE-1:0] verdict_ready,
    input verdict_msg_t [NE-1:0] verdict,
    input logic                  error_valid,
    input logic                  error_ready,
    input verdict_msg_t          error,

    // Flow-end records
    input logic             flow_end_valid,
    input logic             flow_end_ready,
    input flow_end_record_t flow_end,

    // Program store updates
    input logic          update_valid,
    input logic          update_ready,
    input logic          barrier_request,
    input logic [NT-1:0] thread_busy,

    // Rings
    input ring_cfg_t    [NR-1:0] ring_cfg,
    input ring_status_t [NR-1:0] ring_status,

    // Flow memory reads
    input logic                m_mem_arvalid,
    input logic                m_mem_arready,
    input logic [MEM_ID_W-1:0] m_mem_arid,
    input logic                m_mem_rvalid,
    input logic                m_mem_rready,
    input logic                m_mem_rlast,
    input logic [MEM_ID_W-1:0] m_mem_rid
);

  // ===========================================================================
  // Drop and error reasons
  // ===========================================================================

  covergroup cg_top_port_event with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins accepted = {0};
      bins runt     = {1};
      bins giant    = {2};
      bins bad_fcs  = {3};
      bins no_cell  = {4};
      bins no_id    = {5};
      bins disabled = {6};
      bins resync   = {7};
    }
  endgroup

  covergroup cg_top_engine_event with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins finished        = {0};
      bins kept            = {1};
      bins dropped         = {2};
      bins default_verdict = {3};
      bins no_match        = {4};
      bins budget          = {5};
      bins stack_error     = {6};
      bins event_record    = {7};
    }
  endgroup

  covergroup cg_top_slice_event with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins hit             = {0};
      bins miss            = {1};
      bins insert_fail     = {2};
      bins flow_end        = {3};
      bins expired         = {4};
      bins fill_error      = {5};
      bins writeback_error = {6};
      bins stall           = {7};
    }
  endgroup

  covergroup cg_top_misc_event with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins flow_bus_error     = {0};
      bins host_bus_error     = {1};
      bins fill_error_verdict = {2};
      bins no_flow            = {3};
      bins ring_unknown       = {4};
    }
  endgroup

  covergroup cg_top_end_reason with function sample (end_reason_e reason);
    cp_reason : coverpoint reason {
      bins finish   = {END_FINISH};
      bins no_match = {END_NO_MATCH};
      bins budget   = {END_BUDGET};
      bins stack    = {END_STACK};
      bins fill     = {END_FILL};
    }
  endgroup

  covergroup cg_top_flow_end with function sample (flow_end_reason_e reason);
    cp_reason : coverpoint reason {
      bins handoff = {FLOW_END_HANDOFF};
      bins scanner = {FLOW_END_SCANNER};
      bins reclaim = {FLOW_END_RECLAIM};
    }
  endgroup

  cg_top_port_event   port_event   = new();
  cg_top_engine_event engine_event = new();
  cg_top_slice_event  slice_event  = new();
  cg_top_misc_event   misc_event   = new();
  cg_top_end_reason   end_reason   = new();
  cg_top_flow_end     flow_end_cov = new();

  always_ff @(posedge clk) begin
    if (block_rst_n) begin
      for (int unsigned port = 0; port < NP; port++) begin
        for (int unsigned kind = 0; kind < $bits(port_stats_t); kind++) begin
          if (port_stats[port][$bits(port_stats_t)-1-kind]) port_event.sample(kind);
        end
      end
      for (int unsigned engine = 0; engine < NE; engine++) begin
        for (int unsigned kind = 0; kind < $bits(engine_stats_t); kind++) begin
          if (engine_stats[engine][$bits(engine_stats_t)-1-kind]) engine_event.sample(kind);
        end
        if (verdict_valid[engine] && verdict_ready[engine]) begin
          end_reason.sample(verdict[engine].verdict.reason);
        end
      end
      for (int unsigned slice = 0; slice < NS; slice++) begin
        for (int unsigned kind = 0; kind < $bits(slice_stats_t); kind++) begin
          if (slice_stats[slice][$bits(slice_stats_t)-1-kind]) slice_event.sample(kind);
        end
      end
      if (misc_stats.flow_bus_error != '0) misc_event.sample(0);
      if (misc_stats.host_bus_error != '0) misc_event.sample(1);
      if (misc_stats.fill_error_verdict != '0) misc_event.sample(2);
      if (misc_stats.no_flow != '0) misc_event.sample(3);
      if (misc_stats.ring_unknown != '0) misc_event.sample(4);
      if (error_valid && error_ready) end_reason.sample(error.verdict.reason);
      if (flow_end_valid && flow_end_ready) flow_end_cov.sample(flow_end.reason);
    end
  end

  // ===========================================================================
  // Actions and data control
  // ===========================================================================

  covergroup cg_top_action with function sample (action_t action);
    cp_opcode : coverpoint action.opcode {
      bins nop     = {OP_NOP};
      bins add     = {OP_ADD};
      bins sub     = {OP_SUB};
      bins and_op  = {OP_AND};
      bins or_op   = {OP_OR};
      bins xor_op  = {OP_XOR};
      bins shl     = {OP_SHL};
      bins shr     = {OP_SHR};
      bins mov     = {OP_MOV};
      bins cmp     = {OP_CMP};
      bins tst     = {OP_TST};
      bins keep    = {OP_KEEP};
      bins drop    = {OP_DROP};
      bins snap    = {OP_SNAP};
      bins event_op = {OP_EVENT};
      bins timeout = {OP_TIMEOUT};
      bins finish  = {OP_FINISH};
    }
    cp_seek : coverpoint action.seek_op {
      bins hold     = {SEEK_HOLD};
      bins forward  = {SEEK_FORWARD};
      bins absolute = {SEEK_ABSOLUTE};
      bins l3       = {SEEK_L3};
      bins l4       = {SEEK_L4};
      bins payload  = {SEEK_PAYLOAD};
      bins register = {SEEK_REGISTER};
      bins end_op   = {SEEK_END};
    }
    cp_channel : coverpoint action.chan_op {
      bins stay     = {CHAN_STAY};
      bins goto_op  = {CHAN_GOTO};
      bins call     = {CHAN_CALL};
      bins return_op = {CHAN_RETURN};
    }
  endgroup

  cg_top_action action_cov = new();

  always_ff @(posedge clk) begin
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (block_rst_n && result_valid[engine] && result_hit[engine]) begin
        action_cov.sample(result_action[engine]);
      end
    end
  end

  // ===========================================================================
  // Rings
  // ===========================================================================

  logic [NR-1:0][31:0] desc_write_q;
  logic [NR-1:0]       enabled_q;

  covergroup cg_top_ring_state with function sample (int unsigned state);
    cp_state : coverpoint state {
      bins record   = {0};
      bins full     = {1};
      bins overload = {2};
      bins disabled = {3};
      bins draining = {4};
      bins wrap     = {5};
    }
  endgroup

  cg_top_ring_state ring_state = new();

  // A descriptor offset that moves backwards on an enabled ring has wrapped
  // the area, which flips the phase bit of the descriptors written next.
  always_ff @(posedge clk) begin
    for (int unsigned ring = 0; ring < NR; ring++) begin
      desc_write_q[ring] <= ring_status[ring].desc_write;
      enabled_q[ring]    <= block_rst_n && ring_cfg[ring].enable;
      if (block_rst_n) begin
        if (ring_stats[ring].record != '0) ring_state.sample(0);
        if (ring_stats[ring].ring_full != '0) ring_state.sample(1);
        if (ring_stats[ring].overload != '0) ring_state.sample(2);
        if (ring_stats[ring].disabled != '0) ring_state.sample(3);
        if (!ring_cfg[ring].enable && !ring_status[ring].idle) ring_state.sample(4);
        if (enabled_q[ring] && ring_cfg[ring].enable
            && (ring_status[ring].desc_write < desc_write_q[ring])) begin
          ring_state.sample(5);
        end
      end
    end
  end

  // ===========================================================================
  // Program rewrite and reset under traffic
  // ===========================================================================

  // Cleared from time zero, so that random register contents at the start
  // count no frame as cut by the first reset
  logic [NP-1:0] in_frame_q = '0;

  covergroup cg_top_rewrite with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins update_busy  = {0};
      bins barrier_busy = {1};
    }
  endgroup

  covergroup cg_top_reset_mid_frame with function sample (int unsigned port);
    cp_port : coverpoint port {
      bins port[] = {[0:NP-1]};
    }
  endgroup

  cg_top_rewrite         rewrite         = new();
  cg_top_reset_mid_frame reset_mid_frame = new();

  always_ff @(posedge clk) begin
    if (block_rst_n && (thread_busy != '0)) begin
      if (update_valid && update_ready) rewrite.sample(0);
      if (barrier_request) rewrite.sample(1);
    end
  end

  // A frame counts as started once the block has taken one of its beats
  always_ff @(posedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      if (!rst_n) begin
        if (in_frame_q[port]) reset_mid_frame.sample(port);
        in_frame_q[port] <= 1'b0;
      end else if (s_axis_tvalid[port] && s_axis_tready[port]) begin
        in_frame_q[port] <= !s_axis_tlast[port];
      end
    end
  end

  // ===========================================================================
  // Reordered fill responses
  // ===========================================================================

  logic [MEM_ID_W-1:0] read_ids [$];

  covergroup cg_top_fill_order with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins in_order  = {0};
      bins reordered = {1};
    }
  endgroup

  cg_top_fill_order fill_order = new();

  always_ff @(posedge clk) begin
    int position;
    if (!block_rst_n) begin
      read_ids.delete();
    end else begin
      if (m_mem_rvalid && m_mem_rready && m_mem_rlast) begin
        position = -1;
        for (int index = read_ids.size() - 1; index >= 0; index--) begin
          if (read_ids[index] == m_mem_rid) position = index;
        end
        if (position >= 0) begin
          fill_order.sample((position == 0) ? 0 : 1);
          read_ids.delete(position);
        end
      end
      if (m_mem_arvalid && m_mem_arready) read_ids.push_back(m_mem_arid);
    end
  end

endmodule
