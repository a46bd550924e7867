// Float path of one post-processor lane. The FP32 sum gets its activation,
// then is converted to the output format with round to nearest even: we
// work out the target exponent and right shift, shift the significand with
// guard and sticky bits, and add the rounding increment to the packed
// exponent and fraction, so a carry moves into the exponent by itself.
module tad_ppu_fp (
    clk,
    tad_ppu_cfg_ofmt,
    tad_ppu_cfg_fsat,
    tad_ppu_cfg_act,
    tad_ppu_cfg_cmin_fp,
    tad_ppu_cfg_cmax_fp,
    tad_ppu_cfg_clamp_cross,
    tad_ppu_fp_x_s1,
    tad_ppu_fp_y_s5
);

  `include "tad_defs.vh"

  localparam CODE_BITS = 32;
  localparam SHIFT_BITS = 5;
  localparam [SHIFT_BITS-1:0] SHIFT_MAX = 5'd31;

  input wire clk;
  input wire [3:0] tad_ppu_cfg_ofmt;
  input wire tad_ppu_cfg_fsat;
  input wire [1:0] tad_ppu_cfg_act;
  input wire [31:0] tad_ppu_cfg_cmin_fp;
  input wire [31:0] tad_ppu_cfg_cmax_fp;
  input wire tad_ppu_cfg_clamp_cross;
  input wire [31:0] tad_ppu_fp_x_s1;
  output wire [31:0] tad_ppu_fp_y_s5;

  // Numeric a < b of two FP32 values that are not NaN; -0 equals +0
  function less_than;
    input [31:0] a;
    input [31:0] b;
    reg both_zero;
    begin
      both_zero = (a[30:0] == 31'd0) && (b[30:0] == 31'd0);
      if (a[31] != b[31]) begin
        less_than = a[31] && !both_zero;
      end else if (!a[31]) begin
        less_than = a[30:0] < b[30:0];
      end else begin
        less_than = a[30:0] > b[30:0];
      end
    end
  endfunction

  // output format constants
  reg [4:0] tad_ppu_fp_mbits;
  reg [7:0] tad_ppu_fp_bias;
  reg [CODE_BITS-1:0] tad_ppu_fp_max_code;
  reg [CODE_BITS-1:0] tad_ppu_fp_inf_code;
  reg [31:0] tad_ppu_fp_nan_code;
  reg [5:0] tad_ppu_fp_sign_bit;
  reg tad_ppu_fp_sat;

  always @* begin
    tad_ppu_fp_sat = tad_ppu_cfg_fsat;
    case (tad_ppu_cfg_ofmt)
      TAD_FMT_BF16: begin
        tad_ppu_fp_mbits = 5'd7;
        tad_ppu_fp_bias = 8'd127;
        tad_ppu_fp_max_code = 32'h0000_7F7F;
        tad_ppu_fp_inf_code = 32'h0000_7F80;
        tad_ppu_fp_nan_code = {16'd0, TAD_BF16_QNAN};
        tad_ppu_fp_sign_bit = 6'd15;
      end
      TAD_FMT_FP16: begin
        tad_ppu_fp_mbits = 5'd10;
        tad_ppu_fp_bias = 8'd15;
        tad_ppu_fp_max_code = 32'h0000_7BFF;
        tad_ppu_fp_inf_code = 32'h0000_7C00;
        tad_ppu_fp_nan_code = {16'd0, TAD_FP16_QNAN};
        tad_ppu_fp_sign_bit = 6'd15;
      end
      TAD_FMT_E4M3: begin
        tad_ppu_fp_mbits = 5'd3;
        tad_ppu_fp_bias = 8'd7;
        tad_ppu_fp_max_code = 32'h0000_007E;
        tad_ppu_fp_nan_code = {24'd0, TAD_E4M3_QNAN};
        tad_ppu_fp_sign_bit = 6'd7;
        // no infinity, so an overflow saturates to 448 either way
        tad_ppu_fp_inf_code = 32'h0000_007E;
      end
      TAD_FMT_E5M2: begin
        tad_ppu_fp_mbits = 5'd2;
        tad_ppu_fp_bias = 8'd15;
        tad_ppu_fp_max_code = 32'h0000_007B;
        tad_ppu_fp_inf_code = 32'h0000_007C;
        tad_ppu_fp_nan_code = {24'd0, TAD_E5M2_QNAN};
        tad_ppu_fp_sign_bit = 6'd7;
      end
      // FP32 runs the same path with nothing to round, and passes an
      // infinity through whatever the saturate bit says
      default: begin
        tad_ppu_fp_mbits = 5'd23;
        tad_ppu_fp_bias = 8'd127;
        tad_ppu_fp_max_code = 32'h7F7F_FFFF;
        tad_ppu_fp_inf_code = 32'h7F80_0000;
        tad_ppu_fp_nan_code = TAD_FP32_QNAN;
        tad_ppu_fp_sign_bit = 6'd31;
        tad_ppu_fp_sat = 1'b0;
      end
    endcase
  end

  // s2 activation
  wire tad_ppu_fp_x_nan;
  wire tad_ppu_fp_x_positive;
  wire tad_ppu_fp_below_min;
  wire tad_ppu_fp_above_max;
  reg [31:0] tad_ppu_fp_a_s2;

  assign tad_ppu_fp_x_nan = (tad_ppu_fp_x_s1[30:23] == 8'hFF) && (tad_ppu_fp_x_s1[22:0] != 23'd0);
  assign tad_ppu_fp_x_positive = !tad_ppu_fp_x_s1[31] && (tad_ppu_fp_x_s1[30:0] != 31'd0);
  assign tad_ppu_fp_below_min = less_than(tad_ppu_fp_x_s1, tad_ppu_cfg_cmin_fp);
  assign tad_ppu_fp_above_max = less_than(tad_ppu_cfg_cmax_fp, tad_ppu_fp_x_s1);

  // With cmin above cmax every value ends at cmax, as min(max(x, cmin), cmax) gives
  always @(posedge clk) begin
    if (tad_ppu_fp_x_nan) begin
      tad_ppu_fp_a_s2 <= tad_ppu_fp_x_s1;
    end else if (tad_ppu_cfg_act == TAD_ACT_RELU) begin
      tad_ppu_fp_a_s2 <= tad_ppu_fp_x_positive ? tad_ppu_fp_x_s1 : 32'd0;
    end else if (tad_ppu_cfg_act == TAD_ACT_CLAMP) begin
      if (tad_ppu_fp_below_min) begin
        tad_ppu_fp_a_s2 <= tad_ppu_cfg_clamp_cross ? tad_ppu_cfg_cmax_fp : tad_ppu_cfg_cmin_fp;
      end else if (tad_ppu_fp_above_max) begin
        tad_ppu_fp_a_s2 <= tad_ppu_cfg_cmax_fp;
      end else begin
        tad_ppu_fp_a_s2 <= tad_ppu_fp_x_s1;
      end
    end else begin
      tad_ppu_fp_a_s2 <= tad_ppu_fp_x_s1;
    end
  end

  // s3 target exponent and shift
  // te is the biased exponent in the output format. At te of 1 or more the
  // value is normal there; below that the shift grows by 1 - te and the
  // result is a subnormal or zero.
  wire [7:0] tad_ppu_fp_exp;
  wire [8:0] tad_ppu_fp_exp_eff;
  wire signed [10:0] tad_ppu_fp_te;
  wire tad_ppu_fp_normal;
  wire [10:0] tad_ppu_fp_under;
  wire [10:0] tad_ppu_fp_shift_full;
  reg [23:0] tad_ppu_fp_sig_s3;
  reg [SHIFT_BITS-1:0] tad_ppu_fp_shift_s3;
  reg [9:0] tad_ppu_fp_base_s3;
  reg tad_ppu_fp_sign_s3;
  reg tad_ppu_fp_nan_s3;

  assign tad_ppu_fp_exp = tad_ppu_fp_a_s2[30:23];
  assign tad_ppu_fp_exp_eff = (tad_ppu_fp_exp == 8'd0) ? 9'd1 : {1'b0, tad_ppu_fp_exp};
  assign tad_ppu_fp_te = {2'b00, tad_ppu_fp_exp_eff} + {3'b000, tad_ppu_fp_bias} - 11'd127;
  assign tad_ppu_fp_normal = tad_ppu_fp_te > 11'sd0;
  assign tad_ppu_fp_under = 11'd1 - tad_ppu_fp_te;
  assign tad_ppu_fp_shift_full = (11'd23 - {6'd0, tad_ppu_fp_mbits})
      + (tad_ppu_fp_normal ? 11'd0 : tad_ppu_fp_under);

  always @(posedge clk) begin
    tad_ppu_fp_sig_s3 <= {tad_ppu_fp_exp != 8'd0, tad_ppu_fp_a_s2[22:0]};
    tad_ppu_fp_shift_s3 <= (tad_ppu_fp_shift_full > {6'd0, SHIFT_MAX}) ? SHIFT_MAX
        : tad_ppu_fp_shift_full[SHIFT_BITS-1:0];
    tad_ppu_fp_base_s3 <= tad_ppu_fp_normal ? tad_ppu_fp_te[9:0] - 10'd1 : 10'd0;
    tad_ppu_fp_sign_s3 <= tad_ppu_fp_a_s2[31];
    tad_ppu_fp_nan_s3 <= (tad_ppu_fp_exp == 8'hFF) && (tad_ppu_fp_a_s2[22:0] != 23'd0);
  end

  // s4 significand shift, guard and sticky
  // The exponent field is moved into place here, so the format select that
  // fans out to every lane stays off the rounding add.
  wire [55:0] tad_ppu_fp_shifted;
  reg [23:0] tad_ppu_fp_kept_s4;
  reg tad_ppu_fp_guard_s4;
  reg tad_ppu_fp_sticky_s4;
  reg [CODE_BITS:0] tad_ppu_fp_field_s4;
  reg tad_ppu_fp_sign_s4;
  reg tad_ppu_fp_nan_s4;

  assign tad_ppu_fp_shifted = {tad_ppu_fp_sig_s3, 32'd0} >> tad_ppu_fp_shift_s3;

  always @(posedge clk) begin
    tad_ppu_fp_kept_s4 <= tad_ppu_fp_shifted[55:32];
    tad_ppu_fp_guard_s4 <= tad_ppu_fp_shifted[31];
    tad_ppu_fp_sticky_s4 <= |tad_ppu_fp_shifted[30:0];
    tad_ppu_fp_field_s4 <= {23'd0, tad_ppu_fp_base_s3} << tad_ppu_fp_mbits;
    tad_ppu_fp_sign_s4 <= tad_ppu_fp_sign_s3;
    tad_ppu_fp_nan_s4 <= tad_ppu_fp_nan_s3;
  end

  // s5 round to nearest even
  wire tad_ppu_fp_round_up;
  reg [CODE_BITS:0] tad_ppu_fp_code_s5;
  reg tad_ppu_fp_sign_s5;
  reg tad_ppu_fp_nan_s5;

  assign tad_ppu_fp_round_up = tad_ppu_fp_guard_s4 && (tad_ppu_fp_sticky_s4 || tad_ppu_fp_kept_s4[0]);

  always @(posedge clk) begin
    tad_ppu_fp_code_s5 <= tad_ppu_fp_field_s4 + {9'd0, tad_ppu_fp_kept_s4}
        + {{CODE_BITS{1'b0}}, tad_ppu_fp_round_up};
    tad_ppu_fp_sign_s5 <= tad_ppu_fp_sign_s4;
    tad_ppu_fp_nan_s5 <= tad_ppu_fp_nan_s4;
  end

  // Overflow and sign. An infinity needs no flag of its own, because its
  // exponent alone puts the code past the largest finite one.
  wire tad_ppu_fp_overflow;
  wire [CODE_BITS-1:0] tad_ppu_fp_mag;
  wire [31:0] tad_ppu_fp_sign_mask;

  assign tad_ppu_fp_overflow = tad_ppu_fp_code_s5 > {1'b0, tad_ppu_fp_max_code};
  assign tad_ppu_fp_mag = !tad_ppu_fp_overflow ? tad_ppu_fp_code_s5[CODE_BITS-1:0]
      : tad_ppu_fp_sat ? tad_ppu_fp_max_code : tad_ppu_fp_inf_code;
  assign tad_ppu_fp_sign_mask = {31'd0, tad_ppu_fp_sign_s5} << tad_ppu_fp_sign_bit;
  assign tad_ppu_fp_y_s5 = tad_ppu_fp_nan_s5 ? tad_ppu_fp_nan_code : (tad_ppu_fp_mag | tad_ppu_fp_sign_mask);

endmodule
