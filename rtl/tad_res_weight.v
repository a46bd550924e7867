// Transport check of the depthwise weight words, and the residue kept with
// every stored tap byte. The residue of the tap byte is taken from the checked
// word, so a fault in the byte select shows at the byte's own check. The
// sideband that steers the word (valid, half, channel and byte) is checked
// against the valid copy and parity that come with it.
module tad_res_weight (
    clk,
    rst_n,
    tad_ppu_weight_valid_s1,
    tad_ppu_weight_half_s1,
    tad_ppu_weight_ch_s1,
    tad_ppu_weight_byte_s1,
    tad_ppu_weight_word_s1,
    tad_opf_lane_w_res,
    tad_opf_lane_w_check,
    tad_ppu_weight_write0,
    tad_ppu_weight_write1,
    tad_res_st_invert,
    tad_ppu_weight0_res,
    tad_ppu_weight1_res,
    tad_ppu_weight_alm_transport,
    tad_ppu_weight_st_word
);

  `include "tad_defs.vh"

  localparam ELEM_RES_BITS = 16;

  input wire clk;
  input wire rst_n;
  input wire tad_ppu_weight_valid_s1;
  input wire tad_ppu_weight_half_s1;
  input wire [TAD_CH_BITS-1:0] tad_ppu_weight_ch_s1;
  input wire [1:0] tad_ppu_weight_byte_s1;
  input wire [31:0] tad_ppu_weight_word_s1;
  input wire [1:0] tad_opf_lane_w_res;
  input wire [1:0] tad_opf_lane_w_check;
  input wire [TAD_CHANNELS-1:0] tad_ppu_weight_write0;
  input wire [TAD_CHANNELS-1:0] tad_ppu_weight_write1;
  input wire tad_res_st_invert;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_weight0_res;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_weight1_res;
  output wire tad_ppu_weight_alm_transport;
  output wire tad_ppu_weight_st_word;

  // carried residue of the word
  reg [1:0] tad_ppu_weight_res_s1;

  always @(posedge clk) begin
    tad_ppu_weight_res_s1 <= tad_opf_lane_w_res;
  end

  // transport check and the residue of the tap byte
  // The self-test advances only the residue that goes into the compare.
  wire [1:0] tad_ppu_weight_compare_res;
  wire tad_ppu_weight_bad;
  wire [ELEM_RES_BITS-1:0] tad_ppu_weight_elem_res;
  wire [1:0] tad_ppu_weight_tap_res;

  assign tad_ppu_weight_compare_res = !tad_res_st_invert ? tad_ppu_weight_res_s1
      : (tad_ppu_weight_res_s1 == 2'd0) ? 2'd1
      : (tad_ppu_weight_res_s1 == 2'd1) ? 2'd2 : 2'd0;

  tad_res_chk u_chk (
      .tad_res_chk_word    (tad_ppu_weight_word_s1),
      .tad_res_chk_res     (tad_ppu_weight_compare_res),
      .tad_res_chk_int4    (1'b0),
      .tad_res_chk_signed  (1'b0),
      .tad_res_chk_mismatch(tad_ppu_weight_bad),
      .tad_res_chk_elem_res(tad_ppu_weight_elem_res)
  );

  assign tad_ppu_weight_tap_res = tad_ppu_weight_elem_res[tad_ppu_weight_byte_s1*4+:2];

  // sideband check, inverted by the self-test like the word check
  reg [1:0] tad_ppu_weight_check_s1;
  wire tad_ppu_weight_side_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_ppu_weight_check_s1 <= 2'd0;
    else tad_ppu_weight_check_s1 <= tad_opf_lane_w_check;
  end

  assign tad_ppu_weight_side_bad = (tad_ppu_weight_valid_s1 != tad_ppu_weight_check_s1[1])
      || (tad_ppu_weight_valid_s1 && ((^{tad_ppu_weight_half_s1, tad_ppu_weight_ch_s1,
          tad_ppu_weight_byte_s1} ^ tad_res_st_invert) != tad_ppu_weight_check_s1[0]));

  reg tad_ppu_weight_alm_s2;
  reg tad_ppu_weight_side_alm_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_weight_alm_s2 <= 1'b0;
      tad_ppu_weight_side_alm_s2 <= 1'b0;
    end else begin
      tad_ppu_weight_alm_s2 <= tad_ppu_weight_valid_s1 && tad_ppu_weight_bad;
      tad_ppu_weight_side_alm_s2 <= tad_ppu_weight_side_bad;
    end
  end

  // The self-test pulse needs both checks, so a blind one holds it low
  assign tad_ppu_weight_alm_transport = tad_ppu_weight_alm_s2 || tad_ppu_weight_side_alm_s2;
  assign tad_ppu_weight_st_word = tad_ppu_weight_alm_s2 && tad_ppu_weight_side_alm_s2;

  // residue storage beside the bytes
  reg [TAD_CHANNELS*2-1:0] tad_ppu_weight_byte0_res;
  reg [TAD_CHANNELS*2-1:0] tad_ppu_weight_byte1_res;

  genvar n;
  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_channel
      always @(posedge clk) begin
        if (tad_ppu_weight_write0[n]) begin
          tad_ppu_weight_byte0_res[n*2+:2] <= tad_ppu_weight_tap_res;
        end
        if (tad_ppu_weight_write1[n]) begin
          tad_ppu_weight_byte1_res[n*2+:2] <= tad_ppu_weight_tap_res;
        end
      end
    end
  endgenerate

  assign tad_ppu_weight0_res = tad_ppu_weight_byte0_res;
  assign tad_ppu_weight1_res = tad_ppu_weight_byte1_res;

endmodule
