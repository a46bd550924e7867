// Floating-point path of one stage, beside the integer path of tad_mac.
// In s2 we multiply the significands exactly while the exponent sums, the
// largest exponent E and each term's shift are found, and NaN and infinity
// are settled from the exponent fields. s3 aligns the products and the
// incoming FP32 value into the 49-bit window below E+4 with a sticky bottom
// bit and compresses them to carry-save form, s4 adds, s5 normalizes, and the
// rounding to FP32 is handed to tad_mac as the value of its s6 register.
module tad_mac_fp (
    clk,
    tad_mac_valid_s1,
    tad_mac_valid_s2,
    tad_mac_valid_s3,
    tad_mac_valid_s4,
    tad_mac_fmt_s1,
    tad_mac_a_s1,
    tad_mac_b_s1,
    tad_mac_acc_s1,
    tad_mac_fp_s5,
    tad_mac_fp_result,
    tad_mac_fp_flags,
    tad_res_st_inv_fp,
    tad_mac_fp_prod_bad
);

  `include "tad_defs.vh"

  localparam TAD_MAC_FP_SLOTS = 4;
  localparam TAD_MAC_FP_EXP_BITS = 10;
  localparam TAD_MAC_FP_SIG_BITS = 11;
  localparam TAD_MAC_FP_PROD_BITS = 22;
  localparam TAD_MAC_FP_FP8_BITS = 4;
  localparam TAD_MAC_FP_SHIFT_BITS = 6;
  localparam TAD_MAC_FP_ACC_SIG_BITS = 24;
  localparam TAD_MAC_FP_SUM_BITS = TAD_FP_WINDOW + 1;

  // Bit 44 of the window is the position E, so a term whose leading bit has
  // the weight of E lands there. The product of two m-bit fractions has 2m
  // fraction bits and the FP32 significand has 23.
  localparam TAD_MAC_FP_LEAD = TAD_FP_WINDOW - 5;
  localparam TAD_MAC_FP_PLACE_E4M3 = TAD_MAC_FP_LEAD - 6;
  localparam TAD_MAC_FP_PLACE_E5M2 = TAD_MAC_FP_LEAD - 4;
  localparam TAD_MAC_FP_PLACE_BF16 = TAD_MAC_FP_LEAD - 14;
  localparam TAD_MAC_FP_PLACE_FP16 = TAD_MAC_FP_LEAD - 20;
  localparam TAD_MAC_FP_PLACE_ACC = TAD_MAC_FP_LEAD - 23;

  localparam [TAD_MAC_FP_EXP_BITS-1:0] TAD_MAC_FP_EXP_NONE = {
    1'b1, {(TAD_MAC_FP_EXP_BITS - 1) {1'b0}}
  };

  input wire clk;
  input wire tad_mac_valid_s1;
  input wire tad_mac_valid_s2;
  input wire tad_mac_valid_s3;
  input wire tad_mac_valid_s4;
  input wire [3:0] tad_mac_fmt_s1;
  input wire [31:0] tad_mac_a_s1;
  input wire [31:0] tad_mac_b_s1;
  input wire [31:0] tad_mac_acc_s1;
  output wire tad_mac_fp_s5;
  output wire [31:0] tad_mac_fp_result;
  output wire [2:0] tad_mac_fp_flags;
  input wire tad_res_st_inv_fp;
  output wire tad_mac_fp_prod_bad;

  integer i;

  // Format of the row
  wire tad_mac_fp8_s1 = (tad_mac_fmt_s1 == TAD_FMT_E4M3) | (tad_mac_fmt_s1 == TAD_FMT_E5M2);
  wire tad_mac_fp_s1 = tad_mac_fp8_s1 | (tad_mac_fmt_s1 == TAD_FMT_BF16) |
      (tad_mac_fmt_s1 == TAD_FMT_FP16);

  // Element decode
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_a_sign;
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_a_exp;
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_a_sig;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_a_zero;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_a_inf;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_a_nan;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_b_sign;
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_b_exp;
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_b_sig;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_b_zero;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_b_inf;
  wire [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_b_nan;

  tad_mac_fp_unpack u_unpack_a (
      .tad_mac_fp_word(tad_mac_a_s1),
      .tad_mac_fp_fmt (tad_mac_fmt_s1),
      .tad_mac_fp_sign(tad_mac_fp_a_sign),
      .tad_mac_fp_exp (tad_mac_fp_a_exp),
      .tad_mac_fp_sig (tad_mac_fp_a_sig),
      .tad_mac_fp_zero(tad_mac_fp_a_zero),
      .tad_mac_fp_inf (tad_mac_fp_a_inf),
      .tad_mac_fp_nan (tad_mac_fp_a_nan)
  );

  tad_mac_fp_unpack u_unpack_b (
      .tad_mac_fp_word(tad_mac_b_s1),
      .tad_mac_fp_fmt (tad_mac_fmt_s1),
      .tad_mac_fp_sign(tad_mac_fp_b_sign),
      .tad_mac_fp_exp (tad_mac_fp_b_exp),
      .tad_mac_fp_sig (tad_mac_fp_b_sig),
      .tad_mac_fp_zero(tad_mac_fp_b_zero),
      .tad_mac_fp_inf (tad_mac_fp_b_inf),
      .tad_mac_fp_nan (tad_mac_fp_b_nan)
  );

  // Incoming FP32 value, denormals flushed
  wire tad_mac_fp_c_sign = tad_mac_acc_s1[31];
  wire [7:0] tad_mac_fp_c_field = tad_mac_acc_s1[30:23];
  wire tad_mac_fp_c_zero = (tad_mac_fp_c_field == 8'd0);
  wire tad_mac_fp_c_top = (tad_mac_fp_c_field == 8'd255);
  wire tad_mac_fp_c_inf = tad_mac_fp_c_top & (tad_mac_acc_s1[22:0] == 23'd0);
  wire tad_mac_fp_c_nan = tad_mac_fp_c_top & (tad_mac_acc_s1[22:0] != 23'd0);
  wire [TAD_MAC_FP_ACC_SIG_BITS-1:0] tad_mac_fp_c_sig = {1'b1, tad_mac_acc_s1[22:0]};
  wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_c_exp = {2'd0, tad_mac_fp_c_field} - 10'd127;

  // Significand multipliers
  // Slots 0 and 1 serve every format at 11x11, slots 2 and 3 only FP8 at
  // 4x4. A testbench forces faults onto this wire, which the datapath and
  // the residue check both read.
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_sig_prod;

  genvar g;
  generate
    for (g = 0; g < TAD_MAC_FP_SLOTS; g = g + 1) begin : g_mul
      if (g < 2) begin : g_wide
        assign tad_mac_fp_sig_prod[TAD_MAC_FP_PROD_BITS*g+:TAD_MAC_FP_PROD_BITS] =
            tad_mac_fp_a_sig[TAD_MAC_FP_SIG_BITS*g+:TAD_MAC_FP_SIG_BITS] *
            tad_mac_fp_b_sig[TAD_MAC_FP_SIG_BITS*g+:TAD_MAC_FP_SIG_BITS];
      end else begin : g_narrow
        wire [2*TAD_MAC_FP_FP8_BITS-1:0] tad_mac_fp_fp8_prod =
            tad_mac_fp_a_sig[TAD_MAC_FP_SIG_BITS*g+:TAD_MAC_FP_FP8_BITS] *
            tad_mac_fp_b_sig[TAD_MAC_FP_SIG_BITS*g+:TAD_MAC_FP_FP8_BITS];

        assign tad_mac_fp_sig_prod[TAD_MAC_FP_PROD_BITS*g+:TAD_MAC_FP_PROD_BITS] = {
          {(TAD_MAC_FP_PROD_BITS - 2 * TAD_MAC_FP_FP8_BITS) {1'b0}}, tad_mac_fp_fp8_prod
        };
      end
    end
  endgenerate

  // Product residue check
  tad_res_fp u_res_fp (
      .tad_mac_fp_a_sig   (tad_mac_fp_a_sig),
      .tad_mac_fp_b_sig   (tad_mac_fp_b_sig),
      .tad_mac_fp_sig_prod(tad_mac_fp_sig_prod),
      .tad_res_st_invert  (tad_res_st_inv_fp),
      .tad_res_fp_bad     (tad_mac_fp_prod_bad)
  );

  // Product exponents and bypass classes
  reg signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_prod_exp[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_sign;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_live;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_inf;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_nan;
  reg tad_mac_fp_pos_inf;
  reg tad_mac_fp_neg_inf;
  reg tad_mac_fp_nan;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_prod_sign[i] = tad_mac_fp_a_sign[i] ^ tad_mac_fp_b_sign[i];
      tad_mac_fp_prod_live[i] = ~tad_mac_fp_a_zero[i] & ~tad_mac_fp_b_zero[i];
      tad_mac_fp_prod_exp[i] = tad_mac_fp_prod_live[i] ?
          tad_mac_fp_a_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] +
          tad_mac_fp_b_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] : TAD_MAC_FP_EXP_NONE;
      tad_mac_fp_prod_inf[i] = tad_mac_fp_a_inf[i] | tad_mac_fp_b_inf[i];
      tad_mac_fp_prod_nan[i] = tad_mac_fp_a_nan[i] | tad_mac_fp_b_nan[i] |
          (tad_mac_fp_a_inf[i] & tad_mac_fp_b_zero[i]) | (tad_mac_fp_a_zero[i] & tad_mac_fp_b_inf[i]);
    end
    tad_mac_fp_pos_inf = (|(tad_mac_fp_prod_inf & ~tad_mac_fp_prod_sign)) |
        (tad_mac_fp_c_inf & ~tad_mac_fp_c_sign);
    tad_mac_fp_neg_inf = (|(tad_mac_fp_prod_inf & tad_mac_fp_prod_sign)) |
        (tad_mac_fp_c_inf & tad_mac_fp_c_sign);
    tad_mac_fp_nan = (|tad_mac_fp_prod_nan) | tad_mac_fp_c_nan |
        (tad_mac_fp_pos_inf & tad_mac_fp_neg_inf);
  end

  // Largest exponent and shifts
  // A zero term takes the most negative exponent, so it never wins and its
  // shift is don't-care because its bits are cleared at the alignment.
  wire signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_acc_exp = tad_mac_fp_c_zero ?
      TAD_MAC_FP_EXP_NONE : tad_mac_fp_c_exp;
  wire signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max01 =
      (tad_mac_fp_prod_exp[0] > tad_mac_fp_prod_exp[1]) ? tad_mac_fp_prod_exp[0] : tad_mac_fp_prod_exp[1];
  wire signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max23 =
      (tad_mac_fp_prod_exp[2] > tad_mac_fp_prod_exp[3]) ? tad_mac_fp_prod_exp[2] : tad_mac_fp_prod_exp[3];
  wire signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_prod =
      (tad_mac_fp_max01 > tad_mac_fp_max23) ? tad_mac_fp_max01 : tad_mac_fp_max23;
  wire signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max =
      (tad_mac_fp_max_prod > tad_mac_fp_acc_exp) ? tad_mac_fp_max_prod : tad_mac_fp_acc_exp;

  function automatic [TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_shift;
    input signed [TAD_MAC_FP_EXP_BITS-1:0] top;
    input signed [TAD_MAC_FP_EXP_BITS-1:0] own;
    reg [TAD_MAC_FP_EXP_BITS:0] distance;
    begin
      distance = {top[TAD_MAC_FP_EXP_BITS-1], top} - {own[TAD_MAC_FP_EXP_BITS-1], own};
      tad_mac_fp_shift = (distance[TAD_MAC_FP_EXP_BITS:TAD_MAC_FP_SHIFT_BITS] != 0) ?
          {TAD_MAC_FP_SHIFT_BITS{1'b1}} : distance[TAD_MAC_FP_SHIFT_BITS-1:0];
    end
  endfunction

  // s2 registers
  reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_prod_s2;
  reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_prod_shift_s2;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_sign_s2;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_live_s2;
  reg [TAD_MAC_FP_ACC_SIG_BITS-1:0] tad_mac_fp_acc_sig_s2;
  reg [TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_acc_shift_s2;
  reg tad_mac_fp_acc_sign_s2;
  reg tad_mac_fp_acc_live_s2;
  reg signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s2;
  reg [3:0] tad_mac_fp_fmt_s2;
  reg tad_mac_fp_nan_s2;
  reg tad_mac_fp_pos_inf_s2;
  reg tad_mac_fp_neg_inf_s2;
  reg tad_mac_fp_s2;

  always @(posedge clk) begin
    if (tad_mac_valid_s1) begin
      tad_mac_fp_prod_s2 <= tad_mac_fp_sig_prod;
      for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
        tad_mac_fp_prod_shift_s2[TAD_MAC_FP_SHIFT_BITS*i+:TAD_MAC_FP_SHIFT_BITS] <=
            tad_mac_fp_shift(tad_mac_fp_max, tad_mac_fp_prod_exp[i]);
      end
      tad_mac_fp_prod_sign_s2 <= tad_mac_fp_prod_sign;
      tad_mac_fp_prod_live_s2 <= tad_mac_fp_prod_live;
      tad_mac_fp_acc_sig_s2 <= tad_mac_fp_c_sig;
      tad_mac_fp_acc_shift_s2 <= tad_mac_fp_shift(tad_mac_fp_max, tad_mac_fp_acc_exp);
      tad_mac_fp_acc_sign_s2 <= tad_mac_fp_c_sign;
      tad_mac_fp_acc_live_s2 <= ~tad_mac_fp_c_zero;
      tad_mac_fp_max_s2 <= tad_mac_fp_max;
      tad_mac_fp_fmt_s2 <= tad_mac_fmt_s1;
      tad_mac_fp_nan_s2 <= tad_mac_fp_nan;
      tad_mac_fp_pos_inf_s2 <= tad_mac_fp_pos_inf;
      tad_mac_fp_neg_inf_s2 <= tad_mac_fp_neg_inf;
      tad_mac_fp_s2 <= tad_mac_fp_s1;
    end
  end

  // s3 alignment
  // Each term is placed with its leading bit at window bit 44 or 45 for a
  // zero shift, shifted right, and the bits that fall out are ORed into
  // window bit 0 before the sign is applied in the adder.
  function automatic [TAD_FP_WINDOW-1:0] tad_mac_fp_align;
    input [TAD_FP_WINDOW-1:0] placed;
    input [TAD_MAC_FP_SHIFT_BITS-1:0] shift;
    reg [TAD_FP_WINDOW-1:0] lost;
    begin
      lost = placed & ~({TAD_FP_WINDOW{1'b1}} << shift);
      tad_mac_fp_align = (placed >> shift) | {{(TAD_FP_WINDOW - 1) {1'b0}}, |lost};
    end
  endfunction

  reg [TAD_FP_WINDOW-1:0] tad_mac_fp_placed[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_slot_prod;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_slot_prod = tad_mac_fp_prod_live_s2[i] ?
          tad_mac_fp_prod_s2[TAD_MAC_FP_PROD_BITS*i+:TAD_MAC_FP_PROD_BITS] : {TAD_MAC_FP_PROD_BITS{1'b0}};
      case (tad_mac_fp_fmt_s2)
        TAD_FMT_E4M3:
        tad_mac_fp_placed[i] = {
          {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_E4M3 - 8) {1'b0}},
          tad_mac_fp_slot_prod[7:0],
          {TAD_MAC_FP_PLACE_E4M3{1'b0}}
        };
        TAD_FMT_E5M2:
        tad_mac_fp_placed[i] = {
          {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_E5M2 - 6) {1'b0}},
          tad_mac_fp_slot_prod[5:0],
          {TAD_MAC_FP_PLACE_E5M2{1'b0}}
        };
        TAD_FMT_BF16:
        tad_mac_fp_placed[i] = {
          {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_BF16 - 16) {1'b0}},
          tad_mac_fp_slot_prod[15:0],
          {TAD_MAC_FP_PLACE_BF16{1'b0}}
        };
        default:
        tad_mac_fp_placed[i] = {
          {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_FP16 - TAD_MAC_FP_PROD_BITS) {1'b0}},
          tad_mac_fp_slot_prod,
          {TAD_MAC_FP_PLACE_FP16{1'b0}}
        };
      endcase
    end
  end

  wire [TAD_FP_WINDOW-1:0] tad_mac_fp_acc_placed = {
    {(TAD_FP_WINDOW - TAD_MAC_FP_PLACE_ACC - TAD_MAC_FP_ACC_SIG_BITS) {1'b0}},
    tad_mac_fp_acc_sig_s2 & {TAD_MAC_FP_ACC_SIG_BITS{tad_mac_fp_acc_live_s2}},
    {TAD_MAC_FP_PLACE_ACC{1'b0}}
  };

  // Signed terms in carry-save form
  // Each term enters as its one's complement when negative, and the count of
  // negative terms supplies the missing ones in s4. The three 3:2 layers keep
  // the s3 register at two sum-wide words instead of five terms.
  function automatic [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_compress;
    input [TAD_MAC_FP_SUM_BITS-1:0] x;
    input [TAD_MAC_FP_SUM_BITS-1:0] y;
    input [TAD_MAC_FP_SUM_BITS-1:0] z;
    reg [TAD_MAC_FP_SUM_BITS-2:0] majority;
    begin
      majority = (x[TAD_MAC_FP_SUM_BITS-2:0] & y[TAD_MAC_FP_SUM_BITS-2:0]) |
          (x[TAD_MAC_FP_SUM_BITS-2:0] & z[TAD_MAC_FP_SUM_BITS-2:0]) |
          (y[TAD_MAC_FP_SUM_BITS-2:0] & z[TAD_MAC_FP_SUM_BITS-2:0]);
      tad_mac_fp_compress = {x ^ y ^ z, majority, 1'b0};
    end
  endfunction

  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_addend[0:TAD_MAC_FP_SLOTS];
  reg [TAD_MAC_FP_SLOTS:0] tad_mac_fp_negative;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer0;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer1;
  reg [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer2;
  reg [2:0] tad_mac_fp_negatives;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_negative[i] = tad_mac_fp_prod_sign_s2[i];
      tad_mac_fp_addend[i] = {1'b0, tad_mac_fp_align(
        tad_mac_fp_placed[i],
        tad_mac_fp_prod_shift_s2[TAD_MAC_FP_SHIFT_BITS*i+:TAD_MAC_FP_SHIFT_BITS]
      )} ^ {TAD_MAC_FP_SUM_BITS{tad_mac_fp_negative[i]}};
    end
    tad_mac_fp_negative[TAD_MAC_FP_SLOTS] = tad_mac_fp_acc_sign_s2;
    tad_mac_fp_addend[TAD_MAC_FP_SLOTS] =
        {1'b0, tad_mac_fp_align(tad_mac_fp_acc_placed, tad_mac_fp_acc_shift_s2)} ^
        {TAD_MAC_FP_SUM_BITS{tad_mac_fp_negative[TAD_MAC_FP_SLOTS]}};

    tad_mac_fp_layer0 =
        tad_mac_fp_compress(tad_mac_fp_addend[0], tad_mac_fp_addend[1], tad_mac_fp_addend[2]);
    tad_mac_fp_layer1 = tad_mac_fp_compress(
      tad_mac_fp_layer0[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer0[TAD_MAC_FP_SUM_BITS-1:0],
      tad_mac_fp_addend[3]
    );
    tad_mac_fp_layer2 = tad_mac_fp_compress(
      tad_mac_fp_layer1[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS],
      tad_mac_fp_layer1[TAD_MAC_FP_SUM_BITS-1:0],
      tad_mac_fp_addend[TAD_MAC_FP_SLOTS]
    );

    tad_mac_fp_negatives = 3'd0;
    for (i = 0; i <= TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_negatives = tad_mac_fp_negatives + {2'd0, tad_mac_fp_negative[i]};
    end
  end

  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_part_sum_s3;
  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_part_carry_s3;
  reg [2:0] tad_mac_fp_negatives_s3;
  reg signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s3;
  reg tad_mac_fp_nan_s3;
  reg tad_mac_fp_pos_inf_s3;
  reg tad_mac_fp_neg_inf_s3;
  reg tad_mac_fp_s3;

  always @(posedge clk) begin
    if (tad_mac_valid_s2) begin
      tad_mac_fp_part_sum_s3 <= tad_mac_fp_layer2[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS];
      tad_mac_fp_part_carry_s3 <= tad_mac_fp_layer2[TAD_MAC_FP_SUM_BITS-1:0];
      tad_mac_fp_negatives_s3 <= tad_mac_fp_negatives;
      tad_mac_fp_max_s3 <= tad_mac_fp_max_s2;
      tad_mac_fp_nan_s3 <= tad_mac_fp_nan_s2;
      tad_mac_fp_pos_inf_s3 <= tad_mac_fp_pos_inf_s2;
      tad_mac_fp_neg_inf_s3 <= tad_mac_fp_neg_inf_s2;
      tad_mac_fp_s3 <= tad_mac_fp_s2;
    end
  end

  // s4 signed sum
  // Five terms below 2^46 each cannot reach 2^49, so one sign bit above the
  // window is enough and the carry out of the top is dropped.
  // The add is split at the middle and the upper half is formed for both
  // carries, because the whole-width adder missed the cycle at the slow corner.
  // The negative count is first folded in by one more 3:2 layer, so the
  // lower half carries at most one.
  localparam TAD_MAC_FP_LOW_BITS = TAD_MAC_FP_SUM_BITS / 2;

  wire [2*TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_layer3 = tad_mac_fp_compress(
      tad_mac_fp_part_sum_s3,
      tad_mac_fp_part_carry_s3,
      {{(TAD_MAC_FP_SUM_BITS - 3) {1'b0}}, tad_mac_fp_negatives_s3}
  );
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_final_sum =
      tad_mac_fp_layer3[2*TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_SUM_BITS];
  wire [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_final_carry = tad_mac_fp_layer3[TAD_MAC_FP_SUM_BITS-1:0];

  wire [TAD_MAC_FP_LOW_BITS:0] tad_mac_fp_sum_low =
      {1'b0, tad_mac_fp_final_sum[TAD_MAC_FP_LOW_BITS-1:0]} +
      {1'b0, tad_mac_fp_final_carry[TAD_MAC_FP_LOW_BITS-1:0]};
  wire [TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS] tad_mac_fp_sum_high =
      tad_mac_fp_final_sum[TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS] +
      tad_mac_fp_final_carry[TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS];
  wire [TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS] tad_mac_fp_sum_high_inc =
      tad_mac_fp_final_sum[TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS] +
      tad_mac_fp_final_carry[TAD_MAC_FP_SUM_BITS-1:TAD_MAC_FP_LOW_BITS] + 1'b1;

  reg [TAD_MAC_FP_SUM_BITS-1:0] tad_mac_fp_sum_s4;
  reg signed [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s4;
  reg tad_mac_fp_nan_s4;
  reg tad_mac_fp_pos_inf_s4;
  reg tad_mac_fp_neg_inf_s4;
  reg tad_mac_fp_s4;

  always @(posedge clk) begin
    if (tad_mac_valid_s3) begin
      tad_mac_fp_sum_s4 <= {
        tad_mac_fp_sum_low[TAD_MAC_FP_LOW_BITS] ? tad_mac_fp_sum_high_inc : tad_mac_fp_sum_high,
        tad_mac_fp_sum_low[TAD_MAC_FP_LOW_BITS-1:0]
      };
      tad_mac_fp_max_s4 <= tad_mac_fp_max_s3;
      tad_mac_fp_nan_s4 <= tad_mac_fp_nan_s3;
      tad_mac_fp_pos_inf_s4 <= tad_mac_fp_pos_inf_s3;
      tad_mac_fp_neg_inf_s4 <= tad_mac_fp_neg_inf_s3;
      tad_mac_fp_s4 <= tad_mac_fp_s3;
    end
  end

  // s5 normalize and s6 round
  tad_mac_fp_round u_round (
      .clk                  (clk),
      .tad_mac_valid_s4     (tad_mac_valid_s4),
      .tad_mac_fp_sum_s4    (tad_mac_fp_sum_s4),
      .tad_mac_fp_max_s4    (tad_mac_fp_max_s4),
      .tad_mac_fp_nan_s4    (tad_mac_fp_nan_s4),
      .tad_mac_fp_pos_inf_s4(tad_mac_fp_pos_inf_s4),
      .tad_mac_fp_neg_inf_s4(tad_mac_fp_neg_inf_s4),
      .tad_mac_fp_s4        (tad_mac_fp_s4),
      .tad_mac_fp_s5        (tad_mac_fp_s5),
      .tad_mac_fp_result    (tad_mac_fp_result),
      .tad_mac_fp_flags     (tad_mac_fp_flags)
  );

endmodule
