// Every operand pair of both stage multipliers, against the facts the proofs assume
module tad_mac_mul_sweep;

  import tad_mac_fv_pkg::*;

  logic [ 4:0] int_a;
  logic [ 4:0] int_b;
  logic [ 9:0] int_product;
  logic [10:0] fp_a;
  logic [10:0] fp_b;
  logic [21:0] fp_product;

  tad_mac_imul u_imul (
      .tad_mac_imul_a(int_a),
      .tad_mac_imul_b(int_b),
      .tad_mac_imul_p(int_product)
  );

  tad_mac_fp_mul u_fp_mul (
      .tad_mac_fp_mul_a(fp_a),
      .tad_mac_fp_mul_b(fp_b),
      .tad_mac_fp_mul_p(fp_product)
  );

  int pairs;
  int errors;

  task automatic fail(string what);
    errors++;
    if (errors <= 10) $error("%s", what);
  endtask

  initial begin
    pairs  = 0;
    errors = 0;

    // Signed 5x5 sub-products
    for (int x = 0; x < 32; x++) begin
      for (int y = 0; y < 32; y++) begin
        int_a = 5'(x);
        int_b = 5'(y);
        #1;
        pairs++;
        if (int_product != 10'(12'(signed'(int_a)) * 12'(signed'(int_b))))
          fail($sformatf("sub-product %h x %h gave %h", int_a, int_b, int_product));
        if (!int_product_fact(int_a, int_b, int_product))
          fail($sformatf("sub-product %h x %h breaks the product fact", int_a, int_b));
      end
    end

    // 11x11 significand products, residue included
    for (int x = 0; x < 2048; x++) begin
      for (int y = 0; y < 2048; y++) begin
        fp_a = 11'(x);
        fp_b = 11'(y);
        #1;
        pairs++;
        if (fp_product != 22'(x * y))
          fail($sformatf("significand product %h x %h gave %h", fp_a, fp_b, fp_product));
        if (!fp_product_fact(fp_a, fp_b, fp_product))
          fail($sformatf("significand product %h x %h breaks the range fact", fp_a, fp_b));
        if (!fp_product_residue(fp_a, fp_b, fp_product))
          fail($sformatf("significand product %h x %h breaks the residue fact", fp_a, fp_b));
      end
    end

    if (pairs != 1024 + 2048 * 2048) fail($sformatf("%0d pairs swept", pairs));
    if (errors == 0) $display("tad_mac_mul_sweep: PASS, %0d operand pairs", pairs);
    else $fatal(1, "tad_mac_mul_sweep: FAIL, %0d errors", errors);
    $finish;
  end

endmodule
