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
    input reg_t [NUM_FLOW_REGS-1:0] load_flow_regs,

    // Operand reads, data in the cycle after the address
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

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Index 0-15 F, 16-31 T, 32-35 G0-G3. F and G0-G3 stay in flops because
  // retirement takes them whole. T is only ever read one at a time.
  localparam int unsigned HELD = NUM_FLOW_REGS + NUM_PACKET_GLOBALS;
  localparam int unsigned HW = $clog2(HELD);
  localparam int unsigned TR = NUM_THREAD_REGS;
  localparam int unsigned TRW = $clog2(TR);
  localparam logic [1:0] THREAD_BANK = 2'd1;

  function automatic logic is_thread_reg(input logic [RW-TRW-1:0] bank);
    return bank == THREAD_BANK;
  endfunction

  // F0-F15 then G0-G3; bit 4 only tells T from F, and T never comes here
  function automatic logic [HW-1:0] held_index(input logic packet_global,
                                               input logic [TRW-1:0] low);
    return packet_global ? HW'(NUM_FLOW_REGS) + HW'(low[1:0]) : HW'(low);
  endfunction

  // ===========================================================================
  // Flow and packet registers
  // ===========================================================================

  reg_t [HELD-1:0] held_q[T];

  always_ff @(posedge clk) begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      if (load_valid && (load_thread == TW'(thread))) begin
        held_q[thread]                    <= '0;
        held_q[thread][NUM_FLOW_REGS-1:0] <= load_flow_regs;
      end else if (write_valid && (write_thread == TW'(thread)) && !is_thread_reg(
              write_index[RW-1:TRW]
          )) begin
        held_q[thread][held_index(write_index[RW-1], write_index[TRW-1:0])] <= write_data;
      end
    end
  end

  always_comb begin
    for (int unsigned thread = 0; thread < T; thread++) begin
      flow_regs[thread]      = held_q[thread][NUM_FLOW_REGS-1:0];
      packet_globals[thread] = held_q[thread][HELD-1:NUM_FLOW_REGS];
    end
  end

  // ===========================================================================
  // Thread registers
  // ===========================================================================

  // Two copies give the two read ports. A register not written since the
  // thread started reads 0, so a start needs no clearing pass.
  logic [TR-1:0] written_q     [T];
  logic          thread_write;
  reg_t          thread_data_a;
  reg_t          thread_data_b;

  assign thread_write = write_valid && is_thread_reg(write_index[RW-1:TRW]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        written_q[thread] <= '0;
      end
    end else begin
      for (int unsigned thread = 0; thread < T; thread++) begin
        if (load_valid && (load_thread == TW'(thread))) begin
          written_q[thread] <= '0;
        end else if (thread_write && (write_thread == TW'(thread))) begin
          written_q[thread][write_index[TRW-1:0]] <= 1'b1;
        end
      end
    end
  end

  jm_ram_1r1w #(
      .DEPTH(T * TR),
      .WIDTH(REG_W)
  ) u_thread_a (
      .clk  (clk),
      .we   (thread_write),
      .waddr({write_thread, write_index[TRW-1:0]}),
      .wdata(write_data),
      .re   (read_valid),
      .raddr({read_thread, read_index_a[TRW-1:0]}),
      .rdata(thread_data_a)
  );

  jm_ram_1r1w #(
      .DEPTH(T * TR),
      .WIDTH(REG_W)
  ) u_thread_b (
      .clk  (clk),
      .we   (thread_write),
      .waddr({write_thread, write_index[TRW-1:0]}),
      .wdata(write_data),
      .re   (read_valid),
      .raddr({read_thread, read_index_b[TRW-1:0]}),
      .rdata(thread_data_b)
  );

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic [TW-1:0] read_thread_q;
  logic [RW-1:0] read_index_a_q;
  logic [RW-1:0] read_index_b_q;

  always_ff @(posedge clk) begin
    if (read_valid) begin
      read_thread_q  <= read_thread;
      read_index_a_q <= read_index_a;
      read_index_b_q <= read_index_b;
    end
  end

  always_comb begin
    if (!is_thread_reg(read_index_a_q[RW-1:TRW])) begin
      read_data_a =
          held_q[read_thread_q][held_index(read_index_a_q[RW-1], read_index_a_q[TRW-1:0])];
    end else if (written_q[read_thread_q][read_index_a_q[TRW-1:0]]) begin
      read_data_a = thread_data_a;
    end else begin
      read_data_a = '0;
    end
    if (!is_thread_reg(read_index_b_q[RW-1:TRW])) begin
      read_data_b =
          held_q[read_thread_q][held_index(read_index_b_q[RW-1], read_index_b_q[TRW-1:0])];
    end else if (written_q[read_thread_q][read_index_b_q[TRW-1:0]]) begin
      read_data_b = thread_data_b;
    end else begin
      read_data_b = '0;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  write_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid |-> (32'(write_index) < NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS))
  else $error("%m: register index %0d out of range", write_index);

  read_index_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (32'(read_index_a) < NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS)
      && (32'(read_index_b) < NUM_FLOW_REGS + NUM_THREAD_REGS + NUM_PACKET_GLOBALS))
  else $error("%m: operand index out of range");

  no_write_during_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(load_valid && write_valid && (load_thread == write_thread)))
  else $error("%m: write-back to thread %0d during its start", write_thread);

  // A thread has one search in flight, so its operands are never read in the
  // cycle its own result is written
  no_read_of_thread_being_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(read_valid && thread_write && (read_thread == write_thread)))
  else $error("%m: thread %0d read and written in one cycle", read_thread);
`endif

endmodule
