// One element lane of the post-processor for depthwise and element-wise rows.
// The lane takes its byte of the row, forms m = c x d in a 17 x 10 multiplier
// and combines m with the seed by an add, a subtract, a maximum, a minimum or
// a pass of m alone. The element-wise product is three partial products of
// the seed and slices of m, added in the next cycle. Every step is checked
// against a mod-3 prediction built from operand residues, and the predicted
// residue of the result goes with it to the accumulator or the requantizer.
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
    tad_res_st_invert,
    tad_ppu_elem_transport_bad_s2,
    tad_ppu_elem_prod_bad_s4,
    tad_ppu_elem_seed_bad_s4,
    tad_ppu_elem_sum_bad_s6,
    tad_ppu_elem_y_s6,
    tad_ppu_elem_y_res_s6
);

  `include "tad_defs.vh"

  parameter LANE = 0;

  localparam OPERAND_C_BITS = 17;
  localparam OPERAND_D_BITS = 10;
  localparam PROD_BITS = 27;
  localparam SEED_BITS = 27;
  localparam M_BITS = 26;
  localparam SPLIT_BITS = 9;
  localparam PART_BITS = SEED_BITS + SPLIT_BITS + 1;
  localparam PART_TOP_BITS = SEED_BITS + M_BITS - 2 * SPLIT_BITS;
  localparam WHOLE_BITS = SEED_BITS + M_BITS;
  localparam SUM_BITS = 34;
  localparam ELEM_RES_BITS = 16;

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
  // self-test
  input wire tad_res_st_invert;
  // checks and result
  output wire tad_ppu_elem_transport_bad_s2;
  output wire tad_ppu_elem_prod_bad_s4;
  output wire tad_ppu_elem_seed_bad_s4;
  output wire tad_ppu_elem_sum_bad_s6;
  output wire [31:0] tad_ppu_elem_y_s6;
  output wire [1:0] tad_ppu_elem_y_res_s6;

  // residue arithmetic, a code of 3 counts as 0
  function [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd6) ? sum[1:0] - 2'd2 : (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  function [1:0] mod3_neg;
    input [1:0] a;
    begin
      mod3_neg = (a == 2'd1) ? 2'd2 : (a == 2'd2) ? 2'd1 : 2'd0;
    end
  endfunction

  function [1:0] mod3_mul;
    input [1:0] a;
    input [1:0] b;
    begin
      if (a == 2'd0 || b == 2'd0 || a == 2'd3 || b == 2'd3) begin
        mod3_mul = 2'd0;
      end else if (a == b) begin
        mod3_mul = 2'd1;
      end else begin
        mod3_mul = 2'd2;
      end
    end
  endfunction

  function [1:0] mod3_byte;
    input [7:0] value;
    begin
      mod3_byte = mod3_add(mod3_add(value[1:0], value[3:2]), mod3_add(value[5:4], value[7:6]));
    end
  endfunction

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
  reg [1:0] tad_ppu_elem_word_res_s1;
  reg [1:0] tad_ppu_elem_byte_s1;
  reg [7:0] tad_ppu_elem_weight_s1;
  reg [1:0] tad_ppu_elem_weight_res_s1;
  reg [15:0] tad_ppu_elem_scale_s1;
  reg [1:0] tad_ppu_elem_scale_res_s1;
  reg [7:0] tad_ppu_elem_zero_s1;
  reg [1:0] tad_ppu_elem_zero_res_s1;
  reg tad_ppu_elem_x_signed_s1;
  reg tad_ppu_elem_w_signed_s1;
  reg tad_ppu_elem_depthwise_s1;
  reg [2:0] tad_ppu_elem_kind_s1;
  reg [31:0] tad_ppu_elem_seed_s1;
  reg [1:0] tad_ppu_elem_seed_res_s1;

  always @(posedge clk) begin
    tad_ppu_elem_word_s1 <= tad_opf_lane_row[tad_ppu_elem_word_index*32+:32];
    tad_ppu_elem_word_res_s1 <= tad_opf_lane_row_res[tad_ppu_elem_word_index*2+:2];
    tad_ppu_elem_byte_s1 <= tad_ppu_elem_byte_index[1:0];
    tad_ppu_elem_weight_s1 <= tad_opf_lane_wsel ? tad_ppu_weight1 : tad_ppu_weight0;
    tad_ppu_elem_weight_res_s1 <= tad_opf_lane_wsel ? tad_ppu_weight1_res : tad_ppu_weight0_res;
    tad_ppu_elem_scale_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_sb : tad_ppu_cfg_ew_sa;
    tad_ppu_elem_scale_res_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_sb_res : tad_ppu_cfg_ew_sa_res;
    tad_ppu_elem_zero_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_zb : tad_ppu_cfg_ew_za;
    tad_ppu_elem_zero_res_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_ew_zb_res : tad_ppu_cfg_ew_za_res;
    tad_ppu_elem_x_signed_s1 <= tad_ppu_elem_b_pass ? tad_ppu_cfg_bsigned : tad_ppu_cfg_asigned;
    tad_ppu_elem_w_signed_s1 <= tad_ppu_cfg_bsigned;
    tad_ppu_elem_depthwise_s1 <= !tad_ppu_cfg_ew;
    tad_ppu_elem_kind_s1 <= tad_ppu_elem_kind;
    tad_ppu_elem_seed_s1 <= tad_acc_seed;
    tad_ppu_elem_seed_res_s1 <= tad_acc_seed_res;
  end

  // row word transport check and element residues
  wire tad_ppu_elem_word_bad;
  wire [ELEM_RES_BITS-1:0] tad_ppu_elem_word_elem_res;

  tad_res_chk u_word_chk (
      .tad_res_chk_word    (tad_ppu_elem_word_s1),
      .tad_res_chk_res     (tad_ppu_elem_word_res_s1),
      .tad_res_chk_int4    (1'b0),
      .tad_res_chk_signed  (tad_ppu_elem_x_signed_s1),
      .tad_res_chk_mismatch(tad_ppu_elem_word_bad),
      .tad_res_chk_elem_res(tad_ppu_elem_word_elem_res)
  );

  // s2 operands c and d with their residues
  wire [7:0] tad_ppu_elem_x;
  wire [1:0] tad_ppu_elem_x_res;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_x_ext;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_zero_ext;
  wire [OPERAND_D_BITS-1:0] tad_ppu_elem_d;
  wire [1:0] tad_ppu_elem_d_res;
  wire tad_ppu_elem_x_bad;
  wire tad_ppu_elem_weight_bad;
  wire [1:0] tad_ppu_elem_weight_signed_res;
  wire [OPERAND_C_BITS-1:0] tad_ppu_elem_c;
  wire [1:0] tad_ppu_elem_c_res;

  assign tad_ppu_elem_x = tad_ppu_elem_word_s1[tad_ppu_elem_byte_s1*8+:8];
  assign tad_ppu_elem_x_res = tad_ppu_elem_word_elem_res[tad_ppu_elem_byte_s1*4+:2];

  // The byte and its residue are selected separately from the checked word,
  // so a fault in the byte select shows even when c is a multiple of 3
  assign tad_ppu_elem_x_bad = mod3_add(
      mod3_byte(tad_ppu_elem_x), {tad_ppu_elem_x_signed_s1 & tad_ppu_elem_x[7], 1'b0}
  ) != tad_ppu_elem_x_res;
  assign tad_ppu_elem_x_ext = {
    {(OPERAND_D_BITS - 8) {tad_ppu_elem_x_signed_s1 & tad_ppu_elem_x[7]}}, tad_ppu_elem_x
  };
  assign tad_ppu_elem_zero_ext = {
    {(OPERAND_D_BITS - 8) {tad_ppu_elem_x_signed_s1 & tad_ppu_elem_zero_s1[7]}},
    tad_ppu_elem_zero_s1
  };
  assign tad_ppu_elem_d = tad_ppu_elem_depthwise_s1 ? tad_ppu_elem_x_ext
      : tad_ppu_elem_x_ext - tad_ppu_elem_zero_ext;
  assign tad_ppu_elem_d_res = tad_ppu_elem_depthwise_s1 ? tad_ppu_elem_x_res : mod3_add(
      tad_ppu_elem_x_res, mod3_neg(tad_ppu_elem_zero_res_s1)
  );

  // The stored residue is of the unsigned byte. A signed byte weighs its top
  // bit at -2^7, which is 2^7 - 2^8 and so one less mod 3.
  assign tad_ppu_elem_weight_bad = mod3_byte(tad_ppu_elem_weight_s1) != tad_ppu_elem_weight_res_s1;
  assign tad_ppu_elem_weight_signed_res = mod3_add(
      tad_ppu_elem_weight_res_s1, {tad_ppu_elem_w_signed_s1 & tad_ppu_elem_weight_s1[7], 1'b0}
  );
  assign tad_ppu_elem_c = tad_ppu_elem_depthwise_s1 ? {
    {(OPERAND_C_BITS - 8) {tad_ppu_elem_w_signed_s1 & tad_ppu_elem_weight_s1[7]}},
    tad_ppu_elem_weight_s1
  } : {1'b0, tad_ppu_elem_scale_s1};
  assign tad_ppu_elem_c_res = tad_ppu_elem_depthwise_s1 ? tad_ppu_elem_weight_signed_res
      : tad_ppu_elem_scale_res_s1;

  reg [OPERAND_C_BITS-1:0] tad_ppu_elem_c_s2;
  reg [OPERAND_D_BITS-1:0] tad_ppu_elem_d_s2;
  reg [1:0] tad_ppu_elem_c_res_s2;
  reg [1:0] tad_ppu_elem_d_res_s2;
  reg [2:0] tad_ppu_elem_kind_s2;
  reg [31:0] tad_ppu_elem_seed_s2;
  reg [1:0] tad_ppu_elem_seed_res_s2;
  reg tad_ppu_elem_transport_bad_q_s2;

  always @(posedge clk) begin
    tad_ppu_elem_c_s2 <= tad_ppu_elem_c;
    tad_ppu_elem_d_s2 <= tad_ppu_elem_d;
    tad_ppu_elem_c_res_s2 <= tad_ppu_elem_c_res;
    tad_ppu_elem_d_res_s2 <= tad_ppu_elem_d_res;
    tad_ppu_elem_kind_s2 <= tad_ppu_elem_kind_s1;
    tad_ppu_elem_seed_s2 <= tad_ppu_elem_seed_s1;
    tad_ppu_elem_seed_res_s2 <= tad_ppu_elem_seed_res_s1;
    tad_ppu_elem_transport_bad_q_s2 <= tad_ppu_elem_word_bad || tad_ppu_elem_x_bad
        || (tad_ppu_elem_depthwise_s1 && tad_ppu_elem_weight_bad);
  end

  assign tad_ppu_elem_transport_bad_s2 = tad_ppu_elem_transport_bad_q_s2;

  // s3 product
  reg [PROD_BITS-1:0] tad_ppu_elem_prod_s3;
  reg [1:0] tad_ppu_elem_pred_s3;
  reg [2:0] tad_ppu_elem_kind_s3;
  reg [31:0] tad_ppu_elem_seed_s3;
  reg [1:0] tad_ppu_elem_seed_res_s3;

  always @(posedge clk) begin
    tad_ppu_elem_prod_s3 <= $signed(tad_ppu_elem_c_s2) * $signed(tad_ppu_elem_d_s2);
    tad_ppu_elem_pred_s3 <= mod3_mul(tad_ppu_elem_c_res_s2, tad_ppu_elem_d_res_s2);
    tad_ppu_elem_kind_s3 <= tad_ppu_elem_kind_s2;
    tad_ppu_elem_seed_s3 <= tad_ppu_elem_seed_s2;
    tad_ppu_elem_seed_res_s3 <= tad_ppu_elem_seed_res_s2;
  end

  // product residue check
  // A 27-bit two's complement value is 2^27 below its unsigned reading when
  // negative, and 2^27 is 2 mod 3, so we add one.
  wire [1:0] tad_ppu_elem_prod_gen;
  wire [1:0] tad_ppu_elem_prod_res;
  wire [1:0] tad_ppu_elem_prod_expect;

  tad_res_gen u_prod_res (
      .tad_res_word   ({{(32 - PROD_BITS) {1'b0}}, tad_ppu_elem_prod_s3}),
      .tad_res_gen_res(tad_ppu_elem_prod_gen)
  );

  assign tad_ppu_elem_prod_res = mod3_add(
      tad_ppu_elem_prod_gen, {1'b0, tad_ppu_elem_prod_s3[PROD_BITS-1]}
  );
  assign tad_ppu_elem_prod_expect = tad_res_st_invert ? mod3_add(
      tad_ppu_elem_pred_s3, 2'd1
  ) : tad_ppu_elem_pred_s3;

  // seed transport check where the seed enters the adder and multipliers
  // An element-wise first pass ignores its seed, which may be a bias never loaded.
  wire [1:0] tad_ppu_elem_seed_gen;
  reg tad_ppu_elem_seed_bad_q_s4;

  tad_res_gen u_seed_res (
      .tad_res_word   (tad_ppu_elem_seed_s3),
      .tad_res_gen_res(tad_ppu_elem_seed_gen)
  );

  always @(posedge clk) begin
    tad_ppu_elem_seed_bad_q_s4 <= (tad_ppu_elem_kind_s3 != ELEM_PASS)
        && (tad_ppu_elem_seed_gen != tad_ppu_elem_seed_res_s3);
  end

  assign tad_ppu_elem_seed_bad_s4 = tad_ppu_elem_seed_bad_q_s4;

  // s4 add, subtract, maximum, minimum or pass, or the partial products
  wire [31:0] tad_ppu_elem_m;
  wire tad_ppu_elem_compare;
  wire [SUM_BITS-33:0] tad_ppu_elem_seed_top;
  wire [SUM_BITS-1:0] tad_ppu_elem_sum;
  wire tad_ppu_elem_seed_greater;
  wire tad_ppu_elem_take_m;
  wire [31:0] tad_ppu_elem_result;
  wire signed [SEED_BITS-1:0] tad_ppu_elem_seed_short;
  wire signed [SPLIT_BITS:0] tad_ppu_elem_m_low;
  wire signed [SPLIT_BITS:0] tad_ppu_elem_m_middle;
  wire signed [M_BITS-2*SPLIT_BITS-1:0] tad_ppu_elem_m_top;

  assign tad_ppu_elem_m = {
    {(32 - PROD_BITS) {tad_ppu_elem_prod_s3[PROD_BITS-1]}}, tad_ppu_elem_prod_s3
  };

  // A maximum or minimum also forms seed - m, with the seed read as signed,
  // and the sign of that checked difference must agree with the select
  assign tad_ppu_elem_compare = (tad_ppu_elem_kind_s3 == ELEM_MAX)
      || (tad_ppu_elem_kind_s3 == ELEM_MIN);
  assign tad_ppu_elem_seed_top = {(SUM_BITS - 32) {tad_ppu_elem_compare & tad_ppu_elem_seed_s3[31]}};
  assign tad_ppu_elem_sum = (tad_ppu_elem_kind_s3 == ELEM_ADD)
      ? {tad_ppu_elem_seed_top, tad_ppu_elem_seed_s3}
        + {{(SUM_BITS - 32) {tad_ppu_elem_m[31]}}, tad_ppu_elem_m}
      : {tad_ppu_elem_seed_top, tad_ppu_elem_seed_s3}
        - {{(SUM_BITS - 32) {tad_ppu_elem_m[31]}}, tad_ppu_elem_m};
  assign tad_ppu_elem_seed_greater = $signed(tad_ppu_elem_seed_s3) > $signed(tad_ppu_elem_m);
  assign tad_ppu_elem_take_m = (tad_ppu_elem_kind_s3 == ELEM_PASS)
      || ((tad_ppu_elem_kind_s3 == ELEM_MAX) && !tad_ppu_elem_seed_greater)
      || ((tad_ppu_elem_kind_s3 == ELEM_MIN) && tad_ppu_elem_seed_greater);
  assign tad_ppu_elem_result = tad_ppu_elem_take_m ? tad_ppu_elem_m : tad_ppu_elem_seed_s3;

  // The element-wise product takes the seed as 27 bits and m as 26. Both
  // fit on any row of a real job, and a seed or m that does not fit makes the
  // whole product miss its prediction.
  assign tad_ppu_elem_seed_short = tad_ppu_elem_seed_s3[SEED_BITS-1:0];
  assign tad_ppu_elem_m_low = {1'b0, tad_ppu_elem_prod_s3[SPLIT_BITS-1:0]};
  assign tad_ppu_elem_m_middle = {1'b0, tad_ppu_elem_prod_s3[2*SPLIT_BITS-1:SPLIT_BITS]};
  assign tad_ppu_elem_m_top = tad_ppu_elem_prod_s3[M_BITS-1:2*SPLIT_BITS];

  reg [31:0] tad_ppu_elem_result_s4;
  reg [31:0] tad_ppu_elem_sum_s4;
  reg tad_ppu_elem_compare_s4;
  reg signed [PART_BITS-1:0] tad_ppu_elem_part_lo_s4;
  reg signed [PART_BITS-1:0] tad_ppu_elem_part_mid_s4;
  reg signed [PART_TOP_BITS-1:0] tad_ppu_elem_part_hi_s4;
  reg [1:0] tad_ppu_elem_wrap_s4;
  reg tad_ppu_elem_take_m_s4;
  reg tad_ppu_elem_m_neg_s4;
  reg tad_ppu_elem_seed_neg_s4;
  reg [1:0] tad_ppu_elem_pred_s4;
  reg [1:0] tad_ppu_elem_seed_res_s4;
  reg [2:0] tad_ppu_elem_kind_s4;
  reg tad_ppu_elem_prod_bad_q_s4;

  always @(posedge clk) begin
    tad_ppu_elem_result_s4 <= tad_ppu_elem_result;
    tad_ppu_elem_sum_s4 <= tad_ppu_elem_sum[31:0];
    tad_ppu_elem_compare_s4 <= tad_ppu_elem_compare;
    tad_ppu_elem_part_lo_s4 <= tad_ppu_elem_seed_short * tad_ppu_elem_m_low;
    tad_ppu_elem_part_mid_s4 <= tad_ppu_elem_seed_short * tad_ppu_elem_m_middle;
    tad_ppu_elem_part_hi_s4 <= tad_ppu_elem_seed_short * tad_ppu_elem_m_top;
    tad_ppu_elem_wrap_s4 <= tad_ppu_elem_sum[SUM_BITS-1:32];
    tad_ppu_elem_take_m_s4 <= tad_ppu_elem_take_m;
    tad_ppu_elem_m_neg_s4 <= tad_ppu_elem_prod_s3[PROD_BITS-1];
    tad_ppu_elem_seed_neg_s4 <= tad_ppu_elem_seed_s3[31];
    tad_ppu_elem_pred_s4 <= tad_ppu_elem_pred_s3;
    tad_ppu_elem_seed_res_s4 <= tad_ppu_elem_seed_res_s3;
    tad_ppu_elem_kind_s4 <= tad_ppu_elem_kind_s3;
    tad_ppu_elem_prod_bad_q_s4 <= tad_ppu_elem_prod_res != tad_ppu_elem_prod_expect;
  end

  assign tad_ppu_elem_prod_bad_s4 = tad_ppu_elem_prod_bad_q_s4;

  // s5 whole product and the residue prediction
  // A word that wrapped past 2^32 lost 2^32, which is 1 mod 3, and one that
  // went below zero gained it. A negative m or seed read as a word is 2^32
  // above its value.
  wire [1:0] tad_ppu_elem_m_word_res;
  wire [1:0] tad_ppu_elem_seed_value_res;
  wire [1:0] tad_ppu_elem_wrap_res;
  wire [1:0] tad_ppu_elem_pred_add;
  wire [1:0] tad_ppu_elem_pred_sub;
  reg [1:0] tad_ppu_elem_pred;
  wire [WHOLE_BITS-1:0] tad_ppu_elem_low_term;
  wire [WHOLE_BITS-1:0] tad_ppu_elem_middle_term;
  wire [WHOLE_BITS-1:0] tad_ppu_elem_top_term;
  wire [WHOLE_BITS-1:0] tad_ppu_elem_whole;

  assign tad_ppu_elem_m_word_res = mod3_add(tad_ppu_elem_pred_s4, {1'b0, tad_ppu_elem_m_neg_s4});
  assign tad_ppu_elem_seed_value_res = mod3_add(
      tad_ppu_elem_seed_res_s4, {tad_ppu_elem_seed_neg_s4, 1'b0}
  );
  assign tad_ppu_elem_wrap_res = (tad_ppu_elem_wrap_s4 == 2'b01) ? 2'd2
      : (tad_ppu_elem_wrap_s4 == 2'b11) ? 2'd1 : 2'd0;
  assign tad_ppu_elem_pred_add = mod3_add(tad_ppu_elem_seed_res_s4, tad_ppu_elem_pred_s4);
  assign tad_ppu_elem_pred_sub = mod3_add(tad_ppu_elem_seed_res_s4, mod3_neg(tad_ppu_elem_pred_s4));

  always @(*) begin
    case (tad_ppu_elem_kind_s4)
      ELEM_ADD: tad_ppu_elem_pred = mod3_add(tad_ppu_elem_pred_add, tad_ppu_elem_wrap_res);
      ELEM_SUB: tad_ppu_elem_pred = mod3_add(tad_ppu_elem_pred_sub, tad_ppu_elem_wrap_res);
      ELEM_MUL: tad_ppu_elem_pred = mod3_mul(tad_ppu_elem_seed_value_res, tad_ppu_elem_pred_s4);
      default:
      tad_ppu_elem_pred = tad_ppu_elem_take_m_s4 ? tad_ppu_elem_m_word_res : tad_ppu_elem_seed_res_s4;
    endcase
  end

  assign tad_ppu_elem_low_term = {
    {(WHOLE_BITS - PART_BITS) {tad_ppu_elem_part_lo_s4[PART_BITS-1]}}, tad_ppu_elem_part_lo_s4
  };
  assign tad_ppu_elem_middle_term = {
    {(WHOLE_BITS - PART_BITS - SPLIT_BITS) {tad_ppu_elem_part_mid_s4[PART_BITS-1]}},
    tad_ppu_elem_part_mid_s4,
    {SPLIT_BITS{1'b0}}
  };
  assign tad_ppu_elem_top_term = {tad_ppu_elem_part_hi_s4, {(2 * SPLIT_BITS) {1'b0}}};
  assign tad_ppu_elem_whole = tad_ppu_elem_low_term + tad_ppu_elem_middle_term
      + tad_ppu_elem_top_term;

  // difference check of a maximum or minimum
  wire [1:0] tad_ppu_elem_diff_gen;
  wire [1:0] tad_ppu_elem_diff_pred;
  wire [1:0] tad_ppu_elem_diff_expect;
  wire tad_ppu_elem_diff_positive;
  wire tad_ppu_elem_select_bad;

  tad_res_gen u_diff_res (
      .tad_res_word   (tad_ppu_elem_sum_s4),
      .tad_res_gen_res(tad_ppu_elem_diff_gen)
  );

  assign tad_ppu_elem_diff_pred = mod3_add(
      mod3_add(tad_ppu_elem_seed_value_res, mod3_neg(tad_ppu_elem_pred_s4)), tad_ppu_elem_wrap_res
  );
  assign tad_ppu_elem_diff_expect = tad_res_st_invert ? mod3_add(
      tad_ppu_elem_diff_pred, 2'd1
  ) : tad_ppu_elem_diff_pred;
  assign tad_ppu_elem_diff_positive = !tad_ppu_elem_wrap_s4[1]
      && ({tad_ppu_elem_wrap_s4[0], tad_ppu_elem_sum_s4} != 33'd0);
  assign tad_ppu_elem_select_bad = (tad_ppu_elem_kind_s4 == ELEM_MAX)
      ? (tad_ppu_elem_take_m_s4 == tad_ppu_elem_diff_positive)
      : (tad_ppu_elem_take_m_s4 != tad_ppu_elem_diff_positive);

  reg [WHOLE_BITS-1:0] tad_ppu_elem_value_s5;
  reg tad_ppu_elem_diff_bad_s5;
  reg [1:0] tad_ppu_elem_pred_s5;
  reg tad_ppu_elem_mul_s5;

  always @(posedge clk) begin
    tad_ppu_elem_value_s5 <= (tad_ppu_elem_kind_s4 == ELEM_MUL) ? tad_ppu_elem_whole
        : ((tad_ppu_elem_kind_s4 == ELEM_ADD) || (tad_ppu_elem_kind_s4 == ELEM_SUB))
        ? {{(WHOLE_BITS - 32) {1'b0}}, tad_ppu_elem_sum_s4}
        : {{(WHOLE_BITS - 32) {1'b0}}, tad_ppu_elem_result_s4};
    tad_ppu_elem_pred_s5 <= tad_ppu_elem_pred;
    tad_ppu_elem_mul_s5 <= tad_ppu_elem_kind_s4 == ELEM_MUL;
    tad_ppu_elem_diff_bad_s5 <= tad_ppu_elem_compare_s4
        && ((tad_ppu_elem_diff_gen != tad_ppu_elem_diff_expect) || tad_ppu_elem_select_bad);
  end

  // result residue check
  // The product is checked whole as a signed 53-bit value, which is 2^53
  // (2 mod 3) below its unsigned reading when negative. The kept word lacks
  // the signed value of the bits above 31, and 2^32 is 1 mod 3, so the
  // prediction for the word is that of the product less theirs.
  wire [1:0] tad_ppu_elem_low_res;
  wire [1:0] tad_ppu_elem_high_res;
  wire tad_ppu_elem_whole_neg;
  wire [1:0] tad_ppu_elem_value_res;
  wire [1:0] tad_ppu_elem_sum_expect;
  wire [1:0] tad_ppu_elem_upper_res;

  tad_res_gen u_low_res (
      .tad_res_word   (tad_ppu_elem_value_s5[31:0]),
      .tad_res_gen_res(tad_ppu_elem_low_res)
  );

  tad_res_gen u_high_res (
      .tad_res_word   ({{(64 - WHOLE_BITS) {1'b0}}, tad_ppu_elem_value_s5[WHOLE_BITS-1:32]}),
      .tad_res_gen_res(tad_ppu_elem_high_res)
  );

  assign tad_ppu_elem_whole_neg = tad_ppu_elem_mul_s5 && tad_ppu_elem_value_s5[WHOLE_BITS-1];
  assign tad_ppu_elem_value_res = mod3_add(
      mod3_add(tad_ppu_elem_low_res, tad_ppu_elem_high_res), {1'b0, tad_ppu_elem_whole_neg}
  );
  assign tad_ppu_elem_sum_expect = tad_res_st_invert ? mod3_add(
      tad_ppu_elem_pred_s5, 2'd1
  ) : tad_ppu_elem_pred_s5;
  assign tad_ppu_elem_upper_res = mod3_add(tad_ppu_elem_high_res, {1'b0, tad_ppu_elem_whole_neg});

  // s6 lane output
  reg [31:0] tad_ppu_elem_y_q_s6;
  reg [1:0] tad_ppu_elem_y_res_q_s6;
  reg tad_ppu_elem_sum_bad_q_s6;

  always @(posedge clk) begin
    tad_ppu_elem_y_q_s6 <= tad_ppu_elem_value_s5[31:0];
    tad_ppu_elem_y_res_q_s6 <= mod3_add(tad_ppu_elem_pred_s5, mod3_neg(tad_ppu_elem_upper_res));
    tad_ppu_elem_sum_bad_q_s6 <= (tad_ppu_elem_value_res != tad_ppu_elem_sum_expect)
        || tad_ppu_elem_diff_bad_s5;
  end

  assign tad_ppu_elem_y_s6 = tad_ppu_elem_y_q_s6;
  assign tad_ppu_elem_y_res_s6 = tad_ppu_elem_y_res_q_s6;
  assign tad_ppu_elem_sum_bad_s6 = tad_ppu_elem_sum_bad_q_s6;

endmodule
