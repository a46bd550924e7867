// Stage lemmas: each register group of one row against the reference

`include "tad_fv_task.vh"

module tad_mac_lemma_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] acc,
    input logic [ 2:0] int_acc_flags,
    input logic [31:0] row_a,
    input logic [31:0] row_b,
    input logic [31:0] row_acc,
    input logic [159:0] row_int_prod
);

  import tad_mac_fv_pkg::*;

  `include "tad_defs.vh"

  localparam logic [3:0] FORMAT = `TAD_FV_FMT;
  localparam logic ASIGNED = `TAD_FV_ASIGNED;
  localparam logic BSIGNED = `TAD_FV_BSIGNED;
  localparam int LEMMA = `TAD_FV_LEMMA;
  localparam logic FLOAT = FORMAT != TAD_FMT_INT4 && FORMAT != TAD_FMT_INT8;
  localparam logic INT4 = FORMAT == TAD_FMT_INT4;

  // Group whose lemma the task proves, and the step of the check
  // A cut task starts with the row already in the group before, under that
  // group's lemma, and checks one cycle later. An entry task takes the row at
  // the stage input in step 1.
`ifdef TAD_FV_TREE
  localparam int CHECK_STEP = 0;
`elsif TAD_FV_TERMS
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_CUT
  localparam int CHECK_STEP = 2;
`else
  localparam int CHECK_STEP = 1 + LEMMA;
`endif

  // Free multiplier tables, shared with the reference as in the stage proofs
  // A cut task starts past the multipliers, so its reference takes free
  // products with none of the facts, which only widens what it covers.
  // An integer task takes exact significand products, which only its float
  // path reads, to keep the table of 4M entries out of its model.
  logic [ 9:0] int_table [1 << 10];
`ifndef TAD_FV_FP_EXACT
  logic [21:0] fp_table  [1 << 22];
`endif

  // Column register and check, as the array builds them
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
      .tad_res_chk_int4    (INT4),
      .tad_res_chk_signed  (ASIGNED),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  logic [2:0] acc_flags;

  always_comb begin
    acc_flags = int_acc_flags;
    if (FLOAT) begin
      acc_flags = '0;
      acc_flags[TAD_FLAG_ZERO] = acc[30:23] == 8'd0;
      acc_flags[TAD_FLAG_INF] = acc[30:23] == 8'hff && acc[22:0] == 23'd0;
      acc_flags[TAD_FLAG_NAN] = acc[30:23] == 8'hff && acc[22:0] != 23'd0;
    end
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
      .tad_cmd_cfg_asigned  (ASIGNED),
      .tad_cmd_cfg_bsigned  (BSIGNED),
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

  // Checked row
  // The reference sees the row in step 1 only and feeds zero otherwise, so
  // that its copies in the other steps fold away. Its values are held from
  // step 2 on.
  logic        check_in;
  logic [31:0] ref_a;
  logic [31:0] ref_b;
  logic [31:0] ref_acc;

  assign check_in = step == 4'd1;
  assign ref_a = check_in ? row_a : '0;
  assign ref_b = check_in ? row_b : '0;
  assign ref_acc = check_in ? row_acc : '0;

`ifndef TAD_FV_CUT
  always_comb if (check_in) assume (a == row_a && b == row_b && acc == row_acc);
`endif

  logic [159:0] ref_int_prod;
  logic [ 87:0] ref_fp_prod;
  logic [ 79:0] ref_int_op_a;
  logic [ 79:0] ref_int_op_b;
  logic [ 43:0] ref_fp_op_a;
  logic [ 43:0] ref_fp_op_b;
  logic [ 34:0] ref_int_wide;
  logic [ 31:0] ref_sum;
  logic [  2:0] ref_flags;

  tad_mac_ref u_ref (
      .tad_mac_ref_fmt     (FORMAT),
      .tad_mac_ref_asigned (ASIGNED),
      .tad_mac_ref_bsigned (BSIGNED),
      .tad_mac_ref_a       (ref_a),
      .tad_mac_ref_b       (ref_b),
      .tad_mac_ref_acc     (ref_acc),
      .tad_mac_ref_int_prod(ref_int_prod),
      .tad_mac_ref_fp_prod (ref_fp_prod),
      .tad_mac_ref_int_op_a(ref_int_op_a),
      .tad_mac_ref_int_op_b(ref_int_op_b),
      .tad_mac_ref_fp_op_a (ref_fp_op_a),
      .tad_mac_ref_fp_op_b (ref_fp_op_b),
      .tad_mac_ref_fp_live (),
      .tad_mac_ref_special (),
      .tad_mac_ref_inf_nan (),
      .tad_mac_ref_tiny    (),
      .tad_mac_ref_inf_zero(),
      .tad_mac_ref_term_cut(),
      .tad_mac_ref_isolated(),
      .tad_mac_ref_int_wide(ref_int_wide),
      .tad_mac_ref_sum     (ref_sum),
      .tad_mac_ref_flags   (ref_flags)
  );

  // Reference products
  always_comb begin
    for (int index = 0; index < 16; index++) begin
      logic [4:0] op_a;
      logic [4:0] op_b;
      op_a = ref_int_op_a[5*index+:5];
      op_b = ref_int_op_b[5*index+:5];
