// =============================================================================
// tb_capdma.sv : capture ring writer testbench
// =============================================================================

`timescale 1ns / 1ps

module tb_capdma;
  import jm_pkg::*;

  // ===========================================================================
  // Configuration
  // ===========================================================================

`ifdef TB_PROOF
  localparam jm_cfg_t CFG = JM_CFG_PROOF;
`else
  localparam jm_cfg_t CFG = JM_CFG_FULL;
`endif

  localparam int unsigned NR = CFG.num_rings;
  localparam int unsigned NE = CFG.num_engines;
  localparam int unsigned IDS = CFG.num_ports * CFG.ids_per_port;
  localparam int unsigned SEED = 32'h5EED_C0DE;
  localparam int unsigned TRAFFIC_CYCLES = 60000;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam longint unsigned DATA_REGION = 64'h0000_0010_0000_0000;
  localparam longint unsigned DESC_REGION = 64'h0000_0020_0000_0000;

  // Throughput phases: kept 1,500-byte frames at 200 Gb/s into one ring,
  // which must lose none, then at 400 Gb/s into four rings, which is 1.65
  // times what the host write bus carries with trailers and descriptors
  localparam int unsigned RATE_FRAME_BYTES = 1500;
  localparam int unsigned RATE_WIRE_BYTES = RATE_FRAME_BYTES + 20;
  localparam int unsigned RATE_WRITE_LATENCY = 480;
  localparam int unsigned RATE_LOSSLESS_GBPS = 200;
  localparam int unsigned RATE_SATURATED_GBPS = 400;
  localparam int unsigned RATE_SATURATED_RINGS = 4;
  localparam real CLOCK_GHZ = 0.48;
  localparam int unsigned RATE_TARGET_PERCENT = 90;
  localparam int unsigned RATE_WARMUP_CYCLES = 4000;
  localparam int unsigned RATE_MEASURE_CYCLES = 30000;
  localparam int unsigned RATE_DATA_LOG2 = 20;
  localparam int unsigned RATE_DESC_LOG2 = 16;

  // Interrupt moderation case
  localparam int unsigned IRQ_SETTLE_CYCLES = 8;
  localparam int unsigned IRQ_TIMER_CYCLES = 400;
  localparam int unsigned ORDER_FLUSH_CYCLES = 1000;

  // Drain edge case: offsets of a disable after a record's offer, enough to
  // cover the input path of an event record
  localparam int unsigned DRAIN_EDGE_GAPS = 8;

  // ===========================================================================
  // Signals
  // ===========================================================================

  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b1;

  block_cfg_t                           cfg;
  ring_cfg_t        [           NR-1:0] ring_cfg;
  ring_status_t     [           NR-1:0] ring_status;
  logic             [           NR-1:0] ring_irq;
  logic             [           NR-1:0] ring_irq_clear;
  logic             [CAPTURE_LANES-1:0] capture_valid;
  logic             [CAPTURE_LANES-1:0] capture_ready;
  capture_req_t     [CAPTURE_LANES-1:0] capture;
  logic                                 read_valid;
  logic                                 read_ready;
  buf_pair_read_t                       read_req;
  logic                                 read_data_valid;
  logic             [     2*BEAT_W-1:0] read_data;
  logic             [CAPTURE_LANES-1:0] release_valid;
  logic             [CAPTURE_LANES-1:0] release_ready;
  release_t         [CAPTURE_LANES-1:0] release_req;
  logic             [           NE-1:0] event_valid;
  logic             [           NE-1:0] event_ready;
  event_record_t    [           NE-1:0] event_record;
  logic                                 flow_end_valid;
  logic                                 flow_end_ready;
  flow_end_record_t                     flow_end;
  logic             [    HOST_ID_W-1:0] awid;
  logic             [   AXI_ADDR_W-1:0] awaddr;
  logic             [              7:0] awlen;
  logic             [              2:0] awsize;
  logic             [              1:0] awburst;
  logic                                 awvalid;
  logic                                 awready;
  logic             [   AXI_DATA_W-1:0] wdata;
  logic             [ AXI_DATA_W/8-1:0] wstrb;
  logic                                 wlast;
  logic                                 wvalid;
  logic                                 wready;
  logic             [    HOST_ID_W-1:0] bid;
  logic             [              1:0] bresp;
  logic                                 bvalid;
  logic                                 bready;
  ring_stats_t      [           NR-1:0] stats;
  stat_count_t                          ring_unknown;
  logic                                 bus_error;

  always #1 clk = !clk;

  // Reset falls after time zero and before the first clock edge, so that
  // every register sees the edge instead of keeping its start value until
  // that clock edge, where the assertions would sample it.
  initial #0.5 rst_n = 1'b0;

  // The host model writes the ring registers from the start-up sequence and
  // from its clocked process, as software would. Each field is an array of
  // its own, so that writes of two processes in one cycle never meet in one
  // packed word.
  /* verilator lint_off MULTIDRIVEN */
  bit          host_enable     [NR];
  logic [63:0] host_data_base  [NR];
  logic [ 4:0] host_data_size  [NR];
  logic [63:0] host_desc_base_r[NR];
  logic [ 4:0] host_desc_size  [NR];
  logic [31:0] host_data_ptr   [NR];
  logic [31:0] host_desc_ptr   [NR];
  logic [15:0] host_irq_count  [NR];
  logic [31:0] host_irq_timer  [NR];
  /* verilator lint_on MULTIDRIVEN */

  always_comb begin
    for (int ring = 0; ring < NR; ring++) begin
      ring_cfg[ring] = '{
          enable: host_enable[ring],
          data_base: host_data_base[ring],
          data_size_log2: host_data_size[ring],
          desc_base: host_desc_base_r[ring],
          desc_size_log2: host_desc_size[ring],
          data_read: host_data_ptr[ring],
          desc_read: host_desc_ptr[ring],
          irq_count: host_irq_count[ring],
          irq_timer: host_irq_timer[ring]
      };
    end
  end

  jm_capdma #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .ring_cfg       (ring_cfg),
      .ring_status    (ring_status),
      .ring_irq       (ring_irq),
      .ring_irq_clear (ring_irq_clear),
      .capture_valid  (capture_valid),
      .capture_ready  (capture_ready),
      .capture        (capture),
      .read_valid     (read_valid),
      .read_ready     (read_ready),
      .read_req       (read_req),
      .read_data_valid(read_data_valid),
      .read_data      (read_data),
      .release_valid  (release_valid),
      .release_ready  (release_ready),
      .release_req    (release_req),
      .event_valid    (event_valid),
      .event_ready    (event_ready),
      .event_record   (event_record),
      .flow_end_valid (flow_end_valid),
      .flow_end_ready (flow_end_ready),
      .flow_end       (flow_end),
      .m_host_awid    (awid),
      .m_host_awaddr  (awaddr),
      .m_host_awlen   (awlen),
      .m_host_awsize  (awsize),
      .m_host_awburst (awburst),
      .m_host_awvalid (awvalid),
      .m_host_awready (awready),
      .m_host_wdata   (wdata),
      .m_host_wstrb   (wstrb),
      .m_host_wlast   (wlast),
      .m_host_wvalid  (wvalid),
      .m_host_wready  (wready),
      .m_host_bid     (bid),
      .m_host_bresp   (bresp),
      .m_host_bvalid  (bvalid),
      .m_host_bready  (bready),
      .stats          (stats),
      .ring_unknown   (ring_unknown),
      .bus_error      (bus_error)
  );

  // ===========================================================================
  // Reference records
  // ===========================================================================

  typedef struct {
    int unsigned  serial;
    int unsigned  ring;
    record_kind_e kind;
    int unsigned  id;
    int unsigned  generation;
    int unsigned  captured_length;
    int unsigned  size;
    int unsigned  taken;
    logic [511:0] payload;
  } expect_t;

  expect_t         expected            [int unsigned];
  int unsigned     serial_next = 1;
  int unsigned     cycle = 0;
  bit              traffic_on = 1'b0;
  int unsigned     errors_injected = 0;
  int unsigned     errors_seen = 0;
  int unsigned     submitted           [ NR];
  int unsigned     counted             [ NR]          [4];
  int unsigned     delivered           [ NR];
  int unsigned     unknown_sent = 0;
  int unsigned     unknown_counted = 0;
  longint unsigned record_end          [ NR];
  int unsigned     last_capture_taken  [ NR];
  int unsigned     taken_next = 1;
  int unsigned     last_misc_serial    [ NR];
  int unsigned     irq_seen            [ NR];
  int unsigned     answered            [ NR];
  int unsigned     answered_cycle      [ NR];
  bit              irq_directed        [ NR];
  bit              irq_clear_request   [ NR];
  int unsigned     generation          [IDS];
  bit              id_busy             [IDS];
  bit              id_copied           [IDS];
  int unsigned     releases = 0;
  int unsigned     captures_sent = 0;
  int unsigned     reconfigs = 0;
  int unsigned     delivered_total = 0;
  bit              rate_on = 1'b0;
  int unsigned     rate_gbps = 0;
  int unsigned     rate_rings = 1;
  bit              rate_measure = 1'b0;
  int unsigned     rate_beats = 0;
  int unsigned     rate_desc_beats = 0;
  int unsigned     rate_cycles = 0;
  int unsigned     rate_offered = 0;
  int unsigned     rate_delivered = 0;

  // Host model state per ring
  longint unsigned host_data_read      [ NR];
  longint unsigned host_desc_read      [ NR];
  longint unsigned next_desc_pos       [ NR];
  bit              draining            [ NR];
  int unsigned     consume_rate        [ NR];
  longint unsigned host_desc_base      [ NR];
  int unsigned     host_data_log2      [ NR];
  int unsigned     host_desc_log2      [ NR];

  task automatic fail(input string reason);
    $display("FAIL: %s (cycle %0d)", reason, cycle);
    $fatal(1, "FAIL: %s", reason);
  endtask

  function automatic logic [7:0] packet_byte(int unsigned id, int unsigned gen, int unsigned index);
    int unsigned value;
    value = (id * 32'd2654435761) ^ (gen * 32'd40503) ^ (index * 32'd2246822519);
    value = value ^ (value >> 13) ^ (index >> 8);
    return value[7:0];
  endfunction

  // ===========================================================================
  // Host memory with write responses
  // ===========================================================================

  logic [7:0] memory[longint unsigned];

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     id;
  } aw_item_t;

  typedef struct {
    int unsigned     id;
    longint unsigned addr;
    logic [511:0]    data[$];
    logic [63:0]     strb[$];
    int unsigned     due;
    logic [1:0]      resp;
  } burst_item_t;

  aw_item_t    aw_queue           [$];
  burst_item_t open_burst;
  bit          open_active = 1'b0;
  int unsigned open_beats = 0;
  burst_item_t waiting            [$];
  burst_item_t responding;
  bit          hold_data          [NR];

  function automatic bit inside_rings(longint unsigned addr);
    for (int ring = 0; ring < NR; ring++) begin
      longint unsigned data_size = 64'd1 << ring_cfg[ring].data_size_log2;
      longint unsigned desc_size = 64'd1 << ring_cfg[ring].desc_size_log2;
      if (!ring_status[ring].idle || ring_cfg[ring].enable) begin
        if (addr >= ring_cfg[ring].data_base && addr < ring_cfg[ring].data_base + data_size)
          return 1'b1;
        if (addr >= ring_cfg[ring].desc_base && addr < ring_cfg[ring].desc_base + desc_size)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Data writes of a held ring get no response until the hold ends
  function automatic bit response_held(burst_item_t item, int ring);
    longint unsigned data_size;
    data_size = 64'd1 << ring_cfg[ring].data_size_log2;
    return hold_data[ring] && (item.addr >= ring_cfg[ring].data_base)
        && (item.addr < ring_cfg[ring].data_base + data_size);
  endfunction

  function automatic bit any_response_held(burst_item_t item);
    for (int ring = 0; ring < NR; ring++) begin
      if (response_held(item, ring)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Apply a burst once its response is sent
  task automatic apply_burst(burst_item_t item);
    for (int beat = 0; beat < item.data.size(); beat++) begin
      for (int lane = 0; lane < 64; lane++) begin
        if (item.strb[beat][lane]) begin
          memory[item.addr+64*beat+lane] = item.data[beat][8*lane+:8];
        end
      end
    end
  endtask

  // Descriptors whose write has its response, per ring, with the cycle of
  // the last one
  task automatic count_answered(burst_item_t item);
    for (int beat = 0; beat < item.data.size(); beat++) begin
      for (int lane = 0; lane < 4; lane++) begin
        longint unsigned addr;
        addr = item.addr + 64 * beat + 16 * lane;
        if (item.strb[beat][16*lane+:16] == 16'hFFFF) begin
          for (int ring = 0; ring < NR; ring++) begin
            longint unsigned desc_size = 64'd1 << ring_cfg[ring].desc_size_log2;
            if (addr >= ring_cfg[ring].desc_base && addr < ring_cfg[ring].desc_base + desc_size)
            begin
              answered[ring]++;
              answered_cycle[ring] = cycle;
            end
          end
        end
      end
    end
  endtask

  function automatic logic [7:0] read_byte(longint unsigned addr);
    if (memory.exists(addr)) return memory[addr];
    return 8'hxx;
  endfunction

  // Records written but not yet taken by the host, in descriptor order, with
  // a hash of their bytes. The host checks the hash again when it takes one,
  // so a record overwritten before then is found.
  typedef struct {
    longint unsigned offset;
    int unsigned     length;
    int unsigned     hash;
  } held_t;

  held_t held[NR][$];

  function automatic int unsigned record_hash(int ring, longint unsigned offset,
                                              int unsigned length);
    int unsigned hash;
    hash = 32'h811C_9DC5;
    for (int index = 0; index < length; index++) begin
      logic [7:0] value;
      value = read_byte(ring_cfg[ring].data_base + offset + index);
      hash  = (hash ^ ($isunknown(value) ? 32'h100 : 32'(value))) * 32'h0100_0193;
    end
    return hash;
  endfunction

  // Expected record bytes
  // Program number and bank at the byte positions of the record layouts:
  // trailer bit 1 (byte 0 of the trailer), event record bits [99:96] (byte
  // 12) and bit 80 (byte 10), flow-end record bits [211:208] (byte 26)
  int unsigned bank_fields_checked[3] = '{0, 0, 0};

  task automatic check_bank_fields(expect_t item, longint unsigned record_addr);
    logic             [7:0] got;
    trailer_t               trailer_copy;
    event_record_t          event_copy;
    flow_end_record_t       flow_copy;
    case (item.kind)
      KIND_CAPTURE: begin
        trailer_copy = item.payload[255:0];
        got = read_byte(record_addr + 64'(item.size) - 32);
        if (got[1] !== trailer_copy.flags.bank)
          fail($sformatf("record %0d trailer bank %0d, expected %0d", item.serial, got[1],
                         trailer_copy.flags.bank));
        bank_fields_checked[0]++;
      end
      KIND_EVENT: begin
        event_copy = item.payload[255:0];
        got = read_byte(record_addr + 12);
        if (got[3:0] !== event_copy.program_number)
          fail($sformatf("record %0d event program %0d, expected %0d", item.serial, got[3:0],
                         event_copy.program_number));
        got = read_byte(record_addr + 10);
        if (got[0] !== event_copy.bank)
          fail($sformatf("record %0d event bank %0d, expected %0d", item.serial, got[0],
                         event_copy.bank));
        bank_fields_checked[1]++;
      end
      default: begin
        flow_copy = item.payload;
        got = read_byte(record_addr + 26);
        if (got[3:0] !== flow_copy.program_number)
          fail($sformatf("record %0d flow-end program %0d, expected %0d", item.serial, got[3:0],
                         flow_copy.program_number));
        bank_fields_checked[2]++;
      end
    endcase
  endtask

  function automatic logic [7:0] record_byte(expect_t item, int unsigned index);
    int unsigned frame_bytes;
    if (item.kind != KIND_CAPTURE) return item.payload[8*index+:8];
    frame_bytes = ((item.captured_length + 31) / 32) * 32;
    if (index < item.captured_length) return packet_byte(item.id, item.generation, index);
    if (index < frame_bytes) return 8'h00;
    return item.payload[8*(index-frame_bytes)+:8];
  endfunction

  // A descriptor beat: each descriptor must find its whole record acknowledged
  task automatic check_descriptors(longint unsigned addr, logic [511:0] data, logic [63:0] strb);
    int ring;
    ring = -1;
    for (int index = 0; index < NR; index++) begin
      longint unsigned desc_size = 64'd1 << ring_cfg[index].desc_size_log2;
      if (addr >= ring_cfg[index].desc_base && addr < ring_cfg[index].desc_base + desc_size)
        ring = index;
    end
    if (ring < 0) fail("descriptor beat outside every descriptor area");
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[16*lane+:16] == 16'hFFFF) begin
        descriptor_t             descriptor;
        longint unsigned         position;
        longint unsigned         data_size;
        longint unsigned         record_addr;
        logic            [255:0] tail;
        int unsigned             serial;
        expect_t                 item;
        bit                      expected_phase;
        descriptor = data[128*lane+:128];
        position   = addr - ring_cfg[ring].desc_base + 16 * lane;
        data_size  = 64'd1 << ring_cfg[ring].data_size_log2;
        if (position != (next_desc_pos[ring] & ((64'd1 << ring_cfg[ring].desc_size_log2) - 1)))
          fail($sformatf(
               "ring %0d descriptor at %0d, expected %0d", ring, position, next_desc_pos[ring]));
        expected_phase = !next_desc_pos[ring][ring_cfg[ring].desc_size_log2];
        if (descriptor.phase != expected_phase)
          fail($sformatf("ring %0d descriptor phase %0d", ring, descriptor.phase));
        next_desc_pos[ring] += 16;
        if (64'(descriptor.data_offset) + 64'(descriptor.record_length) > data_size)
          fail("record past the end of its data area");
        record_addr = ring_cfg[ring].data_base + 64'(descriptor.data_offset);
        for (int index = 0; index < 32; index++) begin
          tail[8*index+:8] = read_byte(record_addr + descriptor.record_length - 32 + index);
        end
        if ($isunknown(tail))
          fail($sformatf("ring %0d descriptor before its record's last unit", ring));
        case (descriptor.kind)
          KIND_CAPTURE: serial = tail[255-:32];
          KIND_EVENT: begin
            event_record_t event_copy;
            event_copy = tail;
            serial     = event_copy.value;
          end
          default: begin
            flow_end_record_t flow_copy;
            for (int index = 0; index < 64; index++) begin
              flow_copy[8*index+:8] = read_byte(record_addr + index);
            end
            serial = flow_copy.reg0;
          end
        endcase
        if (!expected.exists(serial))
          fail($sformatf("ring %0d descriptor names unknown record %0d", ring, serial));
        item = expected[serial];
        if (item.ring != ring) fail("record in the wrong ring");
        if (item.kind != descriptor.kind) fail("record kind mismatch");
        if (item.size != descriptor.record_length)
          fail($sformatf(
               "record %0d length %0d, expected %0d", serial, descriptor.record_length, item.size));
        for (int index = 0; index < item.size; index++) begin
          logic [7:0] got;
          got = read_byte(record_addr + index);
          if (got !== record_byte(item, index))
            fail($sformatf(
                 "record %0d byte %0d: %02x, expected %02x",
                 serial,
                 index,
                 got,
                 record_byte(
                     item, index
                 )
                 ));
        end
        check_bank_fields(item, record_addr);
        if (item.kind == KIND_CAPTURE) begin
          if (item.taken <= last_capture_taken[ring])
            fail($sformatf("ring %0d: capture record %0d out of the order taken", ring, serial));
          last_capture_taken[ring] = item.taken;
        end
        held[ring].push_back('{
            offset: 64'(descriptor.data_offset),
            length: descriptor.record_length,
            hash: record_hash(ring, 64'(descriptor.data_offset), descriptor.record_length)
        });
        if (64'(descriptor.data_offset) < (record_end[ring] & (data_size - 1))) begin
          record_end[ring] = (record_end[ring] | (data_size - 1)) + 1;
        end
        record_end[ring] = (record_end[ring] & ~(data_size - 1)) + 64'(descriptor.data_offset)
            + 64'(descriptor.record_length);
        expected.delete(serial);
        if (rate_measure && item.kind == KIND_CAPTURE) rate_delivered++;
        delivered[ring]++;
        delivered_total++;
      end else if (strb[16*lane+:16] != 16'h0000) begin
        fail("partial descriptor strobe");
      end
    end
  endtask

  // Record bytes are written once per pass through the area, so a data beat
  // must not reach a record whose descriptor the host holds and has not taken
  task automatic check_held(longint unsigned addr, logic [63:0] strb);
    for (int ring = 0; ring < NR; ring++) begin
      longint unsigned base;
      longint unsigned data_size;
      base = ring_cfg[ring].data_base;
      data_size = 64'd1 << ring_cfg[ring].data_size_log2;
      if (addr >= base && addr < base + data_size) begin
        for (int index = 0; index < held[ring].size(); index++) begin
          longint unsigned first;
          longint unsigned last;
          first = base + held[ring][index].offset;
          last  = first + held[ring][index].length;
          if (addr < last && addr + 64 > first) begin
            for (int lane = 0; lane < 64; lane++) begin
              if (strb[lane] && (addr + lane >= first) && (addr + lane < last))
                fail($sformatf("ring %0d: data write at %h into the record at %0d held by the host",
                               ring, addr + lane, held[ring][index].offset));
            end
          end
        end
      end
    end
  endtask

  // AXI slave
  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      // Address
      if (awvalid && awready) begin
        aw_item_t item;
        if (awsize != 3'd6 || awburst != 2'b01) fail("unexpected burst size or type");
        item.addr  = awaddr;
        item.beats = 32'(awlen) + 1;
        item.id    = awid;
        aw_queue.push_back(item);
      end

      // Data
      if (wvalid && wready) begin
        if (!open_active) begin
          if (aw_queue.size() == 0) fail("write data before its address");
          open_burst.id   = aw_queue[0].id;
          open_burst.addr = aw_queue[0].addr;
          open_burst.data.delete();
          open_burst.strb.delete();
          open_beats = aw_queue[0].beats;
          void'(aw_queue.pop_front());
          open_active = 1'b1;
        end
        for (int lane = 0; lane < 64; lane++) begin
          if (wstrb[lane] && !inside_rings(open_burst.addr + 64 * open_burst.data.size() + lane))
            fail($sformatf(
                 "write outside every ring at %h",
                 open_burst.addr + 64 * open_burst.data.size() + lane
                 ));
        end
        if (wstrb != '0 && (open_burst.addr >= DESC_REGION))
          check_descriptors(open_burst.addr + 64 * open_burst.data.size(), wdata, wstrb);
        if (wstrb != '0 && (open_burst.addr < DESC_REGION))
          check_held(open_burst.addr + 64 * open_burst.data.size(), wstrb);
        if (rate_measure && (open_burst.addr >= DESC_REGION)) rate_desc_beats++;
        open_burst.data.push_back(wdata);
        open_burst.strb.push_back(wstrb);
        if (wlast != (open_burst.data.size() == open_beats)) fail("wlast misplaced");
        if (wlast) begin
          if (rate_on) begin
            open_burst.due  = cycle + RATE_WRITE_LATENCY;
            open_burst.resp = 2'b00;
          end else begin
            open_burst.due  = cycle + 2 + $urandom_range(0, 120);
            open_burst.resp = ($urandom_range(0, 199) == 0) ? 2'b10 : 2'b00;
          end
          if (open_burst.resp != 2'b00) errors_injected++;
          waiting.push_back(open_burst);
          open_active = 1'b0;
        end
      end

      // Responses, any order across IDs
      if (bvalid && bready) begin
        if (responding.addr >= DESC_REGION) count_answered(responding);
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        int candidates[$];
        candidates.delete();
        bvalid <= 1'b0;
        for (int index = 0; index < waiting.size(); index++) begin
          if (waiting[index].due <= cycle && !any_response_held(waiting[index]))
            candidates.push_back(index);
        end
        if (candidates.size() != 0 && (rate_on || $urandom_range(0, 3) != 0)) begin
          int pick;
          pick = candidates[$urandom_range(0, candidates.size()-1)];
          apply_burst(waiting[pick]);
          responding = waiting[pick];
          bid    <= HOST_ID_W'(waiting[pick].id);
          bresp  <= waiting[pick].resp;
          bvalid <= 1'b1;
          waiting.delete(pick);
        end
      end

      awready <= rate_on || ($urandom_range(0, 3) != 0);
      // Data is taken only once its address has been seen
      if (rate_on) begin
        wready <= 1'b1;
      end else if (aw_queue.size() == 0 && !open_active) begin
        wready <= 1'b0;
      end else if (cycle % 2000 < 1500) begin
        wready <= ($urandom_range(0, 4) != 0);
      end else begin
        wready <= ($urandom_range(0, 7) == 0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && bus_error) errors_seen++;
  end

  // Write-data utilization: beats taken over cycles of the window
  always @(posedge clk) begin
    if (rst_n && rate_measure) begin
      rate_cycles++;
      if (wvalid && wready) rate_beats++;
    end
  end

  // ===========================================================================
  // Cycle accounting of the rate window
  // ===========================================================================

  // Every cycle of the window without a W beat is put down to the first
  // stage, from the host end back, that holds nothing for the next one. The
  // copy engine's own cycles are counted as well, since its gaps reach the
  // bus later through the staging buffer. The stages are read inside the
  // RTL, so a netlist run (JM_NETLIST) reports no breakdown.
  typedef enum int {
    IDLE_WRITE_PIPE,
    IDLE_NO_ID,
    IDLE_ADDRESS,
    IDLE_BOUNDARY,
    IDLE_READ_DATA,
    IDLE_STAGING_FULL,
    IDLE_COPY_HELD,
    IDLE_FILLING,
    IDLE_BETWEEN_RECORDS,
    IDLE_NO_RECORD,
    IDLE_REASONS
  } idle_reason_e;

  typedef enum int {
    COPY_TWO_UNITS,
    COPY_ONE_UNIT,
    COPY_BOUNDARY,
    COPY_READ_DATA,
    COPY_STAGING_FULL,
    COPY_HELD,
    COPY_BETWEEN_RECORDS,
    COPY_NO_RECORD,
    COPY_REASONS
  } copy_reason_e;

  localparam string IDLE_NAMES[IDLE_REASONS] = '{
      "write data pipeline",
      "no write ID",
      "no address slot",
      "copy at a block boundary",
      "copy waits for packet data",
      "staging full",
      "copy held by the burst or release queue",
      "block still filling",
      "copy between records",
      "no admitted record"
  };

  localparam string COPY_NAMES[COPY_REASONS] = '{
      "two units",
      "one unit",
      "block boundary",
      "waits for packet data",
      "staging full",
      "held by the burst or release queue",
      "between records",
      "no admitted record"
  };

  int unsigned idle_count[IDLE_REASONS];
  int unsigned copy_count[COPY_REASONS];
  int unsigned read_issued = 0;
  int unsigned read_refused = 0;

`ifndef JM_NETLIST
  function automatic copy_reason_e copy_reason();
    if (dut.u_copy.order_valid) begin
      if (dut.u_copy.close_first) return COPY_BOUNDARY;
      if (dut.u_copy.unit_count == 0) return COPY_READ_DATA;
      if (!dut.u_copy.can_advance) begin
        if (dut.u_copy.need_alloc && !dut.u_copy.alloc_available) return COPY_STAGING_FULL;
        return COPY_HELD;
      end
      return (dut.u_copy.unit_count == 2) ? COPY_TWO_UNITS : COPY_ONE_UNIT;
    end
    if ((dut.record_valid != '0) || dut.u_copy.job_active_q || dut.u_copy.next_valid_q
        || dut.u_copy.order_queue_valid)
      return COPY_BETWEEN_RECORDS;
    return COPY_NO_RECORD;
  endfunction

  function automatic idle_reason_e idle_reason();
    if (dut.u_host.wjob_valid || dut.u_host.wstage_valid_q) return IDLE_WRITE_PIPE;
    if (dut.u_host.burst_head_valid || dut.u_host.desc_aw_valid) begin
      if (32'(dut.u_host.slots_used_q) >= CFG.max_bursts) return IDLE_NO_ID;
      return IDLE_ADDRESS;
    end
    case (copy_reason())
      COPY_BOUNDARY: return IDLE_BOUNDARY;
      COPY_READ_DATA: return IDLE_READ_DATA;
      COPY_STAGING_FULL: return IDLE_STAGING_FULL;
      COPY_HELD: return IDLE_COPY_HELD;
      COPY_BETWEEN_RECORDS: return IDLE_BETWEEN_RECORDS;
      COPY_NO_RECORD: return IDLE_NO_RECORD;
      default: return IDLE_FILLING;
    endcase
  endfunction
`endif

  always @(posedge clk) begin
    if (rst_n && rate_measure) begin
`ifndef JM_NETLIST
      if (!(wvalid && wready)) idle_count[idle_reason()]++;
      copy_count[copy_reason()]++;
`endif
      if (read_valid && read_ready) read_issued++;
      if (read_valid && !read_ready) read_refused++;
    end
  end

  // ===========================================================================
  // Packet buffer model
  // ===========================================================================

  typedef struct {
    int unsigned id;
    int unsigned pair;
    int unsigned due;
  } read_item_t;

  read_item_t reads[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ready      <= 1'b0;
      read_data_valid <= 1'b0;
    end else begin
      if (read_valid && read_ready) begin
        read_item_t item;
        if (!id_busy[read_req.id]) fail($sformatf("read of released packet %0d", read_req.id));
        item.id   = read_req.id;
        item.pair = read_req.pair;
        item.due  = cycle + 3 + $urandom_range(0, 6);
        if (reads.size() != 0 && reads[$].due > item.due) item.due = reads[$].due;
        reads.push_back(item);
      end
      read_data_valid <= 1'b0;
      if (reads.size() != 0 && reads[0].due <= cycle) begin
        logic [511:0] data;
        for (int index = 0; index < 64; index++) begin
          data[8*index+:8] =
              packet_byte(reads[0].id, generation[reads[0].id], 64 * reads[0].pair + index);
        end
        read_data       <= data;
        read_data_valid <= 1'b1;
        void'(reads.pop_front());
      end
      read_ready <= rate_on || ($urandom_range(0, 4) != 0);
    end
  end

  // Releases
  always @(posedge clk) begin
    if (!rst_n) begin
      release_ready <= '0;
    end else begin
      for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
        if (release_valid[lane] && release_ready[lane]) begin
          int unsigned id;
          id = release_req[lane].id;
          if (!id_busy[id]) fail($sformatf("packet %0d released twice", id));
          for (int index = 0; index < reads.size(); index++) begin
            if (reads[index].id == id) fail("packet released with reads outstanding");
          end
          if (release_req[lane].first_cell != cell_t'(id * 3)) fail("release of wrong cells");
          id_busy[id] = 1'b0;
          releases++;
        end
        release_ready[lane] <= ($urandom_range(0, 5) != 0);
      end
    end
  end

  // ===========================================================================
  // Traffic
  // ===========================================================================

  int unsigned capture_rate = 40;
  bit          capture_stalled    [CAPTURE_LANES];
  int unsigned capture_pauses = 0;
  int unsigned free_cursor = 0;
  real         rate_credit = 0.0;
  int unsigned rate_lane = 0;
  int unsigned burst_left = 0;
  int unsigned burst_ring = 0;
  int unsigned burst_length = 0;
  int unsigned rate_ring = 0;
  int unsigned rate_id = 0;

  // Directed cases schedule an event record and a disable by cycle number,
  // so that the two keep their distance whatever order the processes run in
  int unsigned event_offer_cycle = '1;
  int unsigned disable_cycle = '1;
  int unsigned disable_ring = 0;

  // One whole frame as a capture request, with its expected record
  task automatic offer_capture(int lane, int unsigned id, int unsigned length, int unsigned snap,
                               int unsigned ring);
    expect_t      item;
    capture_req_t request;
    trailer_t     trailer;
    id_busy[id] = 1'b1;
    generation[id]++;
    for (int word = 0; word < 8; word++) trailer[32*word+:32] = $urandom();
    trailer.globals[3]      = serial_next;
    trailer.wire_length     = len_t'(length);
    trailer.captured_length = len_t'(snap);
    request.id              = pkt_id_t'(id);
    request.first_cell      = cell_t'(id * 3);
    request.cell_count      = CELL_IDX_W'((length + 255) / 256);
    request.ring            = ring_t'(ring);
    request.captured_length = len_t'(snap);
    request.trailer         = trailer;
    item.serial             = serial_next;
    item.ring               = request.ring;
    item.kind               = KIND_CAPTURE;
    item.id                 = id;
    item.generation         = generation[id];
    item.captured_length    = snap;
    item.size               = ((snap + 31) / 32) * 32 + 32;
    item.payload            = {256'd0, trailer};
    expected[serial_next]   = item;
    submitted[item.ring]++;
    serial_next++;
    captures_sent++;
    capture_valid[lane] <= 1'b1;
    capture[lane]       <= request;
  endtask

  // One event record from an engine, with its expected record
  task automatic offer_event(int engine);
    event_record_t record;
    expect_t       item;
    for (int word = 0; word < 8; word++) record[32*word+:32] = $urandom();
    record.value = serial_next;
    item.serial = serial_next;
    item.ring = cfg.event_ring;
    item.kind = KIND_EVENT;
    item.size = 32;
    item.payload = {256'd0, record};
    expected[serial_next] = item;
    submitted[item.ring]++;
    serial_next++;
    event_valid[engine]  <= 1'b1;
    event_record[engine] <= record;
  endtask

  function automatic int unsigned pick_ring();
    return $urandom_range(0, NR - 1);
  endfunction

  function automatic int unsigned pick_length();
    int unsigned choice;
    choice = $urandom_range(0, 9);
    if (choice < 5) return $urandom_range(60, 200);
    if (choice < 8) return $urandom_range(200, 1600);
    return $urandom_range(1600, 9600);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      capture_valid  <= '0;
      event_valid    <= '0;
      flow_end_valid <= 1'b0;
    end else begin
      // A capture that was not taken stays offered, because the inputs pause
      // for a cycle after two captures for one ring
      for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
        capture_stalled[lane] = capture_valid[lane] && !capture_ready[lane];
        if (!capture_stalled[lane]) capture_valid[lane] <= 1'b0;
      end
      event_valid    <= '0;
      flow_end_valid <= 1'b0;

      // Rate phase: frames at the offered wire rate, on the two lanes in turn
      if (rate_on) begin
        rate_credit += real'(rate_gbps) / (real'(RATE_WIRE_BYTES * 8) * CLOCK_GHZ);
        if (!capture_stalled[rate_lane] && rate_credit >= 1.0) begin
          bit found;
          found = 1'b0;
          for (int step = 0; step < IDS && !found; step++) begin
            rate_id = (rate_id + 1) % IDS;
            if (!id_busy[rate_id]) found = 1'b1;
          end
          if (!found) fail("rate phase: no free packet ID");
          rate_credit -= 1.0;
          offer_capture(rate_lane, rate_id, RATE_FRAME_BYTES, RATE_FRAME_BYTES, rate_ring);
          rate_lane = 1 - rate_lane;
          rate_ring = (rate_ring + 1) % rate_rings;
          if (rate_measure) rate_offered++;
        end
      end

      // Directed bursts of short frames into one ring, on both lanes
      for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
        if ((burst_left != 0) && !capture_stalled[lane]) begin
          bit found;
          int unsigned length;
          found = 1'b0;
          for (int step = 0; step < IDS && !found; step++) begin
            rate_id = (rate_id + 1) % IDS;
            if (!id_busy[rate_id]) found = 1'b1;
          end
          // Below the full size the packet IDs can run out, and the burst waits
          if (found) begin
            length = (burst_length != 0) ? burst_length : 64 + 40 * (burst_left % 9);
            offer_capture(lane, rate_id, length, length, burst_ring);
            burst_left--;
          end
        end
      end

      if (cycle == event_offer_cycle) offer_event(0);

      if (traffic_on) begin
        for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
          if (!capture_stalled[lane] && $urandom_range(0, 99) < capture_rate) begin
            int unsigned id;
            bit          found;
            found = 1'b0;
            for (int step = 0; step < 8 && !found; step++) begin
              id = $urandom_range(0, IDS - 1);
              if (!id_busy[id]) found = 1'b1;
            end
            if (found) begin
              expect_t      item;
              capture_req_t request;
              trailer_t     trailer;
              int unsigned  length;
              int unsigned  snap;
              id_busy[id] = 1'b1;
              generation[id]++;
              length = pick_length();
              snap   = ($urandom_range(0, 3) == 0) ? $urandom_range(64, length) : length;
              for (int word = 0; word < 8; word++) trailer[32*word+:32] = $urandom();
              trailer.globals[3]      = serial_next;
              trailer.wire_length     = len_t'(length);
              trailer.captured_length = len_t'(snap);
              request.id              = pkt_id_t'(id);
              request.first_cell      = cell_t'(id * 3);
              request.cell_count      = CELL_IDX_W'((length + 255) / 256);
              request.ring            = ring_t'(pick_ring());
              // Below the full size some ring numbers name no ring
              if ((NR < MAX_RINGS) && ($urandom_range(0, 49) == 0)) begin
                request.ring = ring_t'($urandom_range(NR, MAX_RINGS - 1));
              end
              request.captured_length = len_t'(snap);
              request.trailer         = trailer;
              item.serial             = serial_next;
              item.ring               = request.ring;
              item.kind               = KIND_CAPTURE;
              item.id                 = id;
              item.generation         = generation[id];
              item.captured_length    = snap;
              item.size               = ((snap + 31) / 32) * 32 + 32;
              item.payload            = {256'd0, trailer};
              if (item.ring < NR) begin
                expected[serial_next] = item;
                submitted[item.ring]++;
              end else begin
                unknown_sent++;
              end
              serial_next++;
              captures_sent++;
              capture_valid[lane] <= 1'b1;
              capture[lane]       <= request;
            end
          end
        end
        for (int engine = 0; engine < NE; engine++) begin
          if ($urandom_range(0, 99) < 3) offer_event(engine);
        end
        if ($urandom_range(0, 99) < 2) begin
          flow_end_record_t record;
          expect_t          item;
          for (int word = 0; word < 16; word++) record[32*word+:32] = $urandom();
          record.reg0 = serial_next;
          item.serial = serial_next;
          item.ring = cfg.flow_end_ring;
          item.kind = KIND_FLOW_END;
          item.size = 64;
          item.payload = record;
          expected[serial_next] = item;
          submitted[item.ring]++;
          serial_next++;
          flow_end_valid <= 1'b1;
          flow_end       <= record;
        end
      end
    end
  end

  // ===========================================================================
  // Statistics and interrupts
  // ===========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NR; ring++) begin
        counted[ring][0] += stats[ring].record;
        counted[ring][1] += stats[ring].ring_full;
        counted[ring][2] += stats[ring].overload;
        counted[ring][3] += stats[ring].disabled;
        if (ring_irq[ring] && !ring_irq_clear[ring]) irq_seen[ring]++;
      end
      if (!capture_ready[0]) capture_pauses++;

      // Captures of one ring are taken in cycle order, the lower lane first. A
      // lane held by a pause keeps its older capture while the other lane may
      // take a newer one, so the order is recorded here and not from serials.
      for (int lane = 0; lane < CAPTURE_LANES; lane++) begin
        if (capture_valid[lane] && capture_ready[lane]
            && expected.exists(capture[lane].trailer.globals[3])) begin
          expected[capture[lane].trailer.globals[3]].taken = taken_next;
          taken_next++;
        end
      end
      unknown_counted += ring_unknown;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_irq_clear <= '0;
    end else begin
      for (int ring = 0; ring < NR; ring++) begin
        if (irq_directed[ring]) ring_irq_clear[ring] <= irq_clear_request[ring];
        else ring_irq_clear[ring] <= ring_irq[ring] && ($urandom_range(0, 3) == 0);
      end
    end
  end

  // ===========================================================================
  // Host software: consume descriptors, reconfigure rings
  // ===========================================================================

  // Software clears the descriptor area before it enables the ring, so that
  // descriptors of an earlier configuration never show as new. The host's own
  // copy of the configuration is set at once, because the register copy only
  // follows at the next edge.
  task automatic configure_ring(int ring, bit rate = 1'b0);
    int unsigned     data_log2;
    int unsigned     desc_log2;
    longint unsigned data_base;
    longint unsigned desc_base;
    data_log2 = $urandom_range(12, 17);
    desc_log2 = $urandom_range(8, 12);
    data_base = DATA_REGION + (longint'(ring) << 24) + (longint'($urandom_range(0, 3)) << 20);
    desc_base = DESC_REGION + (longint'(ring) << 20) + (longint'($urandom_range(0, 3)) << 16);
    if (rate) begin
      // Areas that the random phase never used
      data_log2 = RATE_DATA_LOG2;
      desc_log2 = RATE_DESC_LOG2;
      data_base = DATA_REGION + (longint'(ring) << 24) + (64'd8 << 20);
      desc_base = DESC_REGION + (longint'(ring) << 20) + (64'd8 << 16);
    end
    host_data_base[ring] <= data_base;
    host_data_size[ring] <= 5'(data_log2);
    host_desc_base_r[ring] <= desc_base;
    host_desc_size[ring] <= 5'(desc_log2);
    host_data_ptr[ring] <= '0;
    host_desc_ptr[ring] <= '0;
    host_irq_count[ring] <= 16'($urandom_range(0, 8));
    host_irq_timer[ring] <= $urandom_range(0, 1) ? 32'd500 : 32'd0;
    for (longint unsigned addr = desc_base; addr < desc_base + (64'd1 << desc_log2); addr++) begin
      memory.delete(addr);
    end
    host_desc_base[ring]      = desc_base;
    host_data_log2[ring]      = data_log2;
    host_desc_log2[ring]      = desc_log2;
    host_data_read[ring]      = 0;
    host_desc_read[ring]      = 0;
    next_desc_pos[ring]       = 0;
    record_end[ring]          = 0;
    held[ring].delete();
    consume_rate[ring]        = $urandom_range(2, 40);
    last_capture_taken[ring]  = 0;
  endtask

  // A drained ring's write pointers stand after its last admitted record
  task automatic check_write_pointers(int ring);
    if (ring_status[ring].desc_write != 32'(next_desc_pos[ring]))
      fail($sformatf("ring %0d: DESC_WRITE %0d after %0d descriptors", ring,
                     ring_status[ring].desc_write, next_desc_pos[ring] / 16));
    if (ring_status[ring].data_write != 32'(record_end[ring]))
      fail($sformatf("ring %0d: DATA_WRITE %0d, last record ends at %0d", ring,
                     ring_status[ring].data_write, record_end[ring]));
  endtask

  // Consume one descriptor of a ring when its phase shows it written
  task automatic consume(int ring);
    longint unsigned desc_size;
    longint unsigned data_size;
    longint unsigned position;
    descriptor_t     descriptor;
    bit              phase;
    desc_size = 64'd1 << host_desc_log2[ring];
    data_size = 64'd1 << host_data_log2[ring];
    position  = host_desc_read[ring] & (desc_size - 1);
    for (int index = 0; index < 16; index++) begin
      descriptor[8*index+:8] = read_byte(host_desc_base[ring] + position + index);
    end
    phase = !host_desc_read[ring][host_desc_log2[ring]];
    if ($isunknown(descriptor) || descriptor.phase != phase) return;
    if (host_desc_read[ring] >= next_desc_pos[ring] || held[ring].size() == 0)
      fail($sformatf("ring %0d: host took a descriptor that was never written", ring));
    begin
      held_t record;
      record = held[ring].pop_front();
      if (record.offset != 64'(descriptor.data_offset)
          || record.length != 32'(descriptor.record_length))
        fail($sformatf("ring %0d: descriptor changed before the host took it", ring));
      if (record.hash != record_hash(ring, record.offset, record.length))
        fail($sformatf("ring %0d: record at %0d overwritten before the host took it", ring,
                       record.offset));
    end
    if (64'(descriptor.data_offset) < (host_data_read[ring] & (data_size - 1))) begin
      host_data_read[ring] = (host_data_read[ring] | (data_size - 1)) + 1;
    end
    host_data_read[ring] = (host_data_read[ring] & ~(data_size - 1))
        + 64'(descriptor.data_offset) + 64'(descriptor.record_length);
    host_desc_read[ring] += 16;
    host_data_ptr[ring] <= 32'(host_data_read[ring]);
    host_desc_ptr[ring] <= 32'(host_desc_read[ring]);
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NR; ring++) begin
        if ($urandom_range(0, 99) < consume_rate[ring]) consume(ring);

        // Disable under traffic, then reconfigure once idle
        if (traffic_on && ring_cfg[ring].enable && $urandom_range(0, 19999) == 0) begin
          host_enable[ring] <= 1'b0;
          draining[ring] = 1'b1;
        end else if (draining[ring] && !ring_cfg[ring].enable && ring_status[ring].idle) begin
          check_write_pointers(ring);
          configure_ring(ring);
          host_enable[ring] <= 1'b1;
          draining[ring] = 1'b0;
          reconfigs++;
        end
      end
      if ((cycle % 5000) == 0) begin
        cfg.block_idle_cycles <= $urandom_range(0, 1) ? 32'd20 : 32'd300;
        capture_rate = ($urandom_range(0, 3) == 0) ? $urandom_range(30, 95) : $urandom_range(1, 6);
      end
    end
  end

  // ===========================================================================
  // Sequence
  // ===========================================================================

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) fail("watchdog: cycle limit reached");
  end

  always @(posedge clk) begin
    if (rst_n && (cycle == disable_cycle)) host_enable[disable_ring] <= 1'b0;
  end

  // Ring disabled and enabled again under a burst: every record of each
  // part is delivered or counted as a drop, and the write pointers stand
  // after the last admitted record
  task automatic check_ring_part(int ring, int unsigned submitted_from, int unsigned counted_from[4],
                                 int unsigned delivered_from, string part);
    int unsigned total;
    total = 0;
    for (int index = 0; index < 4; index++) total += counted[ring][index] - counted_from[index];
    if (total != submitted[ring] - submitted_from)
      fail($sformatf("reconfiguration, %s: %0d records submitted, %0d counted", part,
                     submitted[ring] - submitted_from, total));
    if (counted[ring][0] - counted_from[0] != delivered[ring] - delivered_from)
      fail($sformatf("reconfiguration, %s: %0d admitted, %0d delivered", part,
                     counted[ring][0] - counted_from[0], delivered[ring] - delivered_from));
    check_write_pointers(ring);
    $display("capdma reconfiguration, %s: %0d records, %0d admitted, %0d full, %0d overload, %0d disabled",
             part, submitted[ring] - submitted_from, counted[ring][0] - counted_from[0],
             counted[ring][1] - counted_from[1], counted[ring][2] - counted_from[2],
             counted[ring][3] - counted_from[3]);
  endtask

  task automatic wait_ring_idle(int ring);
    for (int step = 0; step < 50000; step++) begin
      @(posedge clk);
      if (ring_status[ring].idle && (burst_left == 0) && (waiting.size() == 0) && !bvalid) break;
    end
    if (!ring_status[ring].idle) fail($sformatf("ring %0d never reported idle", ring));
  endtask

  task automatic run_reconfig_case(int ring);
    int unsigned submitted_from;
    int unsigned counted_from[4];
    int unsigned delivered_from;
    draining[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    consume_rate[ring] = 100;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);
    submitted_from = submitted[ring];
    counted_from = counted[ring];
    delivered_from = delivered[ring];
    burst_ring = ring;
    burst_left = 80;
    wait (burst_left <= 40);
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    repeat (10) @(posedge clk);
    check_ring_part(ring, submitted_from, counted_from, delivered_from, "disabled under traffic");

    configure_ring(ring, 1'b1);
    consume_rate[ring] = 100;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);
    submitted_from = submitted[ring];
    counted_from = counted[ring];
    delivered_from = delivered[ring];
    burst_left = 60;
    wait (burst_left == 0);
    repeat (2000) @(posedge clk);
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    repeat (10) @(posedge clk);
    check_ring_part(ring, submitted_from, counted_from, delivered_from, "enabled again");
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Exact fill: with the read pointer still, a 4 KB data area takes sixteen
  // 256-byte records back to back and refuses the rest as full
  task automatic run_fill_case(int ring);
    int unsigned counted_from[4];
    int unsigned delivered_from;
    draining[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    host_data_size[ring] <= 5'd12;
    host_desc_size[ring] <= 5'd12;
    host_data_log2[ring] = 12;
    host_desc_log2[ring] = 12;
    for (longint unsigned addr = 0; addr < 4096; addr++) memory.delete(host_desc_base[ring] + addr);
    consume_rate[ring] = 0;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);
    counted_from = counted[ring];
    delivered_from = delivered[ring];
    burst_ring = ring;
    burst_length = 200;
    burst_left = 24;
    wait (burst_left == 0);
    repeat (20) @(posedge clk);
    if ((counted[ring][0] - counted_from[0] != 16) || (counted[ring][1] - counted_from[1] != 8)
        || (counted[ring][2] != counted_from[2]))
      fail($sformatf("exact fill: %0d admitted, %0d full, %0d overload, expected 16, 8 and 0",
                     counted[ring][0] - counted_from[0], counted[ring][1] - counted_from[1],
                     counted[ring][2] - counted_from[2]));
    burst_length = 0;
    consume_rate[ring] = 100;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    repeat (10) @(posedge clk);
    if (delivered[ring] - delivered_from != 16)
      fail($sformatf("exact fill: %0d records delivered", delivered[ring] - delivered_from));
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Disable in the first or second cycle after an enable. The enable must
  // clear IDLE and set the write pointers to 0 whatever follows it, and the
  // ring must then drain, report IDLE and run normally when enabled again.
  task automatic run_quick_disable_case(int ring);
    int unsigned submitted_from;
    int unsigned counted_from[4];
    int unsigned delivered_from;
    draining[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    consume_rate[ring] = 100;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);

    // Records first, so that the configuration before leaves its pointers
    burst_ring = ring;
    burst_length = 0;
    burst_left = 6;
    wait (burst_left == 0);
    repeat (20) @(posedge clk);
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    repeat (10) @(posedge clk);
    if (record_end[ring] == 0) fail("quick disable: no record delivered before the case");
    check_write_pointers(ring);

    for (int unsigned enabled = 1; enabled <= 2; enabled++) begin
      submitted_from = submitted[ring];
      counted_from = counted[ring];
      delivered_from = delivered[ring];
      configure_ring(ring);
      @(posedge clk);
      host_enable[ring] <= 1'b1;
      repeat (enabled) @(posedge clk);
      host_enable[ring] <= 1'b0;
      @(posedge clk);
      if (ring_status[ring].idle)
        fail($sformatf("quick disable: ring %0d IDLE still set after an enable of %0d cycles",
                       ring, enabled));
      wait_ring_idle(ring);
      repeat (10) @(posedge clk);
      check_write_pointers(ring);
      if ((submitted[ring] != submitted_from) || (delivered[ring] != delivered_from))
        fail($sformatf("quick disable: ring %0d records seen with none offered", ring));
      for (int index = 0; index < 4; index++) begin
        if (counted[ring][index] != counted_from[index])
          fail($sformatf("quick disable: ring %0d records counted with none offered", ring));
      end
    end

    configure_ring(ring);
    consume_rate[ring] = 100;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);
    submitted_from = submitted[ring];
    counted_from = counted[ring];
    delivered_from = delivered[ring];
    burst_left = 6;
    wait (burst_left == 0);
    repeat (20) @(posedge clk);
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    repeat (10) @(posedge clk);
    check_ring_part(ring, submitted_from, counted_from, delivered_from,
                    "enabled after quick disables");
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // An event record offered at each distance before a disable, one distance
  // a run. One of them is admitted in the ring's last cycle before its drain.
  // A record written before it waits in the ring's open block, held by the
  // host, and must be neither closed under the late record nor written again.
  task automatic run_drain_edge_case(int ring);
    int unsigned admitted_runs;
    int unsigned refused_runs;
    admitted_runs = 0;
    refused_runs  = 0;
    for (int unsigned gap = 0; gap < DRAIN_EDGE_GAPS; gap++) begin
      int unsigned submitted_from;
      int unsigned counted_from[4];
      int unsigned delivered_from;
      draining[ring] = 1'b0;
      host_enable[ring] <= 1'b0;
      wait_ring_idle(ring);
      configure_ring(ring);
      consume_rate[ring] = 0;
      @(posedge clk);
      host_enable[ring] <= 1'b1;
      repeat (4) @(posedge clk);
      submitted_from = submitted[ring];
      counted_from = counted[ring];
      delivered_from = delivered[ring];

      // First record, written by the idle flush and then held
      event_offer_cycle = cycle + 2;
      for (int step = 0; step < 5000 && delivered[ring] == delivered_from; step++) @(posedge clk);
      if (delivered[ring] != delivered_from + 1)
        fail($sformatf("drain edge: ring %0d first record not delivered", ring));
      repeat (20) @(posedge clk);

      // Second record, with the disable gap cycles after its offer
      event_offer_cycle = cycle + 4;
      disable_ring = ring;
      disable_cycle = cycle + 4 + gap;
      while (cycle <= disable_cycle) @(posedge clk);
      wait_ring_idle(ring);
      repeat (10) @(posedge clk);
      if (submitted[ring] - submitted_from != 2)
        fail($sformatf("drain edge: %0d records offered", submitted[ring] - submitted_from));
      if ((counted[ring][0] - counted_from[0] == 2) && (counted[ring][3] == counted_from[3])) begin
        admitted_runs++;
      end else if ((counted[ring][0] - counted_from[0] == 1)
                   && (counted[ring][3] - counted_from[3] == 1)) begin
        refused_runs++;
      end else begin
        fail($sformatf("drain edge, gap %0d: %0d admitted, %0d disabled of 2 records", gap,
                       counted[ring][0] - counted_from[0], counted[ring][3] - counted_from[3]));
      end
      if (counted[ring][0] - counted_from[0] != delivered[ring] - delivered_from)
        fail($sformatf("drain edge, gap %0d: %0d admitted, %0d delivered", gap,
                       counted[ring][0] - counted_from[0], delivered[ring] - delivered_from));
      check_write_pointers(ring);

      // The host takes both, which checks that neither was overwritten
      consume_rate[ring] = 100;
      for (int step = 0; step < 1000 && held[ring].size() != 0; step++) @(posedge clk);
      if (held[ring].size() != 0)
        fail($sformatf("drain edge: ring %0d records left untaken", ring));
    end
    if (admitted_runs == 0 || refused_runs == 0)
      fail($sformatf("drain edge: late record admitted in %0d runs and refused in %0d",
                     admitted_runs, refused_runs));
    $display("capdma drain edge: ring %0d, late record admitted in %0d runs, refused in %0d", ring,
             admitted_runs, refused_runs);
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Ring interrupt moderation with clears by the host

  // One clear pulse, after which the pending bit must be low
  task automatic clear_irq(int ring);
    irq_clear_request[ring] <= 1'b1;
    @(posedge clk);
    irq_clear_request[ring] <= 1'b0;
    repeat (IRQ_SETTLE_CYCLES) @(posedge clk);
    if (ring_irq[ring]) fail($sformatf("ring %0d interrupt still pending after a clear", ring));
  endtask

  // One short record, waited for until its descriptor write is answered
  task automatic deliver_one(int ring);
    int unsigned target;
    target = answered[ring] + 1;
    burst_ring = ring;
    burst_left = 1;
    for (int step = 0; step < 5000 && answered[ring] < target; step++) @(posedge clk);
    if (answered[ring] != target)
      fail($sformatf("ring %0d: %0d descriptors answered, expected %0d", ring, answered[ring],
                     target));
  endtask

  // Descriptors that must leave the pending bit low
  task automatic deliver_quiet(int ring, int count, string what);
    for (int index = 1; index <= count; index++) begin
      deliver_one(ring);
      repeat (IRQ_SETTLE_CYCLES) @(posedge clk);
      if (ring_irq[ring])
        fail($sformatf("ring %0d interrupt at descriptor %0d, %s", ring, index, what));
    end
  endtask

  // The pending bit must rise within a window of cycles after the last answer
  task automatic expect_irq(int ring, int unsigned earliest, int unsigned latest, string what);
    int unsigned since;
    since = answered_cycle[ring];
    while (!ring_irq[ring] && (cycle - since <= latest)) @(posedge clk);
    if (!ring_irq[ring])
      fail($sformatf("ring %0d interrupt missing %0d cycles after the last answer, %s", ring,
                     latest, what));
    if (cycle - since < earliest)
      fail($sformatf("ring %0d interrupt %0d cycles after the last answer, %s", ring,
                     cycle - since, what));
  endtask

  task automatic run_irq_case(int ring);
    draining[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    consume_rate[ring] = 100;
    host_irq_count[ring] <= 16'd5;
    host_irq_timer[ring] <= 32'd0;
    burst_length = 128;
    irq_directed[ring] = 1'b1;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    clear_irq(ring);

    // Count of five, twice: the clear restarts the count at 0
    for (int round = 0; round < 2; round++) begin
      deliver_quiet(ring, 4, $sformatf("round %0d with IRQ_COUNT 5", round));
      deliver_one(ring);
      expect_irq(ring, 0, IRQ_SETTLE_CYCLES, "fifth descriptor with IRQ_COUNT 5");
      if (round == 0) begin
        deliver_one(ring);
        deliver_one(ring);
        repeat (IRQ_SETTLE_CYCLES) @(posedge clk);
        if (!ring_irq[ring]) fail($sformatf("ring %0d interrupt fell without a clear", ring));
      end
      clear_irq(ring);
    end

    // A clear before the count is reached also restarts it
    deliver_quiet(ring, 3, "before a clear with IRQ_COUNT 5");
    clear_irq(ring);
    deliver_quiet(ring, 4, "after a clear with IRQ_COUNT 5");
    deliver_one(ring);
    expect_irq(ring, 0, IRQ_SETTLE_CYCLES, "fifth descriptor after a clear");
    clear_irq(ring);

    // Timer alone, from the first descriptor after the clear; a clear stops it
    host_irq_count[ring] <= 16'd0;
    host_irq_timer[ring] <= 32'(IRQ_TIMER_CYCLES);
    repeat (2) @(posedge clk);
    deliver_one(ring);
    expect_irq(ring, IRQ_TIMER_CYCLES, IRQ_TIMER_CYCLES + IRQ_SETTLE_CYCLES, "timer alone");
    clear_irq(ring);
    deliver_one(ring);
    repeat (IRQ_TIMER_CYCLES / 2) @(posedge clk);
    clear_irq(ring);
    repeat (2 * IRQ_TIMER_CYCLES) @(posedge clk);
    if (ring_irq[ring]) fail($sformatf("ring %0d timer ran on after a clear", ring));
    deliver_one(ring);
    expect_irq(ring, IRQ_TIMER_CYCLES, IRQ_TIMER_CYCLES + IRQ_SETTLE_CYCLES,
               "timer restarted by a clear");
    clear_irq(ring);

    // Enabling the ring again is no clear, so the count runs on
    host_irq_count[ring] <= 16'd5;
    host_irq_timer[ring] <= 32'd0;
    repeat (2) @(posedge clk);
    deliver_quiet(ring, 3, "before the ring is enabled again");
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    consume_rate[ring] = 100;
    host_irq_count[ring] <= 16'd5;
    host_irq_timer[ring] <= 32'd0;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
    deliver_quiet(ring, 1, "after the ring is enabled again");
    deliver_one(ring);
    expect_irq(ring, 0, IRQ_SETTLE_CYCLES, "fifth descriptor across an enable");
    clear_irq(ring);
    $display("capdma interrupt moderation: ring %0d, count and timer restarted by clears only", ring);

    burst_length = 0;
    irq_directed[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // A descriptor counts when its write is answered, also while a data write
  // issued before it is still unanswered, and a clear covers every
  // descriptor answered before it
  task automatic wait_held_write(int ring);
    bit found;
    found = 1'b0;
    for (int step = 0; step < 5000 && !found; step++) begin
      @(posedge clk);
      foreach (waiting[index]) found |= response_held(waiting[index], ring);
    end
    if (!found) fail($sformatf("ring %0d: no data write held", ring));
  endtask

  task automatic run_irq_order_case(int ring, int other);
    draining[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    consume_rate[ring] = 100;
    consume_rate[other] = 100;
    host_irq_count[ring] <= 16'd1;
    host_irq_timer[ring] <= 32'd0;
    burst_length = 128;
    irq_directed[ring] = 1'b1;
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (4) @(posedge clk);
    clear_irq(ring);

    for (int round = 0; round < 2; round++) begin
      int unsigned target;
      target = answered[ring] + 1;

      // The ring's data write, then one of the other ring, both held
      hold_data[ring]  = 1'b1;
      hold_data[other] = 1'b1;
      burst_ring = ring;
      burst_left = 1;
      wait_held_write(ring);

      // A record that reaches into a second block has a second write. It is
      // flushed within BLOCK_IDLE cycles, so both are held before the other
      // ring's record is offered.
      repeat (ORDER_FLUSH_CYCLES) @(posedge clk);
      burst_ring = other;
      burst_left = 1;
      wait_held_write(other);

      // The ring's data write is answered, and its descriptor after it,
      // while the later write of the other ring is still held
      hold_data[ring] = 1'b0;
      for (int step = 0; step < 5000 && answered[ring] < target; step++) @(posedge clk);
      if (answered[ring] != target)
        fail($sformatf("ring %0d: %0d descriptors answered, expected %0d", ring, answered[ring],
                       target));
      expect_irq(ring, 0, IRQ_SETTLE_CYCLES,
                 $sformatf("IRQ_COUNT 1 with a data write of ring %0d unanswered", other));

      // A clear after the answer, then the held writes are answered. The
      // other ring's record may have a second write still to come, which
      // must not be held in the next round.
      clear_irq(ring);
      hold_data[other] = 1'b0;
      repeat (ORDER_FLUSH_CYCLES) @(posedge clk);
      for (int step = 0; step < 1000 && waiting.size() != 0; step++) @(posedge clk);
      repeat (4 * IRQ_SETTLE_CYCLES) @(posedge clk);
      if (ring_irq[ring])
        fail($sformatf("ring %0d interrupt set after a clear that followed its only answer", ring));
    end
    $display("capdma interrupt order: ring %0d counted at the answer with ring %0d held", ring,
             other);

    burst_length = 0;
    irq_directed[ring] = 1'b0;
    host_enable[ring] <= 1'b0;
    wait_ring_idle(ring);
    configure_ring(ring);
    @(posedge clk);
    host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);
  endtask

  // Throughput: large rings, prompt host, kept 1,500-byte frames at the
  // given wire rate, utilization and delivery over a window after warm-up
  task automatic run_rate_phase(int unsigned gbps, int unsigned rings, bit lossless);
    int unsigned full_before;
    int unsigned overload_before;
    int unsigned drops;
    int unsigned counted_before[NR][4];
    real         utilization;
    real         offered;
    real         delivered_gbps;
    for (int ring = 0; ring < rings; ring++) begin
      draining[ring] = 1'b0;
      host_enable[ring] <= 1'b0;
    end
    @(posedge clk);
    for (int step = 0; step < 50000; step++) begin
      bit idle;
      @(posedge clk);
      idle = 1'b1;
      for (int ring = 0; ring < rings; ring++) idle &= ring_status[ring].idle;
      if (idle) break;
    end
    for (int ring = 0; ring < rings; ring++) begin
      if (!ring_status[ring].idle) fail($sformatf("rate phase: ring %0d not idle", ring));
      draining[ring] = 1'b0;
      configure_ring(ring, 1'b1);
      consume_rate[ring] = 100;
    end
    @(posedge clk);
    for (int ring = 0; ring < rings; ring++) host_enable[ring] <= 1'b1;
    repeat (10) @(posedge clk);

    full_before = 0;
    overload_before = 0;
    counted_before = counted;
    for (int ring = 0; ring < rings; ring++) begin
      full_before += counted[ring][1];
      overload_before += counted[ring][2];
    end
    rate_beats = 0;
    rate_desc_beats = 0;
    rate_cycles = 0;
    rate_offered = 0;
    rate_delivered = 0;
    read_issued = 0;
    read_refused = 0;
    for (int reason = 0; reason < IDLE_REASONS; reason++) idle_count[reason] = 0;
    for (int reason = 0; reason < COPY_REASONS; reason++) copy_count[reason] = 0;
    rate_gbps = gbps;
    rate_rings = rings;
    rate_ring = 0;
    rate_on = 1'b1;
    repeat (RATE_WARMUP_CYCLES) @(posedge clk);
    rate_measure = 1'b1;
    repeat (RATE_MEASURE_CYCLES) @(posedge clk);
    rate_measure = 1'b0;
    rate_on = 1'b0;
    repeat (4 * RATE_WRITE_LATENCY) @(posedge clk);
    drops = 0;
    for (int ring = 0; ring < rings; ring++) begin
      drops += counted[ring][1] + counted[ring][2];
    end
    drops -= full_before + overload_before;

    utilization = 100.0 * real'(rate_beats) / real'(rate_cycles);
    offered = real'(rate_offered) * real'(RATE_WIRE_BYTES * 8) * CLOCK_GHZ / real'(rate_cycles);
    delivered_gbps = real'(rate_delivered) * real'(RATE_FRAME_BYTES * 8) * CLOCK_GHZ
        / real'(rate_cycles);
    $display("capdma rate: %0.1f Gb/s offered into %0d rings, %0d frames in %0d cycles, %0d dropped",
             offered, rings, rate_offered, rate_cycles, drops);
    $display("capdma rate: %0d capture records delivered, %0.1f Gb/s of frame bytes",
             rate_delivered, delivered_gbps);
    $display("capdma cycles: %0d data beats, %0d descriptor beats", rate_beats - rate_desc_beats,
             rate_desc_beats);
    for (int ring = 0; ring < rings; ring++) begin
      $display("capdma rate: ring %0d: %0d admitted, %0d full, %0d overload, %0d disabled", ring,
               counted[ring][0] - counted_before[ring][0], counted[ring][1] - counted_before[ring][1],
               counted[ring][2] - counted_before[ring][2], counted[ring][3] - counted_before[ring][3]);
    end
`ifndef JM_NETLIST
    for (int reason = 0; reason < IDLE_REASONS; reason++) begin
      $display("capdma cycles: no W beat, %s: %0d (%0.1f %%)", IDLE_NAMES[reason],
               idle_count[reason], 100.0 * real'(idle_count[reason]) / real'(rate_cycles));
    end
    for (int reason = 0; reason < COPY_REASONS; reason++) begin
      $display("capdma copy: %s: %0d (%0.1f %%)", COPY_NAMES[reason], copy_count[reason],
               100.0 * real'(copy_count[reason]) / real'(rate_cycles));
    end
`endif
    $display("capdma reads: %0d pair reads issued, %0d refused by the packet buffer", read_issued,
             read_refused);
    if (lossless) begin
      if (drops != 0) fail($sformatf("rate phase at %0d Gb/s: %0d records dropped", gbps, drops));
    end else begin
      $display("TARGET capture_utilization %0.1f %% %s", utilization,
               (utilization >= real'(RATE_TARGET_PERCENT)) ? "met" : "missed");
      $display("TARGET capture_rate %0.1f Gb/s %s", delivered_gbps,
               (delivered_gbps >= real'(RATE_LOSSLESS_GBPS)) ? "met" : "missed");
      if (utilization < real'(RATE_TARGET_PERCENT))
        fail($sformatf("write-data utilization %0.1f %% below %0d %%", utilization,
                       RATE_TARGET_PERCENT));
      if (delivered_gbps < real'(RATE_LOSSLESS_GBPS))
        fail($sformatf("%0.1f Gb/s delivered, below %0d Gb/s", delivered_gbps, RATE_LOSSLESS_GBPS));
    end
  endtask

  initial begin
    process::self().srandom(SEED);
    cfg                   = '0;
    cfg.event_ring        = ring_t'(NR - 1);
    cfg.flow_end_ring     = ring_t'(0);
    cfg.block_idle_cycles = 32'd50;
    ring_irq_clear        = '0;
    capture               = '0;
    event_record          = '0;
    flow_end              = '0;
    bid                   = '0;
    bresp                 = '0;
    read_data             = '0;
    for (int ring = 0; ring < NR; ring++) begin
      configure_ring(ring);
      host_enable[ring] <= 1'b1;
    end
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    traffic_on = 1'b1;
    repeat (TRAFFIC_CYCLES) @(posedge clk);
    traffic_on = 1'b0;

    // Drain: fast consumers, then disable every ring and wait for idle
    for (int ring = 0; ring < NR; ring++) consume_rate[ring] = 100;
    repeat (20000) @(posedge clk);

    run_reconfig_case(NR - 1);
    run_fill_case(NR - 2);
    run_irq_case(0);
    if (NR > 1) run_irq_order_case(0, 1);
    else $display("capdma interrupt order: not run, the case needs two rings");
    run_quick_disable_case((NR > 1) ? 1 : 0);
    run_drain_edge_case(int'(cfg.event_ring));
    if (NR >= RATE_SATURATED_RINGS) begin
      run_rate_phase(RATE_LOSSLESS_GBPS, 1, 1'b1);
      run_rate_phase(RATE_SATURATED_GBPS, RATE_SATURATED_RINGS, 1'b0);
    end else begin
      $display("capdma rate: not run, the phases need %0d rings", RATE_SATURATED_RINGS);
    end
    for (int ring = 0; ring < NR; ring++) host_enable[ring] <= 1'b0;
    for (int ring = 0; ring < NR; ring++) draining[ring] = 1'b0;
    wait (ring_status[0].idle);
    for (int step = 0; step < 50000; step++) begin
      @(posedge clk);
      if (&{ring_status[NR-1].idle, ring_status[0].idle}) begin
        bit all_idle;
        all_idle = 1'b1;
        for (int ring = 0; ring < NR; ring++) all_idle &= ring_status[ring].idle;
        if (all_idle && waiting.size() == 0 && !bvalid) break;
      end
    end
    repeat (50) @(posedge clk);

    // Final accounting
    for (int ring = 0; ring < NR; ring++) begin
      int unsigned total;
      if (!ring_status[ring].idle) fail($sformatf("ring %0d never reported idle", ring));
      total = counted[ring][0] + counted[ring][1] + counted[ring][2] + counted[ring][3];
      if (total != submitted[ring])
        fail($sformatf("ring %0d: %0d records submitted, %0d counted", ring, submitted[ring], total
             ));
      if (counted[ring][0] != delivered[ring])
        fail($sformatf(
             "ring %0d: %0d admitted, %0d delivered", ring, counted[ring][0], delivered[ring]));
    end
    for (int ring = 0; ring < NR; ring++) check_write_pointers(ring);
    if (unknown_counted != unknown_sent)
      fail($sformatf("%0d records for unknown rings, %0d counted", unknown_sent, unknown_counted));
    for (int id = 0; id < IDS; id++) begin
      if (id_busy[id]) fail($sformatf("packet %0d never released", id));
    end
    if (releases != captures_sent) fail("release count mismatch");
    if (errors_seen != errors_injected)
      fail($sformatf("%0d error responses, %0d bus errors", errors_injected, errors_seen));
    begin
      automatic int unsigned full = 0;
      automatic int unsigned overload = 0;
      automatic int unsigned disabled = 0;
      automatic int unsigned irqs = 0;
      for (int ring = 0; ring < NR; ring++) begin
        full += counted[ring][1];
        overload += counted[ring][2];
        disabled += counted[ring][3];
        irqs += irq_seen[ring];
      end
      if (full == 0) fail("ring-full case never reached");
      if (reconfigs == 0) fail("no ring was disabled under traffic");
      if (errors_injected == 0) fail("no error response injected");
      if (irqs == 0) fail("no ring interrupt");
      if (capture_pauses == 0) fail("capture inputs never paused for a pair on one ring");
      if (bank_fields_checked[0] == 0 || bank_fields_checked[1] == 0
          || bank_fields_checked[2] == 0)
        fail($sformatf("bank and program fields checked in %0d captures, %0d events, %0d flow ends",
                       bank_fields_checked[0], bank_fields_checked[1], bank_fields_checked[2]));
      $display("bank and program fields checked in %0d captures, %0d events, %0d flow ends",
               bank_fields_checked[0], bank_fields_checked[1], bank_fields_checked[2]);
      $display(
          "capdma: %0d records delivered, %0d captures, %0d full, %0d overload, %0d disabled, %0d for unknown rings, %0d reconfigurations, %0d error responses, %0d capture pauses",
          delivered_total, captures_sent, full, overload, disabled, unknown_counted, reconfigs,
          errors_injected, capture_pauses);
    end
    $display("PASS");
    $finish;
  end

endmodule
