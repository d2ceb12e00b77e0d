// =============================================================================
// jm_tb_csr.svh : AXI4-Lite register driver and register map
// =============================================================================

localparam logic [15:0] CSR_ID               = 16'h0000;
localparam logic [15:0] CSR_CTRL             = 16'h0004;
localparam logic [15:0] CSR_STATUS           = 16'h0008;
localparam logic [15:0] CSR_COMMAND          = 16'h000C;
localparam logic [15:0] CSR_IRQ_STATUS       = 16'h0010;
localparam logic [15:0] CSR_IRQ_ENABLE       = 16'h0014;
localparam logic [15:0] CSR_RING_SELECT      = 16'h001C;
localparam logic [15:0] CSR_SCAN_INTERVAL    = 16'h0020;
localparam logic [15:0] CSR_BLOCK_IDLE       = 16'h0024;
localparam logic [15:0] CSR_TIMEOUT_LO       = 16'h0028;
localparam logic [15:0] CSR_TIMEOUT_HI       = 16'h002C;
localparam logic [15:0] CSR_TIME_INCREMENT   = 16'h0030;
localparam logic [15:0] CSR_TIME_LO          = 16'h0034;
localparam logic [15:0] CSR_TIME_HI          = 16'h0038;
localparam logic [15:0] CSR_TABLE_BASE_LO    = 16'h0040;
localparam logic [15:0] CSR_TABLE_BASE_HI    = 16'h0044;
localparam logic [15:0] CSR_TABLE_SIZE       = 16'h0048;
localparam logic [15:0] CSR_GLOBAL_BASE      = 16'h0110;
localparam logic [15:0] CSR_ENTRY_INDEX      = 16'h0200;
localparam logic [15:0] CSR_ENTRY_VALUE      = 16'h0204;
localparam logic [15:0] CSR_ENTRY_MASK       = 16'h0214;
localparam logic [15:0] CSR_ENTRY_ACTION     = 16'h0224;
localparam logic [15:0] CSR_ENTRY_COMMAND    = 16'h0230;
localparam logic [15:0] CSR_BANK_BASE        = 16'h0400;
localparam logic [15:0] CSR_BANK_STRIDE      = 16'h0200;
localparam logic [15:0] CSR_RING_BASE        = 16'h1000;
localparam logic [15:0] CSR_COUNTER_BASE     = 16'h2000;

// Bank register offsets
localparam logic [15:0] BANK_PROGRAM         = 16'h00;
localparam logic [15:0] BANK_SEARCH_BUDGET   = 16'h04;
localparam logic [15:0] BANK_CLASS           = 16'h80;

// Addresses that no register holds any longer
localparam logic [15:0] CSR_FORMER_BUDGET    = 16'h0018;
localparam logic [15:0] CSR_FORMER_CLASS     = 16'h0080;

// Ring register offsets
localparam logic [15:0] RING_CTRL            = 16'h00;
localparam logic [15:0] RING_STATUS          = 16'h04;
localparam logic [15:0] RING_DATA_BASE_LO    = 16'h08;
localparam logic [15:0] RING_DATA_BASE_HI    = 16'h0C;
localparam logic [15:0] RING_DATA_SIZE       = 16'h10;
localparam logic [15:0] RING_DESC_BASE_LO    = 16'h14;
localparam logic [15:0] RING_DESC_BASE_HI    = 16'h18;
localparam logic [15:0] RING_DESC_SIZE       = 16'h1C;
localparam logic [15:0] RING_DATA_READ       = 16'h20;
localparam logic [15:0] RING_DESC_READ       = 16'h24;
localparam logic [15:0] RING_DATA_WRITE      = 16'h28;
localparam logic [15:0] RING_DESC_WRITE      = 16'h2C;
localparam logic [15:0] RING_IRQ_COUNT       = 16'h30;
localparam logic [15:0] RING_IRQ_TIMER       = 16'h34;
localparam logic [15:0] RING_IRQ             = 16'h38;

// Status and command bits
localparam int STATUS_READY        = 0;
localparam int STATUS_CLEAR_DONE   = 1;
localparam int STATUS_FLUSH_DONE   = 2;
localparam int STATUS_BARRIER_DONE = 3;
localparam int STATUS_ENTRY_BUSY   = 4;
localparam int STATUS_CLEAR_BUSY   = 5;
localparam int STATUS_FLUSH_BUSY   = 6;
localparam int STATUS_SWAP_PENDING = 7;
localparam int STATUS_SWAP_DONE    = 8;
localparam int STATUS_ACTIVE_BANK  = 9;

localparam int COMMAND_TABLE_CLEAR = 0;
localparam int COMMAND_CACHE_FLUSH = 1;
localparam int COMMAND_BARRIER     = 2;
localparam int COMMAND_SWAP        = 3;

localparam int IRQ_CLEAR_DONE      = 0;
localparam int IRQ_FLUSH_DONE      = 1;
localparam int IRQ_BARRIER_DONE    = 2;
localparam int IRQ_FLOW_BUS_ERROR  = 3;
localparam int IRQ_HOST_BUS_ERROR  = 4;
localparam int IRQ_CONFIG_REJECTED = 5;
localparam int IRQ_RING_IDLE       = 6;
localparam int IRQ_SWAP_DONE       = 7;
localparam int IRQ_SWAP_REJECTED   = 8;
localparam int IRQ_BANK_REJECTED   = 9;

