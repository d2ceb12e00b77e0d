// =============================================================================
// tb_flowctx.sv : flow cache and dispatch against a reordering memory
// =============================================================================

module tb_flowctx;

  import jm_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

  // A small cache so that many flows meet on few sets; JM_CFG_FULL and
  // JM_CFG_PROOF are built with +define+TB_FULL and +define+TB_PROOF.
`ifdef TB_FULL
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`elsif TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = '{
      num_ports            : 4,
      num_cells            : 64,
      num_banks            : 16,
      ids_per_port         : 16,
      max_cells_per_packet : 38,
      num_engines          : 2,
      threads_per_engine   : 4,
      tcam_entries         : 8,
      num_slices           : 2,
      sets_per_slice       : 2,
      lines_per_set        : 4,
      fill_entries         : 8,
      writeback_entries    : 4,
      num_rings            : 2,
      staging_blocks       : 4,
      max_bursts           : 4,
      call_depth           : 4,
      min_frame_bytes      : 60,
      max_frame_bytes      : 9600,
      num_classes          : 16
  };
`endif

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned THREADS = CFG.threads_per_engine;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned SLICE_BITS = (NS > 1) ? $clog2(NS) : 0;
  localparam int unsigned SET_BITS = $clog2(CFG.sets_per_slice);
  localparam int unsigned TABLE_LOG2 = 16;
  localparam int unsigned BUCKETS = 1 << (TABLE_LOG2 - 1);
  localparam logic [63:0] TABLE_BASE = 64'h0000_0012_3400_0000;
  localparam logic [47:0] TIMEOUT = 48'd6000;
  localparam int unsigned TIME_STEP = 2;

  // Flows: hot flows share few sets, cold flows come back after their timeout
  localparam int unsigned FLOWS = 40;
  localparam int unsigned COLD_FLOWS = 8;
  localparam int unsigned DIRECTED_FLOWS = 440 + NS * CFG.sets_per_slice * CFG.lines_per_set;
  // The line-rate load at full size runs over many more flows, because the
  // packets of one flow run one at a time
`ifdef TB_FULL
  localparam int unsigned RATE_FLOWS = 960;