`ifdef TAD_FV_CUT
      ref_int_prod[10*index+:10] = row_int_prod[10*index+:10];
`else
      ref_int_prod[10*index+:10] = int_table[{op_a, op_b}];
      assume (int_product_fact(op_a, op_b, ref_int_prod[10*index+:10]));
`endif
    end
    for (int slot = 0; slot < 4; slot++) begin
      logic [10:0] op_a;
      logic [10:0] op_b;
      op_a = ref_fp_op_a[11*slot+:11];
      op_b = ref_fp_op_b[11*slot+:11];
`ifdef TAD_FV_FP_EXACT
      ref_fp_prod[22*slot+:22] = 22'(op_a) * 22'(op_b);
`else
      ref_fp_prod[22*slot+:22] = fp_table[{op_a, op_b}];
      assume (fp_product_fact(op_a, op_b, ref_fp_prod[22*slot+:22]));
`endif
    end
  end

  // Reference values of the row, in step 1 and held after it
  logic         row_valid;
  logic         row_zero;
  logic [159:0] hold_int_prod;
  logic [ 34:0] hold_int_wide;
  logic [ 31:0] hold_sum;
  logic [  2:0] hold_flags;
  logic         hold_valid;
  logic [159:0] want_int_prod;
  logic [ 34:0] want_int_wide;
  logic [ 31:0] want_acc;
  logic [ 31:0] want_sum;
  logic [  2:0] want_flags;
  logic         want_valid;
  logic [ 31:0] hold_acc;

`ifdef TAD_FV_CUT
  assign row_valid = 1'b1;
`else
  assign row_valid = in_valid;
