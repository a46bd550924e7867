// Multiplier assertions of one stage, bound into tad_mac
module tad_mac_mul_checker (
    clk,
    rst_n,
    tad_mac_valid_s1,
    tad_mac_int_s1,
    tad_mac_fp_valid_s2,
    tad_mac_fp_s2,
    tad_mac_imul_a,
    tad_mac_imul_b,
    tad_mac_imul_p,
    tad_mac_fp_mul_a,
    tad_mac_fp_mul_b,
    tad_mac_fp_mul_p
);

  localparam INT_MULS = 16;
  localparam FP_MULS = 4;

  input wire clk;
  input wire rst_n;
  input wire tad_mac_valid_s1;
  input wire tad_mac_int_s1;
  input wire tad_mac_fp_valid_s2;
  input wire tad_mac_fp_s2;
  input wire [5*INT_MULS-1:0] tad_mac_imul_a;
  input wire [5*INT_MULS-1:0] tad_mac_imul_b;
  input wire [10*INT_MULS-1:0] tad_mac_imul_p;
  input wire [11*FP_MULS-1:0] tad_mac_fp_mul_a;
  input wire [11*FP_MULS-1:0] tad_mac_fp_mul_b;
  input wire [22*FP_MULS-1:0] tad_mac_fp_mul_p;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int mod3(longint value);
    return int'(((value % 3) + 3) % 3);
  endfunction

  // Most significant set bit, -1 for zero
  function automatic int top_bit(longint unsigned value);
    int top;
    top = -1;
    for (int j = 0; j < 64; j++) if (value[j]) top = j;
    return top;
  endfunction

  // Integer sub-products
  // The same facts as the proofs take of their free stand-ins: the exact
  // signed product, zero exactly when an operand is zero, the sign, the
  // magnitude range from the operand lengths and the residue mod 3.
  for (genvar index = 0; index < INT_MULS; index++) begin : g_int
    wire signed [4:0] op_a = tad_mac_imul_a[5*index+:5];
    wire signed [4:0] op_b = tad_mac_imul_b[5*index+:5];
    wire signed [9:0] product = tad_mac_imul_p[10*index+:10];
    int top_a;
    int top_b;
    int top_product;

    assign top_a = top_bit(longint'(op_a < 0 ? -op_a : op_a));
    assign top_b = top_bit(longint'(op_b < 0 ? -op_b : op_b));
    assign top_product = top_bit(longint'(product < 0 ? -product : product));

    assert property (tad_mac_valid_s1 && tad_mac_int_s1 |-> product == op_a * op_b)
    else
      $error(
          "tad_mac: sub-product %0d of %0d and %0d is %0d",
          index,
          $sampled(op_a),
          $sampled(op_b),
          $sampled(product)
      );

    assert property (tad_mac_valid_s1 && tad_mac_int_s1 |->
                     (product == 0) == (op_a == 0 || op_b == 0) &&
                     (product == 0 || product[9] == (op_a[4] ^ op_b[4])))
    else
      $error(
          "tad_mac: sub-product %0d of %0d and %0d: zero or sign",
          index,
          $sampled(op_a),
          $sampled(op_b)
      );

    assert property (tad_mac_valid_s1 && tad_mac_int_s1 && op_a != 0 && op_b != 0 |->
                     top_product >= top_a + top_b && top_product <= top_a + top_b + 1)
    else
      $error(
          "tad_mac: sub-product %0d of %0d and %0d out of range",
          index,
          $sampled(op_a),
          $sampled(op_b)
      );

    assert property (tad_mac_valid_s1 && tad_mac_int_s1 |->
                     mod3(longint'(product)) == mod3(longint'(op_a) * longint'(op_b)))
    else
      $error(
          "tad_mac: sub-product %0d of %0d and %0d: residue",
          index,
          $sampled(op_a),
          $sampled(op_b)
      );
  end

  // Significand products
  for (genvar slot = 0; slot < FP_MULS; slot++) begin : g_fp
    wire [10:0] op_a = tad_mac_fp_mul_a[11*slot+:11];
    wire [10:0] op_b = tad_mac_fp_mul_b[11*slot+:11];
    wire [21:0] product = tad_mac_fp_mul_p[22*slot+:22];
    int top_a;
    int top_b;
    int top_product;

    assign top_a = top_bit(longint'(op_a));
    assign top_b = top_bit(longint'(op_b));
    assign top_product = top_bit(longint'(product));

    assert property (tad_mac_fp_valid_s2 && tad_mac_fp_s2 |-> product == 22'(op_a) * 22'(op_b))
    else
      $error(
          "tad_mac: significand product %0d of %h and %h is %h",
          slot,
          $sampled(op_a),
          $sampled(op_b),
          $sampled(product)
      );

    assert property (tad_mac_fp_valid_s2 && tad_mac_fp_s2 |->
                     (product == 0) == (op_a == 0 || op_b == 0) && (product == 0 ||
                     top_product >= top_a + top_b && top_product <= top_a + top_b + 1))
    else
      $error(
          "tad_mac: significand product %0d of %h and %h out of range",
          slot,
          $sampled(op_a),
          $sampled(op_b)
      );

    assert property (tad_mac_fp_valid_s2 && tad_mac_fp_s2 |->
                     mod3(longint'(product)) == mod3(longint'(op_a) * longint'(op_b)))
    else
      $error(
          "tad_mac: significand product %0d of %h and %h: residue",
          slot,
          $sampled(op_a),
          $sampled(op_b)
      );
  end

  // Products checked, read by the testbench so that a silent checker fails it
  int int_rows = 0;
  int float_rows = 0;

  always @(posedge clk) begin
    if (rst_n && tad_mac_valid_s1 && tad_mac_int_s1) int_rows <= int_rows + 1;
    if (rst_n && tad_mac_fp_valid_s2 && tad_mac_fp_s2) float_rows <= float_rows + 1;
  end

endmodule
