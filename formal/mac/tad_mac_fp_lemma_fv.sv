// Float stage lemmas: each register group of one row against the reference's step

`include "tad_fv_task.vh"

`ifdef TAD_FV_WRONG
  `define TAD_FV_WRONG_BIT 1'b1
`else
  `define TAD_FV_WRONG_BIT 1'b0
`endif

module tad_mac_fp_lemma_fv
  import tad_mac_fp_ref_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          in_valid,
    input logic [31:0]   a,
    input logic [31:0]   b,
    input logic [31:0]   acc,
    input logic [31:0]   row_a,
    input logic [31:0]   row_b,
    input logic [31:0]   row_acc,
    input fp_terms_t     cut_terms,
    input fp_spread_t    cut_spread,
    input fp_aligned_t   cut_aligned,
    input fp_partial_t   cut_partial,
    input fp_window_t    cut_window,
    input fp_magnitude_t cut_magnitude,
    input fp_normal_t    cut_normal
);

  import tad_mac_fv_pkg::*;

  `include "tad_defs.vh"

  localparam logic [3:0] FORMAT = `TAD_FV_FMT;
  localparam int LEMMA = `TAD_FV_LEMMA;
  localparam logic [3:0] ONE_HOT = 4'(1 << (FORMAT - TAD_FMT_E4M3));
  localparam logic [9:0] EXP_NONE = 10'h200;
  localparam int CAND_ACC = 2;

  // Step of the check
  // The s4 steps check in the step of their premise, since the nets they
  // tie lie between two register groups.
`ifdef TAD_FV_ALIGN
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_HEAD
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_LAYER
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_ZERO
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_LONE
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_CUT
  localparam int CHECK_STEP = 2;
