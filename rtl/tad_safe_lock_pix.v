// Delayed lockstep of the PPU tile information FIFO and pixel address
// counters. A second tad_ppu_pix runs two cycles behind the primary on its
// inputs delayed by two cycles and is released from reset two cycles later.
module tad_safe_lock_pix (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_opf_tinfo_valid,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_ppu_row_take,
    tad_ppu_in_end,
    tad_ppu_tinfo_ready,
    tad_ppu_cur_pix,
    tad_ppu_head_c_done,
    tad_ppu_head_nvalid,
    tad_ppu_fill,
    tad_ppu_tinfo_empty,
    tad_res_st_lock_flip,
    tad_safe_lock_pix_mismatch
);

  `include "tad_defs.vh"

  localparam PIX_BITS = 20;
  localparam NVALID_BITS = TAD_CH_BITS + 1;
  localparam IN_BITS = 5 + 3 * PIX_BITS + 9 + NVALID_BITS;
  localparam ROW_BITS = PIX_BITS + 2 + NVALID_BITS;
  localparam OUT_BITS = 2 + ROW_BITS;
  localparam FOLD_BITS = 32;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire tad_opf_tinfo_valid;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_base;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_pix_stride;
  input wire [PIX_BITS-1:0] tad_opf_tinfo_c_line_stride;
  input wire [8:0] tad_opf_tinfo_out_w;
  input wire [NVALID_BITS-1:0] tad_opf_tinfo_nvalid;
  input wire tad_opf_tinfo_c_done;
  input wire tad_ppu_row_take;
  input wire tad_ppu_in_end;
  // primary outputs
  input wire tad_ppu_tinfo_ready;
  input wire [PIX_BITS-1:0] tad_ppu_cur_pix;
  input wire tad_ppu_head_c_done;
  input wire [NVALID_BITS-1:0] tad_ppu_head_nvalid;
  input wire tad_ppu_fill;
  input wire tad_ppu_tinfo_empty;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_pix_mismatch;

  wire tad_safe_lock_pix_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_pix_in;
  wire [IN_BITS-1:0] tad_safe_lock_pix_in_d2;
  wire tad_safe_lag_cmd_flush;
  wire tad_safe_lag_opf_tinfo_valid;
  wire [PIX_BITS-1:0] tad_safe_lag_opf_tinfo_c_base;
  wire [PIX_BITS-1:0] tad_safe_lag_opf_tinfo_c_pix_stride;
  wire [PIX_BITS-1:0] tad_safe_lag_opf_tinfo_c_line_stride;
  wire [8:0] tad_safe_lag_opf_tinfo_out_w;
  wire [NVALID_BITS-1:0] tad_safe_lag_opf_tinfo_nvalid;
  wire tad_safe_lag_opf_tinfo_c_done;
  wire tad_safe_lag_ppu_row_take;
  wire tad_safe_lag_ppu_in_end;
  wire tad_safe_copy_ppu_tinfo_ready;
  wire [PIX_BITS-1:0] tad_safe_copy_ppu_cur_pix;
  wire tad_safe_copy_ppu_head_c_done;
  wire [NVALID_BITS-1:0] tad_safe_copy_ppu_head_nvalid;
  wire tad_safe_copy_ppu_fill;
  wire tad_safe_copy_ppu_tinfo_empty;

  wire [ROW_BITS-1:0] tad_safe_lock_pix_row;
  wire [ROW_BITS-1:0] tad_safe_lock_pix_row_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_pix_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_pix_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_pix_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_pix_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_pix_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_pix_primary_s2;
  reg tad_safe_lock_pix_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_pix_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_pix_in = {
    tad_cmd_flush,
    tad_opf_tinfo_valid,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_ppu_row_take,
    tad_ppu_in_end
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_pix_in),
      .tad_safe_delay_out(tad_safe_lock_pix_in_d2)
  );

  assign {
    tad_safe_lag_cmd_flush,
    tad_safe_lag_opf_tinfo_valid,
    tad_safe_lag_opf_tinfo_c_base,
    tad_safe_lag_opf_tinfo_c_pix_stride,
    tad_safe_lag_opf_tinfo_c_line_stride,
    tad_safe_lag_opf_tinfo_out_w,
    tad_safe_lag_opf_tinfo_nvalid,
    tad_safe_lag_opf_tinfo_c_done,
    tad_safe_lag_ppu_row_take,
    tad_safe_lag_ppu_in_end
  } = tad_safe_lock_pix_in_d2;

  // Copy
  tad_ppu_pix u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_pix_rst_n),
      .tad_cmd_flush(tad_safe_lag_cmd_flush),
      .tad_opf_tinfo_valid(tad_safe_lag_opf_tinfo_valid),
      .tad_ppu_tinfo_ready(tad_safe_copy_ppu_tinfo_ready),
      .tad_opf_tinfo_c_base(tad_safe_lag_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_safe_lag_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_safe_lag_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_safe_lag_opf_tinfo_out_w),
      .tad_opf_tinfo_nvalid(tad_safe_lag_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_safe_lag_opf_tinfo_c_done),
      .tad_ppu_row_take(tad_safe_lag_ppu_row_take),
      .tad_ppu_in_end(tad_safe_lag_ppu_in_end),
      .tad_ppu_cur_pix(tad_safe_copy_ppu_cur_pix),
      .tad_ppu_head_c_done(tad_safe_copy_ppu_head_c_done),
      .tad_ppu_head_nvalid(tad_safe_copy_ppu_head_nvalid),
      .tad_ppu_fill(tad_safe_copy_ppu_fill),
      .tad_ppu_tinfo_empty(tad_safe_copy_ppu_tinfo_empty)
  );

  // The head entry is compared only on a row take. Its fields are not reset
  // and stay unknown until the first push, so an idle compare would fold
  // unknown bits into the result in simulation.
  assign tad_safe_lock_pix_row = {
    tad_ppu_cur_pix, tad_ppu_head_c_done, tad_ppu_head_nvalid, tad_ppu_fill
  };
  assign tad_safe_lock_pix_primary = {
    tad_ppu_tinfo_ready, tad_ppu_tinfo_empty, tad_safe_lock_pix_row & {ROW_BITS{tad_ppu_row_take}}
  };

  assign tad_safe_lock_pix_row_copy = {
    tad_safe_copy_ppu_cur_pix,
    tad_safe_copy_ppu_head_c_done,
    tad_safe_copy_ppu_head_nvalid,
    tad_safe_copy_ppu_fill
  };
  assign tad_safe_lock_pix_copy = {
    tad_safe_copy_ppu_tinfo_ready,
    tad_safe_copy_ppu_tinfo_empty,
    tad_safe_lock_pix_row_copy & {ROW_BITS{tad_safe_lag_ppu_row_take}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_pix_primary),
      .tad_safe_fold_out(tad_safe_lock_pix_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_pix_copy),
      .tad_safe_fold_out(tad_safe_lock_pix_copy_fold)
  );

  // Primary fold lined up with the copy, no reset needed as in the other
  // copies because the result flop is held until both registers are loaded
  always @(posedge clk) begin
    tad_safe_lock_pix_primary_s1 <= tad_safe_lock_pix_primary_fold;
    tad_safe_lock_pix_primary_s2 <= tad_safe_lock_pix_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_pix_rst_n) begin
    if (!tad_safe_lock_pix_rst_n) begin
      tad_safe_lock_pix_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_pix_mismatch_s3 <= |(tad_safe_lock_pix_primary_s2 ^ tad_safe_lock_pix_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_pix_mismatch = tad_safe_lock_pix_mismatch_s3;

endmodule
