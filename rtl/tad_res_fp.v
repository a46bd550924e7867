// Mod-3 check of the float significand products, expected residue in s3
module tad_res_fp (
    clk,
    tad_mac_valid_s2,
    tad_mac_fp_a_sig_s2,
    tad_mac_fp_b_sig_s2,
    tad_mac_fp_prod_s3,
    tad_res_st_invert,
    tad_res_fp_bad
);
  localparam TAD_RES_FP_SLOTS = 4;
  localparam TAD_RES_FP_SIG_BITS = 11;
  localparam TAD_RES_FP_PROD_BITS = 22;

  input wire clk;
  input wire tad_mac_valid_s2;
  input wire [TAD_RES_FP_SLOTS*TAD_RES_FP_SIG_BITS-1:0] tad_mac_fp_a_sig_s2;
  input wire [TAD_RES_FP_SLOTS*TAD_RES_FP_SIG_BITS-1:0] tad_mac_fp_b_sig_s2;
  input wire [TAD_RES_FP_SLOTS*TAD_RES_FP_PROD_BITS-1:0] tad_mac_fp_prod_s3;
  input wire tad_res_st_invert;
  output wire tad_res_fp_bad;
  // Mod-3 sum of two codes, 3 read as 0
  function automatic [1:0] tad_res_fp_add;
    input [1:0] x;
    input [1:0] y;
    reg [2:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      tad_res_fp_add = (total >= 3'd6) ? total[1:0] - 2'd2
                     : (total >= 3'd3) ? total[1:0] - 2'd3
                     : total[1:0];
    end
  endfunction

  function automatic [1:0] tad_res_fp_mul;
    input [1:0] x;
    input [1:0] y;
    begin
      tad_res_fp_mul = (x == 2'd1) ?
          tad_res_fp_add(y, 2'd0) : (x == 2'd2) ? tad_res_fp_add(y, y) : 2'd0;
    end
  endfunction

  // Residue of a 24-bit value
  // We add the twelve base-4 digits in binary and fold the total into two
  // more digits, which takes fewer cells than a mod-3 reduction at every
  // level of the tree.
  function automatic [1:0] tad_res_fp_mod3;
    input [23:0] value;
    reg [5:0] digit_sum;
    reg [3:0] fold;
    integer k;
    begin
      digit_sum = 6'd0;
      for (k = 0; k < 12; k = k + 1) begin
        digit_sum = digit_sum + {4'd0, value[2*k+:2]};
      end
      fold = {2'd0, digit_sum[1:0]} + {2'd0, digit_sum[3:2]} + {2'd0, digit_sum[5:4]};
      tad_res_fp_mod3 = tad_res_fp_add(fold[1:0], fold[3:2]);
    end
  endfunction

  // Expected residues
  // Each slot's product must have the residue of the product of its operand
  // residues. The expectation is formed beside the multipliers and compared
  // with the product register, which the datapath reads too. The self-test
  // advances the expectation by one.
  reg [1:0] tad_res_fp_expect[0:TAD_RES_FP_SLOTS-1];
  reg [1:0] tad_res_fp_expect_s3[0:TAD_RES_FP_SLOTS-1];
  reg [TAD_RES_FP_SLOTS-1:0] tad_res_fp_slot_bad;
  integer i;

  always @(*) begin
    for (i = 0; i < TAD_RES_FP_SLOTS; i = i + 1) begin
      tad_res_fp_expect[i] = tad_res_fp_mul(
        tad_res_fp_mod3(
          {13'd0, tad_mac_fp_a_sig_s2[TAD_RES_FP_SIG_BITS*i+:TAD_RES_FP_SIG_BITS]}
        ),
        tad_res_fp_mod3(
          {13'd0, tad_mac_fp_b_sig_s2[TAD_RES_FP_SIG_BITS*i+:TAD_RES_FP_SIG_BITS]})
      );
      if (tad_res_st_invert) begin
        tad_res_fp_expect[i] = tad_res_fp_add(tad_res_fp_expect[i], 2'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (tad_mac_valid_s2) begin
      for (i = 0; i < TAD_RES_FP_SLOTS; i = i + 1) begin
        tad_res_fp_expect_s3[i] <= tad_res_fp_expect[i];
      end
    end
  end

  // Compare per slot
  always @(*) begin
    for (i = 0; i < TAD_RES_FP_SLOTS; i = i + 1) begin
      tad_res_fp_slot_bad[i] = tad_res_fp_expect_s3[i] !=
          tad_res_fp_mod3({2'd0, tad_mac_fp_prod_s3[TAD_RES_FP_PROD_BITS*i+:TAD_RES_FP_PROD_BITS]});
    end
  end

  assign tad_res_fp_bad = |tad_res_fp_slot_bad;

endmodule
