// One-read one-write RAM wrapper. A read and a write of the same address in
// the same cycle return the old data. Arrays up to 4,096 bits are flops and
// larger ones are tiled onto fakeregfile_128x64 macros.
module tad_ram_1r1w (
    clk,
    tad_ram_wr_en,
    tad_ram_wr_addr,
    tad_ram_wr_data,
    tad_ram_rd_en,
    tad_ram_rd_addr,
    tad_ram_rd_data
);

  parameter DEPTH = 128;
  parameter WIDTH = 64;

  localparam ADDR_BITS = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_LIMIT = 4096;
  localparam TILE_DEPTH = 128;
  localparam TILE_AW = 7;
  localparam TILE_WIDTH = 64;
  localparam TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam TILE_SEL_BITS = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam PAD_WIDTH = TILE_COLS * TILE_WIDTH;

  input wire clk;
  input wire tad_ram_wr_en;
  input wire [ADDR_BITS-1:0] tad_ram_wr_addr;
  input wire [WIDTH-1:0] tad_ram_wr_data;
  input wire tad_ram_rd_en;
  input wire [ADDR_BITS-1:0] tad_ram_rd_addr;
  output wire [WIDTH-1:0] tad_ram_rd_data;

  generate
    if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flops
      reg [WIDTH-1:0] tad_ram_mem[0:DEPTH-1];
      reg [WIDTH-1:0] tad_ram_rd_data_q;

      always @(posedge clk) begin
        if (tad_ram_wr_en) begin
          tad_ram_mem[tad_ram_wr_addr] <= tad_ram_wr_data;
        end
      end

      // the data is registered, not the address, to return the old word
      always @(posedge clk) begin
        if (tad_ram_rd_en) begin
          tad_ram_rd_data_q <= tad_ram_mem[tad_ram_rd_addr];
        end
      end

      assign tad_ram_rd_data = tad_ram_rd_data_q;
    end else begin : g_macros
      wire [PAD_WIDTH-1:0] tad_ram_wr_pad;
      wire [PAD_WIDTH-1:0] tad_ram_rd_tile[0:TILE_ROWS-1];
      wire [TILE_AW-1:0] tad_ram_wr_line;
      wire [TILE_AW-1:0] tad_ram_rd_line;
      wire [TILE_SEL_BITS-1:0] tad_ram_wr_sel;
      wire [TILE_SEL_BITS-1:0] tad_ram_rd_sel;

      if (PAD_WIDTH > WIDTH) begin : g_pad_data
        assign tad_ram_wr_pad = {{(PAD_WIDTH - WIDTH) {1'b0}}, tad_ram_wr_data};
      end else begin : g_full_data
        assign tad_ram_wr_pad = tad_ram_wr_data;
      end

      // line within a tile and tile row
      if (TILE_ROWS > 1) begin : g_deep
        reg [TILE_SEL_BITS-1:0] tad_ram_rd_sel_q;

        assign tad_ram_wr_line = tad_ram_wr_addr[TILE_AW-1:0];
        assign tad_ram_rd_line = tad_ram_rd_addr[TILE_AW-1:0];
        assign tad_ram_wr_sel  = tad_ram_wr_addr[ADDR_BITS-1:TILE_AW];
        assign tad_ram_rd_sel  = tad_ram_rd_addr[ADDR_BITS-1:TILE_AW];

        always @(posedge clk) begin
          if (tad_ram_rd_en) begin
            tad_ram_rd_sel_q <= tad_ram_rd_sel;
          end
        end

        assign tad_ram_rd_data = tad_ram_rd_tile[tad_ram_rd_sel_q][WIDTH-1:0];
      end else begin : g_shallow
        if (ADDR_BITS < TILE_AW) begin : g_pad
          assign tad_ram_wr_line = {{(TILE_AW - ADDR_BITS) {1'b0}}, tad_ram_wr_addr};
          assign tad_ram_rd_line = {{(TILE_AW - ADDR_BITS) {1'b0}}, tad_ram_rd_addr};
        end else begin : g_full
          assign tad_ram_wr_line = tad_ram_wr_addr;
          assign tad_ram_rd_line = tad_ram_rd_addr;
        end

        assign tad_ram_wr_sel  = {TILE_SEL_BITS{1'b0}};
        assign tad_ram_rd_sel  = {TILE_SEL_BITS{1'b0}};
        assign tad_ram_rd_data = tad_ram_rd_tile[0][WIDTH-1:0];
      end

      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .ren_in   (tad_ram_rd_en && (tad_ram_rd_sel == row)),
              .raddr_in (tad_ram_rd_line),
              .rdata_out(tad_ram_rd_tile[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tad_ram_wr_en && (tad_ram_wr_sel == row)),
              .waddr_in (tad_ram_wr_line),
              .wdata_in (tad_ram_wr_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
  endgenerate

endmodule
