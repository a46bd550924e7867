// Two-cycle register delay
module tad_safe_delay (
    clk,
    tad_safe_delay_in,
    tad_safe_delay_out
);

  parameter WIDTH = 1;

  input wire clk;
  input wire [WIDTH-1:0] tad_safe_delay_in;
  output wire [WIDTH-1:0] tad_safe_delay_out;

  reg [WIDTH-1:0] tad_safe_delay_s1;
  reg [WIDTH-1:0] tad_safe_delay_s2;

  // No reset: the copy that reads these stays in reset for the two cycles
  // that fill them after the primary's release.
  always @(posedge clk) begin
    tad_safe_delay_s1 <= tad_safe_delay_in;
    tad_safe_delay_s2 <= tad_safe_delay_s1;
  end

  assign tad_safe_delay_out = tad_safe_delay_s2;

endmodule
