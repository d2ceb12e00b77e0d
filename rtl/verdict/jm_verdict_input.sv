// =============================================================================
// jm_verdict_input.sv : verdict input register, two entries deep
// =============================================================================

module jm_verdict_input #(
    parameter type T = logic [7:0]
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned HOLD = 2;

  logic            arrival_valid_q;
  T                arrival_q;
  logic [HOLD-1:0] hold_valid_q;
  T     [HOLD-1:0] hold_q;
  logic            push;
  logic            pop;

  // Ready whenever at most one entry is held. It comes from registers
  // alone, as a registered ready would, so the port sees no path from the
  // grant.
  assign in_ready = !(hold_valid_q[1] || (hold_valid_q[0] && arrival_valid_q)) && rst_n;
  assign push     = in_valid && in_ready;

  // Arrival register
  // The input is registered in every cycle with no logic before the D pin,
  // so that its hold delay sits on a path of its own. A D pin shared with
  // the grant would put those buffers on the grant's path.
  always_ff @(posedge clk) begin
    arrival_q <= in_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrival_valid_q <= 1'b0;
    end else begin
      arrival_valid_q <= push;
    end
  end

  // Head, oldest entry first
  assign out_valid = hold_valid_q[0] || arrival_valid_q;
  assign out_data  = hold_valid_q[0] ? hold_q[0] : arrival_q;
  assign pop       = out_valid && out_ready;

  // Hold entries
  // An arrival that is not taken moves into the first free entry, and a
  // taken head is replaced by the next entry.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= '0;
    end else if (pop) begin
      hold_valid_q[0] <= hold_valid_q[0] && (hold_valid_q[1] || arrival_valid_q);
      hold_valid_q[1] <= 1'b0;
    end else begin
      hold_valid_q[0] <= hold_valid_q[0] || arrival_valid_q;
      hold_valid_q[1] <= hold_valid_q[1] || (hold_valid_q[0] && arrival_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (pop || !hold_valid_q[0]) begin
      hold_q[0] <= hold_valid_q[1] ? hold_q[1] : arrival_q;
    end
    if (!hold_valid_q[1]) begin
      hold_q[1] <= arrival_q;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("%m: in_ready high in reset");

  second_behind_first :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q[1] |-> hold_valid_q[0])
  else $error("%m: second hold entry without a first");

  at_most_two_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !(hold_valid_q[1] && arrival_valid_q))
  else $error("%m: arrival with both hold entries full");

  output_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("%m: output changed before it was taken");

  input_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(in_valid))
  else $error("%m: in_valid unknown");

  output_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(out_ready))
  else $error("%m: out_ready unknown");
`endif

endmodule
