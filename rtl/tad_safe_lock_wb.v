// Delayed lockstep of the write-back address control of tad_ppu. A second
// tad_ppu_wb runs two cycles behind the primary on the buffer write inputs
// delayed by two cycles and is released from reset two cycles later. The
// copy is built with one-bit data and residue fields tied to zero, because
// the write-back data is covered by its residue and only the address, mask
// and flow control are compared.
module tad_safe_lock_wb (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_ppu_wr_valid_s7,
    tad_ppu_wr_count_s7,
    tad_ppu_wr_mask_s7,
    tad_ppu_wr_addr_s7,
    tad_ppu_wr_cdone_s7,
    tad_spm_wb_gnt,
    tad_ppu_wb_req,
    tad_ppu_wb_addr,
    tad_ppu_wb_mask,
    tad_ppu_credit,
    tad_ppu_c_done,
    tad_ppu_wb_empty,
    tad_res_st_lock_flip,
    tad_safe_lock_wb_mismatch
);

  `include "tad_defs.vh"

  localparam BANKS = TAD_CHANNELS / 8;
  localparam BANK_BITS = $clog2(BANKS);
  localparam IN_BITS = 9 + BANK_BITS + TAD_SPM_ROW_AW;
  localparam ROW_BITS = 4 + TAD_SPM_ROW_AW;
  localparam OUT_BITS = 4 + ROW_BITS;
  localparam FOLD_BITS = 32;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire tad_ppu_wr_valid_s7;
  input wire [BANK_BITS:0] tad_ppu_wr_count_s7;
  input wire [3:0] tad_ppu_wr_mask_s7;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  input wire tad_ppu_wr_cdone_s7;
  input wire tad_spm_wb_gnt;
  // primary outputs
  input wire tad_ppu_wb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  input wire [3:0] tad_ppu_wb_mask;
  input wire tad_ppu_credit;
  input wire tad_ppu_c_done;
  input wire tad_ppu_wb_empty;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_wb_mismatch;

  wire tad_safe_lock_wb_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_wb_in;
  wire [IN_BITS-1:0] tad_safe_lock_wb_in_d2;
  wire tad_safe_lag_cmd_flush;
  wire tad_safe_lag_ppu_wr_valid_s7;
  wire [BANK_BITS:0] tad_safe_lag_ppu_wr_count_s7;
  wire [3:0] tad_safe_lag_ppu_wr_mask_s7;
  wire [TAD_SPM_ROW_AW-1:0] tad_safe_lag_ppu_wr_addr_s7;
  wire tad_safe_lag_ppu_wr_cdone_s7;
  wire tad_safe_lag_spm_wb_gnt;
  wire tad_safe_copy_ppu_wb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_safe_copy_ppu_wb_addr;
  wire tad_safe_copy_ppu_wb_data;
  wire tad_safe_copy_ppu_wb_res;
  wire [3:0] tad_safe_copy_ppu_wb_mask;
  wire tad_safe_copy_ppu_credit;
  wire tad_safe_copy_ppu_c_done;
  wire tad_safe_copy_ppu_wb_empty;

  wire [ROW_BITS-1:0] tad_safe_lock_wb_row;
  wire [ROW_BITS-1:0] tad_safe_lock_wb_row_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_wb_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_wb_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_wb_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_wb_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_wb_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_wb_primary_s2;
  reg tad_safe_lock_wb_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_wb_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_wb_in = {
    tad_cmd_flush,
    tad_ppu_wr_valid_s7,
    tad_ppu_wr_count_s7,
    tad_ppu_wr_mask_s7,
    tad_ppu_wr_addr_s7,
    tad_ppu_wr_cdone_s7,
    tad_spm_wb_gnt
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_wb_in),
      .tad_safe_delay_out(tad_safe_lock_wb_in_d2)
  );

  assign {
    tad_safe_lag_cmd_flush,
    tad_safe_lag_ppu_wr_valid_s7,
    tad_safe_lag_ppu_wr_count_s7,
    tad_safe_lag_ppu_wr_mask_s7,
    tad_safe_lag_ppu_wr_addr_s7,
    tad_safe_lag_ppu_wr_cdone_s7,
    tad_safe_lag_spm_wb_gnt
  } = tad_safe_lock_wb_in_d2;

  // Copy
  tad_ppu_wb #(
      .ROW_DATA_BITS(1),
      .ROW_RES_BITS (1)
  ) u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_wb_rst_n),
      .tad_cmd_flush(tad_safe_lag_cmd_flush),
      .tad_ppu_wr_valid_s7(tad_safe_lag_ppu_wr_valid_s7),
      .tad_ppu_wr_count_s7(tad_safe_lag_ppu_wr_count_s7),
      .tad_ppu_wr_data_s7({BANKS{1'b0}}),
      .tad_ppu_wr_res_s7({BANKS{1'b0}}),
      .tad_ppu_wr_mask_s7(tad_safe_lag_ppu_wr_mask_s7),
      .tad_ppu_wr_addr_s7(tad_safe_lag_ppu_wr_addr_s7),
      .tad_ppu_wr_cdone_s7(tad_safe_lag_ppu_wr_cdone_s7),
      .tad_ppu_wb_req(tad_safe_copy_ppu_wb_req),
      .tad_ppu_wb_addr(tad_safe_copy_ppu_wb_addr),
      .tad_ppu_wb_data(tad_safe_copy_ppu_wb_data),
      .tad_ppu_wb_res(tad_safe_copy_ppu_wb_res),
      .tad_ppu_wb_mask(tad_safe_copy_ppu_wb_mask),
      .tad_spm_wb_gnt(tad_safe_lag_spm_wb_gnt),
      .tad_ppu_credit(tad_safe_copy_ppu_credit),
      .tad_ppu_c_done(tad_safe_copy_ppu_c_done),
      .tad_ppu_wb_empty(tad_safe_copy_ppu_wb_empty)
  );

  // Compared outputs, the row address and mask only while a request is up
  assign tad_safe_lock_wb_row = {tad_ppu_wb_addr, tad_ppu_wb_mask};
  assign tad_safe_lock_wb_primary = {
    tad_ppu_wb_req,
    tad_ppu_credit,
    tad_ppu_c_done,
    tad_ppu_wb_empty,
    tad_safe_lock_wb_row & {ROW_BITS{tad_ppu_wb_req}}
  };

  assign tad_safe_lock_wb_row_copy = {tad_safe_copy_ppu_wb_addr, tad_safe_copy_ppu_wb_mask};
  assign tad_safe_lock_wb_copy = {
    tad_safe_copy_ppu_wb_req,
    tad_safe_copy_ppu_credit,
    tad_safe_copy_ppu_c_done,
    tad_safe_copy_ppu_wb_empty,
    tad_safe_lock_wb_row_copy & {ROW_BITS{tad_safe_copy_ppu_wb_req}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_wb_primary),
      .tad_safe_fold_out(tad_safe_lock_wb_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_wb_copy),
      .tad_safe_fold_out(tad_safe_lock_wb_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_wb_primary_s1 <= tad_safe_lock_wb_primary_fold;
    tad_safe_lock_wb_primary_s2 <= tad_safe_lock_wb_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_wb_rst_n) begin
    if (!tad_safe_lock_wb_rst_n) begin
      tad_safe_lock_wb_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_wb_mismatch_s3 <= |(tad_safe_lock_wb_primary_s2 ^ tad_safe_lock_wb_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_wb_mismatch = tad_safe_lock_wb_mismatch_s3;

endmodule
