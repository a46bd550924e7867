// Residue predictor and checker of one stage.
// For an integer row we predict the mod-3 residue of the untruncated stage
// sum from the element residues of both operands and the carried residue of
// the incoming sum, compare it with the residue of the sum the datapath built,
// and hand on the prediction with the wrap correction as the carried residue
// of the 32-bit output. A float row cannot be predicted, so we check its
// incoming FP32 word against its residue and its flags, take the significand
// product check of the float path, and give the output word the residue of
// itself. Mismatches travel along so both alarms leave with the row in s8.
module tad_res_stage (
    clk,
    rst_n,
    tad_mac_valid_s1,
    tad_mac_valid_s2,
    tad_mac_valid_s3,
    tad_mac_valid_s4,
    tad_mac_valid_s5,
    tad_mac_valid_s6,
    tad_mac_valid_s7,
    tad_mac_a_elem_res_s1,
    tad_mac_b_elem_res_s1,
    tad_mac_acc_sign_s1,
    tad_mac_acc_res_s1,
    tad_mac_acc_s1,
    tad_mac_acc_flags_s1,
    tad_mac_fp_s1,
    tad_mac_fp_prod_bad_s3,
    tad_mac_transport_s1,
    tad_mac_int_s4,
    tad_mac_sum_s4,
    tad_mac_fp_s7,
    tad_mac_fp_result,
    tad_res_st_invert,
    tad_res_stage_sum_res,
    tad_res_stage_alm_residue,
    tad_res_stage_alm_transport
);

  `include "tad_defs.vh"

  localparam TAD_RES_SUM_BITS = 35;
  localparam TAD_RES_NIBBLES = 8;

  input wire clk;
  input wire rst_n;
  input wire tad_mac_valid_s1;
  input wire tad_mac_valid_s2;
  input wire tad_mac_valid_s3;
  input wire tad_mac_valid_s4;
  input wire tad_mac_valid_s5;
  input wire tad_mac_valid_s6;
  input wire tad_mac_valid_s7;
  input wire [2*TAD_RES_NIBBLES-1:0] tad_mac_a_elem_res_s1;
  input wire [2*TAD_RES_NIBBLES-1:0] tad_mac_b_elem_res_s1;
  input wire tad_mac_acc_sign_s1;
  input wire [1:0] tad_mac_acc_res_s1;
  input wire [31:0] tad_mac_acc_s1;
  input wire [2:0] tad_mac_acc_flags_s1;
  input wire tad_mac_fp_s1;
  input wire tad_mac_fp_prod_bad_s3;
  input wire tad_mac_transport_s1;
  input wire tad_mac_int_s4;
  input wire [TAD_RES_SUM_BITS-1:0] tad_mac_sum_s4;
  input wire tad_mac_fp_s7;
  input wire [31:0] tad_mac_fp_result;
  input wire tad_res_st_invert;
  output wire [1:0] tad_res_stage_sum_res;
  output wire tad_res_stage_alm_residue;
  output wire tad_res_stage_alm_transport;

  // Mod-3 helpers on residue codes, 3 read as 0
  function automatic [1:0] tad_res_add;
    input [1:0] x;
    input [1:0] y;
    reg [2:0] total;
    begin
      total = {1'b0, x} + {1'b0, y};
      tad_res_add = (total >= 3'd6) ? total[1:0] - 2'd2
                  : (total >= 3'd3) ? total[1:0] - 2'd3
                  : total[1:0];
    end
  endfunction

  function automatic [1:0] tad_res_neg;
    input [1:0] x;
    begin
      tad_res_neg = (x == 2'd1) ? 2'd2 : (x == 2'd2) ? 2'd1 : 2'd0;
    end
  endfunction

  function automatic [1:0] tad_res_mul;
    input [1:0] x;
    input [1:0] y;
    begin
      tad_res_mul = (x == 2'd1) ? tad_res_add(y, 2'd0) : (x == 2'd2) ? tad_res_neg(y) : 2'd0;
    end
  endfunction

  // Residue of a signed value whose unsigned pattern has residue x
  function automatic [1:0] tad_res_signed;
    input [1:0] x;
    input sign;
    begin
      tad_res_signed = sign ? tad_res_add(x, 2'd2) : tad_res_add(x, 2'd0);
    end
  endfunction

  // Prediction
  // An INT8 word has zeros in its odd element slots, so one sum of eight
  // products covers both formats
  reg [1:0] tad_res_term[0:TAD_RES_NIBBLES-1];
  reg [1:0] tad_res_pair[0:TAD_RES_NIBBLES/2-1];
  reg [1:0] tad_res_dot;
  reg [1:0] tad_res_predict;
  integer i;

  always @(*) begin
    for (i = 0; i < TAD_RES_NIBBLES; i = i + 1) begin
      tad_res_term[i] = tad_res_mul(tad_mac_a_elem_res_s1[2*i+:2], tad_mac_b_elem_res_s1[2*i+:2]);
    end
    for (i = 0; i < TAD_RES_NIBBLES / 2; i = i + 1) begin
      tad_res_pair[i] = tad_res_add(tad_res_term[2*i], tad_res_term[2*i+1]);
    end
    tad_res_dot = tad_res_add(tad_res_add(tad_res_pair[0], tad_res_pair[1]),
                              tad_res_add(tad_res_pair[2], tad_res_pair[3]));
    tad_res_predict =
        tad_res_add(tad_res_dot, tad_res_signed(tad_mac_acc_res_s1, tad_mac_acc_sign_s1));
  end

  // Prediction pipe
  reg [1:0] tad_res_predict_s2;
  reg [1:0] tad_res_predict_s3;
  reg [1:0] tad_res_predict_s4;

  always @(posedge clk) begin
    if (tad_mac_valid_s1) begin
      tad_res_predict_s2 <= tad_res_predict;
    end
    if (tad_mac_valid_s2) begin
      tad_res_predict_s3 <= tad_res_predict_s2;
    end
    if (tad_mac_valid_s3) begin
      tad_res_predict_s4 <= tad_res_predict_s3;
    end
  end

  // Residue of the untruncated sum
  wire [1:0] tad_res_sum_low;
  wire [2:0] tad_res_wrap;
  reg  [1:0] tad_res_wrap_res;
  wire [1:0] tad_res_sum_full;

  tad_res_gen u_sum_gen (
      .tad_res_word   (tad_mac_sum_s4[31:0]),
      .tad_res_gen_res(tad_res_sum_low)
  );

  // The sum is S = out + k * 2^32 with k the signed top bits, and 2^32 = 1
  // mod 3, so r(S) = r(out) + r(k) and the output carries P - r(k)
  assign tad_res_wrap = tad_mac_sum_s4[TAD_RES_SUM_BITS-1:32];

  always @(*) begin
    case (tad_res_wrap)
      3'b001:  tad_res_wrap_res = 2'd1;
      3'b010:  tad_res_wrap_res = 2'd2;
      3'b100:  tad_res_wrap_res = 2'd2;
      3'b110:  tad_res_wrap_res = 2'd1;
      3'b111:  tad_res_wrap_res = 2'd2;
      default: tad_res_wrap_res = 2'd0;
    endcase
  end

  assign tad_res_sum_full = tad_res_add(tad_res_sum_low, tad_res_wrap_res);

  // Residues of float words
  wire [1:0] tad_res_fp_acc_res;
  wire [1:0] tad_res_fp_out_res;

  tad_res_gen u_acc_gen (
      .tad_res_word   (tad_mac_acc_s1),
      .tad_res_gen_res(tad_res_fp_acc_res)
  );

  tad_res_gen u_out_gen (
      .tad_res_word   (tad_mac_fp_result),
      .tad_res_gen_res(tad_res_fp_out_res)
  );

  // Compare and output residue
  // The self-test advances only the compared copy of the prediction, so the
  // carried residue stays right for the stages behind
  wire [1:0] tad_res_advanced_s4;
  wire [1:0] tad_res_compare_s4;

  assign tad_res_advanced_s4 = tad_res_add(tad_res_predict_s4, 2'd1);
  assign tad_res_compare_s4  = tad_res_st_invert ? tad_res_advanced_s4 : tad_res_predict_s4;

  reg [1:0] tad_res_sum_res_s5;
  reg [1:0] tad_res_sum_res_s6;
  reg [1:0] tad_res_sum_res_s7;
  reg [1:0] tad_res_sum_res_s8;
  reg tad_res_mismatch_s5;

  always @(posedge clk) begin
    if (tad_mac_valid_s4) begin
      tad_res_sum_res_s5 <= tad_mac_int_s4 ?
          tad_res_add(tad_res_predict_s4, tad_res_neg(tad_res_wrap_res)) : 2'd0;
    end
    if (tad_mac_valid_s5) begin
      tad_res_sum_res_s6 <= tad_res_sum_res_s5;
    end
    if (tad_mac_valid_s6) begin
      tad_res_sum_res_s7 <= tad_res_sum_res_s6;
    end
    if (tad_mac_valid_s7) begin
      tad_res_sum_res_s8 <= tad_mac_fp_s7 ? tad_res_fp_out_res : tad_res_sum_res_s7;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_mismatch_s5 <= 1'b0;
    end else begin
      tad_res_mismatch_s5 <= tad_mac_valid_s4 & tad_mac_int_s4 &
          (tad_res_sum_full != tad_res_compare_s4);
    end
  end

  // Float product check pipe
  reg tad_res_fp_bad_s4;
  reg tad_res_fp_bad_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_fp_bad_s4 <= 1'b0;
      tad_res_fp_bad_s5 <= 1'b0;
    end else begin
      tad_res_fp_bad_s4 <= tad_mac_valid_s3 & tad_mac_fp_prod_bad_s3;
      tad_res_fp_bad_s5 <= tad_res_fp_bad_s4;
    end
  end

  // Residue alarm pipe
  // The integer and float checks stay apart up to s5, where the self-test
  // blinding forces one of them, and travel on as one bit, because only
  // their OR leaves the stage.
  reg tad_res_bad_s6;
  reg tad_res_bad_s7;
  reg tad_res_bad_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_bad_s6 <= 1'b0;
      tad_res_bad_s7 <= 1'b0;
      tad_res_bad_s8 <= 1'b0;
    end else begin
      tad_res_bad_s6 <= tad_res_mismatch_s5 | tad_res_fp_bad_s5;
      tad_res_bad_s7 <= tad_res_bad_s6;
      tad_res_bad_s8 <= tad_res_bad_s7;
    end
  end

  // Incoming float word checks
  // The datapath classes the incoming value by its flags alone, so the
  // flags are checked against the word here, off the datapath, to catch a
  // flag upset between two stages.
  wire [7:0] tad_res_acc_field = tad_mac_acc_s1[30:23];
  wire tad_res_acc_top = (tad_res_acc_field == 8'hFF);
  wire tad_res_acc_frac_zero = (tad_mac_acc_s1[22:0] == 23'd0);
  wire [2:0] tad_res_acc_flags;

  assign tad_res_acc_flags[TAD_FLAG_ZERO] = (tad_res_acc_field == 8'h00);
  assign tad_res_acc_flags[TAD_FLAG_INF]  = tad_res_acc_top & tad_res_acc_frac_zero;
  assign tad_res_acc_flags[TAD_FLAG_NAN]  = tad_res_acc_top & ~tad_res_acc_frac_zero;

  wire tad_res_fp_acc_bad = tad_mac_fp_s1 & ((tad_res_fp_acc_res != tad_mac_acc_res_s1) |
      (tad_res_acc_flags != tad_mac_acc_flags_s1));

  // Transport alarm pipe
  // An integer incoming sum has no word check of its own, because a wrong
  // word already skews the prediction. Only the code 3, which the prediction
  // reads as 0, is flagged for it.
  reg tad_res_transport_s2;
  reg tad_res_transport_s3;
  reg tad_res_transport_s4;
  reg tad_res_transport_s5;
  reg tad_res_transport_s6;
  reg tad_res_transport_s7;
  reg tad_res_transport_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_res_transport_s2 <= 1'b0;
      tad_res_transport_s3 <= 1'b0;
      tad_res_transport_s4 <= 1'b0;
      tad_res_transport_s5 <= 1'b0;
      tad_res_transport_s6 <= 1'b0;
      tad_res_transport_s7 <= 1'b0;
      tad_res_transport_s8 <= 1'b0;
    end else begin
      tad_res_transport_s2 <= tad_mac_valid_s1 &
          (tad_mac_transport_s1 | (&tad_mac_acc_res_s1) | tad_res_fp_acc_bad);
      tad_res_transport_s3 <= tad_res_transport_s2;
      tad_res_transport_s4 <= tad_res_transport_s3;
      tad_res_transport_s5 <= tad_res_transport_s4;
      tad_res_transport_s6 <= tad_res_transport_s5;
      tad_res_transport_s7 <= tad_res_transport_s6;
      tad_res_transport_s8 <= tad_res_transport_s7;
    end
  end

  assign tad_res_stage_sum_res = tad_res_sum_res_s8;
  assign tad_res_stage_alm_residue = tad_res_bad_s8;
  assign tad_res_stage_alm_transport = tad_res_transport_s8;

endmodule
