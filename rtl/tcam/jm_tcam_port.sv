// =============================================================================
// jm_tcam_port.sv : one search pipeline of the program store
// =============================================================================

module jm_tcam_port
  import jm_pkg::*;
#(
    parameter  int unsigned ENTRIES  = 512,
    parameter  type         key_t    = search_key_t,
    parameter  type         result_t = action_t,
    localparam int unsigned IW       = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Search
    input logic    search_valid,
    input key_t    search_key,
    input thread_t search_tag,

    // Entries
    input logic [ENTRIES-1:0]            entry_valid,
    input logic [ENTRIES-1:0][KEY_W-1:0] entry_value,
    input logic [ENTRIES-1:0][KEY_W-1:0] entry_mask,

    // Action copy update
    input logic             action_write,
    input logic    [IW-1:0] action_index,
    input result_t          action_data,

    // Searches that have not read their action yet
    output logic busy,

    // Result
    output logic                  result_valid,
    output thread_t               result_tag,
    output logic                  result_hit,
    output logic    [ENTRY_W-1:0] result_index,
    output result_t               result_action
);

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned LATENCY = 5;
  localparam int unsigned GROUP = (ENTRIES < 16) ? ENTRIES : 16;
  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned GW = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * GROUP;
  localparam int unsigned ACTION_BITS = $bits(result_t);

  // ===========================================================================
  // Stage 1: key register
  // ===========================================================================

  logic                key_valid_q;
  logic    [KEY_W-1:0] key_q;
  thread_t             key_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid_q <= 1'b0;
    end else begin
      key_valid_q <= search_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (search_valid) begin
      key_q     <= KEY_W'(search_key);
      key_tag_q <= search_tag;
    end
  end

  // ===========================================================================
  // Stage 2: match lines
  // ===========================================================================

  logic    [PADDED-1:0] match;
  logic                 match_valid_q;
  logic    [PADDED-1:0] match_q;
  thread_t              match_tag_q;

  always_comb begin
    match = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      match[entry] = entry_valid[entry] && (((key_q ^ entry_value[entry]) & entry_mask[entry]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_valid_q <= 1'b0;
    end else begin
      match_valid_q <= key_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (key_valid_q) begin
      match_q     <= match;
      match_tag_q <= key_tag_q;
    end
  end

  // ===========================================================================
  // Stage 3: lowest match in each group
  // ===========================================================================

  logic    [GROUPS-1:0]         group_hit;
  logic    [GROUPS-1:0][GW-1:0] group_index;
  logic                         group_valid_q;
  logic    [GROUPS-1:0]         group_hit_q;
  logic    [GROUPS-1:0][GW-1:0] group_index_q;
  thread_t                      group_tag_q;

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_hit[group]   = (match_q[group*GROUP+:GROUP] != '0);
      group_index[group] = '0;
      for (int lane = GROUP - 1; lane >= 0; lane--) begin
        if (match_q[group*GROUP+lane]) begin
          group_index[group] = GW'(lane);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= match_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (match_valid_q) begin
      group_hit_q   <= group_hit;
      group_index_q <= group_index;
      group_tag_q   <= match_tag_q;
    end
  end

  // ===========================================================================
  // Stage 4: lowest group
  // ===========================================================================

  logic                      hit;
  logic    [GROUP_SEL_W-1:0] hit_group;
  logic    [         GW-1:0] hit_lane;
  logic                      encode_valid_q;
  logic                      encode_hit_q;
  logic    [         IW-1:0] encode_index_q;
  thread_t                   encode_tag_q;

  always_comb begin
    hit       = (group_hit_q != '0);
    hit_group = '0;
    hit_lane  = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_hit_q[group]) begin
        hit_group = GROUP_SEL_W'(group);
        hit_lane  = group_index_q[group];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      encode_valid_q <= 1'b0;
      encode_hit_q   <= 1'b0;
    end else begin
      encode_valid_q <= group_valid_q;
      if (group_valid_q) begin
        encode_hit_q <= hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      encode_index_q <= IW'((32'(hit_group) * GROUP) + 32'(hit_lane));
      encode_tag_q   <= group_tag_q;
    end
  end

  // ===========================================================================
  // Stage 5: action read
  // ===========================================================================

  logic    [ACTION_BITS-1:0] action_rdata;
  logic                      result_valid_q;
  logic                      result_hit_q;
  logic    [         IW-1:0] result_index_q;
  thread_t                   result_tag_q;

  jm_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ACTION_BITS)
  ) u_action (
      .clk  (clk),
      .we   (action_write),
      .waddr(action_index),
      .wdata(ACTION_BITS'(action_data)),
      .re   (encode_valid_q && encode_hit_q),
      .raddr(encode_index_q),
      .rdata(action_rdata)
  );

  // The hit is a control output, so it leaves reset known
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
      result_hit_q   <= 1'b0;
    end else begin
      result_valid_q <= encode_valid_q;
      if (encode_valid_q) begin
        result_hit_q <= encode_hit_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (encode_valid_q) begin
      result_index_q <= encode_index_q;
      result_tag_q   <= encode_tag_q;
    end
  end

  assign result_valid = result_valid_q;
  assign result_tag   = result_tag_q;
  assign result_hit   = result_hit_q;

  always_comb begin
    result_index         = '0;
    result_index[IW-1:0] = result_index_q;
  end

  assign result_action = result_hit_q ? result_t'(action_rdata) : result_t'('0);

  assign busy = key_valid_q || match_valid_q || group_valid_q || encode_valid_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic [LATENCY-1:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[LATENCY-2:0], search_valid};
    end
  end

  fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid == issued_q[LATENCY-1])
  else $error("%m: result not %0d cycles after its search", LATENCY);

  tag_carried :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid |-> (result_tag == $past(
      search_tag, LATENCY
  )))
  else $error("%m: result tag differs from the search tag");

  no_action_write_under_search :
  assert property (@(posedge clk) disable iff (!rst_n) action_write |-> !busy)
  else $error("%m: action written while a search has not read it");

  search_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(search_valid))
  else $error("%m: search_valid unknown");
`endif

endmodule
