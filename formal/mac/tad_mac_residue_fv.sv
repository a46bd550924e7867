// Alarms of a fault-free stage, and the residue alarm on a wrong incoming word

`include "tad_fv_task.vh"

module tad_mac_residue_fv (
    input logic        clk,
    input logic        rst_n,
    input logic        asigned,
    input logic        bsigned,
    input logic        in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] acc,
    input logic [ 2:0] int_acc_flags,
    input logic        acc_flip,
    input logic [ 4:0] acc_flip_bit,
    input logic        fmt_pick
);

  import tad_mac_fv_pkg::*;
  import tad_res_fv_pkg::*;

  `include "tad_defs.vh"

  // Free multiplier tables, read by the multiplier stubs
  logic [ 9:0] int_table[1 << 10];
  logic [21:0] fp_table [1 << 22];

  // Row format, free per row between the two formats of a float task
  logic [ 3:0] afmt;

`ifdef TAD_FV_INT4
  assign afmt = TAD_FMT_INT4;
`elsif TAD_FV_FP8
  assign afmt = fmt_pick ? TAD_FMT_E5M2 : TAD_FMT_E4M3;
`elsif TAD_FV_FP16
  assign afmt = fmt_pick ? TAD_FMT_FP16 : TAD_FMT_BF16;
`else
  assign afmt = TAD_FMT_INT8;
