// =============================================================================
// jm_engine_regs.sv : flow, thread and packet registers per thread
// =============================================================================

module jm_engine_regs
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG = JM_CFG_FULL,
    localparam int unsigned T   = CFG.threads_per_engine,
    localparam int unsigned TW  = (T > 1) ? $clog2(T) : 1,
    localparam int unsigned RW  = $clog2(NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS)
) (
    input logic clk,
    input logic rst_n,

    // Thread start: F from the context, T and G0-G3 cleared
    input logic                     load_valid,
    input logic [           TW-1:0] load_thread,
    input logic                     load_has_flow,
    input reg_t [NUM_FLOW_REGS-1:0] load_flow_regs,

    // Operand reads
    input  logic          read_valid,
    input  logic [TW-1:0] read_thread,
    input  logic [RW-1:0] read_index_a,
    input  logic [RW-1:0] read_index_b,
    output reg_t          read_data_a,
    output reg_t          read_data_b,

    // Write-back
    input logic          write_valid,
    input logic [TW-1:0] write_thread,
    input logic [RW-1:0] write_index,
    input reg_t          write_data,

    // Whole sets for retirement
    output reg_t [T-1:0][     NUM_FLOW_REGS-1:0] flow_regs,
    output reg_t [T-1:0][NUM_PACKET_GLOBALS-1:0] packet_globals
);

  localparam int unsigned REGS = NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS;

  // Index 0-15 F, 16-31 T, 32-35 G0-G3
  reg_t [REGS-1:0] regs_q[T];

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (load_valid && (load_thread == TW'(thread))) begin
        regs_q[thread] <= '0;
        if (load_has_flow) begin
          regs_q[thread][NUM_FLOW_REGS-1:0] <= load_flow_regs;
        end
      end else if (write_valid && (write_thread == TW'(thread))) begin
        regs_q[thread][write_index] <= write_data;
      end
    end
  end

  // Reads
  assign read_data_a = regs_q[read_thread][read_index_a];
  assign read_data_b = regs_q[read_thread][read_index_b];

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      flow_regs[thread]      = regs_q[thread][NUM_FLOW_REGS-1:0];
      packet_globals[thread] = regs_q[thread][REGS-1:NUM_FLOW_REGS+NUM_THREAD_REGS];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  write_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) write_valid |-> (32'(write_index) < REGS))
  else $error("%m: register index %0d out of range", write_index);

  read_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (32'(read_index_a) < REGS) && (32'(read_index_b) < REGS))
  else $error("%m: operand index out of range");

  no_write_during_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_valid && write_valid && (load_thread == write_thread)))
  else $error("%m: write-back to thread %0d during its start", write_thread);
`endif

endmodule
