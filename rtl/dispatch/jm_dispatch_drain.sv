// =============================================================================
// jm_dispatch_drain.sv : fill-error walk of a failed line's waiting list
// =============================================================================

module jm_dispatch_drain
  import jm_pkg::*;
#(
    parameter  int unsigned INDEX_BITS = 11,
    localparam type         index_t    = logic [INDEX_BITS-1:0]
) (
    input logic clk,
    input logic rst_n,

    // Lists taken from failed lines
    input  logic   list_valid,
    output logic   list_ready,
    input  index_t list_head,
    input  index_t list_tail,
    input  line_t  list_line,

    // Packet record and link reads, shared with the event pipeline
    input  logic   link_busy,
    output logic   read_request,
    input  logic   read_grant,
    output index_t read_index,
    input  pkt_t   desc_rdata,
    input  index_t link_rdata,

    // Release-only writes
    input  logic  release_room,
    output logic  release_valid,
    output line_t release_line,

    // Error verdicts
    output logic         error_valid,
    input  logic         error_ready,
    output verdict_msg_t error
);

  // A list taken from a failed line is walked here. Each packet gets an
  // error verdict and drops its reference with a release-only write.
  typedef enum logic [1:0] {
    DRAIN_IDLE    = 2'd0,
    DRAIN_READ    = 2'd1,
    DRAIN_CAPTURE = 2'd2,
    DRAIN_EMIT    = 2'd3
  } drain_state_e;

  drain_state_e       drain_state_q;
  index_t             drain_current_q;
  index_t             drain_tail_q;
  index_t             drain_next_q;
  pkt_t               drain_packet_q;
  line_t              drain_line_q;
  logic               read;
  logic               drain_emit;
  logic               error_push;
  logic               error_in_ready;
  verdict_msg_t       error_entry;
  /* verilator lint_off UNUSEDSIGNAL */  // the ready flag is used instead
  logic         [1:0] error_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_request = (drain_state_q == DRAIN_READ) && !link_busy;
  assign read         = read_request && read_grant;
  assign drain_emit   = (drain_state_q == DRAIN_EMIT) && error_in_ready && release_room;
  assign list_ready   = (drain_state_q == DRAIN_IDLE) && list_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_state_q <= DRAIN_IDLE;
    end else begin
      case (drain_state_q)
        DRAIN_IDLE: begin
          if (list_valid) begin
            drain_state_q <= DRAIN_READ;
          end
        end
        DRAIN_READ: begin
          if (read) begin
            drain_state_q <= DRAIN_CAPTURE;
          end
        end
        DRAIN_CAPTURE: begin
          drain_state_q <= DRAIN_EMIT;
        end
        default: begin
          if (drain_emit) begin
            drain_state_q <= (drain_current_q == drain_tail_q) ? DRAIN_IDLE : DRAIN_READ;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (list_ready) begin
      drain_current_q <= list_head;
      drain_tail_q    <= list_tail;
      drain_line_q    <= list_line;
    end
    if (drain_state_q == DRAIN_CAPTURE) begin
      drain_packet_q <= desc_rdata;
      drain_next_q   <= link_rdata;
    end
    if (drain_emit) begin
      drain_current_q <= drain_next_q;
    end
  end

  assign read_index    = drain_current_q;
  assign release_valid = drain_emit;
  assign release_line  = drain_line_q;

  always_comb begin
    error_entry                          = '0;
    error_entry.packet                   = drain_packet_q;
    error_entry.verdict.keep             = 1'b0;
    error_entry.verdict.explicit_verdict = 1'b0;
    error_entry.verdict.reason           = END_FILL;
  end

  assign error_push = drain_emit;

  jm_fifo #(
      .T    (verdict_msg_t),
      .DEPTH(2)
  ) u_error (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (error_push),
      .in_ready (error_in_ready),
      .in_data  (error_entry),
      .out_valid(error_valid),
      .out_ready(error_ready),
      .out_data (error),
      .level    (error_level)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  no_error_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) error_push |-> error_in_ready)
  else $error("%m: error verdict queue overflow");

  list_taken_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) list_ready |-> (drain_state_q == DRAIN_IDLE))
  else $error("%m: list taken during a walk");
`endif

endmodule
