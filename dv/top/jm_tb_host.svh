// =============================================================================
// jm_tb_host.svh : host memory behind the PCIe bridge
// =============================================================================

virtual class jm_host_observer;
  pure virtual function void on_host_write(longint unsigned address, logic [511:0] data, logic [63:0] strobe);
  pure virtual function void on_host_response(longint unsigned address, logic [63:0] strobe, logic [1:0] response);
endclass

class jm_host_memory extends jm_axi_slave;
  jm_host_observer observer;

  function new(virtual jm_axi_if #(8) vif);
    super.new("host memory", vif);
    garbage = 0;
    read_latency = 480;
    write_latency = 480;
  endfunction

  virtual function void on_write_beat(longint unsigned address, logic [511:0] data, logic [63:0] strobe);
    if (observer != null) observer.on_host_write(address, data, strobe);
  endfunction

  // Descriptor writes are single beats, so the first beat's strobes cover them
  virtual function void on_write_response(jm_burst_t burst);
    if (observer != null && burst_strobes.exists(burst.serial) && burst_strobes[burst.serial].size() > 0)
      observer.on_host_response(burst.address, burst_strobes[burst.serial][0], burst.response);
  endfunction

  function byte unsigned byte_at(longint unsigned address);
    logic [511:0] beat = read_beat(address & ~64'h3F);
    return beat[8*(address&63)+:8];
  endfunction

  function bytes_t bytes_at(longint unsigned address, int count);
    bytes_t out;
    for (int k = 0; k < count; k++) out.push_back(byte_at(address + k));
    return out;
  endfunction

  // Fills host memory without a bus transfer
  function void fill(longint unsigned address, longint unsigned count, byte unsigned value);
    for (longint unsigned beat = address >> 6; beat < (address + count + 63) >> 6; beat++) store[beat] = {64{value}};
  endfunction

  // Every byte of [address, address + count) within one beat has been answered
  function bit responded(longint unsigned address, int count);
    logic [63:0] wanted = '0;
    for (int k = 0; k < count; k++) wanted[(address+k)&63] = 1'b1;
    return !pending_bytes.exists(address >> 6) || (pending_bytes[address>>6] & wanted) == '0;
  endfunction
endclass
