// =============================================================================
// jm_flowctx_data.sv : context data stages D to F of one slice
// =============================================================================

module jm_flowctx_data
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG       = JM_CFG_FULL,
    parameter  type         late_t    = logic,
    localparam int unsigned SETS      = CFG.sets_per_slice,
    localparam int unsigned LINES     = CFG.lines_per_set,
    localparam int unsigned SLOTS     = SETS * LINES,
    localparam int unsigned SLOT_BITS = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,

    // From stage C
    input logic       c_valid,
    input late_t      c_late,
    input slot_data_t c_wdata,

    // Returned bucket, for records of ways ended by a fill
    input flow_record_t [1:0] head_record,

    // Ops in stages D to F
    output logic     d_valid,
    output op_kind_e d_kind,
    output logic     e_valid,
    output op_kind_e e_kind,
    output logic     f_valid,
    output op_kind_e f_kind,

    // Data RAM read port of the context reads
    output logic                       context_read_free,
    input  logic                       context_read_valid,
    input  logic       [SLOT_BITS-1:0] context_read_slot,
    output slot_data_t                 context_read_data,
    output logic                       d_write,
    output logic       [SLOT_BITS-1:0] d_slot,

    // Flow-end records and writes
    output logic             end_push,
    output flow_end_record_t end_record,
    output logic             write_push,
    output record_write_t    write_entry,

    // Pass ends and line aging
    output logic                 pass_done,
    output logic                 pass_final,
    output logic                 pass_resolved,
    output logic                 age_request,
    output logic [SLOT_BITS-1:0] age_slot,

    // Statistics
    output logic stat_flow_end
);

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  late_t      d_q;
  slot_data_t d_wdata_q;
  late_t      e_q;
  // Stage F keeps the fields of earlier stages it does not read
  /* verilator lint_off UNUSEDSIGNAL */
  late_t      f_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       d_valid_q;
  logic       e_valid_q;
  logic       f_valid_q;
  slot_data_t data_rdata;
  line_data_t f_data_q;
  time_t      f_age_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    d_q       <= c_late;
    d_wdata_q <= c_wdata;
    e_q       <= d_q;
    f_q       <= e_q;
    f_data_q  <= data_rdata.data;
    f_age_q   <= e_q.arrival - data_rdata.data.last_seen;
  end

  assign d_valid = d_valid_q;
  assign d_kind  = d_q.kind;
  assign e_valid = e_valid_q;
  assign e_kind  = e_q.kind;
  assign f_valid = f_valid_q;
  assign f_kind  = f_q.kind;

  // ===========================================================================
  // Context data RAM
  // ===========================================================================

  // Stage D reads first, and context reads take the read port when it is free
  logic d_read;

  assign d_read            = d_valid_q && d_q.data_read;
  assign d_write           = d_valid_q && d_q.data_write;
  assign d_slot            = d_q.slot;
  assign context_read_free = !d_read;
  assign context_read_data = data_rdata;

  jm_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(slot_data_t))
  ) u_data (
      .clk  (clk),
      .we   (d_write),
      .waddr(d_q.slot),
      .wdata(d_wdata_q),
      .re   (d_read || context_read_valid),
      .raddr(d_read ? d_q.slot : context_read_slot),
      .rdata(data_rdata)
  );

  // ===========================================================================
  // Stage F: line age
  // ===========================================================================

  logic         f_age_over;
  flow_record_t f_record;
  line_data_t   f_fill_data;

  assign f_age_over = f_age_q > {{(TIME_W - TIMEOUT_W) {1'b0}}, f_data_q.ctx.timeout};

  // ===========================================================================
  // Stage F: flow-end records
  // ===========================================================================

  assign f_fill_data = '{
          last_seen: head_record[f_q.end_way].last_seen,
          program_number: head_record[f_q.end_way].program_number,
          ctx: head_record[f_q.end_way].ctx
      };

  always_comb begin
    end_push   = 1'b0;
    end_record = '0;
    if (f_valid_q && (f_q.end_source == END_FROM_LINE)) begin
      end_push   = 1'b1;
      end_record = make_flow_end(f_q.key, f_q.bucket, f_q.way, f_data_q, f_q.end_reason);
    end else if (f_valid_q && (f_q.end_source == END_FROM_FILL)) begin
      end_push = 1'b1;
      end_record = make_flow_end(head_record[f_q.end_way].key, f_q.bucket, f_q.end_way, f_fill_data,
                                 f_q.end_reason);
    end
  end

  // ===========================================================================
  // Stage F: write-backs
  // ===========================================================================

  always_comb begin
    f_record                = '0;
    f_record.valid          = 1'b1;
    f_record.program_number = f_data_q.program_number;
    f_record.key            = f_q.key;
    f_record.last_seen      = f_data_q.last_seen;
    f_record.ctx            = f_data_q.ctx;
    write_push              = f_valid_q && (f_q.write_source != WRITE_NONE);
    write_entry.id          = MEM_ID_W'(f_q.write_id);
    write_entry.addr        = f_q.write_addr;
    write_entry.record      = (f_q.write_source == WRITE_LINE) ? RECORD_W'(f_record) : '0;
  end

  // ===========================================================================
  // Stage F: pass ends and line aging
  // ===========================================================================

  assign pass_done     = f_valid_q && (f_q.kind == OP_PASS);
  assign pass_final    = f_q.pass_final;
  assign pass_resolved = f_q.pass_resolved;
  assign age_request   = f_valid_q && f_q.age_check && f_age_over;
  assign age_slot      = f_q.slot;

  // ===========================================================================
  // Statistics
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_flow_end <= 1'b0;
    end else begin
      stat_flow_end <= end_push;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) d_valid_q |-> !(d_q.data_read && d_q.data_write))
  else $error("%m: stage D reads and writes the data RAM at once");

  // A line context read for aging always has a last-seen time
  age_check_not_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) f_valid_q && f_q.age_check |-> !f_q.fresh)
  else $error("%m: aging check of a line with a new context");
`endif

endmodule
