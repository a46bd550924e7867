// W FIFO of the DMA. The entries live in a 1R1W RAM with registered read
// data, so a two-entry flop queue behind it is kept topped up to present the
// head without a bubble. Count covers the RAM and the flop queue.
module tad_dma_wfifo (
    clk,
    rst_n,
    push,
    push_data,
    pop,
    pop_data,
    empty,
    count
);

  parameter WIDTH = 136;
  parameter DEPTH = 64;

  localparam ADDR_BITS = $clog2(DEPTH);
  localparam COUNT_BITS = $clog2(DEPTH + 1);
  localparam OUT_DEPTH = 2;

  input wire clk;
  input wire rst_n;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] pop_data;
  output wire empty;
  output wire [COUNT_BITS-1:0] count;

  reg [ADDR_BITS-1:0] tad_dma_wfifo_wr_ptr;
  reg [ADDR_BITS-1:0] tad_dma_wfifo_rd_ptr;
  reg [COUNT_BITS-1:0] tad_dma_wfifo_ram_count;
  reg [COUNT_BITS-1:0] tad_dma_wfifo_count;
  reg tad_dma_wfifo_rd_pending;
  wire [WIDTH-1:0] tad_dma_wfifo_rd_data;
  wire [1:0] tad_dma_wfifo_out_count;
  wire tad_dma_wfifo_out_empty;
  wire tad_dma_wfifo_pop_ok;
  wire tad_dma_wfifo_fetch;

  // Queue outputs left open
  wire tad_dma_wfifo_out_fifo_full_unused;

  assign tad_dma_wfifo_pop_ok = pop && !tad_dma_wfifo_out_empty;

  // Fetch while the flop queue has room for the word and the one in flight
  assign tad_dma_wfifo_fetch = (tad_dma_wfifo_ram_count != {COUNT_BITS{1'b0}})
                             && ({1'b0, tad_dma_wfifo_out_count} + {2'b00, tad_dma_wfifo_rd_pending}
                                 < OUT_DEPTH + tad_dma_wfifo_pop_ok);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_dma_wfifo_wr_ptr     <= {ADDR_BITS{1'b0}};
      tad_dma_wfifo_rd_ptr     <= {ADDR_BITS{1'b0}};
      tad_dma_wfifo_ram_count  <= {COUNT_BITS{1'b0}};
      tad_dma_wfifo_count      <= {COUNT_BITS{1'b0}};
      tad_dma_wfifo_rd_pending <= 1'b0;
    end else begin
      if (push) begin
        tad_dma_wfifo_wr_ptr <= tad_dma_wfifo_wr_ptr + 1'b1;
      end
      if (tad_dma_wfifo_fetch) begin
        tad_dma_wfifo_rd_ptr <= tad_dma_wfifo_rd_ptr + 1'b1;
      end
      case ({
        push, tad_dma_wfifo_fetch
      })
        2'b10:   tad_dma_wfifo_ram_count <= tad_dma_wfifo_ram_count + 1'b1;
        2'b01:   tad_dma_wfifo_ram_count <= tad_dma_wfifo_ram_count - 1'b1;
        default: tad_dma_wfifo_ram_count <= tad_dma_wfifo_ram_count;
      endcase
      case ({
        push, tad_dma_wfifo_pop_ok
      })
        2'b10:   tad_dma_wfifo_count <= tad_dma_wfifo_count + 1'b1;
        2'b01:   tad_dma_wfifo_count <= tad_dma_wfifo_count - 1'b1;
        default: tad_dma_wfifo_count <= tad_dma_wfifo_count;
      endcase
      tad_dma_wfifo_rd_pending <= tad_dma_wfifo_fetch;
    end
  end

  tad_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk            (clk),
      .tad_ram_wr_en  (push),
      .tad_ram_wr_addr(tad_dma_wfifo_wr_ptr),
      .tad_ram_wr_data(push_data),
      .tad_ram_rd_en  (tad_dma_wfifo_fetch),
      .tad_ram_rd_addr(tad_dma_wfifo_rd_ptr),
      .tad_ram_rd_data(tad_dma_wfifo_rd_data)
  );

  tad_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (tad_dma_wfifo_rd_pending),
      .push_data(tad_dma_wfifo_rd_data),
      .pop      (tad_dma_wfifo_pop_ok),
      .pop_data (pop_data),
      .full     (tad_dma_wfifo_out_fifo_full_unused),
      .empty    (tad_dma_wfifo_out_empty),
      .count    (tad_dma_wfifo_out_count)
  );

  assign empty = tad_dma_wfifo_out_empty;
  assign count = tad_dma_wfifo_count;

endmodule