`else
  localparam int CHECK_STEP = 1 + LEMMA;
`endif

  // Free multiplier tables, read by the stubs and by the reference
  logic [ 9:0] int_table[1 << 10];
  logic [21:0] fp_table [1 << 22];

  // Column register, as the array builds it
  logic [31:0] col_a_s1;
  logic [ 1:0] col_a_res_s1;
  logic        col_a_bad_s1;
  logic [15:0] col_a_elem_res_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      col_a_s1 <= a;
      col_a_res_s1 <= residue(a);
    end
  end

  tad_res_chk u_col_chk (
      .tad_res_chk_word    (col_a_s1),
      .tad_res_chk_res     (col_a_res_s1),
      .tad_res_chk_int4    (1'b0),
      .tad_res_chk_signed  (1'b0),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  logic [2:0] acc_flags;

  always_comb begin
    acc_flags = '0;
    acc_flags[TAD_FLAG_ZERO] = acc[30:23] == 8'd0;
    acc_flags[TAD_FLAG_INF] = acc[30:23] == 8'hff && acc[22:0] == 23'd0;
    acc_flags[TAD_FLAG_NAN] = acc[30:23] == 8'hff && acc[22:0] != 23'd0;
  end

  logic        out_valid;
  logic [31:0] sum;
  logic [ 1:0] sum_res;
  logic [ 2:0] flags;
  logic        alm_residue;
  logic        alm_transport;

  tad_mac u_mac (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tad_cmd_cfg_afmt     (FORMAT),
      .tad_cmd_cfg_asigned  (1'b0),
      .tad_cmd_cfg_bsigned  (1'b0),
      .tad_mac_in_valid     (in_valid),
      .tad_mac_a_s1         (col_a_s1),
      .tad_mac_a_elem_res_s1(col_a_elem_res_s1),
      .tad_mac_a_bad_s1     (col_a_bad_s1),
      .tad_mac_a_par_s1     (^col_a_s1),
      .tad_mac_b            (b),
      .tad_mac_b_res        (residue(b)),
      .tad_mac_acc          (acc),
      .tad_mac_acc_res      (residue(acc)),
      .tad_mac_acc_flags    (acc_flags),
      .tad_res_st_invert    (1'b0),
      .tad_res_st_inv_fp    (1'b0),
      .tad_mac_out_valid    (out_valid),
      .tad_mac_sum          (sum),
      .tad_mac_sum_res      (sum_res),
      .tad_mac_flags        (flags),
      .tad_mac_alm_residue  (alm_residue),
      .tad_mac_alm_transport(alm_transport)
  );

  // Steps
  logic [3:0] step = 4'd0;

  always @(posedge clk) if (step != 4'd15) step <= step + 4'd1;

  always_comb assume (rst_n);

  if (CHECK_STEP + 1 != `TAD_FV_DEPTH) begin : g_depth
    $error("proof depth %0d does not match the check step %0d", `TAD_FV_DEPTH, CHECK_STEP);
  end

  logic check_in;
  logic check_out;

  assign check_in  = step == 4'd1;
  assign check_out = step == 4'(CHECK_STEP);

  // Facts of the reference's values
  // A cut task takes the value of the group before as a free cut point, so
  // it assumes what that value always satisfies, and the task of the group
  // before asserts it. Operands of a live product carry their hidden bit at
  // 2^F and a live product lies in [2^2F, 2^(2F+2)). Every live exponent lies
  // in the range of its format, E is the largest of them and each distance is
  // E less the term's exponent, saturated. An aligned term lies below 2^94
  // and is zero and not cut when dead, and the window sum stays inside 2^97
  // and is zero without a live term.
  localparam int FRACTION = fraction_bits(FORMAT);
  localparam int ELEMENT_LOW = (FORMAT == TAD_FMT_BF16) ? -126 : (FORMAT == TAD_FMT_E4M3) ? -6 : -14;
  localparam int ELEMENT_HIGH = (FORMAT == TAD_FMT_BF16) ? 127 : (FORMAT == TAD_FMT_E4M3) ? 8 : 15;

  function automatic logic exponent_fact(logic [4:0] live, logic [4:0][9:0] exponent);
    logic holds;
    int value;
    holds = 1'b1;
    for (int term = 0; term < 5; term++) begin
      value = int'($signed(exponent[term]));
      if (live[term] && term < 4) holds &= value >= 2 * ELEMENT_LOW && value <= 2 * ELEMENT_HIGH;
      if (live[term] && term == 4) holds &= value >= -126 && value <= 127;
      if (term >= element_count(FORMAT) && term < 4) holds &= !live[term];
    end
    return holds;
  endfunction

  function automatic logic terms_fact(fp_terms_t value);
    logic holds;
    holds = exponent_fact(value.live, value.exponent);
    for (int slot = 0; slot < 4; slot++) begin
      if (value.live[slot]) begin
        holds &= (value.sig_a[slot] >> FRACTION) == 11'd1;
        holds &= (value.sig_b[slot] >> FRACTION) == 11'd1;
      end
    end
    return holds;
  endfunction

  function automatic logic spread_fact(fp_spread_t value);
    logic holds;
    logic [21:0] scaled;
    int distance;
    holds = exponent_fact(value.live, value.exponent);
    for (int slot = 0; slot < 4; slot++) begin
      scaled = value.product[slot] >> (2 * FRACTION);
      if (value.live[slot]) holds &= scaled >= 22'd1 && scaled <= 22'd3;
    end
    for (int term = 0; term < 5; term++) begin
      distance = int'($signed(value.largest)) - int'($signed(value.exponent[term]));
      if (value.live[term]) begin
        holds &= distance >= 0;
        holds &= value.distance[term] == 7'((distance > REACH) ? REACH : distance);
      end
    end
    if (value.live != '0) begin
      holds &= value.distance[0] == '0 && value.live[0] || value.distance[1] == '0 && value.live[1] ||
          value.distance[2] == '0 && value.live[2] || value.distance[3] == '0 && value.live[3] ||
          value.distance[4] == '0 && value.live[4];
    end
    return holds;
  endfunction

  function automatic logic aligned_fact(fp_aligned_t value);
    logic holds;
    holds = 1'b1;
    for (int term = 0; term < 5; term++) begin
      holds &= value.term[term][96:94] == '0;
      holds &= value.live[term] || (value.term[term] == '0 && !value.cut[term]);
    end
    return holds;
  endfunction

  function automatic logic window_fact(fp_window_t value);
    return value.sum != {1'b1, 97'd0} && (value.live || value.sum == '0);
  endfunction

  // The s4 value gives a window sum under the window facts both ways
  function automatic logic partial_fact(fp_partial_t value);
    fp_window_t whole;
    whole = fp_choose(value);
    whole.sum = value.sum;
    return window_fact(whole) && window_fact(fp_choose(value));
  endfunction

  // The reference's value of the checked row at its group
  // An entry task decodes the row from the stage input. A cut task applies
  // one step of the reference to the free value of the group before. Both
  // are taken in step 1 and held.
  fp_terms_t     ref_terms;
  fp_spread_t    ref_spread;
  fp_window_t    ref_window;
  fp_magnitude_t ref_magnitude;
  fp_normal_t    ref_normal;
  logic [31:0]   ref_sum;
  logic [3:0][21:0] ref_product;

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      logic [10:0] op_a;
      logic [10:0] op_b;
      op_a = cut_terms.sig_a[slot];
      op_b = cut_terms.sig_b[slot];
      ref_product[slot] = fp_table[{op_a, op_b}];
      assume (fp_product_fact(op_a, op_b, ref_product[slot]));
    end
  end

  always_comb begin
    ref_terms = fp_terms(FORMAT, row_a, row_b, row_acc);
    ref_spread = fp_spread(cut_terms, ref_product);
    ref_window = fp_choose(cut_partial);
    ref_magnitude = fp_magnitude(cut_window);
    ref_normal = fp_normalize(cut_magnitude);
    ref_sum = fp_round(cut_normal);
  end

  fp_terms_t     hold_terms;
  fp_spread_t    hold_spread;
  fp_partial_t   hold_partial;
  fp_window_t    hold_window;
  fp_magnitude_t hold_magnitude;
  fp_normal_t    hold_normal;
  logic [31:0]   hold_sum;
  logic          hold_valid;
  logic          row_valid;

`ifdef TAD_FV_CUT
  assign row_valid = 1'b1;
`else
  assign row_valid = in_valid;
  always_comb if (check_in) assume (a == row_a && b == row_b && acc == row_acc);
`endif

  always @(posedge clk) begin
    if (check_in) begin
      hold_valid <= row_valid;
      hold_terms <= ref_terms;
      hold_spread <= ref_spread;
      hold_partial <= cut_partial;
      hold_window <= ref_window;
      hold_magnitude <= ref_magnitude;
      hold_normal <= ref_normal;
      hold_sum <= ref_sum;
    end
`ifdef TAD_FV_WRONG
    // Wrong expectation of one datapath bit, to show that a row reaches the check
    if (check_in) begin
      hold_terms.live[0] <= !ref_terms.live[0];
      hold_spread.live[0] <= !ref_spread.live[0];
      hold_partial.sum[0] <= !cut_partial.sum[0];
      hold_window.sum[0] <= !ref_window.sum[0];
      hold_magnitude.magnitude[0] <= !ref_magnitude.magnitude[0];
      hold_normal.mantissa[0] <= !ref_normal.mantissa[0];
      hold_sum[0] <= !ref_sum[0];
    end
`endif
  end

  // Lemmas
  // Each lemma holds the valid and float bits of its group, the bypass
  // classes (both infinities only for a row without NaN) and, for a row with
  // neither, the datapath registers. A dead term keeps only its live bit,
  // and a product exponent of a dead term must be the most negative value so
  // that it never wins E.
  function automatic logic finite(bypass_t bypass);
    return !bypass.nan && !bypass.pos_inf && !bypass.neg_inf;
  endfunction

  function automatic logic same_bypass(logic nan, logic pos_inf, logic neg_inf, bypass_t bypass);
    return nan == bypass.nan && (bypass.nan || (pos_inf == bypass.pos_inf && neg_inf == bypass.neg_inf));
  endfunction

  // s2: product exponents and operands
  function automatic logic check_terms(fp_terms_t value);
    logic holds;
    holds = u_mac.tad_mac_valid_s2 && u_mac.u_fp.tad_mac_fp_s2 &&
        u_mac.u_fp.tad_mac_fp_fmt_s2 == ONE_HOT &&
        same_bypass(u_mac.u_fp.tad_mac_fp_nan_s2, u_mac.u_fp.tad_mac_fp_pos_inf_s2,
                    u_mac.u_fp.tad_mac_fp_neg_inf_s2, value.bypass);
    if (finite(value.bypass)) begin
      for (int slot = 0; slot < 4; slot++) begin
        holds &= u_mac.u_fp.tad_mac_fp_prod_live_s2[slot] == value.live[slot];
        if (value.live[slot]) begin
          holds &= u_mac.u_fp.tad_mac_fp_prod_exp_s2[slot] == value.exponent[slot];
          holds &= u_mac.u_fp.tad_mac_fp_prod_sign_s2[slot] == value.negative[slot];
          holds &= u_mac.u_fp.tad_mac_fp_a_sig_s2[slot] == value.sig_a[slot];
          holds &= u_mac.u_fp.tad_mac_fp_b_sig_s2[slot] == value.sig_b[slot];
        end else begin
          holds &= u_mac.u_fp.tad_mac_fp_prod_exp_s2[slot] == EXP_NONE;
        end
      end
      holds &= u_mac.u_fp.tad_mac_fp_acc_live_s2 == value.live[4];
      if (value.live[4]) begin
        holds &= u_mac.u_fp.tad_mac_fp_acc_exp_s2 == value.exponent[4];
        holds &= u_mac.u_fp.tad_mac_fp_acc_sign_s2 == value.negative[4];
        holds &= u_mac.u_fp.tad_mac_fp_acc_frac_s2 == value.fraction;
      end else begin
        holds &= u_mac.u_fp.tad_mac_fp_acc_exp_s2 == EXP_NONE;
      end
    end
    return holds;
  endfunction

  // Candidate of the isolated term rule, as bits p0, p1 and c: the incoming
  // value in an FP8 row, otherwise the smallest exponent of the three with a
  // dead term lowest, ties going to c and then to p1
  function automatic logic [2:0] candidate(fp_spread_t value);
    int own[3];
    if (element_count(FORMAT) == 4) return 3'b100;
    own[0] = value.live[0] ? int'($signed(value.exponent[0])) : -512;
    own[1] = value.live[1] ? int'($signed(value.exponent[1])) : -512;
    own[2] = value.live[4] ? int'($signed(value.exponent[4])) : -512;
    if (own[0] < own[1] && own[0] < own[2]) return 3'b001;
    if (own[1] <= own[0] && own[1] < own[2]) return 3'b010;
    return 3'b100;
  endfunction

  function automatic int candidate_term(logic [2:0] pick);
    return pick[0] ? 0 : pick[1] ? 1 : 4;
  endfunction

  // s3: products, E, each term's shift and the candidate
  function automatic logic check_spread(fp_spread_t value);
    logic holds;
    int term;
    holds = u_mac.tad_mac_valid_s3 && u_mac.u_fp.tad_mac_fp_s3 &&
        u_mac.u_fp.tad_mac_fp_fmt_s3 == {4{ONE_HOT}} &&
        same_bypass(u_mac.u_fp.tad_mac_fp_nan_s3, u_mac.u_fp.tad_mac_fp_pos_inf_s3,
                    u_mac.u_fp.tad_mac_fp_neg_inf_s3, value.bypass);
    if (finite(value.bypass)) begin
      for (int slot = 0; slot < 4; slot++) begin
        holds &= u_mac.u_fp.tad_mac_fp_prod_live_s3[slot] == value.live[slot];
        if (value.live[slot]) begin
          holds &= u_mac.u_fp.tad_mac_fp_prod_s3[22*slot+:22] == value.product[slot];
          holds &= u_mac.u_fp.tad_mac_fp_prod_shift_s3[7*slot+:7] == value.distance[slot];
          holds &= u_mac.u_fp.tad_mac_fp_prod_sign_s3[slot] == value.negative[slot];
        end
      end
      holds &= u_mac.u_fp.tad_mac_fp_acc_live_s3 == value.live[4];
      if (value.live[4]) begin
        holds &= u_mac.u_fp.tad_mac_fp_acc_frac_s3 == value.fraction;
        holds &= u_mac.u_fp.tad_mac_fp_acc_shift_s3 == value.distance[4];
        holds &= u_mac.u_fp.tad_mac_fp_acc_sign_s3 == value.negative[4];
      end
      if (value.live != '0) holds &= u_mac.u_fp.tad_mac_fp_max_s3 == value.largest;
      holds &= u_mac.u_fp.tad_mac_fp_cand_s3 == candidate(value);
      term = candidate_term(candidate(value));
      if (value.live[term]) holds &= u_mac.u_fp.tad_mac_fp_cand_exp_s3 == value.exponent[term];
    end
    return holds;
  endfunction

  // Terms at the s4 compressor input, in the same cycle as the s3 lemma
  // A negative term enters as its one's complement and a dead term as zero
  // of its own sign, which the count of negative terms makes up.
  function automatic logic check_aligned(fp_aligned_t value);
    logic holds;
    logic [97:0] expected;
    holds = 1'b1;
    if (finite(value.bypass)) begin
      for (int term = 0; term < 5; term++) begin
        holds &= u_mac.u_fp.u_align.tad_mac_fp_aligned[term] == value.term[term];
        holds &= u_mac.u_fp.u_align.tad_mac_fp_cut[term] == value.cut[term];
        if (value.live[term]) begin
          expected = {1'b0, value.term[term]} ^ {98{value.negative[term]}};
          holds &= u_mac.u_fp.u_align.tad_mac_fp_negative[term] == value.negative[term];
          holds &= u_mac.u_fp.u_align.tad_mac_fp_addend[term] == expected;
        end else begin
          holds &= u_mac.u_fp.u_align.tad_mac_fp_addend[term] ==
              {98{u_mac.u_fp.u_align.tad_mac_fp_negative[term]}};
        end
      end
    end
    return holds;
  endfunction

  // Carry-save layers of s4, in the same cycle
  // Layers 0 and 1 add up to the reference's signed sum of the products they
  // have taken in (0 to 2, then 0 to 3) less one for each negative one among
  // them. Layer 2 adds the count of negative products and gives their sum P,
  // and layer 3 the window sum.
  localparam logic [4:0] LAYER_TERMS[4] = '{5'b00111, 5'b01111, 5'b01111, 5'b11111};

  function automatic logic check_layer(fp_aligned_t value, int layer);
    logic [195:0] pair;
    logic [97:0] total;
    case (layer)
      0: pair = u_mac.u_fp.u_align.tad_mac_fp_layer0;
      1: pair = u_mac.u_fp.u_align.tad_mac_fp_layer1;
      2: pair = u_mac.u_fp.u_align.tad_mac_fp_layer2;
      default: pair = u_mac.u_fp.u_align.tad_mac_fp_layer3;
    endcase
    total = pair[195:98] + pair[97:0];
    for (int term = 0; term < 5; term++) begin
      if (layer < 2 && LAYER_TERMS[layer][term]) begin
        total = total + 98'(u_mac.u_fp.u_align.tad_mac_fp_negative[term]);
      end
    end
    return !finite(value.bypass) || total == signed_sum(value, LAYER_TERMS[layer]);
  endfunction

  // The first two terms alone, which the task of layer 0 takes as a step
  function automatic logic check_head(fp_aligned_t value);
    logic [97:0] total;
    total = u_mac.u_fp.u_align.tad_mac_fp_addend[0] + u_mac.u_fp.u_align.tad_mac_fp_addend[1] +
        98'(u_mac.u_fp.u_align.tad_mac_fp_negative[0]) + 98'(u_mac.u_fp.u_align.tad_mac_fp_negative[1]);
    return !finite(value.bypass) || total == signed_sum(value, 5'b00011);
  endfunction

  // The zero test of P reads layer 2, whatever its words
  function automatic logic check_zero();
    logic [195:0] pair;
    pair = u_mac.u_fp.u_align.tad_mac_fp_layer2;
    return (u_mac.u_fp.u_align.tad_mac_fp_prod_nonzero_group == '0) ==
        (98'(pair[195:98] + pair[97:0]) == '0);
  endfunction

  // Candidate significand in the window, bottom bit at window bit 69
  function automatic logic [97:0] candidate_window(logic [25:0] significand);
    return 98'($signed(significand)) << (WINDOW_LOW - 23);
  endfunction

  // The isolated term rule in s4, with P taken from the reference
  function automatic logic check_lone(fp_aligned_t aligned, fp_partial_t value);
    logic holds;
    logic isolated;
    isolated = u_mac.u_fp.u_align.tad_mac_fp_lone_prod ||
        (u_mac.u_fp.u_align.tad_mac_fp_lone_acc && signed_sum(aligned, 5'b01111) == '0);
    holds = isolated == value.isolated;
    if (value.isolated) begin
      holds &= candidate_window(u_mac.u_fp.u_align.tad_mac_fp_cand_sig) == value.alone_sum;
      holds &= u_mac.u_fp.tad_mac_fp_cand_exp_s3 == value.alone_largest;
    end
    return !finite(value.bypass) || holds;
  endfunction

  // The s4 value copies these fields of the row and adds up its terms
  function automatic logic partial_row(fp_partial_t value, fp_aligned_t aligned, fp_spread_t spread);
    return value.bypass == spread.bypass && value.live == (spread.live != '0) &&
        value.largest == spread.largest && value.sum == signed_sum(aligned, 5'b11111);
  endfunction

  // Value that an s4 step task asserts its lemma for
  function automatic fp_aligned_t asserted(fp_aligned_t value);
`ifdef TAD_FV_WRONG
    value.term[0][0] = !value.term[0][0];
`endif
    return value;
  endfunction

  // A wrong exponent of the lone term only fails on a row that takes it
  function automatic fp_partial_t asserted_partial(fp_partial_t value);
`ifdef TAD_FV_WRONG
    value.alone_largest = value.alone_largest + 10'd1;
`endif
    return value;
  endfunction

  // The aligned terms copy these fields of the row in s3
  function automatic logic same_row(fp_aligned_t aligned, fp_spread_t spread);
    return aligned.bypass == spread.bypass && aligned.live == spread.live &&
        aligned.negative == spread.negative && aligned.largest == spread.largest;
  endfunction

  // Generate and propagate of each 8-bit group of the pair, below the top
  // group: the carry out of the group's add with no carry in, and whether
  // every bit of the group propagates
  function automatic logic check_groups(logic [97:0] part_sum, logic [97:0] part_carry,
                                        logic [11:0] group_gen, logic [11:0] group_prop);
    logic holds;
    holds = 1'b1;
    for (int group = 0; group < 12; group++) begin
      holds &= group_gen[group] == (9'(part_sum[8*group+:8]) + 9'(part_carry[8*group+:8]) >= 9'd256);
      holds &= group_prop[group] == &(part_sum[8*group+:8] ^ part_carry[8*group+:8]);
    end
    return holds;
  endfunction

  // s4: the carry-save pair adds up to the window sum, its group terms are
  // those of the pair, and the rule's flags and candidate give the isolated
  // term
  function automatic logic check_part(fp_partial_t value);
    logic holds;
    logic isolated;
    holds = u_mac.tad_mac_valid_s4 && u_mac.u_fp.u_align.tad_mac_fp_s4 &&
        same_bypass(u_mac.u_fp.u_align.tad_mac_fp_nan_s4, u_mac.u_fp.u_align.tad_mac_fp_pos_inf_s4,
                    u_mac.u_fp.u_align.tad_mac_fp_neg_inf_s4, value.bypass);
    if (finite(value.bypass)) begin
      holds &= 98'(u_mac.u_fp.u_align.tad_mac_fp_part_sum_s4 +
                   u_mac.u_fp.u_align.tad_mac_fp_part_carry_s4) == value.sum;
      holds &= check_groups(u_mac.u_fp.u_align.tad_mac_fp_part_sum_s4,
                            u_mac.u_fp.u_align.tad_mac_fp_part_carry_s4,
                            u_mac.u_fp.u_align.tad_mac_fp_group_gen_s4,
                            u_mac.u_fp.u_align.tad_mac_fp_group_prop_s4);
      if (value.live) holds &= u_mac.u_fp.u_align.tad_mac_fp_max_s4 == value.largest;
      isolated = u_mac.u_fp.u_align.tad_mac_fp_lone_prod_s4 ||
          (u_mac.u_fp.u_align.tad_mac_fp_lone_acc_s4 && u_mac.u_fp.u_align.tad_mac_fp_prod_nonzero_s4 == '0);
      holds &= isolated == value.isolated;
      if (value.isolated) begin
        holds &= candidate_window(u_mac.u_fp.u_align.tad_mac_fp_cand_sig_s4) == value.alone_sum;
        holds &= u_mac.u_fp.u_align.tad_mac_fp_cand_exp_s4 == value.alone_largest;
      end
    end
    return holds;
  endfunction

  // s5: the window sum or the isolated term
  function automatic logic check_sum(fp_window_t value);
    logic holds;
    holds = u_mac.tad_mac_valid_s5 && u_mac.u_fp.u_align.tad_mac_fp_q_s5 &&
        same_bypass(u_mac.u_fp.u_align.tad_mac_fp_nan_q_s5,
                    u_mac.u_fp.u_align.tad_mac_fp_pos_inf_q_s5,
                    u_mac.u_fp.u_align.tad_mac_fp_neg_inf_q_s5, value.bypass);
    if (finite(value.bypass)) begin
      holds &= u_mac.u_fp.u_align.tad_mac_fp_sum_q_s5 == value.sum;
      if (value.live) holds &= u_mac.u_fp.u_align.tad_mac_fp_max_q_s5 == value.largest;
    end
    return holds;
  endfunction

  // s6: the sum below its sign bit, the sign and the leading zeros
  // The leading zeros are counted over the sign bits of the sum, which for a
  // negative power of two is one more than the magnitude's count.
  function automatic logic check_magnitude(fp_magnitude_t value);
    logic holds;
    logic pow2;
    pow2 = value.negative && power_of_two(value.magnitude);
    holds = u_mac.tad_mac_valid_s6 && u_mac.u_fp.u_round.tad_mac_fp_s6 &&
        same_bypass(u_mac.u_fp.u_round.tad_mac_fp_nan_s6, u_mac.u_fp.u_round.tad_mac_fp_pos_inf_s6,
                    u_mac.u_fp.u_round.tad_mac_fp_neg_inf_s6, value.bypass);
    if (finite(value.bypass)) begin
      holds &= u_mac.u_fp.u_round.tad_mac_fp_sign_s6 == value.negative;
      holds &= u_mac.u_fp.u_round.tad_mac_fp_zero_s6 == (value.magnitude == '0);
      holds &= u_mac.u_fp.u_round.tad_mac_fp_low_s6 ==
          (value.negative ? 97'(-value.magnitude) : value.magnitude);
      holds &= u_mac.u_fp.u_round.tad_mac_fp_lzc_s6 == 7'(leading_zeros(value.magnitude) + int'(pow2));
      if (value.magnitude != '0) holds &= u_mac.u_fp.u_round.tad_mac_fp_max_s6 == value.largest;
    end
    return holds;
  endfunction

  // s7: the fraction bits and step of the rounding, which s8 adds, the
  // all-ones bytes of those bits, and the rounded exponent field with its
  // range checks
  function automatic logic check_normal(fp_normal_t value);
    logic holds;
    logic [24:0] rounded;
    logic [22:0] top;
    int field;
    rounded = 25'(value.mantissa) + 25'(value.guard & (value.sticky | value.mantissa[0]));
    field = int'($signed(value.exponent)) + 127 + int'(rounded[24]);
    top = u_mac.u_fp.u_round.tad_mac_fp_top_s7;
    holds = u_mac.tad_mac_valid_s7 && u_mac.u_fp.u_round.tad_mac_fp_mode_s7 &&
        same_bypass(u_mac.u_fp.u_round.tad_mac_fp_nan_s7, u_mac.u_fp.u_round.tad_mac_fp_pos_inf_s7,
                    u_mac.u_fp.u_round.tad_mac_fp_neg_inf_s7, value.bypass);
    if (finite(value.bypass)) begin
      holds &= u_mac.u_fp.u_round.tad_mac_fp_sign_s7 == value.negative;
      holds &= u_mac.u_fp.u_round.tad_mac_fp_zero_s7 == value.zero;
      if (!value.zero) begin
        holds &= 23'(top + 23'(u_mac.u_fp.u_round.tad_mac_fp_up_s7)) == rounded[22:0];
        holds &= u_mac.u_fp.u_round.tad_mac_fp_ones_s7 == {&top[15:8], &top[7:0]};
        holds &= u_mac.u_fp.u_round.tad_mac_fp_field_s7 == 8'(field);
        holds &= u_mac.u_fp.u_round.tad_mac_fp_over_s7 == (field >= 255);
        holds &= u_mac.u_fp.u_round.tad_mac_fp_under_s7 == (field <= 0);
      end
    end
    return holds;
  endfunction

  // Premise of a cut task: the free value of the group before, under its
  // facts, held by the RTL registers of that group
  fp_aligned_t spread_aligned;
  fp_partial_t spread_partial;

  assign spread_aligned = fp_align(FORMAT, cut_spread);
  assign spread_partial = fp_partial(FORMAT, cut_spread);

`ifdef TAD_FV_CUT
  always_comb begin
    if (check_in) begin
      case (LEMMA)
        3: assume (terms_fact(cut_terms) && check_terms(cut_terms));
`ifdef TAD_FV_ALIGN
        4: assume (spread_fact(cut_spread) && check_spread(cut_spread));
`elsif TAD_FV_HEAD
        4: assume (aligned_fact(cut_aligned) && check_aligned(cut_aligned));
`elsif TAD_FV_LAYER
        4: begin
          assume (aligned_fact(cut_aligned) && check_aligned(cut_aligned) && check_head(cut_aligned));
          for (int layer = 0; layer < `TAD_FV_LAYER; layer++) assume (check_layer(cut_aligned, layer));
        end
`elsif TAD_FV_ZERO
        4: ;
`elsif TAD_FV_LONE
        4: begin
          assume (spread_fact(cut_spread) && check_spread(cut_spread));
          assume (check_aligned(spread_aligned));
        end
`else
        4: begin
          assume (spread_fact(cut_spread) && check_spread(cut_spread));
          assume (same_row(cut_aligned, cut_spread) && aligned_fact(cut_aligned));
          assume (check_layer(cut_aligned, 2) && check_layer(cut_aligned, 3) && check_zero());
          assume (check_lone(cut_aligned, cut_partial) && partial_fact(cut_partial) &&
                  partial_row(cut_partial, cut_aligned, cut_spread));
        end
`endif
        5: assume (partial_fact(cut_partial) && check_part(cut_partial));
        6: assume (window_fact(cut_window) && check_sum(cut_window));
        7: assume (check_magnitude(cut_magnitude));
        8: assume (check_normal(cut_normal));
        default: ;
      endcase
    end
  end
`endif

  // Check one cycle after the premise, or at the group for an entry task
  always_comb begin
    if (check_out && (check_in ? row_valid : hold_valid)) begin
      case (LEMMA)
        2: begin
          assert (check_terms(hold_terms));
          assert (terms_fact(hold_terms));
        end
        3: begin
          assert (check_spread(hold_spread));
          assert (spread_fact(hold_spread));
        end
`ifdef TAD_FV_ALIGN
        4: begin
          assert (check_aligned(asserted(spread_aligned)));
          assert (aligned_fact(spread_aligned));
        end
`elsif TAD_FV_HEAD
        4: assert (check_head(asserted(cut_aligned)));
`elsif TAD_FV_LAYER
        4: assert (check_layer(asserted(cut_aligned), `TAD_FV_LAYER));
`elsif TAD_FV_ZERO
        4: assert (check_zero() != `TAD_FV_WRONG_BIT);
`elsif TAD_FV_LONE
        4: begin
          assert (check_lone(spread_aligned, asserted_partial(spread_partial)));
          assert (partial_fact(spread_partial));
          assert (partial_row(spread_partial, spread_aligned, cut_spread));
        end
`else
        4: assert (check_part(hold_partial));
`endif
        5: assert (check_sum(hold_window));
        6: assert (check_magnitude(hold_magnitude));
        7: assert (check_normal(hold_normal));
        8: begin
          assert (out_valid);
          assert (sum == hold_sum);
          assert (flags == fp_flags(hold_sum));
          assert (sum[30:23] != 8'd0 || sum[22:0] == 23'd0);
        end
        default: ;
      endcase
    end
  end

endmodule
