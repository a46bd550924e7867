// Float element decode of one operand word: sign, unbiased exponent,
// significand with its hidden bit, and the zero, infinity and NaN classes.
// FP8 fills all four slots, the 16-bit formats slots 0 and 1 with slots 2 and
// 3 read as zero. A denormal element is decoded as zero, which is the flush.
module tad_mac_fp_unpack (
    tad_mac_fp_word,
    tad_mac_fp_fmt,
    tad_mac_fp_sign,
    tad_mac_fp_exp,
    tad_mac_fp_sig,
    tad_mac_fp_zero,
    tad_mac_fp_inf,
    tad_mac_fp_nan
);

  `include "tad_defs.vh"

  localparam TAD_MAC_FP_SLOTS = 4;
  localparam TAD_MAC_FP_EXP_BITS = 10;
  localparam TAD_MAC_FP_SIG_BITS = 11;

  input wire [31:0] tad_mac_fp_word;
  input wire [3:0] tad_mac_fp_fmt;
  output reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_sign;
  output reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_EXP_BITS-1:0] tad_mac_fp_exp;
  output reg [TAD_MAC_FP_SLOTS*TAD_MAC_FP_SIG_BITS-1:0] tad_mac_fp_sig;
  output reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_zero;
  output reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_inf;
  output reg [TAD_MAC_FP_SLOTS-1:0] tad_mac_fp_nan;

  reg [7:0] tad_mac_fp_byte;
  reg [15:0] tad_mac_fp_half;
  reg [7:0] tad_mac_fp_field;
  reg [9:0] tad_mac_fp_frac;
  integer i;

  always @(*) begin
    tad_mac_fp_sign = {TAD_MAC_FP_SLOTS{1'b0}};
    tad_mac_fp_exp  = {(TAD_MAC_FP_SLOTS * TAD_MAC_FP_EXP_BITS) {1'b0}};
    tad_mac_fp_sig  = {(TAD_MAC_FP_SLOTS * TAD_MAC_FP_SIG_BITS) {1'b0}};
    tad_mac_fp_zero = {TAD_MAC_FP_SLOTS{1'b1}};
    tad_mac_fp_inf  = {TAD_MAC_FP_SLOTS{1'b0}};
    tad_mac_fp_nan  = {TAD_MAC_FP_SLOTS{1'b0}};

    for (i = 0; i < TAD_MAC_FP_SLOTS; i = i + 1) begin
      tad_mac_fp_byte  = tad_mac_fp_word[8*i+:8];
      tad_mac_fp_half  = tad_mac_fp_word[16*(i%2)+:16];
      tad_mac_fp_field = 8'd0;
      tad_mac_fp_frac  = 10'd0;

      case (tad_mac_fp_fmt)
        // E4M3 has no infinity, and only S.1111.111 is NaN
        TAD_FMT_E4M3: begin
          tad_mac_fp_field = {4'd0, tad_mac_fp_byte[6:3]};
          tad_mac_fp_frac = {7'd0, tad_mac_fp_byte[2:0]};
          tad_mac_fp_sign[i] = tad_mac_fp_byte[7];
          tad_mac_fp_zero[i] = (tad_mac_fp_field == 8'd0);
          tad_mac_fp_nan[i] = (tad_mac_fp_byte[6:0] == 7'h7F);
          tad_mac_fp_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] = {2'd0, tad_mac_fp_field} - 10'd7;
          tad_mac_fp_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS] = {
            7'd0, ~tad_mac_fp_zero[i], tad_mac_fp_frac[2:0]
          };
        end

        TAD_FMT_E5M2: begin
          tad_mac_fp_field = {3'd0, tad_mac_fp_byte[6:2]};
          tad_mac_fp_frac = {8'd0, tad_mac_fp_byte[1:0]};
          tad_mac_fp_sign[i] = tad_mac_fp_byte[7];
          tad_mac_fp_zero[i] = (tad_mac_fp_field == 8'd0);
          tad_mac_fp_inf[i] = (tad_mac_fp_field == 8'd31) & (tad_mac_fp_frac == 10'd0);
          tad_mac_fp_nan[i] = (tad_mac_fp_field == 8'd31) & (tad_mac_fp_frac != 10'd0);
          tad_mac_fp_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] = {2'd0, tad_mac_fp_field} - 10'd15;
          tad_mac_fp_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS] = {
            8'd0, ~tad_mac_fp_zero[i], tad_mac_fp_frac[1:0]
          };
        end

        TAD_FMT_BF16: begin
          if (i < 2) begin
            tad_mac_fp_field = tad_mac_fp_half[14:7];
            tad_mac_fp_frac = {3'd0, tad_mac_fp_half[6:0]};
            tad_mac_fp_sign[i] = tad_mac_fp_half[15];
            tad_mac_fp_zero[i] = (tad_mac_fp_field == 8'd0);
            tad_mac_fp_inf[i] = (tad_mac_fp_field == 8'd255) & (tad_mac_fp_frac == 10'd0);
            tad_mac_fp_nan[i] = (tad_mac_fp_field == 8'd255) & (tad_mac_fp_frac != 10'd0);
            tad_mac_fp_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] = {2'd0, tad_mac_fp_field} - 10'd127;
            tad_mac_fp_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS] = {
              3'd0, ~tad_mac_fp_zero[i], tad_mac_fp_frac[6:0]
            };
          end
        end

        TAD_FMT_FP16: begin
          if (i < 2) begin
            tad_mac_fp_field = {3'd0, tad_mac_fp_half[14:10]};
            tad_mac_fp_frac = tad_mac_fp_half[9:0];
            tad_mac_fp_sign[i] = tad_mac_fp_half[15];
            tad_mac_fp_zero[i] = (tad_mac_fp_field == 8'd0);
            tad_mac_fp_inf[i] = (tad_mac_fp_field == 8'd31) & (tad_mac_fp_frac == 10'd0);
            tad_mac_fp_nan[i] = (tad_mac_fp_field == 8'd31) & (tad_mac_fp_frac != 10'd0);
            tad_mac_fp_exp[TAD_MAC_FP_EXP_BITS*i+:TAD_MAC_FP_EXP_BITS] = {2'd0, tad_mac_fp_field} - 10'd15;
            tad_mac_fp_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS] = {
              ~tad_mac_fp_zero[i], tad_mac_fp_frac
            };
          end
        end

        default: begin
        end
      endcase

      // Flush: a denormal has no hidden bit and its fraction is dropped too
      if (tad_mac_fp_zero[i]) begin
        tad_mac_fp_sig[TAD_MAC_FP_SIG_BITS*i+:TAD_MAC_FP_SIG_BITS] = {TAD_MAC_FP_SIG_BITS{1'b0}};
      end
    end
  end

endmodule
