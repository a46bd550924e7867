// Row valid check of the array. The row sideband delay line of tad_acc is a
// second copy of the skew's stage valids, and it names the cycle in which each
// stage column must hand out a row. Every stage's own output valid is
// compared with it, so a valid lost or raised anywhere from the skew's first
// register to a stage's output register shows in that stage and every
// channel behind the fault.
module tad_safe_array_valid (
    clk,
    rst_n,
    tad_mac_out_valid,
    tad_acc_stage_due,
    tad_safe_array_valid_alarm
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  // index 8n+s
  input wire [TAD_CHANNELS*TAD_STAGES-1:0] tad_mac_out_valid;
  input wire [TAD_STAGES-1:0] tad_acc_stage_due;
  output wire tad_safe_array_valid_alarm;

  wire [TAD_STAGES-1:0] tad_safe_array_valid_differ;
  reg [TAD_STAGES-1:0] tad_safe_array_valid_bad_q;

  genvar n;
  genvar s;
  generate
    for (s = 0; s < TAD_STAGES; s = s + 1) begin : g_column
      wire [TAD_CHANNELS-1:0] tad_safe_array_valid_column;
      for (n = 0; n < TAD_CHANNELS; n = n + 1) begin : g_channel
        assign tad_safe_array_valid_column[n] = tad_mac_out_valid[TAD_STAGES*n+s];
      end
      assign tad_safe_array_valid_differ[s] =
          |(tad_safe_array_valid_column ^ {TAD_CHANNELS{tad_acc_stage_due[s]}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_array_valid_bad_q <= {TAD_STAGES{1'b0}};
    end else begin
      tad_safe_array_valid_bad_q <= tad_safe_array_valid_differ;
    end
  end

  assign tad_safe_array_valid_alarm = |tad_safe_array_valid_bad_q;

endmodule
