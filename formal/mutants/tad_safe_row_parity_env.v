// PPU row address parity with the buffer write valid built as tad_ppu builds
// it. The row valid moves down a lane pipe that resets to zero and is cleared
// by a flush, and the write valid is registered from its last entry. The row
// locations and the write address are left free.
module tad_safe_row_parity_env (
    clk,
    rst_n,
    tad_ppu_row_take,
    tad_cmd_flush,
    tad_ppu_loc,
    tad_ppu_loc_s6,
    tad_ppu_wr_addr_s7,
    tad_ppu_addr_alm_s8
);

  `include "tad_defs.vh"

  localparam LANE_STAGES = 6;
  localparam LOC_BITS = TAD_SPM_ROW_AW + 2;

  input wire clk;
  input wire rst_n;
  input wire tad_ppu_row_take;
  input wire tad_cmd_flush;
  input wire [LOC_BITS-1:0] tad_ppu_loc;
  input wire [1:0] tad_ppu_loc_s6;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  output wire tad_ppu_addr_alm_s8;

  // Row valid through the lane stages
  reg [LANE_STAGES:1] tad_ppu_valid_pipe;
  reg tad_ppu_wr_valid_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_ppu_valid_pipe  <= {LANE_STAGES{1'b0}};
      tad_ppu_wr_valid_s7 <= 1'b0;
    end else begin
      if (tad_cmd_flush) tad_ppu_valid_pipe <= {LANE_STAGES{1'b0}};
      else tad_ppu_valid_pipe <= {tad_ppu_valid_pipe[LANE_STAGES-1:1], tad_ppu_row_take};
      tad_ppu_wr_valid_s7 <= tad_ppu_valid_pipe[LANE_STAGES] && !tad_cmd_flush;
    end
  end

  tad_safe_row_parity #(
      .STAGES(LANE_STAGES)
  ) u_row_parity (
      .clk                (clk),
      .rst_n              (rst_n),
      .tad_ppu_loc        (tad_ppu_loc),
      .tad_ppu_loc_s6     (tad_ppu_loc_s6),
      .tad_ppu_wr_valid_s7(tad_ppu_wr_valid_s7),
      .tad_ppu_wr_addr_s7 (tad_ppu_wr_addr_s7),
      .tad_ppu_addr_alm_s8(tad_ppu_addr_alm_s8)
  );

endmodule
