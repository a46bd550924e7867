// Lane bus to the depthwise and element-wise lanes of tad_ppu. The sideband
// of a lane row is delayed from its issue cycle to TAD_SEED_LAT, where it
// meets the row words tapped from the skew lines and the seed of tad_acc.
module tad_opf_lane (
    clk,
    rst_n,
    tad_opf_issue_fire,
    tad_opf_issue_bsel,
    tad_opf_issue_lane_base,
    tad_opf_row_lane,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_skew_lane_row,
    tad_opf_skew_lane_res,
    tad_opf_lane_valid,
    tad_opf_lane_first,
    tad_opf_lane_last,
    tad_opf_lane_idx,
    tad_opf_lane_psel,
    tad_opf_lane_end,
    tad_opf_lane_wsel,
    tad_opf_lane_base,
    tad_opf_lane_row,
    tad_opf_lane_row_res
);

  `include "tad_defs.vh"

  localparam SIDE_BITS = TAD_ACC_AW + 5 + 5;

  input wire clk;
  input wire rst_n;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_bsel;
  input wire [4:0] tad_opf_issue_lane_base;
  input wire tad_opf_row_lane;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_psel;
  input wire tad_opf_row_end;
  input wire [TAD_ROW_BITS-1:0] tad_opf_skew_lane_row;
  input wire [15:0] tad_opf_skew_lane_res;
  output wire tad_opf_lane_valid;
  output wire tad_opf_lane_first;
  output wire tad_opf_lane_last;
  output wire [TAD_ACC_AW-1:0] tad_opf_lane_idx;
  output wire tad_opf_lane_psel;
  output wire tad_opf_lane_end;
  output wire tad_opf_lane_wsel;
  output wire [4:0] tad_opf_lane_base;
  output wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  output wire [15:0] tad_opf_lane_row_res;

  // Issue cycle fields of the row
  reg tad_opf_lane_wsel_s0;
  reg [4:0] tad_opf_lane_base_s0;

  // Delay to the seed cycle
  reg [TAD_SEED_LAT-1:0] tad_opf_lane_valid_line;
  reg [TAD_SEED_LAT*SIDE_BITS-1:0] tad_opf_lane_side_line;

  wire [SIDE_BITS-1:0] tad_opf_lane_side_s0;
  wire [SIDE_BITS-1:0] tad_opf_lane_side;

  always @(posedge clk) begin
    if (tad_opf_issue_fire) begin
      tad_opf_lane_wsel_s0 <= tad_opf_issue_bsel;
      tad_opf_lane_base_s0 <= tad_opf_issue_lane_base;
    end
  end

  assign tad_opf_lane_side_s0 = {
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_lane_wsel_s0,
    tad_opf_lane_base_s0
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_opf_lane_valid_line <= {TAD_SEED_LAT{1'b0}};
    else tad_opf_lane_valid_line <= {tad_opf_lane_valid_line[TAD_SEED_LAT-2:0], tad_opf_row_lane};
  end

  always @(posedge clk) begin
    tad_opf_lane_side_line <= {
      tad_opf_lane_side_line[(TAD_SEED_LAT-1)*SIDE_BITS-1:0], tad_opf_lane_side_s0
    };
  end

  assign tad_opf_lane_side = tad_opf_lane_side_line[TAD_SEED_LAT*SIDE_BITS-1-:SIDE_BITS];
  assign tad_opf_lane_valid = tad_opf_lane_valid_line[TAD_SEED_LAT-1];
  assign {tad_opf_lane_first, tad_opf_lane_last, tad_opf_lane_idx, tad_opf_lane_psel,
          tad_opf_lane_end, tad_opf_lane_wsel, tad_opf_lane_base} = tad_opf_lane_side;
  assign tad_opf_lane_row = tad_opf_skew_lane_row;
  assign tad_opf_lane_row_res = tad_opf_skew_lane_res;

endmodule
