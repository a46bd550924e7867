// Behavioural model of the 256x32 single-port SRAM macro (black box in synthesis)
module fakeram7_256x32 (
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
  input wire [7:0] addr_in;
  input wire [31:0] wd_in;
  output reg [31:0] rd_out;

  reg [31:0] fakeram_mem[0:255];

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
