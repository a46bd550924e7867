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
  if (TAD_L + 2 != `TAD_FV_DEPTH) begin : g_depth
    $error("proof depth %0d does not match the stage latency %0d", `TAD_FV_DEPTH, TAD_L);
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
      .tad_mac_ref_term_live(),
      .tad_mac_ref_term_top(),
      .tad_mac_ref_term_reach(),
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

  always @(*) begin
    if (step == 4'(1 + TAD_L)) begin
      assert (alm_residue == expect_alarm);
      assert (!alm_transport);
    end
  end

endmodule
