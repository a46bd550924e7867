// Transport residue check of a 128-bit beat against its carried residues
module tad_dma_res_chk (
    tad_dma_res_chk_data,
    tad_dma_res_chk_res,
    tad_res_st_invert,
    tad_dma_res_chk_fail,
    tad_dma_res_chk_all
);

  input wire [127:0] tad_dma_res_chk_data;
  input wire [7:0] tad_dma_res_chk_res;
  input wire tad_res_st_invert;
  output wire tad_dma_res_chk_fail;
  output wire tad_dma_res_chk_all;

  wire [7:0] tad_dma_res_chk_expect;
  wire [3:0] tad_dma_res_chk_word_fail;

  tad_dma_res_beat u_res_beat (
      .tad_dma_res_beat_data(tad_dma_res_chk_data),
      .tad_dma_res_beat_res (tad_dma_res_chk_expect)
  );

  // Code 3 is never generated, so it fails even if it happens to match. The
  // self-test advances the carried code by one before the compare.
  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_word
      wire [1:0] tad_dma_res_chk_carried;
      wire [1:0] tad_dma_res_chk_compare;

      assign tad_dma_res_chk_carried = tad_dma_res_chk_res[2*i+:2];
      assign tad_dma_res_chk_compare = !tad_res_st_invert ? tad_dma_res_chk_carried
                                     : (tad_dma_res_chk_carried == 2'd2) ? 2'd0
                                     : tad_dma_res_chk_carried + 2'd1;
      assign tad_dma_res_chk_word_fail[i] = (tad_dma_res_chk_compare != tad_dma_res_chk_expect[2*i+:2])
                                          || (tad_dma_res_chk_carried == 2'd3);
    end
  endgenerate

  assign tad_dma_res_chk_fail = |tad_dma_res_chk_word_fail;
  assign tad_dma_res_chk_all  = &tad_dma_res_chk_word_fail;

endmodule
