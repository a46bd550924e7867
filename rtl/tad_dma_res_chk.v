// Transport residue check of a 128-bit beat against its carried residues
module tad_dma_res_chk (
    tad_dma_res_chk_data,
    tad_dma_res_chk_res,
    tad_dma_res_chk_fail
);

  input wire [127:0] tad_dma_res_chk_data;
  input wire [7:0] tad_dma_res_chk_res;
  output wire tad_dma_res_chk_fail;

  wire [7:0] tad_dma_res_chk_expect;
  wire [3:0] tad_dma_res_chk_word_fail;

  tad_dma_res_beat u_res_beat (
      .tad_dma_res_beat_data(tad_dma_res_chk_data),
      .tad_dma_res_beat_res (tad_dma_res_chk_expect)
  );

  // Code 3 is never generated, so it fails even if it happens to match
  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_word
      assign tad_dma_res_chk_word_fail[i] = (tad_dma_res_chk_res[2*i+:2] != tad_dma_res_chk_expect[2*i+:2])
                                          || (tad_dma_res_chk_res[2*i+:2] == 2'd3);
    end
  endgenerate

  assign tad_dma_res_chk_fail = |tad_dma_res_chk_word_fail;

endmodule
