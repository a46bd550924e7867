// One dot-product-accumulate stage of the array.
// The B word, the incoming sum with its bypass flags and the one-hot format
// are registered in s1, where the A word arrives already registered and
// checked by its column. Integer rows form their sixteen 5x5 sub-products in
// s2, reduce them with the incoming sum to carry-save form in s3 and add the
// two words into the untruncated sum in s4. The sum then waits for the float
// path, which rounds into the same s8 output register.
module tad_mac (
    clk,
    rst_n,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_mac_in_valid,
    tad_mac_a_s1,
    tad_mac_a_elem_res_s1,
    tad_mac_a_bad_s1,
    tad_mac_a_par_s1,
    tad_mac_b,
    tad_mac_b_res,
    tad_mac_acc,
    tad_mac_acc_res,
    tad_mac_acc_flags,
    tad_res_st_invert,
    tad_res_st_inv_fp,
    tad_mac_out_valid,
    tad_mac_sum,
    tad_mac_sum_res,
    tad_mac_flags,
    tad_mac_alm_residue,
    tad_mac_alm_transport
);

  `include "tad_defs.vh"

  localparam TAD_MAC_SLOTS = 4;
  localparam TAD_MAC_SUB_BITS = 10;
  localparam TAD_MAC_SUM_BITS = 35;
  localparam TAD_MAC_FP_FMTS = 4;

  input wire clk;
  input wire rst_n;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire tad_cmd_cfg_asigned;
  input wire tad_cmd_cfg_bsigned;
  input wire tad_mac_in_valid;
  input wire [31:0] tad_mac_a_s1;
  input wire [15:0] tad_mac_a_elem_res_s1;
  input wire tad_mac_a_bad_s1;
  input wire tad_mac_a_par_s1;
  input wire [31:0] tad_mac_b;
  input wire [1:0] tad_mac_b_res;
  input wire [31:0] tad_mac_acc;
  input wire [1:0] tad_mac_acc_res;
  input wire [2:0] tad_mac_acc_flags;
  input wire tad_res_st_invert;
  input wire tad_res_st_inv_fp;
  output wire tad_mac_out_valid;
  output wire [31:0] tad_mac_sum;
  output wire [1:0] tad_mac_sum_res;
  output wire [2:0] tad_mac_flags;
  output wire tad_mac_alm_residue;
  output wire tad_mac_alm_transport;

  // Valid pipe
  reg tad_mac_valid_s1;
  reg tad_mac_valid_s2;
  reg tad_mac_valid_s3;
  reg tad_mac_valid_s4;
  reg tad_mac_valid_s5;
  reg tad_mac_valid_s6;
  reg tad_mac_valid_s7;
  reg tad_mac_valid_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_mac_valid_s1 <= 1'b0;
      tad_mac_valid_s2 <= 1'b0;
      tad_mac_valid_s3 <= 1'b0;
      tad_mac_valid_s4 <= 1'b0;
      tad_mac_valid_s5 <= 1'b0;
      tad_mac_valid_s6 <= 1'b0;
      tad_mac_valid_s7 <= 1'b0;
      tad_mac_valid_s8 <= 1'b0;
    end else begin
      tad_mac_valid_s1 <= tad_mac_in_valid;
      tad_mac_valid_s2 <= tad_mac_valid_s1;
      tad_mac_valid_s3 <= tad_mac_valid_s2;
      tad_mac_valid_s4 <= tad_mac_valid_s3;
      tad_mac_valid_s5 <= tad_mac_valid_s4;
      tad_mac_valid_s6 <= tad_mac_valid_s5;
      tad_mac_valid_s7 <= tad_mac_valid_s6;
      tad_mac_valid_s8 <= tad_mac_valid_s7;
    end
  end

  // s1 input registers
  // The format is registered one-hot, so no stage compares the format code.
  // The float path takes its own copy for each operand decode.
  wire [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_in = {
    tad_cmd_cfg_afmt == TAD_FMT_FP16,
    tad_cmd_cfg_afmt == TAD_FMT_BF16,
    tad_cmd_cfg_afmt == TAD_FMT_E5M2,
    tad_cmd_cfg_afmt == TAD_FMT_E4M3
  };

  reg [31:0] tad_mac_b_s1;
  reg [1:0] tad_mac_b_res_s1;
  reg [31:0] tad_mac_acc_s1;
  reg [1:0] tad_mac_acc_res_s1;
  reg [2:0] tad_mac_acc_flags_s1;
  reg tad_mac_int4_s1;
  reg tad_mac_int8_s1;
  reg tad_mac_float_s1;
  reg [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_a_s1;
  reg [TAD_MAC_FP_FMTS-1:0] tad_mac_fp_fmt_b_s1;
  reg tad_mac_asigned_s1;
  reg tad_mac_bsigned_s1;

  always @(posedge clk) begin
    if (tad_mac_in_valid) begin
      tad_mac_b_s1         <= tad_mac_b;
      tad_mac_b_res_s1     <= tad_mac_b_res;
      tad_mac_acc_s1       <= tad_mac_acc;
      tad_mac_acc_res_s1   <= tad_mac_acc_res;
      tad_mac_acc_flags_s1 <= tad_mac_acc_flags;
      tad_mac_int4_s1      <= (tad_cmd_cfg_afmt == TAD_FMT_INT4);
      tad_mac_int8_s1      <= (tad_cmd_cfg_afmt == TAD_FMT_INT8);
      tad_mac_float_s1     <= |tad_mac_fp_fmt_in;
      tad_mac_fp_fmt_a_s1  <= tad_mac_fp_fmt_in;
      tad_mac_fp_fmt_b_s1  <= tad_mac_fp_fmt_in;
      tad_mac_asigned_s1   <= tad_cmd_cfg_asigned;
      tad_mac_bsigned_s1   <= tad_cmd_cfg_bsigned;
    end
  end

  wire tad_mac_int_s1 = tad_mac_int4_s1 | tad_mac_int8_s1;

  // B transport check and element residues
  wire tad_mac_b_bad_s1;
  wire [15:0] tad_mac_b_elem_res_s1;

  tad_res_chk u_chk_b (
      .tad_res_chk_word    (tad_mac_b_s1),
      .tad_res_chk_res     (tad_mac_b_res_s1),
      .tad_res_chk_int4    (tad_mac_int4_s1),
      .tad_res_chk_signed  (tad_mac_bsigned_s1),
      .tad_res_chk_mismatch(tad_mac_b_bad_s1),
      .tad_res_chk_elem_res(tad_mac_b_elem_res_s1)
  );

  // s2 sub-products
  // Each byte slot takes four 5x5 sub-products of its nibbles: low and high
  // nibble of A times low and high nibble of B. The high nibble carries the
  // element sign of a signed operand, the low nibble only for signed INT4.
  wire [4:0] tad_mac_a_lo[0:TAD_MAC_SLOTS-1];
  wire [4:0] tad_mac_a_hi[0:TAD_MAC_SLOTS-1];
  wire [4:0] tad_mac_b_lo[0:TAD_MAC_SLOTS-1];
  wire [4:0] tad_mac_b_hi[0:TAD_MAC_SLOTS-1];
  wire [TAD_MAC_SUB_BITS-1:0] tad_mac_ll[0:TAD_MAC_SLOTS-1];
  wire [TAD_MAC_SUB_BITS-1:0] tad_mac_lh[0:TAD_MAC_SLOTS-1];
  wire [TAD_MAC_SUB_BITS-1:0] tad_mac_hl[0:TAD_MAC_SLOTS-1];
  wire [TAD_MAC_SUB_BITS-1:0] tad_mac_hh[0:TAD_MAC_SLOTS-1];

  genvar g;
  generate
    for (g = 0; g < TAD_MAC_SLOTS; g = g + 1) begin : g_slot
      assign tad_mac_a_lo[g] = {
        tad_mac_int4_s1 & tad_mac_asigned_s1 & tad_mac_a_s1[8*g+3], tad_mac_a_s1[8*g+:4]
      };
      assign tad_mac_a_hi[g] = {tad_mac_asigned_s1 & tad_mac_a_s1[8*g+7], tad_mac_a_s1[8*g+4+:4]};
      assign tad_mac_b_lo[g] = {
        tad_mac_int4_s1 & tad_mac_bsigned_s1 & tad_mac_b_s1[8*g+3], tad_mac_b_s1[8*g+:4]
      };
      assign tad_mac_b_hi[g] = {tad_mac_bsigned_s1 & tad_mac_b_s1[8*g+7], tad_mac_b_s1[8*g+4+:4]};

      tad_mac_imul u_imul_ll (
          .tad_mac_imul_a(tad_mac_a_lo[g]),
          .tad_mac_imul_b(tad_mac_b_lo[g]),
          .tad_mac_imul_p(tad_mac_ll[g])
      );

      tad_mac_imul u_imul_lh (
          .tad_mac_imul_a(tad_mac_a_lo[g]),
          .tad_mac_imul_b(tad_mac_b_hi[g]),
          .tad_mac_imul_p(tad_mac_lh[g])
      );

      tad_mac_imul u_imul_hl (
          .tad_mac_imul_a(tad_mac_a_hi[g]),
          .tad_mac_imul_b(tad_mac_b_lo[g]),
          .tad_mac_imul_p(tad_mac_hl[g])
      );

      tad_mac_imul u_imul_hh (
          .tad_mac_imul_a(tad_mac_a_hi[g]),
          .tad_mac_imul_b(tad_mac_b_hi[g]),
          .tad_mac_imul_p(tad_mac_hh[g])
      );
    end
  endgenerate

  reg [TAD_MAC_SLOTS-1:0] tad_mac_byte_zero;
  reg [2*TAD_MAC_SLOTS-1:0] tad_mac_nib_zero;
  integer i;

  always @(*) begin
    for (i = 0; i < TAD_MAC_SLOTS; i = i + 1) begin
      tad_mac_byte_zero[i] = (tad_mac_a_s1[8*i+:8] == 8'd0) | (tad_mac_b_s1[8*i+:8] == 8'd0);
    end
    for (i = 0; i < 2 * TAD_MAC_SLOTS; i = i + 1) begin
      tad_mac_nib_zero[i] = (tad_mac_a_s1[4*i+:4] == 4'd0) | (tad_mac_b_s1[4*i+:4] == 4'd0);
    end
  end

  reg signed [TAD_MAC_SUB_BITS-1:0] tad_mac_ll_s2[0:TAD_MAC_SLOTS-1];
  reg signed [TAD_MAC_SUB_BITS-1:0] tad_mac_lh_s2[0:TAD_MAC_SLOTS-1];
  reg signed [TAD_MAC_SUB_BITS-1:0] tad_mac_hl_s2[0:TAD_MAC_SLOTS-1];
  reg signed [TAD_MAC_SUB_BITS-1:0] tad_mac_hh_s2[0:TAD_MAC_SLOTS-1];
  reg [31:0] tad_mac_acc_s2;
  reg tad_mac_int_s2;
  reg [TAD_MAC_SLOTS-1:0] tad_mac_int4_s2;
  reg tad_mac_zero_s2;

  always @(posedge clk) begin
    if (tad_mac_valid_s1) begin
      for (i = 0; i < TAD_MAC_SLOTS; i = i + 1) begin
        tad_mac_ll_s2[i] <= tad_mac_ll[i];
        tad_mac_lh_s2[i] <= tad_mac_lh[i];
        tad_mac_hl_s2[i] <= tad_mac_hl[i];
        tad_mac_hh_s2[i] <= tad_mac_hh[i];
      end
      tad_mac_acc_s2 <= tad_mac_acc_s1;
      tad_mac_int_s2 <= tad_mac_int_s1;
      tad_mac_int4_s2 <= {TAD_MAC_SLOTS{tad_mac_int4_s1}};
      tad_mac_zero_s2 <= tad_mac_int_s1 & (tad_mac_int4_s1 ? (&tad_mac_nib_zero) : (&tad_mac_byte_zero));
    end
  end

  // s3 weighting and reduction
  // INT8 weighs the four sub-products into the byte product with its low
  // nibbles unsigned. INT4 adds the two same-nibble products, which are the
  // slot's pair of element products. The sixteen terms and the incoming sum
  // are reduced to carry-save form at the sum width, so s4 holds only the
  // carry-propagate add. A row that is not an integer row adds to zero.
  // Every level of the tree is a net array of its own, which the formal
  // proofs cut one level at a time.
  function automatic [TAD_MAC_SUM_BITS-1:0] tad_mac_csa_sum;
    input [TAD_MAC_SUM_BITS-1:0] x;
    input [TAD_MAC_SUM_BITS-1:0] y;
    input [TAD_MAC_SUM_BITS-1:0] z;
    begin
      tad_mac_csa_sum = x ^ y ^ z;
    end
  endfunction

  function automatic [TAD_MAC_SUM_BITS-1:0] tad_mac_csa_carry;
    input [TAD_MAC_SUM_BITS-1:0] x;
    input [TAD_MAC_SUM_BITS-1:0] y;
    input [TAD_MAC_SUM_BITS-1:0] z;
    begin
      tad_mac_csa_carry = ((x & y) | (x & z) | (y & z)) << 1;
    end
  endfunction

  function automatic [TAD_MAC_SUM_BITS-1:0] tad_mac_widen;
    input [TAD_MAC_SUB_BITS-1:0] sub_product;
    input integer weight;
    reg [TAD_MAC_SUM_BITS-1:0] extended;
    begin
      extended = {
        {(TAD_MAC_SUM_BITS - TAD_MAC_SUB_BITS) {sub_product[TAD_MAC_SUB_BITS-1]}}, sub_product
      };
      tad_mac_widen = extended << weight;
    end
  endfunction

  localparam TAD_MAC_TERMS = 4 * TAD_MAC_SLOTS + 1;

  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_term[0:TAD_MAC_TERMS-1];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level1[0:11];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level2[0:7];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level3[0:5];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level4[0:3];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level5[0:2];
  wire [TAD_MAC_SUM_BITS-1:0] tad_mac_level6[0:1];

  // Weighted terms
  generate
    for (g = 0; g < TAD_MAC_SLOTS; g = g + 1) begin : g_term
      assign tad_mac_term[4*g] = tad_mac_widen(tad_mac_ll_s2[g], 0);
      assign tad_mac_term[4*g+1] = tad_mac_int4_s2[g] ? {TAD_MAC_SUM_BITS{1'b0}} :
          tad_mac_widen(tad_mac_lh_s2[g], 4);
      assign tad_mac_term[4*g+2] = tad_mac_int4_s2[g] ? {TAD_MAC_SUM_BITS{1'b0}} :
          tad_mac_widen(tad_mac_hl_s2[g], 4);
      assign tad_mac_term[4*g+3] = tad_mac_widen(tad_mac_hh_s2[g], tad_mac_int4_s2[g] ? 0 : 8);
    end
  endgenerate

  assign tad_mac_term[TAD_MAC_TERMS-1] = {
    {(TAD_MAC_SUM_BITS - 32) {tad_mac_acc_s2[31]}}, tad_mac_acc_s2
  };

  // 17 terms to 12, 8, 6, 4, 3 and 2
  generate
    for (g = 0; g < 5; g = g + 1) begin : g_level1
      assign tad_mac_level1[2*g] =
          tad_mac_csa_sum(tad_mac_term[3*g], tad_mac_term[3*g+1], tad_mac_term[3*g+2]);
      assign tad_mac_level1[2*g+1] =
          tad_mac_csa_carry(tad_mac_term[3*g], tad_mac_term[3*g+1], tad_mac_term[3*g+2]);
    end

    for (g = 0; g < 4; g = g + 1) begin : g_level2
      assign tad_mac_level2[2*g] =
          tad_mac_csa_sum(tad_mac_level1[3*g], tad_mac_level1[3*g+1], tad_mac_level1[3*g+2]);
      assign tad_mac_level2[2*g+1] =
          tad_mac_csa_carry(tad_mac_level1[3*g], tad_mac_level1[3*g+1], tad_mac_level1[3*g+2]);
    end

    for (g = 0; g < 2; g = g + 1) begin : g_level3
      assign tad_mac_level3[2*g] =
          tad_mac_csa_sum(tad_mac_level2[3*g], tad_mac_level2[3*g+1], tad_mac_level2[3*g+2]);
      assign tad_mac_level3[2*g+1] =
          tad_mac_csa_carry(tad_mac_level2[3*g], tad_mac_level2[3*g+1], tad_mac_level2[3*g+2]);
    end

    for (g = 0; g < 2; g = g + 1) begin : g_level4
      assign tad_mac_level4[2*g] =
          tad_mac_csa_sum(tad_mac_level3[3*g], tad_mac_level3[3*g+1], tad_mac_level3[3*g+2]);
      assign tad_mac_level4[2*g+1] =
          tad_mac_csa_carry(tad_mac_level3[3*g], tad_mac_level3[3*g+1], tad_mac_level3[3*g+2]);
    end
  endgenerate

  assign tad_mac_level1[10] = tad_mac_term[15];
  assign tad_mac_level1[11] = tad_mac_term[16];
  assign tad_mac_level3[4] = tad_mac_level2[6];
  assign tad_mac_level3[5] = tad_mac_level2[7];
  assign tad_mac_level5[0] =
      tad_mac_csa_sum(tad_mac_level4[0], tad_mac_level4[1], tad_mac_level4[2]);
  assign tad_mac_level5[1] =
      tad_mac_csa_carry(tad_mac_level4[0], tad_mac_level4[1], tad_mac_level4[2]);
  assign tad_mac_level5[2] = tad_mac_level4[3];
  assign tad_mac_level6[0] =
      tad_mac_csa_sum(tad_mac_level5[0], tad_mac_level5[1], tad_mac_level5[2]);
  assign tad_mac_level6[1] =
      tad_mac_csa_carry(tad_mac_level5[0], tad_mac_level5[1], tad_mac_level5[2]);

  reg [TAD_MAC_SUM_BITS-1:0] tad_mac_dot_sum_s3;
  reg [TAD_MAC_SUM_BITS-1:0] tad_mac_dot_carry_s3;
  reg tad_mac_int_s3;
  reg tad_mac_zero_s3;

  always @(posedge clk) begin
    if (tad_mac_valid_s2) begin
      tad_mac_dot_sum_s3 <= tad_mac_level6[0];
      tad_mac_dot_carry_s3 <= tad_mac_level6[1];
      tad_mac_int_s3 <= tad_mac_int_s2;
      tad_mac_zero_s3 <= tad_mac_zero_s2;
    end
  end

  // s4 untruncated sum
  reg [TAD_MAC_SUM_BITS-1:0] tad_mac_sum_s4;
  reg tad_mac_int_s4;
  reg tad_mac_zero_s4;

  always @(posedge clk) begin
    if (tad_mac_valid_s3) begin
      tad_mac_sum_s4 <= tad_mac_int_s3 ? tad_mac_dot_sum_s3 + tad_mac_dot_carry_s3 :
          {TAD_MAC_SUM_BITS{1'b0}};
      tad_mac_int_s4 <= tad_mac_int_s3;
      tad_mac_zero_s4 <= tad_mac_zero_s3;
    end
  end

  // Float path
  wire tad_mac_fp_s7;
  wire [31:0] tad_mac_fp_result;
  wire [2:0] tad_mac_fp_flags;
  wire tad_mac_fp_prod_bad_s3;

  tad_mac_fp u_fp (
      .clk                   (clk),
      .tad_mac_valid_s1      (tad_mac_valid_s1),
      .tad_mac_valid_s2      (tad_mac_valid_s2),
      .tad_mac_valid_s3      (tad_mac_valid_s3),
      .tad_mac_valid_s4      (tad_mac_valid_s4),
      .tad_mac_valid_s5      (tad_mac_valid_s5),
      .tad_mac_valid_s6      (tad_mac_valid_s6),
      .tad_mac_float_s1      (tad_mac_float_s1),
      .tad_mac_fp_fmt_a_s1   (tad_mac_fp_fmt_a_s1),
      .tad_mac_fp_fmt_b_s1   (tad_mac_fp_fmt_b_s1),
      .tad_mac_a_s1          (tad_mac_a_s1),
      .tad_mac_b_s1          (tad_mac_b_s1),
      .tad_mac_acc_s1        (tad_mac_acc_s1),
      .tad_mac_acc_flags_s1  (tad_mac_acc_flags_s1),
      .tad_res_st_inv_fp     (tad_res_st_inv_fp),
      .tad_mac_fp_s7         (tad_mac_fp_s7),
      .tad_mac_fp_result     (tad_mac_fp_result),
      .tad_mac_fp_flags      (tad_mac_fp_flags),
      .tad_mac_fp_prod_bad_s3(tad_mac_fp_prod_bad_s3)
  );

  // Integer result carried to s8
  reg [31:0] tad_mac_sum_s5;
  reg [31:0] tad_mac_sum_s6;
  reg [31:0] tad_mac_sum_s7;
  reg [31:0] tad_mac_sum_s8;
  reg tad_mac_zero_s5;
  reg tad_mac_zero_s6;
  reg tad_mac_zero_s7;
  reg [2:0] tad_mac_flags_s8;

  always @(posedge clk) begin
    if (tad_mac_valid_s4) begin
      tad_mac_sum_s5  <= tad_mac_sum_s4[31:0];
      tad_mac_zero_s5 <= tad_mac_zero_s4;
    end
    if (tad_mac_valid_s5) begin
      tad_mac_sum_s6  <= tad_mac_sum_s5;
      tad_mac_zero_s6 <= tad_mac_zero_s5;
    end
    if (tad_mac_valid_s6) begin
      tad_mac_sum_s7  <= tad_mac_sum_s6;
      tad_mac_zero_s7 <= tad_mac_zero_s6;
    end
    if (tad_mac_valid_s7) begin
      tad_mac_sum_s8   <= tad_mac_fp_s7 ? tad_mac_fp_result : tad_mac_sum_s7;
      tad_mac_flags_s8 <= tad_mac_fp_s7 ? tad_mac_fp_flags : {2'b00, tad_mac_zero_s7};
    end
  end

  // A branch check
  // The prediction takes the A element residues of the column register, so a
  // fault on this stage's own branch of the broadcast word could move the sum
  // by a multiple of 3 unseen. The column's parity of the word closes that.
  wire tad_mac_a_branch_bad_s1 = (^tad_mac_a_s1) ^ tad_mac_a_par_s1;

  // Residue prediction and alarms
  wire [1:0] tad_res_stage_sum_res;
  wire tad_res_stage_alm_residue;
  wire tad_res_stage_alm_transport;

  tad_res_stage u_res (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tad_mac_valid_s1           (tad_mac_valid_s1),
      .tad_mac_valid_s2           (tad_mac_valid_s2),
      .tad_mac_valid_s3           (tad_mac_valid_s3),
      .tad_mac_valid_s4           (tad_mac_valid_s4),
      .tad_mac_valid_s5           (tad_mac_valid_s5),
      .tad_mac_valid_s6           (tad_mac_valid_s6),
      .tad_mac_valid_s7           (tad_mac_valid_s7),
      .tad_mac_a_elem_res_s1      (tad_mac_a_elem_res_s1),
      .tad_mac_b_elem_res_s1      (tad_mac_b_elem_res_s1),
      .tad_mac_acc_sign_s1        (tad_mac_acc_s1[31]),
      .tad_mac_acc_res_s1         (tad_mac_acc_res_s1),
      .tad_mac_acc_s1             (tad_mac_acc_s1),
      .tad_mac_acc_flags_s1       (tad_mac_acc_flags_s1),
      .tad_mac_fp_s1              (tad_mac_float_s1),
      .tad_mac_fp_prod_bad_s3     (tad_mac_fp_prod_bad_s3),
      .tad_mac_transport_s1       (tad_mac_a_bad_s1 | tad_mac_a_branch_bad_s1 | tad_mac_b_bad_s1),
      .tad_mac_int_s4             (tad_mac_int_s4),
      .tad_mac_sum_s4             (tad_mac_sum_s4),
      .tad_mac_fp_s7              (tad_mac_fp_s7),
      .tad_mac_fp_result          (tad_mac_fp_result),
      .tad_res_st_invert          (tad_res_st_invert),
      .tad_res_stage_sum_res      (tad_res_stage_sum_res),
      .tad_res_stage_alm_residue  (tad_res_stage_alm_residue),
      .tad_res_stage_alm_transport(tad_res_stage_alm_transport)
  );

  // Outputs
  assign tad_mac_out_valid = tad_mac_valid_s8;
  assign tad_mac_sum = tad_mac_sum_s8;
  assign tad_mac_sum_res = tad_res_stage_sum_res;
  assign tad_mac_flags = tad_mac_flags_s8;
  assign tad_mac_alm_residue = tad_res_stage_alm_residue;
  assign tad_mac_alm_transport = tad_res_stage_alm_transport;

endmodule