`endif

  always @(posedge clk) begin
    if (check_in) begin
      hold_valid <= row_valid;
      hold_int_prod <= ref_int_prod;
      hold_int_wide <= ref_int_wide;
      hold_acc <= row_acc;
      hold_sum <= ref_sum;
      hold_flags <= ref_flags;
    end
  end

  assign want_valid = check_in ? row_valid : hold_valid;
  assign want_int_prod = check_in ? ref_int_prod : hold_int_prod;
  assign want_int_wide = check_in ? ref_int_wide : hold_int_wide;
  assign want_acc = check_in ? ref_acc : hold_acc;
  assign want_sum = check_in ? ref_sum : hold_sum;
  assign want_flags = check_in ? ref_flags : hold_flags;
  assign row_zero = want_flags[TAD_FLAG_ZERO];

  // Integer lemmas
  // s2: the sixteen sub-products in the reference's operand order (low x low,
  // low x high, high x low, high x high per byte), the incoming word and the
  // row controls. s3: the carry-save pair adds to the reference's untruncated
  // sum. s4: the untruncated sum.
  logic lemma_int_s2;
  logic lemma_int_s3;
  logic lemma_int_s4;

  always_comb begin
    lemma_int_s2 = u_mac.tad_mac_valid_s2 && u_mac.tad_mac_int_s2 &&
        u_mac.tad_mac_int4_s2 == {4{INT4}} && u_mac.tad_mac_zero_s2 == row_zero &&
        u_mac.tad_mac_acc_s2 == want_acc;
    for (int slot = 0; slot < 4; slot++) begin
      lemma_int_s2 &= u_mac.tad_mac_ll_s2[slot] == want_int_prod[10*(4*slot+0)+:10];
      lemma_int_s2 &= u_mac.tad_mac_lh_s2[slot] == want_int_prod[10*(4*slot+1)+:10];
      lemma_int_s2 &= u_mac.tad_mac_hl_s2[slot] == want_int_prod[10*(4*slot+2)+:10];
      lemma_int_s2 &= u_mac.tad_mac_hh_s2[slot] == want_int_prod[10*(4*slot+3)+:10];
    end
    lemma_int_s3 = u_mac.tad_mac_valid_s3 && u_mac.tad_mac_int_s3 &&
        u_mac.tad_mac_zero_s3 == row_zero &&
        35'(u_mac.tad_mac_dot_sum_s3 + u_mac.tad_mac_dot_carry_s3) == want_int_wide;
    lemma_int_s4 = u_mac.tad_mac_valid_s4 && u_mac.tad_mac_int_s4 &&
        u_mac.tad_mac_zero_s4 == row_zero && u_mac.tad_mac_sum_s4 == want_int_wide;
  end

  // Compressor tree
  // Level 0 is the seventeen weighted terms. A tree task cuts the level below
  // its own, so the level before is free, and checks that the sum of the
  // level's words at the sum width is the sum of the words before. That holds
  // for any words, so the s3 task can take it in every step.
  // The terms are also added in the reference's order (per byte the high
  // product, both middle ones, the low one, and the incoming word last), which
  // the terms task needs to converge. Level 1 converges only on the sum in
  // index order, so tree task 0 shows that both orders agree.
  logic [34:0] tree_sum[7];
  logic [34:0] terms_sum;

  always_comb begin
    tree_sum = '{default: '0};
    terms_sum = '0;
    for (int slot = 0; slot < 4; slot++) begin
      terms_sum += u_mac.tad_mac_term[4*slot+3];
      terms_sum += 35'(u_mac.tad_mac_term[4*slot+1] + u_mac.tad_mac_term[4*slot+2]);
      terms_sum += u_mac.tad_mac_term[4*slot];
    end
    terms_sum = u_mac.tad_mac_term[16] + terms_sum;
    for (int index = 0; index < 17; index++) tree_sum[0] += u_mac.tad_mac_term[index];
    for (int index = 0; index < 12; index++) tree_sum[1] += u_mac.tad_mac_level1[index];
    for (int index = 0; index < 8; index++) tree_sum[2] += u_mac.tad_mac_level2[index];
    for (int index = 0; index < 6; index++) tree_sum[3] += u_mac.tad_mac_level3[index];
    for (int index = 0; index < 4; index++) tree_sum[4] += u_mac.tad_mac_level4[index];
    for (int index = 0; index < 3; index++) tree_sum[5] += u_mac.tad_mac_level5[index];
    for (int index = 0; index < 2; index++) tree_sum[6] += u_mac.tad_mac_level6[index];
  end

  // The weighted terms of a row in s2 add up to the reference's untruncated
  // sum. The terms task proves it on the s2 lemma, and the s3 task takes it.
  logic lemma_int_terms;

  assign lemma_int_terms = terms_sum == want_int_wide;

`ifdef TAD_FV_TREE
  if (`TAD_FV_TREE == 0) begin : g_order
    always_comb if (step == 4'(CHECK_STEP)) assert (terms_sum == tree_sum[0]);
  end else begin : g_level
    always_comb if (step == 4'(CHECK_STEP)) assert (tree_sum[`TAD_FV_TREE] == tree_sum[`TAD_FV_TREE-1]);
  end
`endif

`ifndef TAD_FV_TREE
`ifndef TAD_FV_TERMS
  always_comb begin
    if (LEMMA == 3) begin
      for (int level = 1; level < 7; level++) assume (tree_sum[level] == tree_sum[level-1]);
      assume (terms_sum == tree_sum[0]);
      if (check_in) assume (lemma_int_terms);
    end
  end
`endif
`endif

  // Premise of a cut task, or the lemma an entry task takes at its step
`ifdef TAD_FV_CUT
  always_comb begin
    if (check_in) begin
      case (LEMMA)
        3: assume (lemma_int_s2);
        4: assume (lemma_int_s3);
        default: ;
      endcase
    end
  end
`else
  always_comb begin
    if (!FLOAT && LEMMA == TAD_L && step == 4'd5 && want_valid) assume (lemma_int_s4);
  end
`endif

  // Check
  logic check_out;
  assign check_out = step == 4'(CHECK_STEP);

  always_comb begin
    if (check_out) begin
      if (LEMMA == TAD_L) begin
        assert (out_valid == want_valid);
        if (want_valid) begin
          assert (sum == want_sum);
          assert (flags == want_flags);
        end
      end else if (want_valid) begin
        case (LEMMA)
          2: assert (lemma_int_s2);
`ifdef TAD_FV_TERMS
          3: assert (lemma_int_terms);
`else
          3: assert (lemma_int_s3);
`endif
          4: assert (lemma_int_s4);
          default: ;
        endcase
      end
    end
  end

endmodule
