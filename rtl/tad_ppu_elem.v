// One element lane of the post-processor for depthwise and element-wise rows.
// The lane takes its byte of the row, forms m = c x d in a 17 x 10 multiplier
// and combines m with the seed by an add, a subtract, a maximum, a minimum or
// a pass of m alone. The multiply takes two cycles, two halves of c x d and
// then their sum. The element-wise product is eight partial products of the
// halves of the seed and the quarters of m, added per seed half in the next
// cycle and into the kept word as it leaves the lane. Its residue checks sit
// in tad_res_elem, which takes the values below as the lane forms them.
module tad_ppu_elem (
    clk,
    tad_ppu_cfg_ew,
    tad_ppu_cfg_ew_op,
    tad_ppu_cfg_asigned,
    tad_ppu_cfg_bsigned,
    tad_ppu_cfg_ew_sa,
    tad_ppu_cfg_ew_sa_res,
    tad_ppu_cfg_ew_sb,
    tad_ppu_cfg_ew_sb_res,
    tad_ppu_cfg_ew_za,
    tad_ppu_cfg_ew_za_res,
    tad_ppu_cfg_ew_zb,
    tad_ppu_cfg_ew_zb_res,
    tad_opf_lane_first,
    tad_opf_lane_base,
    tad_opf_lane_wsel,
    tad_opf_lane_row,
    tad_opf_lane_row_res,
    tad_ppu_weight0,
    tad_ppu_weight0_res,
    tad_ppu_weight1,
    tad_ppu_weight1_res,
    tad_acc_seed,
    tad_acc_seed_res,
    tad_acc_seed_ue,
    tad_res_st_invert,
    tad_ppu_elem_word_bad_s2,
    tad_ppu_elem_byte_bad_s2,
    tad_ppu_elem_weight_bad_s2,
    tad_ppu_elem_prod_bad_s5,
    tad_ppu_elem_seed_bad_s5,
    tad_ppu_elem_diff_bad_s8,
    tad_ppu_elem_sum_bad_s8,
    tad_ppu_elem_y_s7,
    tad_ppu_elem_y_res_s7
);

  `include "tad_defs.vh"

  parameter LANE = 0;

  localparam OPERAND_C_BITS = 17;
  localparam OPERAND_D_BITS = 10;
  localparam PROD_BITS = 27;
  localparam SEED_BITS = 27;
  localparam M_BITS = 26;
  localparam D_LOW_BITS = 5;
  localparam D_HIGH_BITS = OPERAND_D_BITS - D_LOW_BITS;
  localparam HALF_LOW_BITS = OPERAND_C_BITS + D_LOW_BITS + 1;
  localparam HALF_HIGH_BITS = OPERAND_C_BITS + D_HIGH_BITS;
  localparam SEED_LOW_BITS = 14;
  localparam SEED_HIGH_BITS = SEED_BITS - SEED_LOW_BITS;
  localparam M_PART_BITS = 7;
  localparam M_THIRD_LSB = 2 * M_PART_BITS;
  localparam M_TOP_LSB = 20;
  localparam M_THIRD_BITS = M_TOP_LSB - M_THIRD_LSB;
  localparam M_TOP_BITS = M_BITS - M_TOP_LSB;
  localparam SEED_LOW_WIDE = SEED_LOW_BITS + 1;
  localparam PART_LOW_BITS = SEED_LOW_WIDE + M_PART_BITS + 1;
  localparam PART_LOW_THIRD_BITS = SEED_LOW_WIDE + M_THIRD_BITS + 1;
  localparam PART_LOW_TOP_BITS = SEED_LOW_WIDE + M_TOP_BITS;
  localparam PART_HIGH_BITS = SEED_HIGH_BITS + M_PART_BITS + 1;
  localparam PART_HIGH_THIRD_BITS = SEED_HIGH_BITS + M_THIRD_BITS + 1;
  localparam PART_HIGH_TOP_BITS = SEED_HIGH_BITS + M_TOP_BITS;
  localparam LOW_BITS = SEED_LOW_BITS + 1 + M_BITS;
  localparam HIGH_BITS = SEED_HIGH_BITS + M_BITS;
  localparam KEPT_BITS = 32 - SEED_LOW_BITS;
  localparam SUM_BITS = 34;

  // lane operations
  localparam [2:0] ELEM_PASS = 3'd0;
  localparam [2:0] ELEM_ADD = 3'd1;
  localparam [2:0] ELEM_SUB = 3'd2;
  localparam [2:0] ELEM_MUL = 3'd3;
  localparam [2:0] ELEM_MAX = 3'd4;
  localparam [2:0] ELEM_MIN = 3'd5;

  input wire clk;
  // job configuration
  input wire tad_ppu_cfg_ew;
  input wire [2:0] tad_ppu_cfg_ew_op;
  input wire tad_ppu_cfg_asigned;
  input wire tad_ppu_cfg_bsigned;
  input wire [15:0] tad_ppu_cfg_ew_sa;
  input wire [1:0] tad_ppu_cfg_ew_sa_res;
  input wire [15:0] tad_ppu_cfg_ew_sb;
  input wire [1:0] tad_ppu_cfg_ew_sb_res;
  input wire [7:0] tad_ppu_cfg_ew_za;
  input wire [1:0] tad_ppu_cfg_ew_za_res;
  input wire [7:0] tad_ppu_cfg_ew_zb;
  input wire [1:0] tad_ppu_cfg_ew_zb_res;
  // lane row at t + TAD_SEED_LAT
  input wire tad_opf_lane_first;
  input wire [4:0] tad_opf_lane_base;
  input wire tad_opf_lane_wsel;
  input wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  input wire [2*TAD_ROW_WORDS-1:0] tad_opf_lane_row_res;
  // both halves of this channel's weight register
  input wire [7:0] tad_ppu_weight0;
  input wire [1:0] tad_ppu_weight0_res;
  input wire [7:0] tad_ppu_weight1;
  input wire [1:0] tad_ppu_weight1_res;
  // seed of this channel
  input wire [31:0] tad_acc_seed;
  input wire [1:0] tad_acc_seed_res;
  input wire tad_acc_seed_ue;
  // self-test
  input wire tad_res_st_invert;
  // checks and result
  output wire tad_ppu_elem_word_bad_s2;
  output wire tad_ppu_elem_byte_bad_s2;
  output wire tad_ppu_elem_weight_bad_s2;
  output wire tad_ppu_elem_prod_bad_s5;
  output wire tad_ppu_elem_seed_bad_s5;
  output wire tad_ppu_elem_diff_bad_s8;
  output wire tad_ppu_elem_sum_bad_s8;
  output wire [31:0] tad_ppu_elem_y_s7;
  output wire [1:0] tad_ppu_elem_y_res_s7;

  // s1 input registers, word and weight select
  wire [4:0] tad_ppu_elem_byte_index;
  wire [2:0] tad_ppu_elem_word_index;
  wire [2:0] tad_ppu_elem_kind;
  wire tad_ppu_elem_b_pass;

  assign tad_ppu_elem_byte_index = tad_opf_lane_base + LANE[4:0];
  assign tad_ppu_elem_word_index = tad_ppu_elem_byte_index[4:2];
  assign tad_ppu_elem_b_pass = tad_ppu_cfg_ew && !tad_opf_lane_first;
  assign tad_ppu_elem_kind = !tad_ppu_cfg_ew ? ELEM_ADD
      : tad_opf_lane_first ? ELEM_PASS
      : (tad_ppu_cfg_ew_op == TAD_EW_SUB) ? ELEM_SUB
      : (tad_ppu_cfg_ew_op == TAD_EW_MUL) ? ELEM_MUL
      : (tad_ppu_cfg_ew_op == TAD_EW_MAX) ? ELEM_MAX
      : (tad_ppu_cfg_ew_op == TAD_EW_MIN) ? ELEM_MIN
      : ELEM_ADD;

  reg [31:0] tad_ppu_elem_word_s1;
  reg [1:0] tad_ppu_elem_byte_s1;
  reg [7:0] tad_ppu_elem_weight_s1;
  reg [15:0] tad_ppu_elem_scale_s1;
  reg [7:0] tad_ppu_elem_zero_s1;
  reg tad_ppu_elem_x_signed_s1;
  reg tad_ppu_elem_w_signed_s1;
  reg tad_ppu_elem_depthwise_s1;
  reg [2:0] tad_ppu_elem_kind_s1;
  reg [31:0] tad_ppu_elem_seed_s1;

  always @(posedge clk) begin
    tad_ppu_elem_word_s1 <= tad_opf_lane_row[tad_ppu_elem_word_index*32+:32];
    tad_ppu_elem_byte_s1 <= tad_ppu_elem_byte_index[1:0];
    tad_ppu_elem_weight_s1 <= tad_opf_lane_wsel ? tad_ppu_weight1 : tad_ppu_weight0;
    tad_ppu_elem_scale_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_sb : tad_ppu_cfg_ew_sa;
    tad_ppu_elem_zero_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_zb : tad_ppu_cfg_ew_za;
    tad_ppu_elem_x_signed_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_bsigned : tad_ppu_cfg_asigned;
    tad_ppu_elem_w_signed_s1 <= tad_ppu_cfg_bsigned;
    tad_ppu_elem_depthwise_s1 <= !tad_ppu_cfg_ew;
    tad_ppu_elem_kind_s1 <= tad_ppu_elem_kind;
    tad_ppu_elem_seed_s1 <= tad_acc_seed;
  end

  // s2 operands c and d
  wire [7:0] tad_ppu_elem_x;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_x_ext;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_zero_ext;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_d;
  wire [OPERAND_C_BITS-1:0] tad_ppu_elem_c;

  assign tad_ppu_elem_x = tad_ppu_elem_word_s1[tad_ppu_elem_byte_s1*8+:8];
  assign tad_ppu_elem_x_ext = {
    {(OPERAND_D_BITS - 8) {tad_ppu_elem_x_signed_s1 & tad_ppu_elem_x[7]}}, tad_ppu_elem_x
  };
  assign tad_ppu_elem_zero_ext = {
    {(OPERAND_D_BITS - 8) {tad_ppu_elem_x_signed_s1 & tad_ppu_elem_zero_s1[7]}},
    tad_ppu_elem_zero_s1
  };
  assign tad_ppu_elem_d = tad_ppu_elem_depthwise_s1 ? tad_ppu_elem_x_ext
      : tad_ppu_elem_x_ext - tad_ppu_elem_zero_ext;
  assign tad_ppu_elem_c = tad_ppu_elem_depthwise_s1 ? {
    {(OPERAND_C_BITS - 8) {tad_ppu_elem_w_signed_s1 & tad_ppu_elem_weight_s1[7]}},
    tad_ppu_elem_weight_s1
  } : {1'b0, tad_ppu_elem_scale_s1};

  reg [OPERAND_C_BITS-1:0] tad_ppu_elem_c_s2;
  reg [OPERAND_D_BITS-1:0] tad_ppu_elem_d_s2;
  reg [2:0] tad_ppu_elem_kind_s2;
  reg [31:0] tad_ppu_elem_seed_s2;

  always @(posedge clk) begin
    tad_ppu_elem_c_s2 <= tad_ppu_elem_c;
    tad_ppu_elem_d_s2 <= tad_ppu_elem_d;
    tad_ppu_elem_kind_s2 <= tad_ppu_elem_kind_s1;
    tad_ppu_elem_seed_s2 <= tad_ppu_elem_seed_s1;
  end

  // s3 halves of the product, and the seed as the adder of step 5 takes it
  // d is split at bit 5, the low part unsigned, so each half is a 17 x 5
  // multiply and m itself is their sum a cycle later.
  // A subtract is formed as ~(~seed + m). The seed is inverted here, well
  // ahead, because the operation is a job constant that every lane shares
  // and its wide fan-out would otherwise start the carry chain late.
  wire tad_ppu_elem_minus;
  wire [SUM_BITS-1:0] tad_ppu_elem_seed_wide;
  wire signed [D_LOW_BITS:0] tad_ppu_elem_d_low;
  wire signed [D_HIGH_BITS-1:0] tad_ppu_elem_d_high;

  assign tad_ppu_elem_minus = tad_ppu_elem_kind_s2 != ELEM_ADD;
  assign tad_ppu_elem_seed_wide = {
    {(SUM_BITS - 32) {
      ((tad_ppu_elem_kind_s2 == ELEM_MAX) || (tad_ppu_elem_kind_s2 == ELEM_MIN))
          & tad_ppu_elem_seed_s2[31]
    }},
    tad_ppu_elem_seed_s2
  };
  assign tad_ppu_elem_d_low = {1'b0, tad_ppu_elem_d_s2[D_LOW_BITS-1:0]};
  assign tad_ppu_elem_d_high = tad_ppu_elem_d_s2[OPERAND_D_BITS-1:D_LOW_BITS];

  reg signed [HALF_LOW_BITS-1:0] tad_ppu_elem_half_low_s3;
  reg signed [HALF_HIGH_BITS-1:0] tad_ppu_elem_half_high_s3;
  reg [2:0] tad_ppu_elem_kind_s3;
  reg [31:0] tad_ppu_elem_seed_s3;
  reg [SUM_BITS-1:0] tad_ppu_elem_seed_addend_s3;
  reg tad_ppu_elem_minus_s3;

  always @(posedge clk) begin
    tad_ppu_elem_half_low_s3 <= $signed(tad_ppu_elem_c_s2) * tad_ppu_elem_d_low;
    tad_ppu_elem_half_high_s3 <= $signed(tad_ppu_elem_c_s2) * tad_ppu_elem_d_high;
    tad_ppu_elem_kind_s3 <= tad_ppu_elem_kind_s2;
    tad_ppu_elem_seed_s3 <= tad_ppu_elem_seed_s2;
    tad_ppu_elem_seed_addend_s3 <= tad_ppu_elem_minus ? ~tad_ppu_elem_seed_wide
        : tad_ppu_elem_seed_wide;
    tad_ppu_elem_minus_s3 <= tad_ppu_elem_minus;
  end

  // s4 product
  reg [PROD_BITS-1:0] tad_ppu_elem_prod_s4;
  reg [2:0] tad_ppu_elem_kind_s4;
  reg [31:0] tad_ppu_elem_seed_s4;
  reg [SUM_BITS-1:0] tad_ppu_elem_seed_addend_s4;
  reg tad_ppu_elem_minus_s4;

  always @(posedge clk) begin
    tad_ppu_elem_prod_s4 <= {
      {(PROD_BITS - HALF_LOW_BITS) {tad_ppu_elem_half_low_s3[HALF_LOW_BITS-1]}},
      tad_ppu_elem_half_low_s3
    } + {tad_ppu_elem_half_high_s3, {D_LOW_BITS{1'b0}}};
    tad_ppu_elem_kind_s4 <= tad_ppu_elem_kind_s3;
    tad_ppu_elem_seed_s4 <= tad_ppu_elem_seed_s3;
    tad_ppu_elem_seed_addend_s4 <= tad_ppu_elem_seed_addend_s3;
    tad_ppu_elem_minus_s4 <= tad_ppu_elem_minus_s3;
  end

  // s5 add, subtract, maximum, minimum or pass, or the partial products
  // A maximum or minimum also forms seed - m with the seed read as signed,
  // which the difference check takes.
  wire [31:0] tad_ppu_elem_m;
  wire [31:0] tad_ppu_elem_sum_raw;
  wire [31:0] tad_ppu_elem_sum;
  wire tad_ppu_elem_seed_greater;
  wire tad_ppu_elem_take_m;
  wire [31:0] tad_ppu_elem_result;
  wire signed [SEED_LOW_BITS:0] tad_ppu_elem_seed_low;
  wire signed [SEED_HIGH_BITS-1:0] tad_ppu_elem_seed_high;
  wire signed [M_PART_BITS:0] tad_ppu_elem_m_part0;
  wire signed [M_PART_BITS:0] tad_ppu_elem_m_part1;
  wire signed [M_THIRD_BITS:0] tad_ppu_elem_m_part2;
  wire signed [M_TOP_BITS-1:0] tad_ppu_elem_m_part3;

  assign tad_ppu_elem_m = {
    {(32 - PROD_BITS) {tad_ppu_elem_prod_s4[PROD_BITS-1]}}, tad_ppu_elem_prod_s4
  };
  assign tad_ppu_elem_sum_raw = tad_ppu_elem_seed_addend_s4[31:0] + tad_ppu_elem_m;
  assign tad_ppu_elem_sum = tad_ppu_elem_minus_s4 ? ~tad_ppu_elem_sum_raw : tad_ppu_elem_sum_raw;
  assign tad_ppu_elem_seed_greater = $signed(tad_ppu_elem_seed_s4) > $signed(tad_ppu_elem_m);
  assign tad_ppu_elem_take_m = (tad_ppu_elem_kind_s4 == ELEM_PASS)
      || ((tad_ppu_elem_kind_s4 == ELEM_MAX) && !tad_ppu_elem_seed_greater)
      || ((tad_ppu_elem_kind_s4 == ELEM_MIN) && tad_ppu_elem_seed_greater);
  assign tad_ppu_elem_result = tad_ppu_elem_take_m ? tad_ppu_elem_m : tad_ppu_elem_seed_s4;

  // The element-wise product takes the seed as 27 bits and m as 26. Both
  // fit on any row of a real job, and a seed or m that does not fit makes the
  // whole product miss its prediction. The seed is split into halves and m
  // into quarters of 7, 7, 6 and 6 bits, unsigned but for the top part,
  // which keeps every multiplier near 14 x 7 bits and its carry chain short.
  assign tad_ppu_elem_seed_low = {1'b0, tad_ppu_elem_seed_s4[SEED_LOW_BITS-1:0]};
  assign tad_ppu_elem_seed_high = tad_ppu_elem_seed_s4[SEED_BITS-1:SEED_LOW_BITS];
  assign tad_ppu_elem_m_part0 = {1'b0, tad_ppu_elem_prod_s4[M_PART_BITS-1:0]};
  assign tad_ppu_elem_m_part1 = {1'b0, tad_ppu_elem_prod_s4[M_THIRD_LSB-1:M_PART_BITS]};
  assign tad_ppu_elem_m_part2 = {1'b0, tad_ppu_elem_prod_s4[M_TOP_LSB-1:M_THIRD_LSB]};
  assign tad_ppu_elem_m_part3 = tad_ppu_elem_prod_s4[M_BITS-1:M_TOP_LSB];

  // Both operands of the two low parts are unsigned, and an unsigned
  // 14 x 7 multiplier is shorter than the signed 15 x 8 one that the sign
  // bits would build.
  wire [SEED_LOW_BITS+M_PART_BITS-1:0] tad_ppu_elem_low_by_part0;
  wire [SEED_LOW_BITS+M_PART_BITS-1:0] tad_ppu_elem_low_by_part1;

  assign tad_ppu_elem_low_by_part0 = tad_ppu_elem_seed_s4[SEED_LOW_BITS-1:0]
                                   * tad_ppu_elem_prod_s4[M_PART_BITS-1:0];
  assign tad_ppu_elem_low_by_part1 = tad_ppu_elem_seed_s4[SEED_LOW_BITS-1:0]
                                   * tad_ppu_elem_prod_s4[M_THIRD_LSB-1:M_PART_BITS];

  reg [31:0] tad_ppu_elem_result_s5;
  reg [31:0] tad_ppu_elem_sum_s5;
  reg signed [PART_LOW_BITS-1:0] tad_ppu_elem_part0_s5;
  reg signed [PART_LOW_BITS-1:0] tad_ppu_elem_part1_s5;
  reg signed [PART_LOW_THIRD_BITS-1:0] tad_ppu_elem_part2_s5;
  reg signed [PART_LOW_TOP_BITS-1:0] tad_ppu_elem_part3_s5;
  reg signed [PART_HIGH_BITS-1:0] tad_ppu_elem_part4_s5;
  reg signed [PART_HIGH_BITS-1:0] tad_ppu_elem_part5_s5;
  reg signed [PART_HIGH_THIRD_BITS-1:0] tad_ppu_elem_part6_s5;
  reg signed [PART_HIGH_TOP_BITS-1:0] tad_ppu_elem_part7_s5;
  reg tad_ppu_elem_take_m_s5;
  reg [2:0] tad_ppu_elem_kind_s5;
  reg [SUM_BITS-1:31] tad_ppu_elem_addend_top_s5;
  reg tad_ppu_elem_m_sign_s5;
  reg tad_ppu_elem_minus_s5;

  always @(posedge clk) begin
    tad_ppu_elem_result_s5 <= tad_ppu_elem_result;
    tad_ppu_elem_sum_s5 <= tad_ppu_elem_sum;
    tad_ppu_elem_addend_top_s5 <= tad_ppu_elem_seed_addend_s4[SUM_BITS-1:31];
    tad_ppu_elem_m_sign_s5 <= tad_ppu_elem_m[31];
    tad_ppu_elem_minus_s5 <= tad_ppu_elem_minus_s4;
    tad_ppu_elem_part0_s5 <= $signed({2'b00, tad_ppu_elem_low_by_part0});
    tad_ppu_elem_part1_s5 <= $signed({2'b00, tad_ppu_elem_low_by_part1});
    tad_ppu_elem_part2_s5 <= tad_ppu_elem_seed_low * tad_ppu_elem_m_part2;
    tad_ppu_elem_part3_s5 <= tad_ppu_elem_seed_low * tad_ppu_elem_m_part3;
    tad_ppu_elem_part4_s5 <= tad_ppu_elem_seed_high * tad_ppu_elem_m_part0;
    tad_ppu_elem_part5_s5 <= tad_ppu_elem_seed_high * tad_ppu_elem_m_part1;
    tad_ppu_elem_part6_s5 <= tad_ppu_elem_seed_high * tad_ppu_elem_m_part2;
    tad_ppu_elem_part7_s5 <= tad_ppu_elem_seed_high * tad_ppu_elem_m_part3;
    tad_ppu_elem_take_m_s5 <= tad_ppu_elem_take_m;
    tad_ppu_elem_kind_s5 <= tad_ppu_elem_kind_s4;
  end

  // wrap of the sum past 32 bits
  // The end of the 34-bit carry chain was the latest path of the lane, and
  // only the residue checks take these two bits, so they are formed here
  // from bit 31 of the registered sum and the top bits of both operands.
  wire tad_ppu_elem_raw31;
  wire tad_ppu_elem_carry31;
  wire tad_ppu_elem_carry32;
  wire [1:0] tad_ppu_elem_raw_wrap;
  wire [1:0] tad_ppu_elem_sum_wrap_s5;

  assign tad_ppu_elem_raw31 = tad_ppu_elem_sum_s5[31] ^ tad_ppu_elem_minus_s5;
  assign tad_ppu_elem_carry31 = tad_ppu_elem_raw31 ^ tad_ppu_elem_addend_top_s5[31]
      ^ tad_ppu_elem_m_sign_s5;
  assign tad_ppu_elem_carry32 = (tad_ppu_elem_addend_top_s5[31] & tad_ppu_elem_m_sign_s5)
      | (tad_ppu_elem_carry31 & (tad_ppu_elem_addend_top_s5[31] | tad_ppu_elem_m_sign_s5));
  assign tad_ppu_elem_raw_wrap = tad_ppu_elem_addend_top_s5[SUM_BITS-1:32]
      + {2{tad_ppu_elem_m_sign_s5}} + {1'b0, tad_ppu_elem_carry32};
  assign tad_ppu_elem_sum_wrap_s5 = tad_ppu_elem_minus_s5 ? ~tad_ppu_elem_raw_wrap
      : tad_ppu_elem_raw_wrap;

  // s6 each seed half times m
  wire [ LOW_BITS-1:0] tad_ppu_elem_low;
  wire [HIGH_BITS-1:0] tad_ppu_elem_high;

  assign tad_ppu_elem_low = {
    {(LOW_BITS - PART_LOW_BITS) {tad_ppu_elem_part0_s5[PART_LOW_BITS-1]}}, tad_ppu_elem_part0_s5
  } + {
    {(LOW_BITS - PART_LOW_BITS - M_PART_BITS) {tad_ppu_elem_part1_s5[PART_LOW_BITS-1]}},
    tad_ppu_elem_part1_s5,
    {M_PART_BITS{1'b0}}
  } + {
    {(LOW_BITS - PART_LOW_THIRD_BITS - M_THIRD_LSB) {tad_ppu_elem_part2_s5[PART_LOW_THIRD_BITS-1]}},
    tad_ppu_elem_part2_s5,
    {M_THIRD_LSB{1'b0}}
  } + {tad_ppu_elem_part3_s5, {M_TOP_LSB{1'b0}}};
  assign tad_ppu_elem_high = {
    {(HIGH_BITS - PART_HIGH_BITS) {tad_ppu_elem_part4_s5[PART_HIGH_BITS-1]}},
    tad_ppu_elem_part4_s5
  } + {
    {(HIGH_BITS - PART_HIGH_BITS - M_PART_BITS) {tad_ppu_elem_part5_s5[PART_HIGH_BITS-1]}},
    tad_ppu_elem_part5_s5,
    {M_PART_BITS{1'b0}}
  } + {
    {(HIGH_BITS - PART_HIGH_THIRD_BITS - M_THIRD_LSB) {
      tad_ppu_elem_part6_s5[PART_HIGH_THIRD_BITS-1]
    }},
    tad_ppu_elem_part6_s5,
    {M_THIRD_LSB{1'b0}}
  } + {tad_ppu_elem_part7_s5, {M_TOP_LSB{1'b0}}};

  // Any other operation rides through the kept-word adder as a low word
  // with no high part, so the result check covers that adder on every row.
  reg [ LOW_BITS-1:0] tad_ppu_elem_low_s6;
  reg [HIGH_BITS-1:0] tad_ppu_elem_high_s6;

  always @(posedge clk) begin
    tad_ppu_elem_low_s6 <= (tad_ppu_elem_kind_s5 == ELEM_MUL) ? tad_ppu_elem_low
        : ((tad_ppu_elem_kind_s5 == ELEM_ADD) || (tad_ppu_elem_kind_s5 == ELEM_SUB))
        ? {{(LOW_BITS - 32) {1'b0}}, tad_ppu_elem_sum_s5}
        : {{(LOW_BITS - 32) {1'b0}}, tad_ppu_elem_result_s5};
    tad_ppu_elem_high_s6 <= (tad_ppu_elem_kind_s5 == ELEM_MUL) ? tad_ppu_elem_high
        : {HIGH_BITS{1'b0}};
  end

  // s7 lane output, the kept word of the product
  // The high half starts at bit 14, so only bits 31:14 need an adder here.
  // The bits above the word matter only to the result check, which adds
  // them itself, off this path.
  wire [KEPT_BITS:0] tad_ppu_elem_kept;

  assign tad_ppu_elem_kept = {1'b0, tad_ppu_elem_low_s6[31:SEED_LOW_BITS]}
      + {1'b0, tad_ppu_elem_high_s6[KEPT_BITS-1:0]};

  reg [31:0] tad_ppu_elem_y_q_s7;

  always @(posedge clk) begin
    tad_ppu_elem_y_q_s7 <= {
      tad_ppu_elem_kept[KEPT_BITS-1:0], tad_ppu_elem_low_s6[SEED_LOW_BITS-1:0]
    };
  end

  assign tad_ppu_elem_y_s7 = tad_ppu_elem_y_q_s7;

  // residue predictions and checks
  // The product check leaves on a net of its own here, which the self-test
  // testbench blinds.
  wire tad_ppu_elem_prod_bad_q_s5;

  tad_res_elem u_res (
      .clk                       (clk),
      .tad_res_elem_b_pass       (tad_ppu_elem_b_pass),
      .tad_res_elem_word_index   (tad_ppu_elem_word_index),
      .tad_opf_lane_wsel         (tad_opf_lane_wsel),
      .tad_opf_lane_row_res      (tad_opf_lane_row_res),
      .tad_ppu_weight0_res       (tad_ppu_weight0_res),
      .tad_ppu_weight1_res       (tad_ppu_weight1_res),
      .tad_ppu_cfg_ew_sa_res     (tad_ppu_cfg_ew_sa_res),
      .tad_ppu_cfg_ew_sb_res     (tad_ppu_cfg_ew_sb_res),
      .tad_ppu_cfg_ew_za_res     (tad_ppu_cfg_ew_za_res),
      .tad_ppu_cfg_ew_zb_res     (tad_ppu_cfg_ew_zb_res),
      .tad_acc_seed_res          (tad_acc_seed_res),
      .tad_acc_seed_ue           (tad_acc_seed_ue),
      .tad_ppu_elem_word_s1      (tad_ppu_elem_word_s1),
      .tad_ppu_elem_x            (tad_ppu_elem_x),
      .tad_ppu_elem_byte_s1      (tad_ppu_elem_byte_s1),
      .tad_ppu_elem_x_signed_s1  (tad_ppu_elem_x_signed_s1),
      .tad_ppu_elem_weight_s1    (tad_ppu_elem_weight_s1),
      .tad_ppu_elem_w_signed_s1  (tad_ppu_elem_w_signed_s1),
      .tad_ppu_elem_depthwise_s1 (tad_ppu_elem_depthwise_s1),
      .tad_ppu_elem_kind_s4      (tad_ppu_elem_kind_s4),
      .tad_ppu_elem_prod_s4      (tad_ppu_elem_prod_s4),
      .tad_ppu_elem_seed_s4      (tad_ppu_elem_seed_s4),
      .tad_ppu_elem_sum_wrap_s5  (tad_ppu_elem_sum_wrap_s5),
      .tad_ppu_elem_kind_s5      (tad_ppu_elem_kind_s5),
      .tad_ppu_elem_sum_s5       (tad_ppu_elem_sum_s5),
      .tad_ppu_elem_take_m_s5    (tad_ppu_elem_take_m_s5),
      .tad_ppu_elem_carry        (tad_ppu_elem_kept[KEPT_BITS]),
      .tad_ppu_elem_upper_low_s6 (tad_ppu_elem_low_s6[LOW_BITS-1:32]),
      .tad_ppu_elem_upper_high_s6(tad_ppu_elem_high_s6[HIGH_BITS-1:KEPT_BITS]),
      .tad_ppu_elem_y_s7         (tad_ppu_elem_y_q_s7),
      .tad_res_st_invert         (tad_res_st_invert),
      .tad_res_elem_word_bad_s2  (tad_ppu_elem_word_bad_s2),
      .tad_res_elem_byte_bad_s2  (tad_ppu_elem_byte_bad_s2),
      .tad_res_elem_weight_bad_s2(tad_ppu_elem_weight_bad_s2),
      .tad_res_elem_seed_bad_s5  (tad_ppu_elem_seed_bad_s5),
      .tad_res_elem_prod_bad_s5  (tad_ppu_elem_prod_bad_q_s5),
      .tad_res_elem_diff_bad_s8  (tad_ppu_elem_diff_bad_s8),
      .tad_res_elem_sum_bad_s8   (tad_ppu_elem_sum_bad_s8),
      .tad_res_elem_y_res_s7     (tad_ppu_elem_y_res_s7)
  );

  assign tad_ppu_elem_prod_bad_s5 = tad_ppu_elem_prod_bad_q_s5;

endmodule
