// Tile information FIFO and write-back pixel address counters of the PPU.
// The OPF pushes one entry per tile pass, and the head entry gives the base,
// strides and width that the counters step through, one pixel per row taken,
// until the tile's last row pops it.
module tad_ppu_pix (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_opf_tinfo_valid,
    tad_ppu_tinfo_ready,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_ppu_row_take,
    tad_ppu_in_end,
    tad_ppu_cur_pix,
    tad_ppu_head_c_done,
    tad_ppu_head_nvalid,
    tad_ppu_fill,
    tad_ppu_tinfo_empty
);

  `include "tad_defs.vh"

  localparam TINFO_DEPTH = 4;
  localparam TINFO_AW = 2;
  localparam PIX_BITS = 20;
  localparam NVALID_BITS = TAD_CH_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire tad_opf_tinfo_valid;
  output wire tad_ppu_tinfo_ready;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_base;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_pix_stride;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_line_stride;
  input wire [8:0] tad_opf_tinfo_out_w;
  input wire [NVALID_BITS-1:0] tad_opf_tinfo_nvalid;
  input wire tad_opf_tinfo_c_done;
  input wire tad_ppu_row_take;
  input wire tad_ppu_in_end;
  output wire [PIX_BITS-1:0] tad_ppu_cur_pix;
  output wire tad_ppu_head_c_done;
  output wire [NVALID_BITS-1:0] tad_ppu_head_nvalid;
  output wire tad_ppu_fill;
  output wire tad_ppu_tinfo_empty;

  // tile information FIFO
  reg [PIX_BITS-1:0] tad_ppu_tinfo_c_base[0:TINFO_DEPTH-1];
  reg [PIX_BITS-1:0] tad_ppu_tinfo_pix_stride[0:TINFO_DEPTH-1];
  reg [PIX_BITS-1:0] tad_ppu_tinfo_line_stride[0:TINFO_DEPTH-1];
  reg [8:0] tad_ppu_tinfo_out_w[0:TINFO_DEPTH-1];
  reg [NVALID_BITS-1:0] tad_ppu_tinfo_nvalid[0:TINFO_DEPTH-1];
  reg [TINFO_DEPTH-1:0] tad_ppu_tinfo_c_done;
  reg [TINFO_AW-1:0] tad_ppu_tinfo_wr_ptr;
  reg [TINFO_AW-1:0] tad_ppu_tinfo_rd_ptr;
  reg [TINFO_AW:0] tad_ppu_tinfo_count;
  wire tad_ppu_tinfo_push;
  wire tad_ppu_tinfo_pop;

  assign tad_ppu_tinfo_ready = tad_ppu_tinfo_count != TINFO_DEPTH[TINFO_AW:0];
  assign tad_ppu_tinfo_push  = tad_opf_tinfo_valid && tad_ppu_tinfo_ready;
  assign tad_ppu_tinfo_pop   = tad_ppu_row_take && tad_ppu_in_end;
  assign tad_ppu_tinfo_empty = tad_ppu_tinfo_count == {(TINFO_AW + 1) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_tinfo_wr_ptr <= {TINFO_AW{1'b0}};
      tad_ppu_tinfo_rd_ptr <= {TINFO_AW{1'b0}};
      tad_ppu_tinfo_count  <= {(TINFO_AW + 1) {1'b0}};
    end else if (tad_cmd_flush) begin
      tad_ppu_tinfo_wr_ptr <= {TINFO_AW{1'b0}};
      tad_ppu_tinfo_rd_ptr <= {TINFO_AW{1'b0}};
      tad_ppu_tinfo_count  <= {(TINFO_AW + 1) {1'b0}};
    end else begin
      if (tad_ppu_tinfo_push) begin
        tad_ppu_tinfo_wr_ptr <= tad_ppu_tinfo_wr_ptr + {{(TINFO_AW - 1) {1'b0}}, 1'b1};
      end
      if (tad_ppu_tinfo_pop) begin
        tad_ppu_tinfo_rd_ptr <= tad_ppu_tinfo_rd_ptr + {{(TINFO_AW - 1) {1'b0}}, 1'b1};
      end
      tad_ppu_tinfo_count <= tad_ppu_tinfo_count + {{TINFO_AW{1'b0}}, tad_ppu_tinfo_push}
          - {{TINFO_AW{1'b0}}, tad_ppu_tinfo_pop};
    end
  end

  always @(posedge clk) begin
    if (tad_ppu_tinfo_push) begin
      tad_ppu_tinfo_c_base[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_c_base;
      tad_ppu_tinfo_pix_stride[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_c_pix_stride;
      tad_ppu_tinfo_line_stride[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_c_line_stride;
      tad_ppu_tinfo_out_w[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_out_w;
      tad_ppu_tinfo_nvalid[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_nvalid;
      tad_ppu_tinfo_c_done[tad_ppu_tinfo_wr_ptr] <= tad_opf_tinfo_c_done;
    end
  end

  // pixel address counters, loaded from the head entry at a tile's first row
  reg tad_ppu_tile_fresh;
  reg [PIX_BITS-1:0] tad_ppu_pix_addr;
  reg [PIX_BITS-1:0] tad_ppu_line_addr;
  reg [8:0] tad_ppu_col;
  wire [PIX_BITS-1:0] tad_ppu_cur_line;
  wire [PIX_BITS-1:0] tad_ppu_next_line;
  wire [8:0] tad_ppu_cur_col;
  wire tad_ppu_line_end;

  assign tad_ppu_cur_pix = tad_ppu_tile_fresh ? tad_ppu_tinfo_c_base[tad_ppu_tinfo_rd_ptr] : tad_ppu_pix_addr;
  assign tad_ppu_cur_line = tad_ppu_tile_fresh ? tad_ppu_tinfo_c_base[tad_ppu_tinfo_rd_ptr] : tad_ppu_line_addr;
  assign tad_ppu_cur_col = tad_ppu_tile_fresh ? 9'd0 : tad_ppu_col;
  assign tad_ppu_next_line = tad_ppu_cur_line + tad_ppu_tinfo_line_stride[tad_ppu_tinfo_rd_ptr];
  assign tad_ppu_line_end = (tad_ppu_cur_col + 9'd1) == tad_ppu_tinfo_out_w[tad_ppu_tinfo_rd_ptr];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_tile_fresh <= 1'b1;
      tad_ppu_pix_addr <= {PIX_BITS{1'b0}};
      tad_ppu_line_addr <= {PIX_BITS{1'b0}};
      tad_ppu_col <= 9'd0;
    end else if (tad_cmd_flush) begin
      tad_ppu_tile_fresh <= 1'b1;
    end else if (tad_ppu_row_take) begin
      tad_ppu_tile_fresh <= tad_ppu_in_end;
      if (tad_ppu_line_end) begin
        tad_ppu_col <= 9'd0;
        tad_ppu_line_addr <= tad_ppu_next_line;
        tad_ppu_pix_addr <= tad_ppu_next_line;
      end else begin
        tad_ppu_col <= tad_ppu_cur_col + 9'd1;
        tad_ppu_line_addr <= tad_ppu_cur_line;
        tad_ppu_pix_addr <= tad_ppu_cur_pix + tad_ppu_tinfo_pix_stride[tad_ppu_tinfo_rd_ptr];
      end
    end
  end

  // Head entry fields for the row control
  assign tad_ppu_head_c_done = tad_ppu_tinfo_c_done[tad_ppu_tinfo_rd_ptr];
  assign tad_ppu_head_nvalid = tad_ppu_tinfo_nvalid[tad_ppu_tinfo_rd_ptr];

  // On the last channel group of a tile whose pixels sit on whole 32-byte
  // rows, a narrow row also writes zeros up to the end of its 32-byte row, so
  // the padding of every pixel is defined. Earlier groups lie below it in the
  // same row, so this never overwrites their data.
  assign tad_ppu_fill = tad_ppu_head_c_done
      && (tad_ppu_tinfo_pix_stride[tad_ppu_tinfo_rd_ptr][4:0] == 5'd0)
      && (tad_ppu_tinfo_line_stride[tad_ppu_tinfo_rd_ptr][4:0] == 5'd0);

endmodule
