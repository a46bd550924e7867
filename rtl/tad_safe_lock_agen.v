// Delayed lockstep of the A address generator of tad_opf. A second
// tad_opf_agen runs two cycles behind the primary on the same inputs delayed
// by two cycles, and is released from reset two cycles later. The XOR folds
// of both output sets are compared every cycle.
module tad_safe_lock_agen (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_opf_agen_cmd_avail,
    tad_opf_agen_a_base,
    tad_opf_agen_pix_stride,
    tad_opf_agen_line_stride,
    tad_opf_agen_band_row0,
    tad_opf_agen_in_h,
    tad_opf_agen_in_w,
    tad_opf_agen_in_c,
    tad_opf_agen_oh0,
    tad_opf_agen_out_w,
    tad_opf_agen_pixels,
    tad_opf_agen_kw,
    tad_opf_agen_sh,
    tad_opf_agen_sw,
    tad_opf_agen_dh,
    tad_opf_agen_dw,
    tad_opf_agen_pt,
    tad_opf_agen_pl,
    tad_opf_agen_chunks,
    tad_opf_agen_pass_count,
    tad_opf_agen_kc0,
    tad_opf_agen_kr0,
    tad_opf_agen_chunk0,
    tad_opf_agen_release,
    tad_opf_aret_space,
    tad_spm_a_gnt,
    tad_opf_agen_cmd_done,
    tad_opf_agen_reserve,
    tad_opf_spma_req,
    tad_opf_spma_addr,
    tad_opf_agen_alloc,
    tad_opf_agen_alloc_pad,
    tad_opf_agen_alloc_nibbles,
    tad_opf_agen_alloc_release,
    tad_opf_agen_busy,
    tad_res_st_lock_flip,
    tad_safe_lock_agen_mismatch
);

  `include "tad_defs.vh"

  localparam IN_BITS = 243;
  localparam OUT_BITS = 14 + TAD_SPM_ROW_AW;
  localparam FOLD_BITS = 32;
  localparam SPMA_BITS = TAD_SPM_ROW_AW;
  localparam ALLOC_BITS = 9;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire tad_opf_agen_cmd_avail;
  input wire [19:0] tad_opf_agen_a_base;
  input wire [19:0] tad_opf_agen_pix_stride;
  input wire [19:0] tad_opf_agen_line_stride;
  input wire [15:0] tad_opf_agen_band_row0;
  input wire [15:0] tad_opf_agen_in_h;
  input wire [15:0] tad_opf_agen_in_w;
  input wire [15:0] tad_opf_agen_in_c;
  input wire [15:0] tad_opf_agen_oh0;
  input wire [8:0] tad_opf_agen_out_w;
  input wire [8:0] tad_opf_agen_pixels;
  input wire [3:0] tad_opf_agen_kw;
  input wire [3:0] tad_opf_agen_sh;
  input wire [3:0] tad_opf_agen_sw;
  input wire [3:0] tad_opf_agen_dh;
  input wire [3:0] tad_opf_agen_dw;
  input wire [3:0] tad_opf_agen_pt;
  input wire [3:0] tad_opf_agen_pl;
  input wire [11:0] tad_opf_agen_chunks;
  input wire [15:0] tad_opf_agen_pass_count;
  input wire [3:0] tad_opf_agen_kc0;
  input wire [3:0] tad_opf_agen_kr0;
  input wire [11:0] tad_opf_agen_chunk0;
  input wire tad_opf_agen_release;
  input wire tad_opf_aret_space;
  input wire tad_spm_a_gnt;
  // primary outputs
  input wire tad_opf_agen_cmd_done;
  input wire tad_opf_agen_reserve;
  input wire tad_opf_spma_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  input wire tad_opf_agen_alloc;
  input wire tad_opf_agen_alloc_pad;
  input wire [6:0] tad_opf_agen_alloc_nibbles;
  input wire tad_opf_agen_alloc_release;
  input wire tad_opf_agen_busy;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_agen_mismatch;

  wire tad_safe_lock_agen_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_agen_in;
  wire [IN_BITS-1:0] tad_safe_lock_agen_in_d2;
  wire tad_safe_lag_cmd_flush;
  wire [3:0] tad_safe_lag_cmd_cfg_afmt;
  wire tad_safe_lag_opf_agen_cmd_avail;
  wire [19:0] tad_safe_lag_opf_agen_a_base;
  wire [19:0] tad_safe_lag_opf_agen_pix_stride;
  wire [19:0] tad_safe_lag_opf_agen_line_stride;
  wire [15:0] tad_safe_lag_opf_agen_band_row0;
  wire [15:0] tad_safe_lag_opf_agen_in_h;
  wire [15:0] tad_safe_lag_opf_agen_in_w;
  wire [15:0] tad_safe_lag_opf_agen_in_c;
  wire [15:0] tad_safe_lag_opf_agen_oh0;
  wire [8:0] tad_safe_lag_opf_agen_out_w;
  wire [8:0] tad_safe_lag_opf_agen_pixels;
  wire [3:0] tad_safe_lag_opf_agen_kw;
  wire [3:0] tad_safe_lag_opf_agen_sh;
  wire [3:0] tad_safe_lag_opf_agen_sw;
  wire [3:0] tad_safe_lag_opf_agen_dh;
  wire [3:0] tad_safe_lag_opf_agen_dw;
  wire [3:0] tad_safe_lag_opf_agen_pt;
  wire [3:0] tad_safe_lag_opf_agen_pl;
  wire [11:0] tad_safe_lag_opf_agen_chunks;
  wire [15:0] tad_safe_lag_opf_agen_pass_count;
  wire [3:0] tad_safe_lag_opf_agen_kc0;
  wire [3:0] tad_safe_lag_opf_agen_kr0;
  wire [11:0] tad_safe_lag_opf_agen_chunk0;
  wire tad_safe_lag_opf_agen_release;
  wire tad_safe_lag_opf_aret_space;
  wire tad_safe_lag_spm_a_gnt;
  wire tad_safe_copy_opf_agen_cmd_done;
  wire tad_safe_copy_opf_agen_reserve;
  wire tad_safe_copy_opf_spma_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_safe_copy_opf_spma_addr;
  wire tad_safe_copy_opf_agen_alloc;
  wire tad_safe_copy_opf_agen_alloc_pad;
  wire [6:0] tad_safe_copy_opf_agen_alloc_nibbles;
  wire tad_safe_copy_opf_agen_alloc_release;
  wire tad_safe_copy_opf_agen_busy;

  wire [SPMA_BITS-1:0] tad_safe_lock_agen_spma;
  wire [SPMA_BITS-1:0] tad_safe_lock_agen_spma_copy;
  wire [ALLOC_BITS-1:0] tad_safe_lock_agen_alloc;
  wire [ALLOC_BITS-1:0] tad_safe_lock_agen_alloc_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_agen_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_agen_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_agen_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_agen_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_agen_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_agen_primary_s2;
  reg tad_safe_lock_agen_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_agen_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_agen_in = {
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_opf_agen_cmd_avail,
    tad_opf_agen_a_base,
    tad_opf_agen_pix_stride,
    tad_opf_agen_line_stride,
    tad_opf_agen_band_row0,
    tad_opf_agen_in_h,
    tad_opf_agen_in_w,
    tad_opf_agen_in_c,
    tad_opf_agen_oh0,
    tad_opf_agen_out_w,
    tad_opf_agen_pixels,
    tad_opf_agen_kw,
    tad_opf_agen_sh,
    tad_opf_agen_sw,
    tad_opf_agen_dh,
    tad_opf_agen_dw,
    tad_opf_agen_pt,
    tad_opf_agen_pl,
    tad_opf_agen_chunks,
    tad_opf_agen_pass_count,
    tad_opf_agen_kc0,
    tad_opf_agen_kr0,
    tad_opf_agen_chunk0,
    tad_opf_agen_release,
    tad_opf_aret_space,
    tad_spm_a_gnt
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_agen_in),
      .tad_safe_delay_out(tad_safe_lock_agen_in_d2)
  );

  assign {
    tad_safe_lag_cmd_flush,
    tad_safe_lag_cmd_cfg_afmt,
    tad_safe_lag_opf_agen_cmd_avail,
    tad_safe_lag_opf_agen_a_base,
    tad_safe_lag_opf_agen_pix_stride,
    tad_safe_lag_opf_agen_line_stride,
    tad_safe_lag_opf_agen_band_row0,
    tad_safe_lag_opf_agen_in_h,
    tad_safe_lag_opf_agen_in_w,
    tad_safe_lag_opf_agen_in_c,
    tad_safe_lag_opf_agen_oh0,
    tad_safe_lag_opf_agen_out_w,
    tad_safe_lag_opf_agen_pixels,
    tad_safe_lag_opf_agen_kw,
    tad_safe_lag_opf_agen_sh,
    tad_safe_lag_opf_agen_sw,
    tad_safe_lag_opf_agen_dh,
    tad_safe_lag_opf_agen_dw,
    tad_safe_lag_opf_agen_pt,
    tad_safe_lag_opf_agen_pl,
    tad_safe_lag_opf_agen_chunks,
    tad_safe_lag_opf_agen_pass_count,
    tad_safe_lag_opf_agen_kc0,
    tad_safe_lag_opf_agen_kr0,
    tad_safe_lag_opf_agen_chunk0,
    tad_safe_lag_opf_agen_release,
    tad_safe_lag_opf_aret_space,
    tad_safe_lag_spm_a_gnt
  } = tad_safe_lock_agen_in_d2;

  // Copy
  tad_opf_agen u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_agen_rst_n),
      .tad_cmd_flush(tad_safe_lag_cmd_flush),
      .tad_cmd_cfg_afmt(tad_safe_lag_cmd_cfg_afmt),
      .tad_opf_agen_cmd_avail(tad_safe_lag_opf_agen_cmd_avail),
      .tad_opf_agen_a_base(tad_safe_lag_opf_agen_a_base),
      .tad_opf_agen_pix_stride(tad_safe_lag_opf_agen_pix_stride),
      .tad_opf_agen_line_stride(tad_safe_lag_opf_agen_line_stride),
      .tad_opf_agen_band_row0(tad_safe_lag_opf_agen_band_row0),
      .tad_opf_agen_in_h(tad_safe_lag_opf_agen_in_h),
      .tad_opf_agen_in_w(tad_safe_lag_opf_agen_in_w),
      .tad_opf_agen_in_c(tad_safe_lag_opf_agen_in_c),
      .tad_opf_agen_oh0(tad_safe_lag_opf_agen_oh0),
      .tad_opf_agen_out_w(tad_safe_lag_opf_agen_out_w),
      .tad_opf_agen_pixels(tad_safe_lag_opf_agen_pixels),
      .tad_opf_agen_kw(tad_safe_lag_opf_agen_kw),
      .tad_opf_agen_sh(tad_safe_lag_opf_agen_sh),
      .tad_opf_agen_sw(tad_safe_lag_opf_agen_sw),
      .tad_opf_agen_dh(tad_safe_lag_opf_agen_dh),
      .tad_opf_agen_dw(tad_safe_lag_opf_agen_dw),
      .tad_opf_agen_pt(tad_safe_lag_opf_agen_pt),
      .tad_opf_agen_pl(tad_safe_lag_opf_agen_pl),
      .tad_opf_agen_chunks(tad_safe_lag_opf_agen_chunks),
      .tad_opf_agen_pass_count(tad_safe_lag_opf_agen_pass_count),
      .tad_opf_agen_kc0(tad_safe_lag_opf_agen_kc0),
      .tad_opf_agen_kr0(tad_safe_lag_opf_agen_kr0),
      .tad_opf_agen_chunk0(tad_safe_lag_opf_agen_chunk0),
      .tad_opf_agen_release(tad_safe_lag_opf_agen_release),
      .tad_opf_aret_space(tad_safe_lag_opf_aret_space),
      .tad_spm_a_gnt(tad_safe_lag_spm_a_gnt),
      .tad_opf_agen_cmd_done(tad_safe_copy_opf_agen_cmd_done),
      .tad_opf_agen_reserve(tad_safe_copy_opf_agen_reserve),
      .tad_opf_spma_req(tad_safe_copy_opf_spma_req),
      .tad_opf_spma_addr(tad_safe_copy_opf_spma_addr),
      .tad_opf_agen_alloc(tad_safe_copy_opf_agen_alloc),
      .tad_opf_agen_alloc_pad(tad_safe_copy_opf_agen_alloc_pad),
      .tad_opf_agen_alloc_nibbles(tad_safe_copy_opf_agen_alloc_nibbles),
      .tad_opf_agen_alloc_release(tad_safe_copy_opf_agen_alloc_release),
      .tad_opf_agen_busy(tad_safe_copy_opf_agen_busy)
  );

  // Compared outputs, each payload only while its valid is high
  assign tad_safe_lock_agen_spma = {tad_opf_spma_addr};
  assign tad_safe_lock_agen_alloc = {
    tad_opf_agen_alloc_pad, tad_opf_agen_alloc_nibbles, tad_opf_agen_alloc_release
  };
  assign tad_safe_lock_agen_primary = {
    tad_opf_agen_cmd_done,
    tad_opf_agen_reserve,
    tad_opf_spma_req,
    tad_opf_agen_alloc,
    tad_opf_agen_busy,
    tad_safe_lock_agen_spma & {SPMA_BITS{tad_opf_spma_req}},
    tad_safe_lock_agen_alloc & {ALLOC_BITS{tad_opf_agen_alloc}}
  };

  assign tad_safe_lock_agen_spma_copy = {tad_safe_copy_opf_spma_addr};
  assign tad_safe_lock_agen_alloc_copy = {
    tad_safe_copy_opf_agen_alloc_pad,
    tad_safe_copy_opf_agen_alloc_nibbles,
    tad_safe_copy_opf_agen_alloc_release
  };
  assign tad_safe_lock_agen_copy = {
    tad_safe_copy_opf_agen_cmd_done,
    tad_safe_copy_opf_agen_reserve,
    tad_safe_copy_opf_spma_req,
    tad_safe_copy_opf_agen_alloc,
    tad_safe_copy_opf_agen_busy,
    tad_safe_lock_agen_spma_copy & {SPMA_BITS{tad_safe_copy_opf_spma_req}},
    tad_safe_lock_agen_alloc_copy & {ALLOC_BITS{tad_safe_copy_opf_agen_alloc}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_agen_primary),
      .tad_safe_fold_out(tad_safe_lock_agen_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_agen_copy),
      .tad_safe_fold_out(tad_safe_lock_agen_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_agen_primary_s1 <= tad_safe_lock_agen_primary_fold;
    tad_safe_lock_agen_primary_s2 <= tad_safe_lock_agen_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_agen_rst_n) begin
    if (!tad_safe_lock_agen_rst_n) begin
      tad_safe_lock_agen_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_agen_mismatch_s3 <= |(tad_safe_lock_agen_primary_s2 ^ tad_safe_lock_agen_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_agen_mismatch = tad_safe_lock_agen_mismatch_s3;

endmodule
