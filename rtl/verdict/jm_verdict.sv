// =============================================================================
// jm_verdict.sv : per-port reordering, post-discard and trailers
// =============================================================================

module jm_verdict
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG           = JM_CFG_FULL,
    parameter type     msg_t         = verdict_msg_t,
    parameter type     capture_t     = capture_req_t,
    parameter type     release_req_t = release_t
) (
    input logic clk,
    input logic rst_n,

    // Verdicts from the engines
    input  logic [CFG.num_engines-1:0] verdict_valid,
    output logic [CFG.num_engines-1:0] verdict_ready,
    input  msg_t [CFG.num_engines-1:0] verdict,

    // Verdicts of packets that ended without a thread
    input  logic error_valid,
    output logic error_ready,
    input  msg_t error,

    // Kept packets toward capture
    output logic     [CAPTURE_LANES-1:0] capture_valid,
    input  logic     [CAPTURE_LANES-1:0] capture_ready,
    output capture_t [CAPTURE_LANES-1:0] capture,

    // Dropped packets back to the packet buffer
    output logic         [CAPTURE_LANES-1:0] release_valid,
    input  logic         [CAPTURE_LANES-1:0] release_ready,
    output release_req_t [CAPTURE_LANES-1:0] release_req
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned SOURCES = NE + 1;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SLOT_W = (IDS > 1) ? $clog2(IDS) : 1;
  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_LEVEL_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PORT_IW = (NP > 1) ? $clog2(NP) : 1;

  // Stored per packet, only what the trailer and release need
  typedef struct packed {
    pkt_id_t                       id;
    cell_t                         first_cell;
    logic [CELL_IDX_W-1:0]         cell_count;
    len_t                          length;
    time_t                         mac_time;
    logic                          flow_valid;
    logic [RING_W-1:0]             hash_ring;
    verdict_t                      verdict;
    flow_index_t                   flow_index;
    logic                          new_flow;
    logic                          transient;
    reg_t [NUM_PACKET_GLOBALS-1:0] globals;
  } entry_t;

  localparam int unsigned STORE_W = $bits(entry_t);

  // One released packet, kept or dropped
  typedef struct packed {
    logic         keep;
    capture_t     capture;
    release_req_t release_item;
  } outcome_t;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  logic [SOURCES-1:0] source_in_valid;
  logic [SOURCES-1:0] source_in_ready;
  msg_t [SOURCES-1:0] source_in;
  logic [SOURCES-1:0] source_valid;
  logic [SOURCES-1:0] source_ready;
  msg_t [SOURCES-1:0] source;

  always_comb begin
    for (int unsigned engine = 0; engine < NE; engine++) begin
      source_in_valid[engine] = verdict_valid[engine];
      source_in[engine]       = verdict[engine];
      verdict_ready[engine]   = source_in_ready[engine];
    end
    source_in_valid[NE] = error_valid;
    source_in[NE]       = error;
    error_ready         = source_in_ready[NE];
  end

  for (genvar index = 0; index < SOURCES; index++) begin : g_source
    jm_reg_slice #(
        .T(msg_t)
    ) u_slice (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (source_in_valid[index]),
        .in_ready (source_in_ready[index]),
        .in_data  (source_in[index]),
        .out_valid(source_valid[index]),
        .out_ready(source_ready[index]),
        .out_data (source[index])
    );
  end

  // ===========================================================================
  // Per-port table writes
  // ===========================================================================

  // Each port table takes one verdict per cycle, round robin over the sources
  logic [NP-1:0][SOURCES-1:0] port_request;
  logic [NP-1:0][SOURCES-1:0] port_grant;
  logic [NP-1:0]              port_grant_valid;

  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      for (int unsigned index = 0; index < SOURCES; index++) begin
        port_request[port][index] = source_valid[index]
            && (32'(source[index].packet.id[PKT_ID_W-1 -: PORT_W]) == port);
      end
    end
    source_ready = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      source_ready |= port_grant[port];
    end
  end

  // ===========================================================================
  // Per-port tables and in-order release
  // ===========================================================================

  logic     [NP-1:0]                  out_push;
  outcome_t [NP-1:0]                  out_item;
  logic     [NP-1:0]                  out_valid;
  logic     [NP-1:0]                  out_pop;
  outcome_t [NP-1:0]                  out_head;
  logic     [NP-1:0][OUT_LEVEL_W-1:0] out_level;

  for (genvar port = 0; port < NP; port++) begin : g_port

    logic   [                              SOURCES-1:0] grant;
    logic   [SOURCES > 1 ? $clog2(SOURCES) - 1 : 0 : 0] grant_index;
    msg_t                                               granted;
    entry_t                                             write_entry;
    logic   [                               SLOT_W-1:0] write_slot;
    logic                                               write_enable;
    entry_t                                             write_entry_q;
    logic   [                               SLOT_W-1:0] write_slot_q;
    logic                                               write_enable_q;
    seq_t                                               write_seq_q;
    logic   [                                  IDS-1:0] valid_q;
    seq_t                                               next_seq_q;
    seq_t                                               after_seq_q;
    logic                                               head_valid_q;
    logic                                               head_valid_next;
    logic   [                               SLOT_W-1:0] read_slot;
    logic   [                               SLOT_W-1:0] after_slot;
    logic                                               read_fire;
    logic                                               read_pending_q;
    logic   [                              STORE_W-1:0] read_word;
    entry_t                                             read_entry;
    logic                                               out_ready;
    len_t                                               captured_length;
    ring_t                                              ring;

    jm_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (port_request[port]),
        .advance    (1'b1),
        .grant      (grant),
        .grant_valid(port_grant_valid[port]),
        .grant_index(grant_index)
    );

    assign port_grant[port] = grant;
    assign granted = source[grant_index];

    // Table entry
    always_comb begin
      write_entry.id         = granted.packet.id;
      write_entry.first_cell = granted.packet.first_cell;
      write_entry.cell_count = granted.packet.cell_count;
      write_entry.length     = granted.packet.length;
      write_entry.mac_time   = granted.packet.mac_time;
      write_entry.flow_valid = granted.packet.parse.flow_valid;
      write_entry.hash_ring  = granted.packet.parse.sym_hash[RING_W-1:0];
      write_entry.verdict    = granted.verdict;
      write_entry.flow_index = granted.flow_index;
      write_entry.new_flow   = granted.new_flow;
      write_entry.transient  = granted.transient;
      write_entry.globals    = granted.globals;
    end

    // The slot is the sequence number modulo the pool size. At most one pool
    // of packets is outstanding per port, so slots never collide.
    assign write_enable = port_grant_valid[port];
    assign write_slot   = granted.packet.seq[SLOT_W-1:0];

    // Table write stage
    // The granted verdict is registered before it reaches the slot bits and
    // the table, so that the source select and the slot decode fall in
    // separate cycles.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_enable_q <= 1'b0;
      end else begin
        write_enable_q <= write_enable;
      end
    end

    always_ff @(posedge clk) begin
      write_entry_q <= write_entry;
      write_slot_q  <= write_slot;
      write_seq_q   <= granted.packet.seq;
    end
    assign read_slot  = next_seq_q[SLOT_W-1:0];
    assign after_slot = after_seq_q[SLOT_W-1:0];

    // Read the next packet in sequence when the output queue has room
    assign read_fire  = head_valid_q && ((32'(out_level[port]) + 32'(read_pending_q)) < OUT_DEPTH);

    // Head slot state for the next cycle
    // The slot bits are looked up a cycle ahead, from the slot that will be
    // the head, so that the wide slot select stays off the release path.
    always_comb begin
      if (read_fire) begin
        head_valid_next = valid_q[after_slot] || (write_enable_q && (write_slot_q == after_slot));
      end else begin
        head_valid_next = head_valid_q || (write_enable_q && (write_slot_q == read_slot));
      end
    end

    jm_ram_1r1w #(
        .DEPTH(IDS),
        .WIDTH(STORE_W)
    ) u_table (
        .clk  (clk),
        .we   (write_enable_q),
        .waddr(write_slot_q),
        .wdata(STORE_W'(write_entry_q)),
        .re   (read_fire),
        .raddr(read_slot),
        .rdata(read_word)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q        <= '0;
        next_seq_q     <= '0;
        after_seq_q    <= seq_t'(1);
        head_valid_q   <= 1'b0;
        read_pending_q <= 1'b0;
      end else begin
        if (write_enable_q) begin
          valid_q[write_slot_q] <= 1'b1;
        end
        if (read_fire) begin
          valid_q[read_slot] <= 1'b0;
          next_seq_q         <= after_seq_q;
          after_seq_q        <= after_seq_q + 1'b1;
        end
        head_valid_q   <= head_valid_next;
        read_pending_q <= read_fire;
      end
    end

    // Outcome
    assign read_entry = entry_t'(read_word);
    assign captured_length = (read_entry.verdict.snap_length < read_entry.length)
        ? read_entry.verdict.snap_length : read_entry.length;
    assign ring = read_entry.verdict.ring_from_hash
        ? (read_entry.hash_ring & RING_W'(NR - 1)) : read_entry.verdict.ring;

    always_comb begin
      out_item[port].keep = read_entry.verdict.keep;
      out_item[port].capture.id = read_entry.id;
      out_item[port].capture.first_cell = read_entry.first_cell;
      out_item[port].capture.cell_count = read_entry.cell_count;
      out_item[port].capture.ring = ring;
      out_item[port].capture.captured_length = captured_length;
      out_item[port].capture.trailer.globals = read_entry.globals;
      out_item[port].capture.trailer.mac_time = read_entry.mac_time;
      out_item[port].capture.trailer.flow_index    = read_entry.flow_valid
          ? 24'(read_entry.flow_index) : 24'hFFFFFF;
      out_item[port].capture.trailer.wire_length = read_entry.length;
      out_item[port].capture.trailer.captured_length = captured_length;
      out_item[port].capture.trailer.port = read_entry.id[PKT_ID_W-1-:PORT_W];
      out_item[port].capture.trailer.flags = '{
          new_flow: read_entry.new_flow,
          transient: read_entry.transient,
          flow_valid: read_entry.flow_valid,
          explicit_verdict: read_entry.verdict.explicit_verdict,
          reason: read_entry.verdict.reason,
          ring_from_hash: read_entry.verdict.ring_from_hash,
          reserved: 2'b00
      };
      out_item[port].release_item.id = read_entry.id;
      out_item[port].release_item.first_cell = read_entry.first_cell;
      out_item[port].release_item.cell_count = read_entry.cell_count;
    end

    assign out_push[port] = read_pending_q;

    jm_fifo #(
        .T    (outcome_t),
        .DEPTH(OUT_DEPTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[port]),
        .in_ready (out_ready),
        .in_data  (out_item[port]),
        .out_valid(out_valid[port]),
        .out_ready(out_pop[port]),
        .out_data (out_head[port]),
        .level    (out_level[port])
    );

`ifndef SYNTHESIS
    write_to_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n) write_enable_q |-> !valid_q[write_slot_q])
    else $error("%m: verdict for sequence %0d lands on an occupied slot", write_seq_q);

    write_inside_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_enable_q |-> (32'(seq_t'(write_seq_q - next_seq_q)) < IDS))
    else $error("%m: sequence %0d outside the window at %0d", write_seq_q, next_seq_q);

    output_never_overflows :
    assert property (@(posedge clk) disable iff (!rst_n) out_push[port] |-> out_ready)
    else $error("%m: outcome queue overflow");

    head_valid_tracks_slot :
    assert property (@(posedge clk) disable iff (!rst_n) head_valid_q == valid_q[read_slot])
    else $error("%m: head slot state out of step");

    released_in_sequence :
    assert property (@(posedge clk) disable iff (!rst_n) read_fire |=> (next_seq_q == $past(
        next_seq_q
    ) + 1'b1))
    else $error("%m: release order broken");
`endif

  end

  // ===========================================================================
  // Lane assignment
  // ===========================================================================

  // Up to two kept and two dropped packets per cycle, at most one per port.
  // The start port rotates so that no port waits behind the others.
  logic         [CAPTURE_LANES-1:0] capture_in_valid;
  logic         [CAPTURE_LANES-1:0] capture_in_ready;
  capture_t     [CAPTURE_LANES-1:0] capture_in;
  logic         [CAPTURE_LANES-1:0] release_in_valid;
  logic         [CAPTURE_LANES-1:0] release_in_ready;
  release_req_t [CAPTURE_LANES-1:0] release_in;
  logic         [      PORT_IW-1:0] start_port_q;

  always_comb begin
    int unsigned captures;
    int unsigned releases;
    int unsigned port;
    captures         = 0;
    releases         = 0;
    capture_in_valid = '0;
    release_in_valid = '0;
    capture_in       = '0;
    release_in       = '0;
    out_pop          = '0;
    for (int unsigned step = 0; step < NP; step++) begin
      port = 32'(start_port_q) + step;
      if (port >= NP) begin
        port -= NP;
      end
      if (out_valid[port]) begin
        if (out_head[port].keep) begin
          if (captures < CAPTURE_LANES) begin
            if (capture_in_ready[captures]) begin
              capture_in_valid[captures] = 1'b1;
              capture_in[captures]       = out_head[port].capture;
              out_pop[port]              = 1'b1;
            end
            captures++;
          end
        end else begin
          if (releases < CAPTURE_LANES) begin
            if (release_in_ready[releases]) begin
              release_in_valid[releases] = 1'b1;
              release_in[releases]       = out_head[port].release_item;
              out_pop[port]              = 1'b1;
            end
            releases++;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_port_q <= '0;
    end else begin
      start_port_q <= (32'(start_port_q) == NP - 1) ? '0 : start_port_q + 1'b1;
    end
  end

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane
    jm_reg_slice #(
        .T(capture_t)
    ) u_capture (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (capture_in_valid[lane]),
        .in_ready (capture_in_ready[lane]),
        .in_data  (capture_in[lane]),
        .out_valid(capture_valid[lane]),
        .out_ready(capture_ready[lane]),
        .out_data (capture[lane])
    );

    jm_reg_slice #(
        .T(release_req_t)
    ) u_release (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (release_in_valid[lane]),
        .in_ready (release_in_ready[lane]),
        .in_data  (release_in[lane]),
        .out_valid(release_valid[lane]),
        .out_ready(release_ready[lane]),
        .out_data (release_req[lane])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert ((NR & (NR - 1)) == 0)
    else $fatal(1, "%m: ring count %0d is not a power of two", NR);
    assert (NP <= MAX_PORTS)
    else $fatal(1, "%m: %0d ports exceed the ID field", NP);
  end

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane_checks
    capture_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        capture_valid[lane] && !capture_ready[lane] |=> capture_valid[lane] && $stable(
        capture[lane]
    ))
    else $error("%m: capture lane %0d changed before it was taken", lane);

    release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[lane] && !release_ready[lane] |=> release_valid[lane] && $stable(
        release_req[lane]
    ))
    else $error("%m: release lane %0d changed before it was taken", lane);

    captured_within_wire :
    assert property (@(posedge clk) disable iff (!rst_n)
        capture_valid[lane] |-> capture[lane].captured_length <= capture[lane].trailer.wire_length)
    else $error("%m: captured length past the wire length");
  end

  for (genvar index = 0; index < SOURCES; index++) begin : g_source_checks
    source_to_own_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[index] |-> (32'(source[index].packet.id[PKT_ID_W-1 -: PORT_W]) < NP))
    else $error("%m: verdict for port outside the configuration");
  end
`endif

endmodule
