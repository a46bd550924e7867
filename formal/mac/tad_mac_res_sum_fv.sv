// Residue lemmas of the integer alarm tasks, on free words

module tad_mac_res_sum_fv (
    input logic        clk,
    input logic [34:0] x,
    input logic [34:0] y,
    input logic [ 5:0] width,
    input logic [ 9:0] product,
    input logic [34:0] stage_sum,
    input logic [63:0] stage_rest
);

  import tad_mac_fv_pkg::*;
  import tad_res_fv_pkg::*;

  logic [34:0] total;

  assign total = x + y;

`ifdef TAD_FV_WRONG
  localparam logic [1:0] SKEW = 2'd1;
`else
  localparam logic [1:0] SKEW = 2'd0;
`endif

  // Sum of two words that fit in 34 bits
`ifdef TAD_FV_ADD
  always_comb begin
    if (fits(x, 34) && fits(y, 34)) begin
      assert (wide_residue(total) == residue_add(residue_add(wide_residue(x), wide_residue(y)), SKEW));
    end
  end
`endif

  // Growth of a sum by one bit
`ifdef TAD_FV_FIT
  always_comb begin
    if (width >= 6'd1 && width <= 6'd34 && fits(x, width) && fits(y, width)) begin
      assert (fits(total, width + 6'd1 - 6'(SKEW)));
    end
  end
`endif

  // Shift by one or two nibbles, 16 and 256 being 1 mod 3
`ifdef TAD_FV_SHIFT
  always_comb begin
    if (fits(x, 30)) assert (wide_residue(x << 4) == residue_add(wide_residue(x), SKEW));
    if (fits(x, 26)) assert (wide_residue(x << 8) == residue_add(wide_residue(x), SKEW));
  end
`endif

  // Incoming word and sub-product against the residue functions of the
  // harnesses, whose sign bit weighs -2^31 and -2^9
`ifdef TAD_FV_WORD
  always_comb begin
    assert (wide_residue(35'(signed'(x[31:0]))) ==
            residue_add(residue_add(residue(x[31:0]), {x[31], 1'b0}), SKEW));
    assert (wide_residue(35'(signed'(product))) ==
            residue_add(residue_signed(32'(product), 10), SKEW));
  end
`endif

  // One flipped bit moves the residue, as 2^j is never a multiple of 3
`ifdef TAD_FV_FLIP
  always_comb begin
    assert (residue(x[31:0] ^ (32'd1 << width[4:0])) !=
            residue_add(residue(x[31:0]), SKEW));
  end
`endif

  // Residue of the untruncated sum in the stage's residue check
`ifdef TAD_FV_STAGE
  tad_res_stage u_res (
      .clk                        (clk),
      .rst_n                      (1'b1),
      .tad_mac_valid_s1           (stage_rest[0]),
      .tad_mac_valid_s2           (stage_rest[1]),
      .tad_mac_valid_s3           (stage_rest[2]),
      .tad_mac_valid_s4           (stage_rest[3]),
      .tad_mac_valid_s5           (stage_rest[4]),
      .tad_mac_valid_s6           (stage_rest[5]),
      .tad_mac_valid_s7           (stage_rest[6]),
      .tad_mac_a_elem_res_s1      (stage_rest[22:7]),
      .tad_mac_b_elem_res_s1      (stage_rest[38:23]),
      .tad_mac_acc_sign_s1        (stage_rest[39]),
      .tad_mac_acc_res_s1         (stage_rest[41:40]),
      .tad_mac_acc_s1             (x[31:0]),
      .tad_mac_acc_flags_s1       (stage_rest[44:42]),
      .tad_mac_fp_s1              (stage_rest[45]),
      .tad_mac_fp_prod_bad_s3     (stage_rest[46]),
      .tad_mac_transport_s1       (stage_rest[47]),
      .tad_mac_int_s4             (stage_rest[48]),
      .tad_mac_sum_s4             (stage_sum),
      .tad_mac_fp_s7              (stage_rest[49]),
      .tad_mac_fp_result          (y[31:0]),
      .tad_res_st_invert          (stage_rest[50]),
      .tad_res_stage_sum_res      (),
      .tad_res_stage_alm_residue  (),
      .tad_res_stage_alm_transport()
  );

  always_comb assert (u_res.tad_res_sum_full == residue_add(wide_residue(stage_sum), SKEW));
`endif

endmodule
