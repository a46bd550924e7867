// Mod-3 residue of a 32-bit word read as unsigned
module tad_res_gen (
    tad_res_word,
    tad_res_gen_res
);

  input wire [31:0] tad_res_word;
  output wire [1:0] tad_res_gen_res;

  // Each base-4 digit is congruent to itself mod 3, so we add the sixteen
  // digits as plain binary numbers and fold the total once. A plain adder
  // tree is smaller than a mod-3 reduction at every level. The total is at
  // most 48, so its folded digits come to at most 8.
  reg [5:0] tad_res_digit_sum;
  reg [3:0] tad_res_fold;
  integer i;

  always @(*) begin
    tad_res_digit_sum = 6'd0;
    for (i = 0; i < 16; i = i + 1) begin
      tad_res_digit_sum = tad_res_digit_sum + {4'd0, tad_res_word[2*i+:2]};
    end
    tad_res_fold = {2'd0, tad_res_digit_sum[1:0]} + {2'd0, tad_res_digit_sum[3:2]}
                 + {2'd0, tad_res_digit_sum[5:4]};
  end

  assign tad_res_gen_res = (tad_res_fold >= 4'd6) ? tad_res_fold[1:0] - 2'd2
                         : (tad_res_fold >= 4'd3) ? tad_res_fold[1:0] - 2'd3
                         : tad_res_fold[1:0];

endmodule
