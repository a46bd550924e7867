// Valid nibbles of one operand row from the channels left in its chunk
module tad_opf_nibbles (
    tad_cmd_cfg_afmt,
    tad_opf_nibbles_left,
    tad_opf_nibbles_count
);

  `include "tad_defs.vh"

  input wire [3:0] tad_cmd_cfg_afmt;
  input wire [19:0] tad_opf_nibbles_left;
  output reg [6:0] tad_opf_nibbles_count;

  wire tad_opf_nibbles_int4;
  wire tad_opf_nibbles_half;
  wire [6:0] tad_opf_nibbles_elems;
  reg [6:0] tad_opf_nibbles_valid;

  assign tad_opf_nibbles_int4 = (tad_cmd_cfg_afmt == TAD_FMT_INT4);
  assign tad_opf_nibbles_half = (tad_cmd_cfg_afmt == TAD_FMT_BF16) || (tad_cmd_cfg_afmt == TAD_FMT_FP16);
  assign tad_opf_nibbles_elems = tad_opf_nibbles_int4 ? 7'd64 : tad_opf_nibbles_half ? 7'd16 : 7'd32;

  always @* begin
    tad_opf_nibbles_valid = tad_opf_nibbles_left[6:0];
    if (tad_opf_nibbles_left[19] || (tad_opf_nibbles_left == 20'd0)) begin
      tad_opf_nibbles_valid = 7'd0;
    end else if (tad_opf_nibbles_left >= {13'd0, tad_opf_nibbles_elems}) begin
      tad_opf_nibbles_valid = tad_opf_nibbles_elems;
    end

    tad_opf_nibbles_count = {tad_opf_nibbles_valid[5:0], 1'b0};
    if (tad_opf_nibbles_int4) begin
      tad_opf_nibbles_count = tad_opf_nibbles_valid;
    end else if (tad_opf_nibbles_half) begin
      tad_opf_nibbles_count = {tad_opf_nibbles_valid[4:0], 2'b00};
    end
  end

endmodule
