// Capture and write enable check of the accumulator. The row sideband
// delay line says which cycle must capture an array row and which must
// write the RAM, so a second copy of both enables is built from it and
// compared with the enables the datapath uses. A lost, extra or misrouted
// capture or write raises the alarm one cycle after the register it checks.
module tad_safe_acc (
    clk,
    rst_n,
    tad_acc_out_valid,
    tad_acc_out_lane,
    tad_acc_out_last,
    tad_acc_lane_valid,
    tad_acc_lane_lane,
    tad_acc_lane_last,
    tad_acc_cap_valid_s68,
    tad_acc_wr_en_s69,
    tad_safe_acc_alarm
);

  input wire clk;
  input wire rst_n;
  // sideband entry at t + TAD_ARRAY_OUT
  input wire tad_acc_out_valid;
  input wire tad_acc_out_lane;
  input wire tad_acc_out_last;
  // sideband entry at t + TAD_ELEM_WR_LAT
  input wire tad_acc_lane_valid;
  input wire tad_acc_lane_lane;
  input wire tad_acc_lane_last;
  // enables of the datapath
  input wire tad_acc_cap_valid_s68;
  input wire tad_acc_wr_en_s69;
  output wire tad_safe_acc_alarm;

  reg tad_safe_acc_cap_s68;
  reg tad_safe_acc_array_wr_s68;
  reg tad_safe_acc_wr_s69;
  reg tad_safe_acc_cap_bad_s69;
  reg tad_safe_acc_wr_bad_s70;

  // Expected enables
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_acc_cap_s68 <= 1'b0;
      tad_safe_acc_array_wr_s68 <= 1'b0;
      tad_safe_acc_wr_s69 <= 1'b0;
    end else begin
      tad_safe_acc_cap_s68 <= tad_acc_out_valid && !tad_acc_out_lane;
      tad_safe_acc_array_wr_s68 <= tad_acc_out_valid && !tad_acc_out_lane && !tad_acc_out_last;
      tad_safe_acc_wr_s69 <= tad_safe_acc_array_wr_s68
          || (tad_acc_lane_valid && tad_acc_lane_lane && !tad_acc_lane_last);
    end
  end

  // Compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_acc_cap_bad_s69 <= 1'b0;
      tad_safe_acc_wr_bad_s70  <= 1'b0;
    end else begin
      tad_safe_acc_cap_bad_s69 <= tad_safe_acc_cap_s68 != tad_acc_cap_valid_s68;
      tad_safe_acc_wr_bad_s70  <= tad_safe_acc_wr_s69 != tad_acc_wr_en_s69;
    end
  end

  assign tad_safe_acc_alarm = tad_safe_acc_cap_bad_s69 || tad_safe_acc_wr_bad_s70;

endmodule
