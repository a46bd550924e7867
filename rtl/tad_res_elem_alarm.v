// Alarms of the element lane checks, and the self-test pulses that show a
// check fired in every lane on the same row.
module tad_res_elem_alarm (
    clk,
    rst_n,
    tad_ppu_elem_valid_s2,
    tad_ppu_elem_valid_s5,
    tad_ppu_elem_valid_s7,
    tad_ppu_elem_word_bad_s2,
    tad_ppu_elem_byte_bad_s2,
    tad_ppu_elem_weight_bad_s2,
    tad_ppu_elem_seed_bad_s5,
    tad_ppu_elem_prod_bad_s5,
    tad_ppu_elem_diff_bad_s8,
    tad_ppu_elem_sum_bad_s8,
    tad_ppu_weight_alm_transport,
    tad_ppu_weight_st_word,
    tad_ppu_lane_side_bad_s2,
    tad_ppu_elem_alm_transport,
    tad_ppu_elem_alm_residue,
    tad_ppu_st_elem
);

  `include "tad_defs.vh"
  `include "tad_selftest.vh"

  input wire clk;
  input wire rst_n;
  input wire tad_ppu_elem_valid_s2;
  input wire tad_ppu_elem_valid_s5;
  input wire tad_ppu_elem_valid_s7;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_word_bad_s2;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_byte_bad_s2;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_weight_bad_s2;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_seed_bad_s5;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_prod_bad_s5;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_diff_bad_s8;
  input wire [TAD_CHANNELS-1:0] tad_ppu_elem_sum_bad_s8;
  input wire tad_ppu_weight_alm_transport;
  input wire tad_ppu_weight_st_word;
  input wire tad_ppu_lane_side_bad_s2;
  output wire tad_ppu_elem_alm_transport;
  output wire tad_ppu_elem_alm_residue;
  output wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;

  // The result checks compare a cycle after the lane output
  reg tad_ppu_elem_valid_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_elem_valid_s8 <= 1'b0;
    end else begin
      tad_ppu_elem_valid_s8 <= tad_ppu_elem_valid_s7;
    end
  end

  // alarms, any lane
  reg tad_ppu_elem_alm_transport_s3;
  reg tad_ppu_elem_alm_seed_s6;
  reg tad_ppu_elem_alm_prod_s6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_elem_alm_transport_s3 <= 1'b0;
      tad_ppu_elem_alm_seed_s6 <= 1'b0;
      tad_ppu_elem_alm_prod_s6 <= 1'b0;
    end else begin
      tad_ppu_elem_alm_transport_s3 <= (tad_ppu_elem_valid_s2 && (|(tad_ppu_elem_word_bad_s2
          | tad_ppu_elem_byte_bad_s2 | tad_ppu_elem_weight_bad_s2)))
          || tad_ppu_lane_side_bad_s2;
      tad_ppu_elem_alm_seed_s6 <= tad_ppu_elem_valid_s5 && (|tad_ppu_elem_seed_bad_s5);
      tad_ppu_elem_alm_prod_s6 <= tad_ppu_elem_valid_s5 && (|tad_ppu_elem_prod_bad_s5);
    end
  end

  assign tad_ppu_elem_alm_transport = tad_ppu_elem_alm_transport_s3 || tad_ppu_elem_alm_seed_s6
      || tad_ppu_weight_alm_transport;

  // The result checks leave unregistered, so their alarm reaches tad_safe as
  // early as it did when they compared with the lane output, ahead of the
  // requantizer's transport check of the same result.
  assign tad_ppu_elem_alm_residue = tad_ppu_elem_alm_prod_s6
      || (tad_ppu_elem_valid_s8 && (|(tad_ppu_elem_sum_bad_s8 | tad_ppu_elem_diff_bad_s8)));

  // Self-test pulses, every lane. The sideband checks of the lane bus and the
  // weight bus fire on the same rows as the word checks beside them, so each
  // is folded into that pulse and a blind one holds the pulse low.
  reg [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_st_elem_q <= {TAD_ST_ELEM_CHECKS{1'b0}};
    end else begin
      tad_ppu_st_elem_q[TAD_ST_ELEM_WORD] <= tad_ppu_elem_valid_s2 && (&tad_ppu_elem_word_bad_s2)
          && tad_ppu_lane_side_bad_s2;
      tad_ppu_st_elem_q[TAD_ST_ELEM_BYTE] <= tad_ppu_elem_valid_s2 && (&tad_ppu_elem_byte_bad_s2);
      tad_ppu_st_elem_q[TAD_ST_ELEM_WEIGHT] <= tad_ppu_elem_valid_s2
          && (&tad_ppu_elem_weight_bad_s2);
      tad_ppu_st_elem_q[TAD_ST_ELEM_WEIGHT_WORD] <= tad_ppu_weight_st_word;
      tad_ppu_st_elem_q[TAD_ST_ELEM_SEED] <= tad_ppu_elem_valid_s5 && (&tad_ppu_elem_seed_bad_s5);
      tad_ppu_st_elem_q[TAD_ST_ELEM_PROD] <= tad_ppu_elem_valid_s5 && (&tad_ppu_elem_prod_bad_s5);
      tad_ppu_st_elem_q[TAD_ST_ELEM_DIFF] <= tad_ppu_elem_valid_s8 && (&tad_ppu_elem_diff_bad_s8);
      tad_ppu_st_elem_q[TAD_ST_ELEM_SUM] <= tad_ppu_elem_valid_s8 && (&tad_ppu_elem_sum_bad_s8);
    end
  end

  assign tad_ppu_st_elem = tad_ppu_st_elem_q;

endmodule
