module tb_pls_alu;
  import pls_pkg::*;

  localparam int unsigned RandomVectors = 20000;
  localparam int unsigned Seed = 32'h5eed_a170;

  amo_op_e     op;
  amo_size_e   size;
  operand_t    old_value;
  operand_t    operand;
  operand_t    compare;
  operand_t    new_value;
  logic        write;

  int unsigned checks;
  int unsigned errors;

  pls_alu u_dut (
      .op       (op),
      .size     (size),
      .old_value(old_value),
      .operand  (operand),
      .compare  (compare),
      .new_value(new_value),
      .write    (write)
  );

  // REFERENCE MODEL
  // Works on integers of the operand's width: the field is cut to its low
  // bytes, a signed view subtracts 2**bits when the top bit is set, and the
  // sum is reduced modulo 2**bits.
  function automatic int unsigned bits_of(amo_size_e s);
    return 8 * (1 << int'(s));
  endfunction

  function automatic logic signed [OperandW+1:0] modulus(amo_size_e s);
    return (OperandW + 2)'(1) << bits_of(s);
  endfunction

  function automatic logic signed [OperandW+1:0] unsigned_view(operand_t value, amo_size_e s);
    logic signed [OperandW+1:0] wide;
    wide = {2'b00, value};
    return wide % modulus(s);
  endfunction

  function automatic logic signed [OperandW+1:0] signed_view(operand_t value, amo_size_e s);
    logic signed [OperandW+1:0] low;
    low = unsigned_view(value, s);
    if (low >= modulus(s) / 2) begin
      return low - modulus(s);
    end
    return low;
  endfunction

  function automatic void model(input amo_op_e o, input amo_size_e s, input operand_t a,
                                input operand_t b, input operand_t c, output operand_t expect_value,
                                output logic expect_write);
    logic signed [OperandW+1:0] ua;
    logic signed [OperandW+1:0] ub;
    logic signed [OperandW+1:0] uc;
    logic signed [OperandW+1:0] sa;
    logic signed [OperandW+1:0] sb;
    logic signed [OperandW+1:0] value;
    ua = unsigned_view(a, s);
    ub = unsigned_view(b, s);
    uc = unsigned_view(c, s);
    sa = signed_view(a, s);
    sb = signed_view(b, s);
    expect_write = 1'b1;
    case (o)
      AmoAdd:  value = (ua + ub) % modulus(s);
      AmoAnd:  value = ua & ub;
      AmoOr:   value = ua | ub;
      AmoXor:  value = ua ^ ub;
      AmoSmin: value = (sa <= sb) ? ua : ub;
      AmoSmax: value = (sa >= sb) ? ua : ub;
      AmoUmin: value = (ua <= ub) ? ua : ub;
      AmoUmax: value = (ua >= ub) ? ua : ub;
      AmoSwap: value = ub;
      AmoCas: begin
        if (ua == uc) begin
          value = ub;
        end else begin
          value = ua;
          expect_write = 1'b0;
        end
      end
      default: value = ua;
    endcase
    if (value < 0 || value >= modulus(s)) begin
      $fatal(1, "reference value out of range");
    end
    expect_value = value[OperandW-1:0];
  endfunction

  // CHECK ONE VECTOR
  task automatic apply(input amo_op_e o, input amo_size_e s, input operand_t a, input operand_t b,
                       input operand_t c);
    operand_t expect_value;
    logic     expect_write;
    op = o;
    size = s;
    old_value = a;
    operand = b;
    compare = c;
    #1;
    model(o, s, a, b, c, expect_value, expect_write);
    checks++;
    if (new_value !== expect_value || write !== expect_write) begin
      errors++;
      if (errors <= 10) begin
        $display("FAIL %s size %0d old %h operand %h compare %h: got %h/%b expected %h/%b",
                 o.name(), 1 << int'(s), a, b, c, new_value, write, expect_value, expect_write);
      end
    end
  endtask

  function automatic operand_t random_operand();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  // Values near the interesting points of one size, with junk above it
  function automatic operand_t corner_value(int unsigned pick, amo_size_e s, operand_t junk);
    operand_t low_ones;
    operand_t top_bit;
    operand_t value;
    low_ones = (operand_t'(1) << bits_of(s)) - 1;
    if (bits_of(s) == OperandW) begin
      low_ones = '1;
    end
    top_bit = operand_t'(1) << (bits_of(s) - 1);
    case (pick % 8)
      0: value = '0;
      1: value = operand_t'(1);
      2: value = low_ones;
      3: value = top_bit;
      4: value = top_bit - 1;
      5: value = top_bit + 1;
      6: value = low_ones - 1;
      default: value = random_operand() & low_ones;
    endcase
    return value | (junk & ~low_ones);
  endfunction

  initial begin
    amo_op_e   o;
    amo_size_e s;
    operand_t  a;
    operand_t  b;
    operand_t  c;
    operand_t  junk;

    checks = 0;
    errors = 0;
    void'($urandom(Seed));

    // DIRECTED CORNERS
    for (int oi = int'(AmoAdd); oi <= int'(AmoCas); oi++) begin
      for (int si = int'(Size1); si <= int'(Size16); si++) begin
        o = amo_op_e'(oi);
        s = amo_size_e'(si);
        for (int unsigned i = 0; i < 8; i++) begin
          for (int unsigned j = 0; j < 8; j++) begin
            junk = (i + j) % 2 == 0 ? '0 : random_operand();
            a = corner_value(i, s, junk);
            b = corner_value(j, s, random_operand());
            apply(o, s, a, b, a);
            apply(o, s, a, b, b);
            apply(o, s, a, b, corner_value(i, s, ~junk));
          end
        end
      end
    end

    // RANDOM VECTORS
    for (int unsigned n = 0; n < RandomVectors; n++) begin
      o = amo_op_e'($urandom_range(int'(AmoCas), int'(AmoAdd)));
      s = amo_size_e'($urandom_range(int'(Size16), int'(Size1)));
      a = random_operand();
      b = random_operand();
      if ($urandom_range(3, 0) == 0) begin
        a = corner_value($urandom(), s, random_operand());
        b = corner_value($urandom(), s, random_operand());
      end
      c = $urandom_range(1, 0) == 1 ? (a ^ (random_operand() << bits_of(s))) : random_operand();
      apply(o, s, a, b, c);
    end

    $display("%s pls_alu: %0d vectors, %0d mismatches", errors == 0 ? "PASS" : "FAIL", checks,
             errors);
    if (errors != 0) begin
      $display("RESULT FAIL: %0d mismatches", errors);
      $fatal(1, "pls_alu mismatches");
    end
    $display("RESULT PASS");
    $finish;
  end

endmodule
