// =============================================================================
// jm_verdict_shadow.sv : verdict bookkeeping for the release properties
// =============================================================================

module jm_verdict_shadow
  import jm_pkg::*;
#(
    parameter jm_cfg_t     CFG    = JM_CFG_PROOF,
    parameter int unsigned WAIT_W = 6
) (
    input logic clk,
    input logic rst_n,

    // Verdict sources: engines, then the error source
    input logic         [CFG.num_engines:0] source_valid,
    input logic         [CFG.num_engines:0] source_ready,
    input verdict_msg_t [CFG.num_engines:0] source,

    // Outcome lanes
    input logic         [CAPTURE_LANES-1:0] capture_valid,
    input logic         [CAPTURE_LANES-1:0] capture_ready,
    input capture_req_t [CAPTURE_LANES-1:0] capture,
    input logic         [CAPTURE_LANES-1:0] release_valid,
    input logic         [CAPTURE_LANES-1:0] release_ready,
    input release_t     [CAPTURE_LANES-1:0] release_req,

    // Watched packet, held constant by the caller
    input logic [$clog2(CFG.num_ports)-1:0]    watch_port,
    input logic [$clog2(CFG.ids_per_port)-1:0] watch_slot,

    // Contract of the verdict sources
    output logic [CFG.num_engines:0] source_well_formed,
    output logic [CFG.num_engines:0] source_fresh,
    output logic [CFG.num_engines:0] source_id_unique,
    output logic                     sources_distinct,

    // Outcomes matched against the verdicts handed in
    output logic [CAPTURE_LANES-1:0] capture_fire,
    output logic [CAPTURE_LANES-1:0] capture_known,
    output logic [CAPTURE_LANES-1:0] release_fire,
    output logic [CAPTURE_LANES-1:0] release_known,
    output logic                     lanes_distinct,

    // Cycles the watched packet has waited at the head with every lane ready
    output logic              watch_waiting,
    output logic [WAIT_W-1:0] watch_wait
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned SOURCES = CFG.num_engines + 1;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SLOT_W = $clog2(IDS);
  localparam int unsigned PORT_IW = $clog2(NP);
  localparam int unsigned OUTCOMES = 2 * CAPTURE_LANES;

  typedef logic [SLOT_W-1:0] slot_t;

  // ===========================================================================
  // Window of each port, one slot per sequence number modulo the pool
  // ===========================================================================

  // A slot is empty, holds a verdict handed in, or is done (its outcome
  // left) while an older sequence number is still open.
  logic  [NP-1:0][ IDS-1:0] delivered_q;
  logic  [NP-1:0][ IDS-1:0] done_q;
  slot_t [NP-1:0][ IDS-1:0] id_q;
  logic  [NP-1:0][ IDS-1:0] keep_q;
  seq_t  [NP-1:0]           base_q;

  // Leading done slots retire at once and open the window
  logic  [NP-1:0][SLOT_W:0] retire_count;
  logic  [NP-1:0][ IDS-1:0] retiring;
  seq_t  [NP-1:0]           base_now;
  always_comb begin
    for (int unsigned port = 0; port < NP; port++) begin
      logic run;
      run = 1'b1;
      retire_count[port] = '0;
      retiring[port] = '0;
      for (int unsigned step = 0; step < IDS; step++) begin
        slot_t slot;
        slot = base_q[port][SLOT_W-1:0] + slot_t'(step);
        run = run && done_q[port][slot];
        retiring[port][slot] = run;
        retire_count[port] += (SLOT_W + 1)'(run);
      end
      base_now[port] = base_q[port] + seq_t'(retire_count[port]);
    end
  end

  // Source contract
  logic [SOURCES-1:0] source_fire;
  always_comb begin
    for (int unsigned index = 0; index < SOURCES; index++) begin
      logic  [PORT_IW-1:0] port;
      slot_t               slot;
      seq_t                offset;
      port = source[index].packet.id[LOCAL_ID_W+:PORT_IW];
      slot = source[index].packet.seq[SLOT_W-1:0];
      offset = source[index].packet.seq - base_now[port];
      source_fire[index] = source_valid[index] && source_ready[index];
      source_well_formed[index] = (32'(source[index].packet.id[PKT_ID_W-1-:PORT_W]) < NP)
          && ((source[index].packet.id[LOCAL_ID_W-1:0] >> SLOT_W) == '0) && (32'(offset) < IDS);
      source_fresh[index] = !delivered_q[port][slot]
          && (!done_q[port][slot] || retiring[port][slot]);
      // The slot scans run only on a valid offer, to keep large builds fast
      source_id_unique[index] = 1'b1;
      if (source_valid[index]) begin
        for (int unsigned other = 0; other < IDS; other++) begin
          if (delivered_q[port][other]
              && (id_q[port][other] == source[index].packet.id[SLOT_W-1:0])) begin
            source_id_unique[index] = 1'b0;
          end
        end
      end
    end
    sources_distinct = 1'b1;
    for (int unsigned first = 0; first < SOURCES; first++) begin
      for (int unsigned second = first + 1; second < SOURCES; second++) begin
        if (source_valid[first] && source_valid[second]
            && (source[first].packet.id[PKT_ID_W-1-:PORT_W]
                == source[second].packet.id[PKT_ID_W-1-:PORT_W])
            && ((source[first].packet.seq == source[second].packet.seq)
                || (source[first].packet.id == source[second].packet.id))) begin
          sources_distinct = 1'b0;
        end
      end
    end
  end

  // Outcome matching, captures first, then releases
  logic    [OUTCOMES-1:0]              outcome_fire;
  pkt_id_t [OUTCOMES-1:0]              outcome_id;
  logic    [OUTCOMES-1:0]              outcome_keep;
  logic    [OUTCOMES-1:0]              outcome_known;
  logic    [OUTCOMES-1:0][PORT_IW-1:0] outcome_port;
  logic    [OUTCOMES-1:0][    IDS-1:0] outcome_match;

  always_comb begin
    for (int unsigned lane = 0; lane < CAPTURE_LANES; lane++) begin
      capture_fire[lane] = capture_valid[lane] && capture_ready[lane];
      release_fire[lane] = release_valid[lane] && release_ready[lane];
      outcome_fire[lane] = capture_fire[lane];
      outcome_id[lane] = capture[lane].id;
      outcome_keep[lane] = 1'b1;
      outcome_fire[CAPTURE_LANES+lane] = release_fire[lane];
      outcome_id[CAPTURE_LANES+lane] = release_req[lane].id;
      outcome_keep[CAPTURE_LANES+lane] = 1'b0;
    end
    for (int unsigned index = 0; index < OUTCOMES; index++) begin
      outcome_port[index]  = outcome_id[index][LOCAL_ID_W+:PORT_IW];
      outcome_known[index] = 1'b0;
      outcome_match[index] = '0;
      if (outcome_fire[index]) begin
        for (int unsigned slot = 0; slot < IDS; slot++) begin
          outcome_match[index][slot] = delivered_q[outcome_port[index]][slot]
              && (id_q[outcome_port[index]][slot] == outcome_id[index][SLOT_W-1:0]);
          if (outcome_match[index][slot] && (keep_q[outcome_port[index]][slot]
              == outcome_keep[index])) begin
            outcome_known[index] = 1'b1;
          end
        end
      end
      outcome_known[index] &= (32'(outcome_id[index][PKT_ID_W-1-:PORT_W]) < NP)
          && ((outcome_id[index][LOCAL_ID_W-1:0] >> SLOT_W) == '0);
    end
    for (int unsigned lane = 0; lane < CAPTURE_LANES; lane++) begin
      capture_known[lane] = outcome_known[lane];
      release_known[lane] = outcome_known[CAPTURE_LANES+lane];
    end
    lanes_distinct = 1'b1;
    for (int unsigned first = 0; first < OUTCOMES; first++) begin
      for (int unsigned second = first + 1; second < OUTCOMES; second++) begin
        if (outcome_fire[first] && outcome_fire[second]
            && (outcome_id[first] == outcome_id[second])) begin
          lanes_distinct = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delivered_q <= '0;
      done_q      <= '0;
      base_q      <= '0;
    end else begin
      for (int unsigned port = 0; port < NP; port++) begin
        done_q[port] <= done_q[port] & ~retiring[port];
        base_q[port] <= base_now[port];
      end
      for (int unsigned index = 0; index < SOURCES; index++) begin
        if (source_fire[index]) begin
          delivered_q[source[index].packet.id[LOCAL_ID_W+:PORT_IW]]
              [source[index].packet.seq[SLOT_W-1:0]] <= 1'b1;
        end
      end
      for (int unsigned index = 0; index < OUTCOMES; index++) begin
        for (int unsigned slot = 0; slot < IDS; slot++) begin
          if (outcome_fire[index] && outcome_match[index][slot]) begin
            delivered_q[outcome_port[index]][slot] <= 1'b0;
            done_q[outcome_port[index]][slot]      <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < SOURCES; index++) begin
      if (source_fire[index]) begin
        id_q[source[index].packet.id[LOCAL_ID_W+:PORT_IW]][source[index].packet.seq[SLOT_W-1:0]]
            <= source[index].packet.id[SLOT_W-1:0];
        keep_q[source[index].packet.id[LOCAL_ID_W+:PORT_IW]][source[index].packet.seq[SLOT_W-1:0]]
            <= source[index].verdict.keep;
      end
    end
  end

  // ===========================================================================
  // Wait of the watched packet
  // ===========================================================================

  // The watched packet waits once its own verdict and every older one of its
  // port have been handed in.
  logic flowing;
  logic older_all_in;

  assign flowing = (&capture_ready) && (&release_ready);

  always_comb begin
    slot_t distance;
    distance     = watch_slot - base_now[watch_port][SLOT_W-1:0];
    older_all_in = 1'b1;
    for (int unsigned step = 0; step < IDS; step++) begin
      slot_t slot;
      slot = base_now[watch_port][SLOT_W-1:0] + slot_t'(step);
      if ((step < 32'(distance)) && !delivered_q[watch_port][slot] && !done_q[watch_port][slot]) begin
        older_all_in = 1'b0;
      end
    end
    watch_waiting = delivered_q[watch_port][watch_slot] && older_all_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_wait <= '0;
    end else if (!watch_waiting) begin
      watch_wait <= '0;
    end else if (flowing && (watch_wait != '1)) begin
      watch_wait <= watch_wait + 1'b1;
    end
  end

endmodule