localparam int ENTRY_INDEX_BANK    = 16;
localparam int PROGRAM_DEFAULT_KEEP = 8;

localparam logic [31:0] JM_ID_VALUE = 32'h4A4D_0100;
localparam logic [31:0] TIME_INCREMENT_RESET = 32'h0215_5555;

function automatic logic [15:0] ring_register(int ring, logic [15:0] offset);
  return CSR_RING_BASE + 16'(64 * ring) + offset;
endfunction

function automatic logic [15:0] bank_register(int bank, logic [15:0] offset);
  return CSR_BANK_BASE + CSR_BANK_STRIDE * 16'(bank) + offset;
endfunction

// CLASS_ENTRY[b][c], or CLASS_NEW_FLOW[b][c] four bytes above it
function automatic logic [15:0] class_register(int bank, int index, bit new_flow = 0);
  return bank_register(bank, BANK_CLASS) + 16'(8 * index + (new_flow ? 4 : 0));
endfunction

function automatic logic [31:0] program_word(program_t number, bit default_keep);
  return (32'(default_keep) << PROGRAM_DEFAULT_KEEP) | 32'(number);
endfunction

class jm_csr_driver;
  virtual jm_axil_if vif;
  semaphore          lock;
  longint unsigned   accesses;
  time               last_aw_time;
  time               last_ar_time;

  // Longest wait for any AXI4-Lite handshake
  int unsigned       timeout_cycles = 2000;

  function new(virtual jm_axil_if vif);
    this.vif = vif;
    lock = new(1);
  endfunction

  task reset_outputs();
    vif.master.awvalid <= 1'b0;
    vif.master.wvalid <= 1'b0;
    vif.master.bready <= 1'b0;
    vif.master.arvalid <= 1'b0;
    vif.master.rready <= 1'b0;
  endtask

  // Address and data offered together; response accepted as soon as it comes
  task write(logic [15:0] address, logic [31:0] data, output logic [1:0] response);
    bit aw_done = 0;
    bit w_done = 0;
    int waited = 0;
    lock.get();
    @(vif.master);
    vif.master.awaddr <= address;
    vif.master.awvalid <= 1'b1;
    vif.master.wdata <= data;
    vif.master.wstrb <= 4'hF;
    vif.master.wvalid <= 1'b1;
    vif.master.bready <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(vif.master);
      if (vif.master.awready && !aw_done) begin
        last_aw_time = $time;
        aw_done = 1;
        vif.master.awvalid <= 1'b0;
      end
      if (vif.master.wready && !w_done) begin
        w_done = 1;
        vif.master.wvalid <= 1'b0;
      end
      if (++waited > timeout_cycles) break;
    end
    while (waited <= timeout_cycles) begin
      @(vif.master);
      waited++;
      if (vif.master.bvalid) break;
    end
    response = vif.master.bresp;
    vif.master.bready <= 1'b0;
    vif.master.awvalid <= 1'b0;
    vif.master.wvalid <= 1'b0;
    if (waited > timeout_cycles) begin
      jm_report::error($sformatf("register write %04h got no response", address));
      response = 2'b11;
    end
    accesses++;
    lock.put();
  endtask

  task read(logic [15:0] address, output logic [31:0] data, output logic [1:0] response);
    int waited = 0;
    lock.get();
    @(vif.master);
    vif.master.araddr <= address;
    vif.master.arvalid <= 1'b1;
    vif.master.rready <= 1'b1;
    do begin
      @(vif.master);
      waited++;
    end while (!vif.master.arready && waited <= timeout_cycles);
    last_ar_time = $time;
    vif.master.arvalid <= 1'b0;
    while (!vif.master.rvalid && waited <= timeout_cycles) begin
      @(vif.master);
      waited++;
    end
    data = vif.master.rdata;
    response = vif.master.rresp;
    vif.master.rready <= 1'b0;
    if (waited > timeout_cycles) begin
      jm_report::error($sformatf("register read %04h got no response", address));
      response = 2'b11;
    end
    accesses++;
    lock.put();
  endtask

  // Checked accesses: OKAY expected
  task write_ok(logic [15:0] address, logic [31:0] data);
    logic [1:0] response;
    write(address, data, response);
    if (response != 2'b00) jm_report::error($sformatf("register write %04h = %08h: response %0d", address, data,
                                                      response));
  endtask

  task read_ok(logic [15:0] address, output logic [31:0] data);
    logic [1:0] response;
    read(address, data, response);
    if (response != 2'b00) jm_report::error($sformatf("register read %04h: response %0d", address, response));
  endtask

  task write64(logic [15:0] address, longint unsigned value);
    write_ok(address, value[31:0]);
    write_ok(address + 4, value[63:32]);
  endtask

  // Polls until (register & mask) == value
  task wait_for(logic [15:0] address, logic [31:0] mask, logic [31:0] value, int unsigned limit, string what,
                output bit reached);
    logic [31:0] data;
    reached = 0;
    for (int unsigned n = 0; n < limit; n++) begin
      read_ok(address, data);
      if ((data & mask) == value) begin
        reached = 1;
        return;
      end
      repeat (20) @(vif.master);
    end
    jm_report::error($sformatf("%s: register %04h stayed %08h", what, address, data));
  endtask
endclass
