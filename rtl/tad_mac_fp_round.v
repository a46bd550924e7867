// Normalize and round of the float stage sum.
// s6 takes the magnitude of the window sum with its leading and trailing
// zero counts, and s7 shifts the leading one to the top, keeping 24 bits, a
// guard bit and a sticky bit, beside the FP32 exponent field for both
// outcomes of the rounding. The rounding to nearest even, the range checks
// and the bypass results follow and are registered in s8 by tad_mac.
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

  // Magnitude and leading zeros
  // The sum stays inside 2^97, so its negation fits the window width. The
  // negation, the leading zero count and the trailing zero count are built
  // from log-depth OR scans, because the plain subtract and priority loop
  // became ripple chains that missed the cycle at the slow corner.
  // The leading zeros are counted beside the negation rather than after it,
  // as the leading sign bits of the sum: bit i of change is set where sum
  // bits i+1 and i differ, so for a negative sum its leading one is that of
  // the magnitude minus one. The two counts differ only when the magnitude
  // is a power of two, which the pow2 bit marks, and s7 then takes the
  // mantissa 1.0 and one more in the exponent. Neither needs the sign bit
  // fanned out to every bit.
  wire tad_mac_fp_neg = tad_mac_fp_sum_s5[TAD_MAC_FP_SUM_BITS-1];
  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_low = tad_mac_fp_sum_s5[TAD_FP_WINDOW-1:0];
  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_change =
      tad_mac_fp_sum_s5[TAD_MAC_FP_SUM_BITS-1:1] ^ tad_mac_fp_sum_s5[TAD_FP_WINDOW-1:0];

  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_low_scan;
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_low_below;
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_mag;
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_top_scan;
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_lead_hot;
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_trail_hot;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_lzc;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_tzc;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_count;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_place;
  integer i;
  integer k;

  always @(*) begin
    // low_below[i] is set when a bit under i is set
    tad_mac_fp_low_scan = tad_mac_fp_low;
    for (k = 1; k < TAD_FP_WINDOW; k = k * 2) begin
      tad_mac_fp_low_scan = tad_mac_fp_low_scan | (tad_mac_fp_low_scan << k);
    end
    tad_mac_fp_low_below = tad_mac_fp_low_scan << 1;

    // Two's complement negation keeps every bit up to the lowest one
    tad_mac_fp_mag = tad_mac_fp_low ^ ({TAD_FP_WINDOW{tad_mac_fp_neg}} & tad_mac_fp_low_below);

    // top_scan[i] is set when a bit at or over i is set
    tad_mac_fp_top_scan = tad_mac_fp_change;
    for (k = 1; k < TAD_FP_WINDOW; k = k * 2) begin
      tad_mac_fp_top_scan = tad_mac_fp_top_scan | (tad_mac_fp_top_scan >> k);
    end
    tad_mac_fp_lead_hot = tad_mac_fp_top_scan & ~(tad_mac_fp_top_scan >> 1);
    tad_mac_fp_trail_hot = tad_mac_fp_low & ~tad_mac_fp_low_below;

    // Encode both one-hot positions, with a zero sum counted as all zeros
    tad_mac_fp_lzc = (tad_mac_fp_change == {TAD_FP_WINDOW{1'b0}}) ? TAD_FP_WINDOW : {TAD_MAC_FP_LZC_BITS{1'b0}};
    tad_mac_fp_tzc = {TAD_MAC_FP_LZC_BITS{1'b0}};
    tad_mac_fp_count = TAD_FP_WINDOW - 1;
    tad_mac_fp_place = {TAD_MAC_FP_LZC_BITS{1'b0}};
    for (i = 0; i < TAD_FP_WINDOW; i = i + 1) begin
      tad_mac_fp_lzc = tad_mac_fp_lzc | ({TAD_MAC_FP_LZC_BITS{tad_mac_fp_lead_hot[i]}} & tad_mac_fp_count);
      tad_mac_fp_tzc = tad_mac_fp_tzc | ({TAD_MAC_FP_LZC_BITS{tad_mac_fp_trail_hot[i]}} & tad_mac_fp_place);
      tad_mac_fp_count = tad_mac_fp_count - 1'b1;
      tad_mac_fp_place = tad_mac_fp_place + 1'b1;
    end
  end

  // s6 registers
  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_mag_s6;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_lzc_s6;
  reg [TAD_MAC_FP_LZC_BITS-1:0] tad_mac_fp_tzc_s6;
  reg tad_mac_fp_pow2_s6;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s6;
  reg tad_mac_fp_sign_s6;
  reg tad_mac_fp_zero_s6;
  reg tad_mac_fp_nan_s6;
  reg tad_mac_fp_pos_inf_s6;
  reg tad_mac_fp_neg_inf_s6;
  reg tad_mac_fp_s6;

  always @(posedge clk) begin
    if (tad_mac_valid_s5) begin
      tad_mac_fp_mag_s6 <= tad_mac_fp_mag;
      tad_mac_fp_lzc_s6 <= tad_mac_fp_lzc;
      tad_mac_fp_tzc_s6 <= tad_mac_fp_tzc;
      tad_mac_fp_pow2_s6 <= tad_mac_fp_neg & ~|(tad_mac_fp_low & tad_mac_fp_top_scan);
      tad_mac_fp_max_s6 <= tad_mac_fp_max_s5;
      tad_mac_fp_sign_s6 <= tad_mac_fp_neg;
      tad_mac_fp_zero_s6 <= (tad_mac_fp_sum_s5 == {TAD_MAC_FP_SUM_BITS{1'b0}});
      tad_mac_fp_nan_s6 <= tad_mac_fp_nan_s5;
      tad_mac_fp_pos_inf_s6 <= tad_mac_fp_pos_inf_s5;
      tad_mac_fp_neg_inf_s6 <= tad_mac_fp_neg_inf_s5;
      tad_mac_fp_s6 <= tad_mac_fp_s5;
    end
  end

  // Normalize
  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_norm = tad_mac_fp_mag_s6 << tad_mac_fp_lzc_s6;

  // After normalizing, the lowest one lands at tzc + lzc, so the sticky bit
  // is a compare instead of an OR over the shifted bits
  wire [TAD_MAC_FP_LZC_BITS:0] tad_mac_fp_low_place = {1'b0, tad_mac_fp_tzc_s6} + {1'b0, tad_mac_fp_lzc_s6};
  wire tad_mac_fp_sticky = !tad_mac_fp_zero_s6 && !tad_mac_fp_pow2_s6 &&
      (tad_mac_fp_low_place <= TAD_FP_WINDOW - 2 - TAD_MAC_FP_MANT_BITS);

  // The leading one of bit k stands for 2^(E-92+k), so its exponent is E+4
  // less the leading zeros. The field is formed here for both outcomes of
  // the rounding, so s8 only selects.
  wire signed [TAD_MAC_FP_WIDE_BITS-1:0] tad_mac_fp_field_even =
      {tad_mac_fp_max_s6[TAD_MAC_FP_EXP_BITS-1], tad_mac_fp_max_s6} + TAD_MAC_FP_TOP_OFFSET +
      TAD_MAC_FP_FP32_BIAS - {{(TAD_MAC_FP_WIDE_BITS - TAD_MAC_FP_LZC_BITS) {1'b0}}, tad_mac_fp_lzc_s6} +
      {{(TAD_MAC_FP_WIDE_BITS - 1) {1'b0}}, tad_mac_fp_pow2_s6};
  wire signed [TAD_MAC_FP_WIDE_BITS-1:0] tad_mac_fp_field_carry = tad_mac_fp_field_even + 1'b1;

  // s7 registers
  reg [TAD_MAC_FP_MANT_BITS-1:0] tad_mac_fp_mant_s7;
  reg tad_mac_fp_guard_s7;
  reg tad_mac_fp_sticky_s7;
  reg [7:0] tad_mac_fp_field_even_s7;
  reg [7:0] tad_mac_fp_field_carry_s7;
  reg tad_mac_fp_over_even_s7;
  reg tad_mac_fp_over_carry_s7;
  reg tad_mac_fp_under_even_s7;
  reg tad_mac_fp_under_carry_s7;
  reg tad_mac_fp_sign_s7;
  reg tad_mac_fp_zero_s7;
  reg tad_mac_fp_nan_s7;
  reg tad_mac_fp_pos_inf_s7;
  reg tad_mac_fp_neg_inf_s7;
  reg tad_mac_fp_mode_s7;

  always @(posedge clk) begin
    if (tad_mac_valid_s6) begin
      tad_mac_fp_mant_s7 <= tad_mac_fp_pow2_s6 ? {1'b1, {(TAD_MAC_FP_MANT_BITS - 1) {1'b0}}} :
          tad_mac_fp_norm[TAD_FP_WINDOW-1:TAD_FP_WINDOW-TAD_MAC_FP_MANT_BITS];
      tad_mac_fp_guard_s7 <= ~tad_mac_fp_pow2_s6 & tad_mac_fp_norm[TAD_FP_WINDOW-1-TAD_MAC_FP_MANT_BITS];
      tad_mac_fp_sticky_s7 <= tad_mac_fp_sticky;
      tad_mac_fp_field_even_s7 <= tad_mac_fp_field_even[7:0];
      tad_mac_fp_field_carry_s7 <= tad_mac_fp_field_carry[7:0];
      tad_mac_fp_over_even_s7 <= (tad_mac_fp_field_even >= TAD_MAC_FP_FP32_FIELD_MAX);
      tad_mac_fp_over_carry_s7 <= (tad_mac_fp_field_carry >= TAD_MAC_FP_FP32_FIELD_MAX);
      tad_mac_fp_under_even_s7 <= (tad_mac_fp_field_even <= TAD_MAC_FP_FIELD_MIN);
      tad_mac_fp_under_carry_s7 <= (tad_mac_fp_field_carry <= TAD_MAC_FP_FIELD_MIN);
      tad_mac_fp_sign_s7 <= tad_mac_fp_sign_s6;
      tad_mac_fp_zero_s7 <= tad_mac_fp_zero_s6;
      tad_mac_fp_nan_s7 <= tad_mac_fp_nan_s6;
      tad_mac_fp_pos_inf_s7 <= tad_mac_fp_pos_inf_s6;
      tad_mac_fp_neg_inf_s7 <= tad_mac_fp_neg_inf_s6;
      tad_mac_fp_mode_s7 <= tad_mac_fp_s6;
    end
  end

  // Round to nearest even
  // The increment flips every bit up to the lowest zero, which an AND scan
  // finds in log depth where the plain add became a ripple chain.
  wire tad_mac_fp_up = tad_mac_fp_guard_s7 & (tad_mac_fp_sticky_s7 | tad_mac_fp_mant_s7[0]);
  reg [TAD_MAC_FP_MANT_BITS-1:0] tad_mac_fp_ones_scan;
  reg [TAD_MAC_FP_MANT_BITS:0] tad_mac_fp_flip;

  always @(*) begin
    tad_mac_fp_ones_scan = tad_mac_fp_mant_s7;
    for (k = 1; k < TAD_MAC_FP_MANT_BITS; k = k * 2) begin
      tad_mac_fp_ones_scan = tad_mac_fp_ones_scan & ((tad_mac_fp_ones_scan << k) | ((1 << k) - 1));
    end
    tad_mac_fp_flip = {(TAD_MAC_FP_MANT_BITS + 1) {tad_mac_fp_up}} & {tad_mac_fp_ones_scan, 1'b1};
  end

  wire [TAD_MAC_FP_MANT_BITS:0] tad_mac_fp_rounded = {1'b0, tad_mac_fp_mant_s7} ^ tad_mac_fp_flip;
  wire tad_mac_fp_carry = tad_mac_fp_rounded[TAD_MAC_FP_MANT_BITS];
  wire [22:0] tad_mac_fp_frac = tad_mac_fp_carry ? 23'd0 : tad_mac_fp_rounded[22:0];

  // Range checks on the rounded exponent, so a sum that rounds up to the
  // smallest normal stays normal
  wire [7:0] tad_mac_fp_field = tad_mac_fp_carry ? tad_mac_fp_field_carry_s7 : tad_mac_fp_field_even_s7;
  wire tad_mac_fp_over = tad_mac_fp_carry ? tad_mac_fp_over_carry_s7 : tad_mac_fp_over_even_s7;
  wire tad_mac_fp_under = tad_mac_fp_carry ? tad_mac_fp_under_carry_s7 : tad_mac_fp_under_even_s7;

  always @(*) begin
    if (tad_mac_fp_nan_s7) begin
      tad_mac_fp_result = TAD_FP32_QNAN;
    end else if (tad_mac_fp_pos_inf_s7) begin
      tad_mac_fp_result = {1'b0, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_neg_inf_s7) begin
      tad_mac_fp_result = {1'b1, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_zero_s7) begin
      tad_mac_fp_result = 32'd0;
    end else if (tad_mac_fp_over) begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, TAD_MAC_FP_INF};
    end else if (tad_mac_fp_under) begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, 31'd0};
    end else begin
      tad_mac_fp_result = {tad_mac_fp_sign_s7, tad_mac_fp_field, tad_mac_fp_frac};
    end
  end

  // Bypass flags of the result
  // They follow the same select as the result, without decoding its word.
  // A normal result never has an all-ones or all-zeros field.
  wire tad_mac_fp_special = tad_mac_fp_nan_s7 | tad_mac_fp_pos_inf_s7 | tad_mac_fp_neg_inf_s7;

  assign tad_mac_fp_flags[TAD_FLAG_NAN] = tad_mac_fp_nan_s7;
  assign tad_mac_fp_flags[TAD_FLAG_INF] = ~tad_mac_fp_nan_s7 &
      (tad_mac_fp_pos_inf_s7 | tad_mac_fp_neg_inf_s7 | (~tad_mac_fp_zero_s7 & tad_mac_fp_over));
  assign tad_mac_fp_flags[TAD_FLAG_ZERO] = ~tad_mac_fp_special &
      (tad_mac_fp_zero_s7 | (~tad_mac_fp_over & tad_mac_fp_under));
  assign tad_mac_fp_s7 = tad_mac_fp_mode_s7;

endmodule
