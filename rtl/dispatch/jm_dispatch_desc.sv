// =============================================================================
// jm_dispatch_desc.sv : packet records shared by the dispatch slices
// =============================================================================

module jm_dispatch_desc
  import jm_pkg::*;
#(
    parameter  jm_cfg_t     CFG        = JM_CFG_FULL,
    parameter  type         record_t   = pkt_t,
    localparam int unsigned INDEX_BITS = $clog2(CFG.num_ports * CFG.ids_per_port),
    localparam type         index_t    = logic                                    [INDEX_BITS-1:0]
) (
    input logic clk,
    input logic rst_n,

    // Records written at arrival, per slice
    input  logic    [CFG.num_slices-1:0] write_valid,
    output logic    [CFG.num_slices-1:0] write_ready,
    input  index_t  [CFG.num_slices-1:0] write_index,
    input  record_t [CFG.num_slices-1:0] write_record,

    // Records read at hand-off and drain, per slice
    input  logic    [CFG.num_slices-1:0] read_valid,
    output logic    [CFG.num_slices-1:0] read_ready,
    input  index_t  [CFG.num_slices-1:0] read_index,
    output record_t [CFG.num_slices-1:0] read_record
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned NS = CFG.num_slices;
  localparam int unsigned BANKS = CFG.num_ports;
  localparam int unsigned DEPTH = CFG.ids_per_port;
  localparam int unsigned LOCAL_BITS = $clog2(DEPTH);
  localparam int unsigned BANK_BITS = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned COPIES = (NS > 1) ? 2 : 1;
  localparam int unsigned PORTS = BANKS * COPIES;
  localparam int unsigned BUFFER_DEPTH = 4;
  localparam int unsigned BUFFER_BITS = $clog2(BUFFER_DEPTH);
  localparam int unsigned SLICE_IW = (NS > 1) ? $clog2(NS) : 1;

  typedef logic [LOCAL_BITS-1:0] local_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [BUFFER_BITS-1:0] slot_t;

  typedef struct packed {
    index_t  index;
    record_t record;
  } entry_t;

  // The bank is the port field of the packet ID, above the local bits
  /* verilator lint_off UNUSEDSIGNAL */  // each helper takes the whole index
  function automatic bank_t bank_of(index_t index);
    if (BANKS > 1) begin
      return bank_t'(index >> LOCAL_BITS);
    end else begin
      return '0;
    end
  endfunction

  function automatic local_t local_of(index_t index);
    return index[LOCAL_BITS-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Write buffers
  // ===========================================================================

  // Two slices can write one bank in a cycle, so each slice queues its
  // writes here. A read of an index still queued in its own slice's buffer,
  // or granted and not yet written, is held back, because the record is not
  // in the RAM yet. Every record is written and read by the slice that owns
  // its line, so no other buffer can hold it.
  logic   [NS-1:0] head_valid;
  entry_t [NS-1:0] head;
  logic   [NS-1:0] head_pop;
  logic   [NS-1:0] pending;

  for (genvar slice = 0; slice < NS; slice++) begin : g_buffer

    entry_t                    entry_q         [BUFFER_DEPTH];
    logic   [BUFFER_DEPTH-1:0] held_q;
    slot_t                     head_q;
    slot_t                     tail_q;
    logic                      push;
    logic   [BUFFER_DEPTH-1:0] match;
    logic                      landing_q;
    index_t                    landing_index_q;

    assign write_ready[slice] = !held_q[tail_q];
    assign push               = write_valid[slice] && write_ready[slice];
    assign head_valid[slice]  = held_q[head_q];
    assign head[slice]        = entry_q[head_q];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= '0;
        head_q <= '0;
        tail_q <= '0;
      end else begin
        if (push) begin
          held_q[tail_q] <= 1'b1;
          tail_q         <= tail_q + 1'b1;
        end
        if (head_pop[slice]) begin
          held_q[head_q] <= 1'b0;
          head_q         <= head_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (push) begin
        entry_q[tail_q] <= '{index: write_index[slice], record: write_record[slice]};
      end
    end

    // The record granted last cycle is written to its bank in this one
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        landing_q <= 1'b0;
      end else begin
        landing_q <= head_pop[slice];
      end
    end

    always_ff @(posedge clk) begin
      if (head_pop[slice]) begin
        landing_index_q <= head[slice].index;
      end
    end

    // Hazard check against the queued and landing indexes
    always_comb begin
      for (int unsigned slot = 0; slot < BUFFER_DEPTH; slot++) begin
        match[slot] = held_q[slot] && (entry_q[slot].index == read_index[slice]);
      end
    end

    assign pending[slice] = (match != '0) || (landing_q && (landing_index_q == read_index[slice]));

  end

  // ===========================================================================
  // Banks
  // ===========================================================================

  // Each bank holds the records of one port in two copies, written together,
  // and each copy gives one read port. Writes and reads are granted
  // round-robin among the slices, so a read loses only when three or more
  // slices read one bank in the same cycle. A single slice never gets a
  // second read of a bank, so it has one copy only. Synthesis would
  // otherwise drop the second copy's RAMs, whose read data nothing uses.
  logic    [BANKS-1:0][    NS-1:0]         write_grant;
  logic    [BANKS-1:0]                     bank_write;
  index_t  [BANKS-1:0]                     bank_write_index;
  logic    [BANKS-1:0][    NS-1:0]         read_request;
  logic    [BANKS-1:0][COPIES-1:0][NS-1:0] read_grant;
  record_t [BANKS-1:0][COPIES-1:0]         copy_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank

    logic                  write_request_valid;
    logic   [      NS-1:0] write_request;
    entry_t                write_entry;
    logic                  write_q;
    entry_t                write_entry_q;
    logic   [      NS-1:0] first_request;
    logic   [      NS-1:0] first_grant;
    logic   [  COPIES-1:0] read_enable;
    local_t [  COPIES-1:0] read_address;
    // The one-hot grants select, the indexes are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic   [SLICE_IW-1:0] write_grant_index;
    logic   [SLICE_IW-1:0] first_grant_index;
    /* verilator lint_on UNUSEDSIGNAL */

    // Write arbitration
    always_comb begin
      for (int unsigned slice = 0; slice < NS; slice++) begin
        write_request[slice] = head_valid[slice] && (bank_of(head[slice].index) == bank_t'(bank));
      end
    end

    jm_rr_arb #(
        .N(NS)
    ) u_write_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (write_request),
        .advance    (1'b1),
        .grant      (write_grant[bank]),
        .grant_valid(write_request_valid),
        .grant_index(write_grant_index)
    );

    always_comb begin
      write_entry = '0;
      for (int unsigned slice = 0; slice < NS; slice++) begin
        if (write_grant[bank][slice]) begin
          write_entry |= head[slice];
        end
      end
    end

    // The granted write is registered ahead of the RAM, whose address and
    // data pins load every tile of both copies
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_q <= 1'b0;
      end else begin
        write_q <= write_request_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (write_request_valid) begin
        write_entry_q <= write_entry;
      end
    end

    assign bank_write[bank]       = write_q;
    assign bank_write_index[bank] = write_entry_q.index;

    // Read arbitration, the first copy's, then the second's over the others
    always_comb begin
      for (int unsigned slice = 0; slice < NS; slice++) begin
        first_request[slice] = read_valid[slice] && !pending[slice] &&
            (bank_of(read_index[slice]) == bank_t'(bank));
      end
    end

    jm_rr_arb #(
        .N(NS)
    ) u_first_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (first_request),
        .advance    (1'b1),
        .grant      (first_grant),
        .grant_valid(read_enable[0]),
        .grant_index(first_grant_index)
    );

    assign read_request[bank]  = first_request;
    assign read_grant[bank][0] = first_grant;

    if (COPIES > 1) begin : g_second
      logic [      NS-1:0] second_request;
      logic [      NS-1:0] second_grant;
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SLICE_IW-1:0] second_grant_index;
      /* verilator lint_on UNUSEDSIGNAL */

      assign second_request = first_request & ~first_grant;

      jm_rr_arb #(
          .N(NS)
      ) u_second_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .request    (second_request),
          .advance    (1'b1),
          .grant      (second_grant),
          .grant_valid(read_enable[1]),
          .grant_index(second_grant_index)
      );

      assign read_grant[bank][1] = second_grant;
    end

    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy

      always_comb begin
        read_address[copy] = '0;
        for (int unsigned slice = 0; slice < NS; slice++) begin
          if (read_grant[bank][copy][slice]) begin
            read_address[copy] |= local_of(read_index[slice]);
          end
        end
      end

      jm_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH($bits(record_t))
      ) u_copy (
          .clk  (clk),
          .we   (write_q),
          .waddr(local_of(write_entry_q.index)),
          .wdata(write_entry_q.record),
          .re   (read_enable[copy]),
          .raddr(read_address[copy]),
          .rdata(copy_rdata[bank][copy])
      );

    end

  end

  // ===========================================================================
  // Grants and read data
  // ===========================================================================

  // A slice's read port of the last cycle, one-hot over bank and copy
  logic [NS-1:0][PORTS-1:0] port_of;
  logic [NS-1:0][PORTS-1:0] port_q;

  always_comb begin
    for (int unsigned slice = 0; slice < NS; slice++) begin
      head_pop[slice] = 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        head_pop[slice] |= write_grant[bank][slice];
        for (int unsigned copy = 0; copy < COPIES; copy++) begin
          port_of[slice][bank*COPIES+copy] = read_grant[bank][copy][slice];
        end
      end
      read_ready[slice] = (port_of[slice] != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NS; slice++) begin
        if (read_ready[slice]) begin
          port_q[slice] <= port_of[slice];
        end
      end
    end
  end

  // Records return one cycle after the grant and are valid for that cycle
  always_comb begin
    for (int unsigned slice = 0; slice < NS; slice++) begin
      read_record[slice] = '0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        for (int unsigned copy = 0; copy < COPIES; copy++) begin
          if (port_q[slice][bank*COPIES+copy]) begin
            read_record[slice] |= copy_rdata[bank][copy];
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  localparam int unsigned IDS = BANKS * DEPTH;

  // Records taken and not yet in the RAM, kept as a testbench-style model
  // with blocking writes
  bit queued[IDS];

  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned index = 0; index < IDS; index++) begin
        queued[index] = 1'b0;
      end
    end else begin
      for (int unsigned slice = 0; slice < NS; slice++) begin
        if (read_valid[slice] && read_ready[slice]) begin
          assert (!queued[read_index[slice]])
          else
            $error("%m: slice %0d read record %0d before it was written", slice, read_index[slice]);
        end
      end
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        if (bank_write[bank]) begin
          queued[bank_write_index[bank]] = 1'b0;
        end
      end
      for (int unsigned slice = 0; slice < NS; slice++) begin
        if (write_valid[slice] && write_ready[slice]) begin
          // One outstanding write an index, so writes of one index keep order
          assert (!queued[write_index[slice]])
          else $error("%m: record %0d written again before its last write", write_index[slice]);
          queued[write_index[slice]] = 1'b1;
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  for (genvar slice = 0; slice < NS; slice++) begin : g_slice_checks
    one_read_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(port_of[slice]))
    else $error("%m: slice %0d granted two read ports", slice);

    read_only_when_asked :
    assert property (@(posedge clk) disable iff (!rst_n) read_ready[slice] |-> read_valid[slice])
    else $error("%m: slice %0d granted a read it did not ask for", slice);

    // Round-robin serves a waiting head within one turn of the slices
    int unsigned wait_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= 0;
      end else begin
        wait_q <= (head_valid[slice] && !head_pop[slice]) ? wait_q + 1 : 0;
      end
    end

    write_within_turn :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < NS)
    else $error("%m: slice %0d write waited %0d cycles", slice, wait_q);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    // Both copies of a bank are used whenever two slices read it
    reads_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
        read_grant[bank]
    ) == (($countones(
        read_request[bank]
    ) < COPIES) ? $countones(
        read_request[bank]
    ) : COPIES))
    else $error("%m: bank %0d left a read port idle", bank);
  end
`endif

endmodule
