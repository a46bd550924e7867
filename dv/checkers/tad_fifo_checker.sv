// Overflow and underflow of tad_fifo
module tad_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic full,
    input logic empty
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop && empty));

endmodule
