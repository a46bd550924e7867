// Stage against the reference, one format and one row class per task

`include "tad_fv_task.vh"

module tad_mac_stage_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] acc,
    input logic [ 2:0] int_acc_flags
);

  import tad_mac_fv_pkg::*;

  `include "tad_defs.vh"

`ifndef TAD_FV_ASIGNED
  `define TAD_FV_ASIGNED 0
  `define TAD_FV_BSIGNED 0
`endif
`ifndef TAD_FV_ROWS
  `define TAD_FV_ROWS 2
`endif

  localparam logic [3:0] FORMAT = `TAD_FV_FMT;
  localparam logic ASIGNED = `TAD_FV_ASIGNED;
  localparam logic BSIGNED = `TAD_FV_BSIGNED;
  localparam int ROWS = `TAD_FV_ROWS;
  localparam logic FLOAT = FORMAT != TAD_FMT_INT4 && FORMAT != TAD_FMT_INT8;

  // Free multiplier tables
  // The stubs of tad_mac_imul and tad_mac_fp_mul and the reference read the same table, indexed
  // by the operands, so a product is any function of its operands that keeps the facts proved in
  // tad_mac_mul.sby, and the exact product is one such function. A match for every table
  // therefore also holds with the multipliers in place, which tad_mac_mul.sby proves exact.
  logic [ 9:0] int_table         [1 << 10];
  logic [21:0] fp_table          [1 << 22];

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
      .tad_res_chk_int4    (FORMAT == TAD_FMT_INT4),
      .tad_res_chk_signed  (ASIGNED),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  // Flags of the incoming word, decoded from its exponent field as a stage output carries them.
  // An integer row takes any flags.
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

  // Checked row
  // Registers start free and rst_n stays high. The row entering in step 1 is checked when it
  // leaves in step 1 + TAD_L, so a pass holds for every state the stage can hold when a row
  // enters and for any rows around it.
  logic [3:0] step = 4'd0;

  always @(posedge clk) if (step != 4'd15) step <= step + 4'd1;

  always_comb assume (rst_n);

  // The .sby depth and skip must follow TAD_L
  if (TAD_L + 2 != `TAD_FV_DEPTH) begin : g_depth
    $error("proof depth %0d does not match the stage latency %0d", `TAD_FV_DEPTH, TAD_L);
  end

  // Reference of the checked row; other steps feed it zero so that it folds away
  logic        check_in;
  logic [31:0] ref_a;
  logic [31:0] ref_b;
  logic [31:0] ref_acc;

  assign check_in = step == 4'd1;
  assign ref_a = check_in ? a : '0;
  assign ref_b = check_in ? b : '0;
  assign ref_acc = check_in ? acc : '0;

  logic [159:0] ref_int_prod;
  logic [ 87:0] ref_fp_prod;
  logic [ 79:0] ref_int_op_a;
  logic [ 79:0] ref_int_op_b;
  logic [ 43:0] ref_fp_op_a;
  logic [ 43:0] ref_fp_op_b;
  logic [  3:0] ref_fp_live;
  logic         ref_special;
  logic         ref_inf_nan;
  logic         ref_tiny;
  logic         ref_inf_zero;
  logic         ref_isolated;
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
      .tad_mac_ref_fp_live (ref_fp_live),
      .tad_mac_ref_special (ref_special),
      .tad_mac_ref_inf_nan (ref_inf_nan),
      .tad_mac_ref_tiny    (ref_tiny),
      .tad_mac_ref_inf_zero(ref_inf_zero),
      .tad_mac_ref_term_cut(),
      .tad_mac_ref_isolated(ref_isolated),
      .tad_mac_ref_int_wide(),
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
`ifdef TAD_FV_EXACT
      ref_int_prod[10*index+:10] = 10'($signed(op_a) * $signed(op_b));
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
`ifdef TAD_FV_EXACT
      ref_fp_prod[22*slot+:22] = 22'(op_a) * 22'(op_b);
`else
      ref_fp_prod[22*slot+:22] = fp_table[{op_a, op_b}];
      assume (fp_product_fact(op_a, op_b, ref_fp_prod[22*slot+:22]));
`endif
    end
  end

  // Row class of the task
  // 0: no zero, infinity or NaN among the inputs. 1: a zero (for a float row, and no infinity or
  // NaN). 3: an infinity or NaN. 2: any row.
  always_comb begin
    if (check_in && in_valid) begin
      case (ROWS)
        0: assume (!ref_special);
        1: assume (ref_special && !ref_inf_nan);
        3: assume (ref_inf_nan);
        default: ;
      endcase
    end
  end

  // Corner cases of the requirements, on the checked row
  logic corner_low_products;
  logic corner_acc_denormal;
  logic corner_tiny_negative;
  logic corner_inf_zero;
  logic corner_isolated;

  always_comb begin
    corner_low_products = FORMAT == TAD_FMT_BF16 && acc[30:0] == 31'd0 &&
        a[14:7] != 8'd0 && b[14:7] != 8'd0 && a[30:23] != 8'd0 && b[30:23] != 8'd0 &&
        int'(a[14:7]) + int'(b[14:7]) - 254 < -127 && int'(a[30:23]) + int'(b[30:23]) - 254 < -127;
    corner_acc_denormal = FLOAT && acc[30:23] == 8'd0 && acc[22:0] != 23'd0;
    corner_tiny_negative = ref_tiny && ref_sum[31];
    corner_inf_zero = ref_inf_zero && ref_fp_live != 4'd0;
    corner_isolated = ref_isolated;
  end

  // Expected output
  logic        expect_valid;
  logic [31:0] expect_sum;
  logic [ 2:0] expect_flags;
  logic [ 4:0] expect_corner;
  logic        check_out;

  always @(posedge clk) begin
    if (check_in) begin
      expect_valid <= in_valid;
      expect_sum <= ref_sum;
      expect_flags <= ref_flags;
      expect_corner <= {
        corner_isolated, corner_inf_zero, corner_tiny_negative, corner_acc_denormal,
        corner_low_products
      };
    end
  end

  assign check_out = step == 4'(1 + TAD_L);

  always @(*) begin
    if (check_out) begin
      assert (out_valid == expect_valid);
      if (expect_valid) begin
        assert (sum == expect_sum);
        assert (flags == expect_flags);
      end

      // No denormal output
      if (expect_valid && FLOAT) assert (sum[30:23] != 8'd0 || sum[22:0] == 23'd0);

      // Corner cases of the requirements, each as its own check
      if (expect_valid && expect_corner[0]) assert (sum == expect_sum);
      if (expect_valid && expect_corner[1]) assert (sum == expect_sum);
      if (expect_valid && expect_corner[2]) assert (sum == expect_sum);
      if (expect_valid && expect_corner[3]) assert (sum == expect_sum);
      if (expect_valid && expect_corner[4]) assert (sum == expect_sum);
    end
  end

`ifdef TAD_FV_COVER
  // Only BF16 reaches below 2^-127 and so a tiny sum, and E4M3 has no infinity
  always @(*) begin
    if (check_out && expect_valid) begin
      if (FORMAT == TAD_FMT_BF16) begin
        cover (expect_corner[0]);
        cover (expect_corner[2] && expect_sum == 32'h8080_0000);
        cover (expect_corner[2] && expect_sum == 32'h8000_0000);
      end
      cover (expect_corner[1]);
      if (FORMAT != TAD_FMT_E4M3) cover (expect_corner[3]);
      cover (expect_corner[4] && expect_sum[30:23] != 8'd0);
    end
  end
`endif

endmodule
