// Reference of the stage proofs against rows from the testbench model
module tb_ref;

  logic [  3:0] format;
  logic         asigned;
  logic         bsigned;
  logic [ 31:0] a;
  logic [ 31:0] b;
  logic [ 31:0] acc;
  logic [ 31:0] expect_sum;
  logic [  2:0] expect_flags;
  logic [159:0] int_prod;
  logic [ 87:0] fp_prod;
  logic [ 79:0] int_op_a;
  logic [ 79:0] int_op_b;
  logic [ 43:0] fp_op_a;
  logic [ 43:0] fp_op_b;
  logic [ 31:0] sum;
  logic [  2:0] flags;

  tad_mac_ref u_ref (
      .tad_mac_ref_fmt     (format),
      .tad_mac_ref_asigned (asigned),
      .tad_mac_ref_bsigned (bsigned),
      .tad_mac_ref_a       (a),
      .tad_mac_ref_b       (b),
      .tad_mac_ref_acc     (acc),
      .tad_mac_ref_int_prod(int_prod),
      .tad_mac_ref_fp_prod (fp_prod),
      .tad_mac_ref_int_op_a(int_op_a),
      .tad_mac_ref_int_op_b(int_op_b),
      .tad_mac_ref_fp_op_a (fp_op_a),
      .tad_mac_ref_fp_op_b (fp_op_b),
      .tad_mac_ref_fp_live (),
      .tad_mac_ref_special (),
      .tad_mac_ref_inf_nan (),
      .tad_mac_ref_tiny    (),
      .tad_mac_ref_inf_zero(),
      .tad_mac_ref_term_cut(),
      .tad_mac_ref_isolated(),
      .tad_mac_ref_int_wide(),
      .tad_mac_ref_sum     (sum),
      .tad_mac_ref_flags   (flags)
  );

  // Exact products of the operands the reference gives out
  always_comb begin
    for (int index = 0; index < 16; index++) begin
      int_prod[10*index+:10] = 10'($signed(int_op_a[5*index+:5]) * $signed(int_op_b[5*index+:5]));
    end
    for (int slot = 0; slot < 4; slot++) begin
      fp_prod[22*slot+:22] = 22'(fp_op_a[11*slot+:11]) * 22'(fp_op_b[11*slot+:11]);
    end
  end

  int file;
  int fields;
  int rows;
  int errors;
  string path;

  initial begin
    if (!$value$plusargs("rows=%s", path)) $fatal(1, "tb_ref: +rows=FILE is missing");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "tb_ref: cannot open %s", path);
    rows   = 0;
    errors = 0;
    while (!$feof(
        file
    )) begin
      fields = $fscanf(
          file,
          "%h %h %h %h %h %h %h %h\n",
          format,
          asigned,
          bsigned,
          a,
          b,
          acc,
          expect_sum,
          expect_flags
      );
      if (fields != 8) break;
      #1;
      rows++;
      if (sum !== expect_sum || flags !== expect_flags) begin
        errors++;
        if (errors <= 10)
          $display(
              "tb_ref: format %0d A %h B %h acc %h: reference %h %b, model %h %b",
              format,
              a,
              b,
              acc,
              sum,
              flags,
              expect_sum,
              expect_flags
          );
      end
    end
    $display("tb_ref: %0d rows, %0d mismatches", rows, errors);
    if (rows == 0 || errors != 0) $fatal(1, "tb_ref: failed");
    $finish;
  end

endmodule
