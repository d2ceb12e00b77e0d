// =============================================================================
// tb_pktbuf.sv : random test of ingress and the packet buffer together
// =============================================================================

module tb_pktbuf;
  import jm_pkg::*;

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned FRAMES_PER_PHASE = 60;
  localparam int unsigned LONG_FRAME_PERCENT = 2;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
  localparam int unsigned FRAMES_PER_PHASE = 160;
  localparam int unsigned LONG_FRAME_PERCENT = 4;
`endif

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned CELLS = CFG.num_cells;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SEED = 32'h51D0_0003;
  localparam longint unsigned WATCHDOG_CYCLES = 600000;

  // Frame end delay stated for ingress: 36 cycles with four ports, 16 with two
  localparam int unsigned FRAME_END_DELAY = NP * (4 + NP) + 4;
  localparam int unsigned MIN_BYTES = CFG.min_frame_bytes;
  localparam int unsigned MAX_BYTES = CFG.max_frame_bytes;
  localparam int unsigned GIANT_BEAT = (MAX_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int unsigned ENGINE_READS = 14;
  localparam int unsigned PAST_END_READS = 2;
  localparam real RELEASE_RATE = 1.3;

  // Capture at line rate: 1,500-byte frames, pairs a cycle over the window
  localparam int unsigned CAPTURE_FRAME_BYTES = 1500;
  localparam int unsigned CAPTURE_BACKLOG = 48;
  localparam int unsigned CAPTURE_WINDOW = 4000;
  localparam real CAPTURE_RATE = 0.95;

  // Bank hammer: two-beat frames back to back on every port, with the cells
  // of two adjacent start banks returned in one run, while an engine reads
  // the upper bank. HOT_CELLS cells of each start bank are held and then
  // returned together, and the traffic runs long enough for the run to come
  // out of the free list.
  localparam int unsigned HAMMER_BANK = 9;
  localparam int unsigned HAMMER_READ_BEAT = 4;
  localparam int unsigned HOT_CELLS = 64;
  localparam int unsigned HAMMER_CYCLES = 6000;
  localparam int unsigned BANK_WAIT_LIMIT = 24;
  localparam int unsigned BANK_SPAN = 21;

  // Stated bound of a window read from request to data, with no earlier read
  // of the engine outstanding
  localparam int unsigned READ_LATENCY_LIMIT = 47;

  typedef enum int unsigned {
    OUT_ACCEPTED,
    OUT_RUNT,
    OUT_GIANT,
    OUT_BAD_FCS,
    OUT_NO_CELL,
    OUT_NO_ID,
    OUT_DISABLED,
    OUT_RESYNC
  } outcome_e;

  typedef enum int unsigned {
    START_CANDIDATE,
    START_RESYNC,
    START_DISABLED,
    START_RUNT
  } start_e;

  logic clk = 1'b0;
  logic rst_n;
  longint unsigned cycle;

  always #5 clk = ~clk;

  // ===========================================================================
  // Devices under test, wired as in the block
  // ===========================================================================

  logic                                                 enable;
  time_t                                                block_time;
  logic             [           NP-1:0]                 s_axis_tvalid;
  logic             [           NP-1:0]                 s_axis_tready;
  logic             [           NP-1:0][    BEAT_W-1:0] s_axis_tdata;
  logic             [           NP-1:0][BEAT_BYTES-1:0] s_axis_tkeep;
  logic             [           NP-1:0]                 s_axis_tlast;
  logic             [           NP-1:0][      TIME_W:0] s_axis_tuser;
  logic             [           NP-1:0]                 write_valid;
  logic             [           NP-1:0]                 write_ready;
  buf_write_t       [           NP-1:0]                 write_data;
  logic             [           NP-1:0]                 cell_list_valid;
  cell_list_write_t [           NP-1:0]                 cell_list;
  logic             [           NP-1:0]                 header_valid;
  header_beat_t     [           NP-1:0]                 header;
  logic             [           NP-1:0]                 frame_end_valid;
  frame_end_t       [           NP-1:0]                 frame_end;
  logic             [   FREE_LANES-1:0]                 cell_free_valid;
  logic             [   FREE_LANES-1:0]                 cell_free_ready;
  cell_t            [   FREE_LANES-1:0]                 cell_free;
  logic             [   FREE_LANES-1:0]                 id_free_valid;
  logic             [   FREE_LANES-1:0]                 id_free_ready;
  pkt_id_t          [   FREE_LANES-1:0]                 id_free;
  port_stats_t      [           NP-1:0]                 stats;
  logic             [           NE-1:0]                 read_valid;
  logic             [           NE-1:0]                 read_ready;
  buf_read_t        [           NE-1:0]                 read_req;
  logic             [           NE-1:0]                 read_data_valid;
  logic             [           NE-1:0][    BEAT_W-1:0] read_data;
  logic                                                 capture_valid;
  logic                                                 capture_ready;
  buf_pair_read_t                                       capture_req;
  logic                                                 capture_data_valid;
  logic             [     2*BEAT_W-1:0]                 capture_data;
  logic             [RELEASE_PORTS-1:0]                 release_valid;
  logic             [RELEASE_PORTS-1:0]                 release_ready;
  release_t         [RELEASE_PORTS-1:0]                 release_req;

  jm_ingress #(
      .CFG(CFG)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (enable),
      .block_time     (block_time),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tkeep   (s_axis_tkeep),
      .s_axis_tlast   (s_axis_tlast),
      .s_axis_tuser   (s_axis_tuser),
      .write_valid    (write_valid),
      .write_ready    (write_ready),
      .write_data     (write_data),
      .cell_list_valid(cell_list_valid),
      .cell_list      (cell_list),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .cell_free_valid(cell_free_valid),
      .cell_free_ready(cell_free_ready),
      .cell_free      (cell_free),
      .id_free_valid  (id_free_valid),
      .id_free_ready  (id_free_ready),
      .id_free        (id_free),
      .stats          (stats)
  );

  jm_pktbuf #(
      .CFG(CFG)
  ) u_pktbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .write_valid       (write_valid),
      .write_ready       (write_ready),
      .write_data        (write_data),
      .cell_list_valid   (cell_list_valid),
      .cell_list         (cell_list),
      .read_valid        (read_valid),
      .read_ready        (read_ready),
      .read_req          (read_req),
      .read_data_valid   (read_data_valid),
      .read_data         (read_data),
      .capture_valid     (capture_valid),
      .capture_ready     (capture_ready),
      .capture_req       (capture_req),
      .capture_data_valid(capture_data_valid),
      .capture_data      (capture_data),
      .release_valid     (release_valid),
      .release_ready     (release_ready),
      .release_req       (release_req),
      .cell_free_valid   (cell_free_valid),
      .cell_free_ready   (cell_free_ready),
      .cell_free         (cell_free),
      .id_free_valid     (id_free_valid),
      .id_free_ready     (id_free_ready),
      .id_free           (id_free)
  );

  // ===========================================================================
  // Frames and packets
  // ===========================================================================

  class frame_c;
    int unsigned                  port;
    int unsigned                  length;
    int unsigned                  beats;
    logic                         bad_fcs;
    logic                         expect_drop;
    longint unsigned              mac_time;
    byte unsigned                 bytes          [];
    logic            [BEAT_W-1:0] beat_data      [];

    // Model state
    start_e                       start;
    int unsigned                  model_beats;
    logic                         dropped;
    outcome_e                     drop_reason;
    logic                         header_seen;
    logic                         resync_at_last;
    longint unsigned              last_cycle;
    time_t                        arrival_time;

    function new(int unsigned port_number, int unsigned frame_length, logic fcs_error);
      port      = port_number;
      length    = frame_length;
      beats     = (frame_length + BEAT_BYTES - 1) / BEAT_BYTES;
      bad_fcs     = fcs_error;
      expect_drop = 1'b0;
      mac_time    = {$urandom, $urandom};
      bytes     = new[beats * BEAT_BYTES];
      beat_data = new[beats];
      for (int unsigned index = 0; index < beats * BEAT_BYTES; index++) begin
        bytes[index] = 8'($urandom);
      end
      for (int unsigned beat = 0; beat < beats; beat++) begin
        for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
          beat_data[beat][lane*8+:8] = bytes[beat*BEAT_BYTES+lane];
        end
      end
    endfunction
  endclass

  class packet_c;
    frame_c      frame;
    pkt_id_t     id;
    cell_t       first_cell;
    int unsigned cell_count;
    cell_t       cells         [];
    int unsigned reads_left;
    int unsigned capture_pairs;
    logic        capture_done;
    logic        releasing;
    logic        held;
  endclass

  // ===========================================================================
  // Scoreboard state
  // ===========================================================================

  // Delay line of taken beats per port, for header and statistics checks
  typedef struct {
    logic        valid;
    frame_c      frame;
    int unsigned index;
    logic        last;
  } taken_t;

  typedef struct {
    longint unsigned due;
    frame_c          frame;
    logic            accepted;
  } end_expect_t;

  typedef struct {
    packet_c         packet;
    int unsigned     beat;
    longint unsigned taken;
    logic            alone;
  } read_expect_t;

  taken_t          taken_q             [           NP] [2];
  end_expect_t     end_expected        [           NP] [$];
  logic            model_resync        [           NP];
  logic            model_in_frame      [           NP];
  frame_c          model_frame         [           NP];
  int unsigned     model_seq           [           NP];
  logic            enable_last;
  packet_c         live                [     pkt_id_t];
  pkt_id_t         cell_owner          [       cell_t];
  cell_t           list_entry          [     pkt_id_t] [int unsigned];
  int unsigned     free_cells_expected [       cell_t];
  int unsigned     free_ids_expected   [     pkt_id_t];
  packet_c         read_queue          [            $];
  packet_c         capture_queue       [            $];
  packet_c         release_queue       [            $];
  read_expect_t    engine_expected     [           NE] [$];
  read_expect_t    capture_expected    [            $];

  // Phase controls
  logic            traffic_on;
  logic            pressure;
  logic            hold_releases;
  logic            toggle_enable;
  int unsigned     valid_percent;
  int unsigned     gap_max;
  int unsigned     error_percent;
  int unsigned     long_percent;

  // Counts
  int unsigned     outcome_count       [            8];
  int unsigned     port_no_id          [           NP];
  frame_c          directed            [           NP] [$];
  int unsigned     frames_started;
  int unsigned     packets_released;
  int unsigned     beats_read;
  int unsigned     pairs_read;
  int unsigned     zero_reads;
  int unsigned     resets;
  int unsigned     capture_offered;
  int unsigned     capture_taken_count;
  int unsigned     read_offered;
  int unsigned     read_accepted;
  longint unsigned read_latency_min;
  longint unsigned read_latency_max;
  longint unsigned capture_latency_min;
  longint unsigned capture_latency_max;
  logic            release_burst;
  real             release_rate;
  logic            short_only;
  int unsigned     fixed_length;
  logic            capture_hold;
  int unsigned     capture_pairs_seen;
  int unsigned     read_wait_max;
  longint unsigned phase_latency_max;
  logic            pace_off;
  logic            hammer;
  logic            hammer_collect;
  logic            hammer_read;
  int unsigned     hot_left            [            2];
  packet_c         hammer_target;
  int unsigned     hammer_run;
  int unsigned     hammer_run_max;
  int unsigned     hammer_writes;
  int unsigned     span_writes_max;

  // Read, capture and release drivers
  packet_c         engine_packet       [           NE];
  int unsigned     engine_plan         [           NE] [$];
  logic            engine_taken        [           NE];
  packet_c         capture_packet;
  int unsigned     capture_next;
  logic            capture_free;
  logic            capture_taken;
  packet_c         release_packet      [RELEASE_PORTS];
  logic            release_taken       [RELEASE_PORTS];

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function automatic outcome_e stats_outcome(input port_stats_t value);
    if (value.accepted) return OUT_ACCEPTED;
    if (value.runt) return OUT_RUNT;
    if (value.giant) return OUT_GIANT;
    if (value.bad_fcs) return OUT_BAD_FCS;
    if (value.no_cell) return OUT_NO_CELL;
    if (value.no_id) return OUT_NO_ID;
    if (value.disabled) return OUT_DISABLED;
    return OUT_RESYNC;
  endfunction

  // Outcome of a frame from the rules alone, without resource shortage
  function automatic outcome_e model_outcome(input frame_c frame, input logic resync_at_last);
    if (resync_at_last) return OUT_RESYNC;
    case (frame.start)
      START_RESYNC: return OUT_RESYNC;
      START_DISABLED: return OUT_DISABLED;
      START_RUNT: return OUT_RUNT;
      default: ;
    endcase
    if (frame.dropped) return frame.drop_reason;
    if (frame.length < MIN_BYTES) return OUT_RUNT;
    if (frame.length > MAX_BYTES) return OUT_GIANT;
    if (frame.bad_fcs) return OUT_BAD_FCS;
    return OUT_ACCEPTED;
  endfunction

  function automatic int unsigned random_length();
    int unsigned pick;
    pick = $urandom_range(0, 99);
    if (short_only) begin
      return $urandom_range(MIN_BYTES, CELL_BYTES);
    end
    if (fixed_length != 0) begin
      return fixed_length;
    end
    if (pick < error_percent / 2) begin
      return $urandom_range(1, MIN_BYTES - 1);
    end else if (pick < error_percent) begin
      return $urandom_range(MAX_BYTES + 1, MAX_BYTES + 400);
    end else if (pick < error_percent + long_percent) begin
      return $urandom_range(2000, MAX_BYTES);
    end else if (pick < 60) begin
      return $urandom_range(MIN_BYTES, 130);
    end
    return $urandom_range(MIN_BYTES, 1600);
  endfunction

  function automatic logic cell_index_ok(input packet_c packet, input int unsigned beat);
    return (beat / BEATS_PER_CELL) < packet.cell_count;
  endfunction

  // Compare one read beat: zeros past the cells, frame bytes inside them
  function automatic void check_beat(input packet_c packet, input int unsigned beat,
                                     input logic [BEAT_W-1:0] data, input string source);
    if (!cell_index_ok(packet, beat)) begin
      if (data !== '0) begin
        $fatal(1, "FAIL: %s beat %0d of packet %h past its cells is not zero", source, beat,
               packet.id);
      end
      zero_reads++;
      return;
    end
    for (int unsigned lane = 0; lane < BEAT_BYTES; lane++) begin
      int unsigned offset;
      offset = beat * BEAT_BYTES + lane;
      if (offset < packet.frame.length && data[lane*8+:8] !== packet.frame.bytes[offset]) begin
        $fatal(1, "FAIL: %s packet %h beat %0d byte %0d is %h, expected %h", source, packet.id,
               beat, lane, data[lane*8+:8], packet.frame.bytes[offset]);
      end
    end
  endfunction

  task automatic clear_model();
    for (int unsigned port = 0; port < NP; port++) begin
      taken_q[port][0].valid = 1'b0;
      taken_q[port][1].valid = 1'b0;
      end_expected[port].delete();
      model_resync[port]   = 1'b1;
      model_in_frame[port] = 1'b0;
      model_seq[port]      = 0;
    end
    enable_last = 1'b0;
    live.delete();
    cell_owner.delete();
    list_entry.delete();
    free_cells_expected.delete();
    free_ids_expected.delete();
    read_queue.delete();
    capture_queue.delete();
    release_queue.delete();
    for (int unsigned engine = 0; engine < NE; engine++) begin
      engine_expected[engine].delete();
    end
    capture_expected.delete();
  endtask

  // ===========================================================================
  // MAC drivers
  // ===========================================================================

  frame_c          drive_frame[NP];
  int unsigned     drive_beat [NP];
  int unsigned     drive_gap  [NP];
  longint unsigned next_start [NP];

  // A MAC delivers at most 100 Gb/s: each frame and its 20 bytes of preamble
  // and gap take (length + 20) * 8 / 100 ns, at 0.48 cycles per ns.
  function automatic longint unsigned line_cycles(input int unsigned length);
    return longint'(((length + 20) * 8 * 48 + 9999) / 10000);
  endfunction

  task automatic present_beat(input int unsigned port);
    frame_c      frame;
    int unsigned beat;
    frame = drive_frame[port];
    beat  = drive_beat[port];
    s_axis_tvalid[port] <= 1'b1;
    s_axis_tdata[port]  <= frame.beat_data[beat];
    s_axis_tlast[port]  <= (beat == frame.beats - 1);
    if (beat == frame.beats - 1) begin
      s_axis_tkeep[port] <= BEAT_BYTES'((64'd1 << (frame.length - beat * BEAT_BYTES)) - 1);
    end else begin
      s_axis_tkeep[port] <= '1;
    end
    // Timestamp counts from the first beat and the FCS flag from the last
    s_axis_tuser[port][TIME_W-1:0] <= (beat == 0) ? frame.mac_time : {$urandom, $urandom};
    s_axis_tuser[port][TIME_W] <= (beat == frame.beats - 1) ? frame.bad_fcs : 1'($urandom);
  endtask

  always @(negedge clk) begin
    for (int unsigned port = 0; port < NP; port++) begin
      // A beat on the bus stays until taken
      if (!(s_axis_tvalid[port] && !s_axis_tready[port])) begin
        s_axis_tvalid[port] <= 1'b0;
        if (drive_frame[port] == null && directed[port].size() != 0) begin
          drive_frame[port] = directed[port].pop_front();
          drive_beat[port]  = 0;
          frames_started++;
        end else if (drive_frame[port] == null && traffic_on) begin
          if (drive_gap[port] > 0) begin
            drive_gap[port]--;
          end else if (cycle >= next_start[port]) begin
            drive_frame[port] = new(port, random_length(), ($urandom_range(0, 99) < error_percent));
            drive_beat[port] = 0;
            next_start[port] = pace_off ? cycle : cycle + line_cycles(drive_frame[port].length);
            frames_started++;
          end
        end
        if (drive_frame[port] != null && ($urandom_range(1, 100) <= valid_percent)) begin
          present_beat(port);
        end
      end
    end
    if (toggle_enable && ($urandom_range(0, 399) == 0)) begin
      enable <= !enable;
    end
  end

  // ===========================================================================
  // Ingress model and checks
  // ===========================================================================

  task automatic model_taken_beat(input int unsigned port, input logic resync_now);
    frame_c frame;
    logic   last;
    frame = drive_frame[port];
    last  = s_axis_tlast[port];
    if (!model_in_frame[port]) begin
      model_frame[port] = frame;
      frame.model_beats = 0;
      frame.dropped     = 1'b0;
      frame.header_seen = 1'b0;
      if (resync_now) begin
        frame.start = START_RESYNC;
      end else if (!enable) begin
        frame.start = START_DISABLED;
      end else if (last) begin
        frame.start = START_RUNT;
      end else begin
        frame.start = START_CANDIDATE;
      end
    end else if (frame.start == START_CANDIDATE && !frame.dropped) begin
      if (resync_now) begin
        frame.dropped     = 1'b1;
        frame.drop_reason = OUT_RESYNC;
      end else if (frame.model_beats >= GIANT_BEAT) begin
        frame.dropped     = 1'b1;
        frame.drop_reason = OUT_GIANT;
      end
    end
    taken_q[port][0].valid = 1'b1;
    taken_q[port][0].frame = frame;
    taken_q[port][0].index = frame.model_beats;
    taken_q[port][0].last  = last;
    frame.model_beats++;
    model_in_frame[port] = !last;
    if (last) begin
      frame.last_cycle     = cycle;
      frame.arrival_time   = block_time;
      frame.resync_at_last = resync_now;
    end
  endtask

  task automatic check_stats_and_header(input int unsigned port, input taken_t item);
    frame_c   frame;
    outcome_e seen;
    outcome_e rule;
    frame = item.frame;

    // Header beats 0 to 2 of frames that started, two cycles after taken
    if (item.valid && item.index < 3
        && (item.index == 0 ? frame.start == START_CANDIDATE : frame.header_seen)) begin
      if (item.index == 0 && !header_valid[port]) begin
        if (!pressure) begin
          $fatal(1, "FAIL: port %0d frame started without a header beat", port);
        end
      end else begin
        if (!header_valid[port] || header[port].index != 2'(item.index)
            || header[port].data !== frame.beat_data[item.index]) begin
          $fatal(1, "FAIL: port %0d header beat %0d wrong or missing", port, item.index);
        end
        frame.header_seen = 1'b1;
      end
    end else if (header_valid[port]) begin
      $fatal(1, "FAIL: port %0d unexpected header beat", port);
    end

    // One statistics pulse per frame at its last beat
    if (!(item.valid && item.last)) begin
      if (stats[port] != '0) begin
        $fatal(1, "FAIL: port %0d statistics pulse %b without a last beat", port, stats[port]);
      end
      return;
    end
    if (!$onehot(stats[port])) begin
      $fatal(1, "FAIL: port %0d statistics %b at a last beat", port, stats[port]);
    end
    seen = stats_outcome(stats[port]);
    rule = model_outcome(frame, frame.resync_at_last);
    // A shortage can only replace acceptance: giant, runt and bad FCS
    // come first in the counting order
    if (seen != rule) begin
      if (!(pressure && (seen == OUT_NO_CELL || seen == OUT_NO_ID)
            && frame.start == START_CANDIDATE && rule == OUT_ACCEPTED)) begin
        $fatal(1, "FAIL: port %0d frame of %0d bytes counted %s, expected %s", port, frame.length,
               seen.name(), rule.name());
      end
    end
    if (frame.expect_drop && seen != OUT_NO_CELL && seen != OUT_NO_ID) begin
      $fatal(1, "FAIL: port %0d frame sent to an empty pool counted %s", port, seen.name());
    end
    if (frame.start == START_CANDIDATE && !frame.header_seen && (seen == OUT_ACCEPTED || !pressure)
        && !(seen == OUT_RESYNC && frame.resync_at_last)) begin
      $fatal(1, "FAIL: port %0d frame without header counted %s", port, seen.name());
    end
    outcome_count[seen]++;
    if (seen == OUT_NO_ID) port_no_id[port]++;
    if (frame.header_seen) begin
      end_expect_t item_end;
      item_end.due      = frame.last_cycle + FRAME_END_DELAY;
      item_end.frame    = frame;
      item_end.accepted = (seen == OUT_ACCEPTED);
      end_expected[port].push_back(item_end);
    end
  endtask

  // Packets of the bank hammer are neither read nor captured. While the run
  // is collected, cells of the two hot start banks and one cell to read are
  // held, and every other packet is released at once.
  function automatic void hammer_packet(input packet_c packet);
    int unsigned start_bank;
    start_bank          = int'(packet.first_cell) % CFG.num_banks;
    packet.reads_left   = 0;
    packet.capture_done = 1'b1;
    if (!hammer_collect) begin
      return;
    end
    for (int unsigned hot = 0; hot < 2; hot++) begin
      if (start_bank == (HAMMER_BANK + CFG.num_banks - hot) % CFG.num_banks && hot_left[hot] != 0) begin
        hot_left[hot]--;
        packet.held = 1'b1;
      end
    end
    if (hammer_target == null
        && start_bank == (HAMMER_BANK + CFG.num_banks - HAMMER_READ_BEAT) % CFG.num_banks) begin
      hammer_target = packet;
      packet.held   = 1'b1;
    end
  endfunction

  task automatic check_frame_end(input int unsigned port);
    end_expect_t item;
    packet_c     packet;
    pkt_t        record;
    if (end_expected[port].size() != 0 && end_expected[port][0].due < cycle) begin
      $fatal(1, "FAIL: port %0d frame end missing", port);
    end
    if (!frame_end_valid[port]) begin
      return;
    end
    if (end_expected[port].size() == 0 || end_expected[port][0].due != cycle) begin
      $fatal(1, "FAIL: port %0d frame end at the wrong time", port);
    end
    item   = end_expected[port].pop_front();
    record = frame_end[port].packet;
    if (frame_end[port].accepted !== item.accepted) begin
      $fatal(1, "FAIL: port %0d frame end accepted %b, expected %b", port,
             frame_end[port].accepted, item.accepted);
    end
    if (!item.accepted) begin
      return;
    end
    if (record.id[PKT_ID_W-1-:PORT_W] != PORT_W'(port) || record.seq != seq_t'(model_seq[port])
        || record.length != len_t'(item.frame.length) || record.mac_time != item.frame.mac_time
        || record.arrival_time != item.frame.arrival_time
        || record.cell_count != CELL_IDX_W'((item.frame.length + CELL_BYTES - 1) / CELL_BYTES)
        || record.parse != '0) begin
      $fatal(1, "FAIL: port %0d frame end fields: id %h seq %0d length %0d count %0d", port,
             record.id, record.seq, record.length, record.cell_count);
    end
    model_seq[port]++;
    if (live.exists(record.id)) begin
      $fatal(1, "FAIL: packet ID %h accepted while in use", record.id);
    end

    // Cells of the packet, from the list writes seen on the way
    packet            = new();
    packet.frame      = item.frame;
    packet.id         = record.id;
    packet.first_cell = record.first_cell;
    packet.cell_count = record.cell_count;
    packet.cells      = new[packet.cell_count];
    for (int unsigned index = 0; index < packet.cell_count; index++) begin
      if (!list_entry.exists(record.id) || !list_entry[record.id].exists(index)) begin
        $fatal(1, "FAIL: packet %h has no list entry %0d", record.id, index);
      end
      packet.cells[index] = list_entry[record.id][index];
      if (cell_owner.exists(packet.cells[index])) begin
        $fatal(1, "FAIL: cell %0d of packet %h is held by packet %h", packet.cells[index],
               record.id, cell_owner[packet.cells[index]]);
      end
      if (free_cells_expected.exists(packet.cells[index])) begin
        $fatal(1, "FAIL: cell %0d reused before it was freed", packet.cells[index]);
      end
      cell_owner[packet.cells[index]] = record.id;
    end
    if (packet.cells[0] != record.first_cell) begin
      $fatal(1, "FAIL: packet %h first cell %0d, list says %0d", record.id, record.first_cell,
             packet.cells[0]);
    end
    live[record.id]  = packet;
    packet.releasing = 1'b0;
    packet.held      = 1'b0;
    if (hammer) begin
      hammer_packet(packet);
      return;
    end
    read_queue.push_back(packet);
    packet.reads_left    = 1;
    packet.capture_done  = 1'b0;
    packet.capture_pairs = packet.cell_count * BEATS_PER_CELL / 2;
    if (fixed_length != 0) begin
      packet.capture_pairs = (item.frame.length + 2 * BEAT_BYTES - 1) / (2 * BEAT_BYTES);
    end else if (packet.cell_count < CFG.max_cells_per_packet) begin
      packet.capture_pairs++;
    end
    capture_queue.push_back(packet);
  endtask

  // ===========================================================================
  // Monitor
  // ===========================================================================

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= cycle + 1;
    end else begin
      logic rise;
      cycle <= cycle + 1;
      if (cycle > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: watchdog at cycle %0d", cycle);
      end
      rise = enable && !enable_last;

      // Cell list writes
      for (int unsigned port = 0; port < NP; port++) begin
        if (cell_list_valid[port]) begin
          if (cell_list[port].index == '0) begin
            list_entry.delete(cell_list[port].id);
          end
          list_entry[cell_list[port].id][int'(cell_list[port].index)] = cell_list[port].cell_id;
        end
      end

      for (int unsigned port = 0; port < NP; port++) begin
        logic resync_now;
        check_stats_and_header(port, taken_q[port][1]);
        check_frame_end(port);
        taken_q[port][1]       = taken_q[port][0];
        taken_q[port][0].valid = 1'b0;
        resync_now             = model_resync[port] || rise;
        if (s_axis_tvalid[port] && s_axis_tready[port]) begin
          model_taken_beat(port, resync_now);
          if (s_axis_tlast[port]) begin
            drive_frame[port] = null;
            drive_gap[port]   = $urandom_range(0, gap_max);
          end else begin
            drive_beat[port]++;
          end
          model_resync[port] = resync_now && !s_axis_tlast[port];
        end else begin
          model_resync[port] = resync_now;
        end
      end
      enable_last = enable;

      // Freed cells and IDs must belong to a released packet
      for (int unsigned lane = 0; lane < FREE_LANES; lane++) begin
        if (cell_free_valid[lane] && cell_free_ready[lane]) begin
          if (!free_cells_expected.exists(cell_free[lane])) begin
            $fatal(1, "FAIL: cell %0d freed that was not released", cell_free[lane]);
          end
          free_cells_expected.delete(cell_free[lane]);
        end
        if (id_free_valid[lane] && id_free_ready[lane]) begin
          if (!free_ids_expected.exists(id_free[lane])) begin
            $fatal(1, "FAIL: packet ID %h freed that was not released", id_free[lane]);
          end
          free_ids_expected.delete(id_free[lane]);
        end
      end

      // Read data in request order
      for (int unsigned engine = 0; engine < NE; engine++) begin
        if (read_data_valid[engine]) begin
          read_expect_t item;
          if (engine_expected[engine].size() == 0) begin
            $fatal(1, "FAIL: engine %0d read data without a request", engine);
          end
          item = engine_expected[engine].pop_front();
          read_latency_min = (cycle - item.taken < read_latency_min) ? cycle - item.taken
                                                                     : read_latency_min;
          read_latency_max = (cycle - item.taken > read_latency_max) ? cycle - item.taken
                                                                     : read_latency_max;
          phase_latency_max = (cycle - item.taken > phase_latency_max) ? cycle - item.taken
                                                                       : phase_latency_max;
          if (item.alone && (cycle - item.taken > READ_LATENCY_LIMIT)) begin
            $fatal(1, "FAIL: engine %0d read took %0d cycles", engine, cycle - item.taken);
          end
          check_beat(item.packet, item.beat, read_data[engine], "read");
          beats_read++;
          item.packet.reads_left--;
        end
      end
      if (capture_data_valid) begin
        read_expect_t item;
        if (capture_expected.size() == 0) begin
          $fatal(1, "FAIL: capture data without a request");
        end
        item = capture_expected.pop_front();
        capture_latency_min = (cycle - item.taken < capture_latency_min) ? cycle - item.taken
                                                                         : capture_latency_min;
        capture_latency_max = (cycle - item.taken > capture_latency_max) ? cycle - item.taken
                                                                         : capture_latency_max;
        check_beat(item.packet, 2 * item.beat, capture_data[BEAT_W-1:0], "capture");
        check_beat(item.packet, 2 * item.beat + 1, capture_data[2*BEAT_W-1:BEAT_W], "capture");
        pairs_read++;
        if (cell_index_ok(item.packet, 2 * item.beat)) begin
          capture_pairs_seen++;
        end
        if (item.beat + 1 == item.packet.capture_pairs) begin
          item.packet.capture_done = 1'b1;
        end
      end

      // Requests taken this cycle
      for (int unsigned engine = 0; engine < NE; engine++) begin
        if (read_valid[engine] && read_ready[engine]) begin
          read_expect_t item;
          item.packet = engine_packet[engine];
          item.beat   = int'(read_req[engine].beat);
          item.taken  = cycle;
          item.alone  = (engine_expected[engine].size() == 0);
          engine_expected[engine].push_back(item);
          engine_taken[engine] = 1'b1;
        end
      end
      // Offered and taken requests, for the acceptance rates
      capture_offered += int'(capture_valid);
      for (int unsigned engine = 0; engine < NE; engine++) begin
        read_offered += int'(read_valid[engine]);
        read_accepted += int'(read_valid[engine] && read_ready[engine]);
      end
      if (capture_valid && capture_ready) begin
        read_expect_t item;
        item.packet = capture_packet;
        item.beat   = int'(capture_req.pair);
        item.taken  = cycle;
        item.alone  = 1'b0;
        capture_expected.push_back(item);
        capture_taken_count++;
        capture_taken = 1'b1;
      end
      for (int unsigned lane = 0; lane < RELEASE_PORTS; lane++) begin
        if (release_valid[lane] && release_ready[lane]) begin
          packet_c packet;
          packet = release_packet[lane];
          for (int unsigned index = 0; index < packet.cell_count; index++) begin
            free_cells_expected[packet.cells[index]] = 1;
            cell_owner.delete(packet.cells[index]);
          end
          free_ids_expected[packet.id] = 1;
          live.delete(packet.id);
          packets_released++;
          release_taken[lane] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Read, capture and release drivers
  // ===========================================================================

  // Beats to read: a random sample cell_beats the cells and a few past them
  task automatic plan_reads(input int unsigned engine, input packet_c packet);
    int unsigned cell_beats;
    cell_beats = packet.cell_count * BEATS_PER_CELL;
    engine_plan[engine].delete();
    for (int unsigned count = 0; count < ENGINE_READS; count++) begin
      engine_plan[engine].push_back($urandom_range(0, cell_beats - 1));
    end
    for (int unsigned count = 0; count < PAST_END_READS; count++) begin
      if (cell_beats < (1 << BEAT_IDX_W)) begin
        engine_plan[engine].push_back($urandom_range(cell_beats, (1 << BEAT_IDX_W) - 1));
      end
    end
    packet.reads_left += engine_plan[engine].size();
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      read_valid    <= '0;
      capture_valid <= 1'b0;
      release_valid <= '0;
      for (int unsigned engine = 0; engine < NE; engine++) begin
        engine_packet[engine] = null;
        engine_taken[engine]  = 1'b0;
      end
      capture_packet = null;
      capture_taken  = 1'b0;
      for (int unsigned lane = 0; lane < RELEASE_PORTS; lane++) begin
        release_packet[lane] = null;
        release_taken[lane]  = 1'b0;
      end
    end else begin
      // The hammer keeps engine 0 reading one beat of the hot bank
      if (hammer_read) begin
        if (engine_packet[0] == null) begin
          engine_packet[0] = hammer_target;
          engine_plan[0].delete();
          hammer_target.reads_left++;
        end
        while (engine_plan[0].size() < 4) begin
          engine_plan[0].push_back(HAMMER_READ_BEAT);
          hammer_target.reads_left++;
        end
      end

      // Engine reads
      for (int unsigned engine = 0; engine < NE; engine++) begin
        logic free;
        free = !read_valid[engine];
        if (engine_taken[engine]) begin
          engine_taken[engine] = 1'b0;
          read_valid[engine] <= 1'b0;
          free = 1'b1;
        end
        if (free) begin
          if (engine_packet[engine] != null && engine_plan[engine].size() == 0) begin
            engine_packet[engine].reads_left--;
            engine_packet[engine] = null;
          end
          if (engine_packet[engine] == null && read_queue.size() != 0) begin
            engine_packet[engine] = read_queue.pop_front();
            plan_reads(engine, engine_packet[engine]);
          end
          if (engine_packet[engine] != null && engine_plan[engine].size() != 0 && $urandom_range(
                  0, 3
              ) != 0) begin
            read_valid[engine]          <= 1'b1;
            read_req[engine].id         <= engine_packet[engine].id;
            read_req[engine].first_cell <= engine_packet[engine].first_cell;
            read_req[engine].beat       <= BEAT_IDX_W'(engine_plan[engine].pop_front());
          end
        end
      end

      // Capture reads every pair of the cells and one pair past them
      capture_free = !capture_valid;
      if (capture_taken) begin
        capture_taken = 1'b0;
        capture_valid <= 1'b0;
        capture_free = 1'b1;
      end
      if (capture_free && !capture_hold) begin
        if (capture_packet != null && capture_next == capture_packet.capture_pairs) begin
          capture_packet = null;
        end
        if (capture_packet == null && capture_queue.size() != 0) begin
          capture_packet = capture_queue.pop_front();
          capture_next   = 0;
        end
        if (capture_packet != null && capture_next < capture_packet.capture_pairs) begin
          capture_valid          <= 1'b1;
          capture_req.id         <= capture_packet.id;
          capture_req.first_cell <= capture_packet.first_cell;
          capture_req.pair       <= (BEAT_IDX_W - 1)'(capture_next);
          capture_next++;
        end
      end

      // Releases once every read of a packet has returned
      foreach (live[id]) begin
        packet_c packet;
        packet = live[id];
        if (packet.reads_left == 0 && packet.capture_done && !packet.releasing && !packet.held) begin
          packet.releasing = 1'b1;
          release_queue.push_back(packet);
        end
      end
      for (int unsigned lane = 0; lane < RELEASE_PORTS; lane++) begin
        if (release_taken[lane]) begin
          release_taken[lane] = 1'b0;
          release_valid[lane] <= 1'b0;
          release_packet[lane] = null;
        end
        if (release_packet[lane] == null && !hold_releases && release_queue.size() != 0
            && (release_burst || $urandom_range(
                0, 1
            ) == 0)) begin
          release_packet[lane] = release_queue.pop_front();
          release_valid[lane]          <= 1'b1;
          release_req[lane].id         <= release_packet[lane].id;
          release_req[lane].first_cell <= release_packet[lane].first_cell;
          release_req[lane].cell_count <= CELL_IDX_W'(release_packet[lane].cell_count);
        end
      end
    end
  end

  // ===========================================================================
  // Pool contents, for the leak check at the end
  // ===========================================================================

  int unsigned cell_class_level[CFG.num_banks];
  int unsigned cell_class_fresh[CFG.num_banks];
  int unsigned cell_stash_level[NP];
  int unsigned id_free_level[NP];
  int unsigned id_fresh[NP];

  for (genvar index = 0; index < CFG.num_banks; index++) begin : g_class_level
    assign cell_class_level[index] = int'(u_ingress.u_cell_pool.g_class[index].u_queue.level);
    assign cell_class_fresh[index] = int'(u_ingress.u_cell_pool.fresh_q[index]);
  end
  for (genvar port = 0; port < NP; port++) begin : g_port_level
    assign cell_stash_level[port] = int'(u_ingress.u_cell_pool.g_stash[port].u_stash.level);
    assign id_free_level[port]    = int'(u_ingress.u_id_pool.g_pool[port].u_free.level);
    assign id_fresh[port]         = int'(u_ingress.u_id_pool.g_pool[port].fresh_q);
  end

  task automatic check_no_leak();
    int unsigned free_cells;
    free_cells = 0;
    for (int unsigned index = 0; index < CFG.num_banks; index++) begin
      free_cells += CELLS / CFG.num_banks - cell_class_fresh[index] + cell_class_level[index];
    end
    for (int unsigned port = 0; port < NP; port++) free_cells += cell_stash_level[port];
    if (free_cells != CELLS) begin
      $fatal(1, "FAIL: %0d of %0d cells free after every packet was released", free_cells, CELLS);
    end
    for (int unsigned port = 0; port < NP; port++) begin
      if (IDS - id_fresh[port] + id_free_level[port] != IDS) begin
        $fatal(1, "FAIL: port %0d has %0d of %0d packet IDs free", port,
               IDS - id_fresh[port] + id_free_level[port], IDS);
      end
    end
    if (free_cells_expected.size() != 0 || free_ids_expected.size() != 0 || live.size() != 0) begin
      $fatal(1, "FAIL: %0d cells, %0d IDs and %0d packets outstanding", free_cells_expected.size(),
             free_ids_expected.size(), live.size());
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================

  task automatic set_phase(input int unsigned valid, input int unsigned gap,
                           input int unsigned errors);
    valid_percent = valid;
    gap_max       = gap;
    error_percent = errors;
    long_percent  = LONG_FRAME_PERCENT;
  endtask

  task automatic run_frames(input int unsigned count);
    int unsigned target;
    target = frames_started + count;
    while (frames_started < target) @(posedge clk);
  endtask

  task automatic drain();
    traffic_on = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      wait (drive_frame[port] == null);
    end
    repeat (FRAME_END_DELAY + 10) @(posedge clk);
    wait (live.size() == 0);
    wait (free_cells_expected.size() == 0 && free_ids_expected.size() == 0);
    repeat (50) @(posedge clk);
  endtask

  task automatic pulse_reset();
    @(negedge clk);
    rst_n = 1'b0;
    clear_model();
    repeat ($urandom_range(1, 4)) @(negedge clk);
    rst_n = 1'b1;
    resets++;
  endtask

  // Cells of start banks HAMMER_BANK and the one below are collected, held
  // and returned in one run. Two-beat frames then run back to back on every
  // port while engine 0 reads a beat of HAMMER_BANK, long enough for the free
  // list to hand out the run, and the read's bank wait is checked.
  task automatic bank_hammer();
    int unsigned dropped;
    hammer         = 1'b1;
    hammer_collect = 1'b1;
    hot_left[0]    = HOT_CELLS;
    hot_left[1]    = HOT_CELLS;
    hammer_target  = null;
    pressure       = 1'b1;
    release_burst  = 1'b1;
    fixed_length   = 2 * BEAT_BYTES;

    // Collect with gaps, so that cells of every start bank come by
    set_phase(85, 6, 0);
    @(negedge clk);
    traffic_on = 1'b1;
    wait (hot_left[0] == 0 && hot_left[1] == 0 && hammer_target != null);
    traffic_on = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      wait (drive_frame[port] == null);
    end
    repeat (FRAME_END_DELAY + 10) @(posedge clk);
    wait (live.size() == 2 * HOT_CELLS + 1 && free_cells_expected.size() == 0
          && free_ids_expected.size() == 0);

    // Return the hot cells in one run
    hammer_collect = 1'b0;
    foreach (live[id]) begin
      if (live[id] != hammer_target) begin
        live[id].held = 1'b0;
      end
    end
    wait (live.size() == 1 && free_cells_expected.size() == 0 && free_ids_expected.size() == 0);
    repeat (20) @(posedge clk);

    // Back-to-back frames on every port against one engine read
    dropped        = outcome_count[OUT_NO_CELL] + outcome_count[OUT_NO_ID];
    read_wait_max  = 0;
    hammer_run_max = 0;
    hammer_writes  = 0;
    hammer_read    = 1'b1;
    pace_off       = 1'b1;
    set_phase(100, 0, 0);
    @(negedge clk);
    traffic_on = 1'b1;
    repeat (HAMMER_CYCLES) @(posedge clk);
    traffic_on  = 1'b0;
    hammer_read = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      wait (drive_frame[port] == null);
    end
    while (engine_packet[0] != null || hammer_target.reads_left != 0) @(posedge clk);
    hammer_target.held = 1'b0;
    drain();
    dropped = outcome_count[OUT_NO_CELL] + outcome_count[OUT_NO_ID] - dropped;
`ifndef JM_NETLIST
    $display("tb_pktbuf: bank hammer on bank %0d: %0d writes in %0d cycles, longest run %0d cycles",
             HAMMER_BANK, hammer_writes, HAMMER_CYCLES, hammer_run_max);
    $display(
        "tb_pktbuf: bank hammer: read waited at most %0d cycles for its bank, %0d frames dropped",
        read_wait_max, dropped);
    if (read_wait_max > BANK_WAIT_LIMIT) begin
      $fatal(1, "FAIL: engine read waited %0d cycles for bank %0d, more than %0d", read_wait_max,
             HAMMER_BANK, BANK_WAIT_LIMIT);
    end
