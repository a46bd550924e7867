// Half tag of the B word residues with a clock pin, which the equivalence job
// needs. The tag has no register, so clk and rst_n drive nothing.
module tad_res_bhalf_env (
    clk,
    rst_n,
    tad_opf_bload_wr_res,
    tad_res_bhalf_wr_res1,
    tad_opf_bbuf_rd_res,
    tad_opf_skew_bsel_copy,
    tad_res_bhalf_b_res
);

  `include "tad_defs.vh"

  localparam WORDS = TAD_CHANNELS * TAD_STAGES;

  input wire clk;
  input wire rst_n;
  input wire [2*TAD_ROW_WORDS-1:0] tad_opf_bload_wr_res;
  output wire [2*TAD_ROW_WORDS-1:0] tad_res_bhalf_wr_res1;
  input wire [2*WORDS-1:0] tad_opf_bbuf_rd_res;
  input wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;
  output wire [2*WORDS-1:0] tad_res_bhalf_b_res;

  tad_res_bhalf u_tag (
      .tad_opf_bload_wr_res  (tad_opf_bload_wr_res),
      .tad_res_bhalf_wr_res1 (tad_res_bhalf_wr_res1),
      .tad_opf_bbuf_rd_res   (tad_opf_bbuf_rd_res),
      .tad_opf_skew_bsel_copy(tad_opf_skew_bsel_copy),
      .tad_res_bhalf_b_res   (tad_res_bhalf_b_res)
  );

endmodule
