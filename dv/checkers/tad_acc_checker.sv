// Assertions for tad_acc, bound into every instance
module tad_acc_checker (
    clk,
    rst_n,
    tad_opf_row_valid,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_lane,
    tad_array_valid,
    tad_acc_cap_valid_s68,
    tad_acc_cap_last_s68,
    tad_acc_cap_idx_s68,
    tad_ppu_lane_wr_valid,
    tad_ppu_lane_wr_idx,
    tad_acc_seed_res,
    tad_csr_inj_arm,
    tad_csr_inj_target,
    tad_acc_inj_done,
    tad_acc_fill
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire tad_opf_row_valid;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_lane;
  input wire tad_array_valid;
  input wire tad_acc_cap_valid_s68;
  input wire tad_acc_cap_last_s68;
  input wire [TAD_ACC_AW-1:0] tad_acc_cap_idx_s68;
  input wire tad_ppu_lane_wr_valid;
  input wire [TAD_ACC_AW-1:0] tad_ppu_lane_wr_idx;
  input wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  input wire tad_csr_inj_arm;
  input wire tad_csr_inj_target;
  input wire tad_acc_inj_done;
  input wire tad_acc_fill;

  // Per row: writes issued and not yet landed, and the issue cycle of the
  // last row that will write it
  int unsigned chk_cycle;
  int chk_pending[TAD_ACC_ROWS];
  longint chk_write_issue[TAD_ACC_ROWS];
  wire chk_read;
  wire chk_writer;

  assign chk_read   = tad_opf_row_valid && !tad_opf_row_first;
  assign chk_writer = tad_opf_row_valid && !tad_opf_row_last;

  // Array writes are followed by a line of the issued rows kept here, not by
  // the sideband of tad_acc or its RAM write port, so a fault a test puts on
  // the write row or the sideband is left to the design's checks and does
  // not upset this bookkeeping. Entry k holds the row issued k cycles ago.
  localparam int ChkLine = TAD_ACC_WR_LAT - 1;
  logic chk_line_wr[1:ChkLine];
  logic [TAD_ACC_AW-1:0] chk_line_idx[1:ChkLine];
  logic chk_wr_en;
  logic [TAD_ACC_AW-1:0] chk_wr_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wr_en  <= 1'b0;
      chk_wr_idx <= '0;
      for (int k = 1; k <= ChkLine; k++) begin
        chk_line_wr[k]  <= 1'b0;
        chk_line_idx[k] <= '0;
      end
    end else begin
      chk_line_wr[1]  <= chk_writer && !tad_opf_row_lane;
      chk_line_idx[1] <= tad_opf_row_idx;
      for (int k = 2; k <= ChkLine; k++) begin
        chk_line_wr[k]  <= chk_line_wr[k-1];
        chk_line_idx[k] <= chk_line_idx[k-1];
      end
      chk_wr_en  <= tad_ppu_lane_wr_valid || chk_line_wr[ChkLine];
      chk_wr_idx <= tad_ppu_lane_wr_valid ? tad_ppu_lane_wr_idx : chk_line_idx[ChkLine];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_cycle <= 0;
      for (int i = 0; i < TAD_ACC_ROWS; i++) begin
        chk_pending[i] <= 0;
        chk_write_issue[i] <= -longint'(TAD_PASS_SPACING);
      end
    end else begin
      chk_cycle <= chk_cycle + 1;
      if (chk_writer && chk_wr_en && tad_opf_row_idx == chk_wr_idx) begin
        chk_write_issue[tad_opf_row_idx] <= chk_cycle;
      end else begin
        if (chk_writer) begin
          chk_pending[tad_opf_row_idx] <= chk_pending[tad_opf_row_idx] + 1;
          chk_write_issue[tad_opf_row_idx] <= chk_cycle;
        end
        if (chk_wr_en) begin
          chk_pending[chk_wr_idx] <= chk_pending[chk_wr_idx] - 1;
        end
      end
    end
  end

  // read after the write of the previous pass has landed
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) chk_read |-> chk_pending[tad_opf_row_idx] == 0);

  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_read |-> (longint'(chk_cycle) - chk_write_issue[tad_opf_row_idx]) >= TAD_PASS_SPACING);

  // a write without a matching issue
  a_write_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_wr_en |-> chk_pending[chk_wr_idx] > 0);

  // array result exactly on the timeline, for array rows only
  a_array_timing :
  assert property (@(posedge clk) disable iff (!rst_n) ##TAD_ARRAY_OUT(tad_array_valid == $past(
      tad_opf_row_valid && !tad_opf_row_lane, TAD_ARRAY_OUT
  )));

  // a lane write never meets an array write at the write port
  a_write_port_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      tad_ppu_lane_wr_valid |-> !(tad_acc_cap_valid_s68 && !tad_acc_cap_last_s68));

  // seed residues are never the code 3
  for (genvar n = 0; n < TAD_CHANNELS; n++) begin : g_res
    a_seed_res_code :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        tad_opf_row_valid, TAD_SEED_LAT
    ) |-> tad_acc_seed_res[n*2+:2] != 2'd3);
  end

  // the start-up fill ends before the first row is issued
  a_fill_before_rows :
  assert property (@(posedge clk) disable iff (!rst_n) tad_opf_row_valid |-> !tad_acc_fill);

  a_inj_armed :
  assert property (@(posedge clk) disable iff (!rst_n) tad_acc_inj_done |-> $past(
      tad_csr_inj_arm && tad_csr_inj_target
  ));

endmodule

bind tad_acc tad_acc_checker u_tad_acc_checker (.*);
