// Transport residues of the four 32-bit words of a 128-bit beat
module tad_dma_res_beat (
    tad_dma_res_beat_data,
    tad_dma_res_beat_res
);

  input wire [127:0] tad_dma_res_beat_data;
  output wire [7:0] tad_dma_res_beat_res;

  genvar i;
  generate
    for (i = 0; i < 4; i = i + 1) begin : g_word
      tad_res_gen u_res_gen (
          .tad_res_word   (tad_dma_res_beat_data[32*i+:32]),
          .tad_res_gen_res(tad_dma_res_beat_res[2*i+:2])
      );
    end
  endgenerate

endmodule
