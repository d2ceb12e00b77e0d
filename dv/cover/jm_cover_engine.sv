// =============================================================================
// jm_cover_engine.sv : call stack cover points of one engine
// =============================================================================

module jm_cover_engine
  import jm_pkg::*;
  import jm_engine_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned T   = CFG.threads_per_engine,
    localparam int unsigned TW  = (T > 1) ? $clog2(T) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start_valid,
    input logic         [TW-1:0] start_thread,
    input logic         [ T-1:0] done,
    input stack_state_t [ T-1:0] stack_state
);

  logic [T-1:0][STACK_COUNT_W-1:0] depth_q;
  logic [T-1:0]                    flow_active_q;

  // Every depth that a thread's call stack reaches, and the flow layer left
  // with its frame saved or entered again with saved frames above it
  covergroup cg_engine_stack with function sample (int unsigned kind);
    cp_kind : coverpoint kind {
      bins depth_0     = {0};
      bins depth_1     = {1};
      bins depth_2     = {2};
      bins depth_3     = {3};
      bins depth_4     = {4};
      bins flow_save   = {8};
      bins flow_resume = {9};
    }
  endgroup

  cg_engine_stack stack_cov = new();

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      depth_q[thread]       <= stack_state[thread].depth;
      flow_active_q[thread] <= rst_n && stack_state[thread].flow_active;
      if (rst_n && !(start_valid && (start_thread == TW'(thread)))) begin
        if (stack_state[thread].depth != depth_q[thread]) begin
          stack_cov.sample(int'(stack_state[thread].depth));
        end
        if (flow_active_q[thread] && !stack_state[thread].flow_active && !done[thread]) begin
          stack_cov.sample(8);
        end
        if (!flow_active_q[thread] && stack_state[thread].flow_active
            && (stack_state[thread].saved_depth != '0)) begin
          stack_cov.sample(9);
        end
      end
    end
  end

endmodule
