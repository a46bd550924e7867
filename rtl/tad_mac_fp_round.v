// Normalize and round of the float stage sum.
// s6 takes the window sum with its count of leading sign bits. s7 shifts the
// sum by that count, negates a negative one on its top 24 bits together with
// the rounding to nearest even, and holds the FP32 fraction, exponent field
// and range checks. The bypass results are selected after s7 and registered
// in s8 by tad_mac.
module tad_mac_fp_round (
    clk,
    tad_mac_valid_s5,
    tad_mac_valid_s6,
    tad_mac_fp_sum_s5,
    tad_mac_fp_max_s5,
    tad_mac_fp_nan_s5,
    tad_mac_fp_pos_inf_s5,
    tad_mac_fp_neg_inf_s5,
    tad_mac_fp_s5,
    tad_mac_fp_s7,
    tad_mac_fp_result,
    tad_mac_fp_flags
);

  `include "tad_defs.vh"

  localparam TAD_MAC_FP_EXP_BITS = 10;
  localparam TAD_MAC_FP_SUM_BITS = TAD_FP_WINDOW + 1;
  localparam TAD_MAC_FP_LZC_BITS = 7;
  localparam TAD_MAC_FP_MANT_BITS = 24;
  localparam TAD_MAC_FP_WIDE_BITS = TAD_MAC_FP_EXP_BITS + 1;

  // The window's top bit stands at E+4
  localparam [TAD_MAC_FP_WIDE_BITS-1:0] TAD_MAC_FP_TOP_OFFSET = 4;
  localparam [TAD_MAC_FP_WIDE_BITS-1:0] TAD_MAC_FP_FP32_BIAS = 127;
  localparam signed [TAD_MAC_FP_WIDE_BITS-1:0] TAD_MAC_FP_FP32_FIELD_MAX = 255;
  localparam signed [TAD_MAC_FP_WIDE_BITS-1:0] TAD_MAC_FP_FIELD_MIN = 0;
  localparam [30:0] TAD_MAC_FP_INF = 31'h7F80_0000;

  input wire clk;
  input wire tad_mac_valid_s5;
  input wire tad_mac_valid_s6;
  input wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_sum_s5;
  input wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s5;
  input wire tad_mac_fp_nan_s5;
  input wire tad_mac_fp_pos_inf_s5;
  input wire tad_mac_fp_neg_inf_s5;
  input wire tad_mac_fp_s5;
  output wire tad_mac_fp_s7;
  output reg [31:0] tad_mac_fp_result;
  output wire [2:0] tad_mac_fp_flags;

  // Leading sign bits
  // Bit i of change is set where sum bits i+1 and i differ, so its leading
  // zeros count the leading sign bits of the sum less one. That is the
  // leading zero count of the magnitude, except for a negative power of two,
  // where it is one more (see the rounding below).
  // The count is a tree of (any, count) pairs over the change bits, padded
  // to 128 with a one below them so that a zero sum counts 97. Each merge
  // takes the upper half's count when that half has a one, or else the
  // lower half's with the half width added. A one-hot encode behind an OR
  // scan was built as long chains and missed the cycle.
  localparam TAD_MAC_FP_TREE_LEVELS = TAD_MAC_FP_LZC_BITS;
  localparam TAD_MAC_FP_TREE_BITS = 1 << TAD_MAC_FP_TREE_LEVELS;
  localparam [TAD_MAC_FP_LZC_BITS-1:0] TAD_MAC_FP_TREE_ONE = 1;

  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_change =
      tad_mac_fp_sum_s5[TAD_MAC_FP_SUM_BITS-1:1] ^ tad_mac_fp_sum_s5[TAD_FP_WINDOW-1:0];
  wire [TAD_MAC_FP_TREE_BITS-1:0] tad_mac_fp_tree_leaves = {
    tad_mac_fp_change, 1'b1, {(TAD_MAC_FP_TREE_BITS - TAD_FP_WINDOW - 1) {1'b0}}
  };

  reg [TAD_MAC_FP_TREE_BITS-1:0] tad_mac_fp_tree_any;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_tree_count[0:TAD_MAC_FP_TREE_BITS-1];
  integer level;
  integer node;

  always @(*) begin
    tad_mac_fp_tree_any = tad_mac_fp_tree_leaves;
    for (node = 0; node < TAD_MAC_FP_TREE_BITS; node = node + 1) begin
      tad_mac_fp_tree_count[node] = {TAD_MAC_FP_LZC_BITS{1'b0}};
    end

    // Node j of a level merges nodes 2j+1 (upper) and 2j of the level below
    for (level = 0; level < TAD_MAC_FP_TREE_LEVELS; level = level + 1) begin
      for (node = 0; node < (TAD_MAC_FP_TREE_BITS >> (level + 1)); node = node + 1) begin
        tad_mac_fp_tree_count[node] = tad_mac_fp_tree_any[2*node+1] ?
            tad_mac_fp_tree_count[2*node+1] : (tad_mac_fp_tree_count[2*node] | (TAD_MAC_FP_TREE_ONE << level));
        tad_mac_fp_tree_any[node] = tad_mac_fp_tree_any[2*node+1] | tad_mac_fp_tree_any[2*node];
      end
    end
  end

  // s6 registers
  // low: the sum below its sign bit, not negated
  // lzc: leading zeros of the magnitude, one more for a negative power of
  //      two, and 97 for a zero sum
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_low_s6;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_lzc_s6;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s6;
  reg tad_mac_fp_sign_s6;
  reg tad_mac_fp_zero_s6;
  reg tad_mac_fp_nan_s6;
  reg tad_mac_fp_pos_inf_s6;
  reg tad_mac_fp_neg_inf_s6;
  reg tad_mac_fp_s6;

  always @(posedge clk) begin
    if (tad_mac_valid_s5) begin
      tad_mac_fp_low_s6 <= tad_mac_fp_sum_s5[TAD_FP_WINDOW-1:0];
      tad_mac_fp_lzc_s6 <= tad_mac_fp_tree_count[0];
      tad_mac_fp_max_s6 <= tad_mac_fp_max_s5;
      tad_mac_fp_sign_s6 <= tad_mac_fp_sum_s5[TAD_MAC_FP_SUM_BITS-1];
      tad_mac_fp_zero_s6 <= (tad_mac_fp_sum_s5 == {TAD_MAC_FP_SUM_BITS{1'b0}});
      tad_mac_fp_nan_s6 <= tad_mac_fp_nan_s5;
      tad_mac_fp_pos_inf_s6 <= tad_mac_fp_pos_inf_s5;
      tad_mac_fp_neg_inf_s6 <= tad_mac_fp_neg_inf_s5;
      tad_mac_fp_s6 <= tad_mac_fp_s5;
    end
  end

  // Normalize
  // The magnitude shifted by lzc is the negation of the shifted sum modulo
  // 2^97. Below the guard bit we keep only the sticky bit, which the
  // negation leaves as it is.
  localparam TAD_MAC_FP_GUARD = TAD_FP_WINDOW - 1 - TAD_MAC_FP_MANT_BITS;

  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_shifted = tad_mac_fp_low_s6 << tad_mac_fp_lzc_s6;
  wire tad_mac_fp_sticky = |tad_mac_fp_shifted[TAD_MAC_FP_GUARD-1:0];
  wire tad_mac_fp_guard = tad_mac_fp_shifted[TAD_MAC_FP_GUARD];
  wire tad_mac_fp_odd = tad_mac_fp_shifted[TAD_MAC_FP_GUARD+1];
  wire [TAD_MAC_FP_MANT_BITS-1:0] tad_mac_fp_top =
      tad_mac_fp_shifted[TAD_FP_WINDOW-1:TAD_MAC_FP_GUARD+1] ^ {TAD_MAC_FP_MANT_BITS{tad_mac_fp_sign_s6}};

  // Round to nearest even
  // The rounding is symmetric about zero, so for a negative sum the rounded
  // magnitude is 2^24 less the shifted sum rounded in the same way, and
  // 2^24 - (t + r) = ~t + ~r. So top and the rounding step are both inverted,
  // and the rounded mantissa is top + up in either case. A negative power of
  // two, shifted one place too far, leaves both at zero before the
  // inversion, and so comes out as the carry to 1.0 with the field one
  // higher.
  localparam TAD_MAC_FP_BYTES = TAD_MAC_FP_MANT_BITS / 8;

  wire tad_mac_fp_up = tad_mac_fp_sign_s6 ^
      (tad_mac_fp_guard & (tad_mac_fp_odd | tad_mac_fp_sticky));

  reg [TAD_MAC_FP_BYTES-1:0] tad_mac_fp_ones;
  integer k;

  always @(*) begin
    for (k = 0; k < TAD_MAC_FP_BYTES; k = k + 1) begin
      tad_mac_fp_ones[k] = &tad_mac_fp_top[8*k+:8];
    end
  end

  wire tad_mac_fp_carry = tad_mac_fp_up & (&tad_mac_fp_ones);

  // Exponent field
  // The leading one of bit k stands for 2^(E-92+k), so its exponent is E+4
  // less the leading zeros, and one more when the rounding carries. Both
  // fields and their range checks are formed beside the shift, so the carry
  // only selects. The checks are on the rounded exponent, so a sum that
  // rounds up to the smallest normal stays normal.
  wire signed [TAD_MAC_FP_WIDE_BITS-1:0] tad_mac_fp_field_even =
      {tad_mac_fp_max_s6[TAD_MAC_FP_EXP_BITS-1], tad_mac_fp_max_s6} + TAD_MAC_FP_TOP_OFFSET +
      TAD_MAC_FP_FP32_BIAS - {{(TAD_MAC_FP_WIDE_BITS - TAD_MAC_FP_LZC_BITS) {1'b0}}, tad_mac_fp_lzc_s6};
  wire signed [TAD_MAC_FP_WIDE_BITS-1:0] tad_mac_fp_field_carry = tad_mac_fp_field_even + 1'b1;

  wire tad_mac_fp_over_even = (tad_mac_fp_field_even >= TAD_MAC_FP_FP32_FIELD_MAX);
  wire tad_mac_fp_over_carry = (tad_mac_fp_field_carry >= TAD_MAC_FP_FP32_FIELD_MAX);
  wire tad_mac_fp_under_even = (tad_mac_fp_field_even <= TAD_MAC_FP_FIELD_MIN);
  wire tad_mac_fp_under_carry = (tad_mac_fp_field_carry <= TAD_MAC_FP_FIELD_MIN);

  // s7 registers
  // top, up: the fraction bits of top and the rounding step, which s8 adds
  // ones: the low bytes of top that are all ones, for the carry across them
  // field, over, under: the rounded exponent field and its range checks
  reg [22:0] tad_mac_fp_top_s7;
  reg tad_mac_fp_up_s7;
  reg [TAD_MAC_FP_BYTES-2:0] tad_mac_fp_ones_s7;
  reg [7:0] tad_mac_fp_field_s7;
  reg tad_mac_fp_over_s7;
  reg tad_mac_fp_under_s7;
  reg tad_mac_fp_sign_s7;
  reg tad_mac_fp_zero_s7;
  reg tad_mac_fp_nan_s7;
  reg tad_mac_fp_pos_inf_s7;
  reg tad_mac_fp_neg_inf_s7;
  reg tad_mac_fp_mode_s7;

  always @(posedge clk) begin
    if (tad_mac_valid_s6) begin
      tad_mac_fp_top_s7 <= tad_mac_fp_top[22:0];
      tad_mac_fp_up_s7 <= tad_mac_fp_up;
      tad_mac_fp_ones_s7 <= tad_mac_fp_ones[TAD_MAC_FP_BYTES-2:0];
      tad_mac_fp_field_s7 <= tad_mac_fp_carry ? tad_mac_fp_field_carry[7:0] : tad_mac_fp_field_even[7:0];
      tad_mac_fp_over_s7 <= tad_mac_fp_carry ? tad_mac_fp_over_carry : tad_mac_fp_over_even;
      tad_mac_fp_under_s7 <= tad_mac_fp_carry ? tad_mac_fp_under_carry : tad_mac_fp_under_even;
      tad_mac_fp_sign_s7 <= tad_mac_fp_sign_s6;
      tad_mac_fp_zero_s7 <= tad_mac_fp_zero_s6;
      tad_mac_fp_nan_s7 <= tad_mac_fp_nan_s6;
      tad_mac_fp_pos_inf_s7 <= tad_mac_fp_pos_inf_s6;
      tad_mac_fp_neg_inf_s7 <= tad_mac_fp_neg_inf_s6;
      tad_mac_fp_mode_s7 <= tad_mac_fp_s6;
    end
  end

  // Rounding increment
  // The step enters each byte through the all-ones bytes below it and then
  // flips the byte up to its lowest zero, so no carry runs longer than a
  // byte. A carry out of the top is already in the field, and leaves the
  // fraction at zero.
  reg [TAD_MAC_FP_BYTES-1:0] tad_mac_fp_byte_carry;
  reg tad_mac_fp_run;
  reg [22:0] tad_mac_fp_frac;

  always @(*) begin
    tad_mac_fp_byte_carry[0] = tad_mac_fp_up_s7;
    for (k = 1; k < TAD_MAC_FP_BYTES; k = k + 1) begin
      tad_mac_fp_byte_carry[k] = tad_mac_fp_byte_carry[k-1] & tad_mac_fp_ones_s7[k-1];
    end

    tad_mac_fp_run = 1'b0;
    for (k = 0; k < 23; k = k + 1) begin
      if (k % 8 == 0) begin
        tad_mac_fp_run = tad_mac_fp_byte_carry[k/8];
      end
      tad_mac_fp_frac[k] = tad_mac_fp_top_s7[k] ^ tad_mac_fp_run;
      tad_mac_fp_run = tad_mac_fp_run & tad_mac_fp_top_s7[k];
    end
  end

  // Bypass selection
  always @(*) begin
    if (tad_mac_fp_nan_s7) begin
      tad_mac_fp_result = TAD_FP32_QNAN;
    end else if (tad_mac_fp_pos_inf_s7) begin
      tad_mac_fp_result = {1'b0, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_neg_inf_s7) begin
      tad_mac_fp_result = {1'b1, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_zero_s7) begin
      tad_mac_fp_result = 32'd0;
    end else if (tad_mac_fp_over_s7) begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_under_s7) begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, 31'd0};
    end else begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, tad_mac_fp_field_s7, tad_mac_fp_frac};
    end
  end

  // Bypass flags of the result
  // They follow the same select as the result, without decoding its word.
  // A normal result never has an all-ones or all-zeros field.
  wire tad_mac_fp_special = tad_mac_fp_nan_s7 | tad_mac_fp_pos_inf_s7 | tad_mac_fp_neg_inf_s7;

  assign tad_mac_fp_flags[TAD_FLAG_NAN] = tad_mac_fp_nan_s7;
  assign tad_mac_fp_flags[TAD_FLAG_INF] = ~tad_mac_fp_nan_s7 &
      (tad_mac_fp_pos_inf_s7 | tad_mac_fp_neg_inf_s7 | (~tad_mac_fp_zero_s7 & tad_mac_fp_over_s7));
  assign tad_mac_fp_flags[TAD_FLAG_ZERO] = ~tad_mac_fp_special &
      (tad_mac_fp_zero_s7 | (~tad_mac_fp_over_s7 & tad_mac_fp_under_s7));
  assign tad_mac_fp_s7 = tad_mac_fp_mode_s7;

endmodule
