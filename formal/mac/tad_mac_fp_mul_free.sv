// Free stand-in for the significand product, read from the harness table
module tad_mac_fp_mul (
    input  logic [10:0] tad_mac_fp_mul_a,
    input  logic [10:0] tad_mac_fp_mul_b,
    output logic [21:0] tad_mac_fp_mul_p
);

  import tad_mac_fv_pkg::*;

`ifndef TAD_FV_TOP
  `define TAD_FV_TOP tad_mac_stage_fv
`endif

`ifdef TAD_FV_EXACT
  assign tad_mac_fp_mul_p = 22'(tad_mac_fp_mul_a) * 22'(tad_mac_fp_mul_b);
`elsif TAD_FV_FP_EXACT
  assign tad_mac_fp_mul_p = 22'(tad_mac_fp_mul_a) * 22'(tad_mac_fp_mul_b);
`else
  assign tad_mac_fp_mul_p = `TAD_FV_TOP.fp_table[{tad_mac_fp_mul_a, tad_mac_fp_mul_b}];
`endif

  always_comb begin
    assume (fp_product_fact(tad_mac_fp_mul_a, tad_mac_fp_mul_b, tad_mac_fp_mul_p));
`ifdef TAD_FV_RESIDUE_FACTS
    assume (fp_product_residue(tad_mac_fp_mul_a, tad_mac_fp_mul_b, tad_mac_fp_mul_p));
`endif
  end

endmodule
