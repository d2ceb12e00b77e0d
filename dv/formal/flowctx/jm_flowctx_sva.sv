// =============================================================================
// jm_flowctx_sva.sv : fill-per-bucket properties as concurrent assertions
// =============================================================================

// Bound into jm_flowctx at the proof size, with the memory ports of one
// table of four buckets. Assumptions of the proof are checked here as
// assertions on the stimulus.
module jm_flowctx_sva
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_PROOF
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            lookup_valid,
    input logic                            lookup_ready,
    input logic                            result_valid,
    input logic                            result_ready,
    input lookup_resp_t                    result,
    input logic                            line_event_valid,
    input logic                            line_event_ready,
    input line_event_t                     line_event,
    input logic                            context_write_valid,
    input logic                            context_write_ready,
    input context_write_t                  context_write,
    input logic           [  MEM_ID_W-1:0] m_mem_awid,
    input logic           [AXI_ADDR_W-1:0] m_mem_awaddr,
    input logic                            m_mem_awvalid,
    input logic                            m_mem_awready,
    input logic                            m_mem_wlast,
    input logic                            m_mem_wvalid,
    input logic                            m_mem_wready,
    input logic           [  MEM_ID_W-1:0] m_mem_bid,
    input logic                            m_mem_bvalid,
    input logic                            m_mem_bready,
    input logic           [  MEM_ID_W-1:0] m_mem_arid,
    input logic           [AXI_ADDR_W-1:0] m_mem_araddr,
    input logic                            m_mem_arvalid,
    input logic                            m_mem_arready,
    input logic           [  MEM_ID_W-1:0] m_mem_rid,
    input logic                            m_mem_rlast,
    input logic                            m_mem_rvalid,
    input logic                            m_mem_rready
);

  logic lookup_room;
  logic release_of_free_reference;
  logic response_of_open_read;
  logic response_of_open_write;
  logic read_fire;
  logic read_id_in_range;
  logic read_id_free;
  logic one_fill_per_bucket;
  logic fill_after_bucket_writes;
  logic write_fire;
  logic write_id_in_range;

  jm_flowctx_shadow #(
      .CFG(CFG)
  ) u_shadow (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .lookup_valid             (lookup_valid),
      .lookup_ready             (lookup_ready),
      .result_valid             (result_valid),
      .result_ready             (result_ready),
      .result                   (result),
      .line_event_valid         (line_event_valid),
      .line_event_ready         (line_event_ready),
      .line_event               (line_event),
      .context_write_valid      (context_write_valid),
      .context_write_ready      (context_write_ready),
      .context_write            (context_write),
      .awid                     (m_mem_awid),
      .awaddr                   (m_mem_awaddr),
      .awvalid                  (m_mem_awvalid),
      .awready                  (m_mem_awready),
      .wlast                    (m_mem_wlast),
      .wvalid                   (m_mem_wvalid),
      .wready                   (m_mem_wready),
      .bid                      (m_mem_bid),
      .bvalid                   (m_mem_bvalid),
      .bready                   (m_mem_bready),
      .arid                     (m_mem_arid),
      .araddr                   (m_mem_araddr),
      .arvalid                  (m_mem_arvalid),
      .arready                  (m_mem_arready),
      .rid                      (m_mem_rid),
      .rlast                    (m_mem_rlast),
      .rvalid                   (m_mem_rvalid),
      .rready                   (m_mem_rready),
      .lookup_room              (lookup_room),
      .release_of_free_reference(release_of_free_reference),
      .response_of_open_read    (response_of_open_read),
      .response_of_open_write   (response_of_open_write),
      .read_fire                (read_fire),
      .read_id_in_range         (read_id_in_range),
      .read_id_free             (read_id_free),
      .one_fill_per_bucket      (one_fill_per_bucket),
      .fill_after_bucket_writes (fill_after_bucket_writes),
      .write_fire               (write_fire),
      .write_id_in_range        (write_id_in_range)
  );

  // ===========================================================================
  // Dispatch and memory contract
  // ===========================================================================

  lookup_within_packet_pool :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid |-> lookup_room)
  else $error("%m: lookup with every packet ID in use");

  release_of_released_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      context_write_valid |-> release_of_free_reference)
  else $error("%m: release of line %0d without a free reference", context_write.line);

  read_response_of_open_read :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_rvalid |-> response_of_open_read)
  else $error("%m: read beat for ID %0h out of its burst", m_mem_rid);

  write_response_of_open_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_mem_bvalid |-> response_of_open_write)
  else $error("%m: write response for ID %0h before its data", m_mem_bid);

  // ===========================================================================
  // Properties
  // ===========================================================================

  fill_id_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> read_id_in_range)
  else $error("%m: fill ID %0h or address %0h outside the proof table", m_mem_arid, m_mem_araddr);

  fill_id_not_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> read_id_free)
  else $error("%m: fill ID %0h reused before its data returned", m_mem_arid);

  at_most_one_fill_per_bucket :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> one_fill_per_bucket)
  else $error("%m: second fill of bucket at %0h", m_mem_araddr);

  no_fill_during_bucket_write :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> fill_after_bucket_writes)
  else $error("%m: fill of bucket at %0h while a write to it is out", m_mem_araddr);

  write_id_in_range_only :
  assert property (@(posedge clk) disable iff (!rst_n) write_fire |-> write_id_in_range)
  else $error("%m: write ID %0h or address %0h outside the proof table", m_mem_awid, m_mem_awaddr);

endmodule
