// Transport residue check of incoming write words
module tad_spm_res_chk #(
    parameter WORDS = 4
) (
    tad_spm_chk_data,
    tad_spm_chk_res,
    tad_spm_chk_en,
    tad_res_st_invert,
    tad_spm_chk_fail,
    tad_spm_chk_all
);

  input wire [32*WORDS-1:0] tad_spm_chk_data;
  input wire [2*WORDS-1:0] tad_spm_chk_res;
  input wire [WORDS-1:0] tad_spm_chk_en;
  input wire tad_res_st_invert;
  output wire tad_spm_chk_fail;
  output wire tad_spm_chk_all;

  wire [WORDS-1:0] tad_spm_chk_bad;

  // Code 3 never matches a generated residue, so it fails here as well
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      wire [1:0] tad_spm_chk_expect;
      wire [1:0] tad_spm_chk_carried;
      wire [1:0] tad_spm_chk_compare;

      tad_res_gen u_res_gen (
          .tad_res_word   (tad_spm_chk_data[32*word+:32]),
          .tad_res_gen_res(tad_spm_chk_expect)
      );

      // The self-test advances the carried code by one before the compare
      assign tad_spm_chk_carried = tad_spm_chk_res[2*word+:2];
      assign tad_spm_chk_compare = !tad_res_st_invert ? tad_spm_chk_carried
                                 : (tad_spm_chk_carried == 2'd2) ? 2'd0
                                 : (tad_spm_chk_carried == 2'd3) ? 2'd1
                                 : tad_spm_chk_carried + 2'd1;
      assign tad_spm_chk_bad[word] = tad_spm_chk_en[word]
                                   & (tad_spm_chk_expect != tad_spm_chk_compare);
    end
  endgenerate

  assign tad_spm_chk_fail = |tad_spm_chk_bad;
  assign tad_spm_chk_all  = (|tad_spm_chk_en) & (&(tad_spm_chk_bad | ~tad_spm_chk_en));

endmodule
