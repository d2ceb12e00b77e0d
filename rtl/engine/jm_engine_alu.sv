// =============================================================================
// jm_engine_alu.sv : 32-bit ALU and flags
// =============================================================================

module jm_engine_alu
  import jm_pkg::*;
(
    input  opcode_e opcode,
    input  logic    subtract,
    input  reg_t    operand_a,
    input  reg_t    operand_b,
    output reg_t    result,
    output logic    write,
    output logic    flags_valid,
    output logic    flag_zero,
    output logic    flag_carry,
    output logic    flag_negative,
    output logic    flag_overflow
);

  // Adder shared by ADD, SUB and CMP
  // subtract is decoded a stage early, so it drives the adder from a register.
  // The upper half is added for both carries out of the lower half, so no
  // carry runs the full width.
  localparam int unsigned LOW_W = REG_W / 2;
  localparam int unsigned HIGH_W = REG_W - LOW_W;

  reg_t            addend;
  logic [ LOW_W:0] sum_low;
  logic [HIGH_W:0] sum_high;
  logic [HIGH_W:0] sum_high_carry;
  logic [ REG_W:0] sum;

  assign addend = subtract ? ~operand_b : operand_b;
  assign sum_low = {1'b0, operand_a[LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]}
                   + (LOW_W + 1)'(subtract);
  assign sum_high = {1'b0, operand_a[REG_W-1:LOW_W]} + {1'b0, addend[REG_W-1:LOW_W]};
  assign sum_high_carry = {1'b0, operand_a[REG_W-1:LOW_W]} + {1'b0, addend[REG_W-1:LOW_W]}
                          + (HIGH_W + 1)'(1);
  assign sum = {sum_low[LOW_W] ? sum_high_carry : sum_high, sum_low[LOW_W-1:0]};

  // Zero sum without the carries
  // A difference is zero when the operands are equal, and a sum is zero when
  // the operands' XOR equals their OR shifted up by one.
  logic sum_zero;
  reg_t either_shifted;

  assign either_shifted = {operand_a[REG_W-2:0] | operand_b[REG_W-2:0], 1'b0};
  assign sum_zero = subtract ? (operand_a == operand_b)
                             : ((operand_a ^ operand_b) == either_shifted);

  // Result select
  logic arithmetic;

  always_comb begin
    arithmetic = 1'b0;
    unique case (opcode)
      OP_ADD, OP_SUB, OP_CMP: begin
        result     = sum[REG_W-1:0];
        arithmetic = 1'b1;
      end
      OP_AND, OP_TST: result = operand_a & operand_b;
      OP_OR:          result = operand_a | operand_b;
      OP_XOR:         result = operand_a ^ operand_b;
      OP_SHL:         result = operand_a << operand_b[4:0];
      OP_SHR:         result = operand_a >> operand_b[4:0];
      OP_MOV:         result = operand_a;
      default:        result = '0;
    endcase
  end

  assign write = (opcode >= OP_ADD) && (opcode <= OP_MOV);
  assign flags_valid = (opcode >= OP_ADD) && (opcode <= OP_TST);

  // Flags
  assign flag_zero = arithmetic ? sum_zero : (result == '0);
  assign flag_negative = result[REG_W-1];
  assign flag_carry = arithmetic && sum[REG_W];
  assign flag_overflow = arithmetic && (operand_a[REG_W-1] == addend[REG_W-1])
                         && (result[REG_W-1] != operand_a[REG_W-1]);

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  // The ALU has no clock, so its check is a deferred immediate assertion
  always_comb begin
    if (!$isunknown(opcode)) begin
      writes_set_flags :
      assert final (!write || flags_valid)
      else $error("%m: opcode %0d writes without flags", opcode);
    end
  end
`endif

endmodule
