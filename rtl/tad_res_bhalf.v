// Half tag of the B word residues. A word written into half 1 of a B buffer
// keeps its residue advanced by one (0 to 1, 1 to 2, 2 to 0), and half 0 keeps
// it as it is. On the way to a stage the tag is taken off by the second copy
// of the select, so a word read from the other half than its row names
// arrives one off its residue and fails the stage's B transport check. The
// code 3 passes both ways unchanged, so the stage still flags it.
module tad_res_bhalf (
    tad_opf_bload_wr_res,
    tad_res_bhalf_wr_res1,
    tad_opf_bbuf_rd_res,
    tad_opf_skew_bsel_copy,
    tad_res_bhalf_b_res
);

  `include "tad_defs.vh"

  localparam WORDS = TAD_CHANNELS * TAD_STAGES;

  input wire [2*TAD_ROW_WORDS-1:0] tad_opf_bload_wr_res;
  output wire [2*TAD_ROW_WORDS-1:0] tad_res_bhalf_wr_res1;
  input wire [2*WORDS-1:0] tad_opf_bbuf_rd_res;
  input wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;
  output wire [2*WORDS-1:0] tad_res_bhalf_b_res;

  function automatic [1:0] tad_res_bhalf_up;
    input [1:0] x;
    begin
      tad_res_bhalf_up = (x == 2'd0) ? 2'd1 : (x == 2'd1) ? 2'd2 : (x == 2'd2) ? 2'd0 : 2'd3;
    end
  endfunction

  function automatic [1:0] tad_res_bhalf_down;
    input [1:0] x;
    begin
      tad_res_bhalf_down = (x == 2'd0) ? 2'd2 : (x == 2'd1) ? 2'd0 : (x == 2'd2) ? 2'd1 : 2'd3;
    end
  endfunction

  genvar w;
  generate
    // Write tag of half 1
    for (w = 0; w < TAD_ROW_WORDS; w = w + 1) begin : g_write
      assign tad_res_bhalf_wr_res1[2*w+:2] = tad_res_bhalf_up(tad_opf_bload_wr_res[2*w+:2]);
    end

    // Read untag, word 8n+s by the select copy of stage s
    for (w = 0; w < WORDS; w = w + 1) begin : g_read
      wire [1:0] tad_res_bhalf_read = tad_opf_bbuf_rd_res[2*w+:2];
      assign tad_res_bhalf_b_res[2*w+:2] = tad_opf_skew_bsel_copy[w%TAD_STAGES]
          ? tad_res_bhalf_down(tad_res_bhalf_read) : tad_res_bhalf_read;
    end
  endgenerate

endmodule