`else
  localparam int unsigned RATE_FLOWS = 0;
`endif
  localparam int unsigned TRAFFIC_FLOWS = FLOWS + DIRECTED_FLOWS + RATE_FLOWS;
  // The flows of the last directed case follow all others, so that they
  // leave the random sequence of the earlier phases as it was
  localparam int unsigned AGE_FIRST = DIRECTED_FLOWS + RATE_FLOWS;
  localparam int unsigned AGE_FLOWS = 24;
  localparam int unsigned ALL_FLOWS = TRAFFIC_FLOWS + AGE_FLOWS;
  localparam int unsigned HIGH_BUCKET_VALUES = 6;

  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam int unsigned OFFSET_CYCLES = 6000;
  localparam int unsigned SCAN_CYCLES = 20000;
  // The last case clears the table a second time
  localparam int unsigned WATCHDOG_CYCLES = 400000 + 6 * BUCKETS;
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned SEED = 32'h5eed_0001;

  // ===========================================================================
  // Clock, reset, time
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  time_t block_time;
  longint unsigned cycle;

  int unsigned time_step = TIME_STEP;

  always #1 clk = !clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_time <= 64'd1000;
      cycle      <= 0;
    end else begin
      block_time <= block_time + time_step;
      cycle      <= cycle + 1;
    end
  end

  // ===========================================================================
  // Device under test
  // ===========================================================================

  block_cfg_t                             cfg;
  logic                                   table_clear;
  logic                                   cache_flush;
  logic                                   clear_busy;
  logic                                   clear_done;
  logic                                   flush_busy;
  logic                                   flush_done;
  logic             [             NS-1:0] lookup_valid;
  logic             [             NS-1:0] lookup_ready;
  lookup_req_t      [             NS-1:0] lookup;
  logic             [             NS-1:0] oldest_valid;
  time_t            [             NS-1:0] oldest_time;
  logic             [             NS-1:0] result_valid;
  logic             [             NS-1:0] result_ready;
  lookup_resp_t     [             NS-1:0] result;
  logic             [             NS-1:0] line_event_valid;
  logic             [             NS-1:0] line_event_ready;
  line_event_t      [             NS-1:0] line_event;
  logic             [             NS-1:0] context_req_valid;
  logic             [             NS-1:0] context_req_ready;
  context_req_t     [             NS-1:0] context_req;
  logic             [             NS-1:0] context_resp_valid;
  context_resp_t    [             NS-1:0] context_resp;
  logic             [             NS-1:0] context_write_valid;
  logic             [             NS-1:0] context_write_ready;
  context_write_t   [             NS-1:0] context_write;
  logic                                   flow_end_valid;
  logic                                   flow_end_ready;
  flow_end_record_t                       flow_end;
  slice_stats_t     [             NS-1:0] slice_stats;
  stat_count_t                            bus_error;
  logic             [             NP-1:0] bypass_valid;
  logic             [             NP-1:0] bypass_ready;
  pkt_t             [             NP-1:0] bypass;
  logic             [             NE-1:0] handoff_valid;
  logic             [             NE-1:0] handoff_ready;
  handoff_t         [             NE-1:0] handoff;
  logic             [             NE-1:0] retire_valid;
  logic             [             NE-1:0] retire_ready;
  retire_t          [             NE-1:0] retire;
  logic                                   error_valid;
  logic                                   error_ready;
  verdict_msg_t                           error;
  logic                                   stat_fill_error;
  logic                                   stat_no_flow;

  logic             [       MEM_ID_W-1:0] awid;
  logic             [     AXI_ADDR_W-1:0] awaddr;
  logic             [                7:0] awlen;
  logic             [                2:0] awsize;
  logic             [                1:0] awburst;
  logic                                   awvalid;
  logic                                   awready;
  logic             [     AXI_DATA_W-1:0] wdata;
  logic             [   AXI_DATA_W/8-1:0] wstrb;
  logic                                   wlast;
  logic                                   wvalid;
  logic                                   wready;
  logic             [       MEM_ID_W-1:0] bid;
  logic             [                1:0] bresp;
  logic                                   bvalid;
  logic                                   bready;
  logic             [       MEM_ID_W-1:0] arid;
  logic             [     AXI_ADDR_W-1:0] araddr;
  logic             [                7:0] arlen;
  logic             [                2:0] arsize;
  logic             [                1:0] arburst;
  logic                                   arvalid;
  logic                                   arready;
  logic             [       MEM_ID_W-1:0] rid;
  logic             [     AXI_DATA_W-1:0] rdata;
  logic             [                1:0] rresp;
  logic                                   rlast;
  logic                                   rvalid;
  logic                                   rready;

  jm_flowctx #(
      .CFG(CFG)
  ) u_flowctx (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .block_time         (block_time),
      .table_clear        (table_clear),
      .cache_flush        (cache_flush),
      .clear_busy         (clear_busy),
      .clear_done         (clear_done),
      .flush_busy         (flush_busy),
      .flush_done         (flush_done),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
      .oldest_valid       (oldest_valid),
      .oldest_time        (oldest_time),
      .result_valid       (result_valid),
      .result_ready       (result_ready),
      .result             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .flow_end_valid     (flow_end_valid),
      .flow_end_ready     (flow_end_ready),
      .flow_end           (flow_end),
      .m_mem_awid         (awid),
      .m_mem_awaddr       (awaddr),
      .m_mem_awlen        (awlen),
      .m_mem_awsize       (awsize),
      .m_mem_awburst      (awburst),
      .m_mem_awvalid      (awvalid),
      .m_mem_awready      (awready),
      .m_mem_wdata        (wdata),
      .m_mem_wstrb        (wstrb),
      .m_mem_wlast        (wlast),
      .m_mem_wvalid       (wvalid),
      .m_mem_wready       (wready),
      .m_mem_bid          (bid),
      .m_mem_bresp        (bresp),
      .m_mem_bvalid       (bvalid),
      .m_mem_bready       (bready),
      .m_mem_arid         (arid),
      .m_mem_araddr       (araddr),
      .m_mem_arlen        (arlen),
      .m_mem_arsize       (arsize),
      .m_mem_arburst      (arburst),
      .m_mem_arvalid      (arvalid),
      .m_mem_arready      (arready),
      .m_mem_rid          (rid),
      .m_mem_rdata        (rdata),
      .m_mem_rresp        (rresp),
      .m_mem_rlast        (rlast),
      .m_mem_rvalid       (rvalid),
      .m_mem_rready       (rready),
      .stats              (slice_stats),
      .bus_error          (bus_error)
  );

  jm_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .lookup_valid       (result_valid),
      .lookup_ready       (result_ready),
      .lookup             (result),
      .line_event_valid   (line_event_valid),
      .line_event_ready   (line_event_ready),
      .line_event         (line_event),
      .bypass_valid       (bypass_valid),
      .bypass_ready       (bypass_ready),
      .bypass             (bypass),
      .context_req_valid  (context_req_valid),
      .context_req_ready  (context_req_ready),
      .context_req        (context_req),
      .context_resp_valid (context_resp_valid),
      .context_resp       (context_resp),
      .context_write_valid(context_write_valid),
      .context_write_ready(context_write_ready),
      .context_write      (context_write),
      .handoff_valid      (handoff_valid),
      .handoff_ready      (handoff_ready),
      .handoff            (handoff),
      .retire_valid       (retire_valid),
      .retire_ready       (retire_ready),
      .retire             (retire),
      .error_valid        (error_valid),
      .error_ready        (error_ready),
      .error              (error),
      .stat_fill_error    (stat_fill_error),
      .stat_no_flow       (stat_no_flow)
  );

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int unsigned errors = 0;

  function automatic void fail(string reason);
    if (errors == 0) begin
      $display("FAIL: %s (cycle %0d)", reason, cycle);
    end else if (errors < 20) begin
      $display("also: %s (cycle %0d)", reason, cycle);
    end
    errors++;
  endfunction

  // ===========================================================================
  // Flow memory model
  // ===========================================================================

  // Beats never written read as garbage in which every record looks valid.
  // Reads return whole bursts in any order between IDs after a random delay,
  // and writes land in memory only when their response is sent.
  logic        [AXI_DATA_W-1:0] memory                  [logic [63:0]];
  int unsigned                  read_error_percent = 0;
  int unsigned                  write_error_percent = 0;
  int unsigned                  max_latency = 60;
  int unsigned                  write_latency_min = 0;
  logic                         hold_reads = 1'b0;
  logic                         hold_one_armed = 1'b0;
  logic        [          63:0] hold_one_address;
  int                           probe_read_id = -1;
  logic                         steady_reads = 1'b0;
  logic        [          63:0] probe_address;
  logic                         fail_read_armed = 1'b0;
  logic        [          63:0] fail_read_address;
  int unsigned                  reads_failed = 0;
  int unsigned                  writes_failed = 0;
  int unsigned                  clear_writes = 0;

  function automatic logic [AXI_DATA_W-1:0] garbage(logic [63:0] address);
    logic [AXI_DATA_W-1:0] beat;
    logic [63:0] mix;
    mix = address ^ 64'h9e37_79b9_7f4a_7c15;
    for (int word = 0; word < AXI_DATA_W / 64; word++) begin
      mix = mix * 64'h5851_f42d_4c95_7f2d + 64'h1405_7b7e_f767_814f;
      beat[word*64+:64] = mix ^ (mix >> 29);
    end
    if (address[6]) begin
      beat[AXI_DATA_W-1] = 1'b1;
    end
    return beat;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_beat(logic [63:0] address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return garbage(address);
  endfunction

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [63:0]         address;
    longint unsigned     due;
  } read_req_t;

  typedef struct {
    logic [MEM_ID_W-1:0]   id;
    logic [63:0]           address;
    int unsigned           beats;
    logic [AXI_DATA_W-1:0] data[$];
    longint unsigned       due;
    logic                  failed;
  } write_req_t;

  read_req_t  reads_waiting[$];
  write_req_t writes_open  [$];
  write_req_t writes_done  [$];
  typedef logic [AXI_DATA_W-1:0] beats_t[$];
  beats_t                     write_bursts        [$];
  beats_t                     write_beats;
  read_req_t                  burst;
  logic                       burst_active = 1'b0;
  int unsigned                burst_beat;
  logic                       burst_failed;
  logic        [MEM_ID_W-1:0] ids_reading         [$];

  // Interleaved read data: beats of up to OPEN_BURSTS open bursts in random
  // order, each burst still in its own beat order and ending with rlast
  localparam int unsigned OPEN_BURSTS = 4;
  logic                       interleave_reads = 1'b0;
  read_req_t                  open_bursts         [$];
  int unsigned                open_beats          [$];
  int unsigned                open_error_beat     [$];
  int unsigned                open_pick;
  int unsigned                interleaved_beats = 0;
  logic        [MEM_ID_W-1:0] last_beat_id;
  logic                       last_beat_last = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    read_req_t   request;
    write_req_t  write_req;
    int unsigned pick;
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin

      // Read addresses
      if (arvalid && arready) begin
        if (arlen != 8'd3 || arsize != 3'd6 || arburst != 2'b01) begin
          fail("fill burst is not four 64-byte beats");
        end
        if (araddr[7:0] != 8'd0) begin
          fail("fill address not bucket aligned");
        end
        foreach (ids_reading[index]) begin
          if (ids_reading[index] == arid) begin
            fail("read ID reused while outstanding");
          end
        end
        ids_reading.push_back(arid);
        if (probe_read_id < 0 && araddr == probe_address) begin
          probe_read_id = int'(arid);
        end
        request.id      = arid;
        request.address = araddr;
        request.due     = cycle + 1 + $urandom_range(max_latency);
        reads_waiting.push_back(request);
      end
      arready <= steady_reads || ($urandom_range(99) < 80);

      // Read data, interleaved between open bursts
      if (interleave_reads) begin
        if (rvalid && rready) begin
          if (!last_beat_last && rid != last_beat_id) begin
            interleaved_beats++;
          end
          last_beat_id   = rid;
          last_beat_last = rlast;
          rvalid <= 1'b0;
          open_beats[open_pick]++;
          if (rlast) begin
            foreach (ids_reading[index]) begin
              if (ids_reading[index] == rid) begin
                ids_reading.delete(index);
                break;
              end
            end
            open_bursts.delete(open_pick);
            open_beats.delete(open_pick);
            open_error_beat.delete(open_pick);
          end
        end
        for (int index = 0; index < reads_waiting.size(); index++) begin
          if (open_bursts.size() < OPEN_BURSTS && reads_waiting[index].due <= cycle
              && !hold_reads) begin
            open_bursts.push_back(reads_waiting[index]);
            open_beats.push_back(0);
            // A failed read has its error on one beat only
            if ($urandom_range(99) < read_error_percent) begin
              open_error_beat.push_back($urandom_range(3));
              reads_failed++;
            end else begin
              open_error_beat.push_back(4);
            end
            reads_waiting.delete(index);
            index--;
          end
        end
        if (!(rvalid && !rready) && open_bursts.size() != 0 && $urandom_range(3) != 0) begin
          open_pick = $urandom_range(open_bursts.size() - 1);
          rvalid <= 1'b1;
          rid    <= open_bursts[open_pick].id;
          rdata  <= read_beat(open_bursts[open_pick].address + 64'(open_beats[open_pick] * 64));
          rresp  <= (open_error_beat[open_pick] == open_beats[open_pick]) ? 2'b10 : 2'b00;
          rlast  <= (open_beats[open_pick] == 3);
        end
      end

      // Read data, one whole burst at a time
      if (!interleave_reads && rvalid && rready) begin
        burst_beat++;
        if (rlast) begin
          rvalid <= 1'b0;
          burst_active = 1'b0;
          foreach (ids_reading[index]) begin
            if (ids_reading[index] == rid) begin
              ids_reading.delete(index);
              break;
            end
          end
        end
      end
      if (!interleave_reads && !burst_active) begin
        pick = reads_waiting.size();
        for (int index = 0; index < reads_waiting.size(); index++) begin
          if (reads_waiting[index].due <= cycle
              && !(hold_one_armed && reads_waiting[index].address == hold_one_address)
              && (pick == reads_waiting.size() || $urandom_range(
                  1
              ) == 1)) begin
            pick = index;
          end
        end
        if (pick < reads_waiting.size() && !hold_reads && (steady_reads || $urandom_range(
                3
            ) != 0)) begin
          burst = reads_waiting[pick];
          reads_waiting.delete(pick);
          burst_active = 1'b1;
          burst_beat   = 0;
          burst_failed = ($urandom_range(99) < read_error_percent);
          if (fail_read_armed && burst.address == fail_read_address) begin
            burst_failed    = 1'b1;
            fail_read_armed = 1'b0;
          end
          if (burst_failed) begin
            reads_failed++;
          end
        end
      end
      if (!interleave_reads && burst_active && !(rvalid && !rready)
          && !(rvalid && rready && rlast)) begin
        rvalid <= 1'b1;
        rid    <= burst.id;
        rdata  <= read_beat(burst.address + 64'(burst_beat * 64));
        rresp  <= burst_failed ? 2'b10 : 2'b00;
        rlast  <= (burst_beat == 3);
      end

      // Write addresses and data
      if (awvalid && awready) begin
        if (awsize != 3'd6 || awburst != 2'b01) begin
          fail("write burst size or type");
        end
        write_req.id      = awid;
        write_req.address = awaddr;
        write_req.beats   = int'(awlen) + 1;
        write_req.data    = {};
        write_req.due     = 0;
        write_req.failed  = 1'b0;
        writes_open.push_back(write_req);
        if (awid[MEM_ID_W-1]) begin
          clear_writes++;
          if (awlen != 8'd3 || awaddr[7:0] != 8'd0) begin
            fail("clear burst is not one bucket");
          end
        end else if (awlen != 8'd1 || awaddr[6:0] != 7'd0) begin
          fail("write-back is not one aligned record");
        end
      end
      awready <= ($urandom_range(99) < 80);
      if (wvalid && wready) begin
        if (wstrb != '1) begin
          fail("partial write strobe");
        end
        write_beats.push_back(wdata);
        if (wlast) begin
          write_bursts.push_back(write_beats);
          write_beats = {};
        end
      end
      while (writes_open.size() != 0 && write_bursts.size() != 0) begin
        write_req = writes_open.pop_front();
        write_req.data = write_bursts.pop_front();
        if (write_req.data.size() != write_req.beats) begin
          fail("write burst length differs from its address");
        end
        write_req.due    = cycle + 1 + write_latency_min + $urandom_range(max_latency);
        write_req.failed = !write_req.id[MEM_ID_W-1] && ($urandom_range(99) < write_error_percent);
        writes_done.push_back(write_req);
      end
      wready <= ($urandom_range(99) < 85);

      // Write responses in any order; the data lands as the response goes
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        pick = writes_done.size();
        for (int index = 0; index < writes_done.size(); index++) begin
          if (writes_done[index].due <= cycle && (pick == writes_done.size() || $urandom_range(
                  1
              ) == 1)) begin
            pick = index;
          end
        end
        if (pick < writes_done.size()) begin
          write_req = writes_done[pick];
          writes_done.delete(pick);
          for (int beat = 0; beat < write_req.beats; beat++) begin
            memory[write_req.address+64'(beat*64)] = write_req.data[beat];
          end
          if (write_req.failed) begin
            writes_failed++;
          end
          bvalid <= 1'b1;
          bid    <= write_req.id;
          bresp  <= write_req.failed ? 2'b10 : 2'b00;
        end
      end
    end
  end

  // ===========================================================================
  // Bus order monitor
  // ===========================================================================

  // Rules M1 to M4 of the flow table ordering, checked on the AXI channels.
  // A write counts from its address handshake to its response.
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [63:0]         address;
    logic                clear;
    logic                zero;
    int unsigned         serial;
  } bus_write_t;

  logic        [63:0] bus_reads                [logic [MEM_ID_W-1:0]];
  bus_write_t         bus_writes               [$];
  int unsigned        write_serials            [$];
  logic               burst_zero               [$];
  int unsigned        next_serial = 0;
  logic               bus_beats_zero = 1'b1;
  int unsigned        write_then_fill = 0;
  int unsigned        zero_write_then_fill = 0;
  logic               lookup_behind_write      [logic [        63:0]];
  // Writes that a lookup found outstanding on its bucket, by serial
  typedef struct {
    logic [63:0] bucket;
    int unsigned serial;
  } behind_t;

  behind_t     behind_list  [$];
  logic        serial_zero  [int unsigned];
  logic        bucket_writes[logic          [63:0]];
  int unsigned bucket_reads [logic          [63:0]];

  function automatic logic [63:0] bucket_of_address(logic [63:0] address);
    return address & ~64'hFF;
  endfunction

  function automatic logic [63:0] bucket_address(int unsigned bucket);
    return TABLE_BASE + 64'(bucket) * 256;
  endfunction

  always @(posedge clk) begin
    logic       [63:0] bucket;
    bus_write_t        write_entry;
    int                found;
    logic              behind_zero;
    if (rst_n) begin

      // Idle only with nothing out on the bus
      if (u_flowctx.idle && (bus_reads.num() != 0 || bus_writes.size() != 0)) begin
        fail($sformatf("idle with %0d reads and %0d writes out on the bus", bus_reads.num(),
                       bus_writes.size()));
      end
      if (u_flowctx.idle && (arvalid || awvalid || wvalid)) begin
        fail("idle with a request on the bus");
      end

      // Responses first, so that a read in the cycle of a response is legal
      if (bvalid && bready) begin
        found = -1;
        foreach (bus_writes[index]) begin
          if (found < 0 && bus_writes[index].id == bid) begin
            found = index;
          end
        end
        if (found < 0) begin
          fail("write response with no write outstanding");
        end else begin
          bus_writes.delete(found);
        end
      end
      if (rvalid && rready && rlast) begin
        bus_reads.delete(rid);
      end

      // M1 and M3 at a read
      if (arvalid && arready) begin
        bucket = bucket_of_address(araddr);
        foreach (bus_writes[index]) begin
          if (bucket_of_address(bus_writes[index].address) == bucket) begin
            fail($sformatf("M1: read of bucket %h while a write to it is out", bucket));
          end
        end
        foreach (bus_reads[id]) begin
          if (bus_reads[id] == bucket) begin
            fail($sformatf("M3: second read of bucket %h", bucket));
          end
        end
        bus_reads[arid] = bucket;
        if (bucket_reads.exists(bucket)) begin
          bucket_reads[bucket]++;
        end else begin
          bucket_reads[bucket] = 1;
        end
        if (lookup_behind_write.exists(bucket)) begin
          write_then_fill++;
          lookup_behind_write.delete(bucket);
        end
        behind_zero = 1'b0;
        for (int index = behind_list.size() - 1; index >= 0; index--) begin
          if (behind_list[index].bucket == bucket) begin
            if (serial_zero.exists(behind_list[index].serial)) begin
              behind_zero = behind_zero || serial_zero[behind_list[index].serial];
            end
            behind_list.delete(index);
          end
        end
        if (behind_zero) begin
          zero_write_then_fill++;
        end
      end

      // M2 and M4 at a write
      if (awvalid && awready) begin
        bucket = bucket_of_address(awaddr);
        foreach (bus_reads[id]) begin
          if (bus_reads[id] == bucket) begin
            fail($sformatf("M2: write to bucket %h while it is read", bucket));
          end
        end
        foreach (bus_writes[index]) begin
          if (bus_writes[index].address == awaddr) begin
            fail($sformatf("M4: second write to record %h", awaddr));
          end
        end
        write_entry.id      = awid;
        write_entry.address = awaddr;
        write_entry.clear   = awid[MEM_ID_W-1];
        write_entry.zero    = 1'b0;
        write_entry.serial  = next_serial;
        bus_writes.push_back(write_entry);
        if (!write_entry.clear) begin
          bucket_writes[bucket] = 1'b1;
        end
        write_serials.push_back(next_serial);
        next_serial++;
      end

      // Zero records, known at the last beat; data may lead its address
      if (wvalid && wready) begin
        bus_beats_zero = bus_beats_zero && (wdata == '0);
        if (wlast) begin
          burst_zero.push_back(bus_beats_zero);
          bus_beats_zero = 1'b1;
        end
      end
      while (write_serials.size() != 0 && burst_zero.size() != 0) begin
        foreach (bus_writes[index]) begin
          if (bus_writes[index].serial == write_serials[0]) begin
            bus_writes[index].zero = burst_zero[0];
          end
        end
        serial_zero[write_serials[0]] = burst_zero[0];
        void'(write_serials.pop_front());
        void'(burst_zero.pop_front());
      end
    end
  end

  // ===========================================================================
  // Flows and the table model
  // ===========================================================================

  typedef struct {
    flow_key_t       key;
    logic [31:0]     hash;
    logic            cold;
    logic            context_valid;
    reg_t            f0;
    program_t        program_number;
    logic            retired;
    time_t           last_seen;
    logic            maybe_lost;
    logic            ended_valid;
    reg_t            ended_f0;
    program_t        ended_program_number;
    time_t           ended_last_seen;
    int unsigned     in_flight;
    longint unsigned last_serial;
    logic            seq_seen;
    flow_index_t     flow_index;
  } flow_t;

  flow_t flows[ALL_FLOWS];

  function automatic int flow_of_key(flow_key_t key);
    for (int flow = 0; flow < ALL_FLOWS; flow ++) begin
      if (flows[flow].key == key) begin
        return flow;
      end
    end
    return -1;
  endfunction

  function automatic logic model_expired(time_t now, time_t last_seen);
    return (now - last_seen) > {16'd0, TIMEOUT};
  endfunction

  // Program number that the engine model writes with a context. It changes
  // with every retirement of a flow and is never 0, the number of a new
  // context, so that a stale or lost number shows.
  function automatic program_t written_program(int flow, reg_t f0);
    return program_t'((32'(flow) + f0) % 15 + 1);
  endfunction

  // Packets in flight, by packet ID
  typedef struct {
    logic            busy;
    int flow;
    pkt_t            packet;
    logic            waited_fill;
    longint unsigned serial;
  } packet_slot_t;

  packet_slot_t packets      [NP*IDS];
  int unsigned  free_ids     [     $];
  pkt_t         slice_queue  [    NS] [$];
  pkt_t         port_queue   [    NP] [$];
  seq_t         next_seq = 0;

  function automatic int id_slot(pkt_id_t id);
    return int'(id[LOCAL_ID_W+:PORT_W]) * IDS + int'(id[LOCAL_ID_W-1:0]);
  endfunction

  function automatic pkt_id_t slot_id(int slot);
    pkt_id_t id;
    id = '0;
    id[LOCAL_ID_W+:PORT_W] = PORT_W'(slot / IDS);
    id[LOCAL_ID_W-1:0] = LOCAL_ID_W'(slot % IDS);
    return id;
  endfunction

  // Builds a packet of a flow, or without a flow when flow < 0
  int unsigned packets_refused = 0;
  longint unsigned packet_serial = 0;

  function automatic void new_packet(int flow);
    pkt_t packet;
    int   slot;
    int   index;
    if (free_ids.size() == 0) begin
      packets_refused++;
      return;
    end
    index = $urandom_range(free_ids.size() - 1);
    slot  = free_ids[index];
    free_ids.delete(index);
    packet                     = '0;
    packet.id                  = slot_id(slot);
    packet.seq                 = next_seq;
    packet.length              = 14'd64;
    packet.arrival_time        = block_time;
    packet.mac_time            = block_time;
    packet.parse.flow_valid    = (flow >= 0);
    packet.parse.flow_class.l3 = L3_IPV4;
    packet.parse.flow_class.l4 = l4_type_e'(2'($urandom_range(3)));
    next_seq++;
    packets[slot].busy        = 1'b1;
    packets[slot].flow        = flow;
    packets[slot].waited_fill = 1'b0;
    packets[slot].serial      = packet_serial;
    packet_serial++;
    if (flow >= 0) begin
      packet.parse.table_hash = flows[flow].hash;
      packets[slot].packet    = packet;
      flows[flow].in_flight++;
      slice_queue[int'(flows[flow].hash)%NS].push_back(packet);
    end else begin
      packets[slot].packet = packet;
      port_queue[int'(packet.id[LOCAL_ID_W+:PORT_W])].push_back(packet);
    end
  endfunction

  function automatic void free_packet(int slot);
    packets[slot].busy = 1'b0;
    free_ids.push_back(slot);
  endfunction

  // ===========================================================================
  // Packet sources
  // ===========================================================================

  always_comb begin
    for (int slice = 0; slice < NS; slice++) begin
      lookup_valid[slice] = (slice_queue[slice].size() != 0);
      lookup[slice]       = '0;
      oldest_valid[slice] = (slice_queue[slice].size() != 0);
      oldest_time[slice]  = '0;
      if (slice_queue[slice].size() != 0) begin
        lookup[slice].packet = slice_queue[slice][0];
        lookup[slice].key    = flows[packets[id_slot(slice_queue[slice][0].id)].flow].key;
        oldest_time[slice]   = slice_queue[slice][0].arrival_time;
      end
    end
    for (int port = 0; port < NP; port++) begin
      bypass_valid[port] = (port_queue[port].size() != 0);
      bypass[port]       = (port_queue[port].size() != 0) ? port_queue[port][0] : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (lookup_valid[slice] && lookup_ready[slice]) begin
          note_lookup(slice, slice_queue[slice][0]);
          void'(slice_queue[slice].pop_front());
        end
      end
      for (int port = 0; port < NP; port++) begin
        if (bypass_valid[port] && bypass_ready[port]) begin
          void'(port_queue[port].pop_front());
        end
      end
    end
  end

  // Packets that waited for a fill, seen between the units
  int unsigned waited_fill_count = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (result_valid[slice] && result_ready[slice] && !result[slice].line_valid) begin
          packets[id_slot(result[slice].packet.id)].waited_fill = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Engine model
  // ===========================================================================

  typedef struct {
    handoff_t        work;
    longint unsigned done;
  } thread_t;

  thread_t         running                 [NE][$];
  int              force_retire_flow = -2;
  logic            force_retire_all = 1'b0;
  int unsigned     hold_min = 1;
  int unsigned     hold_max = 40;
  int unsigned     handoffs = 0;
  int unsigned     retirements = 0;
  int unsigned     new_flows = 0;
  int unsigned     continued = 0;
  int unsigned     aged_during_fill = 0;
  int unsigned     transients = 0;
  longint unsigned last_progress = 0;

  always_comb begin
    for (int engine = 0; engine < NE; engine++) begin
      handoff_ready[engine] = (running[engine].size() < THREADS);
    end
  end

  task automatic check_handoff(handoff_t work);
    int        slot;
    int        flow;
    logic      expired;
    flow_ctx_t fresh;
    slot = id_slot(work.packet.id);
    if (!packets[slot].busy) begin
      fail("hand-off of a packet not in flight");
      return;
    end
    flow = packets[slot].flow;
    if (!work.has_flow) begin
      if (flow >= 0 || work.flow != '0) begin
        fail("packet without a flow handed off with a context");
      end
      return;
    end
    if (flow < 0) begin
      fail("bypass packet handed off with a flow");
      return;
    end

    // Flow order
    if (flows[flow].seq_seen && packets[slot].serial < flows[flow].last_serial) begin
      fail($sformatf("flow %0d handed off out of order", flow));
    end
    flows[flow].seq_seen = 1'b1;
    flows[flow].last_serial = packets[slot].serial;

    // Context against the model
    fresh = '0;
    fresh.timeout = TIMEOUT;
    expired = flows[flow].context_valid &&
        model_expired(work.packet.arrival_time, flows[flow].last_seen);
    if (work.flow.new_flow) begin
      new_flows++;
      if (flows[flow].context_valid && !expired && !flows[flow].maybe_lost) begin
        fail($sformatf(
             "flow %0d restarted while its context was live (F0 %0d)", flow, flows[flow].f0));
      end
      if (work.flow.ctx != fresh) begin
        fail($sformatf("flow %0d new context is not zero with the default timeout", flow));
      end
      if (work.flow.program_number != '0) begin
        fail($sformatf("flow %0d new context has program number %0d", flow,
                       work.flow.program_number));
      end
      if (flows[flow].context_valid) begin
        flows[flow].ended_valid          = 1'b1;
        flows[flow].ended_f0             = flows[flow].f0;
        flows[flow].ended_program_number = flows[flow].program_number;
        flows[flow].ended_last_seen      = flows[flow].last_seen;
      end
      if (expired && packets[slot].waited_fill) begin
        aged_during_fill++;
      end
    end else begin
      continued++;
      if (!flows[flow].context_valid) begin
        fail($sformatf("flow %0d continued a context that does not exist", flow));
      end else if (expired) begin
        fail($sformatf("flow %0d continued an expired context", flow));
      end else if (work.flow.ctx.regs[0] != flows[flow].f0) begin
        fail($sformatf(
             "flow %0d saw F0 %0d, its predecessor wrote %0d",
             flow,
             work.flow.ctx.regs[0],
             flows[flow].f0
             ));
      end
      if (flows[flow].context_valid && !expired
          && work.flow.program_number != flows[flow].program_number) begin
        fail($sformatf(
             "flow %0d saw program number %0d, its predecessor wrote %0d",
             flow,
             work.flow.program_number,
             flows[flow].program_number
             ));
      end else if (flows[flow].context_valid && !expired && flows[flow].retired
                   && packets[slot].waited_fill) begin
        hit("program refill");
      end
    end
    if (work.flow.transient) begin
      transients++;
    end
    flows[flow].flow_index = work.flow.flow_index;
    if (work.flow.flow_index[FLOW_INDEX_W-1:1]
        != (flows[flow].hash[TABLE_LOG2-2:0] & ((1 << (TABLE_LOG2 - 1)) - 1))) begin
      fail("flow index is not in the flow's bucket");
    end
  endtask

  task automatic apply_retire(handoff_t work);
    int slot;
    int flow;
    slot = id_slot(work.packet.id);
    flow = packets[slot].flow;
    if (work.has_flow) begin
      flows[flow].context_valid  = 1'b1;
      flows[flow].f0             = work.flow.ctx.regs[0] + 1;
      flows[flow].program_number = written_program(flow, flows[flow].f0);
      flows[flow].retired        = 1'b1;
      flows[flow].last_seen     = work.packet.arrival_time;
      flows[flow].maybe_lost    = work.flow.transient;
      flows[flow].in_flight--;
    end
    free_packet(slot);
  endtask

  int unsigned presented[NE];

  always @(posedge clk or negedge rst_n) begin
    thread_t thread;
    logic    holding;
    if (!rst_n) begin
      retire_valid <= '0;
    end else begin
      for (int engine = 0; engine < NE; engine++) begin
        holding = retire_valid[engine] && !retire_ready[engine];
        if (retire_valid[engine] && retire_ready[engine]) begin
          apply_retire(running[engine][presented[engine]].work);
          running[engine].delete(presented[engine]);
          retirements++;
          last_progress = cycle;
        end
        if (handoff_valid[engine] && handoff_ready[engine]) begin
          check_handoff(handoff[engine]);
          thread.work = handoff[engine];
          thread.done = cycle + $urandom_range(hold_max, hold_min);
          running[engine].push_back(thread);
          handoffs++;
          last_progress = cycle;
        end
        if (!holding) begin
          retire_valid[engine] <= 1'b0;
          for (int index = 0; index < running[engine].size(); index++) begin
            if (running[engine][index].done <= cycle || force_retire_all || packets[id_slot(
                    running[engine][index].work.packet.id
                )].flow == force_retire_flow) begin
              thread            = running[engine][index];
              presented[engine] = index;
              retire_valid[engine]       <= 1'b1;
              retire[engine].has_flow    <= thread.work.has_flow;
              retire[engine].line        <= thread.work.line;
              retire[engine].last_seen   <= thread.work.packet.arrival_time;
              retire[engine].ctx         <= thread.work.flow.ctx;
              retire[engine].ctx.regs[0] <= thread.work.flow.ctx.regs[0] + 1;
              retire[engine].program_number <= written_program(
                  packets[id_slot(thread.work.packet.id)].flow, thread.work.flow.ctx.regs[0] + 1);
              break;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Error verdicts and flow-end records
  // ===========================================================================

  int unsigned fill_error_verdicts = 0;
  int unsigned scanner_ends[ALL_FLOWS];
  int unsigned flow_ends[ALL_FLOWS];
  int unsigned flow_end_records[3] = '{0, 0, 0};

  // A held flow-end port takes only the records released one by one. The
  // random draw is made either way, so that holding leaves the seed's
  // sequence unchanged.
  logic        end_hold = 1'b0;
  int unsigned end_release = 0;

  always @(posedge clk or negedge rst_n) begin
    int   slot;
    int   flow;
    logic context_matches;
    logic end_draw;
    slot = 0;
    if (!rst_n) begin
      error_ready    <= 1'b0;
      flow_end_ready <= 1'b0;
    end else begin
      if (error_valid && error_ready) begin
        slot = id_slot(error.packet.id);
        fill_error_verdicts++;
        last_progress = cycle;
        if (!packets[slot].busy || packets[slot].flow < 0) begin
          fail("error verdict for a packet not waiting on a flow");
        end else begin
          flow = packets[slot].flow;
          if (error.verdict.reason != END_FILL || error.verdict.keep
              || error.verdict.explicit_verdict || error.globals != '0) begin
            fail("fill error verdict fields");
          end
          flows[flow].in_flight--;
          free_packet(slot);
        end
      end
      if (flow_end_valid && flow_end_ready) begin
        if (end_release != 0) begin
          end_release--;
        end
        flow = flow_of_key(flow_end.key);
        flow_end_records[flow_end.reason]++;
        if (flow < 0) begin
          fail("flow-end record for a key never used");
        end else begin
          context_matches = (flows[flow].context_valid && flow_end.reg0 == flows[flow].f0
                     && flow_end.program_number == flows[flow].program_number
                     && flow_end.last_seen == flows[flow].last_seen)
                  || (flows[flow].ended_valid && flow_end.reg0 == flows[flow].ended_f0
                      && flow_end.program_number == flows[flow].ended_program_number
                      && flow_end.last_seen == flows[flow].ended_last_seen);
          if (!context_matches) begin
            fail($sformatf(
                 "flow-end record of flow %0d (reason %0d, F0 %0d, program %0d) matches no context",
                 flow,
                 flow_end.reason,
                 flow_end.reg0,
                 flow_end.program_number
                 ));
          end else begin
            hit($sformatf("flow-end program %0d", flow_end.reason));
          end
          if (flow_end.reserved_a != '0 || flow_end.reserved_b != '0
              || flow_end.reserved_c != '0) begin
            fail($sformatf("flow-end record of flow %0d has reserved bits set", flow));
          end
          if (!model_expired(block_time, flow_end.last_seen)) begin
            fail($sformatf("flow-end record of flow %0d before its timeout", flow));
          end
          // The scanner and insertion never end a flow that a packet in
          // flight would have continued
          if (flow_end.reason != FLOW_END_HANDOFF) begin
            for (int slot = 0; slot < NP * IDS; slot++) begin
              if (packets[slot].busy && packets[slot].flow == flow && !model_expired(
                      packets[slot].packet.arrival_time, flow_end.last_seen
                  )) begin
                fail($sformatf("flow %0d ended while packet %0d would continue it", flow, slot));
              end
            end
          end
          if (flow_end.reason != FLOW_END_HANDOFF) begin
            flows[flow].context_valid = 1'b0;
          end
          if (flow_end.reason == FLOW_END_SCANNER) begin
            scanner_ends[flow]++;
          end
          flow_ends[flow]++;
          flows[flow].ended_valid = 1'b0;
        end
      end
      error_ready    <= ($urandom_range(3) != 0);
      end_draw = ($urandom_range(3) != 0);
      flow_end_ready <= end_hold ? (end_release != 0) : end_draw;
    end
  end

  // ===========================================================================
  // Statistics seen
  // ===========================================================================

  int unsigned stat_hits = 0;
  int unsigned stat_misses = 0;
  int unsigned stat_insert_fails = 0;
  int unsigned stat_fill_errors = 0;
  int unsigned stat_stalls = 0;
  int unsigned stat_writeback_errors = 0;
  int unsigned bus_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        stat_hits += slice_stats[slice].hit;
        stat_misses += slice_stats[slice].miss;
        stat_insert_fails += slice_stats[slice].insert_fail;
        stat_fill_errors += slice_stats[slice].fill_error;
        stat_writeback_errors += slice_stats[slice].writeback_error;
        stat_stalls += slice_stats[slice].stall;
      end
      bus_errors += bus_error;
    end
  end

  // ===========================================================================
  // Slice operation counts and cycle logs
  // ===========================================================================

  int unsigned     slice_lookups      [NS];
  int unsigned     slice_reads        [NS];
  int unsigned     slice_writes       [NS];
  int              logged_flow = -1;
  int              probe_flow = -1;
  logic            probe_armed = 1'b0;
  longint          probe_lookup = -1;
  longint          probe_fill = -1;
  longint          probe_write = -1;
  longint          probe_scan = -1;
  longint unsigned logged_lookups     [ $];
  longint unsigned logged_writes      [ $];

  // Deepest queue in front of each slice during the line-rate window
  int unsigned     queue_peak         [NS];
  int unsigned     ids_low;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (slice_queue[slice].size() > queue_peak[slice]) begin
          queue_peak[slice] = slice_queue[slice].size();
        end
      end
      if (free_ids.size() < ids_low) begin
        ids_low = free_ids.size();
      end
    end
  end

  // Called where a lookup leaves its queue, so that it sees the same
  // handshake as the queue
  function automatic void note_lookup(int slice, pkt_t packet);
    logic    [63:0] bucket;
    behind_t        behind_item;
    slice_lookups[slice]++;

    // Writes to the bucket that are out when the lookup is taken
    bucket = bucket_address(packet.parse.table_hash & (BUCKETS - 1));
    foreach (bus_writes[index]) begin
      if (!bus_writes[index].clear && bucket_of_address(bus_writes[index].address) == bucket) begin
        lookup_behind_write[bucket] = 1'b1;
        behind_item.bucket = bucket;
        behind_item.serial = bus_writes[index].serial;
        behind_list.push_back(behind_item);
      end
    end
    if (logged_flow >= 0 && packets[id_slot(packet.id)].flow == logged_flow) begin
      logged_lookups.push_back(cycle);
    end
    if (probe_flow >= 0 && packets[id_slot(packet.id)].flow == probe_flow && slice == 0) begin
      probe_lookup = longint'(cycle);
    end
  endfunction

  // Slice 0 events that the meeting cases measure against a lookup
  always @(posedge clk) begin
    if (rst_n) begin
      if (probe_fill < 0 && u_flowctx.fill_valid[0] && u_flowctx.fill_ready[0]
          && probe_read_id >= 0 && int'(u_flowctx.fill.id) == probe_read_id) begin
        probe_fill = longint'(cycle);
      end
      if (probe_write < 0 && probe_armed && context_write_valid[0] && context_write_ready[0]) begin
        probe_write = longint'(cycle);
      end
      if (probe_scan < 0 && probe_armed && u_flowctx.scan_valid[0] && u_flowctx.scan_ready[0]) begin
        probe_scan = longint'(cycle);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NS; slice++) begin
        if (context_req_valid[slice] && context_req_ready[slice]) begin
          slice_reads[slice]++;
        end
        if (context_write_valid[slice] && context_write_ready[slice]) begin
          slice_writes[slice]++;
          if (logged_flow >= 0 && slice == int'(flows[logged_flow].hash) % NS) begin
            logged_writes.push_back(cycle);
          end
        end
      end
    end
  end

  // ===========================================================================
  // Watchdog
  // ===========================================================================

  logic progress;

  initial progress = $test$plusargs("progress");

  always @(posedge clk) begin
    if (progress && (cycle % 20000 == 0)) begin
      $display("cycle %0d: clear %0d, hand-offs %0d, retirements %0d, ids free %0d", cycle,
               clear_writes, handoffs, retirements, free_ids.size());
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (cycle > WATCHDOG_CYCLES) begin
        $display("FAIL: watchdog at cycle %0d", cycle);
        $fatal(1);
      end
      if ((free_ids.size() != NP * IDS) && (cycle - last_progress > STALL_LIMIT)) begin
        $display("FAIL: no hand-off, retirement or error verdict for %0d cycles", STALL_LIMIT);
        $fatal(1);
      end
    end
  end

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  int unsigned traffic_percent = 0;
  int          hot_flow = -1;
  int unsigned line_rate_percent = 0;

  // Line-rate load: one new packet every cycle and a second one in the given
  // percentage of cycles, over every flow
  always @(posedge clk) begin
    if (rst_n && line_rate_percent != 0) begin
      new_packet($urandom_range(TRAFFIC_FLOWS - 1));
      if ($urandom_range(99) < line_rate_percent) begin
        new_packet($urandom_range(TRAFFIC_FLOWS - 1));
      end
    end
  end

  always @(posedge clk) begin
    int flow;
    if (rst_n && traffic_percent != 0 && $urandom_range(99) < traffic_percent) begin
      if (hot_flow >= 0) begin
        new_packet(hot_flow);
      end else if ($urandom_range(19) == 0) begin
        new_packet(-1);
      end else begin
        flow = $urandom_range(FLOWS - 1);
        if (flows[flow].cold && $urandom_range(15) != 0) begin
          flow = $urandom_range(FLOWS - 1 - COLD_FLOWS);
        end
        new_packet(flow);
      end
    end
  end

  // Cache flush, which completes only if no line is left pending or
  // referenced; a flush still running after STALL_LIMIT cycles fails
  task automatic flush_cache(string name);
    @(posedge clk);
    cache_flush <= 1'b1;
    @(posedge clk);
    cache_flush <= 1'b0;
    for (int unsigned waited = 0; waited < STALL_LIMIT && !flush_done; waited++) begin
      @(posedge clk);
    end
    if (!flush_done) begin
      fail($sformatf("%s: the flush did not complete", name));
    end
  endtask

  // Cache flush, then every live context must be in memory
  task automatic flush_and_check_memory(string name);
    flush_cache(name);
    wait_cycles(10);
    check_memory();
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // Block time moves by the given amount in one cycle
  task automatic jump_time(int unsigned amount);
    @(negedge clk);
    time_step = amount;
    @(negedge clk);
    time_step = TIME_STEP;
  endtask

  task automatic wait_idle();
    while (free_ids.size() != NP * IDS) begin
      @(posedge clk);
    end
    wait_cycles(100);
  endtask

  // Reads a record of the table from the memory model
  function automatic flow_record_t memory_record(int unsigned bucket, int unsigned way);
    logic [63:0] address;
    address = TABLE_BASE + 64'(bucket) * 256 + 64'(way) * 128;
    return flow_record_t'({read_beat(address + 64), read_beat(address)});
  endfunction

  task automatic check_clear();
    flow_record_t record;
    if (clear_writes != BUCKETS) begin
      fail($sformatf("table clear wrote %0d buckets of %0d", clear_writes, BUCKETS));
    end
    for (int unsigned bucket = 0; bucket < BUCKETS; bucket += 97) begin
      for (int unsigned way = 0; way < 2; way++) begin
        record = memory_record(bucket, way);
        if (record != '0) begin
          fail($sformatf("bucket %0d way %0d not cleared", bucket, way));
        end
      end
    end
    if (memory_record(BUCKETS - 1, 1) != '0) begin
      fail("last record not cleared");
    end
  endtask

  // After a flush every live context is in memory as its last writer left it
  task automatic check_memory();
    flow_record_t record;
    int unsigned  bucket;
    int unsigned  found;
    for (int flow = 0; flow < ALL_FLOWS; flow ++) begin
      if (flows[flow].context_valid && !flows[flow].maybe_lost) begin
        bucket = flows[flow].hash & (BUCKETS - 1);
        found  = 0;
        for (int unsigned way = 0; way < 2; way++) begin
          record = memory_record(bucket, way);
          if (record.valid && record.key == flows[flow].key) begin
            found++;
            if (record.ctx.regs[0] != flows[flow].f0
                || record.last_seen != flows[flow].last_seen) begin
              fail($sformatf(
                   "flow %0d record holds F0 %0d, expected %0d",
                   flow,
                   record.ctx.regs[0],
                   flows[flow].f0
                   ));
            end
            if (record.program_number != flows[flow].program_number) begin
              fail($sformatf(
                   "flow %0d record holds program number %0d, expected %0d",
                   flow,
                   record.program_number,
                   flows[flow].program_number
                   ));
            end else if (flows[flow].retired) begin
              hit("program write-back");
            end
          end
        end
        if (found != 1) begin
          fail($sformatf("flow %0d found in %0d ways after the flush", flow, found));
        end
      end
    end
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // Hits of every directed case; a case with no hit fails the test
  int unsigned case_hits[string];
  string required_cases[] = '{
      "T1",
      "T2",
      "T6 retire",
      "T6 fill",
      "T7",
      "T8",
      "T9 resident kept",
      "T9 resident ended",
      "T9 flushed kept",
      "T9 flushed ended",
      "T9 scanner kept",
      "T9 scanner ended",
      "T10",
      "pending join",
      "line aging",
      "insert order",
      "scanner jump",
      "slice rate",
      "age after hit",
      "program write-back",
      "flow-end program 0",
      "flow-end program 1",
      "flow-end program 2"
`ifdef TB_FULL
      ,
      "line rate"
`else
      ,
      "program refill"
`endif
  };

  function automatic void hit(string name);
    if (case_hits.exists(name)) begin
      case_hits[name]++;
    end else begin
      case_hits[name] = 1;
    end
  endfunction

  function automatic int unsigned hits_of(string name);
    return case_hits.exists(name) ? case_hits[name] : 0;
  endfunction

  function automatic int unsigned bucket_in(int unsigned high, int unsigned set,
                                            int unsigned slice);
    return ((high << (SLICE_BITS + SET_BITS)) | ((set % CFG.sets_per_slice) << SLICE_BITS)
        | (slice % NS)) & (BUCKETS - 1);
  endfunction

  // Directed flows follow the random ones in the flow table
  function automatic int directed_flow(int unsigned number, int unsigned bucket);
    int flow;
    flow                     = FLOWS + number;
    flows[flow]              = '{default: '0};
    flows[flow].key.src_addr = {$urandom, $urandom, $urandom, $urandom};
    flows[flow].key.dst_addr = 128'(flow);
    flows[flow].key.src_port = 16'($urandom);
    flows[flow].key.dst_port = 16'(flow);
    flows[flow].key.protocol = 8'd17;
    flows[flow].hash         = ({$urandom} & ~32'(BUCKETS - 1)) | 32'(bucket);
    return flow;
  endfunction

  function automatic int unsigned bucket_of(int flow);
    return flows[flow].hash & (BUCKETS - 1);
  endfunction

  // Stores a context of a flow in one way of its bucket
  function automatic void preload(int flow, int unsigned way, time_t last_seen, reg_t f0);
    flow_record_t record;
    logic [63:0] address;
    record                    = '0;
    record.valid              = 1'b1;
    record.program_number     = written_program(flow, f0);
    record.key                = flows[flow].key;
    record.last_seen          = last_seen;
    record.ctx.state          = 12'h5A5;
    record.ctx.channel        = 12'h3C3;
    record.ctx.timeout        = TIMEOUT;
    record.ctx.regs[0]        = f0;
    address                   = bucket_address(bucket_of(flow)) + 64'(way) * 128;
    memory[address]           = record[511:0];
    memory[address+64]        = record[1023:512];
    flows[flow].context_valid  = 1'b1;
    flows[flow].f0             = f0;
    flows[flow].program_number = record.program_number;
    flows[flow].last_seen      = last_seen;
  endfunction

  function automatic logic flow_in_memory(int flow);
    flow_record_t record;
    for (int unsigned way = 0; way < 2; way++) begin
      record = memory_record(bucket_of(flow), way);
      if (record.valid && record.key == flows[flow].key) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Waits for a count to be reached, failing after a bound
  task automatic wait_for_handoffs(int unsigned count, int unsigned bound, string name);
    int unsigned waited;
    waited = 0;
    while (handoffs < count && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (handoffs < count) begin
      fail($sformatf("%s: %0d hand-offs of %0d after %0d cycles", name, handoffs, count, bound));
    end
  endtask

  task automatic wait_drained();
    while (free_ids.size() != NP * IDS) begin
      @(posedge clk);
    end
  endtask

  // T1: two new lines share one fill. The older record of the bucket is
  // expired at the reference time, but its flow's packet is one of the two.
  task automatic case_reclaim_race();
    int          new_flow_index;
    int          old_flow;
    int          recent_flow;
    int unsigned bucket;
    int unsigned continued_before;
    int unsigned transient_before;
    int unsigned fails_before;
    int unsigned reclaims_before;
    bucket         = bucket_in(200, 1, 0);
    new_flow_index = directed_flow(0, bucket);
    old_flow       = directed_flow(1, bucket);
    recent_flow    = directed_flow(2, bucket);
    preload(old_flow, 0, block_time - 64'(TIMEOUT) + 64'(300), 32'd77);
    preload(recent_flow, 1, block_time, 32'd88);
    continued_before = continued;
    transient_before = transients;
    fails_before     = stat_insert_fails;
    reclaims_before  = flow_end_records[FLOW_END_RECLAIM];
    hold_reads       = 1'b1;
    new_packet(new_flow_index);
    wait_cycles(3);
    new_packet(old_flow);
    wait_cycles(40);
    while (block_time - flows[old_flow].last_seen <= 64'(TIMEOUT) + 64'(200)) begin
      @(posedge clk);
    end
    hold_reads = 1'b0;
    wait_idle();
    if (continued != continued_before + 1 || flows[old_flow].f0 != 32'd78) begin
      fail("T1: the packet of the older flow did not continue its context");
    end else if (transients != transient_before + 1 || stat_insert_fails != fails_before + 1) begin
      fail("T1: the new flow is not transient with one insert failure");
    end else if (flow_end_records[FLOW_END_RECLAIM] != reclaims_before) begin
      fail("T1: a way was reclaimed");
    end else begin
      hit("T1");
    end
  endtask

  // T10: a fill error with two pending lines of one bucket
  task automatic case_fill_error();
    int          first;
    int          second;
    int unsigned bucket;
    int unsigned errors_before;
    int unsigned reads_before;
    int unsigned continued_before;
    bucket = bucket_in(201, 0, 0);
    first  = directed_flow(3, bucket);
    second = directed_flow(4, bucket);
    preload(first, 0, block_time, 32'd5);
    preload(second, 1, block_time, 32'd6);
    errors_before = fill_error_verdicts;
    reads_before = bucket_reads.exists(bucket_address(bucket)) ?
        bucket_reads[bucket_address(bucket)] : 0;
    fail_read_address = bucket_address(bucket);
    fail_read_armed = 1'b1;
    hold_reads = 1'b1;
    new_packet(first);
    new_packet(second);
    wait_cycles(40);
    hold_reads = 1'b0;
    wait_idle();
    if (fill_error_verdicts != errors_before + 2 || fail_read_armed) begin
      fail("T10: the packets of both lines did not end with the fill error");
    end
    continued_before = continued;
    new_packet(first);
    new_packet(second);
    wait_idle();
    if (bucket_reads[bucket_address(bucket)] != reads_before + 2) begin
      fail("T10: the bucket was not filled again after the error");
    end else if (continued != continued_before + 2 || flows[first].f0 != 32'd6
                 || flows[second].f0 != 32'd7) begin
      fail("T10: the next packets did not see the contexts from before the error");
    end else begin
      hit("T10");
    end
  endtask

  // Two packets of one flow meet on its pending line. Neither finds a valid
  // line, so both count as misses, whether the fill fails (first round) or
  // returns (second round). A third packet then hits the filled line.
  task automatic case_pending_join(int unsigned first_number);
    int          flow;
    int unsigned bucket;
    int unsigned hits_before;
    int unsigned misses_before;
    int unsigned verdicts_before;
    logic        counted;
    bucket  = bucket_in(1600, 0, 1);
    flow    = directed_flow(first_number, bucket);
    counted = 1'b1;

    // Both packets wait on one fill
    for (int round = 0; round < 2; round++) begin
      hits_before       = stat_hits;
      misses_before     = stat_misses;
      verdicts_before   = fill_error_verdicts;
      fail_read_address = bucket_address(bucket);
      fail_read_armed   = (round == 0);
      hold_one_address  = bucket_address(bucket);
      hold_one_armed    = 1'b1;
      new_packet(flow);
      wait_cycles(4);
      new_packet(flow);
      wait_cycles(60);
      hold_one_armed = 1'b0;
      wait_idle();
      if (stat_hits != hits_before || stat_misses != misses_before + 2) begin
        fail($sformatf("pending join: round %0d counted %0d hits and %0d misses, expected 0 and 2",
                       round, stat_hits - hits_before, stat_misses - misses_before));
        counted = 1'b0;
      end
      if ((round == 0) && (fill_error_verdicts != verdicts_before + 2 || fail_read_armed)) begin
        fail("pending join: the packets of the failed fill did not end with the fill error");
        counted = 1'b0;
      end
    end

    // The line is now valid
    hits_before   = stat_hits;
    misses_before = stat_misses;
    new_packet(flow);
    wait_idle();
    if (stat_hits != hits_before + 1 || stat_misses != misses_before) begin
      fail($sformatf("pending join: a packet on the filled line counted %0d hits and %0d misses",
                     stat_hits - hits_before, stat_misses - misses_before));
    end else if (counted) begin
      hit("pending join");
    end
  endtask

  // T6: a fifth flow on a full set waits for a line to be released, once by
  // a retirement and once by fill returns
  task automatic case_set_full(logic by_fill, int unsigned first_number, int unsigned set);
    int          set_flows          [5];
    int unsigned handoffs_before;
    int unsigned retirements_before;
    int unsigned stalls_before;
    string       name;
    name = by_fill ? "T6 fill" : "T6 retire";
    for (int index = 0; index < 5; index++) begin
      set_flows[index] = directed_flow(first_number + index, bucket_in(210 + index, set, 1));
    end
    handoffs_before    = handoffs;
    retirements_before = retirements;
    hold_min           = by_fill ? 30 : 1_000_000;
    hold_max           = hold_min;
    hold_reads         = by_fill;
    for (int index = 0; index < 4; index++) begin
      new_packet(set_flows[index]);
    end
    if (!by_fill) begin
      wait_for_handoffs(handoffs_before + 4, 2000, name);
    end else begin
      wait_cycles(60);
    end
    stalls_before = stat_stalls;
    new_packet(set_flows[4]);
    wait_cycles(300);
    if (handoffs != (by_fill ? handoffs_before : handoffs_before + 4)) begin
      fail($sformatf("%s: the fifth packet did not wait for a line", name));
    end
    if (!by_fill) begin
      force_retire_flow = set_flows[1];
      while (retirements == retirements_before) begin
        @(posedge clk);
      end
      force_retire_flow = -2;
    end else begin
      hold_reads = 1'b0;
    end
    wait_for_handoffs(handoffs_before + 5, 3000, name);

    // A full set holds the fifth lookup through the 300 cycles waited above.
    // Waiting for fills, the lookup is held for a fill entry instead.
    if (stat_stalls == stalls_before) begin
      fail($sformatf("%s: no lookup stall was counted", name));
    end else if (!by_fill && (stat_stalls - stalls_before < 280)) begin
      fail($sformatf(
           "%s: %0d stall cycles counted while a lookup was held for 300",
           name,
           stat_stalls - stalls_before
           ));
    end else if (handoffs == handoffs_before + 5) begin
      hit(name);
    end
    force_retire_all = 1'b1;
    wait_idle();
    force_retire_all = 1'b0;
    hold_min = 1;
    hold_max = 40;
  endtask

  // A fifth flow on a full set stalls the slice's lookups until a line is
  // released. Nothing is released during the window, so every cycle of it
  // counts as a stall.
  task automatic case_stall_until_release();
    int          set_flows          [5];
    int unsigned handoffs_before;
    int unsigned retirements_before;
    int unsigned stalls_before;
    for (int index = 0; index < 5; index++) begin
      set_flows[index] = directed_flow(19 + index, bucket_in(230 + index, 1, 0));
    end
    handoffs_before    = handoffs;
    retirements_before = retirements;
    hold_min           = 1_000_000;
    hold_max           = hold_min;
    for (int index = 0; index < 4; index++) begin
      new_packet(set_flows[index]);
    end
    wait_for_handoffs(handoffs_before + 4, 2000, "stall until release");
    new_packet(set_flows[4]);
    wait_cycles(50);
    stalls_before = stat_stalls;
    wait_cycles(200);
    if (stat_stalls - stalls_before != 200) begin
      fail($sformatf("stall until release: %0d stall cycles in a wait of 200",
                     stat_stalls - stalls_before));
    end
    force_retire_flow = set_flows[1];
    while (retirements == retirements_before) begin
      @(posedge clk);
    end
    force_retire_flow = -2;
    wait_for_handoffs(handoffs_before + 5, 3000, "stall until release");
    force_retire_all = 1'b1;
    wait_idle();
    force_retire_all = 1'b0;
    hold_min = 1;
    hold_max = 40;
  endtask

  // Scanner on the low buckets: a cached line that expired (line aging) and
  // a memory way that expired, with a miss on that bucket sent as the
  // scanner's zero write goes out (T2)
  task automatic case_scanner();
    int          cached;
    int          stored;
    int          late;
    int unsigned misses_before;
    int unsigned new_before;
    int unsigned zero_fills_before;
    int unsigned waited;
    cached = directed_flow(15, 4 % BUCKETS);
    stored = directed_flow(16, 6 % BUCKETS);
    late   = directed_flow(17, 6 % BUCKETS);
    preload(stored, 0, block_time - 64'(20 * TIMEOUT), 32'd9);
    preload(cached, 1, block_time, 32'd40);
    new_packet(cached);
    wait_idle();
    if (flows[cached].f0 != 32'd41) begin
      fail("scanner: the cached flow did not continue its stored context");
    end
    zero_fills_before = zero_write_then_fill;
    time_step         = 400;
    wait_cycles(40);
    write_latency_min = 150;
    cfg.scan_interval = 32'd1;
    waited            = 0;
    while (!bucket_writes.exists(
        bucket_address(bucket_of(stored))
    ) && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);
    new_packet(late);
    while (!bucket_reads.exists(
        bucket_address(10)
    ) && waited < 40000) begin
      @(posedge clk);
      waited++;
    end
    cfg.scan_interval = '0;
    wait_idle();
    time_step         = TIME_STEP;
    write_latency_min = 0;
    if (waited >= 40000) begin
      fail("scanner: the visits did not reach bucket 10");
    end
    if (scanner_ends[cached] != 1 || flow_in_memory(cached)) begin
      fail("scanner: the expired cached line was not ended and deleted");
    end else begin
      misses_before = stat_misses;
      new_before    = new_flows;
      new_packet(cached);
      wait_idle();
      if (stat_misses != misses_before + 1 || new_flows != new_before + 1) begin
        fail("scanner: the next packet of the aged flow did not miss and start afresh");
      end else begin
        hit("line aging");
      end
    end
    $display("scanner: cached flow ends %0d, stored flow ends %0d, zero writes waited for %0d",
             scanner_ends[cached], scanner_ends[stored], zero_write_then_fill - zero_fills_before);
    if (scanner_ends[stored] != 1 || flow_in_memory(stored)) begin
      fail("T2: the expired way was not ended and deleted");
    end else if (zero_write_then_fill == zero_fills_before) begin
      fail("T2: the miss was not held behind the scanner's write");
    end else begin
      hit("T2");
    end
  endtask

  // Two new flows of one empty bucket share a fill and take its ways in
  // arrival order, whichever lines the victim rotation gave them. A miss in
  // another set moves the rotation on by one between rounds.
  task automatic case_insert_order(int unsigned first_number);
    int          older;
    int          younger;
    int          filler;
    int unsigned bucket;
    for (int round = 0; round < 4; round++) begin
      bucket  = bucket_in(1500 + round, 1, 0);
      older   = directed_flow(first_number + 3 * round, bucket);
      younger = directed_flow(first_number + 3 * round + 1, bucket);
      filler  = directed_flow(first_number + 3 * round + 2, bucket_in(1510 + round, 0, 0));
      new_packet(filler);
      wait_idle();
      hold_one_address = bucket_address(bucket);
      hold_one_armed   = 1'b1;
      new_packet(older);
      wait_cycles(4);
      new_packet(younger);
      wait_cycles(60);
      hold_one_armed = 1'b0;
      wait_idle();
      if (flows[older].flow_index != flow_index_t'({bucket, 1'b0})
          || flows[younger].flow_index != flow_index_t'({bucket, 1'b1})) begin
        fail($sformatf(
             "insert order: round %0d, older flow in way %0d, younger in way %0d",
             round,
             flows[older].flow_index[0],
             flows[younger].flow_index[0]
             ));
      end else begin
        hit("insert order");
      end
    end
  endtask

  // A jump of block time expires a record in memory and a cached line at
  // once. A new flow's fill of the record's bucket is held while the scanner
  // passes it, so that visit must wait for the fill and come back. The
  // scanner stops before it needs the slice of the held visit again.
  task automatic case_scanner_jump(int unsigned first_number);
    int          stored;
    int          cached;
    int          newcomer;
    int unsigned start;
    int unsigned stored_bucket;
    int unsigned cached_bucket;
    int unsigned waited;
    start         = int'(u_flowctx.scan_next_q);
    cached_bucket = (start + 5) % BUCKETS;
    stored_bucket = (start + 8) % BUCKETS;
    stored        = directed_flow(first_number, stored_bucket);
    cached        = directed_flow(first_number + 1, cached_bucket);
    newcomer      = directed_flow(first_number + 2, stored_bucket);
    preload(stored, 0, block_time, 32'd50);
    preload(cached, 1, block_time, 32'd60);
    new_packet(cached);
    wait_idle();
    jump_time(3 * TIMEOUT);
    hold_one_address = bucket_address(stored_bucket);
    hold_one_armed   = 1'b1;
    new_packet(newcomer);
    wait_cycles(20);
    cfg.scan_interval = 32'd1;
    waited            = 0;
    while (((int'(u_flowctx.scan_next_q) - start + BUCKETS) % BUCKETS) < 10 && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    cfg.scan_interval = '0;
    wait_cycles(100);
    if (scanner_ends[stored] != 0) begin
      fail("scanner jump: the record was ended while its bucket had a fill out");
    end
    hold_one_armed = 1'b0;
    wait_idle();
    waited = 0;
    while ((scanner_ends[stored] == 0 || scanner_ends[cached] == 0) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(200);
    if (scanner_ends[stored] != 1 || flow_in_memory(stored)) begin
      fail("scanner jump: the record of the busy bucket was not ended and deleted");
    end else if (scanner_ends[cached] != 1 || flow_in_memory(cached)) begin
      fail("scanner jump: the cached line was not ended and deleted");
    end else if (flows[newcomer].flow_index != flow_index_t'({stored_bucket, 1'b1})) begin
      fail("scanner jump: the new flow did not take the empty way");
    end else begin
      hit("scanner jump");
    end
  endtask

  // Line aging behind a full flow-end queue. The scanner's age check marks
  // flow F's expired line, and its removal waits behind the flow-end record
  // of a hit on flow G while a packet of F hits the line, starts the flow
  // afresh and retires. The line must stay, and the next packet of F
  // continues its context.
  localparam int unsigned AGE_STUCK_CYCLES = 64;

  typedef enum int {
    AGE_VISIT,
    AGE_CHECKED,
    AGE_END_HELD,
    AGE_RETIRED
  } age_event_e;

  int          age_case_flow = -1;
  int unsigned age_bucket = 0;
  line_t       age_case_line;
  int unsigned age_stuck = 0;

  function automatic logic age_seen(age_event_e kind);
    case (kind)
      AGE_VISIT:
      return u_flowctx.g_slice[0].u_slice.u_issue.head_valid
          && u_flowctx.g_slice[0].u_slice.u_issue.head_scan
          && (int'(u_flowctx.g_slice[0].u_slice.u_issue.head_bucket) == age_bucket);
      AGE_CHECKED: return u_flowctx.g_slice[0].u_slice.u_issue.age_valid_q;
      AGE_END_HELD: return age_stuck >= AGE_STUCK_CYCLES;
      default: return flows[age_case_flow].in_flight == 0;
    endcase
  endfunction

  // Waits for an event of the case, failing after a bound
  task automatic age_wait(age_event_e kind, int unsigned bound, output logic seen);
    int unsigned waited;
    waited = 0;
    while (!age_seen(kind) && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    seen = age_seen(kind);
    if (!seen) begin
      fail($sformatf("age after hit: %s not seen in %0d cycles", kind.name(), bound));
    end
  endtask

  // A bucket is clean when no record or context of any flow is in it
  function automatic logic bucket_clean(int unsigned bucket);
    for (int unsigned way = 0; way < 2; way++) begin
      if (memory_record(bucket, way).valid) begin
        return 1'b0;
      end
    end
    for (int flow = 0; flow < ALL_FLOWS; flow++) begin
      if (bucket_of(flow) == bucket && (flows[flow].context_valid || flows[flow].in_flight != 0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // No flow-end record of slice 0 is left between the expired-context queue
  // and the flow-end queue
  function automatic logic ends_settled();
    return !u_flowctx.g_slice[0].u_slice.u_issue.end_valid
        && (u_flowctx.g_slice[0].u_slice.u_issue.late_end == '0);
  endfunction

  task automatic age_stop();
    end_hold          = 1'b0;
    end_release       = 0;
    cfg.scan_interval = '0;
  endtask

  task automatic case_age_after_hit(int unsigned first_number);
    int          flow;
    int          other;
    int          fillers   [$];
    int unsigned set;
    int unsigned start;
    int unsigned slot;
    int unsigned continued_before;
    int unsigned new_before;
    int unsigned waited;
    logic        seen;

    // The next visit of slice 0 must be a clean bucket, so the scanner steps
    // on with the flow-end port free until it is
    for (int tries = 0; tries < 64; tries++) begin
      start      = int'(u_flowctx.scan_next_q);
      age_bucket = (start + (NS - start % NS) % NS) % BUCKETS;
      if (bucket_clean(age_bucket)) begin
        break;
      end
      cfg.scan_interval = 32'd1;
      while (int'(u_flowctx.scan_next_q) == start) begin
        @(posedge clk);
      end
      cfg.scan_interval = '0;
      while (u_flowctx.scan_request_q) begin
        @(posedge clk);
      end
      wait_idle();
    end
    if (!bucket_clean(age_bucket)) begin
      fail("age after hit: no clean bucket ahead of the scanner");
      return;
    end

    // F's record in way 0 and G's on the same set, each cached and retired
    // by one packet
    set           = (age_bucket >> SLICE_BITS) % CFG.sets_per_slice;
    flow          = directed_flow(first_number, age_bucket);
    other         = directed_flow(first_number + 1, bucket_in(1699, set, 0));
    age_case_flow = flow;
    preload(flow, 0, block_time, 32'd70);
    preload(other, 0, block_time, 32'd80);
    new_packet(flow);
    new_packet(other);
    wait_idle();
    if (flows[flow].f0 != 32'd71 || flows[flow].flow_index != flow_index_t'({age_bucket, 1'b0})) begin
      fail("age after hit: F did not continue its record in way 0");
      return;
    end

    // Expired records on the other set of slice 0 give the flow-end records
    set = (set + 1) % CFG.sets_per_slice;
    for (int index = 0; index < AGE_FLOWS - 2; index++) begin
      fillers.push_back(directed_flow(first_number + 2 + index, bucket_in(1700 + index, set, 0)));
      preload(fillers[index], 0, block_time - 64'(20 * TIMEOUT), 32'(200 + index));
    end
    jump_time(3 * TIMEOUT);

    // With the port held, misses on the other set fill the flow-end queue of
    // the slice, and then G's hit leaves its record waiting. A miss would
    // wait too, for its fill pass.
    // A filler's flow-end record can still be in the slice pipeline when its
    // packet retires, so the queue is sampled once that record is in. Sampled
    // earlier, a full queue is missed and the next filler's fill pass waits on
    // the held port for good.
    end_hold = 1'b1;
    seen     = 1'b0;
    foreach (fillers[index]) begin
      new_packet(fillers[index]);
      waited = 0;
      while ((flows[fillers[index]].in_flight != 0 || !ends_settled()) && waited < 2000) begin
        @(posedge clk);
        waited++;
      end
      if (flows[fillers[index]].in_flight != 0 || !ends_settled()) begin
        fail("age after hit: a filler or its flow-end record stuck with the port held");
        age_stop();
        return;
      end
      if (!u_flowctx.g_slice[0].u_slice.end_in_ready) begin
        seen = 1'b1;
        break;
      end
    end
    if (!seen) begin
      fail("age after hit: the flow-end queue did not fill");
      age_stop();
      return;
    end
    new_packet(other);
    age_wait(AGE_END_HELD, 2000, seen);
    if (!seen) begin
      age_stop();
      return;
    end

    // The scanner reads F's bucket. One record is released, so the passes
    // run ahead of the waiting record, which then takes the free place.
    cfg.scan_interval = 32'd1;
    while (int'(u_flowctx.scan_next_q) == age_bucket || u_flowctx.scan_next_q == start) begin
      @(posedge clk);
    end
    cfg.scan_interval = '0;
    age_wait(AGE_VISIT, 20000, seen);
    if (seen) begin
      wait_cycles(20);
      end_release = 1;
      age_wait(AGE_CHECKED, 2000, seen);
    end
    if (!seen) begin
      age_stop();
      return;
    end
    slot = (int'(age_case_line[WAY_W+:SET_BITS]) << $clog2(CFG.lines_per_set))
         | int'(age_case_line[WAY_W-1:0]);
    if (int'(u_flowctx.g_slice[0].u_slice.u_issue.age_slot_q) != slot) begin
      fail("age after hit: the age check is not on F's line");
    end

    // F hits the marked line, its expired context starts afresh, and its
    // flow-end record takes the place of the next one released
    wait_cycles(20);
    new_packet(flow);
    age_wait(AGE_END_HELD, 2000, seen);
    if (seen) begin
      end_release = 1;
      age_wait(AGE_RETIRED, 2000, seen);
    end
    if (!seen) begin
      age_stop();
      return;
    end
    wait_cycles(20);
    if (!age_seen(AGE_CHECKED)) begin
      fail("age after hit: the removal did not wait behind the flow-end records");
    end else begin
      hit("age after hit");
    end

    // The removal now finds a line in use since its check
    age_stop();
    wait_idle();
    continued_before = continued;
    new_before       = new_flows;
    new_packet(flow);
    wait_idle();
    if (scanner_ends[flow] != 0 || continued != continued_before + 1 || new_flows != new_before) begin
      fail("age after hit: F's line was removed after its packet retired");
    end
  endtask

  // ===========================================================================
  // Meeting cases on set 0 of slice 0
  // ===========================================================================

  // Each round sends the packet of a new flow X to set 0 of slice 0 and meets
  // its lookup with one other event on that set, led or lagged by a number
  // of cycles. The offset is measured at the slice ports, from the lookup of
  // X to the event, and the rounds sweep it past -4 to 4. Reads are answered
  // without random delays, so that each lead gives its own offset.
  typedef enum int {
    MEET_FILL,
    MEET_FILL_ERROR,
    MEET_RETIRE,
    MEET_SCAN,
    MEET_SAME_BUCKET
  } meet_e;

  localparam int MEET_REACH = 4;
  localparam int MEET_LEAD = 10;

  string meet_names[5] = '{"T3 fill", "T3 fill error", "T3 retirement", "T3 scanner", "T5"};
  int unsigned meet_number = 0;

  // Waits until the scanner is parked before a bucket of set 0 of slice 0.
  // The unit takes the interval a cycle late, and with an interval of 8 no
  // visit is requested in the cycles after the stop.
  task automatic park_scanner();
    int unsigned waited;
    waited = 0;
    cfg.scan_interval = 32'd8;
    while (((u_flowctx.scan_next_q % 4) != 3) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    cfg.scan_interval = '0;
    while (u_flowctx.scan_request_q) begin
      @(posedge clk);
    end
    wait_cycles(40);
  endtask

  task automatic meet_round(meet_e kind, int lead);
    int          probe;
    int          other;
    int unsigned bucket;
    int unsigned other_bucket;
    longint      other_cycle;
    longint      offset;
    int unsigned handoffs_before;
    bucket       = bucket_in(1000 + 2 * meet_number, 0, 0);
    other_bucket = (kind == MEET_SAME_BUCKET) ? bucket : bucket_in(1001 + 2 * meet_number, 0, 0);
    probe        = directed_flow(64 + 2 * meet_number, bucket);
    other        = directed_flow(65 + 2 * meet_number, other_bucket);
    meet_number++;
    max_latency  = 0;
    steady_reads = 1'b1;
    if (kind == MEET_SCAN) begin
      park_scanner();
    end

    // The other event is made ready
    if (kind == MEET_RETIRE) begin
      hold_min        = 1_000_000;
      hold_max        = 1_000_000;
      handoffs_before = handoffs;
      new_packet(other);
      wait_for_handoffs(handoffs_before + 1, 2000, "T3");
    end else if (kind != MEET_SCAN) begin
      probe_address    = bucket_address(other_bucket);
      probe_read_id    = -1;
      hold_one_address = bucket_address(other_bucket);
      hold_one_armed   = 1'b1;
      if (kind == MEET_FILL_ERROR) begin
        fail_read_address = bucket_address(other_bucket);
        fail_read_armed   = 1'b1;
      end
      new_packet(other);
    end
    wait_cycles(40);

    // X and the event, in either order
    probe_flow   = probe;
    probe_lookup = -1;
    probe_fill   = -1;
    probe_write  = -1;
    probe_scan   = -1;
    probe_armed  = 1'b1;
    if (lead < 0) begin
      new_packet(probe);
      wait_cycles(-lead);
    end
    case (kind)
      MEET_RETIRE: force_retire_flow = other;
      MEET_SCAN:   cfg.scan_interval = 32'd1;
      default:     hold_one_armed = 1'b0;
    endcase
    if (lead >= 0) begin
      wait_cycles(lead);
      new_packet(probe);
    end
    for (int waited = 0; waited < 400; waited++) begin
      if (kind == MEET_SCAN && probe_scan >= 0) begin
        cfg.scan_interval = '0;
      end
      if (kind == MEET_RETIRE && probe_write >= 0) begin
        force_retire_flow = -2;
      end
      @(posedge clk);
    end
    cfg.scan_interval = '0;
    force_retire_flow = -2;
    force_retire_all  = 1'b1;
    wait_idle();
    force_retire_all = 1'b0;
    hold_min         = 1;
    hold_max         = 40;
    max_latency      = 60;
    steady_reads     = 1'b0;
    probe_flow       = -1;
    probe_armed      = 1'b0;
    probe_read_id    = -1;

    case (kind)
      MEET_RETIRE: other_cycle = probe_write;
      MEET_SCAN:   other_cycle = probe_scan;
      default:     other_cycle = probe_fill;
    endcase
    if (probe_lookup < 0 || other_cycle < 0) begin
      fail($sformatf("%s: lookup or event not seen (lead %0d)", meet_names[kind], lead));
    end else begin
      offset = other_cycle - probe_lookup;
      if (offset >= -MEET_REACH && offset <= MEET_REACH) begin
        hit($sformatf("%s offset %0d", meet_names[kind], offset));
      end
    end
  endtask

  // T3 and T5: every meeting at every lead, then a flush, which completes
  // only if no line was left pending or referenced, and a check of memory
  task automatic case_meetings();
    for (int kind = MEET_FILL; kind <= MEET_SAME_BUCKET; kind++) begin
      for (int lead = -MEET_LEAD; lead <= MEET_LEAD; lead++) begin
        meet_round(meet_e'(kind), lead);
      end
    end
    flush_and_check_memory("T3, after the meetings");
  endtask

  // T7: a full set, two packets of a new flow back to back, and a line
  // released by a retirement at leads around their lookups
  task automatic case_replay_order(int unsigned first_number);
    int          held            [4];
    int          newcomer;
    int unsigned handoffs_before;
    int unsigned number;
    number = first_number;
    for (int lead = 0; lead < 10; lead++) begin
      for (int index = 0; index < 4; index++) begin
        held[index] = directed_flow(number, bucket_in(1300 + number, 0, 1));
        number++;
      end
      newcomer = directed_flow(number, bucket_in(1300 + number, 0, 1));
      number++;
      hold_min        = 1_000_000;
      hold_max        = 1_000_000;
      handoffs_before = handoffs;
      foreach (held[index]) begin
        new_packet(held[index]);
      end
      wait_for_handoffs(handoffs_before + 4, 2000, "T7");
      new_packet(newcomer);
      new_packet(newcomer);
      wait_cycles(lead);
      force_retire_flow = held[lead%4];
      while (retirements == 0 || force_retire_flow != -2) begin
        if (flows[held[lead%4]].in_flight == 0) begin
          force_retire_flow = -2;
        end
        @(posedge clk);
      end
      hold_min = 1;
      hold_max = 1;
      wait_for_handoffs(handoffs_before + 6, 3000, "T7");
      force_retire_all = 1'b1;
      wait_idle();
      force_retire_all = 1'b0;
      if (flows[newcomer].in_flight == 0 && handoffs == handoffs_before + 6) begin
        hit("T7");
      end
    end
    hold_min = 1;
    hold_max = 40;
  endtask

  // T8: flow F's dirty line is written back as a victim and F misses before
  // the write response, which the memory holds back
  task automatic case_writeback_then_fill(int unsigned first_number);
    int          flow;
    int          others        [4];
    int unsigned behind_before;
    reg_t        f0_before;
    flow = directed_flow(first_number, bucket_in(1400, 1, 0));
    for (int index = 0; index < 4; index++) begin
      others[index] = directed_flow(first_number + 1 + index, bucket_in(1401 + index, 1, 0));
    end
    hold_min = 1;
    hold_max = 1;
    new_packet(flow);
    wait_idle();
    f0_before         = flows[flow].f0;
    behind_before     = write_then_fill;
    write_latency_min = 300;
    foreach (others[index]) begin
      new_packet(others[index]);
    end
    wait_cycles(60);
    new_packet(flow);
    wait_idle();
    write_latency_min = 0;
    hold_max          = 40;
    if (flows[flow].f0 != f0_before + 1) begin
      fail("T8: the packet did not continue the context written back");
    end else if (write_then_fill == behind_before) begin
      fail("T8: the miss did not wait behind the write-back of its bucket");
    end else begin
      hit("T8");
    end
  endtask

  // T9: a packet gap of exactly the timeout keeps the flow and one more
  // step ends it, with the line resident, after a flush, and with the
  // scanner at its fastest rate on the flow's bucket
  task automatic t9_round(int flow, logic flushed, logic scanning, logic over, string name);
    int unsigned ends_before;
    int unsigned new_before;
    int unsigned continued_before;
    time_t       due;
    new_packet(flow);
    wait_idle();
    if (flushed) begin
      flush_cache(name);
    end
    ends_before      = flow_ends[flow];
    new_before       = new_flows;
    continued_before = continued;
    due              = flows[flow].last_seen + 64'(TIMEOUT) + (over ? 64'(TIME_STEP) : 64'd0);
    if (scanning) begin
      cfg.scan_interval = 32'd1;
    end
    while (block_time < due) begin
      @(posedge clk);
    end
    if (block_time != due) begin
      fail($sformatf("%s: block time passed the due arrival", name));
    end
    new_packet(flow);
    wait_idle();
    cfg.scan_interval = '0;
    wait_cycles(100);
    if (over && (new_flows != new_before + 1 || flow_ends[flow] != ends_before + 1)) begin
      fail($sformatf("%s: the gap past the timeout did not end the flow once", name));
    end else if (!over && (continued != continued_before + 1 || flow_ends[flow] != ends_before)) begin
      fail($sformatf("%s: the gap of the timeout did not keep the flow", name));
    end else begin
      hit(name);
    end
  endtask

  string t9_variants[3] = '{"resident", "flushed", "scanner"};
  string t9_outcomes[2] = '{"kept", "ended"};

  task automatic case_timeout_gap(int unsigned first_number);
    int          flow;
    int unsigned start;
    for (int variant = 0; variant < 3; variant++) begin
      start = int'(u_flowctx.scan_next_q);
      flow  = directed_flow(first_number + variant, (start + 40 + 4 * variant) % BUCKETS);
      for (int over = 0; over < 2; over++) begin
        t9_round(flow, variant == 1, variant == 2, over == 1, $sformatf(
                 "T9 %s %s", t9_variants[variant], t9_outcomes[over]));
      end
    end
  endtask

  // R3 and T4: the next packet of a flow at every cycle offset around the
  // retirement of the one before. The offset is taken at the slice ports,
  // from the context write of the first to the lookup of the second.
  localparam int unsigned OFFSET_HOLD = 24;
  localparam int OFFSET_REACH = 4;

  task automatic case_offsets();
    int              flow;
    int unsigned     handoffs_before;
    longint unsigned first_handoff;
    longint          offset;
    flow     = directed_flow(18, bucket_in(220, 0, 0));
    hold_min = OFFSET_HOLD;
    hold_max = OFFSET_HOLD;
    new_packet(flow);
    wait_idle();
    logged_flow = flow;
    for (int round = 0; round < 2; round++) begin
      for (int shift = -16; shift <= 16; shift++) begin
        logged_lookups.delete();
        logged_writes.delete();
        handoffs_before = handoffs;
        new_packet(flow);
        wait_for_handoffs(handoffs_before + 1, 2000, "offsets");
        first_handoff = cycle;
        while (cycle < first_handoff + OFFSET_HOLD + 64'(shift)) begin
          @(posedge clk);
        end
        new_packet(flow);
        wait_drained();
        for (int waited = 0; waited < 200 && logged_writes.size() < 2; waited++) begin
          @(posedge clk);
        end
        if (logged_lookups.size() != 2 || logged_writes.size() != 2) begin
          fail($sformatf(
               "offsets: %0d lookups and %0d context writes of the flow, expected 2",
               logged_lookups.size(),
               logged_writes.size()
               ));
        end else begin
          offset = longint'(logged_lookups[1]) - longint'(logged_writes[0]);
          if (offset >= -OFFSET_REACH && offset <= OFFSET_REACH) begin
            hit($sformatf("R3 offset %0d", offset));
          end
        end
      end
    end
    logged_flow = -1;
    hold_min    = 1;
    hold_max    = 40;
  endtask

  // Flow packet rate of a slice: every line of every set holds a flow of the
  // load, so every lookup hits, and each flow always has packets waiting
  localparam int unsigned SLICE_RATE_WARM = 500;
  localparam int unsigned SLICE_RATE_CYCLES = 4000;
  localparam real SLICE_RATE_TARGET = 0.45;
  localparam int unsigned SLICE_RATE_FLOWS = NS * CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned SLICE_RATE_QUEUED = 3;

  int   rate_flows       [$];
  logic rate_load = 1'b0;
  real  slice_rate_low;

  always @(posedge clk) begin
    if (rst_n && rate_load) begin
      foreach (rate_flows[index]) begin
        if (flows[rate_flows[index]].in_flight < SLICE_RATE_QUEUED) begin
          new_packet(rate_flows[index]);
        end
      end
    end
  end

  task automatic case_slice_rate(int unsigned first_number);
    int unsigned misses_before;
    int unsigned number;
    real         rate;
    number = first_number;
    for (int slice = 0; slice < NS; slice++) begin
      for (int set = 0; set < CFG.sets_per_slice; set++) begin
        for (int line = 0; line < CFG.lines_per_set; line++) begin
          rate_flows.push_back(directed_flow(number, bucket_in(250 + line, set, slice)));
          number++;
        end
      end
    end
    foreach (rate_flows[index]) begin
      new_packet(rate_flows[index]);
    end
    wait_idle();
    hold_min  = 1;
    hold_max  = 1;
    rate_load = 1'b1;
    wait_cycles(SLICE_RATE_WARM);
    misses_before = stat_misses;
    for (int slice = 0; slice < NS; slice++) begin
      slice_lookups[slice] = 0;
    end
    wait_cycles(SLICE_RATE_CYCLES);
    rate_load = 1'b0;
    slice_rate_low = 1.0;
    for (int slice = 0; slice < NS; slice++) begin
      rate = real'(slice_lookups[slice]) / SLICE_RATE_CYCLES;
      $display("slice rate: slice %0d, %0.3f flow packets per cycle", slice, rate);
      if (rate < slice_rate_low) begin
        slice_rate_low = rate;
      end
    end
    wait_idle();
    hold_max = 40;
    if (stat_misses != misses_before) begin
      fail($sformatf("slice rate: %0d misses in a load of hits", stat_misses - misses_before));
    end else if (slice_rate_low < SLICE_RATE_TARGET) begin
      fail($sformatf(
           "slice rate: %0.3f flow packets per cycle per slice, below %0.2f",
           slice_rate_low,
           SLICE_RATE_TARGET
           ));
    end else begin
      hit("slice rate");
    end
  endtask

  // Line-rate load at 1.24 lookups per cycle over all slices
  localparam int unsigned RATE_WARM_CYCLES = 3000;
  localparam int unsigned RATE_CYCLES = 10000;
  localparam int unsigned RATE_EXTRA_PERCENT = 24;

  task automatic case_line_rate();
    int unsigned lookups;
    int unsigned refused_before;
    real         offered;
    real         taken;
    hold_min          = 1;
    hold_max          = 6;
    line_rate_percent = RATE_EXTRA_PERCENT;
    wait_cycles(RATE_WARM_CYCLES);
    for (int slice = 0; slice < NS; slice++) begin
      slice_lookups[slice] = 0;
      slice_reads[slice]   = 0;
      slice_writes[slice]  = 0;
    end
    refused_before = packets_refused;
    ids_low        = NP * IDS;
    for (int slice = 0; slice < NS; slice++) begin
      queue_peak[slice] = 0;
    end
    wait_cycles(RATE_CYCLES);
    line_rate_percent = 0;
    lookups = 0;
    for (int slice = 0; slice < NS; slice++) begin
      lookups += slice_lookups[slice];
      $display(
          "line rate: slice %0d lookups %0.3f, reads %0.3f, writes %0.3f, ops %0.3f per cycle, queue peak %0d",
          slice, real'(slice_lookups[slice]) / RATE_CYCLES,
          real'(slice_reads[slice]) / RATE_CYCLES, real'(slice_writes[slice]) / RATE_CYCLES,
          real'(slice_lookups[slice] + slice_reads[slice] + slice_writes[slice]) / RATE_CYCLES,
          queue_peak[slice]);
    end
    offered = 1.0 + RATE_EXTRA_PERCENT / 100.0;
    taken   = real'(lookups) / RATE_CYCLES;
    $display(
        "line rate: offered %0.3f, looked up %0.3f per cycle, %0d packets refused for IDs, %0d IDs free at least",
        offered, taken, packets_refused - refused_before, ids_low);
    if (taken >= 0.98 * offered && packets_refused == refused_before) begin
      hit("line rate");
    end
    wait_idle();
    hold_max = 40;
  endtask

  initial begin
    int unsigned high;
    int unsigned set;
    int unsigned slice;
    process::self().srandom(SEED);

    // Flows on few sets: every bucket has its set and slice bits in the low
    // bits and one of a few values above them
    for (int flow = 0; flow < ALL_FLOWS; flow ++) begin
      flows[flow]              = '{default: '0};
      if (flow >= TRAFFIC_FLOWS) begin
        continue;
      end
      flows[flow].key.src_addr = {$urandom, $urandom, $urandom, $urandom};
      flows[flow].key.dst_addr = 128'(flow);
      flows[flow].key.src_port = 16'($urandom);
      flows[flow].key.dst_port = 16'(flow);
      flows[flow].key.protocol = 8'd6;
      high                     = $urandom_range(HIGH_BUCKET_VALUES - 1);
      set                      = $urandom_range(CFG.sets_per_slice - 1);
      slice                    = $urandom_range(NS - 1);
      flows[flow].hash         = {$urandom} & ~32'((1 << (TABLE_LOG2 - 1)) - 1);
      flows[flow].hash |= 32'((high << (SLICE_BITS + SET_BITS)) | (set << SLICE_BITS) | slice);
      flows[flow].cold = (flow >= FLOWS - COLD_FLOWS);
    end
    for (int slot = 0; slot < NP * IDS; slot++) begin
      free_ids.push_back(slot);
      packets[slot] = '{default: '0};
    end

    cfg                 = '0;
    cfg.enable          = 1'b0;
    cfg.default_timeout = TIMEOUT;
    cfg.table_base      = TABLE_BASE;
    cfg.table_size_log2 = 5'(TABLE_LOG2);
    cfg.scan_interval   = '0;
    table_clear = 1'b0;
    cache_flush = 1'b0;

    // Reset from the first edge, so no assertion samples unreset state
    rst_n = 1'b1;
    #0 rst_n = 1'b0;
    #10 rst_n = 1'b1;
    wait_cycles(20);

    // clear_all_ones_memory: garbage in which every record looks valid
    @(posedge clk);
    table_clear <= 1'b1;
    @(posedge clk);
    table_clear <= 1'b0;
    while (!clear_done) begin
      @(posedge clk);
    end
    check_clear();
    $display("table clear: %0d bucket writes", clear_writes);

    // Directed cases on an empty cache
    cfg.enable    = 1'b1;
    last_progress = cycle;
    case_reclaim_race();
    case_fill_error();
    case_pending_join(40);
    case_set_full(1'b0, 5, 0);
    case_set_full(1'b1, 10, 1);
    case_stall_until_release();
    case_offsets();
    case_scanner();
    case_insert_order(24);
    case_scanner_jump(36);
    case_replay_order(360);
    case_writeback_then_fill(410);
    case_timeout_gap(420);
    case_meetings();
    case_slice_rate(440);
    $display("directed cases: %0d hand-offs", handoffs);

    // random_traffic: many flows on few sets, read and write errors
    cfg.enable          = 1'b1;
    read_error_percent  = 2;
    write_error_percent = 1;
    traffic_percent     = 60;
    last_progress       = cycle;
    wait_cycles(RANDOM_CYCLES);
    traffic_percent = 0;
    wait_idle();
    $display("random traffic: %0d hand-offs, %0d new flows, %0d continued, %0d transient",
             handoffs, new_flows, continued, transients);

    // set_collision_offsets: one flow, next packet at every offset to the
    // retirement of the one before, so arrivals meet retirements in dispatch
    read_error_percent  = 0;
    write_error_percent = 0;
    hold_min            = 1;
    hold_max            = 6;
    for (int flow = 0; flow < 4; flow ++) begin
      hot_flow        = flow;
      traffic_percent = 30 + 20 * flow;
      wait_cycles(OFFSET_CYCLES / 4);
    end
    hot_flow        = -1;
    traffic_percent = 0;
    wait_idle();

    // top_aged_during_fill: slow time steps so that flows expire while
    // their packets wait for fills
    hold_max        = 40;
    time_step       = 200;
    traffic_percent = 50;
    wait_cycles(OFFSET_CYCLES);
    traffic_percent = 0;
    wait_idle();

    // scanner: visit the low buckets while time runs on
    time_step         = 400;
    cfg.scan_interval = 32'd8;
    traffic_percent   = 5;
    wait_cycles(SCAN_CYCLES);
    traffic_percent = 0;
    wait_idle();
    cfg.scan_interval = '0;
    wait_cycles(200);
    time_step = TIME_STEP;

    // line_rate: 1.24 lookups per cycle over all slices
    case_line_rate();
    case_idle_after_scan();

    // line_aging_behind_full_end_queue
    case_age_after_hit(AGE_FIRST);

    // interleaved_fills
    case_interleaved_fills();

    flush_and_check_memory("end of the directed cases");

    case_clear_with_cached_lines();

    // Results
    $display("hand-offs %0d, retirements %0d, new flows %0d, continued %0d", handoffs, retirements,
             new_flows, continued);
    $display("hits %0d, misses %0d, insert failures %0d, transient hand-offs %0d", stat_hits,
             stat_misses, stat_insert_fails, transients);
    $display("fill errors %0d (reads failed %0d), error verdicts %0d", stat_fill_errors,
             reads_failed, fill_error_verdicts);
    $display("writes failed %0d, write-back errors %0d, bus errors %0d", writes_failed,
             stat_writeback_errors, bus_errors);
    $display("flow-end records: hand-off %0d, scanner %0d, reclaim %0d, aged during fill %0d",
             flow_end_records[0], flow_end_records[1], flow_end_records[2], aged_during_fill);
    $display("lookups behind a write to their bucket, then filled: %0d (behind a zero write %0d)",
             write_then_fill, zero_write_then_fill);
    foreach (case_hits[name]) begin
      $display("case %s: %0d", name, case_hits[name]);
    end
    for (int offset = -OFFSET_REACH; offset <= OFFSET_REACH; offset++) begin
      if (hits_of($sformatf("R3 offset %0d", offset)) == 0) begin
        fail($sformatf("R3 offset %0d not reached", offset));
      end
    end
    foreach (meet_names[kind]) begin
      for (int offset = -MEET_REACH; offset <= MEET_REACH; offset++) begin
        if (hits_of($sformatf("%s offset %0d", meet_names[kind], offset)) == 0) begin
          fail($sformatf("%s offset %0d not reached", meet_names[kind], offset));
        end
      end
    end
    foreach (required_cases[index]) begin
      if (hits_of(required_cases[index]) == 0) begin
        fail($sformatf("case %s not reached", required_cases[index]));
      end
    end
    if (stat_writeback_errors != writes_failed) begin
      fail("write-back error count differs from the errors injected");
    end
    if (bus_errors != writes_failed + reads_failed) begin
      fail("bus error pulses differ from the errors injected");
    end
    // The full cache holds every flow of the test, so misses and the cases
    // behind them are required only at the small and proof sizes
`ifndef TB_FULL
    if (continued == 0 || new_flows == 0 || stat_misses == 0 || fill_error_verdicts == 0
        || flow_end_records[0] == 0 || aged_during_fill == 0) begin
      fail("a case was not reached");
    end
`else
    $display("full size: case counts reported, not required");
`endif
    if (errors != 0) begin
      $fatal(1);
    end
    $display("PASS");
    $finish;
  end

  // Line of flow F and cycles that a flow-end op of slice 0 has waited for
  // room, for the last directed case. They stand after the stimulus so that
  // the earlier processes keep their random seeds.
  always @(posedge clk) begin
    for (int engine = 0; engine < NE; engine++) begin
      if (handoff_valid[engine] && handoff_ready[engine] && handoff[engine].has_flow
          && packets[id_slot(handoff[engine].packet.id)].flow == age_case_flow) begin
        age_case_line = handoff[engine].line;
      end
    end
  end

  // Cycles that a flow-end op of slice 0 has waited for room
  always @(posedge clk) begin
    if (u_flowctx.g_slice[0].u_slice.u_issue.end_valid
        && !u_flowctx.g_slice[0].u_slice.u_issue.end_ready) begin
      age_stuck <= age_stuck + 1;
    end else begin
      age_stuck <= 0;
    end
  end

  // ===========================================================================
  // Fills with interleaved read data
  // ===========================================================================

  // Packets of random flows at a tenth above one per cycle, while the memory
  // interleaves the beats of up to four open bursts. Every hand-off is
  // checked against its flow's context, so a bucket assembled from the beats
  // of another ID fails the check.
  task automatic case_interleaved_fills();
    localparam int unsigned INTERLEAVE_CYCLES = 4000;
    int unsigned failed_before;

    wait_idle();
    failed_before      = reads_failed;
    interleave_reads   = 1'b1;
    read_error_percent = 2;
    line_rate_percent  = 10;
    last_progress      = cycle;
    wait_cycles(INTERLEAVE_CYCLES);
    line_rate_percent = 0;
    wait_idle();
    read_error_percent = 0;
    interleave_reads   = 1'b0;
    if (interleaved_beats == 0) begin
      fail("interleaved fills: no read beat came between the beats of another burst");
    end
    if (reads_failed == failed_before) begin
      fail("interleaved fills: no read error in an interleaved burst");
    end
    $display("interleaved fills: %0d interleaved beats, %0d failed reads", interleaved_beats,
             reads_failed - failed_before);
  endtask

  // ===========================================================================
  // Idle after a disable under scanner load
  // ===========================================================================

  // The scanner runs on expiring lines and is stopped at a different offset
  // in every round. Once idle is seen with the scanner stopped and no lookup
  // in flight, the cache must start no memory request, push no flow-end
  // record and stay idle.
  task automatic case_idle_after_scan();
    localparam int unsigned ROUNDS = 16;
    localparam int unsigned WATCH_CYCLES = 400;
    int unsigned busy_rounds;
    bit          idle_seen;
    bit          busy_after;
    int unsigned disabled;

    time_step   = 400;
    busy_rounds = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      @(negedge clk);
      cfg.enable        = 1'b1;
      cfg.scan_interval = 32'd1;
      wait_cycles(30 + 5 * round);
      @(negedge clk);
      cfg.enable = 1'b0;
      idle_seen  = 1'b0;
      busy_after = 1'b0;
      disabled   = 0;
      for (int watch = 0; watch < WATCH_CYCLES; watch++) begin
        @(negedge clk);
        disabled++;
        if (idle_seen) begin
          if (arvalid || awvalid || wvalid) begin
            fail("idle flow cache: memory request after idle was reported");
          end
          if (flow_end_valid) begin
            fail("idle flow cache: flow-end record after idle was reported");
          end
          if (!u_flowctx.idle) begin
            fail("idle flow cache: idle fell with the scanner stopped and no lookups");
          end
        end else begin
          if (arvalid || awvalid || flow_end_valid) begin
            busy_after = 1'b1;
          end
          idle_seen = u_flowctx.idle && (disabled > 2);
        end
      end
      if (!idle_seen) begin
        fail($sformatf("idle flow cache: not idle %0d cycles after the disable", WATCH_CYCLES));
      end
      if (busy_after) begin
        busy_rounds++;
      end
    end
    cfg.scan_interval = '0;
    cfg.enable        = 1'b1;
    time_step         = TIME_STEP;
    wait_cycles(20);
    if (busy_rounds == 0) begin
      fail("idle flow cache: no round had memory traffic after the disable");
    end
    $display("idle after scanner: %0d of %0d rounds busy after the disable", busy_rounds, ROUNDS);
  endtask

  // ===========================================================================
  // Table clear with lines in the cache
  // ===========================================================================

  // Flow K and the random flows leave lines in the cache, K's changed three
  // times and not written back. The block is disabled and, once idle, the
  // table is cleared. The clear must write back no line, and every flow's
  // next packet must miss and start a new context in the zeroed table.
  int unsigned clear_case_writebacks = 0;

  always @(posedge clk) begin
    if (rst_n && awvalid && awready && !awid[MEM_ID_W-1]) begin
      clear_case_writebacks++;
    end
  end

  task automatic case_clear_with_cached_lines();
    localparam int unsigned CLEAR_BOUND = 8 * BUCKETS + 4096;
    int          flow;
    int unsigned writebacks_before;
    int unsigned new_before;
    int unsigned waited;

    flow = directed_flow(410, bucket_in(1800, 1, 0));
    @(negedge clk);
    cfg.enable = 1'b1;
    for (int other = 0; other < FLOWS; other++) begin
      new_packet(other);
    end
    wait_idle();
    for (int packet = 0; packet < 3; packet++) begin
      new_packet(flow);
      wait_drained();
    end
    wait_idle();
    if (flows[flow].f0 != 3 || flow_in_memory(flow)) begin
      fail($sformatf("clear case: flow K not held changed in the cache (F0 %0d, in memory %0d)",
                     flows[flow].f0, flow_in_memory(flow)));
    end

    // Disable and wait for the cache to go idle, as software waits for ready
    @(negedge clk);
    cfg.enable = 1'b0;
    wait_cycles(4);
    while (!u_flowctx.idle) begin
      @(posedge clk);
    end

    // Time stands still over the clear, so an old context would still be live
    writebacks_before = clear_case_writebacks;
    clear_writes      = 0;
    time_step         = 0;
    @(posedge clk);
    table_clear <= 1'b1;
    @(posedge clk);
    table_clear <= 1'b0;
    waited = 0;
    while (!clear_done && waited < CLEAR_BOUND) begin
      @(posedge clk);
      waited++;
    end
    if (!clear_done) begin
      fail($sformatf("clear case: no clear done within %0d cycles", CLEAR_BOUND));
    end else if (clear_busy) begin
      fail("clear case: clear busy with clear done");
    end
    wait_cycles(10);
    if (clear_case_writebacks != writebacks_before) begin
      fail($sformatf("clear case: %0d write-backs during the clear",
                     clear_case_writebacks - writebacks_before));
    end
    check_clear();

    // The table is empty, so no flow has a context left
    for (int other = 0; other < ALL_FLOWS; other++) begin
      flows[other].context_valid = 1'b0;
      flows[other].maybe_lost    = 1'b0;
    end

    @(negedge clk);
    time_step     = TIME_STEP;
    cfg.enable    = 1'b1;
    last_progress = cycle;
    new_before    = new_flows;
    new_packet(flow);
    wait_idle();
    if (new_flows != new_before + 1 || flows[flow].f0 != 1) begin
      fail($sformatf("clear case: flow K continued its old context after the clear (F0 %0d)",
                     flows[flow].f0));
    end
    for (int other = 0; other < FLOWS; other++) begin
      new_packet(other);
    end
    wait_idle();
    if (new_flows != new_before + 1 + FLOWS) begin
      fail($sformatf("clear case: %0d of %0d flows started afresh after the clear",
                     new_flows - new_before, 1 + FLOWS));
    end

    // Only the new contexts reach memory
    flush_and_check_memory("clear case");
    $display("clear with cached lines: %0d new flows after the clear", new_flows - new_before);
  endtask

endmodule
