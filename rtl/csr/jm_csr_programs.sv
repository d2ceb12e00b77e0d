// =============================================================================
// jm_csr_programs.sv : program settings and class tables of both banks
// =============================================================================

module jm_csr_programs
  import jm_pkg::*;
#(
    parameter jm_cfg_t CFG = JM_CFG_FULL
) (
    input logic clk,
    input logic rst_n,

    // Decode of the write address, used by the write checks
    input  logic  [CSR_ADDR_W-1:0] write_addr,
    output logic                   write_hit,
    output bank_t                  write_bank,
    output logic                   write_budget,

    // Accepted write
    input logic                  write,
    input logic [CSR_DATA_W-1:0] write_data,
    input logic [CSR_DATA_W-1:0] write_mask,

    // Read
    input  logic [CSR_ADDR_W-1:0] read_addr,
    output logic                  read_hit,
    output logic [CSR_DATA_W-1:0] read_data,

    // Settings of each bank
    output program_cfg_t [PROGRAM_BANKS-1:0]                      programs,
    output class_start_t [PROGRAM_BANKS-1:0][CFG.num_classes-1:0] class_start
);

  localparam int unsigned NB = PROGRAM_BANKS;
  localparam int unsigned NC = CFG.num_classes;
  localparam int unsigned CLASS_WORDS = 2 * NC;
  localparam int unsigned CLASS_INDEX_W = $clog2(CLASS_WORDS);
  localparam int unsigned WINDOW_OFFSET_W = 9;

  typedef logic [CSR_ADDR_W-1:0] addr_t;
  typedef logic [CSR_DATA_W-1:0] word_t;
  typedef logic [WINDOW_OFFSET_W-1:0] window_offset_t;

  // ===========================================================================
  // Address map of the bank window
  // ===========================================================================

  // Bank b occupies 0x0400 + 0x200*b to 0x05FC + 0x200*b
  localparam logic [CSR_ADDR_W-WINDOW_OFFSET_W-2:0] WINDOW = 'd1;
  localparam window_offset_t OFFSET_PROGRAM = 9'h000;
  localparam window_offset_t OFFSET_BUDGET = 9'h004;
  localparam window_offset_t OFFSET_CLASS = 9'h080;

  localparam word_t PROGRAM_BITS = 32'h0000_010F;
  localparam word_t BUDGET_BITS = 32'h0000_FFFF;
  localparam word_t CLASS_BITS = 32'h00FF_FFFF;
  localparam int unsigned DEFAULT_KEEP_BIT = 8;

  typedef struct packed {
    logic                     hit;
    bank_t                    bank;
    logic                     settings;
    logic                     budget;
    logic                     class_word;
    logic [CLASS_INDEX_W-1:0] class_index;
  } decode_t;

  function automatic logic in_class_table(window_offset_t offset);
    return (offset >= OFFSET_CLASS) && (32'(offset) < 32'(OFFSET_CLASS) + 4 * CLASS_WORDS);
  endfunction

  // Misaligned addresses are refused before the decode is used
  function automatic decode_t decode(addr_t addr);
    decode_t result;
    window_offset_t offset;
    offset = addr[WINDOW_OFFSET_W-1:0];
    result.bank = addr[WINDOW_OFFSET_W];
    result.settings = (offset == OFFSET_PROGRAM);
    result.budget = (offset == OFFSET_BUDGET);
    result.class_word = in_class_table(offset);
    result.class_index = CLASS_INDEX_W'((offset - OFFSET_CLASS) >> 2);
    result.hit = (addr[CSR_ADDR_W-1:WINDOW_OFFSET_W+1] == WINDOW)
        && (result.settings || result.budget || result.class_word);
    return result;
  endfunction

  function automatic word_t merge(word_t old_value, word_t writable);
    return ((old_value & ~write_mask) | (write_data & write_mask)) & writable;
  endfunction

  // ===========================================================================
  // Registers
  // ===========================================================================

  word_t   [NB-1:0]                  program_q;
  word_t   [NB-1:0]                  budget_q;
  word_t   [NB-1:0][CLASS_WORDS-1:0] class_q;
  decode_t                           write_decode;
  decode_t                           read_decode;

  assign write_decode = decode(write_addr);
  assign read_decode  = decode(read_addr);
  assign write_hit    = write_decode.hit;
  assign write_bank   = write_decode.bank;
  assign write_budget = write_decode.budget;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      program_q <= '0;
      budget_q  <= '0;
      class_q   <= '0;
    end else if (write && write_decode.hit) begin
      for (int unsigned bank = 0; bank < NB; bank++) begin
        if (write_decode.bank == bank_t'(bank)) begin
          if (write_decode.settings) program_q[bank] <= merge(program_q[bank], PROGRAM_BITS);
          if (write_decode.budget) budget_q[bank] <= merge(budget_q[bank], BUDGET_BITS);
          for (int unsigned index = 0; index < CLASS_WORDS; index++) begin
            if (write_decode.class_word && (write_decode.class_index == CLASS_INDEX_W'(index))) begin
              class_q[bank][index] <= merge(class_q[bank][index], CLASS_BITS);
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Read and outputs
  // ===========================================================================

  always_comb begin
    read_data = '0;
    if (read_decode.settings) read_data = program_q[read_decode.bank];
    if (read_decode.budget) read_data = budget_q[read_decode.bank];
    if (read_decode.class_word) read_data = class_q[read_decode.bank][read_decode.class_index];
    if (!read_decode.hit) read_data = '0;
  end

  assign read_hit = read_decode.hit;

  for (genvar bank = 0; bank < NB; bank++) begin : g_bank
    assign programs[bank] = '{
            number: program_q[bank][PROGRAM_W-1:0],
            default_keep: program_q[bank][DEFAULT_KEEP_BIT],
            search_budget: budget_q[bank][15:0]
        };
    for (genvar index = 0; index < NC; index++) begin : g_class
      assign class_start[bank][index] = '{
              entry: class_q[bank][2*index][23:0],
              new_flow: class_q[bank][2*index+1][23:0]
          };
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  one_register_hit :
  assert property (@(posedge clk) disable iff (!rst_n) write_decode.hit |-> $onehot(
      {write_decode.settings, write_decode.budget, write_decode.class_word}
  ))
  else $error("%m: bank register decode overlaps");
`endif

endmodule
