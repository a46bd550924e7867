// Stage multipliers against the exact product of their operands
module tad_mac_mul_fv
  import tad_mac_fv_pkg::*;
(
    input logic [ 4:0] int_a,
    input logic [ 4:0] int_b,
    input logic [10:0] fp_a,
    input logic [10:0] fp_b
);

`ifdef TAD_FV_IMUL
  logic [9:0] int_product;

  tad_mac_imul u_imul (
      .tad_mac_imul_a(int_a),
      .tad_mac_imul_b(int_b),
      .tad_mac_imul_p(int_product)
  );

  always_comb assert (int_product == 10'(12'(signed'(int_a)) * 12'(signed'(int_b))));
`endif

`ifdef TAD_FV_FP_MUL
  logic [21:0] fp_product;

  tad_mac_fp_mul u_fp_mul (
      .tad_mac_fp_mul_a(fp_a),
      .tad_mac_fp_mul_b(fp_b),
      .tad_mac_fp_mul_p(fp_product)
  );

  always_comb assert (fp_product == 22'(fp_a) * 22'(fp_b));
`endif

  // Facts that the proofs assume of the free products hold for exact products
`ifdef TAD_FV_INT_FACTS
  always_comb
    assert (int_product_fact(int_a, int_b, 10'(12'(signed'(int_a)) * 12'(signed'(int_b)))));
`endif

`ifdef TAD_FV_FP_FACTS
  always_comb assert (fp_product_fact(fp_a, fp_b, 22'(fp_a) * 22'(fp_b)));
`endif

endmodule
