// =============================================================================
// jm_parse_fv.sv : parser ordering proof harness
// =============================================================================

module jm_parse_fv
  import jm_pkg::*;
#(
    parameter int unsigned BOUND = 24
) (
    input logic clk,
    input logic rst_n,

    input logic    [1:0]      header_valid,
    input logic    [1:0][1:0] header_index,
    input logic    [1:0]      frame_end_valid,
    input logic    [1:0]      frame_end_accepted,
    input pkt_id_t [1:0]      frame_end_id,
    input seq_t    [1:0]      frame_end_seq,
    input logic               lookup_ready,
    input logic    [1:0]      bypass_ready
);

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;

  // ===========================================================================
  // Unit under proof
  // ===========================================================================

  // Header bytes, times and lengths are tied off. Only the flow-valid bit of
  // the parse result steers a packet, and it is a free cut point instead.
  header_beat_t [NP-1:0] header;
  frame_end_t   [NP-1:0] frame_end;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      header[port]               = '0;
      header[port].index         = header_index[port];
      frame_end[port]            = '0;
      frame_end[port].accepted   = frame_end_accepted[port];
      frame_end[port].packet.id  = frame_end_id[port];
      frame_end[port].packet.seq = frame_end_seq[port];
    end
  end

  logic        [NP-1:0] bypass_valid;
  pkt_t        [NP-1:0] bypass;
  logic                 lookup_valid;
  lookup_req_t          lookup;
  logic                 oldest_valid;
  time_t                oldest_time;

  jm_parse #(
      .CFG(CFG)
  ) u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .lookup_valid   (lookup_valid),
      .lookup_ready   (lookup_ready),
      .lookup         (lookup),
      .bypass_valid   (bypass_valid),
      .bypass_ready   (bypass_ready),
      .bypass         (bypass),
      .oldest_valid   (oldest_valid),
      .oldest_time    (oldest_time)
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

  logic [NP-1:0] arrival;
  logic [NP-1:0] arrival_well_formed;
  logic [NP-1:0] arrival_slot_free;
  logic [NP-1:0] arrival_id_unique;
  logic          lookup_fire;
  logic          lookup_known;
  logic          lookup_in_order;
  logic [NP-1:0] bypass_fire;
  logic [NP-1:0] bypass_known;
  logic          watch_pending;
  logic [   5:0] watch_wait;

  jm_parse_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                (clk),
      .rst_n              (rst_n),
      .frame_end_valid    (frame_end_valid),
      .frame_end          (frame_end),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup_packet      (lookup.packet),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .watch_port         (watch_port_q),
      .watch_slot         (watch_slot_q),
      .arrival            (arrival),
      .arrival_well_formed(arrival_well_formed),
      .arrival_slot_free  (arrival_slot_free),
      .arrival_id_unique  (arrival_id_unique),
      .lookup_fire        (lookup_fire),
      .lookup_known       (lookup_known),
      .lookup_in_order    (lookup_in_order),
      .bypass_fire        (bypass_fire),
      .bypass_known       (bypass_known),
      .watch_pending      (watch_pending),
      .watch_wait         (watch_wait)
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

  always_comb begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NP; port++) begin
        if (arrival[port]) begin
          assume (arrival_well_formed[port]);
          assume (arrival_slot_free[port]);
          assume (arrival_id_unique[port]);
        end
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (lookup_fire) begin
        lookup_of_waiting_packet : assert (lookup_known);
        lookup_in_arrival_order : assert (lookup_in_order);
      end
      packet_leaves_within_bound : assert (watch_wait <= 6'(BOUND));
    end
  end

  for (genvar port = 0; port < NP; port++) begin : g_port
    always_ff @(posedge clk) begin
      if (rst_n && bypass_fire[port]) begin
        bypass_of_waiting_packet : assert (bypass_known[port]);
      end
    end
  end

endmodule