`else
    $display("tb_pktbuf: bank hammer: %0d frames dropped, bank wait measured in the RTL run only",
             dropped);
`endif
    hammer        = 1'b0;
    pace_off      = 1'b0;
    fixed_length  = 0;
    pressure      = 1'b0;
    release_burst = 1'b0;
  endtask

  // With every ID pool empty, each port gets a frame that must be dropped,
  // then a two-beat runt, short and long bad-FCS frames and a giant, which
  // must be counted in their own classes, then another frame to drop.
  task automatic empty_pool_classes();
    int unsigned counted[8];
    foreach (counted[index]) counted[index] = outcome_count[index];
    for (int unsigned port = 0; port < NP; port++) begin
      frame_c frame;
      frame             = new(port, 100, 1'b0);
      frame.expect_drop = 1'b1;
      directed[port].push_back(frame);
      frame = new(port, MIN_BYTES - 10, 1'b0);
      directed[port].push_back(frame);
      frame = new(port, 100, 1'b1);
      directed[port].push_back(frame);
      frame = new(port, 2000, 1'b1);
      directed[port].push_back(frame);
      frame = new(port, MAX_BYTES + 100, 1'b0);
      directed[port].push_back(frame);
      frame             = new(port, 100, 1'b0);
      frame.expect_drop = 1'b1;
      directed[port].push_back(frame);
    end
    for (int unsigned port = 0; port < NP; port++) begin
      wait (directed[port].size() == 0 && drive_frame[port] == null);
    end
    repeat (FRAME_END_DELAY + 10) @(posedge clk);
    if (outcome_count[OUT_RUNT] - counted[OUT_RUNT] != NP
        || outcome_count[OUT_BAD_FCS] - counted[OUT_BAD_FCS] != 2 * NP
        || outcome_count[OUT_GIANT] - counted[OUT_GIANT] != NP
        || outcome_count[OUT_ACCEPTED] != counted[OUT_ACCEPTED]) begin
      $fatal(1, "FAIL: empty ID pools: %0d runt, %0d bad FCS, %0d giant, %0d accepted",
             outcome_count[OUT_RUNT] - counted[OUT_RUNT],
             outcome_count[OUT_BAD_FCS] - counted[OUT_BAD_FCS],
             outcome_count[OUT_GIANT] - counted[OUT_GIANT],
             outcome_count[OUT_ACCEPTED] - counted[OUT_ACCEPTED]);
    end
    $display("tb_pktbuf: empty ID pools: runt, bad FCS and giant frames counted so on %0d ports",
             NP);
  endtask

  initial begin
    int unsigned seed;
    seed = SEED;
    void'($value$plusargs("TB_SEED=%d", seed));
    void'($urandom(seed));
    capture_offered     = 0;
    capture_taken_count = 0;
    fixed_length        = 0;
    capture_hold        = 1'b0;
    capture_pairs_seen  = 0;
    read_wait_max       = 0;
    phase_latency_max   = 0;
    read_offered        = 0;
    read_accepted       = 0;
    read_latency_min    = '1;
    read_latency_max    = 0;
    capture_latency_min = '1;
    capture_latency_max = 0;
    release_burst       = 1'b0;
    short_only          = 1'b0;
    pace_off            = 1'b0;
    hammer              = 1'b0;
    hammer_collect      = 1'b0;
    hammer_read         = 1'b0;
    hammer_target       = null;
    hammer_run          = 0;
    hammer_run_max      = 0;
    hammer_writes       = 0;
    span_writes_max     = 0;
    cycle               = 0;
    frames_started      = 0;
    packets_released    = 0;
    beats_read          = 0;
    pairs_read          = 0;
    zero_reads          = 0;
    resets              = 0;
    foreach (outcome_count[index]) outcome_count[index] = 0;
    foreach (port_no_id[index]) port_no_id[index] = 0;
    traffic_on    = 1'b0;
    pressure      = 1'b0;
    hold_releases = 1'b0;
    toggle_enable = 1'b0;
    enable        = 1'b1;
    block_time    = 64'h1000;
    s_axis_tvalid = '0;
    for (int unsigned port = 0; port < NP; port++) begin
      drive_frame[port] = null;
      drive_gap[port]   = 0;
      next_start[port]  = 0;
    end
    set_phase(85, 6, 0);
    clear_model();
`ifdef TB_PROOF
    // Sixteen cells and eight IDs a port run short all the time
    pressure = 1'b1;
`endif
    // Reset falls after time zero so that every register sees the edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Frames on all ports with gaps
    traffic_on = 1'b1;
    run_frames(FRAMES_PER_PHASE);

    // Back to back at full beat rate, paced to the line rate
    set_phase(100, 0, 0);
    run_frames(FRAMES_PER_PHASE);

    // Runts, giants and bad FCS
    set_phase(90, 3, 30);
    run_frames(FRAMES_PER_PHASE);

    // Enable toggling under traffic
    set_phase(85, 4, 5);
    @(negedge clk);
    enable = 1'b0;
    run_frames(4 * NP);
    @(negedge clk);
    enable = 1'b1;
    toggle_enable = 1'b1;
    run_frames(FRAMES_PER_PHASE);
    toggle_enable = 1'b0;
    @(negedge clk);
    enable = 1'b1;

    // Resets in mid-frame
    for (int unsigned count = 0; count < 3; count++) begin
      run_frames(FRAMES_PER_PHASE / 4);
      pulse_reset();
    end
    run_frames(FRAMES_PER_PHASE / 2);

    // Capture requests every cycle under line rate on every port, from a
    // backlog of 1,500-byte frames built up while capture was held
    drain();
    check_no_leak();
`ifndef TB_PROOF
    set_phase(100, 0, 0);
    fixed_length      = CAPTURE_FRAME_BYTES;
    capture_hold      = 1'b1;
    traffic_on        = 1'b1;
    wait (capture_queue.size() >= CAPTURE_BACKLOG);
    @(negedge clk);
    capture_hold      = 1'b0;
    read_wait_max     = 0;
    phase_latency_max = 0;
    begin
      int unsigned start_count;
      real         capture_rate;
      start_count = capture_pairs_seen;
      repeat (CAPTURE_WINDOW) begin
        @(posedge clk);
        if (capture_queue.size() == 0) begin
          $fatal(1, "FAIL: capture backlog ran out during the rate window");
        end
      end
      capture_rate = real'(capture_pairs_seen - start_count) / real'(CAPTURE_WINDOW);
      $display("tb_pktbuf: capture delivered %0.3f pairs a cycle over %0d cycles at line rate",
               capture_rate, CAPTURE_WINDOW);
`ifndef JM_NETLIST
      $display("tb_pktbuf: engine reads waited at most %0d cycles for a bank, latency %0d cycles",
               read_wait_max, phase_latency_max);
`else
      $display("tb_pktbuf: engine read latency at most %0d cycles", phase_latency_max);
`endif
      if (capture_rate < CAPTURE_RATE) begin
        $fatal(1, "FAIL: capture rate %0.3f pairs a cycle, below %0.2f", capture_rate,
               CAPTURE_RATE);
      end
    end
    fixed_length = 0;
    drain();
    check_no_leak();

    // Back-to-back two-beat frames against a read of one bank
    bank_hammer();
    check_no_leak();
`endif

    // Pools run dry while nothing is released: IDs with short frames, then
    // cells with long ones
    drain();
    check_no_leak();
    pressure      = 1'b1;
    hold_releases = 1'b1;
    traffic_on    = 1'b1;
    set_phase(95, 1, 0);
    short_only = 1'b1;
    wait (outcome_count[OUT_NO_ID] > 4);
    run_frames(FRAMES_PER_PHASE / 8);
    for (int unsigned port = 0; port < NP; port++) begin
      wait (port_no_id[port] != 0);
    end
    traffic_on = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      wait (drive_frame[port] == null);
    end
    repeat (FRAME_END_DELAY + 10) @(posedge clk);
    empty_pool_classes();

    // Release every held single-cell packet at once and measure the rate
    traffic_on = 1'b0;
    for (int unsigned port = 0; port < NP; port++) begin
      wait (drive_frame[port] == null);
    end
    repeat (FRAME_END_DELAY + 10) @(posedge clk);
    wait (release_queue.size() == live.size());
    begin
      longint unsigned start_cycle;
      int unsigned     start_count;
      int unsigned     burst;
      start_cycle   = cycle;
      start_count   = packets_released;
      burst         = release_queue.size();
      release_burst = 1'b1;
      hold_releases = 1'b0;
      wait (live.size() == 0);
      release_rate = real'(packets_released - start_count) / real'(cycle - start_cycle);
      $display("tb_pktbuf: %0d single-cell packets released in %0d cycles, %0.2f a cycle", burst,
               cycle - start_cycle, release_rate);
      // The proof size holds too few packets for a rate
      if (NP * IDS >= 256 && (burst < 200 || release_rate < RELEASE_RATE)) begin
        $fatal(1, "FAIL: release rate %0.2f packets a cycle over %0d packets", release_rate, burst);
      end
      release_burst = 1'b0;
      short_only    = 1'b0;
    end
    drain();
    check_no_leak();
    hold_releases = 1'b1;
    traffic_on    = 1'b1;
    long_percent  = 70;
    wait (outcome_count[OUT_NO_CELL] > 4);
    run_frames(FRAMES_PER_PHASE / 8);
    hold_releases = 1'b0;
    drain();
`ifndef TB_PROOF
    pressure = 1'b0;
`endif

    check_no_leak();
    if (outcome_count[OUT_ACCEPTED] < FRAMES_PER_PHASE / 2 || outcome_count[OUT_RUNT] == 0
        || (outcome_count[OUT_GIANT] == 0 && CELLS * CELL_BYTES > MAX_BYTES)
        || outcome_count[OUT_BAD_FCS] == 0
        || outcome_count[OUT_DISABLED] == 0 || outcome_count[OUT_RESYNC] == 0
        || zero_reads == 0) begin
      $fatal(
          1,
          "FAIL: thin coverage: %0d accepted, %0d runt, %0d giant, %0d bad FCS, %0d disabled, %0d resync, %0d zero reads",
          outcome_count[OUT_ACCEPTED], outcome_count[OUT_RUNT], outcome_count[OUT_GIANT],
          outcome_count[OUT_BAD_FCS], outcome_count[OUT_DISABLED], outcome_count[OUT_RESYNC],
          zero_reads);
    end
    $display(
        "tb_pktbuf: %0d frames, %0d accepted, %0d runt, %0d giant, %0d bad FCS, %0d no cell, %0d no ID, %0d disabled, %0d resync",
        frames_started, outcome_count[OUT_ACCEPTED], outcome_count[OUT_RUNT],
        outcome_count[OUT_GIANT], outcome_count[OUT_BAD_FCS], outcome_count[OUT_NO_CELL],
        outcome_count[OUT_NO_ID], outcome_count[OUT_DISABLED], outcome_count[OUT_RESYNC]);
    $display(
        "tb_pktbuf: %0d released, %0d beats read, %0d pairs captured, %0d zero beats, %0d resets, %0d cycles",
        packets_released, beats_read, pairs_read, zero_reads, resets, cycle);
    $display("tb_pktbuf: capture took %0d of %0d cycles offered, reads %0d of %0d",
             capture_taken_count, capture_offered, read_accepted, read_offered);
    $display("tb_pktbuf: read latency %0d to %0d cycles, capture %0d to %0d cycles",
             read_latency_min, read_latency_max, capture_latency_min, capture_latency_max);
`ifndef JM_NETLIST
    $display("tb_pktbuf: at most %0d writes to one bank in %0d cycles", span_writes_max, BANK_SPAN);
`endif
    $display("tb_pktbuf: beats written %0d to %0d cycles after they entered the write FIFO",
             write_delay_min, write_delay_max);
    $display("PASS");
    $finish;
  end

  always @(posedge clk) begin
    block_time <= block_time + 64'd3;
  end

  // Bank measurements
  // The bank writes and an engine's bank wait are read inside the RTL, so a
  // netlist run (JM_NETLIST) leaves them and the bank-wait bound to the RTL
  // run.
`ifndef JM_NETLIST

  // Writes to the hammered bank while the hammer reads it
  always @(posedge clk) begin
    if (rst_n && hammer_read) begin
      if (u_pktbuf.write_busy_q[HAMMER_BANK]) begin
        hammer_writes++;
        hammer_run++;
        hammer_run_max = (hammer_run > hammer_run_max) ? hammer_run : hammer_run_max;
      end else begin
        hammer_run = 0;
      end
    end
  end

  // Most writes to one bank in any BANK_SPAN cycles, over the whole test
  logic        [CFG.num_banks-1:0] span_history[    BANK_SPAN];
  int unsigned                     span_count  [CFG.num_banks];

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (span_history[index]) span_history[index] = '0;
      foreach (span_count[bank]) span_count[bank] = 0;
    end else begin
      for (int unsigned bank = 0; bank < CFG.num_banks; bank++) begin
        span_count[bank] += int'(u_pktbuf.write_busy_q[bank]);
        span_count[bank] -= int'(span_history[BANK_SPAN-1][bank]);
        span_writes_max = (span_count[bank] > span_writes_max) ? span_count[bank] : span_writes_max;
      end
      for (int unsigned index = BANK_SPAN - 1; index > 0; index--) begin
        span_history[index] = span_history[index-1];
      end
      span_history[0] = u_pktbuf.write_busy_q;
    end
  end

`endif

  // Cycles from a beat entering a port's write FIFO to its write, by the
  // order number the port gives it
  int unsigned write_delay_min;
  int unsigned write_delay_max;

  initial begin
    write_delay_min = '1;
    write_delay_max = 0;
  end

  for (genvar port = 0; port < NP; port++) begin : g_write_delay
    longint unsigned pushed[1<<16];

    always @(posedge clk) begin
      if (rst_n) begin
        if (u_ingress.g_port[port].u_port.push_beat) begin
          pushed[u_ingress.g_port[port].u_port.push_count_q] = cycle;
        end
        for (int unsigned slot = 0; slot < NP; slot++) begin
          if (u_ingress.take[port][slot]) begin
            int unsigned delay;
            delay = int'(cycle - pushed[u_ingress.g_port[port].u_port.slot_q[slot].order]);
            write_delay_min = (delay < write_delay_min) ? delay : write_delay_min;
            write_delay_max = (delay > write_delay_max) ? delay : write_delay_max;
          end
        end
      end
    end
  end

`ifndef JM_NETLIST
  // Longest bank wait of an engine read in the capture rate window
  always @(posedge clk) begin
    for (int unsigned engine = 0; engine < NE; engine++) begin
      if (rst_n && int'(u_pktbuf.engine_wait[engine]) > read_wait_max) begin
        read_wait_max = int'(u_pktbuf.engine_wait[engine]);
      end
    end
  end
`endif

endmodule
