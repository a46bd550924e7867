// Parity of the PPU row address, from the pixel counters to the output
// buffer write. We take the parity of the row location where tad_ppu reads
// it off the counters, carry it beside the lane pipe, take out the two word
// select bits at the end of the pipe and compare what is left with the
// parity of the row address that the buffer takes.
module tad_safe_row_parity (
    clk,
    rst_n,
    tad_ppu_loc,
    tad_ppu_loc_s6,
    tad_ppu_wr_valid_s7,
    tad_ppu_wr_addr_s7,
    tad_ppu_addr_alm_s8
);

  `include "tad_defs.vh"

  parameter STAGES = 6;

  localparam LOC_BITS = TAD_SPM_ROW_AW + 2;

  input wire clk;
  input wire rst_n;
  input wire [LOC_BITS-1:0] tad_ppu_loc;
  input wire [1:0] tad_ppu_loc_s6;
  input wire tad_ppu_wr_valid_s7;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  output reg tad_ppu_addr_alm_s8;

  // parity beside the lane pipe
  reg [STAGES:1] tad_ppu_loc_parity_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_loc_parity_pipe <= {STAGES{1'b0}};
    end else begin
      tad_ppu_loc_parity_pipe <= {tad_ppu_loc_parity_pipe[STAGES-1:1], ^tad_ppu_loc};
    end
  end

  // buffer write compare
  reg tad_ppu_wr_parity_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_wr_parity_s7 <= 1'b0;
      tad_ppu_addr_alm_s8  <= 1'b0;
    end else begin
      tad_ppu_wr_parity_s7 <= tad_ppu_loc_parity_pipe[STAGES] ^ (^tad_ppu_loc_s6);
      tad_ppu_addr_alm_s8 <= tad_ppu_wr_valid_s7 && ((^tad_ppu_wr_addr_s7) != tad_ppu_wr_parity_s7);
    end
  end

endmodule
