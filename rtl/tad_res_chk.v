// Transport residue check of one 32-bit word
module tad_res_chk (
    tad_res_chk_word,
    tad_res_chk_res,
    tad_res_chk_mismatch
);

  input wire [31:0] tad_res_chk_word;
  input wire [1:0] tad_res_chk_res;
  output wire tad_res_chk_mismatch;

  wire [1:0] tad_res_chk_gen;

  tad_res_gen u_gen (
      .tad_res_word   (tad_res_chk_word),
      .tad_res_gen_res(tad_res_chk_gen)
  );

  // The generator never yields 3, so a carried code 3 always mismatches
  assign tad_res_chk_mismatch = (tad_res_chk_gen != tad_res_chk_res);

endmodule
