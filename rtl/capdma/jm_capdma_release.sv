// =============================================================================
// jm_capdma_release.sv : refused and copied packets back to the buffer
// =============================================================================

// FIFO levels are left open where only the handshake is used
/* verilator lint_off PINCONNECTEMPTY */

module jm_capdma_release
  import jm_pkg::*;
  import jm_capdma_pkg::*;
#(
    parameter  jm_cfg_t     CFG           = JM_CFG_FULL,
    parameter  type         release_req_t = release_t,
    localparam int unsigned LANES         = ADMIT_LANES
) (
    input logic clk,
    input logic rst_n,

    // Admission decisions
    input logic    [LANES-1:0]               decided,
    input logic    [LANES-1:0]               decided_admit,
    input logic    [LANES-1:0][SOURCE_W-1:0] decided_source,
    input record_t [LANES-1:0]               decided_record,

    // Packets copied by the copy engine
    input  logic         copy_release_valid,
    output logic         copy_release_ready,
    input  release_req_t copy_release,

    // Toward the packet buffer, one per capture lane
    output logic         [CAPTURE_LANES-1:0] release_valid,
    input  logic         [CAPTURE_LANES-1:0] release_ready,
    output release_req_t [CAPTURE_LANES-1:0] release_req
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  // Every packet ID of the block can wait here at once
  localparam int unsigned DROP_DEPTH = CFG.num_ports * CFG.ids_per_port;

  // ===========================================================================
  // Releases
  // ===========================================================================

  logic         [CAPTURE_LANES-1:0] drop_push;
  logic         [CAPTURE_LANES-1:0] drop_in_ready;
  logic         [CAPTURE_LANES-1:0] drop_valid;
  logic         [CAPTURE_LANES-1:0] drop_pop;
  release_req_t [CAPTURE_LANES-1:0] drop_head;
  release_req_t [CAPTURE_LANES-1:0] drop_item;
  logic                             done_valid;
  logic                             done_pop;
  release_req_t                     done_head;
  logic         [CAPTURE_LANES-1:0] out_in_valid;
  logic         [CAPTURE_LANES-1:0] out_in_ready;
  release_req_t [CAPTURE_LANES-1:0] out_in;

  // A refused capture is released on the lane it came in on
  always_comb begin
    drop_push = '0;
    drop_item = '0;
    for (int unsigned index = 0; index < LANES; index++) begin
      if (decided[index] && (32'(decided_source[index]) < CAPTURE_LANES)
          && !decided_admit[index]) begin
        drop_push[decided_source[index][0]] = 1'b1;
        drop_item[decided_source[index][0]] = '{
            id: decided_record[index].id,
            first_cell: decided_record[index].first_cell,
            cell_count: decided_record[index].cell_count
        };
      end
    end
  end

  for (genvar index = 0; index < CAPTURE_LANES; index++) begin : g_drop
    jm_fifo #(
        .T    (release_req_t),
        .DEPTH(DROP_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (drop_push[index]),
        .in_ready (drop_in_ready[index]),
        .in_data  (drop_item[index]),
        .out_valid(drop_valid[index]),
        .out_ready(drop_pop[index]),
        .out_data (drop_head[index]),
        .level    ()
    );
  end

  jm_fifo #(
      .T    (release_req_t),
      .DEPTH(2)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_release_valid),
      .in_ready (copy_release_ready),
      .in_data  (copy_release),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .level    ()
  );

  always_comb begin
    logic done_taken;
    done_taken   = 1'b0;
    out_in_valid = '0;
    out_in       = '0;
    drop_pop     = '0;
    done_pop     = 1'b0;
    for (int unsigned index = 0; index < CAPTURE_LANES; index++) begin
      if (drop_valid[index]) begin
        out_in_valid[index] = 1'b1;
        out_in[index]       = drop_head[index];
        drop_pop[index]     = out_in_ready[index];
      end else if (done_valid && !done_taken) begin
        out_in_valid[index] = 1'b1;
        out_in[index]       = done_head;
        done_pop            = out_in_ready[index];
        done_taken          = 1'b1;
      end
    end
  end

  for (genvar index = 0; index < CAPTURE_LANES; index++) begin : g_release
    jm_reg_slice #(
        .T(release_req_t)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_in_valid[index]),
        .in_ready (out_in_ready[index]),
        .in_data  (out_in[index]),
        .out_valid(release_valid[index]),
        .out_ready(release_ready[index]),
        .out_data (release_req[index])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  drop_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) (drop_push & ~drop_in_ready) == '0)
  else $error("%m: release queue overflow");
`endif

endmodule
