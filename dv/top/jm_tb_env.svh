// =============================================================================
// jm_tb_env.svh : testbench environment and common test steps
// =============================================================================

localparam longint unsigned TABLE_BASE = 64'h0000_0010_0000_0000;
localparam longint unsigned HOST_DATA_BASE = 64'h0000_0020_0000_0000;
localparam longint unsigned HOST_DESC_BASE = 64'h0000_0030_0000_0000;
localparam longint unsigned HOST_RING_STRIDE = 64'h0000_0000_1000_0000;

// Packet buffer and packet IDs at full size
localparam int BUFFER_CELLS      = 8192;
localparam int BUFFER_CELL_BYTES = 256;
localparam int PORT_PACKET_IDS   = 512;

// Expected range of one counter
typedef struct {
  string           name;
  logic [15:0]     address;
  longint unsigned low;
  longint unsigned high;
} jm_counter_range_t;

class jm_env;
  virtual jm_axis_if axis[4];
  virtual jm_ctrl_if ctrl;

  jm_model           model;
  jm_scoreboard      scoreboard;
  jm_mac             macs[4];
  jm_flow_memory     memory;
  jm_host_memory     host;
  jm_csr_driver      csr;
  jm_rings           rings;

  // Block state as software set it
  bit                enabled;
  bit                in_reset;
  time_t             block_time = 64'd1_000_000;
  logic [31:0]       irq_enable = '0;
  int unsigned       table_log2 = 16;
  string             out_dir = ".";
  string             test_name;

  // Ingress view per port
  int                next_seq[4];
  bit                resync[4];
  bytes_t            partial[4];
  time_t             partial_time[4];
  longint unsigned   expected_port[4][8];
  int unsigned       tready_low[4];
  time               release_time;
  time               first_transfer_time[4];
  jm_packet          accepted[$];
  longint unsigned   accept_cycle[time_t];
  time_t             next_mac_time = 64'd1000;
  jm_tx_frame        sent_by_time[time_t];

  // Watchdog
  longint unsigned   cycle;
  longint unsigned   max_cycles = 400_000;
  longint unsigned   last_progress;
  int unsigned       stall_limit = 60_000;
  longint unsigned   least_cycles;

  // Packet buffer cells and packet IDs while the block releases nothing. The
  // specification gives no figure for a nearly exhausted buffer or ID pool,
  // so frames within these margins of a limit are settled from the counters.
  bit                pool_held;
  int                cells_free;
  int                ids_free[4];
  int                pool_id_margin = 8;
  int                pool_cell_margin = 32;
  jm_rx_frame        undecided[$];
  bit                undecided_cells[$];
  bit                undecided_ids[$];

  // Counter groups compared at the end
  longint unsigned   config_rejected;
  longint unsigned   reset_cycle;
  bit                check_slice_counters;
  longint unsigned   missing[16];
  bit                check_ring_counters = 1;

  function new(virtual jm_axis_if axis[4], virtual jm_axi_if #(8) memory_if, virtual jm_axi_if #(8) host_if,
               virtual jm_axil_if csr_if, virtual jm_ctrl_if ctrl);
    this.axis = axis;
    this.ctrl = ctrl;
    model = new();
    scoreboard = new(model);
    for (int p = 0; p < 4; p++) begin
      macs[p] = new(axis[p], p);
      void'($value$plusargs("MIN_GAP=%d", macs[p].min_gap));
    end
    memory = new(memory_if);
    host = new(host_if);

    // Bus timing knobs for runs with other seeds; a test may set its own
    void'($value$plusargs("MEM_JITTER=%d", memory.jitter));
    if ($value$plusargs("MEM_READY=%d", memory.ar_ready_percent)) begin
      memory.aw_ready_percent = memory.ar_ready_percent;
      memory.w_ready_percent = memory.ar_ready_percent;
    end
    if ($value$plusargs("HOST_READY=%d", host.aw_ready_percent)) host.w_ready_percent = host.aw_ready_percent;

    // Slower buses need a later watchdog than the test's own
    void'($value$plusargs("MAX_CYCLES=%d", least_cycles));
    csr = new(csr_if);
    rings = new(host, csr, scoreboard);
    foreach (resync[p]) resync[p] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Processes
  // ---------------------------------------------------------------------------

  task start();
    csr.reset_outputs();
    fork
      macs[0].run();
      macs[1].run();
      macs[2].run();
      macs[3].run();
      memory.run();
      host.run();
      rings.run();
      monitor_ingress();
      monitor_interrupts();
      watchdog();
    join_none
  endtask

  function void report_model_problems();
    while (model.problems.size() > 0) jm_report::error({"model: ", model.problems.pop_front()});
  endfunction

  task watchdog();
    forever begin
      @(ctrl.monitor);
      cycle++;
      jm_report::cycle = cycle;
      report_model_problems();
      if (cycle >= max_cycles && cycle >= least_cycles) begin
        jm_report::error($sformatf("watchdog: test ran past %0d cycles", max_cycles));
        finish_now();
      end
    end
  endtask

  // Edges of the ring interrupts, by the clock edge that first sees them
  time               irq_rise[16][$];
  time               irq_fall[16][$];

  task monitor_interrupts();
    logic [15:0] previous = '0;
    forever begin
      @(ctrl.monitor);
      for (int r = 0; r < 16; r++) begin
        if (ctrl.monitor.irq_ring[r] === 1'b1 && previous[r] !== 1'b1) irq_rise[r].push_back($time);
        if (ctrl.monitor.irq_ring[r] !== 1'b1 && previous[r] === 1'b1) irq_fall[r].push_back($time);
      end
      previous = ctrl.monitor.irq_ring;
    end
  endtask

  // Frame ends of one cycle are taken in port order, which is arrival order
  task monitor_ingress();
    forever begin
      @(axis[0].monitor);
      if (!ctrl.monitor.rst_n) begin
        for (int p = 0; p < 4; p++) begin
          if (axis[p].monitor.tready) jm_report::error($sformatf("port %0d: tready high during reset", p));
          partial[p].delete();
          resync[p] = 1;
        end
        continue;
      end
      for (int p = 0; p < 4; p++) begin
        jm_rx_frame frame;
        if (axis[p].monitor.tvalid && !axis[p].monitor.tready) begin
          tready_low[p]++;
          if (tready_low[p] == 64 && !in_reset)
            jm_report::error($sformatf("port %0d: tready low for 64 cycles outside reset", p));
        end else begin
          tready_low[p] = 0;
        end
        if (!(axis[p].monitor.tvalid && axis[p].monitor.tready)) continue;
        if (first_transfer_time[p] == 0) first_transfer_time[p] = $time;
        if (partial[p].size() == 0) partial_time[p] = axis[p].monitor.tuser[63:0];
        for (int k = 0; k < BEAT_BYTES; k++) if (axis[p].monitor.tkeep[k]) partial[p].push_back(axis[p].monitor.tdata[8*k+:8]);
        if (!axis[p].monitor.tlast) continue;
        frame = new();
        frame.data = partial[p];
        frame.port = p;
        frame.mac_time = partial_time[p];
        frame.fcs_error = axis[p].monitor.tuser[64];
        frame.cycle = cycle;
        partial[p].delete();
        frame_end(frame);
      end
    end
  endtask

  // Ingress drop rules, then the model
  function void frame_end(jm_rx_frame frame);
    int p = frame.port;
    last_progress = cycle;
    if (resync[p]) begin
      resync[p] = 0;
      expected_port[p][PORT_RESYNC]++;
      jm_report::debug($sformatf("port %0d: frame at %0d dropped for resynchronization", p, frame.mac_time));
      return;
    end
    if (!enabled) begin
      expected_port[p][PORT_DISABLED]++;
      return;
    end
    if (frame.data.size() > 9600) begin
      expected_port[p][PORT_GIANT]++;
      return;
    end
    if (frame.data.size() < 60) begin
      expected_port[p][PORT_RUNT]++;
      return;
    end
    if (frame.fcs_error) begin
      expected_port[p][PORT_BAD_FCS]++;
      return;
    end
    if (pool_held && !pool_admit(frame)) return;
    accept_frame(frame);
  endfunction

  function void accept_frame(jm_rx_frame frame);
    int       p = frame.port;
    jm_packet packet;
    expected_port[p][PORT_ACCEPTED]++;
    accept_cycle[frame.mac_time] = frame.cycle;
    packet = new();
    packet.data = frame.data;
    packet.port = p;
    packet.seq = next_seq[p]++;
    packet.mac_time = frame.mac_time;
    packet.arrival_time = block_time;
    packet.parsed = parse_frame(packet.data);
    jm_report::debug($sformatf("port %0d seq %0d accepted, %0d bytes, bucket %0d", p, packet.seq, packet.data.size(),
                               model.table_model.bucket_of(packet.parsed.key)));
    accepted.push_back(packet);
    void'(model.process(packet));
    report_model_problems();
  endfunction

  // ---------------------------------------------------------------------------
  // Cells and packet IDs of a held block
  // ---------------------------------------------------------------------------

  static function int cells_of(int length);
    return (length + BUFFER_CELL_BYTES - 1) / BUFFER_CELL_BYTES;
  endfunction

  // Starts the count from an empty block. Nothing may be released until
  // pool_release, so every accepted frame keeps its cells and its ID.
  function void pool_hold();
    pool_held = 1;
    cells_free = BUFFER_CELLS;
    foreach (ids_free[p]) ids_free[p] = PORT_PACKET_IDS;
    undecided.delete();
    undecided_cells.delete();
    undecided_ids.delete();
  endfunction

  function void pool_release();
    pool_held = 0;
    if (undecided.size() != 0) jm_report::error($sformatf("%0d frames near a limit never settled", undecided.size()));
  endfunction

  // A frame that cannot have its cells is no_cell, one without an ID left is
  // no_id, and one that fits with a margin is accepted. Cells of frames still
  // arriving on other ports count as taken. Near a limit the specification
  // leaves the outcome to the block's occupancy, so the frame is set aside
  // for settle_frame.
  function bit pool_admit(jm_rx_frame frame);
    int p = frame.port;
    int need = cells_of(frame.data.size());
    int arriving = 0;
    bit near_cells;
    bit near_ids;
    for (int q = 0; q < 4; q++) if (q != p && partial[q].size() > 0) arriving += cells_of(partial[q].size()) + 1;
    if (need > cells_free) begin
      expected_port[p][PORT_NO_CELL]++;
      return 0;
    end
    near_cells = need + arriving + pool_cell_margin > cells_free;
    near_ids = ids_free[p] > 0 && ids_free[p] <= pool_id_margin;
    if (near_cells || near_ids) begin
      undecided.push_back(frame);
      undecided_cells.push_back(near_cells);
      undecided_ids.push_back(ids_free[p] <= pool_id_margin);
      return 0;
    end
    if (ids_free[p] == 0) begin
      expected_port[p][PORT_NO_ID]++;
      return 0;
    end
    cells_free -= need;
    ids_free[p]--;
    return 1;
  endfunction

  // The one frame set aside, from the counters of its port: exactly one of
  // accepted, no_cell and no_id must have moved, and only to a class that
  // its limit allows
  task settle_frame();
    jm_rx_frame      frame;
    bit              near_cells;
    bit              near_ids;
    logic [31:0]     value;
    longint unsigned moved[3];
    port_counter_e   which[3] = '{PORT_ACCEPTED, PORT_NO_CELL, PORT_NO_ID};
    int              p;
    if (undecided.size() == 0) return;
    if (undecided.size() > 1) jm_report::error($sformatf("%0d frames near a limit at once", undecided.size()));
    frame = undecided.pop_front();
    near_cells = undecided_cells.pop_front();
    near_ids = undecided_ids.pop_front();
    p = frame.port;
    repeat (16) @(ctrl.monitor);
    foreach (which[i]) begin
      csr.read_ok(CSR_COUNTER_BASE + 16'(32 * p + 4 * which[i]), value);
      moved[i] = value - 32'(expected_port[p][which[i]]);
    end
    if (moved[0] + moved[1] + moved[2] != 1 || moved[0] > 1 || moved[1] > 1 || moved[2] > 1) begin
      jm_report::error($sformatf("port %0d: frame at %0d near a limit moved accepted by %0d, no_cell by %0d, no_id by %0d",
                                 p, frame.mac_time, moved[0], moved[1], moved[2]));
      return;
    end
    if (moved[0] == 1) begin
      jm_report::info($sformatf("port %0d: frame at %0d accepted with %0d cells and %0d IDs free before it", p,
                                frame.mac_time, cells_free, ids_free[p]));
      cells_free -= cells_of(frame.data.size());
      ids_free[p]--;
      accept_frame(frame);
      return;
    end
    if (moved[1] == 1) begin
      jm_report::info($sformatf("port %0d: frame at %0d dropped as no_cell with %0d cells free before it", p,
                                frame.mac_time, cells_free));
      if (!near_cells) jm_report::error($sformatf("port %0d: frame at %0d of %0d cells dropped as no_cell with %0d free",
                                                  p, frame.mac_time, cells_of(frame.data.size()), cells_free));
      expected_port[p][PORT_NO_CELL]++;
      return;
    end
    jm_report::info($sformatf("port %0d: frame at %0d dropped as no_id with %0d IDs free before it", p,
                              frame.mac_time, ids_free[p]));
    if (!near_ids) jm_report::error($sformatf("port %0d: frame at %0d dropped as no_id with %0d IDs free", p,
                                              frame.mac_time, ids_free[p]));
    expected_port[p][PORT_NO_ID]++;
  endtask

  // ---------------------------------------------------------------------------
  // Reset and block set-up
  // ---------------------------------------------------------------------------

  // Holds reset for the given cycles; MACs keep running
  // Holds reset for the given cycles; MACs keep running. The AXI peers are
  // reset with the block unless the block is reset alone.
  task apply_reset(int cycles = 16, bit peers = 1);
    in_reset = 1;
    memory.in_reset = peers;
    host.in_reset = peers;
    ctrl.rst_n <= 1'b0;
    reset_faults = 0;
    repeat (cycles) begin
      @(ctrl.monitor);
      check_outputs_in_reset();
    end
    ctrl.rst_n <= 1'b1;
    release_time = $time;
    foreach (first_transfer_time[p]) first_transfer_time[p] = 0;
    memory.in_reset = 0;
    host.in_reset = 0;
    after_reset();
  endtask

  // Every request and ready output is low while reset is asserted; each
  // group is reported once a reset
  bit [3:0] reset_faults;

  local function void reset_fault(int group, string message);
    if (reset_faults[group]) return;
    reset_faults[group] = 1'b1;
    jm_report::error(message);
  endfunction

  function void check_outputs_in_reset();
    if (memory.vif.slave.arvalid !== 1'b0 || memory.vif.slave.awvalid !== 1'b0 || memory.vif.slave.wvalid !== 1'b0 ||
        memory.vif.slave.bready !== 1'b0 || memory.vif.slave.rready !== 1'b0)
      reset_fault(0, $sformatf("flow memory port active during reset: arvalid %b awvalid %b wvalid %b bready %b rready %b",
                               memory.vif.slave.arvalid, memory.vif.slave.awvalid, memory.vif.slave.wvalid,
                               memory.vif.slave.bready, memory.vif.slave.rready));
    if (host.vif.slave.awvalid !== 1'b0 || host.vif.slave.wvalid !== 1'b0 || host.vif.slave.bready !== 1'b0)
      reset_fault(1, $sformatf("host port active during reset: awvalid %b wvalid %b bready %b", host.vif.slave.awvalid,
                               host.vif.slave.wvalid, host.vif.slave.bready));
    if (csr.vif.master.awready !== 1'b0 || csr.vif.master.wready !== 1'b0 || csr.vif.master.arready !== 1'b0 ||
        csr.vif.master.bvalid !== 1'b0 || csr.vif.master.rvalid !== 1'b0)
      reset_fault(2, "register port ready or responding during reset");
    if (ctrl.monitor.irq_ring !== '0 || ctrl.monitor.irq_block !== 1'b0)
      reset_fault(3, "interrupt high during reset");
  endfunction

  // Forgets everything the block held
  function void after_reset();
    enabled = 0;
    foreach (next_seq[p]) next_seq[p] = 0;
    foreach (expected_port[p, c]) expected_port[p][c] = 0;
    for (int r = 0; r < 16; r++) begin
      model.expected[r].delete();
      model.ring_enabled[r] = 0;
      rings.rings[r].enabled = 0;
    end
    model.counts = new();
    model.cache_emptied();
    memory.failed_reads.delete();
    memory.failed_writes.delete();
    host.failed_writes.delete();
    config_rejected = 0;
    reset_cycle = cycle;
    model.table_model.clear();
    model.reset_banks();
    model.cfg.event_ring = 0;
    model.cfg.flow_end_ring = 0;
    host.regions.delete();
  endfunction

  // Waits out the reset synchronizer
  task wait_reset_done();
    while (!ctrl.monitor.rst_n) @(ctrl.monitor);
    repeat (2) @(ctrl.monitor);
    in_reset = 0;
  endtask

  task set_time(time_t value);
    csr.write_ok(CSR_TIME_INCREMENT, 32'h0);
    csr.write_ok(CSR_TIME_LO, value[31:0]);
    csr.write_ok(CSR_TIME_HI, value[63:32]);
    block_time = value;
  endtask

  // Advances frozen block time while no frame is in flight
  task advance_time(time_t amount);
    set_time(block_time + amount);
  endtask

  task table_clear(int unsigned log2 = 16, bit check_memory = 1);
    bit          done;
    logic [31:0] status;
    table_log2 = log2;
    model.table_model.size_log2 = log2;
    model.table_model.clear();
    model.cache_emptied();
    memory.regions.delete();
    memory.regions.push_back('{base: TABLE_BASE, size: (64'd1 << log2) * 128, name: "flow table"});
    csr.write64(CSR_TABLE_BASE_LO, TABLE_BASE);
    csr.write_ok(CSR_TABLE_SIZE, log2);
    csr.write_ok(CSR_COMMAND, 32'h1);
    jm_report::info($sformatf("table clear of %0d records", 1 << log2));
    csr.wait_for(CSR_STATUS, 32'h1 << STATUS_CLEAR_DONE, 32'h1 << STATUS_CLEAR_DONE, 20000, "table clear", done);
    if (!done) return;
    jm_report::info($sformatf("table clear done, %0d memory writes", memory.write_bursts));
    csr.read_ok(CSR_IRQ_STATUS, status);
    jm_report::check(status[0], $sformatf("IRQ_STATUS %08h after a table clear", status));
    jm_report::check(ctrl.monitor.irq_block == (irq_enable[0] && status[0]),
                     $sformatf("irq_block %0d with IRQ_STATUS %08h and IRQ_ENABLE %08h", ctrl.monitor.irq_block, status,
                               irq_enable));
    csr.write_ok(CSR_IRQ_STATUS, status);
    repeat (4) @(ctrl.monitor);
    jm_report::check(!ctrl.monitor.irq_block, "irq_block still high after IRQ_STATUS was cleared");
    if (!check_memory) return;
    for (longint unsigned beat = TABLE_BASE >> 6; beat < (TABLE_BASE + (64'd1 << log2) * 128) >> 6; beat++) begin
      if (!memory.store.exists(beat) || memory.store[beat] != '0) begin
        jm_report::error($sformatf("table clear left memory at %h nonzero", beat << 6));
        break;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Program banks
  // ---------------------------------------------------------------------------

  // Bank -1 is the bank the model holds active
  function int bank_or_active(int bank);
    return (bank < 0) ? int'(model.active_bank()) : bank;
  endfunction

  task stage_entry(int index, tcam_entry_t entry, action_t action, int bank = -1);
    csr.write_ok(CSR_ENTRY_INDEX, (32'(bank_or_active(bank)) << ENTRY_INDEX_BANK) | 32'(index));
    csr.write_ok(CSR_ENTRY_VALUE + 0, entry.value[31:0]);
    csr.write_ok(CSR_ENTRY_VALUE + 4, entry.value[63:32]);
    csr.write_ok(CSR_ENTRY_VALUE + 8, entry.value[95:64]);
    csr.write_ok(CSR_ENTRY_VALUE + 12, 32'(entry.value[111:96]));
    csr.write_ok(CSR_ENTRY_MASK + 0, entry.mask[31:0]);
    csr.write_ok(CSR_ENTRY_MASK + 4, entry.mask[63:32]);
    csr.write_ok(CSR_ENTRY_MASK + 8, entry.mask[95:64]);
    csr.write_ok(CSR_ENTRY_MASK + 12, 32'(entry.mask[111:96]));
    csr.write_ok(CSR_ENTRY_ACTION + 0, action[31:0]);
    csr.write_ok(CSR_ENTRY_ACTION + 4, action[63:32]);
    csr.write_ok(CSR_ENTRY_ACTION + 8, action[95:64]);
  endtask

  task wait_entry_idle();
    bit done;
    csr.wait_for(CSR_STATUS, 32'h1 << STATUS_ENTRY_BUSY, 32'h0, 1000, "entry update", done);
  endtask

  // Register writes only; the model follows through load_program or the test
  task write_entry(int index, tcam_entry_t entry, action_t action, bit valid = 1, int bank = -1);
    stage_entry(index, entry, action, bank);
    csr.write_ok(CSR_ENTRY_COMMAND, valid ? 32'h1 : 32'h2);
    wait_entry_idle();
  endtask

  task invalidate_entry(int index, int bank = -1);
    csr.write_ok(CSR_ENTRY_INDEX, (32'(bank_or_active(bank)) << ENTRY_INDEX_BANK) | 32'(index));
    csr.write_ok(CSR_ENTRY_COMMAND, 32'h2);
    wait_entry_idle();
  endtask

  task write_class(int index, class_start_t start, int bank = -1);
    int b = bank_or_active(bank);
    csr.write_ok(class_register(b, index), {8'h0, start.entry.channel, start.entry.state});
    csr.write_ok(class_register(b, index, 1), {8'h0, start.new_flow.channel, start.new_flow.state});
  endtask

  // PROGRAM and SEARCH_BUDGET of a bank, model included
  task write_program_settings(int bank, program_t number, bit default_keep, logic [15:0] budget);
    jm_program prog;
    csr.write_ok(bank_register(bank, BANK_PROGRAM), program_word(number, default_keep));
    csr.write_ok(bank_register(bank, BANK_SEARCH_BUDGET), 32'(budget));
    prog = model.bank_for_write(bank);
    prog.number = number;
    prog.default_keep = default_keep;
    prog.budget = budget;
  endtask

  task set_budget(int bank, logic [15:0] budget);
    jm_program prog;
    csr.write_ok(bank_register(bank, BANK_SEARCH_BUDGET), 32'(budget));
    prog = model.bank_for_write(bank);
    prog.budget = budget;
  endtask

  // Loads a program into a bank through the registers and hands it to the
  // model. Entries the bank held that the program does not use are
  // invalidated first.
  task load_program(jm_program prog, int bank = -1);
    int        b = bank_or_active(bank);
    jm_program held = model.banks[b];
    for (int i = 0; i < 512; i++) if (held.valid[i] && !prog.valid[i]) invalidate_entry(i, b);
    for (int c = 0; c < 16; c++) write_class(c, prog.classes[c], b);
    for (int i = 0; i < 512; i++) if (prog.valid[i]) write_entry(i, prog.entry[i], prog.action[i], 1, b);
    csr.write_ok(bank_register(b, BANK_PROGRAM), program_word(prog.number, prog.default_keep));
    csr.write_ok(bank_register(b, BANK_SEARCH_BUDGET), 32'(prog.budget));
    model.set_bank_program(b, prog);
  endtask

  task load_program_file(string path, output jm_program prog, input int bank = -1);
    string error;
    prog = new();
    if (!prog.load(path, error)) begin
      jm_report::error(error);
      return;
    end
    load_program(prog, bank);
  endtask

  // ---------------------------------------------------------------------------
  // Swaps
  // ---------------------------------------------------------------------------

  // Register view of a swap, STATUS and IRQ_STATUS as software reads them
  logic [31:0]       last_status;
  longint unsigned   swaps_accepted;
  longint unsigned   swap_done_cycles[$];

  // COMMAND write with SWAP; accept says whether the model expects it taken.
  // The bank of every packet in flight is then open, so the model must
  // take banks from records.
  task write_swap(bit accept = 1, logic [31:0] other_bits = '0, logic [1:0] response_expected = 2'b00);
    logic [1:0] response;
    if (!model.lazy) jm_report::error("a swap under a model that fixes each packet's bank at acceptance");
    if (accept) begin
      model.swap_written();
      swaps_accepted++;
    end
    csr.write(CSR_COMMAND, other_bits | (32'h1 << COMMAND_SWAP), response);
    jm_report::check(response == response_expected,
                     $sformatf("COMMAND %08h with SWAP: response %0d, expected %0d", other_bits | (32'h1 << COMMAND_SWAP),
                               response, response_expected));
  endtask

  task read_status(output logic [31:0] status);
    csr.read_ok(CSR_STATUS, status);
    last_status = status;
  endtask

  // Polls for SWAP_DONE of the last accepted swap and checks the status
  // and interrupt bits around it
  task wait_swap_done(int unsigned limit = 5000, output bit done);
    logic [31:0] status;
    logic [31:0] irq;
    done = 0;
    for (int unsigned n = 0; n < limit; n++) begin
      read_status(status);
      if (status[STATUS_SWAP_DONE]) begin
        done = 1;
        break;
      end
      jm_report::check(status[STATUS_SWAP_PENDING], $sformatf("STATUS %08h: neither SWAP_PENDING nor SWAP_DONE after a swap",
                                                              status));
      repeat (10) @(ctrl.monitor);
    end
    if (!done) begin
      jm_report::error($sformatf("SWAP_DONE not set in %0d polls, STATUS %08h", limit, status));
      return;
    end
    model.swap_done_seen();
    swap_done_cycles.push_back(cycle);
    jm_report::check(!status[STATUS_SWAP_PENDING] && status[STATUS_ACTIVE_BANK] == model.active_bank(),
                     $sformatf("STATUS %08h with SWAP_DONE, expected bank %0d active and no swap pending", status,
                               model.active_bank()));
    csr.read_ok(CSR_IRQ_STATUS, irq);
    jm_report::check(irq[IRQ_SWAP_DONE], $sformatf("IRQ_STATUS %08h without SWAP_DONE after STATUS showed it", irq));
    csr.write_ok(CSR_IRQ_STATUS, 32'h1 << IRQ_SWAP_DONE);
  endtask

  // A swap that must be taken, and its completion
  task swap_banks(int unsigned limit = 5000);
    bit done;
    write_swap(1);
    wait_swap_done(limit, done);
  endtask

  // IRQ_STATUS bits expected set and clear, then cleared by software
  task check_irq(logic [31:0] set_bits, logic [31:0] clear_bits, string what);
    logic [31:0] irq;
    csr.read_ok(CSR_IRQ_STATUS, irq);
    jm_report::check((irq & set_bits) == set_bits && (irq & clear_bits) == 0,
                     $sformatf("%s: IRQ_STATUS %08h, expected bits %08h set and %08h clear", what, irq, set_bits,
                               clear_bits));
    csr.write_ok(CSR_IRQ_STATUS, irq & (set_bits | clear_bits));
  endtask

  task set_global(int index, reg_t value);
    csr.write_ok(CSR_GLOBAL_BASE + 16'(4 * (index - 4)), value);
    model.cfg.globals[index] = value;
  endtask

  task configure_ring(int r, int data_log2 = 16, int desc_log2 = 12, int irq_count = 0, int irq_timer = 0);
    longint unsigned data_base = HOST_DATA_BASE + HOST_RING_STRIDE * r;
    longint unsigned desc_base = HOST_DESC_BASE + HOST_RING_STRIDE * r;
    rings.start(r, data_base, data_log2, desc_base, desc_log2);
    host.regions.push_back('{base: data_base, size: 64'd1 << data_log2, name: $sformatf("ring %0d data", r)});
    host.regions.push_back('{base: desc_base, size: 64'd1 << desc_log2, name: $sformatf("ring %0d descriptors", r)});
    csr.write64(ring_register(r, RING_DATA_BASE_LO), data_base);
    csr.write_ok(ring_register(r, RING_DATA_SIZE), data_log2);
    csr.write64(ring_register(r, RING_DESC_BASE_LO), desc_base);
    csr.write_ok(ring_register(r, RING_DESC_SIZE), desc_log2);
    csr.write_ok(ring_register(r, RING_DATA_READ), 0);
    csr.write_ok(ring_register(r, RING_DESC_READ), 0);
    csr.write_ok(ring_register(r, RING_IRQ_COUNT), irq_count);
    csr.write_ok(ring_register(r, RING_IRQ_TIMER), irq_timer);
    csr.write_ok(ring_register(r, RING_CTRL), 32'h1);
    rings.rings[r].enabled = 1;
    model.ring_enabled[r] = 1;
  endtask

  // The default verdict and the budget are those of the active bank
  task configure_block(bit default_keep, int budget = 0, logic [47:0] timeout = 48'd1_000_000_000,
                       int event_ring = 0, int flow_end_ring = 0, int block_idle = 64);
    int active = model.active_bank();
    write_program_settings(active, model.banks[active].number, default_keep, 16'(budget));
    csr.write_ok(CSR_TIMEOUT_LO, timeout[31:0]);
    csr.write_ok(CSR_TIMEOUT_HI, 32'(timeout[47:32]));
    csr.write_ok(CSR_RING_SELECT, {20'h0, 4'(flow_end_ring), 4'h0, 4'(event_ring)});
    csr.write_ok(CSR_BLOCK_IDLE, block_idle);
    model.cfg.default_timeout = timeout;
    model.cfg.event_ring = event_ring;
    model.cfg.flow_end_ring = flow_end_ring;
    csr.write_ok(CSR_CTRL, 32'h0);
  endtask

  // Ports resynchronize on every enable, so they must be idle around it
  task set_enable(bit value);
    logic [31:0] ctrl_value;
    csr.read_ok(CSR_CTRL, ctrl_value);
    ctrl_value[0] = value;
    csr.write_ok(CSR_CTRL, ctrl_value);
    if (value && !enabled) foreach (resync[p]) resync[p] = 1;
    enabled = value;
    repeat (8) @(ctrl.monitor);
  endtask

  // One sacrificial frame per port absorbs the resynchronization drop
  task resync_ports();
    for (int p = 0; p < 4; p++) if (resync[p]) begin
      bytes_t filler;
      for (int k = 0; k < 60; k++) filler.push_back(8'hEE);
      void'(send(p, filler, -1, 1));
    end
    wait_ports_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  // Queues one frame; the FCS is appended here
  function jm_tx_frame send(int port, bytes_t data, int source = -1, int gap = 0, bit fcs_error = 0,
                            bit add_fcs = 1);
    jm_tx_frame frame = new();
    frame.data = data;
    if (add_fcs) begin
      while (frame.data.size() < 60) frame.data.push_back(8'h00);
      append_fcs(frame.data);
    end
    if (fcs_error) begin
      int last;
      last = frame.data.size() - 1;
      frame.data[last] = frame.data[last] ^ 8'hFF;
    end
    frame.fcs_error = fcs_error;
    frame.mac_time = next_mac_time;
    next_mac_time += 100;
    frame.gap = gap;
    frame.source = source;
    if (source >= 0) rings.source_of[frame.mac_time] = source;
    sent_by_time[frame.mac_time] = frame;
    macs[port].queue.push_back(frame);
    return frame;
  endfunction

  function bit read_pcap(string name, ref jm_pcap_frame frames[$]);
    return jm_pcap::read({"dv/tests/cases/", name}, frames);
  endfunction

  task wait_ports_idle();
    while (!(macs[0].idle() && macs[1].idle() && macs[2].idle() && macs[3].idle())) @(ctrl.monitor);
    repeat (4) @(ctrl.monitor);
  endtask

  // Waits until every expected record has arrived or nothing moves
  // Polls the engine counters until every packet the model ran has finished
  task wait_finished_for(int unsigned quiet_cycles, output bit all_finished);
    longint unsigned previous = 0;
    longint unsigned quiet_since = cycle;
    all_finished = 0;
    forever begin
      longint unsigned finished = 0;
      logic [31:0]     value;
      for (int e = 0; e < 4; e++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'h80 + 16'(32 * e), value);
        finished += value;
      end
      if (finished == model.counts.engine[ENGINE_FINISHED]) begin
        all_finished = 1;
        break;
      end
      if (finished != previous) begin
        previous = finished;
        quiet_since = cycle;
      end
      if (cycle - quiet_since > quiet_cycles) break;
      repeat (200) @(ctrl.monitor);
    end
  endtask

  // With every packet ended, the model resolves the banks of packets whose
  // epoch is certain at once, and of those without a record once nothing
  // more arrives
  task wait_finished();
    bit all_finished;
    wait_finished_for(20000, all_finished);
  endtask

  task wait_drained(int unsigned quiet_cycles = 20000);
    longint unsigned last_seen;
    longint unsigned quiet_since;
    bit              all_finished;
    wait_ports_idle();
    wait_finished_for(20000, all_finished);
    if (all_finished) model.settle(1);
    scoreboard.check_replays();
    last_seen = rings.records_seen;
    quiet_since = cycle;
    while (scoreboard.outstanding() > 0 || cycle - quiet_since < 200) begin
      @(ctrl.monitor);
      if (rings.records_seen != last_seen) begin
        last_seen = rings.records_seen;
        quiet_since = cycle;
      end
      if (cycle - quiet_since > quiet_cycles) break;
    end
    while (!memory.quiet() || !host.quiet()) @(ctrl.monitor);
    repeat (2 * rings.poll_interval + 50) @(ctrl.monitor);
    if (all_finished) model.settle(2);
    scoreboard.check_replays();
    report_model_problems();
  endtask

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  static function string counter_name(string group, int index);
    string port_names[8] = '{"accepted", "runt", "giant", "bad_fcs", "no_cell", "no_id", "disabled", "resync"};
    string engine_names[8] = '{"finished", "kept", "dropped", "default_verdict", "no_match", "budget", "stack_error",
                               "event_record"};
    string slice_names[8] = '{"hit", "miss", "insert_fail", "flow_end", "expired", "fill_error", "writeback_error",
                              "stall"};
    string ring_names[4] = '{"record", "ring_full", "overload", "disabled"};
    case (group)
      "port": return port_names[index];
      "engine": return engine_names[index];
      "slice": return slice_names[index];
      default: return ring_names[index];
    endcase
  endfunction

  task check_counters();
    logic [31:0]     value;
    longint unsigned engine_sum[8];
    longint unsigned slice_sum[8];
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 8; c++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'(32 * p + 4 * c), value);
        if (value != 32'(expected_port[p][c]))
          jm_report::error($sformatf("port %0d counter %s = %0d, expected %0d", p, counter_name("port", c), value,
                                     expected_port[p][c]));
      end
    end
    for (int e = 0; e < 4; e++) begin
      for (int c = 0; c < 8; c++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'h80 + 16'(32 * e + 4 * c), value);
        engine_sum[c] += value;
      end
    end
    for (int c = 0; c < 8; c++)
      if (32'(engine_sum[c]) != 32'(model.counts.engine[c]))
        jm_report::error($sformatf("engine counter %s sums to %0d, expected %0d", counter_name("engine", c),
                                   engine_sum[c], model.counts.engine[c]));
    for (int s = 0; s < 4; s++) begin
      for (int c = 0; c < 8; c++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'h100 + 16'(32 * s + 4 * c), value);
        slice_sum[c] += value;
      end
    end
    if (check_slice_counters) begin
      foreach (slice_sum[c]) begin
        if (!(c inside {SLICE_INSERT_FAIL, SLICE_EXPIRED, SLICE_FLOW_END})) continue;
        if (32'(slice_sum[c]) != 32'(model.counts.slice[c]))
          jm_report::error($sformatf("slice counter %s sums to %0d, expected %0d", counter_name("slice", c),
                                     slice_sum[c], model.counts.slice[c]));
      end
    end
    if (check_ring_counters) begin
      for (int r = 0; r < 16; r++) begin
        longint unsigned counts[4];
        if (scoreboard.lossy[r]) continue;
        for (int c = 0; c < 4; c++) begin
          csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * c), value);
          counts[c] = value;
        end
        if (counts[RING_RECORD] + missing[r] != model.counts.ring[r][RING_RECORD] ||
            counts[RING_FULL] + counts[RING_OVERLOAD] != missing[r] ||
            counts[RING_DISABLED] != model.counts.ring[r][RING_DISABLED])
          jm_report::error($sformatf("ring %0d counters record %0d ring_full %0d overload %0d disabled %0d, expected %0d records of which %0d dropped at admission, %0d disabled",
                                     r, counts[0], counts[1], counts[2], counts[3], model.counts.ring[r][RING_RECORD],
                                     missing[r], model.counts.ring[r][RING_DISABLED]));
      end
    end
    csr.read_ok(CSR_COUNTER_BASE + 16'h308, value);
    if (value != 32'(model.counts.misc[MISC_FILL_VERDICT]))
      jm_report::error($sformatf("fill_error_verdict counter = %0d, expected %0d", value,
                                 model.counts.misc[MISC_FILL_VERDICT]));
    csr.read_ok(CSR_COUNTER_BASE + 16'h30C, value);
    if (value != 32'(model.counts.misc[MISC_NO_FLOW]))
      jm_report::error($sformatf("no_flow counter = %0d, expected %0d", value, model.counts.misc[MISC_NO_FLOW]));
  endtask

  // ---------------------------------------------------------------------------
  // Every counter against the model
  // ---------------------------------------------------------------------------

  // Admitted records a ring that software never reads can hold
  int                ring_capacity[int];

  local function void expect_counter(ref jm_counter_range_t ranges[$], input string name, logic [15:0] address,
                                     longint unsigned low, longint unsigned high);
    ranges.push_back('{name: name, address: address, low: low, high: high});
  endfunction

  function longint unsigned slice_of_address(longint unsigned address);
    return ((address - TABLE_BASE) >> 8) & 3;
  endfunction

  // Exact where the specification fixes the count, a range where it leaves
  // the outcome to timing (hit and miss, stall, overload)
  task check_every_counter();
    jm_counter_range_t ranges[$];
    longint unsigned   engine_values[4][8];
    longint unsigned   ring_values[16][4];
    longint unsigned   failed_fills[4];
    longint unsigned   failed_writebacks[4];
    longint unsigned   elapsed = cycle - reset_cycle;
    logic [31:0]       value;
    int                compared = 0;

    foreach (memory.failed_reads[i]) failed_fills[slice_of_address(memory.failed_reads[i].address)]++;
    foreach (memory.failed_writes[i])
      if (memory.failed_writes[i].beats == 2) failed_writebacks[slice_of_address(memory.failed_writes[i].address)]++;

    // Ports: light load, so no frame meets no_cell or no_id
    for (int p = 0; p < 4; p++)
      for (int c = 0; c < 8; c++)
        expect_counter(ranges, $sformatf("port %0d %s", p, counter_name("port", c)), CSR_COUNTER_BASE + 16'(32 * p + 4 * c),
                       expected_port[p][c], expected_port[p][c]);

    // Engines: which engine runs a packet is free, so each is bounded by the sum
    for (int e = 0; e < 4; e++)
      for (int c = 0; c < 8; c++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'h80 + 16'(32 * e + 4 * c), value);
        engine_values[e][c] = value;
        expect_counter(ranges, $sformatf("engine %0d %s", e, counter_name("engine", c)),
                       CSR_COUNTER_BASE + 16'h80 + 16'(32 * e + 4 * c), 0, model.counts.engine[c]);
      end
    for (int c = 0; c < 8; c++) begin
      longint unsigned sum = 0;
      for (int e = 0; e < 4; e++) sum += engine_values[e][c];
      compared++;
      if (sum != model.counts.engine[c])
        jm_report::error($sformatf("counter engine %s summed over the engines = %0d, expected %0d",
                                   counter_name("engine", c), sum, model.counts.engine[c]));
    end

    // Slices: hit and miss depend on what the cache still holds
    for (int sl = 0; sl < 4; sl++) begin
      logic [15:0]     base = CSR_COUNTER_BASE + 16'h100 + 16'(32 * sl);
      longint unsigned lookups = model.counts.lookups[sl];
      longint unsigned cold = model.counts.cold[sl];
      logic [31:0]     hits;
      logic [31:0]     misses;
      expect_counter(ranges, $sformatf("slice %0d hit", sl), base + 16'(4 * SLICE_HIT), 0, lookups - cold);
      expect_counter(ranges, $sformatf("slice %0d miss", sl), base + 16'(4 * SLICE_MISS), cold, lookups);
      for (int c = SLICE_INSERT_FAIL; c <= SLICE_EXPIRED; c++)
        expect_counter(ranges, $sformatf("slice %0d %s", sl, counter_name("slice", c)), base + 16'(4 * c),
                       model.counts.slices[sl][c], model.counts.slices[sl][c]);
      expect_counter(ranges, $sformatf("slice %0d fill_error", sl), base + 16'(4 * SLICE_FILL_ERROR), failed_fills[sl],
                     failed_fills[sl]);
      expect_counter(ranges, $sformatf("slice %0d writeback_error", sl), base + 16'(4 * SLICE_WRITEBACK_ERROR),
                     failed_writebacks[sl], failed_writebacks[sl]);
      expect_counter(ranges, $sformatf("slice %0d stall", sl), base + 16'(4 * SLICE_STALL), 0, elapsed);
      csr.read_ok(base + 16'(4 * SLICE_HIT), hits);
      csr.read_ok(base + 16'(4 * SLICE_MISS), misses);
      if (misses < cold)
        jm_report::info($sformatf("slice %0d: lookups that cannot hit: %p", sl, model.counts.cold_keys[sl]));
      compared++;
      if (hits + misses != lookups)
        jm_report::error($sformatf("counter slice %0d hit %0d + miss %0d, expected %0d lookups", sl, hits, misses,
                                   lookups));
    end

    // Rings: admitted plus dropped is what the model offered
    for (int r = 0; r < 16; r++) begin
      logic [15:0]     base = CSR_COUNTER_BASE + 16'h200 + 16'(16 * r);
      longint unsigned offered = model.counts.ring[r][RING_RECORD];
      longint unsigned missing = scoreboard.outstanding_on(r);
      longint unsigned record_low;
      longint unsigned record_high;
      for (int c = 0; c < 4; c++) begin
        csr.read_ok(base + 16'(4 * c), value);
        ring_values[r][c] = value;
      end
      if (ring_capacity.exists(r)) begin
        longint unsigned room = offered - ring_values[r][RING_OVERLOAD];
        record_low = (room < ring_capacity[r]) ? room : ring_capacity[r];
        record_high = record_low;
      end else begin
        record_low = offered - missing;
        record_high = record_low;
      end
      expect_counter(ranges, $sformatf("ring %0d record", r), base + 16'(4 * RING_RECORD), record_low, record_high);
      if (!ring_capacity.exists(r) && offered <= (64'd1 << rings.rings[r].desc_log2) / DESCRIPTOR_BYTES &&
          model.counts.ring_bytes[r] <= (64'd1 << rings.rings[r].data_log2))
        expect_counter(ranges, $sformatf("ring %0d ring_full", r), base + 16'(4 * RING_FULL), 0, 0);
      else
        expect_counter(ranges, $sformatf("ring %0d ring_full", r), base + 16'(4 * RING_FULL), 0, offered);
      expect_counter(ranges, $sformatf("ring %0d overload", r), base + 16'(4 * RING_OVERLOAD), 0, offered);
      expect_counter(ranges, $sformatf("ring %0d disabled", r), base + 16'(4 * RING_DISABLED),
                     model.counts.ring[r][RING_DISABLED], model.counts.ring[r][RING_DISABLED]);
      compared++;
      if (ring_values[r][RING_RECORD] + ring_values[r][RING_FULL] + ring_values[r][RING_OVERLOAD] != offered)
        jm_report::error($sformatf("counter ring %0d record %0d + ring_full %0d + overload %0d, expected %0d offered", r,
                                   ring_values[r][RING_RECORD], ring_values[r][RING_FULL],
                                   ring_values[r][RING_OVERLOAD], offered));
    end

    // Block counters
    expect_counter(ranges, "flow_bus_error", CSR_COUNTER_BASE + 16'h300,
                   memory.failed_reads.size() + memory.failed_writes.size(),
                   memory.failed_reads.size() + memory.failed_writes.size());
    expect_counter(ranges, "host_bus_error", CSR_COUNTER_BASE + 16'h304, host.failed_writes.size(),
                   host.failed_writes.size());
    expect_counter(ranges, "fill_error_verdict", CSR_COUNTER_BASE + 16'h308, model.counts.misc[MISC_FILL_VERDICT],
                   model.counts.misc[MISC_FILL_VERDICT]);
    expect_counter(ranges, "no_flow", CSR_COUNTER_BASE + 16'h30C, model.counts.misc[MISC_NO_FLOW],
                   model.counts.misc[MISC_NO_FLOW]);
    expect_counter(ranges, "config_rejected", CSR_COUNTER_BASE + 16'h310, config_rejected, config_rejected);
    expect_counter(ranges, "ring_unknown", CSR_COUNTER_BASE + 16'h314, model.counts.misc[MISC_RING_UNKNOWN],
                   model.counts.misc[MISC_RING_UNKNOWN]);

    foreach (ranges[i]) begin
      csr.read_ok(ranges[i].address, value);
      compared++;
      if (value < ranges[i].low || value > ranges[i].high) begin
        if (ranges[i].low == ranges[i].high)
          jm_report::error($sformatf("counter %s = %0d, expected %0d", ranges[i].name, value, ranges[i].low));
        else
          jm_report::error($sformatf("counter %s = %0d, expected %0d to %0d", ranges[i].name, value, ranges[i].low,
                                     ranges[i].high));
      end else begin
        jm_report::debug($sformatf("counter %s = %0d", ranges[i].name, value));
      end
    end
    jm_report::info($sformatf("%0d counter checks, %0d counters read", compared, ranges.size()));
  endtask

  function string captured_path();
    return {out_dir, "/", test_name, "_captured.pcap"};
  endfunction

  function void write_captures();
    jm_pcap::write(captured_path(), rings.captured);
  endfunction

  // tshark over the input and the captured frames; a filter of "" compares decodes
  function void tshark_check(string input_path, string display_filter = "");
    string command;
    int    status;
    write_captures();
    if (display_filter == "")
      command = $sformatf("python3 dv/tests/tshark_check.py decode %s %s", input_path, captured_path());
    else
      command = $sformatf("python3 dv/tests/tshark_check.py filter %s %s '%s'", input_path, captured_path(),
                          display_filter);
    status = $system(command);
    if (status != 0) jm_report::error($sformatf("tshark check failed (%0d): %s", status, command));
  endfunction

  // Writes the cache back and compares the table in memory with the model
  task flush_and_check_table();
    bit              done;
    logic [31:0]     status;
    int              checked = 0;
    longint unsigned records = 64'd1 << table_log2;
    csr.write_ok(CSR_COMMAND, 32'h2);
    model.cache_emptied();
    csr.wait_for(CSR_STATUS, 32'h1 << STATUS_FLUSH_DONE, 32'h1 << STATUS_FLUSH_DONE, 5000, "cache flush", done);
    csr.read_ok(CSR_IRQ_STATUS, status);
    csr.write_ok(CSR_IRQ_STATUS, status);
    while (!memory.quiet()) @(ctrl.monitor);
    if (!done) return;
    for (longint unsigned index = 0; index < records; index++) begin
      flow_record_t stored = memory.record_at(TABLE_BASE + index * 128);
      if (model.table_model.records.exists(index)) begin
        flow_record_t expected = model.table_model.records[index].packed_record();
        if (stored != expected) begin
          jm_report::error($sformatf("flow record %0d after flush: expected %p, observed %p", index, expected,
                                     stored));
        end
        checked++;
      end else if (stored.valid) begin
        jm_report::error($sformatf("flow record %0d valid in memory but not in the model: %p", index, stored));
      end
    end
    jm_report::info($sformatf("flow table after flush: %0d records compared", checked));
  endtask

  function void finish_now();
    jm_report::finish_line();
    $finish;
  endfunction

  // Ring state for a report of missing records
  task dump_rings();
    logic [31:0] value;
    for (int r = 0; r < 16; r++) begin
      string text;
      if (scoreboard.outstanding_on(r) == 0) continue;
      text = $sformatf("ring %0d: %0d records consumed, %0d descriptors written;", r, rings.rings[r].desc_count,
                       rings.rings[r].desc_written);
      csr.read_ok(ring_register(r, RING_STATUS), value);
      text = {text, $sformatf(" status %08h", value)};
      csr.read_ok(ring_register(r, RING_DATA_WRITE), value);
      text = {text, $sformatf(" data_write %0d", value)};
      csr.read_ok(ring_register(r, RING_DESC_WRITE), value);
      text = {text, $sformatf(" desc_write %0d", value)};
      for (int c = 0; c < 4; c++) begin
        csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * c), value);
        text = {text, $sformatf(" %s %0d", counter_name("ring", c), value)};
      end
      jm_report::info(text);
    end
  endtask

  // Quiet time of the last drain, which a test may shorten once it has
  // accounted for every record dropped at admission
  int unsigned       final_quiet = 20000;

  // Admission drops of records a test has since made optional
  longint unsigned   settled_drops[16];

  task finish();
    longint unsigned drops[16];
    logic [31:0]     value;
    wait_drained(final_quiet);
    model.settle(3);
    scoreboard.check_replays();
    report_model_problems();
    if (model.lazy)
      jm_report::info($sformatf("banks of %0d packets taken from their records, records on bank 0: %0d, bank 1: %0d",
                                model.lazy_resolved, scoreboard.bank_records[0], scoreboard.bank_records[1]));
    dump_rings();
    for (int r = 0; r < 16; r++) begin
      csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_FULL), value);
      drops[r] = value;
      csr.read_ok(CSR_COUNTER_BASE + 16'h200 + 16'(16 * r + 4 * RING_OVERLOAD), value);
      drops[r] += value;
      drops[r] -= settled_drops[r];
      missing[r] = scoreboard.outstanding_on(r);
    end
    scoreboard.final_check(drops);
    check_counters();
    write_captures();
    finish_now();
  endtask
endclass
