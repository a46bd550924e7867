// Depthwise tap weights, two halves of one byte per channel. A weight word is
// registered, and its tap byte written the next cycle. tad_res_weight checks
// the word and keeps the residue of every stored byte.
module tad_ppu_weight (
    clk,
    rst_n,
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_lane_w_word,
    tad_opf_lane_w_res,
    tad_opf_lane_w_check,
    tad_res_st_invert,
    tad_ppu_weight0,
    tad_ppu_weight0_res,
    tad_ppu_weight1,
    tad_ppu_weight1_res,
    tad_ppu_weight_alm_transport,
    tad_ppu_weight_st_word
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tad_opf_lane_w_valid;
  input wire tad_opf_lane_w_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  input wire [1:0] tad_opf_lane_w_byte;
  input wire [31:0] tad_opf_lane_w_word;
  input wire [1:0] tad_opf_lane_w_res;
  input wire [1:0] tad_opf_lane_w_check;
  input wire tad_res_st_invert;
  output wire [TAD_CHANNELS*8-1:0] tad_ppu_weight0;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_weight0_res;
  output wire [TAD_CHANNELS*8-1:0] tad_ppu_weight1;
  output wire [TAD_CHANNELS*2-1:0] tad_ppu_weight1_res;
  output wire tad_ppu_weight_alm_transport;
  output wire tad_ppu_weight_st_word;

  // load register
  reg tad_ppu_weight_valid_s1;
  reg tad_ppu_weight_half_s1;
  reg [TAD_CH_BITS-1:0] tad_ppu_weight_ch_s1;
  reg [1:0] tad_ppu_weight_byte_s1;
  reg [31:0] tad_ppu_weight_word_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_weight_valid_s1 <= 1'b0;
      tad_ppu_weight_half_s1  <= 1'b0;
      tad_ppu_weight_ch_s1    <= {TAD_CH_BITS{1'b0}};
      tad_ppu_weight_byte_s1  <= 2'd0;
    end else begin
      tad_ppu_weight_valid_s1 <= tad_opf_lane_w_valid;
      tad_ppu_weight_half_s1  <= tad_opf_lane_w_half;
      tad_ppu_weight_ch_s1    <= tad_opf_lane_w_ch;
      tad_ppu_weight_byte_s1  <= tad_opf_lane_w_byte;
    end
  end

  always @(posedge clk) begin
    tad_ppu_weight_word_s1 <= tad_opf_lane_w_word;
  end

  // tap byte
  wire [7:0] tad_ppu_weight_tap;

  assign tad_ppu_weight_tap = tad_ppu_weight_word_s1[tad_ppu_weight_byte_s1*8+:8];

  // byte storage
  reg  [TAD_CHANNELS*8-1:0] tad_ppu_weight_byte0;
  reg  [TAD_CHANNELS*8-1:0] tad_ppu_weight_byte1;
  wire [  TAD_CHANNELS-1:0] tad_ppu_weight_write0;
  wire [  TAD_CHANNELS-1:0] tad_ppu_weight_write1;

  genvar n;
  generate
    for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_channel
      wire tad_ppu_weight_hit;

      assign tad_ppu_weight_hit = tad_ppu_weight_valid_s1 && (tad_ppu_weight_ch_s1 == n);
      assign tad_ppu_weight_write0[n] = tad_ppu_weight_hit && !tad_ppu_weight_half_s1;
      assign tad_ppu_weight_write1[n] = tad_ppu_weight_hit && tad_ppu_weight_half_s1;

      always @(posedge clk) begin
        if (tad_ppu_weight_write0[n]) begin
          tad_ppu_weight_byte0[n*8+:8] <= tad_ppu_weight_tap;
        end
        if (tad_ppu_weight_write1[n]) begin
          tad_ppu_weight_byte1[n*8+:8] <= tad_ppu_weight_tap;
        end
      end
    end
  endgenerate

  assign tad_ppu_weight0 = tad_ppu_weight_byte0;
  assign tad_ppu_weight1 = tad_ppu_weight_byte1;

  // transport check and residue storage
  tad_res_weight u_res (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .tad_ppu_weight_valid_s1     (tad_ppu_weight_valid_s1),
      .tad_ppu_weight_half_s1      (tad_ppu_weight_half_s1),
      .tad_ppu_weight_ch_s1        (tad_ppu_weight_ch_s1),
      .tad_ppu_weight_byte_s1      (tad_ppu_weight_byte_s1),
      .tad_ppu_weight_word_s1      (tad_ppu_weight_word_s1),
      .tad_opf_lane_w_res          (tad_opf_lane_w_res),
      .tad_opf_lane_w_check        (tad_opf_lane_w_check),
      .tad_ppu_weight_write0       (tad_ppu_weight_write0),
      .tad_ppu_weight_write1       (tad_ppu_weight_write1),
      .tad_res_st_invert           (tad_res_st_invert),
      .tad_ppu_weight0_res         (tad_ppu_weight0_res),
      .tad_ppu_weight1_res         (tad_ppu_weight1_res),
      .tad_ppu_weight_alm_transport(tad_ppu_weight_alm_transport),
      .tad_ppu_weight_st_word      (tad_ppu_weight_st_word)
  );

endmodule
