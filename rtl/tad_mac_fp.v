// Floating-point path of one stage, beside the integer path of tad_mac.
// s2 holds the decoded elements, the product exponents and the bypass classes
// of the row, s3 the exact significand products, the largest exponent E, each
// term's shift and the candidate for the isolated term rule. tad_mac_fp_align
// then aligns, compresses and adds the terms into s5, and tad_mac_fp_round
// normalizes and rounds to FP32 for the s8 register of tad_mac. The incoming
// value is classed by its flags only.
module tad_mac_fp (
    clk,
    tad_mac_valid_s1,
    tad_mac_valid_s2,
    tad_mac_valid_s3,
    tad_mac_valid_s4,
    tad_mac_valid_s5,
    tad_mac_valid_s6,
    tad_mac_float_s1,
    tad_mac_fp_fmt_a_s1,
    tad_mac_fp_fmt_b_s1,
    tad_mac_a_s1,
    tad_mac_b_s1,
    tad_mac_acc_s1,
    tad_mac_acc_flags_s1,
    tad_res_st_inv_fp,
    tad_mac_fp_s7,
    tad_mac_fp_result,
    tad_mac_fp_flags,
    tad_mac_fp_prod_bad_s3
);

  `include "tad_defs.vh"

  localparam TAD_MAC_FP_SLOTS = 4;
  localparam TAD_MAC_FP_FMTS = 4;
  localparam TAD_MAC_FP_EXP_BITS = 10;
  localparam TAD_MAC_FP_SIG_BITS = 11;
  localparam TAD_MAC_FP_PROD_BITS = 22;
  localparam TAD_MAC_FP_FP8_BITS = 4;
  localparam TAD_MAC_FP_SHIFT_BITS = 7;
  localparam TAD_MAC_FP_ACC_SIG_BITS = 24;
  localparam TAD_MAC_FP_BF16 = 2;
  localparam TAD_MAC_FP_FP16 = 3;

  localparam [TAD_MAC_FP_EXP_BITS-1:0] TAD_MAC_FP_EXP_NONE = {
    1'b1, {(TAD_MAC_FP_EXP_BITS - 1) {1'b0}}
  };

  input wire clk;
  input wire tad_mac_valid_s1;
  input wire tad_mac_valid_s2;
  input wire tad_mac_valid_s3;
  input wire tad_mac_valid_s4;
  input wire tad_mac_valid_s5;
  input wire tad_mac_valid_s6;
  input wire tad_mac_float_s1;
  input wire [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_a_s1;
  input wire [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_b_s1;
  input wire [31:0] tad_mac_a_s1;
  input wire [31:0] tad_mac_b_s1;
  input wire [31:0] tad_mac_acc_s1;
  input wire [2:0] tad_mac_acc_flags_s1;
  input wire tad_res_st_inv_fp;
  output wire tad_mac_fp_s7;
  output wire [31:0] tad_mac_fp_result;
  output wire [2:0] tad_mac_fp_flags;
  output wire tad_mac_fp_prod_bad_s3;

  integer i;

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
      .tad_mac_fp_fmt (tad_mac_fp_fmt_a_s1),
      .tad_mac_fp_sign(tad_mac_fp_a_sign),
      .tad_mac_fp_exp (tad_mac_fp_a_exp),
      .tad_mac_fp_sig (tad_mac_fp_a_sig),
      .tad_mac_fp_zero(tad_mac_fp_a_zero),
      .tad_mac_fp_inf (tad_mac_fp_a_inf),
      .tad_mac_fp_nan (tad_mac_fp_a_nan)
  );

  tad_mac_fp_unpack u_unpack_b (
      .tad_mac_fp_word(tad_mac_b_s1),
      .tad_mac_fp_fmt (tad_mac_fp_fmt_b_s1),
      .tad_mac_fp_sign(tad_mac_fp_b_sign),
      .tad_mac_fp_exp (tad_mac_fp_b_exp),
      .tad_mac_fp_sig (tad_mac_fp_b_sig),
      .tad_mac_fp_zero(tad_mac_fp_b_zero),
      .tad_mac_fp_inf (tad_mac_fp_b_inf),
      .tad_mac_fp_nan (tad_mac_fp_b_nan)
  );

  // Incoming FP32 value
  // Its class comes from the flags that travel with it, so the exponent
  // field is only read for its value. A zero flag also stands for a denormal
  // seed, which is flushed.
  wire tad_mac_fp_c_sign = tad_mac_acc_s1[31];
  wire tad_mac_fp_c_zero = tad_mac_acc_flags_s1[TAD_FLAG_ZERO];
  wire tad_mac_fp_c_inf = tad_mac_acc_flags_s1[TAD_FLAG_INF];
  wire tad_mac_fp_c_nan = tad_mac_acc_flags_s1[TAD_FLAG_NAN];
  wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_c_exp = {2'd0, tad_mac_acc_s1[30:23]} - 10'd127;

  // Product exponents and bypass classes
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_prod_exp[0:TAD_MAC_FP_SLOTS-1];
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

  // s2 registers
  // Slots 2 and 3 only ever hold FP8 significands, so they keep four bits.
  reg [TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_a_sig_s2[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_b_sig_s2[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_prod_exp_s2[0:TAD_MAC_FP_SLOTS-1];
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_sign_s2;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_live_s2;
  reg [TAD_MAC_FP_ACC_SIG_BITS-2:0] tad_mac_fp_acc_frac_s2;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_acc_exp_s2;
  reg tad_mac_fp_acc_sign_s2;
  reg tad_mac_fp_acc_live_s2;
  reg [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_s2;
  reg tad_mac_fp_nan_s2;
  reg tad_mac_fp_pos_inf_s2;
  reg tad_mac_fp_neg_inf_s2;
  reg tad_mac_fp_s2;

  always @(posedge clk) begin
    if (tad_mac_valid_s1) begin
      for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
        if (i < 2) begin
          tad_mac_fp_a_sig_s2[i] <= tad_mac_fp_a_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS];
          tad_mac_fp_b_sig_s2[i] <= tad_mac_fp_b_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS];
        end else begin
          tad_mac_fp_a_sig_s2[i] <= {
            {(TAD_MAC_FP_SIG_BITS - TAD_MAC_FP_FP8_BITS) {1'b0}},
            tad_mac_fp_a_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_FP8_BITS]
          };
          tad_mac_fp_b_sig_s2[i] <= {
            {(TAD_MAC_FP_SIG_BITS - TAD_MAC_FP_FP8_BITS) {1'b0}},
            tad_mac_fp_b_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_FP8_BITS]
          };
        end
        tad_mac_fp_prod_exp_s2[i] <= tad_mac_fp_prod_exp[i];
      end
      tad_mac_fp_prod_sign_s2 <= tad_mac_fp_prod_sign;
      tad_mac_fp_prod_live_s2 <= tad_mac_fp_prod_live;
      tad_mac_fp_acc_frac_s2 <= tad_mac_acc_s1[22:0];
      tad_mac_fp_acc_exp_s2 <= tad_mac_fp_c_zero ? TAD_MAC_FP_EXP_NONE : tad_mac_fp_c_exp;
      tad_mac_fp_acc_sign_s2 <= tad_mac_fp_c_sign;
      tad_mac_fp_acc_live_s2 <= ~tad_mac_fp_c_zero;
      tad_mac_fp_fmt_s2 <= tad_mac_fp_fmt_a_s1;
      tad_mac_fp_nan_s2 <= tad_mac_fp_nan;
      tad_mac_fp_pos_inf_s2 <= tad_mac_fp_pos_inf;
      tad_mac_fp_neg_inf_s2 <= tad_mac_fp_neg_inf;
      tad_mac_fp_s2 <= tad_mac_float_s1;
    end
  end

  // Significand multipliers
  // Slots 0 and 1 serve every format at 11x11, slots 2 and 3 only FP8, with
  // their upper seven bits tied to zero. A testbench forces faults onto the
  // product ports, which the s3 register and the residue check both read.
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_sig_prod;

  genvar g;
  generate
    for (g = 0; g < TAD_MAC_FP_SLOTS; g = g + 1) begin : g_mul
      tad_mac_fp_mul u_mul (
          .tad_mac_fp_mul_a(tad_mac_fp_a_sig_s2[g]),
          .tad_mac_fp_mul_b(tad_mac_fp_b_sig_s2[g]),
          .tad_mac_fp_mul_p(tad_mac_fp_sig_prod[TAD_MAC_FP_PROD_BITS*g+:TAD_MAC_FP_PROD_BITS])
      );
    end
  endgenerate

  // Largest exponent and shifts
  // A zero term takes the most negative exponent, so it never wins and its
  // shift is don't-care because its bits are cleared at the alignment. All
  // ten pairs are compared at once and the winner selects E as an AND-OR,
  // because a tree of compare and select stages missed the cycle. Ties go
  // to the lower index, which gives the same E.
  localparam TAD_MAC_FP_TERMS = TAD_MAC_FP_SLOTS + 1;

  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_term_exp[0:TAD_MAC_FP_TERMS-1];
  reg [TAD_MAC_FP_TERMS-1:0] tad_mac_fp_wins;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max;
  integer j;

  always @(*) begin
    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_term_exp[i] = tad_mac_fp_prod_exp_s2[i];
    end
    tad_mac_fp_term_exp[TAD_MAC_FP_SLOTS] = tad_mac_fp_acc_exp_s2;

    tad_mac_fp_wins = {TAD_MAC_FP_TERMS{1'b1}};
    for (i = 0; i < TAD_MAC_FP_TERMS; i = i + 1) begin
      for (j = i + 1; j < TAD_MAC_FP_TERMS; j = j + 1) begin
        if ($signed(tad_mac_fp_term_exp[i]) >= $signed(tad_mac_fp_term_exp[j])) begin
          tad_mac_fp_wins[j] = 1'b0;
        end else begin
          tad_mac_fp_wins[i] = 1'b0;
        end
      end
    end

    tad_mac_fp_max = {TAD_MAC_FP_EXP_BITS{1'b0}};
    for (i = 0; i < TAD_MAC_FP_TERMS; i = i + 1) begin
      tad_mac_fp_max = tad_mac_fp_max |
          ({TAD_MAC_FP_EXP_BITS{tad_mac_fp_wins[i]}} & tad_mac_fp_term_exp[i]);
    end
  end

  // Isolated term candidate
  // When two of c, p0 and p1 cancel, they are at most one place apart and one
  // of them sets E, while a cut term lies below 2^(E-68). So the term that the
  // rule can take has the smallest exponent of the three. In an FP8 row only c
  // can be cut alone. The compares are written as those of E above, so that
  // synthesis shares them. Bits: p0, p1, c.
  localparam TAD_MAC_FP_CAND = 3;
  localparam TAD_MAC_FP_CAND_ACC = 2;

  reg tad_mac_fp_p0_low;
  reg tad_mac_fp_p1_low;
  reg tad_mac_fp_half_fmt;
  reg [TAD_MAC_FP_CAND-1:0] tad_mac_fp_cand;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_cand_exp;

  always @(*) begin
    tad_mac_fp_p0_low = !($signed(tad_mac_fp_term_exp[0]) >= $signed(tad_mac_fp_term_exp[1])) &&
        !($signed(tad_mac_fp_term_exp[0]) >= $signed(tad_mac_fp_term_exp[TAD_MAC_FP_SLOTS]));
    tad_mac_fp_p1_low = ($signed(tad_mac_fp_term_exp[0]) >= $signed(tad_mac_fp_term_exp[1])) &&
        !($signed(tad_mac_fp_term_exp[1]) >= $signed(tad_mac_fp_term_exp[TAD_MAC_FP_SLOTS]));
    tad_mac_fp_half_fmt = tad_mac_fp_fmt_s2[TAD_MAC_FP_BF16] | tad_mac_fp_fmt_s2[TAD_MAC_FP_FP16];
    tad_mac_fp_cand[0] = tad_mac_fp_half_fmt & tad_mac_fp_p0_low;
    tad_mac_fp_cand[1] = tad_mac_fp_half_fmt & tad_mac_fp_p1_low;
    tad_mac_fp_cand[TAD_MAC_FP_CAND_ACC] = ~tad_mac_fp_cand[0] & ~tad_mac_fp_cand[1];
    tad_mac_fp_cand_exp = ({TAD_MAC_FP_EXP_BITS{tad_mac_fp_cand[0]}} & tad_mac_fp_term_exp[0]) |
        ({TAD_MAC_FP_EXP_BITS{tad_mac_fp_cand[1]}} & tad_mac_fp_term_exp[1]) |
        ({TAD_MAC_FP_EXP_BITS{tad_mac_fp_cand[TAD_MAC_FP_CAND_ACC]}} &
         tad_mac_fp_term_exp[TAD_MAC_FP_SLOTS]);
  end

  function automatic [TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_shift;
    input [TAD_MAC_FP_EXP_BITS-1:0] top;
    input [TAD_MAC_FP_EXP_BITS-1:0] own;
    reg [TAD_MAC_FP_EXP_BITS:0] distance;
    begin
      distance = {top[TAD_MAC_FP_EXP_BITS-1], top} - {own[TAD_MAC_FP_EXP_BITS-1], own};
      tad_mac_fp_shift = (distance[TAD_MAC_FP_EXP_BITS:TAD_MAC_FP_SHIFT_BITS] != 0) ?
          {TAD_MAC_FP_SHIFT_BITS{1'b1}} : distance[TAD_MAC_FP_SHIFT_BITS-1:0];
    end
  endfunction

  // s3 registers
  // The format is copied once per slot, because each copy selects the place
  // of a whole window-wide term in the next cycle.
  reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_PROD_BITS-1:0] tad_mac_fp_prod_s3;
  reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_prod_shift_s3;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_sign_s3;
  reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_prod_live_s3;
  reg [TAD_MAC_FP_ACC_SIG_BITS-2:0] tad_mac_fp_acc_frac_s3;
  reg [TAD_MAC_FP_SHIFT_BITS-1:0] tad_mac_fp_acc_shift_s3;
  reg tad_mac_fp_acc_sign_s3;
  reg tad_mac_fp_acc_live_s3;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s3;
  reg [TAD_MAC_FP_CAND-1:0] tad_mac_fp_cand_s3;
  reg [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_cand_exp_s3;
  reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_s3;
  reg tad_mac_fp_nan_s3;
  reg tad_mac_fp_pos_inf_s3;
  reg tad_mac_fp_neg_inf_s3;
  reg tad_mac_fp_s3;

  always @(posedge clk) begin
    if (tad_mac_valid_s2) begin
      tad_mac_fp_prod_s3 <= tad_mac_fp_sig_prod;
      for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
        tad_mac_fp_prod_shift_s3[TAD_MAC_FP_SHIFT_BITS*i+:TAD_MAC_FP_SHIFT_BITS] <=
            tad_mac_fp_shift(
            tad_mac_fp_max, tad_mac_fp_prod_exp_s2[i]
        );
        tad_mac_fp_fmt_s3[TAD_MAC_FP_FMTS*i+:TAD_MAC_FP_FMTS] <= tad_mac_fp_fmt_s2;
      end
      tad_mac_fp_prod_sign_s3 <= tad_mac_fp_prod_sign_s2;
      tad_mac_fp_prod_live_s3 <= tad_mac_fp_prod_live_s2;
      tad_mac_fp_acc_frac_s3 <= tad_mac_fp_acc_frac_s2;
      tad_mac_fp_acc_shift_s3 <= tad_mac_fp_shift(tad_mac_fp_max, tad_mac_fp_acc_exp_s2);
      tad_mac_fp_acc_sign_s3 <= tad_mac_fp_acc_sign_s2;
      tad_mac_fp_acc_live_s3 <= tad_mac_fp_acc_live_s2;
      tad_mac_fp_max_s3 <= tad_mac_fp_max;
      tad_mac_fp_cand_s3 <= tad_mac_fp_cand;
      tad_mac_fp_cand_exp_s3 <= tad_mac_fp_cand_exp;
      tad_mac_fp_nan_s3 <= tad_mac_fp_nan_s2;
      tad_mac_fp_pos_inf_s3 <= tad_mac_fp_pos_inf_s2;
      tad_mac_fp_neg_inf_s3 <= tad_mac_fp_neg_inf_s2;
      tad_mac_fp_s3 <= tad_mac_fp_s2;
    end
  end

  // Product residue check, compared on the s3 products
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_a_sigs_s2 = {
    tad_mac_fp_a_sig_s2[3], tad_mac_fp_a_sig_s2[2], tad_mac_fp_a_sig_s2[1], tad_mac_fp_a_sig_s2[0]
  };
  wire [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_b_sigs_s2 = {
    tad_mac_fp_b_sig_s2[3], tad_mac_fp_b_sig_s2[2], tad_mac_fp_b_sig_s2[1], tad_mac_fp_b_sig_s2[0]
  };

  tad_res_fp u_res_fp (
      .clk                (clk),
      .tad_mac_valid_s2   (tad_mac_valid_s2),
      .tad_mac_fp_a_sig_s2(tad_mac_fp_a_sigs_s2),
      .tad_mac_fp_b_sig_s2(tad_mac_fp_b_sigs_s2),
      .tad_mac_fp_prod_s3 (tad_mac_fp_prod_s3),
      .tad_res_st_invert  (tad_res_st_inv_fp),
      .tad_res_fp_bad     (tad_mac_fp_prod_bad_s3)
  );

  // s4 and s5: alignment, compression and the window sum
  wire [TAD_FP_WINDOW:0] tad_mac_fp_sum_s5;
  wire [TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_max_s5;
  wire tad_mac_fp_nan_s5;
  wire tad_mac_fp_pos_inf_s5;
  wire tad_mac_fp_neg_inf_s5;
  wire tad_mac_fp_s5;

  tad_mac_fp_align u_align (
      .clk                     (clk),
      .tad_mac_valid_s3        (tad_mac_valid_s3),
      .tad_mac_valid_s4        (tad_mac_valid_s4),
      .tad_mac_fp_fmt_s3       (tad_mac_fp_fmt_s3),
      .tad_mac_fp_prod_s3      (tad_mac_fp_prod_s3),
      .tad_mac_fp_prod_shift_s3(tad_mac_fp_prod_shift_s3),
      .tad_mac_fp_prod_sign_s3 (tad_mac_fp_prod_sign_s3),
      .tad_mac_fp_prod_live_s3 (tad_mac_fp_prod_live_s3),
      .tad_mac_fp_acc_frac_s3  (tad_mac_fp_acc_frac_s3),
      .tad_mac_fp_acc_shift_s3 (tad_mac_fp_acc_shift_s3),
      .tad_mac_fp_acc_sign_s3  (tad_mac_fp_acc_sign_s3),
      .tad_mac_fp_acc_live_s3  (tad_mac_fp_acc_live_s3),
      .tad_mac_fp_max_s3       (tad_mac_fp_max_s3),
      .tad_mac_fp_cand_s3      (tad_mac_fp_cand_s3),
      .tad_mac_fp_cand_exp_s3  (tad_mac_fp_cand_exp_s3),
      .tad_mac_fp_nan_s3       (tad_mac_fp_nan_s3),
      .tad_mac_fp_pos_inf_s3   (tad_mac_fp_pos_inf_s3),
      .tad_mac_fp_neg_inf_s3   (tad_mac_fp_neg_inf_s3),
      .tad_mac_fp_s3           (tad_mac_fp_s3),
      .tad_mac_fp_sum_s5       (tad_mac_fp_sum_s5),
      .tad_mac_fp_max_s5       (tad_mac_fp_max_s5),
      .tad_mac_fp_nan_s5       (tad_mac_fp_nan_s5),
      .tad_mac_fp_pos_inf_s5   (tad_mac_fp_pos_inf_s5),
      .tad_mac_fp_neg_inf_s5   (tad_mac_fp_neg_inf_s5),
      .tad_mac_fp_s5           (tad_mac_fp_s5)
  );

  // s6 to s8: normalize and round
  tad_mac_fp_round u_round (
      .clk                  (clk),
      .tad_mac_valid_s5     (tad_mac_valid_s5),
      .tad_mac_valid_s6     (tad_mac_valid_s6),
      .tad_mac_fp_sum_s5    (tad_mac_fp_sum_s5),
      .tad_mac_fp_max_s5    (tad_mac_fp_max_s5),
      .tad_mac_fp_nan_s5    (tad_mac_fp_nan_s5),
      .tad_mac_fp_pos_inf_s5(tad_mac_fp_pos_inf_s5),
      .tad_mac_fp_neg_inf_s5(tad_mac_fp_neg_inf_s5),
      .tad_mac_fp_s5        (tad_mac_fp_s5),
      .tad_mac_fp_s7        (tad_mac_fp_s7),
      .tad_mac_fp_result    (tad_mac_fp_result),
      .tad_mac_fp_flags     (tad_mac_fp_flags)
  );

endmodule
