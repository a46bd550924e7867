// Two-cycle register delay
module tad_safe_delay (
    clk,
    rst_n,
    tad_safe_delay_in,
    tad_safe_delay_out
);

  parameter WIDTH = 1;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] tad_safe_delay_in;
  output wire [WIDTH-1:0] tad_safe_delay_out;

  reg [WIDTH-1:0] tad_safe_delay_s1;
  reg [WIDTH-1:0] tad_safe_delay_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_safe_delay_s1 <= {WIDTH{1'b0}};
      tad_safe_delay_s2 <= {WIDTH{1'b0}};
    end else begin
      tad_safe_delay_s1 <= tad_safe_delay_in;
      tad_safe_delay_s2 <= tad_safe_delay_s1;
    end
  end

  assign tad_safe_delay_out = tad_safe_delay_s2;

endmodule
