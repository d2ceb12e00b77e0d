// =============================================================================
// jm_flowctx_sets.sv : tag and set state RAMs with forwarding
// =============================================================================

module jm_flowctx_sets
  import jm_pkg::*;
  import jm_flowctx_pkg::*;
#(
    parameter  jm_cfg_t     CFG          = JM_CFG_FULL,
    parameter  type         op_t         = logic,
    parameter  type         line_state_t = logic,
    parameter  type         visit_t      = logic,
    localparam int unsigned SETS         = CFG.sets_per_slice,
    localparam int unsigned SET_BITS     = $clog2(SETS),
    localparam int unsigned LINES        = CFG.lines_per_set,
    localparam int unsigned LINE_BITS    = $clog2(LINES)
) (
    input logic clk,
    input logic rst_n,

    input time_t reference_time,

    // Start-up walk of the set RAMs
    input logic                init_busy,
    input logic [SET_BITS-1:0] init_set,

    // Stage A, and lookups replayed by stage C
    input logic a_valid,
    input op_t  a_op,
    input logic lookup_fail,

    // Returned bucket at the head of its queue
    input flow_record_t [1:0] head_record,

    // Ops in stages B and C
    output logic                     b_valid,
    output op_kind_e                 b_kind,
    output logic     [ SET_BITS-1:0] b_set,
    output logic     [LINE_BITS-1:0] b_line,
    output logic                     c_valid,
    output op_t                      c_op,

    // Forwarded set of stage C
    output line_state_t [LINES-1:0]      cur,
    output visit_t                       cur_visit,
    output logic        [LINES-1:0]      line_hit,
    output flow_key_t   [LINES-1:0]      line_key,
    output logic        [LINES-1:0][1:0] fill_equal,
    output logic        [      1:0]      fill_expired,

    // Decision of stage C
    input line_state_t [LINES-1:0] nxt,
    input visit_t                  nxt_visit,
    input logic        [LINES-1:0] tag_write
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef logic [SET_BITS-1:0] set_index_t;
  typedef line_state_t [LINES-1:0] set_state_t;

  typedef struct packed {
    op_t                              op;
    logic [LINES-1:0][FLOW_KEY_W-1:0] tags;
    logic [LINES-1:0]                 tag_equal;
    logic [LINES-1:0][1:0]            fill_equal;
    logic                             equal_newer;
    logic                             equal_older;
    logic [1:0]                       fill_expired;
  } compare_t;

  typedef struct packed {
    set_index_t       set;
    set_state_t       state;
    visit_t           visit;
    logic [LINES-1:0] alloc;
    flow_key_t        key;
  } set_write_t;

  typedef struct packed {
    set_index_t       set;
    logic [LINES-1:0] alloc;
    flow_key_t        key;
  } tag_write_t;

  // ===========================================================================
  // Stage registers
  // ===========================================================================

  op_t      b_q;
  compare_t c_q;
  compare_t b_next;
  logic     b_valid_q;
  logic     c_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid && !(lookup_fail && (a_op.kind == OP_LOOKUP));
      c_valid_q <= b_valid_q && !(lookup_fail && (b_q.kind == OP_LOOKUP));
    end
  end

  always_ff @(posedge clk) begin
    b_q <= a_op;
    c_q <= b_next;
  end

  assign b_valid      = b_valid_q;
  assign b_kind       = b_q.kind;
  assign b_set        = b_q.set;
  assign b_line       = b_q.line;
  assign c_valid      = c_valid_q;
  assign c_op         = c_q.op;
  assign fill_equal   = c_q.fill_equal;
  assign fill_expired = c_q.fill_expired;

  // ===========================================================================
  // Tag RAMs, one per line of a set, read in stage A
  // ===========================================================================

  logic [LINES-1:0][FLOW_KEY_W-1:0] tag_rdata;

  for (genvar way = 0; way < LINES; way++) begin : g_tag
    jm_ram_1r1w #(
        .DEPTH(SETS),
        .WIDTH(FLOW_KEY_W)
    ) u_tag (
        .clk  (clk),
        .we   (tag_write[way]),
        .waddr(c_q.op.set),
        .wdata(c_q.op.lookup.key),
        .re   (a_valid),
        .raddr(a_op.set),
        .rdata(tag_rdata[way])
    );
  end

  // ===========================================================================
  // Stage B: key compares
  // ===========================================================================

  set_write_t w1_q;
  tag_write_t w2_q;
  logic       w1_valid_q;
  logic       w2_valid_q;
  flow_key_t  compare_key;

  assign compare_key = (b_q.kind == OP_LOOKUP) ? b_q.lookup.key : head_record[0].key;

  always_comb begin
    b_next.op   = b_q;
    b_next.tags = tag_rdata;
    for (int way = 0; way < LINES; way++) begin
      b_next.tag_equal[way]     = (tag_rdata[way] == compare_key);
      b_next.fill_equal[way][0] = (tag_rdata[way] == head_record[0].key);
      b_next.fill_equal[way][1] = (tag_rdata[way] == head_record[1].key);
    end
    b_next.equal_newer = (b_q.lookup.key == c_q.op.lookup.key);
    b_next.equal_older = (b_q.lookup.key == w1_q.key);
    for (int way = 0; way < 2; way++) begin
      b_next.fill_expired[way] =
          has_expired(reference_time, head_record[way].last_seen, head_record[way].ctx.timeout);
    end
  end

  // Set state RAMs, read in stage B and written in stage C
  set_state_t state_rdata;
  logic       state_write;
  set_index_t state_waddr;
  set_state_t state_wdata;
  visit_t     visit_rdata;
  visit_t     visit_wdata;

  jm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(set_state_t))
  ) u_state (
      .clk  (clk),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(state_wdata),
      .re   (b_valid_q),
      .raddr(b_q.set),
      .rdata(state_rdata)
  );

  jm_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(visit_t))
  ) u_visit (
      .clk  (clk),
      .we   (state_write),
      .waddr(state_waddr),
      .wdata(visit_wdata),
      .re   (b_valid_q),
      .raddr(b_q.set),
      .rdata(visit_rdata)
  );

  // ===========================================================================
  // Stage C: forwarding
  // ===========================================================================

  logic [LINES-1:0] tag_hit;

  // State from the write one cycle back, tags from up to two
  always_comb begin
    cur       = state_rdata;
    cur_visit = visit_rdata;
    if (w1_valid_q && (w1_q.set == c_q.op.set)) begin
      cur       = w1_q.state;
      cur_visit = w1_q.visit;
    end
    for (int way = 0; way < LINES; way++) begin
      tag_hit[way]  = c_q.tag_equal[way];
      line_key[way] = c_q.tags[way];
      if (w1_valid_q && (w1_q.set == c_q.op.set) && w1_q.alloc[way]) begin
        tag_hit[way]  = c_q.equal_newer;
        line_key[way] = w1_q.key;
      end else if (w2_valid_q && (w2_q.set == c_q.op.set) && w2_q.alloc[way]) begin
        tag_hit[way]  = c_q.equal_older;
        line_key[way] = w2_q.key;
      end
      line_hit[way] = tag_hit[way] && (cur[way].valid || cur[way].pending);
    end
  end

  // ===========================================================================
  // Set writes and the forwarding registers
  // ===========================================================================

  always_comb begin
    if (init_busy) begin
      state_write = 1'b1;
      state_waddr = init_set;
      state_wdata = '0;
      visit_wdata = '0;
    end else begin
      state_write = c_valid_q;
      state_waddr = c_q.op.set;
      state_wdata = nxt;
      visit_wdata = nxt_visit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q <= 1'b0;
      w2_valid_q <= 1'b0;
    end else begin
      w1_valid_q <= c_valid_q;
      w2_valid_q <= w1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    w1_q.set   <= c_q.op.set;
    w1_q.state <= nxt;
    w1_q.visit <= nxt_visit;
    w1_q.alloc <= tag_write;
    w1_q.key   <= c_q.op.lookup.key;
    w2_q.set   <= w1_q.set;
    w2_q.alloc <= w1_q.alloc;
    w2_q.key   <= w1_q.key;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The start-up walk owns the set RAMs
  walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(init_busy && (a_valid || b_valid_q || c_valid_q)))
  else $error("%m: op in the set pipeline during the start-up walk");

  tags_written_by_lookups :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (tag_write != '0) |-> c_valid_q && (c_q.op.kind == OP_LOOKUP) && $onehot(
      tag_write
  ))
  else $error("%m: tag written by an op other than one lookup");

  one_line_per_flow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && (c_q.op.kind == OP_LOOKUP) |-> $onehot0(
      line_hit
  ))
  else $error("%m: flow held by two lines of set %0d", c_q.op.set);

`ifndef FORMAL
  // A set walked after reset or a clear is read back empty by its first op.
  // The set marks start from the walk, so this is left out of proofs.
  logic [SETS-1:0] walked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walked_q <= '0;
    end else if (init_busy) begin
      walked_q[init_set] <= 1'b1;
    end else if (c_valid_q) begin
      walked_q[c_q.op.set] <= 1'b0;
    end
  end

  logic walked_set_has_line;

  always_comb begin
    walked_set_has_line = 1'b0;
    for (int way = 0; way < LINES; way++) begin
      if (cur[way].valid || cur[way].pending || cur[way].dirty || (cur[way].refs != '0)) begin
        walked_set_has_line = 1'b1;
      end
    end
  end

  walked_set_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
                   c_valid_q && walked_q[c_q.op.set] |-> !walked_set_has_line)
  else $error("%m: line of set %0d outlived the set walk", c_q.op.set);
`endif
`endif

endmodule
