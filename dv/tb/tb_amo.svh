// ATOMIC OPERATIONS
// Reference arithmetic on little-endian values of 1 to 16 bytes.

function automatic operand_t tb_size_mask(int unsigned size_bytes);
  operand_t mask;
  mask = '0;
  for (int i = 0; i < size_bytes * 8; i++) mask[i] = 1'b1;
  return mask;
endfunction

function automatic int unsigned tb_size_bytes(amo_size_e size);
  return 1 << int'(size);
endfunction

function automatic bit tb_sign(operand_t value, int unsigned size_bytes);
  return value[size_bytes*8-1];
endfunction

// Signed less-than at the given size
function automatic bit tb_signed_less(operand_t a, operand_t b, int unsigned size_bytes);
  bit sign_a;
  bit sign_b;
  sign_a = tb_sign(a, size_bytes);
  sign_b = tb_sign(b, size_bytes);
  if (sign_a != sign_b) return sign_a;
  return a < b;
endfunction

// New value and whether it is written, for an old value and operands
function automatic operand_t tb_amo_apply(amo_op_e op, int unsigned size_bytes, operand_t old_value,
                                          operand_t operand, operand_t compare,
                                          output bit do_write);
  operand_t mask;
  operand_t a;
  operand_t b;
  operand_t c;
  operand_t result;
  mask = tb_size_mask(size_bytes);
  a = old_value & mask;
  b = operand & mask;
  c = compare & mask;
  do_write = 1'b1;
  case (op)
    AmoAdd:  result = (a + b) & mask;
    AmoAnd:  result = a & b;
    AmoOr:   result = a | b;
    AmoXor:  result = a ^ b;
    AmoSmin: result = tb_signed_less(b, a, size_bytes) ? b : a;
    AmoSmax: result = tb_signed_less(a, b, size_bytes) ? b : a;
    AmoUmin: result = (b < a) ? b : a;
    AmoUmax: result = (a < b) ? b : a;
    AmoSwap: result = b;
    AmoCas: begin
      do_write = (a == c);
      result   = do_write ? b : a;
    end
    default: begin
      do_write = 1'b0;
      result   = a;
    end
  endcase
  return result;
endfunction

// BYTE HELPERS
function automatic logic [7:0] tb_line_byte(line_t line, int unsigned index);
  return line[index*8+:8];
endfunction

function automatic line_t tb_line_set_byte(line_t line, int unsigned index, logic [7:0] value);
  line_t result;
  result = line;
  result[index*8+:8] = value;
  return result;
endfunction

function automatic line_t tb_line_merge(line_t old_line, line_t new_line, line_be_t byte_en);
  line_t result;
  result = old_line;
  for (int i = 0; i < LineBytes; i++) if (byte_en[i]) result[i*8+:8] = new_line[i*8+:8];
  return result;
endfunction

// Initial contents of a line never written, so that reads are not all zero
function automatic line_t tb_initial_line(line_addr_t line);
  line_t result;
  logic [63:0] word;
  word = {line[31:0], ~line[31:0]} ^ 64'h9e37_79b9_7f4a_7c15;
  for (int i = 0; i < 8; i++) begin
    result[i*64+:64] = word;
    word = {word[62:0], word[63] ^ word[61] ^ word[60] ^ word[58]} + 64'd1;
  end
  return result;
endfunction
