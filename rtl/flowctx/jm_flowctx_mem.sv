// =============================================================================
// jm_flowctx_mem.sv : flow memory AXI master and table clear
// =============================================================================

module jm_flowctx_mem
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG    = JM_CFG_FULL,
    localparam int unsigned NS     = CFG.num_slices,
    localparam int unsigned FILLS  = CFG.fill_entries / CFG.num_slices,
    localparam int unsigned FID_W  = (FILLS > 1) ? $clog2(FILLS) : 1,
    localparam int unsigned WRITES = CFG.writeback_entries,
    localparam int unsigned WID_W  = (WRITES > 1) ? $clog2(WRITES) : 1
) (
    input logic       clk,
    input logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // table base and size only
    input block_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Table clear
    input  logic table_clear,
    output logic clear_busy,
    output logic clear_done,

    // Slices
    input  logic          [   NS-1:0]            read_valid,
    output logic          [   NS-1:0]            read_ready,
    input  logic          [   NS-1:0][FID_W-1:0] read_id,
    input  bucket_t       [   NS-1:0]            read_bucket,
    output logic          [   NS-1:0]            fill_valid,
    input  logic          [   NS-1:0]            fill_ready,
    output fill_data_t                           fill,
    input  logic          [   NS-1:0]            write_valid,
    output logic          [   NS-1:0]            write_ready,
    input  record_write_t [   NS-1:0]            write,
    output logic          [   NS-1:0]            write_done_valid,
    output logic          [WID_W-1:0]            write_done_id,
    output logic          [   NS-1:0]            writeback_error,
    output stat_count_t                          bus_error,

    // Flow memory AXI4 master
    output logic [    MEM_ID_W-1:0] m_mem_awid,
    output logic [  AXI_ADDR_W-1:0] m_mem_awaddr,
    output logic [             7:0] m_mem_awlen,
    output logic [             2:0] m_mem_awsize,
    output logic [             1:0] m_mem_awburst,
    output logic                    m_mem_awvalid,
    input  logic                    m_mem_awready,
    output logic [  AXI_DATA_W-1:0] m_mem_wdata,
    output logic [AXI_DATA_W/8-1:0] m_mem_wstrb,
    output logic                    m_mem_wlast,
    output logic                    m_mem_wvalid,
    input  logic                    m_mem_wready,
    input  logic [    MEM_ID_W-1:0] m_mem_bid,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 tells SLVERR and DECERR from OKAY
    input  logic [             1:0] m_mem_bresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_mem_bvalid,
    output logic                    m_mem_bready,
    output logic [    MEM_ID_W-1:0] m_mem_arid,
    output logic [  AXI_ADDR_W-1:0] m_mem_araddr,
    output logic [             7:0] m_mem_arlen,
    output logic [             2:0] m_mem_arsize,
    output logic [             1:0] m_mem_arburst,
    output logic                    m_mem_arvalid,
    input  logic                    m_mem_arready,
    input  logic [    MEM_ID_W-1:0] m_mem_rid,
    input  logic [  AXI_DATA_W-1:0] m_mem_rdata,
    /* verilator lint_off UNUSEDSIGNAL */  // bit 1 tells SLVERR and DECERR from OKAY
    input  logic [             1:0] m_mem_rresp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    m_mem_rlast,
    input  logic                    m_mem_rvalid,
    output logic                    m_mem_rready
);

  // ===========================================================================
  // Sizes and encodings
  // ===========================================================================

  localparam int unsigned SLICE_IW = (NS > 1) ? $clog2(NS) : 1;
  localparam int unsigned SLICE_SLOTS = 1 << SLICE_IW;
  localparam int unsigned GATHER_BEAT_W = $clog2(FILL_BEATS);
  localparam logic [2:0] SIZE_64_BYTES = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [MEM_ID_W-1:0] CLEAR_ID = MEM_ID_W'(1) << (MEM_ID_W - 1);
  localparam int unsigned CLEAR_W = BUCKET_W + 1;

  // Write IDs: top bit set for clear bursts, else {slice, tracker entry}
  function automatic logic [SLICE_IW-1:0] id_slice(logic [MEM_ID_W-1:0] id, int unsigned low);
    if (NS > 1) begin
      return SLICE_IW'(id >> low);
    end else begin
      return '0;
    end
  endfunction

  // ===========================================================================
  // Slice ports padded to the index width
  // ===========================================================================

  // Entries past the last slice read as zero, so every index is in range
  logic          [SLICE_SLOTS-1:0][FID_W-1:0] read_id_slot;
  bucket_t       [SLICE_SLOTS-1:0]            read_bucket_slot;
  logic          [SLICE_SLOTS-1:0]            fill_ready_slot;
  record_write_t [SLICE_SLOTS-1:0]            write_slot;

  assign read_id_slot     = $bits(read_id_slot)'(read_id);
  assign read_bucket_slot = $bits(read_bucket_slot)'(read_bucket);
  assign fill_ready_slot  = $bits(fill_ready_slot)'(fill_ready);
  assign write_slot       = $bits(write_slot)'(write);

  // ===========================================================================
  // Read requests
  // ===========================================================================

  logic [      NS-1:0] read_grant;
  logic                read_grant_valid;
  logic [SLICE_IW-1:0] read_grant_index;
  logic                ar_valid_q;
  logic                ar_load;

  jm_rr_arb #(
      .N(NS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_valid),
      .advance    (ar_load && read_grant_valid),
      .grant      (read_grant),
      .grant_valid(read_grant_valid),
      .grant_index(read_grant_index)
  );

  logic [MEM_ID_W-1:0] read_tag;

  // Read IDs: {slice, fill entry}
  always_comb begin
    read_tag            = '0;
    read_tag[FID_W-1:0] = read_id_slot[read_grant_index];
    if (NS > 1) begin
      read_tag[FID_W+:SLICE_IW] = read_grant_index;
    end
  end

  assign ar_load    = !ar_valid_q || m_mem_arready;
  assign read_ready = ar_load ? read_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load) begin
      ar_valid_q <= read_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && read_grant_valid) begin
      m_mem_arid <= read_tag;
      m_mem_araddr <= cfg.table_base
                      + AXI_ADDR_W'({read_bucket_slot[read_grant_index], {BUCKET_BYTES_LOG2{1'b0}}});
    end
  end

  assign m_mem_arvalid = ar_valid_q;
  assign m_mem_arlen   = 8'(FILL_BEATS - 1);
  assign m_mem_arsize  = SIZE_64_BYTES;
  assign m_mem_arburst = BURST_INCR;

  // ===========================================================================
  // Read data
  // ===========================================================================

  // Each ID gathers its first beats in its own row of the part RAMs, one RAM
  // per beat, and the last beat reads them out. A beat is either written or,
  // as the last one, read, so single-port RAMs take one beat every cycle.
  localparam int unsigned TAG_W = FID_W + ((NS > 1) ? SLICE_IW : 0);
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned PART_BEATS = FILL_BEATS - 1;

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [GATHER_BEAT_W-1:0] beat_count_t;

  logic                                         running_q;
  logic                                         beat_taken;
  logic                                         beat_go;
  logic                                         beat_valid_q;
  tag_t                                         beat_tag_q;
  logic                                         beat_last_q;
  logic                                         beat_error_q;
  logic        [AXI_DATA_W-1:0]                 beat_data_q;
  beat_count_t [      TAGS-1:0]                 part_count_q;
  logic        [      TAGS-1:0]                 part_error_q;
  beat_count_t                                  beat_count;
  logic                                         beat_error;
  logic        [PART_BEATS-1:0]                 part_write;
  logic                                         part_read;
  logic        [PART_BEATS-1:0][AXI_DATA_W-1:0] part_data;
  logic                                         fill_full_q;
  tag_t                                         fill_tag_q;
  logic                                         fill_error_q;
  logic        [AXI_DATA_W-1:0]                 fill_last_q;
  logic        [  SLICE_IW-1:0]                 fill_slice;
  logic                                         fill_taken;

  // Beat register
  assign fill_slice   = id_slice(MEM_ID_W'(fill_tag_q), FID_W);
  assign fill_taken   = fill_full_q && fill_ready_slot[fill_slice];
  assign beat_go      = beat_valid_q && (!beat_last_q || !fill_full_q || fill_taken);
  assign m_mem_rready = running_q && (!beat_valid_q || beat_go);
  assign beat_taken   = m_mem_rvalid && m_mem_rready;
  assign beat_count   = part_count_q[beat_tag_q];
  assign beat_error   = part_error_q[beat_tag_q] || beat_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q <= 1'b0;
    end else if (beat_taken) begin
      beat_valid_q <= 1'b1;
    end else if (beat_go) begin
      beat_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken) begin
      beat_tag_q   <= tag_t'(m_mem_rid);
      beat_last_q  <= m_mem_rlast;
      beat_error_q <= m_mem_rresp[1];
      beat_data_q  <= m_mem_rdata;
    end
  end

  // Beat count and error of each ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_count_q <= '0;
      part_error_q <= '0;
    end else if (beat_go) begin
      part_count_q[beat_tag_q] <= beat_last_q ? '0 : beat_count + 1'b1;
      part_error_q[beat_tag_q] <= !beat_last_q && beat_error;
    end
  end

  // Part RAMs
  assign part_read = beat_go && beat_last_q;

  for (genvar beat = 0; beat < PART_BEATS; beat++) begin : g_part
    assign part_write[beat] = beat_go && !beat_last_q && (beat_count == beat_count_t'(beat));

    jm_ram_sp #(
        .DEPTH(TAGS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk  (clk),
        .req  (part_write[beat] || part_read),
        .we   (part_write[beat]),
        .addr (beat_tag_q),
        .wdata(beat_data_q),
        .rdata(part_data[beat])
    );
  end

  // Assembled bucket
  // The first beats stay on the RAM outputs, which hold until the next read.
  // No read is made while a bucket waits for its slice.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_full_q <= 1'b0;
    end else if (part_read) begin
      fill_full_q <= 1'b1;
    end else if (fill_taken) begin
      fill_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (part_read) begin
      fill_tag_q   <= beat_tag_q;
      fill_error_q <= beat_error;
      fill_last_q  <= beat_data_q;
    end
  end

  always_comb begin
    fill_valid = '0;
    fill_valid[fill_slice] = fill_full_q;
  end

  assign fill.id    = MEM_ID_W'(fill_tag_q[FID_W-1:0]);
  assign fill.error = fill_error_q;
  assign fill.data  = {fill_last_q, part_data};

  // ===========================================================================
  // Table clear
  // ===========================================================================

  logic               clear_active_q;
  logic [CLEAR_W-1:0] clear_next_q;
  logic [CLEAR_W-1:0] clear_buckets;
  logic [CLEAR_W-1:0] clear_owed_q;
  logic               clear_job;
  logic               clear_take;
  logic               clear_response;

  assign clear_buckets = CLEAR_W'(1) << (cfg.table_size_log2 - 5'd1);
  assign clear_job     = clear_active_q && (clear_next_q != clear_buckets);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_active_q <= 1'b0;
      clear_next_q   <= '0;
      clear_owed_q   <= '0;
      clear_done     <= 1'b0;
    end else begin
      clear_done <= 1'b0;
      if (!clear_active_q && table_clear) begin
        clear_active_q <= 1'b1;
        clear_next_q   <= '0;
      end
      if (clear_take) begin
        clear_next_q <= clear_next_q + 1'b1;
      end
      clear_owed_q <= clear_owed_q + CLEAR_W'(clear_take) - CLEAR_W'(clear_response);
      if (clear_active_q && !clear_job && (clear_owed_q == '0)) begin
        clear_active_q <= 1'b0;
        clear_done     <= 1'b1;
      end
    end
  end

  assign clear_busy = clear_active_q;

  // ===========================================================================
  // Write bursts
  // ===========================================================================

  logic [      NS-1:0] write_grant;
  logic                write_grant_valid;
  logic [SLICE_IW-1:0] write_grant_index;
  logic                job_active_q;
  logic                job_address_sent_q;
  logic                job_data_sent_q;
  logic                job_clear_q;
  logic [         1:0] job_beat_q;
  logic [RECORD_W-1:0] job_record_q;
  logic                job_load;
  logic                write_load;
  logic                job_last_beat;
  logic                job_finish;
  logic                address_taken;
  logic                data_taken;

  jm_rr_arb #(
      .N(NS)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (write_valid),
      .advance    (write_load),
      .grant      (write_grant),
      .grant_valid(write_grant_valid),
      .grant_index(write_grant_index)
  );

  logic [MEM_ID_W-1:0] write_tag;

  always_comb begin
    write_tag            = '0;
    write_tag[WID_W-1:0] = WID_W'(write_slot[write_grant_index].id);
    if (NS > 1) begin
      write_tag[WID_W+:SLICE_IW] = write_grant_index;
    end
  end

  assign address_taken = m_mem_awvalid && m_mem_awready;
  assign data_taken = m_mem_wvalid && m_mem_wready;
  assign job_last_beat = job_clear_q ? (job_beat_q == 2'(FILL_BEATS - 1))
                                     : (job_beat_q == 2'(RECORD_BEATS - 1));
  assign job_finish    = job_active_q && (job_address_sent_q || address_taken)
                       && (job_data_sent_q || (data_taken && job_last_beat));

  // A clear burst follows the last one in the same cycle. A write-back is
  // taken only when no job is active, a cycle after the last one ends, so
  // that the slices' write queues see no path from the AXI ready inputs.
  assign job_load = !job_active_q || job_finish;
  assign write_load = !job_active_q && !clear_job && write_grant_valid;
  assign clear_take = job_load && clear_job;
  assign write_ready = write_load ? write_grant : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active_q       <= 1'b0;
      job_address_sent_q <= 1'b0;
      job_data_sent_q    <= 1'b0;
      job_beat_q         <= '0;
      m_mem_wvalid       <= 1'b0;
    end else begin
      if (job_load) begin
        job_active_q       <= clear_job || write_load;
        job_address_sent_q <= 1'b0;
        job_data_sent_q    <= 1'b0;
        job_beat_q         <= '0;
        m_mem_wvalid       <= clear_job || write_load;
      end else begin
        if (address_taken) begin
          job_address_sent_q <= 1'b1;
        end
        if (data_taken) begin
          job_beat_q <= job_beat_q + 1'b1;
          if (job_last_beat) begin
            m_mem_wvalid    <= 1'b0;
            job_data_sent_q <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_load) begin
      job_clear_q <= clear_job;
      if (clear_job) begin
        m_mem_awid <= CLEAR_ID;
        m_mem_awaddr <= cfg.table_base
                        + AXI_ADDR_W'({clear_next_q[BUCKET_W-1:0], {BUCKET_BYTES_LOG2{1'b0}}});
        m_mem_awlen <= 8'(FILL_BEATS - 1);
        job_record_q <= '0;
      end else begin
        m_mem_awid   <= write_tag;
        m_mem_awaddr <= write_slot[write_grant_index].addr;
        m_mem_awlen  <= 8'(RECORD_BEATS - 1);
        job_record_q <= write_slot[write_grant_index].record;
      end
    end
  end

  assign m_mem_awvalid = job_active_q && !job_address_sent_q;
  assign m_mem_awsize = SIZE_64_BYTES;
  assign m_mem_awburst = BURST_INCR;
  assign m_mem_wdata   = job_beat_q[0] ? job_record_q[RECORD_W-1:AXI_DATA_W]
                                       : job_record_q[AXI_DATA_W-1:0];
  assign m_mem_wstrb = '1;
  assign m_mem_wlast = job_last_beat;

  // ===========================================================================
  // Write responses and errors
  // ===========================================================================

  logic [SLICE_IW-1:0] response_slice;
  logic                response_clear;
  logic                response_taken;

  // Responses are taken from the first cycle after reset, never during it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign m_mem_bready   = running_q;
  assign response_taken = m_mem_bvalid && running_q;
  assign response_clear = m_mem_bid[MEM_ID_W-1];
  assign response_slice = id_slice(m_mem_bid, WID_W);
  assign clear_response = response_taken && response_clear;
  assign write_done_id  = WID_W'(m_mem_bid);

  always_comb begin
    write_done_valid = '0;
    writeback_error  = '0;
    if (response_taken && !response_clear) begin
      write_done_valid[response_slice] = 1'b1;
      writeback_error[response_slice]  = m_mem_bresp[1];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_error <= '0;
    end else begin
      bus_error <= stat_count_t'(response_taken && m_mem_bresp[1])
          + stat_count_t'(part_read && beat_error);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_mem_arvalid && !m_mem_arready |=> m_mem_arvalid && $stable(
      m_mem_araddr
  ) && $stable(
      m_mem_arid
  ))
  else $error("%m: read address changed before it was taken");

  aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_mem_awvalid && !m_mem_awready |=> m_mem_awvalid && $stable(
      m_mem_awaddr
  ))
  else $error("%m: write address changed before it was taken");

  // Reads outstanding by ID
  logic [TAGS-1:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      if (beat_taken && m_mem_rlast) begin
        read_open_q[tag_t'(m_mem_rid)] <= 1'b0;
      end
      if (m_mem_arvalid && m_mem_arready) begin
        read_open_q[tag_t'(m_mem_arid)] <= 1'b1;
      end
    end
  end

  read_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_mem_arvalid && m_mem_arready |-> !read_open_q[tag_t'(m_mem_arid)])
  else $error("%m: read issued on an ID already outstanding");

  read_data_of_open_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_taken |-> (32'(m_mem_rid) < TAGS) && read_open_q[tag_t'(m_mem_rid)])
  else $error("%m: read data for ID %0h with no read outstanding", m_mem_rid);

  beats_within_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid_q && !beat_last_q |-> (beat_count < beat_count_t'(PART_BEATS)))
  else $error("%m: more beats than the burst for ID %0h", beat_tag_q);

  last_beat_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_valid_q && beat_last_q |-> (beat_count == beat_count_t'(PART_BEATS)))
  else $error("%m: last beat of ID %0h after %0d beats", beat_tag_q, beat_count);

  clear_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) clear_response |-> (clear_owed_q != '0))
  else $error("%m: clear response with no clear burst outstanding");
`endif

endmodule
