// =============================================================================
// jm_verdict_fv.sv : verdict release proof harness
// =============================================================================

module jm_verdict_fv
  import jm_pkg::*;
#(
    parameter int unsigned BOUND = 16
) (
    input logic clk,
    input logic rst_n,

    input logic    [1:0] source_valid,
    input pkt_id_t [1:0] source_id,
    input seq_t    [1:0] source_seq,
    input logic    [1:0] source_keep,
    input logic [CAPTURE_LANES-1:0] capture_ready,
    input logic [CAPTURE_LANES-1:0] release_ready
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned SOURCES = CFG.num_engines + 1;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Only the packet ID, sequence number and keep bit steer a verdict. The
  // other fields are carried to the outputs unchanged and are tied off.
  verdict_msg_t [SOURCES-1:0] source;
  logic                       verdict_valid;
  verdict_msg_t               verdict;
  logic                       error_valid;
  verdict_msg_t               error;

  always_comb begin
    for (int unsigned index = 0; index < SOURCES; index++) begin
      source[index]              = '0;
      source[index].packet.id    = source_id[index];
      source[index].packet.seq   = source_seq[index];
      source[index].verdict.keep = source_keep[index];
    end
  end

  assign verdict_valid = source_valid[0];
  assign verdict       = source[0];
  assign error_valid   = source_valid[1];
  assign error         = source[1];

  logic                             verdict_ready;
  logic                             error_ready;
  logic         [CAPTURE_LANES-1:0] capture_valid;
  capture_req_t [CAPTURE_LANES-1:0] capture;
  logic         [CAPTURE_LANES-1:0] release_valid;
  release_t     [CAPTURE_LANES-1:0] release_req;

  jm_verdict #(
      .CFG(CFG)
  ) u_verdict (
      .clk          (clk),
      .rst_n        (rst_n),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict      (verdict),
      .error_valid  (error_valid),
      .error_ready  (error_ready),
      .error        (error),
      .capture_valid(capture_valid),
      .capture_ready(capture_ready),
      .capture      (capture),
      .release_valid(release_valid),
      .release_ready(release_ready),
      .release_req  (release_req)
  );

  // ===========================================================================
  // Shadow
  // ===========================================================================

  // Uninitialized registers that never change stand for any constant
  logic       watch_port_q;
  logic [2:0] watch_slot_q;

  always_ff @(posedge clk) begin
    watch_port_q <= watch_port_q;
    watch_slot_q <= watch_slot_q;
  end

  logic [      SOURCES-1:0] source_ready;
  logic [      SOURCES-1:0] source_well_formed;
  logic [      SOURCES-1:0] source_fresh;
  logic [      SOURCES-1:0] source_id_unique;
  logic                     sources_distinct;
  logic [CAPTURE_LANES-1:0] capture_fire;
  logic [CAPTURE_LANES-1:0] capture_known;
  logic [CAPTURE_LANES-1:0] release_fire;
  logic [CAPTURE_LANES-1:0] release_known;
  logic                     lanes_distinct;
  logic                     watch_waiting;
  logic [              5:0] watch_wait;

  assign source_ready = {error_ready, verdict_ready};

  jm_verdict_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk               (clk),
      .rst_n             (rst_n),
      .source_valid      (source_valid),
      .source_ready      (source_ready),
      .source            (source),
      .capture_valid     (capture_valid),
      .capture_ready     (capture_ready),
      .capture           (capture),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .watch_port        (watch_port_q),
      .watch_slot        (watch_slot_q),
      .source_well_formed(source_well_formed),
      .source_fresh      (source_fresh),
      .source_id_unique  (source_id_unique),
      .sources_distinct  (sources_distinct),
      .capture_fire      (capture_fire),
      .capture_known     (capture_known),
      .release_fire      (release_fire),
      .release_known     (release_known),
      .lanes_distinct    (lanes_distinct),
      .watch_waiting     (watch_waiting),
      .watch_wait        (watch_wait)
  );

  // ===========================================================================
  // Environment
  // ===========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end else begin
      assume (rst_n);
    end
  end

  // Offers are well formed and held until taken
  always_comb begin
    if (rst_n) begin
      assume (sources_distinct);
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (source_valid[index]) begin
          assume (source_well_formed[index]);
          assume (source_fresh[index]);
          assume (source_id_unique[index]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started_q && rst_n && $past(rst_n)) begin
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if ($past(source_valid[index] && !source_ready[index])) begin
          assume (source_valid[index] && (source[index] == $past(source[index])));
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      one_outcome_per_packet_per_cycle : assert (lanes_distinct);
      packet_released_within_bound : assert (watch_wait <= 6'(BOUND));
    end
  end

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane
    always_ff @(posedge clk) begin
      if (rst_n && capture_fire[lane]) begin
        capture_of_kept_packet : assert (capture_known[lane]);
      end
      if (rst_n && release_fire[lane]) begin
        release_of_dropped_packet : assert (release_known[lane]);
      end
    end
  end

endmodule
