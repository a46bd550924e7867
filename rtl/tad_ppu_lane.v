// One requantization lane of the post-processor. The 32x16 product is formed
// from four byte slices of x, which are added in the next cycle. Rounding is
// folded into the shift: the product is shifted one place short of h, and a
// 13-bit increment then halves it, so no wide add follows the product. The
// last cycle adds the zero point, saturates and applies the activation.
// INT32 and float outputs run the same pipe with a scale of one and no
// shift, so the product residue check stays quiet and meaningful on every
// format. Float outputs take their value from tad_ppu_fp instead.
module tad_ppu_lane (
    clk,
    tad_ppu_cfg_pass,
    tad_ppu_cfg_int4,
    tad_ppu_cfg_osigned,
    tad_ppu_cfg_act,
    tad_ppu_cfg_ozp,
    tad_ppu_cfg_cmin,
    tad_ppu_cfg_cmax,
    tad_ppu_cfg_float,
    tad_ppu_cfg_ofmt,
    tad_ppu_cfg_fsat,
    tad_ppu_cfg_cmin_fp,
    tad_ppu_cfg_cmax_fp,
    tad_ppu_cfg_clamp_cross,
    tad_ppu_lane_x,
    tad_ppu_lane_x_res,
    tad_ppu_lane_scale,
    tad_ppu_lane_scale_res,
    tad_ppu_lane_shift,
    tad_res_st_invert,
    tad_ppu_lane_bad_s1,
    tad_ppu_lane_mul_bad_s4,
    tad_ppu_lane_y_s6
);

  `include "tad_defs.vh"

  localparam PART_BITS = 24;
  localparam TOP_PART_BITS = 24;

  localparam PRODUCT_BITS = 48;
  localparam SCALED_BITS = 49;
  localparam NARROW_BITS = 12;
  localparam WINDOW_BITS = 13;
  localparam OUT_BITS = 13;

  input wire clk;
  input wire tad_ppu_cfg_pass;
  input wire tad_ppu_cfg_int4;
  input wire tad_ppu_cfg_osigned;
  input wire [1:0] tad_ppu_cfg_act;
  input wire [7:0] tad_ppu_cfg_ozp;
  input wire [7:0] tad_ppu_cfg_cmin;
  input wire [7:0] tad_ppu_cfg_cmax;
  input wire tad_ppu_cfg_float;
  input wire [3:0] tad_ppu_cfg_ofmt;
  input wire tad_ppu_cfg_fsat;
  input wire [31:0] tad_ppu_cfg_cmin_fp;
  input wire [31:0] tad_ppu_cfg_cmax_fp;
  input wire tad_ppu_cfg_clamp_cross;
  input wire [31:0] tad_ppu_lane_x;
  input wire [1:0] tad_ppu_lane_x_res;
  input wire [15:0] tad_ppu_lane_scale;
  input wire [1:0] tad_ppu_lane_scale_res;
  input wire [5:0] tad_ppu_lane_shift;
  input wire tad_res_st_invert;
  output wire tad_ppu_lane_bad_s1;
  output wire tad_ppu_lane_mul_bad_s4;
  output wire [31:0] tad_ppu_lane_y_s6;

  // s1 input register
  reg [31:0] tad_ppu_lane_x_s1;
  reg [15:0] tad_ppu_lane_scale_s1;
  reg [ 5:0] tad_ppu_lane_shift_s1;

  always @(posedge clk) begin
    tad_ppu_lane_x_s1 <= tad_ppu_lane_x;
    tad_ppu_lane_scale_s1 <= tad_ppu_cfg_pass ? 16'd1 : tad_ppu_lane_scale;
    tad_ppu_lane_shift_s1 <= tad_ppu_cfg_pass ? 6'd0 : tad_ppu_lane_shift;
  end

  // s2 products of the bytes of x
  // Byte slices keep each multiply to 8x16 bits. With 12-bit slices the
  // lowest product was the lane's longest path on the large build.
  reg [PART_BITS-1:0] tad_ppu_lane_part0_s2;
  reg [PART_BITS-1:0] tad_ppu_lane_part1_s2;
  reg [PART_BITS-1:0] tad_ppu_lane_part2_s2;
  reg signed [TOP_PART_BITS-1:0] tad_ppu_lane_part3_s2;
  reg [5:0] tad_ppu_lane_shift_s2;

  always @(posedge clk) begin
    tad_ppu_lane_part0_s2 <= tad_ppu_lane_x_s1[7:0] * tad_ppu_lane_scale_s1;
    tad_ppu_lane_part1_s2 <= tad_ppu_lane_x_s1[15:8] * tad_ppu_lane_scale_s1;
    tad_ppu_lane_part2_s2 <= tad_ppu_lane_x_s1[23:16] * tad_ppu_lane_scale_s1;
    tad_ppu_lane_part3_s2 <= $signed(
        tad_ppu_lane_x_s1[31:24]
    ) * $signed(
        {1'b0, tad_ppu_lane_scale_s1}
    );
    tad_ppu_lane_shift_s2 <= tad_ppu_lane_shift_s1;
  end

  // s3 product
  wire [PRODUCT_BITS-9:0] tad_ppu_lane_p_upper;
  reg signed [PRODUCT_BITS-1:0] tad_ppu_lane_p_s3;
  reg [5:0] tad_ppu_lane_shift_s3;

  assign tad_ppu_lane_p_upper = {24'd0, tad_ppu_lane_part0_s2[PART_BITS-1:8]}
      + {16'd0, tad_ppu_lane_part1_s2}
      + {8'd0, tad_ppu_lane_part2_s2, 8'd0}
      + {tad_ppu_lane_part3_s2, 16'd0};

  always @(posedge clk) begin
    tad_ppu_lane_p_s3 <= {tad_ppu_lane_p_upper, tad_ppu_lane_part0_s2[7:0]};
    tad_ppu_lane_shift_s3 <= tad_ppu_lane_shift_s2;
  end

  // residue checks
  // The product check flop leaves tad_res_requant on a net of its own, which
  // is the place to blind it from the testbench.
  wire tad_ppu_lane_bad_q_s1;
  wire tad_ppu_lane_mul_bad_q_s4;

  tad_res_requant u_res (
      .clk                       (clk),
      .tad_ppu_cfg_pass          (tad_ppu_cfg_pass),
      .tad_ppu_lane_x            (tad_ppu_lane_x),
      .tad_ppu_lane_x_res        (tad_ppu_lane_x_res),
      .tad_ppu_lane_scale_res    (tad_ppu_lane_scale_res),
      .tad_ppu_lane_p_s3         (tad_ppu_lane_p_s3),
      .tad_res_st_invert         (tad_res_st_invert),
      .tad_res_requant_bad_s1    (tad_ppu_lane_bad_q_s1),
      .tad_res_requant_mul_bad_s4(tad_ppu_lane_mul_bad_q_s4)
  );

  assign tad_ppu_lane_bad_s1 = tad_ppu_lane_bad_q_s1;
  assign tad_ppu_lane_mul_bad_s4 = tad_ppu_lane_mul_bad_q_s4;

  // s4 shift by h - 1
  // The product gets one extra low bit before the shift, so a shift of zero
  // leaves twice the product and the halving in s5 undoes it without rounding.
  reg signed [SCALED_BITS-1:0] tad_ppu_lane_scaled_s4;
  reg tad_ppu_lane_round_s4;

  always @(posedge clk) begin
    tad_ppu_lane_scaled_s4 <= $signed({tad_ppu_lane_p_s3, 1'b0}) >>> tad_ppu_lane_shift_s3;
    tad_ppu_lane_round_s4  <= tad_ppu_lane_shift_s3 != 6'd0;
  end

  // s5 round, halve and clamp to 12 bits
  // The clamp keeps every saturation result because the zero point lies
  // within [-128, 255]. Only the low 13 bits are added. The value fits the
  // window when the bits above it, plus the carry out, match the window sign.
  wire [WINDOW_BITS:0] tad_ppu_lane_window;
  wire tad_ppu_lane_window_carry;
  wire tad_ppu_lane_upper_zero;
  wire tad_ppu_lane_upper_ones;
  wire tad_ppu_lane_fits;
  wire tad_ppu_lane_r_high;
  wire tad_ppu_lane_r_low;
  reg [31:0] tad_ppu_lane_r_s5;

  assign tad_ppu_lane_window = {1'b0, tad_ppu_lane_scaled_s4[WINDOW_BITS-1:0]}
      + {{WINDOW_BITS{1'b0}}, tad_ppu_lane_round_s4};
  assign tad_ppu_lane_window_carry = tad_ppu_lane_window[WINDOW_BITS];
  assign tad_ppu_lane_upper_zero = ~|tad_ppu_lane_scaled_s4[SCALED_BITS-1:WINDOW_BITS];
  assign tad_ppu_lane_upper_ones = &tad_ppu_lane_scaled_s4[SCALED_BITS-1:WINDOW_BITS];
  assign tad_ppu_lane_fits = tad_ppu_lane_window_carry ? tad_ppu_lane_upper_ones
      : tad_ppu_lane_window[WINDOW_BITS-1] ? tad_ppu_lane_upper_ones : tad_ppu_lane_upper_zero;
  assign tad_ppu_lane_r_high = !tad_ppu_lane_fits && !tad_ppu_lane_scaled_s4[SCALED_BITS-1];
  assign tad_ppu_lane_r_low = !tad_ppu_lane_fits && tad_ppu_lane_scaled_s4[SCALED_BITS-1];

  always @(posedge clk) begin
    if (tad_ppu_cfg_pass) begin
      tad_ppu_lane_r_s5 <= tad_ppu_lane_scaled_s4[32:1];
    end else if (tad_ppu_lane_r_high) begin
      tad_ppu_lane_r_s5 <= 32'd2047;
    end else if (tad_ppu_lane_r_low) begin
      tad_ppu_lane_r_s5 <= -32'sd2048;
    end else begin
      tad_ppu_lane_r_s5 <= {
        {(32 - NARROW_BITS) {tad_ppu_lane_window[WINDOW_BITS-1]}},
        tad_ppu_lane_window[WINDOW_BITS-1:1]
      };
    end
  end

  // s6 zero point, saturation and activation
  wire signed [OUT_BITS-1:0] tad_ppu_lane_zp;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_cmin;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_cmax;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_sat_min;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_sat_max;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_y0;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_y1;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_y2;
  wire signed [OUT_BITS-1:0] tad_ppu_lane_y3;
  reg [31:0] tad_ppu_lane_y_q_s6;

  assign tad_ppu_lane_zp = tad_ppu_cfg_osigned ? {{(OUT_BITS - 8) {tad_ppu_cfg_ozp[7]}}, tad_ppu_cfg_ozp}
      : {{(OUT_BITS - 8) {1'b0}}, tad_ppu_cfg_ozp};
  assign tad_ppu_lane_cmin = tad_ppu_cfg_osigned ? {{(OUT_BITS - 8) {tad_ppu_cfg_cmin[7]}}, tad_ppu_cfg_cmin}
      : {{(OUT_BITS - 8) {1'b0}}, tad_ppu_cfg_cmin};
  assign tad_ppu_lane_cmax = tad_ppu_cfg_osigned ? {{(OUT_BITS - 8) {tad_ppu_cfg_cmax[7]}}, tad_ppu_cfg_cmax}
      : {{(OUT_BITS - 8) {1'b0}}, tad_ppu_cfg_cmax};

  assign tad_ppu_lane_sat_min = !tad_ppu_cfg_osigned ? 13'sd0 : tad_ppu_cfg_int4 ? -13'sd8 : -13'sd128;
  assign tad_ppu_lane_sat_max = tad_ppu_cfg_int4 ? (tad_ppu_cfg_osigned ? 13'sd7 : 13'sd15)
      : (tad_ppu_cfg_osigned ? 13'sd127 : 13'sd255);

  assign tad_ppu_lane_y0 = $signed(tad_ppu_lane_r_s5[OUT_BITS-1:0]) + tad_ppu_lane_zp;
  assign tad_ppu_lane_y1 = (tad_ppu_lane_y0 < tad_ppu_lane_sat_min) ? tad_ppu_lane_sat_min
      : (tad_ppu_lane_y0 > tad_ppu_lane_sat_max) ? tad_ppu_lane_sat_max : tad_ppu_lane_y0;

  // ReLU floors at the zero point, clamp floors at cmin first
  assign tad_ppu_lane_y2 = (tad_ppu_cfg_act == TAD_ACT_RELU) ? ((tad_ppu_lane_y1 < tad_ppu_lane_zp) ? tad_ppu_lane_zp : tad_ppu_lane_y1)
      : (tad_ppu_cfg_act == TAD_ACT_CLAMP) ? ((tad_ppu_lane_y1 < tad_ppu_lane_cmin) ? tad_ppu_lane_cmin : tad_ppu_lane_y1)
      : tad_ppu_lane_y1;
  assign tad_ppu_lane_y3 = ((tad_ppu_cfg_act == TAD_ACT_CLAMP) && (tad_ppu_lane_y2 > tad_ppu_lane_cmax)) ? tad_ppu_lane_cmax
      : tad_ppu_lane_y2;

  // float path
  wire [31:0] tad_ppu_lane_fp_y_s5;

  tad_ppu_fp u_fp (
      .clk                    (clk),
      .tad_ppu_cfg_ofmt       (tad_ppu_cfg_ofmt),
      .tad_ppu_cfg_fsat       (tad_ppu_cfg_fsat),
      .tad_ppu_cfg_act        (tad_ppu_cfg_act),
      .tad_ppu_cfg_cmin_fp    (tad_ppu_cfg_cmin_fp),
      .tad_ppu_cfg_cmax_fp    (tad_ppu_cfg_cmax_fp),
      .tad_ppu_cfg_clamp_cross(tad_ppu_cfg_clamp_cross),
      .tad_ppu_fp_x_s1        (tad_ppu_lane_x_s1),
      .tad_ppu_fp_y_s5        (tad_ppu_lane_fp_y_s5)
  );

  always @(posedge clk) begin
    if (tad_ppu_cfg_float) begin
      tad_ppu_lane_y_q_s6 <= tad_ppu_lane_fp_y_s5;
    end else if (tad_ppu_cfg_pass) begin
      tad_ppu_lane_y_q_s6 <= ((tad_ppu_cfg_act == TAD_ACT_RELU) && tad_ppu_lane_r_s5[31]) ? 32'd0 : tad_ppu_lane_r_s5;
    end else begin
      tad_ppu_lane_y_q_s6 <= {{(32 - OUT_BITS) {tad_ppu_lane_y3[OUT_BITS-1]}}, tad_ppu_lane_y3};
    end
  end

  assign tad_ppu_lane_y_s6 = tad_ppu_lane_y_q_s6;

endmodule
