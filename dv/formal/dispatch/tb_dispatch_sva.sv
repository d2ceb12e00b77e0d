// =============================================================================
// tb_dispatch_sva.sv : random flow cache and threads for the dispatch checker
// =============================================================================

module tb_dispatch_sva;
  import jm_pkg::*;

  localparam jm_cfg_t CFG = JM_CFG_PROOF;
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned LINES = CFG.num_slices * CFG.sets_per_slice * CFG.lines_per_set;
  localparam int unsigned PACKETS = NP * CFG.ids_per_port;
  localparam int unsigned LOCAL_BITS = $clog2(CFG.ids_per_port);
  localparam int unsigned THREADS = CFG.num_engines * CFG.threads_per_engine;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned DRAIN_CYCLES = 2000;

  logic                    clk;
  logic                    rst_n;

  block_cfg_t              cfg;
  logic           [   0:0] lookup_valid;
  logic           [   0:0] lookup_ready;
  lookup_resp_t   [   0:0] lookup;
  logic           [   0:0] line_event_valid;
  logic           [   0:0] line_event_ready;
  line_event_t    [   0:0] line_event;
  logic           [NP-1:0] bypass_valid;
  logic           [NP-1:0] bypass_ready;
  pkt_t           [NP-1:0] bypass;
  logic           [   0:0] context_req_valid;
  logic           [   0:0] context_req_ready;
  context_req_t   [   0:0] context_req;
  logic           [   0:0] context_resp_valid;
  context_resp_t  [   0:0] context_resp;
  logic           [   0:0] context_write_valid;
  logic           [   0:0] context_write_ready;
  context_write_t [   0:0] context_write;
  logic           [   0:0] handoff_valid;
  logic           [   0:0] handoff_ready;
  handoff_t       [   0:0] handoff;
  logic           [   0:0] retire_valid;
  logic           [   0:0] retire_ready;
  retire_t        [   0:0] retire;
  logic                    error_valid;
  logic                    error_ready;
  verdict_msg_t            error;
  logic                    stat_fill_error;
  logic                    stat_no_flow;

  jm_dispatch #(
      .CFG(CFG)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg),
      .lookup_valid       (lookup_valid),
      .lookup_ready       (lookup_ready),
      .lookup             (lookup),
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ===========================================================================
  // Flow cache model: fill outstanding, valid and references per line
  // ===========================================================================

  bit          pending      [  LINES];
  bit          valid        [  LINES];
  int unsigned refs         [  LINES];
  bit          id_busy      [PACKETS];
  bit          held         [  LINES];
  int unsigned held_index   [  LINES];
  int unsigned threads_busy;
  int unsigned flight;
  bit          traffic;
  int unsigned handoffs;
  int unsigned errors;

  function automatic pkt_id_t id_of(int unsigned index);
    return {PORT_W'(index >> LOCAL_BITS), LOCAL_ID_W'(index % CFG.ids_per_port)};
  endfunction

  function automatic int unsigned index_of(pkt_id_t id);
    return (32'(id[LOCAL_ID_W+:PORT_W]) << LOCAL_BITS) + 32'(id[LOCAL_BITS-1:0]);
  endfunction

  // New lookups, line events, responses and retirements
  always @(negedge clk) begin
    if (rst_n) begin
      context_req_ready   <= 1'($urandom_range(3) != 0);
      context_write_ready <= 1'($urandom_range(3) != 0);
      error_ready         <= 1'($urandom_range(3) != 0);
      handoff_ready       <= 1'((threads_busy < THREADS) && ($urandom_range(3) != 0));
      context_resp_valid  <= 1'((flight > 0) && ($urandom_range(2) == 0));
      context_resp        <= '0;
      if (!line_event_valid[0] && ($urandom_range(3) == 0)) begin
        int unsigned line;
        line = $urandom_range(LINES - 1);
        if (pending[line]) begin
          // The lookup that started the fill is taken before its event
          if (!(lookup_valid[0] && (32'(lookup[0].line) == line))) begin
            line_event[0].line  <= line_t'(line);
            line_event[0].kind  <= ($urandom_range(7) == 0) ? LINE_FILL_ERROR : LINE_FILL_DONE;
            line_event_valid[0] <= 1'b1;
          end
        end
      end
      if (!lookup_valid[0] && traffic && ($urandom_range(2) == 0)) begin
        int unsigned index;
        int unsigned line;
        index = $urandom_range(PACKETS - 1);
        line  = $urandom_range(LINES - 1);
        if (!id_busy[index]) begin
          if (valid[line] && !pending[line] && ($urandom_range(3) != 0)) begin
            lookup[0]            <= '0;
            lookup[0].line_valid <= 1'b1;
          end else if (pending[line] || (refs[line] == 0)) begin
            lookup[0]            <= '0;
            lookup[0].line_valid <= 1'b0;
            pending[line] = 1'b1;
            valid[line]   = 1'b0;
          end else begin
            index = PACKETS;
          end
          if (index < PACKETS) begin
            id_busy[index] = 1'b1;
            refs[line]++;
            lookup[0].packet.id           <= id_of(index);
            lookup[0].packet.arrival_time <= time_t'($time);
            lookup[0].line                <= line_t'(line);
            lookup_valid[0]               <= 1'b1;
          end
        end
      end
      if (!retire_valid[0] && ($urandom_range(3) == 0)) begin
        int unsigned line;
        line = $urandom_range(LINES - 1);
        if (held[line]) begin
          retire[0]          <= '0;
          retire[0].has_flow <= 1'b1;
          retire[0].line     <= line_t'(line);
          retire_valid[0]    <= 1'b1;
        end
      end
      for (int unsigned port = 0; port < NP; port++) begin
        if (!bypass_valid[port] && traffic && ($urandom_range(7) == 0)) begin
          int unsigned index;
          index = port * CFG.ids_per_port + $urandom_range(CFG.ids_per_port - 1);
          if (!id_busy[index]) begin
            id_busy[index] = 1'b1;
            bypass[port]       <= '0;
            bypass[port].id    <= id_of(index);
            bypass_valid[port] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (lookup_valid[0] && lookup_ready[0]) begin
        lookup_valid[0] <= 1'b0;
      end
      if (line_event_valid[0] && line_event_ready[0]) begin
        pending[line_event[0].line] = 1'b0;
        valid[line_event[0].line]   = (line_event[0].kind == LINE_FILL_DONE);
        line_event_valid[0] <= 1'b0;
      end
      if (context_req_valid[0] && context_req_ready[0]) begin
        flight++;
      end
      if (context_resp_valid[0]) begin
        flight--;
      end
      if (context_write_valid[0] && context_write_ready[0]) begin
        refs[context_write[0].line]--;
      end
      if (retire_valid[0] && retire_ready[0]) begin
        held[retire[0].line] = 1'b0;
        id_busy[held_index[retire[0].line]] = 1'b0;
        threads_busy--;
        retire_valid[0] <= 1'b0;
      end
      if (handoff_valid[0] && handoff_ready[0]) begin
        if (handoff[0].has_flow) begin
          held[handoff[0].line] = 1'b1;
          held_index[handoff[0].line] = index_of(handoff[0].packet.id);
          threads_busy++;
        end else begin
          id_busy[index_of(handoff[0].packet.id)] = 1'b0;
        end
        handoffs++;
      end
      for (int unsigned port = 0; port < NP; port++) begin
        if (bypass_valid[port] && bypass_ready[port]) begin
          bypass_valid[port] <= 1'b0;
        end
      end
      if (error_valid && error_ready) begin
        id_busy[index_of(error.packet.id)] = 1'b0;
        errors++;
      end
    end
  end

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    bit open;
    rst_n               = 1'b0;
    traffic             = 1'b0;
    cfg                 = '0;
    lookup_valid        = '0;
    lookup              = '0;
    line_event_valid    = '0;
    line_event          = '0;
    bypass_valid        = '0;
    bypass              = '0;
    context_req_ready   = '0;
    context_resp_valid  = '0;
    context_resp        = '0;
    context_write_ready = '0;
    handoff_ready       = '0;
    retire_valid        = '0;
    retire              = '0;
    error_ready         = 1'b0;
    threads_busy        = 0;
    flight              = 0;
    handoffs            = 0;
    errors              = 0;
    for (int unsigned line = 0; line < LINES; line++) begin
      pending[line]    = 1'b0;
      valid[line]      = 1'b0;
      refs[line]       = 0;
      held[line]       = 1'b0;
      held_index[line] = 0;
    end
    for (int unsigned index = 0; index < PACKETS; index++) begin
      id_busy[index] = 1'b0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    traffic = 1'b1;
    repeat (CYCLES) @(posedge clk);
    traffic = 1'b0;
    repeat (DRAIN_CYCLES) @(posedge clk);
    open = 1'b0;
    for (int unsigned index = 0; index < PACKETS; index++) begin
      open |= id_busy[index];
    end
    $display("hand-offs %0d, error verdicts %0d", handoffs, errors);
    if (open) begin
      $display("FAIL: packets still in dispatch or a thread after the drain");
    end else if ((handoffs == 0) || (errors == 0)) begin
      $display("FAIL: traffic did not reach hand-offs and error verdicts");
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule

bind jm_dispatch jm_dispatch_sva #(
    .CFG(CFG)
) u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .lookup_valid       (lookup_valid[0]),
    .lookup_ready       (lookup_ready[0]),
    .lookup             (lookup[0]),
    .line_event_valid   (line_event_valid[0]),
    .line_event_ready   (line_event_ready[0]),
    .line_event         (line_event[0]),
    .context_req_valid  (context_req_valid[0]),
    .context_req_ready  (context_req_ready[0]),
    .context_resp_valid (context_resp_valid[0]),
    .context_write_valid(context_write_valid[0]),
    .context_write_ready(context_write_ready[0]),
    .context_write      (context_write[0]),
    .handoff_valid      (handoff_valid[0]),
    .handoff_ready      (handoff_ready[0]),
    .handoff            (handoff[0]),
    .retire_valid       (retire_valid[0]),
    .retire_ready       (retire_ready[0]),
    .retire             (retire[0]),
    .error_valid        (error_valid),
    .error_ready        (error_ready),
    .error              (error)
);
