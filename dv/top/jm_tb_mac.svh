// =============================================================================
// jm_tb_mac.svh : MAC model driving one AXI4-Stream port
// =============================================================================

localparam longint unsigned CLOCK_PS = 2083;
localparam longint unsigned BYTE_PS_100G = 80;
localparam int unsigned WIRE_OVERHEAD_BYTES = 20;

class jm_tx_frame;
  bytes_t data;
  bit     fcs_error;
  time_t  mac_time;
  int     gap;
  int     source = -1;
  string  tag;
endclass

// Accepted or dropped frame as the port saw it
class jm_rx_frame;
  bytes_t          data;
  int              port;
  time_t           mac_time;
  bit              fcs_error;
  longint unsigned cycle;
endclass

class jm_mac;
  virtual jm_axis_if vif;
  int                port;
  jm_tx_frame        queue[$];
  int unsigned       sent;

  // Start time of every frame, for rate measurements
  time               start_time[$];

  // Idle cycles inside a frame, in percent of beats
  int unsigned       bubble_percent;

  // Idle cycles added before every frame
  int unsigned       min_gap;

  // 100 Gb/s pacing of frame starts, preamble and gap included
  bit                pace;
  longint unsigned   next_start_ps;
  longint unsigned   cycle;

  function new(virtual jm_axis_if vif, int port);
    this.vif = vif;
    this.port = port;
  endfunction

  function bit idle();
    return queue.size() == 0 && !busy;
  endfunction

  local bit busy;

  task drive_idle();
    vif.driver.tvalid <= 1'b0;
    vif.driver.tlast <= 1'b0;
    @(vif.driver);
    cycle++;
  endtask

  task run();
    vif.driver.tvalid <= 1'b0;
    vif.driver.tdata <= '0;
    vif.driver.tkeep <= '0;
    vif.driver.tlast <= 1'b0;
    vif.driver.tuser <= '0;
    forever begin
      jm_tx_frame frame;
      int         beats;
      if (queue.size() == 0) begin
        drive_idle();
        continue;
      end
      busy = 1;
      frame = queue.pop_front();
      repeat (frame.gap + min_gap) drive_idle();
      if (pace) begin
        while (cycle * CLOCK_PS < next_start_ps) drive_idle();
        // Credit of less than a cycle is kept, so the average rate is exact
        if (next_start_ps + CLOCK_PS < cycle * CLOCK_PS) next_start_ps = cycle * CLOCK_PS - CLOCK_PS;
        next_start_ps += (frame.data.size() + WIRE_OVERHEAD_BYTES) * BYTE_PS_100G;
      end
      start_time.push_back($time);
      beats = (frame.data.size() + BEAT_BYTES - 1) / BEAT_BYTES;
      for (int beat = 0; beat < beats; beat++) begin
        logic [255:0] data = '0;
        logic [31:0]  keep = '0;
        for (int k = 0; k < BEAT_BYTES; k++) begin
          int at = beat * BEAT_BYTES + k;
          if (at < frame.data.size()) begin
            data[8*k+:8] = frame.data[at];
            keep[k] = 1'b1;
          end
        end
        while (bubble_percent != 0 && beat != 0 && $urandom_range(99) < bubble_percent) drive_idle();
        vif.driver.tvalid <= 1'b1;
        vif.driver.tdata <= data;
        vif.driver.tkeep <= keep;
        vif.driver.tlast <= (beat == beats - 1);
        vif.driver.tuser <= {(beat == beats - 1) && frame.fcs_error, frame.mac_time};
        do begin
          @(vif.driver);
          cycle++;
        end while (!vif.driver.tready);
      end
      vif.driver.tvalid <= 1'b0;
      vif.driver.tlast <= 1'b0;
      sent++;
      busy = 0;
    end
  endtask
endclass
