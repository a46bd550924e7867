// Delayed lockstep of the row issue control of tad_opf. A second
// tad_opf_issue runs two cycles behind the primary on the same inputs delayed
// by two cycles and is released from reset two cycles later. The XOR folds
// of the row sideband, issue flags, tile information and events are compared.
module tad_safe_lock_issue (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_mode,
    tad_opf_issue_head_avail,
    tad_opf_issue_pixels,
    tad_opf_issue_pass_count,
    tad_opf_issue_first_run,
    tad_opf_issue_last_run,
    tad_opf_issue_head_psel,
    tad_opf_issue_c_base,
    tad_opf_issue_c_pix_stride,
    tad_opf_issue_c_line_stride,
    tad_opf_issue_out_w,
    tad_opf_issue_nvalid,
    tad_opf_issue_c_done,
    tad_opf_aret_ready,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_ppu_credit,
    tad_ppu_tinfo_ready,
    tad_opf_issue_fire,
    tad_opf_issue_lane,
    tad_opf_issue_bsel,
    tad_opf_issue_psel,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_opf_row_valid,
    tad_opf_row_lane,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_tinfo_valid,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_pixels,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_opf_ev_issue,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_opf_issue_busy,
    tad_res_st_lock_flip,
    tad_safe_lock_issue_mismatch
);

  `include "tad_defs.vh"

  localparam NVALID_BITS = TAD_CH_BITS + 1;
  localparam IN_BITS = 113 + NVALID_BITS;
  localparam TINFO_BITS = 79 + NVALID_BITS;
  localparam OUT_BITS = 20 + TAD_ACC_AW + TINFO_BITS;
  localparam FOLD_BITS = 32;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_ofmt;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire tad_opf_issue_head_avail;
  input wire [8:0] tad_opf_issue_pixels;
  input wire [15:0] tad_opf_issue_pass_count;
  input wire tad_opf_issue_first_run;
  input wire tad_opf_issue_last_run;
  input wire tad_opf_issue_head_psel;
  input wire [19:0] tad_opf_issue_c_base;
  input wire [19:0] tad_opf_issue_c_pix_stride;
  input wire [19:0] tad_opf_issue_c_line_stride;
  input wire [8:0] tad_opf_issue_out_w;
  input wire [NVALID_BITS-1:0] tad_opf_issue_nvalid;
  input wire tad_opf_issue_c_done;
  input wire tad_opf_aret_ready;
  input wire [1:0] tad_opf_bload_b_loaded;
  input wire [1:0] tad_opf_bload_p_loaded;
  input wire tad_ppu_credit;
  input wire tad_ppu_tinfo_ready;
  // primary outputs
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_lane;
  input wire tad_opf_issue_bsel;
  input wire tad_opf_issue_psel;
  input wire tad_opf_issue_pass_end;
  input wire tad_opf_issue_cmd_end;
  input wire tad_opf_row_valid;
  input wire tad_opf_row_lane;
  input wire tad_opf_row_first;
  input wire tad_opf_row_last;
  input wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  input wire tad_opf_row_psel;
  input wire tad_opf_row_end;
  input wire tad_opf_tinfo_valid;
  input wire [19:0] tad_opf_tinfo_c_base;
  input wire [19:0] tad_opf_tinfo_c_pix_stride;
  input wire [19:0] tad_opf_tinfo_c_line_stride;
  input wire [8:0] tad_opf_tinfo_out_w;
  input wire [8:0] tad_opf_tinfo_pixels;
  input wire [NVALID_BITS-1:0] tad_opf_tinfo_nvalid;
  input wire tad_opf_tinfo_c_done;
  input wire tad_opf_ev_issue;
  input wire tad_opf_ev_stall_a;
  input wire tad_opf_ev_stall_b;
  input wire tad_opf_ev_stall_param;
  input wire tad_opf_ev_stall_spacing;
  input wire tad_opf_ev_stall_credit;
  input wire tad_opf_issue_busy;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_issue_mismatch;

  wire tad_safe_lock_issue_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_issue_in;
  wire [IN_BITS-1:0] tad_safe_lock_issue_in_d2;
  wire tad_safe_lag_cmd_flush;
  wire [3:0] tad_safe_lag_cmd_cfg_ofmt;
  wire [1:0] tad_safe_lag_cmd_cfg_mode;
  wire tad_safe_lag_opf_issue_head_avail;
  wire [8:0] tad_safe_lag_opf_issue_pixels;
  wire [15:0] tad_safe_lag_opf_issue_pass_count;
  wire tad_safe_lag_opf_issue_first_run;
  wire tad_safe_lag_opf_issue_last_run;
  wire tad_safe_lag_opf_issue_head_psel;
  wire [19:0] tad_safe_lag_opf_issue_c_base;
  wire [19:0] tad_safe_lag_opf_issue_c_pix_stride;
  wire [19:0] tad_safe_lag_opf_issue_c_line_stride;
  wire [8:0] tad_safe_lag_opf_issue_out_w;
  wire [NVALID_BITS-1:0] tad_safe_lag_opf_issue_nvalid;
  wire tad_safe_lag_opf_issue_c_done;
  wire tad_safe_lag_opf_aret_ready;
  wire [1:0] tad_safe_lag_opf_bload_b_loaded;
  wire [1:0] tad_safe_lag_opf_bload_p_loaded;
  wire tad_safe_lag_ppu_credit;
  wire tad_safe_lag_ppu_tinfo_ready;
  wire tad_safe_copy_opf_issue_fire;
  wire tad_safe_copy_opf_issue_lane;
  wire tad_safe_copy_opf_issue_bsel;
  wire tad_safe_copy_opf_issue_psel;
  wire tad_safe_copy_opf_issue_pass_end;
  wire tad_safe_copy_opf_issue_cmd_end;
  wire tad_safe_copy_opf_row_valid;
  wire tad_safe_copy_opf_row_lane;
  wire tad_safe_copy_opf_row_first;
  wire tad_safe_copy_opf_row_last;
  wire [TAD_ACC_AW-1:0] tad_safe_copy_opf_row_idx;
  wire tad_safe_copy_opf_row_psel;
  wire tad_safe_copy_opf_row_end;
  wire tad_safe_copy_opf_tinfo_valid;
  wire [19:0] tad_safe_copy_opf_tinfo_c_base;
  wire [19:0] tad_safe_copy_opf_tinfo_c_pix_stride;
  wire [19:0] tad_safe_copy_opf_tinfo_c_line_stride;
  wire [8:0] tad_safe_copy_opf_tinfo_out_w;
  wire [8:0] tad_safe_copy_opf_tinfo_pixels;
  wire [NVALID_BITS-1:0] tad_safe_copy_opf_tinfo_nvalid;
  wire tad_safe_copy_opf_tinfo_c_done;
  wire tad_safe_copy_opf_ev_issue;
  wire tad_safe_copy_opf_ev_stall_a;
  wire tad_safe_copy_opf_ev_stall_b;
  wire tad_safe_copy_opf_ev_stall_param;
  wire tad_safe_copy_opf_ev_stall_spacing;
  wire tad_safe_copy_opf_ev_stall_credit;
  wire tad_safe_copy_opf_issue_busy;

  wire [TINFO_BITS-1:0] tad_safe_lock_issue_tinfo;
  wire [TINFO_BITS-1:0] tad_safe_lock_issue_tinfo_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_issue_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_issue_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_issue_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_issue_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_issue_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_issue_primary_s2;
  reg tad_safe_lock_issue_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_issue_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_issue_in = {
    tad_cmd_flush,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_mode,
    tad_opf_issue_head_avail,
    tad_opf_issue_pixels,
    tad_opf_issue_pass_count,
    tad_opf_issue_first_run,
    tad_opf_issue_last_run,
    tad_opf_issue_head_psel,
    tad_opf_issue_c_base,
    tad_opf_issue_c_pix_stride,
    tad_opf_issue_c_line_stride,
    tad_opf_issue_out_w,
    tad_opf_issue_nvalid,
    tad_opf_issue_c_done,
    tad_opf_aret_ready,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_ppu_credit,
    tad_ppu_tinfo_ready
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_issue_in),
      .tad_safe_delay_out(tad_safe_lock_issue_in_d2)
  );

  assign {
    tad_safe_lag_cmd_flush,
    tad_safe_lag_cmd_cfg_ofmt,
    tad_safe_lag_cmd_cfg_mode,
    tad_safe_lag_opf_issue_head_avail,
    tad_safe_lag_opf_issue_pixels,
    tad_safe_lag_opf_issue_pass_count,
    tad_safe_lag_opf_issue_first_run,
    tad_safe_lag_opf_issue_last_run,
    tad_safe_lag_opf_issue_head_psel,
    tad_safe_lag_opf_issue_c_base,
    tad_safe_lag_opf_issue_c_pix_stride,
    tad_safe_lag_opf_issue_c_line_stride,
    tad_safe_lag_opf_issue_out_w,
    tad_safe_lag_opf_issue_nvalid,
    tad_safe_lag_opf_issue_c_done,
    tad_safe_lag_opf_aret_ready,
    tad_safe_lag_opf_bload_b_loaded,
    tad_safe_lag_opf_bload_p_loaded,
    tad_safe_lag_ppu_credit,
    tad_safe_lag_ppu_tinfo_ready
  } = tad_safe_lock_issue_in_d2;

  // Copy
  tad_opf_issue u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_issue_rst_n),
      .tad_cmd_flush(tad_safe_lag_cmd_flush),
      .tad_cmd_cfg_ofmt(tad_safe_lag_cmd_cfg_ofmt),
      .tad_cmd_cfg_mode(tad_safe_lag_cmd_cfg_mode),
      .tad_opf_issue_head_avail(tad_safe_lag_opf_issue_head_avail),
      .tad_opf_issue_pixels(tad_safe_lag_opf_issue_pixels),
      .tad_opf_issue_pass_count(tad_safe_lag_opf_issue_pass_count),
      .tad_opf_issue_first_run(tad_safe_lag_opf_issue_first_run),
      .tad_opf_issue_last_run(tad_safe_lag_opf_issue_last_run),
      .tad_opf_issue_head_psel(tad_safe_lag_opf_issue_head_psel),
      .tad_opf_issue_c_base(tad_safe_lag_opf_issue_c_base),
      .tad_opf_issue_c_pix_stride(tad_safe_lag_opf_issue_c_pix_stride),
      .tad_opf_issue_c_line_stride(tad_safe_lag_opf_issue_c_line_stride),
      .tad_opf_issue_out_w(tad_safe_lag_opf_issue_out_w),
      .tad_opf_issue_nvalid(tad_safe_lag_opf_issue_nvalid),
      .tad_opf_issue_c_done(tad_safe_lag_opf_issue_c_done),
      .tad_opf_aret_ready(tad_safe_lag_opf_aret_ready),
      .tad_opf_bload_b_loaded(tad_safe_lag_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded(tad_safe_lag_opf_bload_p_loaded),
      .tad_ppu_credit(tad_safe_lag_ppu_credit),
      .tad_ppu_tinfo_ready(tad_safe_lag_ppu_tinfo_ready),
      .tad_opf_issue_fire(tad_safe_copy_opf_issue_fire),
      .tad_opf_issue_lane(tad_safe_copy_opf_issue_lane),
      .tad_opf_issue_bsel(tad_safe_copy_opf_issue_bsel),
      .tad_opf_issue_psel(tad_safe_copy_opf_issue_psel),
      .tad_opf_issue_pass_end(tad_safe_copy_opf_issue_pass_end),
      .tad_opf_issue_cmd_end(tad_safe_copy_opf_issue_cmd_end),
      .tad_opf_row_valid(tad_safe_copy_opf_row_valid),
      .tad_opf_row_lane(tad_safe_copy_opf_row_lane),
      .tad_opf_row_first(tad_safe_copy_opf_row_first),
      .tad_opf_row_last(tad_safe_copy_opf_row_last),
      .tad_opf_row_idx(tad_safe_copy_opf_row_idx),
      .tad_opf_row_psel(tad_safe_copy_opf_row_psel),
      .tad_opf_row_end(tad_safe_copy_opf_row_end),
      .tad_opf_tinfo_valid(tad_safe_copy_opf_tinfo_valid),
      .tad_opf_tinfo_c_base(tad_safe_copy_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_safe_copy_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_safe_copy_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_safe_copy_opf_tinfo_out_w),
      .tad_opf_tinfo_pixels(tad_safe_copy_opf_tinfo_pixels),
      .tad_opf_tinfo_nvalid(tad_safe_copy_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_safe_copy_opf_tinfo_c_done),
      .tad_opf_ev_issue(tad_safe_copy_opf_ev_issue),
      .tad_opf_ev_stall_a(tad_safe_copy_opf_ev_stall_a),
      .tad_opf_ev_stall_b(tad_safe_copy_opf_ev_stall_b),
      .tad_opf_ev_stall_param(tad_safe_copy_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing(tad_safe_copy_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit(tad_safe_copy_opf_ev_stall_credit),
      .tad_opf_issue_busy(tad_safe_copy_opf_issue_busy)
  );

  // Compared outputs. The row index follows the reset row counter in every
  // cycle, so it is compared always; the pass select comes from queue
  // storage and the tile information from registers without reset, so they
  // are compared only while their valid is high.
  assign tad_safe_lock_issue_tinfo = {
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_pixels,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done
  };
  assign tad_safe_lock_issue_primary = {
    tad_opf_issue_fire,
    tad_opf_issue_lane,
    tad_opf_issue_bsel,
    tad_opf_issue_psel & tad_opf_issue_fire,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_opf_row_valid,
    tad_opf_row_lane,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel & tad_opf_row_valid,
    tad_opf_row_end,
    tad_opf_tinfo_valid,
    tad_opf_ev_issue,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_opf_issue_busy,
    tad_safe_lock_issue_tinfo & {TINFO_BITS{tad_opf_tinfo_valid}}
  };

  assign tad_safe_lock_issue_tinfo_copy = {
    tad_safe_copy_opf_tinfo_c_base,
    tad_safe_copy_opf_tinfo_c_pix_stride,
    tad_safe_copy_opf_tinfo_c_line_stride,
    tad_safe_copy_opf_tinfo_out_w,
    tad_safe_copy_opf_tinfo_pixels,
    tad_safe_copy_opf_tinfo_nvalid,
    tad_safe_copy_opf_tinfo_c_done
  };
  assign tad_safe_lock_issue_copy = {
    tad_safe_copy_opf_issue_fire,
    tad_safe_copy_opf_issue_lane,
    tad_safe_copy_opf_issue_bsel,
    tad_safe_copy_opf_issue_psel & tad_safe_copy_opf_issue_fire,
    tad_safe_copy_opf_issue_pass_end,
    tad_safe_copy_opf_issue_cmd_end,
    tad_safe_copy_opf_row_valid,
    tad_safe_copy_opf_row_lane,
    tad_safe_copy_opf_row_first,
    tad_safe_copy_opf_row_last,
    tad_safe_copy_opf_row_idx,
    tad_safe_copy_opf_row_psel & tad_safe_copy_opf_row_valid,
    tad_safe_copy_opf_row_end,
    tad_safe_copy_opf_tinfo_valid,
    tad_safe_copy_opf_ev_issue,
    tad_safe_copy_opf_ev_stall_a,
    tad_safe_copy_opf_ev_stall_b,
    tad_safe_copy_opf_ev_stall_param,
    tad_safe_copy_opf_ev_stall_spacing,
    tad_safe_copy_opf_ev_stall_credit,
    tad_safe_copy_opf_issue_busy,
    tad_safe_lock_issue_tinfo_copy & {TINFO_BITS{tad_safe_copy_opf_tinfo_valid}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_issue_primary),
      .tad_safe_fold_out(tad_safe_lock_issue_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_issue_copy),
      .tad_safe_fold_out(tad_safe_lock_issue_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_issue_primary_s1 <= tad_safe_lock_issue_primary_fold;
    tad_safe_lock_issue_primary_s2 <= tad_safe_lock_issue_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_issue_rst_n) begin
    if (!tad_safe_lock_issue_rst_n) begin
      tad_safe_lock_issue_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_issue_mismatch_s3 <= |(tad_safe_lock_issue_primary_s2 ^ tad_safe_lock_issue_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_issue_mismatch = tad_safe_lock_issue_mismatch_s3;

endmodule
