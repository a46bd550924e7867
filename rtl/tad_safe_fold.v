// XOR fold: output bit i is the parity of input bits i, i + OUT_BITS, ...
module tad_safe_fold (
    tad_safe_fold_in,
    tad_safe_fold_out
);

  parameter IN_BITS = 64;
  parameter OUT_BITS = 32;

  input wire [IN_BITS-1:0] tad_safe_fold_in;
  output reg [OUT_BITS-1:0] tad_safe_fold_out;

  integer i;

  always @(*) begin
    tad_safe_fold_out = {OUT_BITS{1'b0}};
    for (i = 0; i < IN_BITS; i = i + 1) begin
      tad_safe_fold_out[i%OUT_BITS] = tad_safe_fold_out[i%OUT_BITS] ^ tad_safe_fold_in[i];
    end
  end

endmodule
