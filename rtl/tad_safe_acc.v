// Row control checks of the accumulator. The row sideband delay line says
// which cycle must capture an array row and which must write the RAM, so a
// second copy of both enables is built from it and compared with the enables
// the datapath uses. The first, last, parameter half, end and generation
// bits of each row get a parity at issue that runs beside the delay line, and
// it is checked where the read side (entry 2) and the capture (entry
// TAD_ARRAY_OUT and the capture registers) use those bits. The start-up fill
// of the buffer has its own copy here too, whose row gives the fill writes
// their row parity. Every mismatch raises the alarm one cycle after the
// register it checks.
module tad_safe_acc (
    clk,
    rst_n,
    tad_acc_in_control,
    tad_acc_s2_valid,
    tad_acc_s2_control,
    tad_acc_out_control,
    tad_acc_cap_control_s68,
    tad_acc_out_valid,
    tad_acc_out_lane,
    tad_acc_out_last,
    tad_acc_lane_valid,
    tad_acc_lane_lane,
    tad_acc_lane_last,
    tad_acc_cap_valid_s68,
    tad_acc_wr_en_s69,
    tad_safe_acc_fill_parity,
    tad_safe_acc_alarm
);

  `include "tad_defs.vh"

  // control bits: first, last, parameter half, end, generation (bit 0 first)
  localparam CONTROL_BITS = 5;

  input wire clk;
  input wire rst_n;
  // control bits at issue, at entry 2 and at entry TAD_ARRAY_OUT
  input wire [CONTROL_BITS-1:0] tad_acc_in_control;
  input wire tad_acc_s2_valid;
  input wire [CONTROL_BITS-1:0] tad_acc_s2_control;
  input wire [CONTROL_BITS-1:0] tad_acc_out_control;
  // capture registers: last, parameter half, end, generation
  input wire [CONTROL_BITS-2:0] tad_acc_cap_control_s68;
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
  output wire tad_safe_acc_fill_parity;
  output wire tad_safe_acc_alarm;

  // Fill copy
  reg tad_safe_acc_fill;
  reg [TAD_ACC_AW-1:0] tad_safe_acc_fill_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_acc_fill <= 1'b1;
      tad_safe_acc_fill_row <= {TAD_ACC_AW{1'b0}};
    end else if (tad_safe_acc_fill) begin
      tad_safe_acc_fill_row <= tad_safe_acc_fill_row + 1'b1;
      if (&tad_safe_acc_fill_row) tad_safe_acc_fill <= 1'b0;
    end
  end

  assign tad_safe_acc_fill_parity = ^tad_safe_acc_fill_row;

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
      tad_safe_acc_wr_s69 <= tad_safe_acc_fill || tad_safe_acc_array_wr_s68
          || (tad_acc_lane_valid && tad_acc_lane_lane && !tad_acc_lane_last);
    end
  end

  // Enable compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_acc_cap_bad_s69 <= 1'b0;
      tad_safe_acc_wr_bad_s70  <= 1'b0;
    end else begin
      tad_safe_acc_cap_bad_s69 <= tad_safe_acc_cap_s68 != tad_acc_cap_valid_s68;
      tad_safe_acc_wr_bad_s70  <= tad_safe_acc_wr_s69 != tad_acc_wr_en_s69;
    end
  end

  // Control parity line, entry k at t + k
  // Only entries of issued rows are checked, because the parameter half of
  // an idle slot may be unknown before the first command.
  reg [TAD_ARRAY_OUT:1] tad_safe_acc_parity;
  reg tad_safe_acc_out_valid_s68;
  reg tad_safe_acc_cap_parity_s68;
  reg tad_safe_acc_s2_bad_s3;
  reg tad_safe_acc_out_bad_s68;
  reg tad_safe_acc_control_bad_s69;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_acc_parity <= {TAD_ARRAY_OUT{1'b0}};
      tad_safe_acc_out_valid_s68 <= 1'b0;
      tad_safe_acc_cap_parity_s68 <= 1'b0;
      tad_safe_acc_s2_bad_s3 <= 1'b0;
      tad_safe_acc_out_bad_s68 <= 1'b0;
      tad_safe_acc_control_bad_s69 <= 1'b0;
    end else begin
      tad_safe_acc_parity <= {tad_safe_acc_parity[TAD_ARRAY_OUT-1:1], ^tad_acc_in_control};
      tad_safe_acc_out_valid_s68 <= tad_acc_out_valid;
      tad_safe_acc_cap_parity_s68 <= tad_safe_acc_parity[TAD_ARRAY_OUT] ^ tad_acc_out_control[0];
      tad_safe_acc_s2_bad_s3 <= tad_acc_s2_valid
          && ((^tad_acc_s2_control) != tad_safe_acc_parity[2]);
      tad_safe_acc_out_bad_s68 <= tad_acc_out_valid
          && ((^tad_acc_out_control) != tad_safe_acc_parity[TAD_ARRAY_OUT]);
      tad_safe_acc_control_bad_s69 <= tad_safe_acc_out_valid_s68
          && ((^tad_acc_cap_control_s68) != tad_safe_acc_cap_parity_s68);
    end
  end

  assign tad_safe_acc_alarm = tad_safe_acc_cap_bad_s69 || tad_safe_acc_wr_bad_s70
      || tad_safe_acc_s2_bad_s3 || tad_safe_acc_out_bad_s68 || tad_safe_acc_control_bad_s69;

endmodule
