// =============================================================================
// jm_verdict.sv : per-port reordering, post-discard and trailers
// =============================================================================

/* verilator lint_off PINCONNECTEMPTY */

module jm_verdict
  import jm_pkg::*;
  import jm_verdict_pkg::*;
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
  localparam int unsigned LANE_PORTS = (NP + CAPTURE_LANES - 1) / CAPTURE_LANES;

  localparam int unsigned STORE_W = $bits(verdict_entry_t);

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

  assign source_in_valid = {error_valid, verdict_valid};
  assign source_in       = {error, verdict};
  assign verdict_ready   = source_in_ready[NE-1:0];
  assign error_ready     = source_in_ready[NE];

  for (genvar index = 0; index < SOURCES; index++) begin : g_source
    jm_verdict_input #(
        .T(msg_t)
    ) u_input (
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

    logic           [SOURCES-1:0] grant;
    msg_t                         granted;
    verdict_entry_t               write_entry;
    logic           [ SLOT_W-1:0] write_slot;
    logic                         write_enable;
    verdict_entry_t               write_entry_q;
    logic           [ SLOT_W-1:0] write_slot_q;
    logic                         write_enable_q;
    seq_t                         write_seq_q;
    logic           [    IDS-1:0] valid_q;
    seq_t                         next_seq_q;
    seq_t                         after_seq_q;
    logic                         head_valid_q;
    logic                         head_valid_next;
    logic           [ SLOT_W-1:0] read_slot;
    logic           [ SLOT_W-1:0] after_slot;
    logic                         read_fire;
    logic                         read_pending_q;
    logic           [STORE_W-1:0] read_word;
    verdict_entry_t               read_entry;
    logic                         out_ready;
    len_t                         captured_length;
    ring_t                        ring;

    jm_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (port_request[port]),
        .advance    (1'b1),
        .grant      (grant),
        .grant_valid(port_grant_valid[port]),
        .grant_index()
    );

    assign port_grant[port] = grant;
    always_comb begin
      granted = '0;
      for (int unsigned index = 0; index < SOURCES; index++) begin
        granted |= grant[index] ? source[index] : '0;
      end
    end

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
      write_entry.bank       = granted.bank;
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
    assign read_entry = verdict_entry_t'(read_word);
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
          bank: read_entry.bank,
          reserved: 1'b0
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

    // Sequence number of each stored verdict, kept for the checks below.
    // They sample no history with $past, which Verilator 5.052 shares
    // between the iterations of a generate loop.
    seq_t stored_seq     [IDS];
    seq_t released_seq_q;
    logic released_any_q;

    always_ff @(posedge clk) begin
      if (write_enable_q) begin
        stored_seq[write_slot_q] <= write_seq_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        released_any_q <= 1'b0;
        released_seq_q <= '0;
      end else if (read_fire) begin
        released_any_q <= 1'b1;
        released_seq_q <= stored_seq[read_slot];
      end
    end

    head_holds_next_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_fire |-> (stored_seq[read_slot] == next_seq_q))
    else
      $error("%m: head slot holds sequence %0d, expected %0d", stored_seq[read_slot], next_seq_q);

    released_in_sequence :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_fire |-> (stored_seq[read_slot] == (released_any_q ? seq_t'(released_seq_q + 1'b1) : '0)))
    else $error("%m: sequence %0d released after %0d", stored_seq[read_slot], released_seq_q);
`endif

  end

  // ===========================================================================
  // Lane assignment
  // ===========================================================================

  // Port p always leaves on lane p mod CAPTURE_LANES, kept packets on the
  // capture lane and dropped ones on the release lane. Each lane then keeps
  // the sequence order of its ports whatever its consumer's ready does, which
  // a lane shared by all ports could not under back-pressure.
  logic         [CAPTURE_LANES-1:0] capture_in_valid;
  logic         [CAPTURE_LANES-1:0] capture_in_ready;
  capture_t     [CAPTURE_LANES-1:0] capture_in;
  logic         [CAPTURE_LANES-1:0] release_in_valid;
  logic         [CAPTURE_LANES-1:0] release_in_ready;
  release_req_t [CAPTURE_LANES-1:0] release_in;

  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_assign

    logic         [LANE_PORTS-1:0] keep_request;
    logic         [LANE_PORTS-1:0] drop_request;
    logic         [LANE_PORTS-1:0] keep_grant;
    logic         [LANE_PORTS-1:0] drop_grant;
    capture_t     [LANE_PORTS-1:0] member_capture;
    release_req_t [LANE_PORTS-1:0] member_release;
    capture_t                      granted_capture;
    release_req_t                  granted_release;

    // Ports of the lane
    for (genvar member = 0; member < LANE_PORTS; member++) begin : g_member
      localparam int unsigned PORT = lane + CAPTURE_LANES * member;
      if (PORT < NP) begin : g_used
        assign keep_request[member] = out_valid[PORT] && out_head[PORT].keep;
        assign drop_request[member] = out_valid[PORT] && !out_head[PORT].keep;
        assign member_capture[member] = out_head[PORT].capture;
        assign member_release[member] = out_head[PORT].release_item;
        assign out_pop[PORT] = (keep_grant[member] && capture_in_ready[lane])
            || (drop_grant[member] && release_in_ready[lane]);
      end else begin : g_none
        assign keep_request[member]   = 1'b0;
        assign drop_request[member]   = 1'b0;
        assign member_capture[member] = '0;
        assign member_release[member] = '0;
      end
    end

    jm_rr_arb #(
        .N(LANE_PORTS)
    ) u_keep_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (keep_request),
        .advance    (capture_in_ready[lane]),
        .grant      (keep_grant),
        .grant_valid(capture_in_valid[lane]),
        .grant_index()
    );

    jm_rr_arb #(
        .N(LANE_PORTS)
    ) u_drop_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (drop_request),
        .advance    (release_in_ready[lane]),
        .grant      (drop_grant),
        .grant_valid(release_in_valid[lane]),
        .grant_index()
    );

    // Granted heads
    always_comb begin
      granted_capture = '0;
      granted_release = '0;
      for (int unsigned member = 0; member < LANE_PORTS; member++) begin
        granted_capture |= keep_grant[member] ? member_capture[member] : '0;
        granted_release |= drop_grant[member] ? member_release[member] : '0;
      end
    end

    assign capture_in[lane] = granted_capture;
    assign release_in[lane] = granted_release;

  end

  // Lane registers
  // Two-entry FIFOs rather than skid slices, so that the lane's ready input
  // moves only the read pointer and the level. In a skid slice it selects
  // the D pin of every data register, which the long path through the lane
  // arbiter shares, and the hold delay it needs would land on that path.
  for (genvar lane = 0; lane < CAPTURE_LANES; lane++) begin : g_lane
    jm_fifo #(
        .T    (capture_t),
        .DEPTH(2)
    ) u_capture (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (capture_in_valid[lane]),
        .in_ready (capture_in_ready[lane]),
        .in_data  (capture_in[lane]),
        .out_valid(capture_valid[lane]),
        .out_ready(capture_ready[lane]),
        .out_data (capture[lane]),
        .level    ()
    );

    jm_fifo #(
        .T    (release_req_t),
        .DEPTH(2)
    ) u_release (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (release_in_valid[lane]),
        .in_ready (release_in_ready[lane]),
        .in_data  (release_in[lane]),
        .out_valid(release_valid[lane]),
        .out_ready(release_ready[lane]),
        .out_data (release_req[lane]),
        .level    ()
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
