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
    input bank_t   search_bank,
    input thread_t search_tag,

    // Entries of both banks
    input logic [PROGRAM_BANKS-1:0][ENTRIES-1:0]            entry_valid,
    input logic [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] entry_value,
    input logic [PROGRAM_BANKS-1:0][ENTRIES-1:0][KEY_W-1:0] entry_mask,

    // Action copy update, bank in the top address bit
    input logic           action_write,
    input logic    [IW:0] action_address,
    input result_t        action_data,

    // Searches of each bank that have not read their action yet
    output logic [PROGRAM_BANKS-1:0] busy,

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
  localparam int unsigned BANKS = PROGRAM_BANKS;
  localparam int unsigned GROUP = (ENTRIES < 16) ? ENTRIES : 16;
  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned GW = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned PADDED = GROUPS * GROUP;
  localparam int unsigned ACTION_BITS = $bits(result_t);

  // ===========================================================================
  // Stage 1: key register of the named bank
  // ===========================================================================

  // One key register per bank, and a one-hot bank select that doubles as the
  // stage valid. A bank that no search names keeps its key, so its match
  // lines stay still.
  logic    [BANKS-1:0]            key_load;
  logic    [BANKS-1:0]            key_select_q;
  logic    [BANKS-1:0][KEY_W-1:0] key_q;
  thread_t                        key_tag_q;
  logic                           key_valid;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      key_load[bank] = search_valid && (search_bank == bank_t'(bank));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_select_q <= '0;
    end else begin
      key_select_q <= key_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (key_load[bank]) begin
        key_q[bank] <= KEY_W'(search_key);
      end
    end
    if (search_valid) begin
      key_tag_q <= search_tag;
    end
  end

  assign key_valid = (key_select_q != '0);

  // ===========================================================================
  // Stage 2: match lines of each bank
  // ===========================================================================

  logic    [BANKS-1:0][PADDED-1:0] match;
  logic    [BANKS-1:0]             match_select_q;
  logic    [BANKS-1:0][PADDED-1:0] match_q;
  thread_t                         match_tag_q;
  logic                            match_valid;

  always_comb begin
    match = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
        match[bank][entry] = entry_valid[bank][entry]
            && (((key_q[bank] ^ entry_value[bank][entry]) & entry_mask[bank][entry]) == '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_select_q <= '0;
    end else begin
      match_select_q <= key_select_q;
    end
  end

  // Each bank's match register loads only for a search of that bank
  always_ff @(posedge clk) begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      if (key_select_q[bank]) begin
        match_q[bank] <= match[bank];
      end
    end
    if (key_valid) begin
      match_tag_q <= key_tag_q;
    end
  end

  assign match_valid = (match_select_q != '0);

  // ===========================================================================
  // Stage 3: bank select and lowest match in each group
  // ===========================================================================

  // The named bank's lines are taken by an and-or ahead of the group
  // encoders. This stage has the shortest logic of the pipeline, so the
  // select costs no cycle.
  logic    [PADDED-1:0]         selected;
  logic    [GROUPS-1:0]         group_hit;
  logic    [GROUPS-1:0][GW-1:0] group_index;
  logic                         group_valid_q;
  bank_t                        group_bank_q;
  logic    [GROUPS-1:0]         group_hit_q;
  logic    [GROUPS-1:0][GW-1:0] group_index_q;
  thread_t                      group_tag_q;

  always_comb begin
    selected = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      selected |= match_q[bank] & {PADDED{match_select_q[bank]}};
    end
  end

  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      group_hit[group]   = (selected[group*GROUP+:GROUP] != '0);
      group_index[group] = '0;
      for (int lane = GROUP - 1; lane >= 0; lane--) begin
        if (selected[group*GROUP+lane]) begin
          group_index[group] = GW'(lane);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else begin
      group_valid_q <= match_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (match_valid) begin
      group_bank_q  <= match_select_q[1];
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
  bank_t                     encode_bank_q;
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
      encode_bank_q  <= group_bank_q;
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
      .DEPTH(BANKS * ENTRIES),
      .WIDTH(ACTION_BITS)
  ) u_action (
      .clk  (clk),
      .we   (action_write),
      .waddr(action_address),
      .wdata(ACTION_BITS'(action_data)),
      .re   (encode_valid_q && encode_hit_q),
      .raddr({encode_bank_q, encode_index_q}),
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

  // Busy per bank
  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      busy[bank] = key_select_q[bank] || match_select_q[bank]
          || (group_valid_q && (group_bank_q == bank_t'(bank)))
          || (encode_valid_q && (encode_bank_q == bank_t'(bank)));
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  logic  [LATENCY-1:0] issued_q;
  bank_t [LATENCY-1:0] issued_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q      <= '0;
      issued_bank_q <= '0;
    end else begin
      issued_q      <= {issued_q[LATENCY-2:0], search_valid};
      issued_bank_q <= {issued_bank_q[LATENCY-2:0], search_bank};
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

  action_of_named_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      encode_valid_q && encode_hit_q |-> (encode_bank_q == issued_bank_q[LATENCY-2]))
  else $error("%m: action read from the bank the search did not name");

  one_bank_at_key :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(key_select_q))
  else $error("%m: key stage holds searches of two banks");

  one_bank_at_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_select_q))
  else $error("%m: match stage holds searches of two banks");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    idle_bank_key_still :
    assert property (@(posedge clk) disable iff (!rst_n) !key_load[bank] |=> $stable(key_q[bank]))
    else $error("%m: key of bank %0d changed without a search of it", bank);
  end

  no_action_write_under_search :
  assert property (@(posedge clk) disable iff (!rst_n) action_write |-> !busy[action_address[IW]])
  else $error("%m: action written while a search of its bank has not read it");

  search_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(search_valid))
  else $error("%m: search_valid unknown");

  bank_known :
  assert property (@(posedge clk) disable iff (!rst_n) search_valid |-> !$isunknown(search_bank))
  else $error("%m: search_bank unknown");
`endif

endmodule
