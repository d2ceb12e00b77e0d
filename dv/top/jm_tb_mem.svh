// =============================================================================
// jm_tb_mem.svh : AXI4 slave models for flow memory and host
// =============================================================================

typedef struct {
  logic [7:0]      id;
  longint unsigned address;
  int              beats;
  int              done;
  longint unsigned due;
  logic [1:0]      response;
  int              serial;
} jm_burst_t;

// Read data order: whole bursts, or beats of bursts of different IDs
// interleaved in turn or at random
typedef enum int {
  INTERLEAVE_OFF,
  INTERLEAVE_TURNS,
  INTERLEAVE_RANDOM
} jm_interleave_e;

// Address window that the block may write
typedef struct {
  longint unsigned base;
  longint unsigned size;
  string           name;
} jm_region_t;

// Shared by both slaves: channel timing, reordering and the backing store
class jm_axi_slave;
  string           name;
  virtual jm_axi_if #(8) vif;
  logic [511:0]    store[longint unsigned];
  bit              garbage = 1;
  int unsigned     read_latency = 192;
  int unsigned     write_latency = 192;
  int unsigned     jitter;
  int unsigned     aw_ready_percent = 100;
  int unsigned     w_ready_percent = 100;
  int unsigned     ar_ready_percent = 100;
  int unsigned     r_valid_percent = 100;
  bit              reorder = 1;
  jm_interleave_e  interleave = INTERLEAVE_OFF;
  longint unsigned cycle;

  // Injected error responses by 256-byte block address, SLVERR unless the
  // block has a code of its own
  bit              fail_read[longint unsigned];
  bit              fail_write[longint unsigned];
  logic [1:0]      fail_code[longint unsigned];

  // Error responses handed over, in order
  jm_burst_t       failed_reads[$];
  jm_burst_t       failed_writes[$];

  // Writes outside these regions are errors (none registered: no check)
  jm_region_t      regions[$];

  jm_burst_t       read_queue[$];
  jm_burst_t       write_queue[$];
  jm_burst_t       response_queue[$];
  logic [511:0]    wdata_queue[$];
  logic [63:0]     wstrb_queue[$];
  bit              wlast_queue[$];

  // Outstanding accesses by 256-byte block, for the ordering checks
  int              writes_outstanding[longint unsigned];
  int              reads_outstanding[longint unsigned];
  // Bytes written and not yet answered, by beat; strobes of each burst
  logic [63:0]     pending_bytes[longint unsigned];
  logic [63:0]     burst_strobes[int][$];
  int              next_serial;

  // Statistics
  longint unsigned read_bursts, write_bursts, write_beats, busy_write_cycles;
  int              max_reads_outstanding, reads_in_flight;
  longint unsigned interleaved_beats;
  int              max_reads_open;

  // Drive state
  local bit        ar_ready, aw_ready, w_ready;
  local bit        r_active, b_active;
  local jm_burst_t r_burst, b_burst;
  local int        r_index;

  // Bursts started and not finished while interleaving; r_slot is the one
  // whose beat is on the bus when r_interleaved is set
  local jm_burst_t r_open[$];
  local int        r_slot;
  local bit        r_interleaved;

  function new(string name, virtual jm_axi_if #(8) vif);
    this.name = name;
    this.vif = vif;
  endfunction

  virtual function void on_read_burst(jm_burst_t burst);
  endfunction

  virtual function void on_write_beat(longint unsigned address, logic [511:0] data, logic [63:0] strobe);
  endfunction

  virtual function void on_write_response(jm_burst_t burst);
  endfunction

  virtual function void on_write_address(jm_burst_t burst);
  endfunction

  function logic [511:0] read_beat(longint unsigned address);
    longint unsigned beat = address >> 6;
    if (!store.exists(beat)) begin
      logic [511:0] value = '0;
      if (garbage) for (int k = 0; k < 16; k++) value[32*k+:32] = $urandom;
      store[beat] = value;
    end
    return store[beat];
  endfunction

  function void write_beat(longint unsigned address, logic [511:0] data, logic [63:0] strobe);
    logic [511:0] value = read_beat(address);
    for (int k = 0; k < 64; k++) if (strobe[k]) value[8*k+:8] = data[8*k+:8];
    store[address>>6] = value;
  endfunction

  function bit in_regions(longint unsigned address);
    if (regions.size() == 0) return 1;
    foreach (regions[i]) if (address >= regions[i].base && address < regions[i].base + regions[i].size) return 1;
    return 0;
  endfunction

  // Oldest burst of each ID is eligible; pick one at random when reordering
  local function int pick(ref jm_burst_t bursts[$]);
    int          eligible[$];
    bit          seen[logic [7:0]];
    foreach (bursts[i]) begin
      if (seen.exists(bursts[i].id)) continue;
      seen[bursts[i].id] = 1;
      if (bursts[i].due <= cycle) eligible.push_back(i);
    end
    if (eligible.size() == 0) return -1;
    if (!reorder) return eligible[0];
    return eligible[$urandom_range(eligible.size() - 1)];
  endfunction

  // Due bursts join the open ones, the oldest of each ID first and none of an
  // ID that already has one open. In random order each joins by chance.
  // With interleaving turned off the open bursts are finished first.
  local function void open_reads();
    bit busy[logic [7:0]];
    if (interleave == INTERLEAVE_OFF) return;
    foreach (r_open[i]) busy[r_open[i].id] = 1;
    for (int i = 0; i < read_queue.size();) begin
      jm_burst_t burst = read_queue[i];
      if (busy.exists(burst.id)) begin
        i++;
        continue;
      end
      busy[burst.id] = 1;
      if (burst.due <= cycle && (interleave == INTERLEAVE_TURNS || $urandom_range(1))) begin
        burst.done = 0;
        r_open.push_back(burst);
        read_queue.delete(i);
      end else begin
        i++;
      end
    end
    if (r_open.size() > max_reads_open) max_reads_open = r_open.size();
  endfunction

  // Next beat while interleaving: the open burst at the head of the turn,
  // or any at random
  local function void next_interleaved_beat();
    open_reads();
    if (r_open.size() == 0 || $urandom_range(99) >= r_valid_percent) return;
    r_slot = (interleave == INTERLEAVE_TURNS) ? 0 : $urandom_range(r_open.size() - 1);
    r_burst = r_open[r_slot];
    r_index = r_burst.done;
    r_active = 1;
    r_interleaved = 1;
    foreach (r_open[i]) if (i != r_slot && r_open[i].done > 0) begin
      interleaved_beats++;
      break;
    end
  endfunction

  function logic [1:0] response_for(bit failing, longint unsigned address);
    if (!failing) return 2'b00;
    return fail_code.exists(address >> 8) ? fail_code[address>>8] : 2'b10;
  endfunction

  local function longint unsigned delay(int unsigned base);
    return cycle + base + ((jitter != 0) ? $urandom_range(jitter) : 0);
  endfunction

  // Match buffered W beats to accepted write addresses
  local function void apply_writes();
    while (wdata_queue.size() > 0) begin
      int index = -1;
      foreach (write_queue[i]) if (write_queue[i].done < write_queue[i].beats) begin
        index = i;
        break;
      end
      if (index < 0) break;
      begin
        longint unsigned address = write_queue[index].address + 64 * write_queue[index].done;
        logic [511:0]    data = wdata_queue.pop_front();
        logic [63:0]     strobe = wstrb_queue.pop_front();
        bit              last = wlast_queue.pop_front();
        if (!in_regions(address)) jm_report::error($sformatf("%s: write to %h outside every configured area", name,
                                                              address));
        write_beat(address, data, strobe);
        if (!pending_bytes.exists(address >> 6)) pending_bytes[address>>6] = '0;
        pending_bytes[address>>6] |= strobe;
        burst_strobes[write_queue[index].serial].push_back(strobe);
        on_write_beat(address, data, strobe);
        write_beats++;
        write_queue[index].done++;
        if (last != (write_queue[index].done == write_queue[index].beats))
          jm_report::error($sformatf("%s: wlast %0d on beat %0d of a %0d-beat burst at %h", name, last,
                                     write_queue[index].done, write_queue[index].beats,
                                     write_queue[index].address));
        if (write_queue[index].done == write_queue[index].beats) begin
          jm_burst_t burst = write_queue[index];
          write_queue.delete(index);
          burst.due = delay(write_latency);
          burst.response = response_for(fail_write.exists(burst.address >> 8), burst.address);
          response_queue.push_back(burst);
        end
      end
    end
  endfunction

  // The peers are reset with the block
  virtual function void on_reset();
  endfunction

  function void reset_state();
    on_reset();
    read_queue.delete();
    write_queue.delete();
    response_queue.delete();
    wdata_queue.delete();
    wstrb_queue.delete();
    wlast_queue.delete();
    writes_outstanding.delete();
    reads_outstanding.delete();
    pending_bytes.delete();
    burst_strobes.delete();
    reads_in_flight = 0;
    r_open.delete();
    r_interleaved = 0;
    r_active = 0;
    b_active = 0;
    ar_ready = 0;
    aw_ready = 0;
    w_ready = 0;
  endfunction

  bit in_reset;

  task run();
    vif.slave.awready <= 1'b0;
    vif.slave.wready <= 1'b0;
    vif.slave.arready <= 1'b0;
    vif.slave.rvalid <= 1'b0;
    vif.slave.bvalid <= 1'b0;
    forever begin
      @(vif.slave);
      cycle++;
      if (in_reset) begin
        reset_state();
        vif.slave.arready <= 1'b0;
        vif.slave.awready <= 1'b0;
        vif.slave.wready <= 1'b0;
        vif.slave.rvalid <= 1'b0;
        vif.slave.bvalid <= 1'b0;
        continue;
      end

      // Transfers at this edge
      if (ar_ready && vif.slave.arvalid) begin
        jm_burst_t burst;
        burst.id = vif.slave.arid;
        burst.address = vif.slave.araddr;
        burst.beats = vif.slave.arlen + 1;
        burst.done = 0;
        burst.due = delay(read_latency);
        burst.response = response_for(fail_read.exists(burst.address >> 8), burst.address);
        if (vif.slave.arsize != 3'd6 || vif.slave.arburst != 2'b01)
          jm_report::error($sformatf("%s: read burst size %0d type %0d", name, vif.slave.arsize, vif.slave.arburst));
        on_read_burst(burst);
        read_queue.push_back(burst);
        reads_in_flight++;
        if (reads_in_flight > max_reads_outstanding) max_reads_outstanding = reads_in_flight;
        read_bursts++;
      end
      if (aw_ready && vif.slave.awvalid) begin
        jm_burst_t burst;
        burst.id = vif.slave.awid;
        burst.address = vif.slave.awaddr;
        burst.beats = vif.slave.awlen + 1;
        burst.done = 0;
        burst.serial = next_serial++;
        if (vif.slave.awsize != 3'd6 || vif.slave.awburst != 2'b01)
          jm_report::error($sformatf("%s: write burst size %0d type %0d", name, vif.slave.awsize, vif.slave.awburst));
        on_write_address(burst);
        write_queue.push_back(burst);
        if (!writes_outstanding.exists(burst.address >> 8)) writes_outstanding[burst.address>>8] = 0;
        writes_outstanding[burst.address>>8]++;
        write_bursts++;
      end
      if (w_ready && vif.slave.wvalid) begin
        wdata_queue.push_back(vif.slave.wdata);
        wstrb_queue.push_back(vif.slave.wstrb);
        wlast_queue.push_back(vif.slave.wlast);
        busy_write_cycles++;
      end
      apply_writes();
      if (r_active && vif.slave.rready) begin
        r_index++;
        if (r_interleaved) begin
          jm_burst_t burst = r_open[r_slot];
          burst.done = r_index;
          r_open.delete(r_slot);
          if (r_index < burst.beats) r_open.push_back(burst);
          r_active = 0;
          r_interleaved = 0;
        end
        if (r_index == r_burst.beats) begin
          if (r_burst.response[1]) failed_reads.push_back(r_burst);
          r_active = 0;
          reads_in_flight--;
          reads_outstanding[r_burst.address>>8]--;
          if (reads_outstanding[r_burst.address>>8] == 0) reads_outstanding.delete(r_burst.address >> 8);
        end
      end
      if (b_active && vif.slave.bready) begin
        b_active = 0;
        if (b_burst.response[1]) failed_writes.push_back(b_burst);
        on_write_response(b_burst);
        for (int i = 0; i < b_burst.beats; i++) begin
          longint unsigned beat = (b_burst.address >> 6) + i;
          if (pending_bytes.exists(beat)) begin
            pending_bytes[beat] &= ~burst_strobes[b_burst.serial][i];
            if (pending_bytes[beat] == '0) pending_bytes.delete(beat);
          end
        end
        burst_strobes.delete(b_burst.serial);
        writes_outstanding[b_burst.address>>8]--;
        if (writes_outstanding[b_burst.address>>8] == 0) writes_outstanding.delete(b_burst.address >> 8);
      end

      // Next outputs
      ar_ready = $urandom_range(99) < ar_ready_percent;
      aw_ready = $urandom_range(99) < aw_ready_percent;
      w_ready = $urandom_range(99) < w_ready_percent;
      vif.slave.arready <= ar_ready;
      vif.slave.awready <= aw_ready;
      vif.slave.wready <= w_ready;

      if (!r_active && (interleave != INTERLEAVE_OFF || r_open.size() > 0)) next_interleaved_beat();
      if (!r_active && interleave == INTERLEAVE_OFF && r_open.size() == 0) begin
        int index = pick(read_queue);
        if (index >= 0 && $urandom_range(99) < r_valid_percent) begin
          r_burst = read_queue[index];
          read_queue.delete(index);
          r_active = 1;
          r_index = 0;
        end
      end
      if (r_active) begin
        vif.slave.rvalid <= 1'b1;
        vif.slave.rid <= r_burst.id;
        vif.slave.rdata <= read_beat(r_burst.address + 64 * r_index);
        vif.slave.rresp <= r_burst.response;
        vif.slave.rlast <= (r_index == r_burst.beats - 1);
      end else begin
        vif.slave.rvalid <= 1'b0;
        vif.slave.rlast <= 1'b0;
      end

      if (!b_active) begin
        int index = pick(response_queue);
        if (index >= 0) begin
          b_burst = response_queue[index];
          response_queue.delete(index);
          b_active = 1;
        end
      end
      vif.slave.bvalid <= b_active;
      vif.slave.bid <= b_burst.id;
      vif.slave.bresp <= b_burst.response;
    end
  endtask

  function bit quiet();
    return read_queue.size() == 0 && r_open.size() == 0 && write_queue.size() == 0 && response_queue.size() == 0 &&
        !r_active && !b_active && wdata_queue.size() == 0;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Flow memory: ordering rules of the flow table
// -----------------------------------------------------------------------------

class jm_flow_memory extends jm_axi_slave;
  bit              records_outstanding[longint unsigned];

  // Reads by bucket and two-beat writes (write-backs and scanner deletes)
  int              bucket_reads[longint unsigned];
  longint unsigned record_writes;

  function new(virtual jm_axi_if #(8) vif);
    int order;
    super.new("flow memory", vif);
    if ($value$plusargs("MEM_INTERLEAVE=%d", order)) interleave = jm_interleave_e'(order);
  endfunction

  // Rules M1 to M4 of the flow table
  virtual function void on_read_burst(jm_burst_t burst);
    longint unsigned bucket = burst.address >> 8;
    if (writes_outstanding.exists(bucket))
      jm_report::error($sformatf("flow memory: read of bucket at %h while a write to it awaits its response (M1)",
                                 burst.address));
    if (reads_outstanding.exists(bucket))
      jm_report::error($sformatf("flow memory: second read of bucket at %h while one is outstanding (M3)",
                                 burst.address));
    else reads_outstanding[bucket] = 0;
    reads_outstanding[bucket]++;
    if (!bucket_reads.exists(bucket)) bucket_reads[bucket] = 0;
    bucket_reads[bucket]++;
  endfunction

  virtual function void on_reset();
    records_outstanding.delete();
  endfunction

  virtual function void on_write_address(jm_burst_t burst);
    longint unsigned bucket = burst.address >> 8;
    if (burst.beats == 2) record_writes++;
    if (reads_outstanding.exists(bucket))
      jm_report::error($sformatf("flow memory: write to bucket at %h while a read of it is outstanding (M2)",
                                 burst.address));
    for (int i = 0; i < burst.beats; i += 2) begin
      longint unsigned record = (burst.address >> 7) + i / 2;
      if (records_outstanding.exists(record))
        jm_report::error($sformatf("flow memory: second write to record at %h while one is outstanding (M4)",
                                   record << 7));
      records_outstanding[record] = 1;
    end
  endfunction

  virtual function void on_write_response(jm_burst_t burst);
    for (int i = 0; i < burst.beats; i += 2) records_outstanding.delete((burst.address >> 7) + i / 2);
  endfunction

  // One 128-byte record as the block stores it
  function flow_record_t record_at(longint unsigned address);
    logic [1023:0] value;
    value[511:0] = read_beat(address);
    value[1023:512] = read_beat(address + 64);
    return flow_record_t'(value);
  endfunction
endclass
