// =============================================================================
// jm_bank_csr_fv.sv : register block bank swap proof harness
// =============================================================================

module jm_bank_csr_fv
  import jm_pkg::*;
#(
    localparam jm_cfg_t     CFG = JM_CFG_PROOF,
    localparam int unsigned NE  = CFG.num_engines,
    localparam int unsigned NT  = CFG.num_engines * CFG.threads_per_engine,
    localparam int unsigned NR  = CFG.num_rings
) (
    input logic clk,
    input logic rst_n,

    // Bus, free
    input logic [  CSR_ADDR_W-1:0] s_csr_awaddr,
    input logic                    s_csr_awvalid,
    input logic [  CSR_DATA_W-1:0] s_csr_wdata,
    input logic [CSR_DATA_W/8-1:0] s_csr_wstrb,
    input logic                    s_csr_wvalid,
    input logic                    s_csr_bready,
    input logic [  CSR_ADDR_W-1:0] s_csr_araddr,
    input logic                    s_csr_arvalid,
    input logic                    s_csr_rready,

    // Engines, within the assumptions below
    input bank_t [NE-1:0] engine_bank,
    input logic  [NT-1:0] thread_busy,
    input bank_t [NT-1:0] thread_bank,

    // Program store and the other units, free
    input logic                           update_ready,
    input logic                           update_done,
    input logic                           barrier_busy,
    input logic                           barrier_done,
    input logic                           clear_busy,
    input logic                           clear_done,
    input logic                           flush_busy,
    input logic                           flush_done,
    input logic                           ingress_idle,
    input logic                           flow_idle,
    input ring_status_t  [        NR-1:0] ring_status,
    input logic          [        NR-1:0] ring_irq,
    input port_stats_t   [CFG.num_ports-1:0] port_stats,
    input engine_stats_t [        NE-1:0] engine_stats,
    input slice_stats_t  [CFG.num_slices-1:0] slice_stats,
    input ring_stats_t   [        NR-1:0] ring_stats,
    input misc_stats_t                    misc_stats,
    input logic                           flow_bus_error,
    input logic                           host_bus_error
);

  localparam int unsigned TPE = CFG.threads_per_engine;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  logic                                                 s_csr_awready;
  logic                                                 s_csr_wready;
  logic         [                                  1:0] s_csr_bresp;
  logic                                                 s_csr_bvalid;
  logic                                                 s_csr_arready;
  logic         [                       CSR_DATA_W-1:0] s_csr_rdata;
  logic         [                                  1:0] s_csr_rresp;
  logic                                                 s_csr_rvalid;
  block_cfg_t                                           cfg;
  class_start_t [PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start;
  program_cfg_t [PROGRAM_BANKS-1:0]                      programs;
  reg_t         [NUM_SHARED_GLOBALS-1:0]                 shared_globals;
  time_t                                                block_time;
  bank_t                                                active_bank;
  logic                                                 update_valid;
  entry_update_t                                        update;
  logic                                                 barrier_request;
  logic                                                 table_clear;
  logic                                                 cache_flush;
  ring_cfg_t    [NR-1:0]                                ring_cfg;
  logic         [NR-1:0]                                ring_irq_clear;
  logic                                                 irq_block;

  jm_csr #(
      .CFG(CFG)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_csr_awaddr   (s_csr_awaddr),
      .s_csr_awvalid  (s_csr_awvalid),
      .s_csr_awready  (s_csr_awready),
      .s_csr_wdata    (s_csr_wdata),
      .s_csr_wstrb    (s_csr_wstrb),
      .s_csr_wvalid   (s_csr_wvalid),
      .s_csr_wready   (s_csr_wready),
      .s_csr_bresp    (s_csr_bresp),
      .s_csr_bvalid   (s_csr_bvalid),
      .s_csr_bready   (s_csr_bready),
      .s_csr_araddr   (s_csr_araddr),
      .s_csr_arvalid  (s_csr_arvalid),
      .s_csr_arready  (s_csr_arready),
      .s_csr_rdata    (s_csr_rdata),
      .s_csr_rresp    (s_csr_rresp),
      .s_csr_rvalid   (s_csr_rvalid),
      .s_csr_rready   (s_csr_rready),
      .cfg            (cfg),
      .class_start    (class_start),
      .programs       (programs),
      .shared_globals (shared_globals),
      .block_time     (block_time),
      .active_bank    (active_bank),
      .engine_bank    (engine_bank),
      .thread_busy    (thread_busy),
      .thread_bank    (thread_bank),
      .update_valid   (update_valid),
      .update_ready   (update_ready),
      .update         (update),
      .update_done    (update_done),
      .barrier_request(barrier_request),
      .barrier_busy   (barrier_busy),
      .barrier_done   (barrier_done),
      .table_clear    (table_clear),
      .cache_flush    (cache_flush),
      .clear_busy     (clear_busy),
      .clear_done     (clear_done),
      .flush_busy     (flush_busy),
      .flush_done     (flush_done),
      .ingress_idle   (ingress_idle),
      .flow_idle      (flow_idle),
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .ring_irq       (ring_irq),
      .ring_irq_clear (ring_irq_clear),
      .port_stats     (port_stats),
      .engine_stats   (engine_stats),
      .slice_stats    (slice_stats),
      .ring_stats     (ring_stats),
      .misc_stats     (misc_stats),
      .flow_bus_error (flow_bus_error),
      .host_bus_error (host_bus_error),
      .irq_block      (irq_block)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  logic                       update_taken;
  logic                       outstanding;
  entry_update_t              taken;
  logic                       done_known;
  logic [PROGRAM_BANKS-1:0]   unordered_in_progress;
  logic [PROGRAM_BANKS-1:0]   write_in_progress;

  jm_bank_update_shadow u_updates (
      .clk                  (clk),
      .rst_n                (rst_n),
      .update_valid         (update_valid),
      .update_ready         (update_ready),
      .update               (update),
      .update_done          (update_done),
      .update_taken         (update_taken),
      .outstanding          (outstanding),
      .taken                (taken),
      .done_known           (done_known),
      .unordered_in_progress(unordered_in_progress),
      .write_in_progress    (write_in_progress)
  );

  // Banks that busy threads hold, and whether every busy thread and engine
  // is on the active bank
  logic [PROGRAM_BANKS-1:0] held;
  logic                     threads_on_active;
  logic                     engines_on_active;
  logic                     update_in_progress;

  always_comb begin
    held              = '0;
    threads_on_active = 1'b1;
    for (int unsigned thread = 0; thread < NT; thread++) begin
      if (thread_busy[thread]) begin
        held[thread_bank[thread]] = 1'b1;
        if (thread_bank[thread] != active_bank) begin
          threads_on_active = 1'b0;
        end
      end
    end
    engines_on_active = 1'b1;
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (engine_bank[engine] != active_bank) begin
        engines_on_active = 1'b0;
      end
    end
  end

  assign update_in_progress = update_valid || outstanding;

  // ===========================================================================
  // Environment
  // ===========================================================================

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Engines leave reset idle on bank 0
  always_comb begin
    if (!rst_n) begin
      engines_reset_idle : assume ((thread_busy == '0) && (engine_bank == '0));
    end
  end

  // The program store reports done only for an update it took
  always_comb begin
    if (rst_n) begin
      done_for_taken_update : assume (done_known);
    end
  end

  // An engine's bank moves only to the active bank. A thread keeps its bank
  // while busy, and takes its engine's bank of the cycle before when it
  // becomes busy.
  for (genvar engine = 0; engine < NE; engine++) begin : g_engine_env
    always_ff @(posedge clk) begin
      if (started_q) begin
        engine_follows_active :
        assume ((engine_bank[engine] == $past(engine_bank[engine]))
                || (engine_bank[engine] == $past(active_bank)));
      end
    end
  end

  for (genvar thread = 0; thread < NT; thread++) begin : g_thread_env
    always_ff @(posedge clk) begin
      if (started_q && $past(thread_busy[thread]) && thread_busy[thread]) begin
        thread_keeps_bank : assume (thread_bank[thread] == $past(thread_bank[thread]));
      end
      if (started_q && !$past(thread_busy[thread]) && thread_busy[thread]) begin
        thread_takes_engine_bank : assume (thread_bank[thread] == $past(engine_bank[thread/TPE]));
      end
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================

  // Before the flip and with no swap pending, every engine and busy thread
  // is on the active bank, and the old bank is the active one. After the
  // flip the old bank is the other one. The entry command status is busy
  // exactly while an update is offered or out, and the update out is the
  // one offered. An unordered update runs only before a flip, and a WRITE
  // after the flip names the active bank.
  logic pending;
  logic flip_wait;
  bank_t old_bank;

  assign pending   = u_csr.u_swap.pending_q;
  assign flip_wait = u_csr.u_swap.flip_wait_q;
  assign old_bank  = u_csr.u_swap.old_q;

  always_comb begin
    if (rst_n) begin
      settled_before_flip : assert ((pending && !flip_wait) || (engines_on_active && threads_on_active));
      old_bank_until_flip : assert (!pending || (flip_wait == (old_bank == active_bank)));
      flip_only_pending : assert ((!flip_wait || pending) && !(pending && u_csr.u_swap.done_q));
      entry_busy_tracks_update :
      assert ((u_csr.u_command.entry_busy_q == update_in_progress) && !(update_valid && outstanding)
              && (!outstanding || (taken == update)));
      unordered_only_before_flip : assert ((unordered_in_progress == '0) || !pending || flip_wait);
      write_after_flip_on_active :
      assert (!(pending && !flip_wait) || ((write_in_progress & ~(PROGRAM_BANKS'(1) << active_bank)) == '0));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_comb begin
    if (rst_n) begin
      update_index_in_range : assert (!update_valid || (32'(update.index) < CFG.tcam_entries));
      swap_done_after_old_threads : assert (!u_csr.swap_done_flag || threads_on_active);
    end
  end

  for (genvar bank = 0; bank < PROGRAM_BANKS; bank++) begin : g_bank
    always_comb begin
      if (rst_n) begin
        unordered_update_on_unheld_standby :
        assert (!unordered_in_progress[bank] || ((active_bank != bank_t'(bank)) && !held[bank]));
        no_write_to_held_inactive_bank :
        assert (!write_in_progress[bank] || (active_bank == bank_t'(bank)) || !held[bank]);
      end
    end

    always_ff @(posedge clk) begin
      if (started_q && rst_n && held[bank] && (active_bank != bank_t'(bank))) begin
        held_inactive_settings_kept :
        assert ((programs[bank].number == $past(programs[bank].number))
                && (programs[bank].default_keep == $past(programs[bank].default_keep))
                && (class_start[bank] == $past(class_start[bank])));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && (active_bank != $past(active_bank))) begin
      flip_outside_update :
      assert (!$past(update_in_progress) && !$past(u_csr.entry_busy) && !update_valid);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================

  // A flip held back by an update, a swap that completes after a thread
  // on the old bank ends, and an unordered update of the standby bank
  logic flip_delayed_q;
  logic old_thread_seen_q;
  bank_t active_before_q;
  logic done_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flip_delayed_q    <= 1'b0;
      old_thread_seen_q <= 1'b0;
      active_before_q   <= 1'b0;
      done_before_q     <= 1'b0;
    end else begin
      active_before_q <= active_bank;
      done_before_q   <= u_csr.swap_done_flag;
      if (pending && flip_wait && update_in_progress) begin
        flip_delayed_q <= 1'b1;
      end
      if (pending && !flip_wait && held[old_bank]) begin
        old_thread_seen_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (started_q && rst_n) begin
      flip_after_update : cover ((active_bank != active_before_q) && flip_delayed_q);
      swap_done_after_old_thread :
      cover (u_csr.swap_done_flag && !done_before_q && old_thread_seen_q);
      standby_update_unordered : cover (update_taken && !update.ordered);
      old_bank_invalidate_ordered :
      cover (update_taken && update.ordered && pending && !flip_wait && (update.bank == old_bank));
    end
  end

endmodule
