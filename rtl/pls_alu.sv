// Atomic operation on a right-aligned operand of 1 to 16 bytes.
module pls_alu
  import pls_pkg::*;
(
    input amo_op_e   op,
    input amo_size_e size,
    input operand_t  old_value,
    input operand_t  operand,
    input operand_t  compare,

    output operand_t new_value,
    output logic     write       // low only for a failed compare-and-swap
);

  operand_t size_mask;
  logic     old_sign;
  logic     operand_sign;

  operand_t old_masked;
  operand_t operand_masked;
  operand_t sum;
  logic     below_unsigned;
  logic     below_signed;
  logic     old_below;
  logic     cas_equal;
  operand_t result;

  // SIZE DECODE
  // Codes above Size16 select the whole field.
  always_comb begin
    unique case (size)
      Size1: begin
        size_mask    = operand_t'({8{1'b1}});
        old_sign     = old_value[7];
        operand_sign = operand[7];
      end
      Size2: begin
        size_mask    = operand_t'({16{1'b1}});
        old_sign     = old_value[15];
        operand_sign = operand[15];
      end
      Size4: begin
        size_mask    = operand_t'({32{1'b1}});
        old_sign     = old_value[31];
        operand_sign = operand[31];
      end
      Size8: begin
        size_mask    = operand_t'({64{1'b1}});
        old_sign     = old_value[63];
        operand_sign = operand[63];
      end
      default: begin
        size_mask    = '1;
        old_sign     = old_value[OperandW-1];
        operand_sign = operand[OperandW-1];
      end
    endcase
  end

  // ADD AND COMPARE
  // The add runs on the full field and is masked afterwards, because the
  // low bits of a sum never depend on the bits above them. The compare runs
  // on masked inputs and takes the sign from the size's top bit, so neither
  // carry chain sees the size.
  assign sum = old_value + operand;

  assign old_masked = old_value & size_mask;
  assign operand_masked = operand & size_mask;
  assign below_unsigned = old_masked < operand_masked;
  assign below_signed = (old_sign != operand_sign) ? old_sign : below_unsigned;
  assign old_below = (op == AmoSmin || op == AmoSmax) ? below_signed : below_unsigned;

  assign cas_equal = ((old_value ^ compare) & size_mask) == '0;

  // RESULT SELECT
  always_comb begin
    unique case (op)
      AmoAdd: result = sum;
      AmoAnd: result = old_value & operand;
      AmoOr: result = old_value | operand;
      AmoXor: result = old_value ^ operand;
      AmoSmin, AmoUmin: result = old_below ? old_value : operand;
      AmoSmax, AmoUmax: result = old_below ? operand : old_value;
      AmoSwap: result = operand;
      AmoCas: result = cas_equal ? operand : old_value;
      default: result = old_value;
    endcase
  end

  assign new_value = result & size_mask;
  assign write = !(op == AmoCas && !cas_equal);

endmodule
