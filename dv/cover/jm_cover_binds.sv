// =============================================================================
// jm_cover_binds.sv : attachment of the cover modules to the RTL
// =============================================================================

// Every RTL name that a cover point reads is listed here and nowhere else

// -----------------------------------------------------------------------------
// Unit ports at the top level
// -----------------------------------------------------------------------------

bind jm_top jm_cover_top #(
    .CFG(CFG)
) u_cover_top (
    .clk            (clk),
    .rst_n          (rst_n),
    .block_rst_n    (block_rst_n),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tready  (s_axis_tready),
    .s_axis_tlast   (s_axis_tlast),
    .port_stats     (port_stats),
    .engine_stats   (engine_stats),
    .slice_stats    (slice_stats),
    .ring_stats     (ring_stats),
    .misc_stats     (misc_stats),
    .result_valid   (tcam_result_valid),
    .result_hit     (tcam_result_hit),
    .result_action  (tcam_result_action),
    .verdict_valid  (verdict_valid),
    .verdict_ready  (verdict_ready),
    .verdict        (verdict),
    .error_valid    (error_valid),
    .error_ready    (error_ready),
    .error          (error),
    .flow_end_valid (flow_end_valid),
    .flow_end_ready (flow_end_ready),
    .flow_end       (flow_end),
    .update_valid   (update_valid),
    .update_ready   (update_ready),
    .barrier_request(barrier_request),
    .thread_busy    (thread_busy),
    .ring_cfg       (ring_cfg),
    .ring_status    (ring_status),
    .m_mem_arvalid  (m_mem_arvalid),
    .m_mem_arready  (m_mem_arready),
    .m_mem_arid     (m_mem_arid),
    .m_mem_rvalid   (m_mem_rvalid),
    .m_mem_rready   (m_mem_rready),
    .m_mem_rlast    (m_mem_rlast),
    .m_mem_rid      (m_mem_rid)
);

// -----------------------------------------------------------------------------
// Engine call stack
// -----------------------------------------------------------------------------

bind jm_engine_exec jm_cover_engine #(
    .CFG(CFG)
) u_cover_engine (
    .clk         (clk),
    .rst_n       (rst_n),
    .start_valid (start_valid),
    .start_thread(start_thread),
    .done        (done),
    .stack_state (stack_state)
);

// -----------------------------------------------------------------------------
// Flow cache slice
// -----------------------------------------------------------------------------

bind jm_flowctx_decide jm_cover_flowctx_decide u_cover_decide (
    .clk             (clk),
    .rst_n           (rst_n),
    .stat_hit        (stat_hit),
    .stat_miss       (stat_miss),
    .stat_insert_fail(stat_insert_fail),
    .hit_pending     (hit_pick[LINE_BITS] && !out_item.result.line_valid),
    .fill_alloc      (fill_alloc),
    .lookup_fail     (lookup_fail),
    .decide_valid    (c_valid_q),
    .decide_kind     (c_op.kind),
    .rule_two_held   ((c_op.kind == jm_flowctx_pkg::OP_FLUSH) ? line_fill_busy[op_line] : (|line_fill_busy))
);

bind jm_flowctx_fill jm_cover_flowctx_fill #(
    .WRITES(WRITES)
) u_cover_fill (
    .clk               (clk),
    .rst_n             (rst_n),
    .alloc_valid       (alloc_valid),
    .alloc_bucket      (alloc_bucket),
    .write_alloc_valid (write_alloc_valid),
    .write_alloc_bucket(write_alloc_bucket),
    .write_alloc_id    (write_alloc_id),
    .write_done_valid  (write_done_valid),
    .write_done_id     (write_done_id)
);

// -----------------------------------------------------------------------------
// Program banks
// -----------------------------------------------------------------------------

bind jm_csr jm_cover_bank_csr #(
    .CFG(CFG)
) u_cover_bank (
    .clk        (clk),
    .rst_n      (rst_n),
    .active_bank(active_bank),
    .engine_bank(engine_bank),
    .thread_busy(thread_busy),
    .thread_bank(thread_bank),
    .programs   (programs)
);

bind jm_top jm_cover_bank_tests u_cover_bank_tests (.clk(clk));
