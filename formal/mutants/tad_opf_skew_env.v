// Skew lines with the select copy seen as the stages see it. A stage takes
// its B word and residue only while its stage valid is asserted (tad_mac
// registers them under tad_mac_in_valid, which tad_array drives from
// tad_opf_stage_valid), so the copy is compared only in those cycles.
module tad_opf_skew_env (
    clk,
    rst_n,
    tad_opf_issue_fire,
    tad_opf_issue_lane,
    tad_opf_issue_bsel,
    tad_opf_stage_valid,
    tad_opf_skew_bsel,
    tad_opf_skew_bsel_taken
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_lane;
  input wire tad_opf_issue_bsel;
  output wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  output wire [TAD_STAGES-1:0] tad_opf_skew_bsel;
  output wire [TAD_STAGES-1:0] tad_opf_skew_bsel_taken;

  wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;

  tad_opf_skew u_skew (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_opf_issue_fire    (tad_opf_issue_fire),
      .tad_opf_issue_lane    (tad_opf_issue_lane),
      .tad_opf_issue_bsel    (tad_opf_issue_bsel),
      .tad_opf_aret_head     ({TAD_ROW_BITS{1'b0}}),
      .tad_opf_aret_head_res (16'd0),
      .tad_opf_stage_valid   (tad_opf_stage_valid),
      .tad_opf_skew_bsel     (tad_opf_skew_bsel),
      .tad_opf_skew_bsel_copy(tad_opf_skew_bsel_copy),
      .tad_opf_a_word        (),
      .tad_opf_a_res         (),
      .tad_opf_skew_lane_row (),
      .tad_opf_skew_lane_res ()
  );

  assign tad_opf_skew_bsel_taken = tad_opf_skew_bsel_copy & tad_opf_stage_valid;

endmodule
