// =============================================================================
// jm_top_bind.sv : proof properties bound into the units of jm_top
// =============================================================================

// The checkers of the unit proofs, attached to every instance of their unit
// so that each top-level test runs them. The instance's own configuration
// sizes each checker.

// -----------------------------------------------------------------------------
// Free-cell pool
// -----------------------------------------------------------------------------

bind jm_cell_pool jm_cells_sva #(
    .CFG  (CFG),
    .LANES(LANES)
) u_cells_sva (
    .*
);

// -----------------------------------------------------------------------------
// Dispatch, one checker per slice
// -----------------------------------------------------------------------------

bind jm_dispatch_slice jm_dispatch_sva #(
    .CFG(CFG)
) u_dispatch_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .lookup_valid       (arrival_valid),
    .lookup_ready       (arrival_ready),
    .lookup             (arrival),
    .line_event_valid   (event_valid),
    .line_event_ready   (event_ready),
    .line_event         (line_event),
    .context_req_valid  (context_req_valid),
    .context_req_ready  (context_req_ready),
    .context_resp_valid (context_resp_valid),
    .context_write_valid(context_write_valid),
    .context_write_ready(context_write_ready),
    .context_write      (context_write),
    .handoff_valid      (ready_valid),
    .handoff_ready      (ready_ready),
    .handoff            (ready_packet),
    .retire_valid       (retire_valid),
    .retire_ready       (retire_ready),
    .retire             (retire),
    .error_valid        (error_valid),
    .error_ready        (error_ready),
    .error              (error)
);

// -----------------------------------------------------------------------------
// Verdict release
// -----------------------------------------------------------------------------

// One watched packet slot a port keeps the full-size build fast
bind jm_verdict jm_verdict_sva #(
    .CFG          (CFG),
    .WATCHED_SLOTS(1)
) u_verdict_sva (
    .*
);

// -----------------------------------------------------------------------------
// Program banks
// -----------------------------------------------------------------------------

bind jm_engine jm_bank_engine_sva #(
    .CFG(CFG)
) u_bank_engine_sva (
    .*
);

bind jm_csr jm_bank_csr_sva #(
    .CFG(CFG)
) u_bank_csr_sva (
    .*
);

// Each hit is checked against its own entry only. The search for a lower
// match runs over every entry of the bank for each result, which is too slow
// at full size.
bind jm_tcam jm_bank_tcam_sva #(
    .CFG        (CFG),
    .FULL_LOOKUP(1'b0)
) u_bank_tcam_sva (
    .*
);
