// Single-port RAM, read data one cycle after the request. Arrays of up to
// 4,096 bits are flops; larger ones are tiled onto the ASAP7 fakeram macros,
// 2048x39 for depths of 2,048 and more and 256x32 below that.
module tad_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    clk,
    tad_ram_ce,
    tad_ram_we,
    tad_ram_addr,
    tad_ram_wdata,
    tad_ram_rdata
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_LIMIT = 4096;
  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_LIMIT) ? 1 : 0;
  localparam TILE_DEPTH = (DEPTH >= 2048) ? 2048 : 256;
  localparam TILE_WIDTH = (DEPTH >= 2048) ? 39 : 32;
  localparam TILE_AW = $clog2(TILE_DEPTH);
  localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam ROW_AW = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  input wire clk;
  input wire tad_ram_ce;
  input wire tad_ram_we;
  input wire [AW-1:0] tad_ram_addr;
  input wire [WIDTH-1:0] tad_ram_wdata;
  output wire [WIDTH-1:0] tad_ram_rdata;

  genvar row;
  genvar col;
  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] tad_ram_mem  [0:DEPTH-1];
      reg [WIDTH-1:0] tad_ram_q_s1;

      always @(posedge clk) begin
        if (tad_ram_ce) begin
          if (tad_ram_we) begin
            tad_ram_mem[tad_ram_addr] <= tad_ram_wdata;
          end else begin
            tad_ram_q_s1 <= tad_ram_mem[tad_ram_addr];
          end
        end
      end

      assign tad_ram_rdata = tad_ram_q_s1;

    end else begin : g_macros
      wire [PAD_WIDTH-1:0] tad_ram_wide_wdata;
      wire [PAD_WIDTH-1:0] tad_ram_row_rdata [0:TILE_ROWS-1];
      wire [   ROW_AW-1:0] tad_ram_row;

      assign tad_ram_wide_wdata = {{(PAD_WIDTH - WIDTH) {1'b0}}, tad_ram_wdata};

      // Output row select follows the read that filled the macro outputs
      if (TILE_ROWS > 1) begin : g_row_sel
        reg [ROW_AW-1:0] tad_ram_row_s1;

        assign tad_ram_row = tad_ram_addr[AW-1:TILE_AW];

        always @(posedge clk) begin
          if (tad_ram_ce & ~tad_ram_we) begin
            tad_ram_row_s1 <= tad_ram_row;
          end
        end

        assign tad_ram_rdata = tad_ram_row_rdata[tad_ram_row_s1][WIDTH-1:0];
      end else begin : g_one_row
        assign tad_ram_row   = 1'b0;
        assign tad_ram_rdata = tad_ram_row_rdata[0][WIDTH-1:0];
      end

      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire tad_ram_row_ce = tad_ram_ce & (tad_ram_row == row);

        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          if (TILE_DEPTH == 2048) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tad_ram_row_ce),
                .we_in  (tad_ram_we),
                .addr_in(tad_ram_addr[TILE_AW-1:0]),
                .wd_in  (tad_ram_wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tad_ram_row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tad_ram_row_ce),
                .we_in  (tad_ram_we),
                .addr_in(tad_ram_addr[TILE_AW-1:0]),
                .wd_in  (tad_ram_wide_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (tad_ram_row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end
    end
  endgenerate

endmodule
