// =============================================================================
// jm_reg_slice.sv : two-entry skid buffer, registered outputs
// =============================================================================

module jm_reg_slice #(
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

  logic out_valid_q;
  T     out_data_q;
  logic skid_valid_q;
  T     skid_data_q;
  logic in_ready_q;
  logic push;
  logic advance;
  logic skid_valid_next;

  // in_ready_q leaves reset high, so the slice takes data in the first cycle
  // after reset. The reset holds in_ready low while it lasts.
  assign in_ready = in_ready_q && rst_n;
  assign push    = in_valid && in_ready;
  assign advance = out_ready || !out_valid_q;

  // Output stage takes the skid entry first, then the input
  assign skid_valid_next = advance ? 1'b0 : (skid_valid_q || push);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else begin
      if (advance) begin
        out_valid_q <= skid_valid_q || push;
      end
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (!advance && push) begin
      skid_data_q <= in_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  not_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("%m: in_ready high in reset");

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !skid_valid_q)
  else $error("%m: push with both entries full");

  skid_only_behind_output :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid_q |-> out_valid_q)
  else $error("%m: skid entry without an output entry");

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
