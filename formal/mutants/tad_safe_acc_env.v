// Accumulator row control checks with their valids taken from a delay line
// of the issue valid, as the sideband delay line of tad_acc gives them. Like
// that line, ours resets to zero and shifts every cycle. The control bits,
// lane flags and datapath enables are left free.
module tad_safe_acc_env (
    clk,
    rst_n,
    tad_opf_row_valid,
    tad_acc_in_control,
    tad_acc_s2_control,
    tad_acc_out_control,
    tad_acc_cap_control_s68,
    tad_acc_out_lane,
    tad_acc_out_last,
    tad_acc_lane_lane,
    tad_acc_lane_last,
    tad_acc_cap_valid_s68,
    tad_acc_wr_en_s69,
    tad_safe_acc_fill_parity,
    tad_safe_acc_alarm
);

  `include "tad_defs.vh"

  localparam CONTROL_BITS = 5;

  input wire clk;
  input wire rst_n;
  input wire tad_opf_row_valid;
  input wire [CONTROL_BITS-1:0] tad_acc_in_control;
  input wire [CONTROL_BITS-1:0] tad_acc_s2_control;
  input wire [CONTROL_BITS-1:0] tad_acc_out_control;
  input wire [CONTROL_BITS-2:0] tad_acc_cap_control_s68;
  input wire tad_acc_out_lane;
  input wire tad_acc_out_last;
  input wire tad_acc_lane_lane;
  input wire tad_acc_lane_last;
  input wire tad_acc_cap_valid_s68;
  input wire tad_acc_wr_en_s69;
  output wire tad_safe_acc_fill_parity;
  output wire tad_safe_acc_alarm;

  // Valid line, entry k is the row issued k cycles ago
  reg [TAD_ARRAY_OUT:1] tad_acc_side_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_acc_side_valid <= {TAD_ARRAY_OUT{1'b0}};
    else tad_acc_side_valid <= {tad_acc_side_valid[TAD_ARRAY_OUT-1:1], tad_opf_row_valid};
  end

  tad_safe_acc u_enable (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tad_acc_in_control      (tad_acc_in_control),
      .tad_acc_s2_valid        (tad_acc_side_valid[2]),
      .tad_acc_s2_control      (tad_acc_s2_control),
      .tad_acc_out_control     (tad_acc_out_control),
      .tad_acc_cap_control_s68 (tad_acc_cap_control_s68),
      .tad_acc_out_valid       (tad_acc_side_valid[TAD_ARRAY_OUT]),
      .tad_acc_out_lane        (tad_acc_out_lane),
      .tad_acc_out_last        (tad_acc_out_last),
      .tad_acc_lane_valid      (tad_acc_side_valid[TAD_ELEM_WR_LAT]),
      .tad_acc_lane_lane       (tad_acc_lane_lane),
      .tad_acc_lane_last       (tad_acc_lane_last),
      .tad_acc_cap_valid_s68   (tad_acc_cap_valid_s68),
      .tad_acc_wr_en_s69       (tad_acc_wr_en_s69),
      .tad_safe_acc_fill_parity(tad_safe_acc_fill_parity),
      .tad_safe_acc_alarm      (tad_safe_acc_alarm)
  );

endmodule
