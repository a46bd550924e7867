// Check of the lane bus sideband where the element lanes take it. The valid
// must match its copy in every cycle, and on a lane row the parity must match
// the first flag, row index, parameter half, end flag, weight half and byte
// offset. The self-test inverts the parity compare, so every lane row fails.
module tad_safe_lane_chk (
    clk,
    rst_n,
    tad_opf_lane_valid,
    tad_opf_lane_first,
    tad_opf_lane_last,
    tad_opf_lane_idx,
    tad_opf_lane_psel,
    tad_opf_lane_end,
    tad_opf_lane_wsel,
    tad_opf_lane_base,
    tad_opf_lane_check,
    tad_res_st_invert,
    tad_ppu_lane_side_bad_s2
);

  input wire clk;
  input wire rst_n;
  input wire tad_opf_lane_valid;
  input wire tad_opf_lane_first;
  input wire tad_opf_lane_last;
  input wire [7:0] tad_opf_lane_idx;
  input wire tad_opf_lane_psel;
  input wire tad_opf_lane_end;
  input wire tad_opf_lane_wsel;
  input wire [4:0] tad_opf_lane_base;
  input wire [1:0] tad_opf_lane_check;
  input wire tad_res_st_invert;
  output wire tad_ppu_lane_side_bad_s2;

  wire tad_safe_lane_par;
  wire tad_safe_lane_bad;

  assign tad_safe_lane_par = ^{
    tad_opf_lane_first,
    tad_opf_lane_last,
    tad_opf_lane_idx,
    tad_opf_lane_psel,
    tad_opf_lane_end,
    tad_opf_lane_wsel,
    tad_opf_lane_base
  };
  assign tad_safe_lane_bad = (tad_opf_lane_valid != tad_opf_lane_check[1])
      || (tad_opf_lane_valid
          && ((tad_safe_lane_par ^ tad_res_st_invert) != tad_opf_lane_check[0]));

  // Two registers put the result beside the row word checks of the lanes
  reg tad_safe_lane_bad_s1;
  reg tad_safe_lane_bad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_lane_bad_s1 <= 1'b0;
      tad_safe_lane_bad_s2 <= 1'b0;
    end else begin
      tad_safe_lane_bad_s1 <= tad_safe_lane_bad;
      tad_safe_lane_bad_s2 <= tad_safe_lane_bad_s1;
    end
  end

  assign tad_ppu_lane_side_bad_s2 = tad_safe_lane_bad_s2;

endmodule
