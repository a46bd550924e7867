// Synchronous FIFO in flops with a combinational head
module tad_fifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data,
    full,
    empty,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam integer PTR_LAST = DEPTH - 1;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire full;
  output wire empty;
  output wire [COUNT_BITS-1:0] count;

  reg [WIDTH-1:0] tad_fifo_mem[0:DEPTH-1];
  reg [PTR_BITS-1:0] tad_fifo_wr_ptr;
  reg [PTR_BITS-1:0] tad_fifo_rd_ptr;
  reg [COUNT_BITS-1:0] tad_fifo_count;

  wire tad_fifo_push_ok;
  wire tad_fifo_pop_ok;

  assign tad_fifo_push_ok = push && (!full || pop);
  assign tad_fifo_pop_ok  = pop && !empty;

  // Pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_fifo_wr_ptr <= {PTR_BITS{1'b0}};
      tad_fifo_rd_ptr <= {PTR_BITS{1'b0}};
      tad_fifo_count  <= {COUNT_BITS{1'b0}};
    end else begin
      if (tad_fifo_push_ok) begin
        tad_fifo_wr_ptr <= (tad_fifo_wr_ptr == PTR_LAST[PTR_BITS-1:0]) ? {PTR_BITS{1'b0}} : tad_fifo_wr_ptr + 1'b1;
      end
      if (tad_fifo_pop_ok) begin
        tad_fifo_rd_ptr <= (tad_fifo_rd_ptr == PTR_LAST[PTR_BITS-1:0]) ? {PTR_BITS{1'b0}} : tad_fifo_rd_ptr + 1'b1;
      end
      if (tad_fifo_push_ok && !tad_fifo_pop_ok) begin
        tad_fifo_count <= tad_fifo_count + 1'b1;
      end else if (!tad_fifo_push_ok && tad_fifo_pop_ok) begin
        tad_fifo_count <= tad_fifo_count - 1'b1;
      end
    end
  end

  // Storage, not reset
  always @(posedge clk) begin
    if (tad_fifo_push_ok) begin
      tad_fifo_mem[tad_fifo_wr_ptr] <= push_data;
    end
  end

  assign pop_data = tad_fifo_mem[tad_fifo_rd_ptr];
  assign full = (tad_fifo_count == DEPTH);
  assign empty = (tad_fifo_count == {COUNT_BITS{1'b0}});
  assign count = tad_fifo_count;

endmodule
