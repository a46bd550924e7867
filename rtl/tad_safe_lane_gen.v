// Check bits of the lane bus and the lane weight bus. Each bus gets a copy of
// its valid and the parity of the sideband fields that steer its data. The
// lane bus parity is formed where the fields are made (the weight half and
// byte offset at the issue fire, the row fields at the issue cycle) and
// carried to TAD_SEED_LAT on delay registers of its own, so the sideband
// registers of tad_opf_lane and the bus into tad_ppu are both covered.
module tad_safe_lane_gen (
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
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_lane_check,
    tad_opf_lane_w_check
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  // issue fire and the row sideband of the issue cycle
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_bsel;
  input wire [4:0] tad_opf_issue_lane_base;
  input wire tad_opf_row_lane;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_psel;
  input wire tad_opf_row_end;
  // lane weight bus from the B loader's output registers
  input wire tad_opf_lane_w_valid;
  input wire tad_opf_lane_w_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  input wire [1:0] tad_opf_lane_w_byte;
  // {valid, parity} at TAD_SEED_LAT, and of the weight bus
  output wire [1:0] tad_opf_lane_check;
  output wire [1:0] tad_opf_lane_w_check;

  // weight half and byte offset, taken at the fire as tad_opf_lane takes them
  reg tad_safe_lane_fire_par_s0;

  always @(posedge clk) begin
    if (tad_opf_issue_fire) begin
      tad_safe_lane_fire_par_s0 <= ^{tad_opf_issue_bsel, tad_opf_issue_lane_base};
    end
  end

  wire tad_safe_lane_par_s0;

  assign tad_safe_lane_par_s0 = tad_safe_lane_fire_par_s0 ^ (^{
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end
  });

  // delay to the seed cycle
  reg [TAD_SEED_LAT-1:0] tad_safe_lane_valid_line;
  reg [TAD_SEED_LAT-1:0] tad_safe_lane_par_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_safe_lane_valid_line <= {TAD_SEED_LAT{1'b0}};
    else tad_safe_lane_valid_line <= {tad_safe_lane_valid_line[TAD_SEED_LAT-2:0], tad_opf_row_lane};
  end

  always @(posedge clk) begin
    tad_safe_lane_par_line <= {tad_safe_lane_par_line[TAD_SEED_LAT-2:0], tad_safe_lane_par_s0};
  end

  assign tad_opf_lane_check = {
    tad_safe_lane_valid_line[TAD_SEED_LAT-1], tad_safe_lane_par_line[TAD_SEED_LAT-1]
  };

  // The weight bus fields leave the B loader's registers, whose upsets its
  // lockstep copy sees, so the parity starts there.
  assign tad_opf_lane_w_check = {
    tad_opf_lane_w_valid, ^{tad_opf_lane_w_half, tad_opf_lane_w_ch, tad_opf_lane_w_byte}
  };

endmodule
