// =============================================================================
// tb_parse_sva.sv : random traffic for the parser property checker
// =============================================================================

module tb_parse_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned IDS = CFG.ids_per_port;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 200;

  logic                  clk;
  logic                  rst_n;

  logic         [NP-1:0] header_valid;
  header_beat_t [NP-1:0] header;
  logic         [NP-1:0] frame_end_valid;
  frame_end_t   [NP-1:0] frame_end;
  logic         [   0:0] lookup_valid;
  logic         [   0:0] lookup_ready;
  lookup_req_t  [   0:0] lookup;
  logic         [NP-1:0] bypass_valid;
  logic         [NP-1:0] bypass_ready;
  pkt_t         [NP-1:0] bypass;
  logic         [   0:0] oldest_valid;
  time_t        [   0:0] oldest_time;

  jm_parse #(
      .CFG(CFG)
  ) u_parse (
      .clk            (clk),
      .rst_n          (rst_n),
      .header_valid   (header_valid),
      .header         (header),
      .frame_end_valid(frame_end_valid),
      .frame_end      (frame_end),
      .lookup_valid   (lookup_valid),
      .lookup_ready   (lookup_ready),
      .lookup         (lookup),
      .bypass_valid   (bypass_valid),
      .bypass_ready   (bypass_ready),
      .bypass         (bypass),
      .oldest_valid   (oldest_valid),
      .oldest_time    (oldest_time)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Ingress model
  // ===========================================================================

  // Each frame sends its three header beats and then its frame end
  logic        [NP-1:0][IDS-1:0] pending;
  logic        [NP-1:0][IDS-1:0] id_busy;
  seq_t        [NP-1:0]          next_seq;
  int unsigned                   phase    [NP];
  int unsigned                   lookups;
  int unsigned                   bypasses;
  bit                            traffic;

  function automatic logic [BEAT_W-1:0] header_data(int unsigned index);
    logic [BEAT_W-1:0] data;
    data = {8{$urandom}};
    // Half the frames carry an IPv4 header with a TCP or UDP protocol
    if ((index == 0) && ($urandom_range(1) == 1)) begin
      data[12*8+:8] = 8'h08;
      data[13*8+:8] = 8'h00;
      data[14*8+:8] = 8'h45;
      data[23*8+:8] = $urandom_range(1) ? 8'd6 : 8'd17;
    end
    return data;
  endfunction

  always @(negedge clk) begin
    header_valid    <= '0;
    frame_end_valid <= '0;
    lookup_ready    <= traffic ? 1'($urandom_range(3) != 0) : 1'b1;
    bypass_ready    <= traffic ? NP'($urandom) : '1;
    for (int unsigned port = 0; port < NP; port++) begin
      if (!rst_n) begin
        phase[port] = 0;
      end else if (phase[port] < 3) begin
        if (traffic && ($urandom_range(3) != 0)) begin
          header_valid[port] <= 1'b1;
          header[port].index <= 2'(phase[port]);
          header[port].data  <= header_data(phase[port]);
          phase[port] = phase[port] + 1;
        end
      end else begin
        logic [$clog2(IDS)-1:0] id;
        logic                   found;
        found = 1'b0;
        id    = '0;
        for (int unsigned index = 0; index < IDS; index++) begin
          if (!found && !id_busy[port][index]) begin
            found = 1'b1;
            id    = $clog2(IDS)'(index);
          end
        end
        frame_end_valid[port]               <= 1'b1;
        frame_end[port]                     <= '0;
        frame_end[port].packet.arrival_time <= time_t'($time);
        frame_end[port].packet.length       <= len_t'($urandom_range(9600, 60));
        frame_end[port].packet.id           <= {PORT_W'(port), LOCAL_ID_W'(id)};
        frame_end[port].packet.seq          <= next_seq[port];
        if (found && !pending[port][next_seq[port][$clog2(
                IDS
            )-1:0]] && ($urandom_range(
                7
            ) != 0)) begin
          frame_end[port].accepted <= 1'b1;
          pending[port][next_seq[port][$clog2(IDS)-1:0]] = 1'b1;
          id_busy[port][id] = 1'b1;
          next_seq[port] = next_seq[port] + 1'b1;
        end
        phase[port] = 0;
      end
    end
  end

  // Packets leave on the lookup or bypass outputs
  always @(posedge clk) begin
    if (rst_n) begin
      if (lookup_valid[0] && lookup_ready[0]) begin
        pending[lookup[0].packet.id[LOCAL_ID_W]][lookup[0].packet.seq[$clog2(IDS)-1:0]] = 1'b0;
        id_busy[lookup[0].packet.id[LOCAL_ID_W]][lookup[0].packet.id[$clog2(IDS)-1:0]]  = 1'b0;
        lookups++;
      end
      for (int unsigned port = 0; port < NP; port++) begin
        if (bypass_valid[port] && bypass_ready[port]) begin
          pending[port][bypass[port].seq[$clog2(IDS)-1:0]] = 1'b0;
          id_busy[port][bypass[port].id[$clog2(IDS)-1:0]]  = 1'b0;
          bypasses++;
        end
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    rst_n    = 1'b0;
    traffic  = 1'b0;
    pending  = '0;
    id_busy  = '0;
    next_seq = '0;
    lookups  = 0;
    bypasses = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    $display("lookups %0d, bypasses %0d", lookups, bypasses);
    if (pending != '0) begin
      $display("FAIL: packets still waiting after the drain: %b", pending);
    end else if ((lookups == 0) || (bypasses == 0)) begin
      $display("FAIL: traffic did not reach both outputs");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_parse jm_parse_sva #(
    .CFG(CFG)
) u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .frame_end_valid(frame_end_valid),
    .frame_end      (frame_end),
    .lookup_valid   (lookup_valid[0]),
    .lookup_ready   (lookup_ready[0]),
    .lookup         (lookup[0]),
    .bypass_valid   (bypass_valid),
    .bypass_ready   (bypass_ready),
    .bypass         (bypass)
);
