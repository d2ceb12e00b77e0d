// =============================================================================
// jm_tb_pcap.svh : pcap file reader and writer
// =============================================================================

class jm_pcap_frame;
  bytes_t          data;
  longint unsigned seconds;
  longint unsigned microseconds;
endclass

class jm_pcap;
  static function longint unsigned read_le(int fd, int count);
    longint unsigned value = 0;
    for (int k = 0; k < count; k++) begin
      int c = $fgetc(fd);
      if (c < 0) return -1;
      value |= longint'(c & 8'hFF) << (8 * k);
    end
    return value;
  endfunction

  // Little-endian microsecond files only, as scapy writes them
  static function bit read(string path, ref jm_pcap_frame frames[$]);
    int              fd = $fopen(path, "rb");
    longint unsigned magic;
    longint unsigned link_type;
    if (fd == 0) begin
      jm_report::error($sformatf("cannot open pcap %s", path));
      return 0;
    end
    magic = read_le(fd, 4);
    void'(read_le(fd, 16));
    link_type = read_le(fd, 4);
    if (magic != 32'hA1B2C3D4 || link_type != 1) begin
      jm_report::error($sformatf("%s: not a little-endian Ethernet pcap (magic %08h link %0d)", path, magic,
                                 link_type));
      $fclose(fd);
      return 0;
    end
    forever begin
      jm_pcap_frame    frame;
      longint unsigned seconds = read_le(fd, 4);
      longint unsigned captured;
      if (seconds == 64'hFFFF_FFFF_FFFF_FFFF) break;
      frame = new();
      frame.seconds = seconds;
      frame.microseconds = read_le(fd, 4);
      captured = read_le(fd, 4);
      void'(read_le(fd, 4));
      for (longint unsigned k = 0; k < captured; k++) begin
        int c = $fgetc(fd);
        if (c < 0) begin
          jm_report::error($sformatf("%s: truncated record", path));
          $fclose(fd);
          return 0;
        end
        frame.data.push_back(8'(c));
      end
      frames.push_back(frame);
    end
    $fclose(fd);
    return 1;
  endfunction

  static function void write_le(int fd, longint unsigned value, int count);
    for (int k = 0; k < count; k++) $fwrite(fd, "%c", 8'(value >> (8 * k)));
  endfunction

  static function void write(string path, jm_pcap_frame frames[$]);
    int fd = $fopen(path, "wb");
    if (fd == 0) begin
      jm_report::error($sformatf("cannot write pcap %s", path));
      return;
    end
    write_le(fd, 32'hA1B2C3D4, 4);
    write_le(fd, 2, 2);
    write_le(fd, 4, 2);
    write_le(fd, 0, 8);
    write_le(fd, 65535, 4);
    write_le(fd, 1, 4);
    foreach (frames[i]) begin
      write_le(fd, frames[i].seconds, 4);
      write_le(fd, frames[i].microseconds, 4);
      write_le(fd, frames[i].data.size(), 4);
      write_le(fd, frames[i].data.size(), 4);
      foreach (frames[i].data[k]) $fwrite(fd, "%c", frames[i].data[k]);
    end
    $fclose(fd);
  endfunction
endclass
