// Behavioural model of the 2048x39 single-port SRAM macro (black box in synthesis)
module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output reg [38:0] rd_out;

  reg [38:0] fakeram_mem[0:2047];

  // The output holds its last read across writes and idle cycles
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        fakeram_mem[addr_in] <= wd_in;
      end else begin
        rd_out <= fakeram_mem[addr_in];
      end
    end
  end

endmodule