`endif

  // Column register and check, as the array builds them
  logic [31:0] col_a_s1;
  logic [ 1:0] col_a_res_s1;
  logic        col_asigned_s1;
  logic        col_a_bad_s1;
  logic [15:0] col_a_elem_res_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      col_a_s1 <= a;
      col_a_res_s1 <= residue(a);
      col_asigned_s1 <= asigned;
    end
  end

  tad_res_chk u_col_chk (
      .tad_res_chk_word    (col_a_s1),
      .tad_res_chk_res     (col_a_res_s1),
      .tad_res_chk_int4    (afmt == TAD_FMT_INT4),
      .tad_res_chk_signed  (col_asigned_s1),
      .tad_res_chk_mismatch(col_a_bad_s1),
      .tad_res_chk_elem_res(col_a_elem_res_s1)
  );

  // Carried residues are right. Only the acc_word tasks flip a bit of the incoming word behind
  // its residue.
  logic [31:0] acc_seen;
  logic        flip_row;

`ifdef TAD_FV_ACC_WORD
  assign flip_row = in_valid & acc_flip;
  assign acc_seen = acc_flip ? acc ^ (32'd1 << acc_flip_bit) : acc;
`else
  assign flip_row = 1'b0;
  assign acc_seen = acc;
`endif

  // Flags of the incoming word, decoded from its exponent field as a stage output carries them.
  // An integer row takes any flags.
  logic [2:0] acc_flags;

  always_comb begin
    acc_flags = int_acc_flags;
    if (afmt != TAD_FMT_INT4 && afmt != TAD_FMT_INT8) begin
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
      .tad_cmd_cfg_afmt     (afmt),
      .tad_cmd_cfg_asigned  (asigned),
      .tad_cmd_cfg_bsigned  (bsigned),
      .tad_mac_in_valid     (in_valid),
      .tad_mac_a_s1         (col_a_s1),
      .tad_mac_a_elem_res_s1(col_a_elem_res_s1),
      .tad_mac_a_bad_s1     (col_a_bad_s1),
      .tad_mac_a_par_s1     (^col_a_s1),
      .tad_mac_b            (b),
      .tad_mac_b_res        (residue(b)),
      .tad_mac_acc          (acc_seen),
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
  logic       expect_alarm;

  always @(posedge clk) if (step != 4'd15) step <= step + 4'd1;

  always_comb assume (rst_n);

  // The .sby depth and skip must follow TAD_L
  // A sum task checks the reference in the step the row enters, and a
  // predict task the prediction one step later.
`ifdef TAD_FV_SUM
  localparam int CHECK_STEP = 1;
`elsif TAD_FV_PREDICT
  localparam int CHECK_STEP = 2;
`else
  localparam int CHECK_STEP = 1 + TAD_L;
`endif

  if (CHECK_STEP + 1 != `TAD_FV_DEPTH) begin : g_depth
    $error("proof depth %0d does not match the check step %0d", `TAD_FV_DEPTH, CHECK_STEP);
  end

  always @(posedge clk) if (step == 4'd1) expect_alarm <= flip_row;

  // Sum of an integer row, assumed right
  // An integer task takes the s4 lemma of tad_mac_int.sby for the checked row
  // (its untruncated sum in s4 is the reference's), so only the residue logic
  // is left to prove. The lemma is proved there for each signedness pair, and
  // the row here takes any pair.
  logic         int_row;
  logic [ 31:0] ref_a;
  logic [ 31:0] ref_b;
  logic [ 31:0] ref_acc;
  logic [ 79:0] ref_int_op_a;
  logic [ 79:0] ref_int_op_b;
  logic [159:0] ref_int_prod;
  logic [ 34:0] ref_int_wide;
  logic [ 34:0] hold_int_wide;
  logic         hold_int_valid;

  assign int_row = afmt == TAD_FMT_INT4 || afmt == TAD_FMT_INT8;
  assign ref_a = step == 4'd1 ? a : '0;
  assign ref_b = step == 4'd1 ? b : '0;
  assign ref_acc = step == 4'd1 ? acc_seen : '0;

  tad_mac_ref u_ref (
      .tad_mac_ref_fmt     (afmt),
      .tad_mac_ref_asigned (asigned),
      .tad_mac_ref_bsigned (bsigned),
      .tad_mac_ref_a       (ref_a),
      .tad_mac_ref_b       (ref_b),
      .tad_mac_ref_acc     (ref_acc),
      .tad_mac_ref_int_prod(ref_int_prod),
      .tad_mac_ref_fp_prod ('0),
      .tad_mac_ref_int_op_a(ref_int_op_a),
      .tad_mac_ref_int_op_b(ref_int_op_b),
      .tad_mac_ref_fp_op_a (),
      .tad_mac_ref_fp_op_b (),
      .tad_mac_ref_fp_live (),
      .tad_mac_ref_special (),
      .tad_mac_ref_inf_nan (),
      .tad_mac_ref_tiny    (),
      .tad_mac_ref_inf_zero(),
      .tad_mac_ref_term_cut(),
      .tad_mac_ref_isolated(),
      .tad_mac_ref_int_wide(ref_int_wide),
      .tad_mac_ref_sum     (),
      .tad_mac_ref_flags   ()
  );

  always_comb begin
    for (int index = 0; index < 16; index++) begin
      ref_int_prod[10*index+:10] = int_table[{ref_int_op_a[5*index+:5], ref_int_op_b[5*index+:5]}];
    end
  end

  always @(posedge clk) begin
    if (step == 4'd1) begin
      hold_int_wide  <= ref_int_wide;
      hold_int_valid <= in_valid && int_row;
    end
  end

  always_comb begin
    if (step == 4'd5 && hold_int_valid) begin
      assume (u_mac.tad_mac_valid_s4 && u_mac.tad_mac_int_s4 &&
              u_mac.tad_mac_sum_s4 == hold_int_wide);
    end
  end

`ifndef TAD_FV_FP8
`ifndef TAD_FV_FP16
  // Residue of the reference's sum
  // The residue of the untruncated sum is the sum of the residues of its
  // terms. The sum task proves it on the lemmas of tad_mac_res_sum.sby, taken
  // at every add of a copy of the reference's chain, and the alarm tasks
  // assume it for the checked row.
`ifdef TAD_FV_INT4
  localparam bit INT4_ROW = 1'b1;
`else
  localparam bit INT4_ROW = 1'b0;
`endif
`ifdef TAD_FV_WRONG
  localparam logic [1:0] SKEW = 2'd1;
`else
  localparam logic [1:0] SKEW = 2'd0;
`endif

  logic [34:0] ref_part [16];
  logic [ 1:0] term_residue;

  always_comb begin
    term_residue = wide_residue(35'(signed'(ref_acc)));
    for (int index = 0; index < 16; index++) begin
      ref_part[index] = 35'(signed'(ref_int_prod[10*index+:10]));
      if (!INT4_ROW || index % 4 == 0 || index % 4 == 3) begin
        term_residue = residue_add(term_residue, wide_residue(ref_part[index]));
      end
    end
  end

  // Prediction for the checked row
  // The sum of the residue products of the reference's sub-product operands
  // and the carried residue of the incoming word, weighed by its sign bit.
  // The predict task checks the stage's prediction against it.
  logic [1:0] row_predict;
  logic [1:0] hold_predict;
  logic       hold_in_valid;

  always_comb begin
    row_predict = residue_add(residue(acc), {acc_seen[31], 1'b0});
    for (int index = 0; index < 16; index++) begin
      if (!INT4_ROW || index % 4 == 0 || index % 4 == 3) begin
        row_predict = residue_add(row_predict, residue_times(
            residue_signed(32'(ref_int_op_a[5*index+:5]), 5),
            residue_signed(32'(ref_int_op_b[5*index+:5]), 5)));
      end
    end
  end

  always @(posedge clk) begin
    if (step == 4'd1) begin
      hold_predict  <= row_predict;
      hold_in_valid <= in_valid;
    end
  end

`ifdef TAD_FV_PREDICT
  always_comb begin
    if (step == 4'd2 && hold_in_valid) begin
      assert (u_mac.u_res.tad_res_predict == residue_add(hold_predict, SKEW));
    end
  end
`elsif TAD_FV_SUM
  // Copy of the reference's chain, one node per add
  // Partial sum k of the products fits in 18 + k bits, so every add keeps
  // both operands within 34 bits, where the add lemma holds.
  localparam int NODES = INT4_ROW ? 9 : 13;

  logic [34:0] node_x    [NODES];
  logic [34:0] node_y    [NODES];
  logic [34:0] node_sum  [NODES];
  int          node_width[NODES];
  logic [34:0] pair_sum  [4];
  logic [34:0] chain_sum;

  always_comb begin
    logic [34:0] partial;
    int node;
    partial = '0;
    node = 0;
    // INT4 adds the two element products of a slot, INT8 its high, middle
    // and low nibble products in the reference's order
    for (int slot = 0; slot < 4; slot++) begin
      for (int term = 0; term < (INT4_ROW ? 2 : 3); term++) begin
        node_x[node] = partial;
        node_width[node] = 18 + node;
        if (INT4_ROW) begin
          node_y[node] = ref_part[4*slot+3*term];
        end else if (term == 0) begin
          node_y[node] = ref_part[4*slot+3] << 8;
        end else if (term == 1) begin
          node_y[node] = pair_sum[slot] << 4;
        end else begin
          node_y[node] = ref_part[4*slot];
        end
        partial = node_x[node] + node_y[node];
        node_sum[node] = partial;
        node++;
      end
    end
    node_x[NODES-1] = 35'(signed'(ref_acc));
    node_y[NODES-1] = partial;
    node_width[NODES-1] = 32;
    chain_sum = node_x[NODES-1] + node_y[NODES-1];
    node_sum[NODES-1] = chain_sum;
  end

  always_comb begin
    for (int slot = 0; slot < 4; slot++) begin
      pair_sum[slot] = ref_part[4*slot+1] + ref_part[4*slot+2];
    end
  end

  always_comb begin
    if (step == 4'd1) begin
      for (int node = 0; node < NODES; node++) begin
        if (fits(node_x[node], node_width[node]) && fits(node_y[node], node_width[node])) begin
          assume (fits(node_sum[node], node_width[node] + 1));
        end
        if (fits(node_x[node], 34) && fits(node_y[node], 34)) begin
          assume (wide_residue(node_sum[node]) ==
                  residue_add(wide_residue(node_x[node]), wide_residue(node_y[node])));
        end
      end
      for (int slot = 0; slot < 4; slot++) begin
        if (fits(ref_part[4*slot+1], 10) && fits(ref_part[4*slot+2], 10)) begin
          assume (fits(pair_sum[slot], 11));
        end
        if (fits(ref_part[4*slot+1], 34) && fits(ref_part[4*slot+2], 34)) begin
          assume (wide_residue(pair_sum[slot]) ==
                  residue_add(wide_residue(ref_part[4*slot+1]), wide_residue(ref_part[4*slot+2])));
        end
        if (fits(pair_sum[slot], 30)) begin
          assume (wide_residue(pair_sum[slot] << 4) == wide_residue(pair_sum[slot]));
        end
        if (fits(ref_part[4*slot+3], 26)) begin
          assume (wide_residue(ref_part[4*slot+3] << 8) == wide_residue(ref_part[4*slot+3]));
        end
      end
      assert (chain_sum == ref_int_wide);
      assert (wide_residue(ref_int_wide) == residue_add(term_residue, SKEW));
    end
  end
`else
  // Lemmas for the checked row
  // The sum lemma of the sum task, the word lemma on the incoming word and
  // each sub-product, the flip lemma on a flipped incoming word, and the
  // product facts on the reference's own reads of the table. The predict
  // lemma holds one step later.
  always_comb begin
    if (step == 4'd1) begin
      assume (wide_residue(ref_int_wide) == term_residue);
      assume (wide_residue(35'(signed'(ref_acc))) ==
              residue_add(residue(ref_acc), {ref_acc[31], 1'b0}));
      if (flip_row) assume (residue(acc_seen) != residue(acc));
    end
  end

  for (genvar index = 0; index < 16; index++) begin : g_part
    always_comb begin
      if (step == 4'd1) begin
        assume (wide_residue(ref_part[index]) ==
                residue_signed(32'(ref_int_prod[10*index+:10]), 10));
        assume (int_product_fact(ref_int_op_a[5*index+:5], ref_int_op_b[5*index+:5],
                                 ref_int_prod[10*index+:10]));
      end
    end
  end

  always_comb begin
    if (step == 4'd2 && hold_in_valid) begin
      assume (u_mac.u_res.tad_res_predict == hold_predict);
    end
  end

  // The stage lemma for the sum in s4, which the s4 lemma gives as the
  // reference's, so the residue is taken with the sum in step 1
  logic [1:0] hold_sum_residue;

  always @(posedge clk) if (step == 4'd1) hold_sum_residue <= wide_residue(ref_int_wide);

  always_comb begin
    if (step == 4'd5 && hold_int_valid) begin
      assume (u_mac.u_res.tad_res_sum_full == hold_sum_residue);
    end
  end
`endif
`endif
`endif

`ifndef TAD_FV_SUM
`ifndef TAD_FV_PREDICT
  // A copy with TAD_FV_WRONG expects the other alarm value, to show that a
  // row reaches the check under the assumptions
  logic wrong_alarm;

`ifdef TAD_FV_WRONG
  assign wrong_alarm = 1'b1;
`else
  assign wrong_alarm = 1'b0;
`endif

  always @(*) begin
    if (step == 4'(1 + TAD_L)) begin
      assert (alm_residue == (expect_alarm ^ wrong_alarm));
      assert (!alm_transport);
    end
  end
`endif
`endif

endmodule
