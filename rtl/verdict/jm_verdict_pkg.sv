// =============================================================================
// jm_verdict_pkg.sv : verdict table entry layout
// =============================================================================

package jm_verdict_pkg;

  import jm_pkg::*;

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
    bank_t                         bank;
    reg_t [NUM_PACKET_GLOBALS-1:0] globals;
  } verdict_entry_t;

  // Release bound, in cycles with every lane ready
  // Two rounds of a port arbiter, the table pipeline and the lane register,
  // then one turn of the lane arbiter for each packet of the window.
  function automatic int unsigned release_bound(int unsigned num_ports, int unsigned num_engines,
                                                int unsigned ids_per_port);
    int unsigned sources;
    int unsigned lane_ports;
    sources    = num_engines + 1;
    lane_ports = (num_ports + CAPTURE_LANES - 1) / CAPTURE_LANES;
    return 2 * sources + 4 + lane_ports * ids_per_port;
  endfunction

endpackage
