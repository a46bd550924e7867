// Mod-3 residue of a 32-bit word read as unsigned
module tad_res_gen (
    tad_res_word,
    tad_res_gen_res
);

  input wire [31:0] tad_res_word;
  output wire [1:0] tad_res_gen_res;

  // Each base-4 digit is congruent to itself mod 3, so the digits are summed
  // and reduced in a tree; the first level sees raw digits up to 6
  wire [2:0] tad_res_fold_l0 [0:7];
  wire [1:0] tad_res_digit_l0[0:7];
  wire [2:0] tad_res_fold_l1 [0:3];
  wire [1:0] tad_res_digit_l1[0:3];
  wire [2:0] tad_res_fold_l2 [0:1];
  wire [1:0] tad_res_digit_l2[0:1];
  wire [2:0] tad_res_fold_l3;

  genvar i;
  generate
    for (i = 0; i < 8; i = i + 1) begin : g_l0
      assign tad_res_fold_l0[i]  = {1'b0, tad_res_word[4*i+1:4*i]} + {1'b0, tad_res_word[4*i+3:4*i+2]};
      assign tad_res_digit_l0[i] = (tad_res_fold_l0[i] >= 3'd6) ? tad_res_fold_l0[i][1:0] - 2'd2
                                 : (tad_res_fold_l0[i] >= 3'd3) ? tad_res_fold_l0[i][1:0] - 2'd3
                                 : tad_res_fold_l0[i][1:0];
    end
    for (i = 0; i < 4; i = i + 1) begin : g_l1
      assign tad_res_fold_l1[i] = {1'b0, tad_res_digit_l0[2*i]} + {1'b0, tad_res_digit_l0[2*i+1]};
      assign tad_res_digit_l1[i] = (tad_res_fold_l1[i] >= 3'd3) ? tad_res_fold_l1[i][1:0] - 2'd3
                                                                 : tad_res_fold_l1[i][1:0];
    end
    for (i = 0; i < 2; i = i + 1) begin : g_l2
      assign tad_res_fold_l2[i] = {1'b0, tad_res_digit_l1[2*i]} + {1'b0, tad_res_digit_l1[2*i+1]};
      assign tad_res_digit_l2[i] = (tad_res_fold_l2[i] >= 3'd3) ? tad_res_fold_l2[i][1:0] - 2'd3
                                                                 : tad_res_fold_l2[i][1:0];
    end
  endgenerate

  assign tad_res_fold_l3 = {1'b0, tad_res_digit_l2[0]} + {1'b0, tad_res_digit_l2[1]};
  assign tad_res_gen_res = (tad_res_fold_l3 >= 3'd3) ? tad_res_fold_l3[1:0] - 2'd3 : tad_res_fold_l3[1:0];

endmodule
