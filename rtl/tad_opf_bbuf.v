// Double-buffered stationary B words, one pair of halves per channel and
// stage. Each stage reads the half named by the select bit that travels with
// its A word, so the swap follows the row wavefront. Half 1 holds its
// residues tagged (tad_res_bhalf), and the second copy of the select takes
// the tag off, so a stage that reads the wrong half sees a bad residue.
module tad_opf_bbuf (
    clk,
    tad_opf_bload_wr_valid,
    tad_opf_bload_wr_half,
    tad_opf_bload_wr_chan,
    tad_opf_bload_wr_data,
    tad_opf_bload_wr_res,
    tad_opf_skew_bsel,
    tad_opf_skew_bsel_copy,
    tad_opf_b_word,
    tad_opf_b_res
);

  `include "tad_defs.vh"

  input wire clk;
  input wire tad_opf_bload_wr_valid;
  input wire tad_opf_bload_wr_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  input wire [255:0] tad_opf_bload_wr_data;
  input wire [15:0] tad_opf_bload_wr_res;
  input wire [TAD_STAGES-1:0] tad_opf_skew_bsel;
  input wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;
  output wire [TAD_CHANNELS*TAD_ROW_BITS-1:0] tad_opf_b_word;
  output wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_b_res;

  // Weights are written before any row that reads them, so no reset is needed
  reg [TAD_ROW_BITS-1:0] tad_opf_bbuf_word0[0:TAD_CHANNELS-1];
  reg [TAD_ROW_BITS-1:0] tad_opf_bbuf_word1[0:TAD_CHANNELS-1];
  reg [15:0] tad_opf_bbuf_res0[0:TAD_CHANNELS-1];
  reg [15:0] tad_opf_bbuf_res1[0:TAD_CHANNELS-1];
  wire [15:0] tad_opf_bbuf_wr_res1;
  wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_bbuf_rd_res;

  tad_res_bhalf u_tag (
      .tad_opf_bload_wr_res  (tad_opf_bload_wr_res),
      .tad_res_bhalf_wr_res1 (tad_opf_bbuf_wr_res1),
      .tad_opf_bbuf_rd_res   (tad_opf_bbuf_rd_res),
      .tad_opf_skew_bsel_copy(tad_opf_skew_bsel_copy),
      .tad_res_bhalf_b_res   (tad_opf_b_res)
  );

  genvar n;
  genvar s;
  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_chan
      always @(posedge clk) begin
        if (tad_opf_bload_wr_valid && (tad_opf_bload_wr_chan == n)) begin
          if (tad_opf_bload_wr_half) begin
            tad_opf_bbuf_word1[n] <= tad_opf_bload_wr_data;
            tad_opf_bbuf_res1[n]  <= tad_opf_bbuf_wr_res1;
          end else begin
            tad_opf_bbuf_word0[n] <= tad_opf_bload_wr_data;
            tad_opf_bbuf_res0[n]  <= tad_opf_bload_wr_res;
          end
        end
      end

      for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_stage
        assign tad_opf_b_word[(8*n+s)*32+:32] = tad_opf_skew_bsel[s]
            ? tad_opf_bbuf_word1[n][32*s+:32] : tad_opf_bbuf_word0[n][32*s+:32];
        assign tad_opf_bbuf_rd_res[(8*n+s)*2+:2] = tad_opf_skew_bsel[s]
            ? tad_opf_bbuf_res1[n][2*s+:2] : tad_opf_bbuf_res0[n][2*s+:2];
      end
    end
  endgenerate

endmodule
