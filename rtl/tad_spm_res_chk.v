// Transport residue check of incoming write words
module tad_spm_res_chk #(
    parameter WORDS = 4
) (
    tad_spm_chk_data,
    tad_spm_chk_res,
    tad_spm_chk_en,
    tad_spm_chk_fail
);

  input wire [32*WORDS-1:0] tad_spm_chk_data;
  input wire [2*WORDS-1:0] tad_spm_chk_res;
  input wire [WORDS-1:0] tad_spm_chk_en;
  output wire tad_spm_chk_fail;

  wire [WORDS-1:0] tad_spm_chk_bad;

  // Code 3 never matches a generated residue, so it fails here as well
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [1:0] tad_spm_chk_expect;

      tad_res_gen u_res_gen (
          .tad_res_word   (tad_spm_chk_data[32*word+:32]),
          .tad_res_gen_res(tad_spm_chk_expect)
      );

      assign tad_spm_chk_bad[word] = tad_spm_chk_en[word]
                                   & (tad_spm_chk_expect != tad_spm_chk_res[2*word+:2]);
    end
  endgenerate

  assign tad_spm_chk_fail = |tad_spm_chk_bad;

endmodule
