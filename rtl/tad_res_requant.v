// Residue checks of one requantization lane. The residue that came with x is
// checked against x at the lane input, and the residue of x times the scale
// is predicted there and carried beside the product pipe. The lane hands us
// its product register, whose residue is compared with the prediction.
module tad_res_requant (
    clk,
    tad_ppu_cfg_pass,
    tad_ppu_lane_x,
    tad_ppu_lane_x_res,
    tad_ppu_lane_scale_res,
    tad_ppu_lane_p_s3,
    tad_res_st_invert,
    tad_res_requant_bad_s1,
    tad_res_requant_mul_bad_s4
);

  localparam PRODUCT_BITS = 48;

  input wire clk;
  input wire tad_ppu_cfg_pass;
  input wire [31:0] tad_ppu_lane_x;
  input wire [1:0] tad_ppu_lane_x_res;
  input wire [1:0] tad_ppu_lane_scale_res;
  input wire [PRODUCT_BITS-1:0] tad_ppu_lane_p_s3;
  input wire tad_res_st_invert;
  output wire tad_res_requant_bad_s1;
  output wire tad_res_requant_mul_bad_s4;

  // residue arithmetic
  function [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  function [1:0] mod3_mul;
    input [1:0] a;
    input [1:0] b;
    begin
      if (a == 2'd0 || b == 2'd0) begin
        mod3_mul = 2'd0;
      end else if (a == b) begin
        mod3_mul = 2'd1;
      end else begin
        mod3_mul = 2'd2;
      end
    end
  endfunction

  // A negative two's complement word reads as value + 2^32 and 2^32 is 1
  // mod 3, so the sign bit is subtracted to get the residue of the signed
  // value. The same holds for the 48-bit product.
  wire [1:0] tad_ppu_lane_x_signed_res;
  wire [1:0] tad_ppu_lane_pred;
  wire [1:0] tad_ppu_lane_x_gen;

  assign tad_ppu_lane_x_signed_res = mod3_add(tad_ppu_lane_x_res, tad_ppu_lane_x[31] ? 2'd2 : 2'd0);
  assign tad_ppu_lane_pred = mod3_mul(
      tad_ppu_lane_x_signed_res, tad_ppu_cfg_pass ? 2'd1 : tad_ppu_lane_scale_res
  );

  tad_res_gen u_x_res (
      .tad_res_word   (tad_ppu_lane_x),
      .tad_res_gen_res(tad_ppu_lane_x_gen)
  );

  // s1 transport check and the predicted product residue
  reg [1:0] tad_ppu_lane_pred_s1;
  reg tad_ppu_lane_bad_q_s1;

  always @(posedge clk) begin
    tad_ppu_lane_pred_s1  <= tad_ppu_lane_pred;
    tad_ppu_lane_bad_q_s1 <= tad_ppu_lane_x_gen != tad_ppu_lane_x_res;
  end

  assign tad_res_requant_bad_s1 = tad_ppu_lane_bad_q_s1;

  // prediction beside the s2 and s3 product registers
  reg [1:0] tad_ppu_lane_pred_s2;
  reg [1:0] tad_ppu_lane_pred_s3;

  always @(posedge clk) begin
    tad_ppu_lane_pred_s2 <= tad_ppu_lane_pred_s1;
    tad_ppu_lane_pred_s3 <= tad_ppu_lane_pred_s2;
  end

  // product residue check
  wire [1:0] tad_ppu_lane_p_lo_res;
  wire [1:0] tad_ppu_lane_p_hi_res;
  wire [1:0] tad_ppu_lane_p_res;

  tad_res_gen u_p_lo_res (
      .tad_res_word   (tad_ppu_lane_p_s3[31:0]),
      .tad_res_gen_res(tad_ppu_lane_p_lo_res)
  );

  tad_res_gen u_p_hi_res (
      .tad_res_word   ({16'd0, tad_ppu_lane_p_s3[47:32]}),
      .tad_res_gen_res(tad_ppu_lane_p_hi_res)
  );

  assign tad_ppu_lane_p_res = mod3_add(
      mod3_add(tad_ppu_lane_p_lo_res, tad_ppu_lane_p_hi_res), tad_ppu_lane_p_s3[47] ? 2'd2 : 2'd0
  );

  // s4 product check
  reg tad_ppu_lane_mul_bad_q_s4;
  wire [1:0] tad_ppu_lane_advanced_s3;
  wire [1:0] tad_ppu_lane_compare_s3;

  // The self-test advances the compared prediction by one
  assign tad_ppu_lane_advanced_s3 = mod3_add(tad_ppu_lane_pred_s3, 2'd1);
  assign tad_ppu_lane_compare_s3 = tad_res_st_invert ? tad_ppu_lane_advanced_s3
                                                     : tad_ppu_lane_pred_s3;

  always @(posedge clk) begin
    tad_ppu_lane_mul_bad_q_s4 <= tad_ppu_lane_p_res != tad_ppu_lane_compare_s3;
  end

  assign tad_res_requant_mul_bad_s4 = tad_ppu_lane_mul_bad_q_s4;

endmodule
