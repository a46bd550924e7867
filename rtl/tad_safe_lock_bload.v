// Delayed lockstep of the B and parameter loader of tad_opf. A second
// tad_opf_bload runs two cycles behind the primary on the same control inputs
// delayed by two cycles and is released from reset two cycles later. The copy
// reads zero data, because the loaded words carry their own residues and only
// the addresses, half selects and flow control are compared.
module tad_safe_lock_bload (
    clk,
    rst_n,
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_mode,
    tad_opf_bload_cmd_avail,
    tad_opf_bload_b_base,
    tad_opf_bload_ch_stride,
    tad_opf_bload_param_addr,
    tad_opf_bload_load_params,
    tad_opf_bload_pass_count,
    tad_opf_bload_chunks,
    tad_opf_bload_chunk0,
    tad_opf_bload_in_c,
    tad_opf_bload_release,
    tad_opf_issue_fire,
    tad_opf_issue_bsel,
    tad_opf_issue_psel,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_opf_bload_cmd_done,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_opf_spmb_req,
    tad_opf_spmb_addr,
    tad_opf_bload_wr_valid,
    tad_opf_bload_wr_half,
    tad_opf_bload_wr_chan,
    tad_opf_param_valid,
    tad_opf_param_half,
    tad_opf_param_index,
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_b_release,
    tad_opf_bload_busy,
    tad_res_st_lock_flip,
    tad_safe_lock_bload_mismatch
);

  `include "tad_defs.vh"

  localparam IN_BITS = 133;
  localparam WR_BITS = 1 + TAD_CH_BITS;
  localparam PARAM_BITS = 4;
  localparam LANE_BITS = 3 + TAD_CH_BITS;
  localparam OUT_BITS = 13 + TAD_SPM_ROW_AW + WR_BITS + PARAM_BITS + LANE_BITS;
  localparam FOLD_BITS = 32;

  input wire clk;
  input wire rst_n;
  input wire tad_cmd_flush;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire tad_opf_bload_cmd_avail;
  input wire [19:0] tad_opf_bload_b_base;
  input wire [19:0] tad_opf_bload_ch_stride;
  input wire [19:0] tad_opf_bload_param_addr;
  input wire tad_opf_bload_load_params;
  input wire [15:0] tad_opf_bload_pass_count;
  input wire [11:0] tad_opf_bload_chunks;
  input wire [11:0] tad_opf_bload_chunk0;
  input wire [15:0] tad_opf_bload_in_c;
  input wire tad_opf_bload_release;
  input wire tad_opf_issue_fire;
  input wire tad_opf_issue_bsel;
  input wire tad_opf_issue_psel;
  input wire tad_opf_issue_pass_end;
  input wire tad_opf_issue_cmd_end;
  input wire tad_spm_b_gnt;
  input wire tad_spm_b_rvalid;
  // primary outputs
  input wire tad_opf_bload_cmd_done;
  input wire tad_opf_bload_psel_valid;
  input wire tad_opf_bload_psel;
  input wire [1:0] tad_opf_bload_b_loaded;
  input wire [1:0] tad_opf_bload_p_loaded;
  input wire tad_opf_spmb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  input wire tad_opf_bload_wr_valid;
  input wire tad_opf_bload_wr_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  input wire tad_opf_param_valid;
  input wire tad_opf_param_half;
  input wire [2:0] tad_opf_param_index;
  input wire tad_opf_lane_w_valid;
  input wire tad_opf_lane_w_half;
  input wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  input wire [1:0] tad_opf_lane_w_byte;
  input wire tad_opf_b_release;
  input wire tad_opf_bload_busy;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_bload_mismatch;

  wire tad_safe_lock_bload_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_bload_in;
  wire [IN_BITS-1:0] tad_safe_lock_bload_in_d2;
  wire tad_safe_lag_cmd_flush;
  wire [3:0] tad_safe_lag_cmd_cfg_afmt;
  wire [1:0] tad_safe_lag_cmd_cfg_mode;
  wire tad_safe_lag_opf_bload_cmd_avail;
  wire [19:0] tad_safe_lag_opf_bload_b_base;
  wire [19:0] tad_safe_lag_opf_bload_ch_stride;
  wire [19:0] tad_safe_lag_opf_bload_param_addr;
  wire tad_safe_lag_opf_bload_load_params;
  wire [15:0] tad_safe_lag_opf_bload_pass_count;
  wire [11:0] tad_safe_lag_opf_bload_chunks;
  wire [11:0] tad_safe_lag_opf_bload_chunk0;
  wire [15:0] tad_safe_lag_opf_bload_in_c;
  wire tad_safe_lag_opf_bload_release;
  wire tad_safe_lag_opf_issue_fire;
  wire tad_safe_lag_opf_issue_bsel;
  wire tad_safe_lag_opf_issue_psel;
  wire tad_safe_lag_opf_issue_pass_end;
  wire tad_safe_lag_opf_issue_cmd_end;
  wire tad_safe_lag_spm_b_gnt;
  wire tad_safe_lag_spm_b_rvalid;
  wire tad_safe_copy_opf_bload_cmd_done;
  wire tad_safe_copy_opf_bload_psel_valid;
  wire tad_safe_copy_opf_bload_psel;
  wire [1:0] tad_safe_copy_opf_bload_b_loaded;
  wire [1:0] tad_safe_copy_opf_bload_p_loaded;
  wire tad_safe_copy_opf_spmb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_safe_copy_opf_spmb_addr;
  wire tad_safe_copy_opf_bload_wr_valid;
  wire tad_safe_copy_opf_bload_wr_half;
  wire [TAD_CH_BITS-1:0] tad_safe_copy_opf_bload_wr_chan;
  wire [255:0] tad_safe_copy_opf_bload_wr_data;
  wire [15:0] tad_safe_copy_opf_bload_wr_res;
  wire tad_safe_copy_opf_param_valid;
  wire tad_safe_copy_opf_param_half;
  wire [2:0] tad_safe_copy_opf_param_index;
  wire [255:0] tad_safe_copy_opf_param_data;
  wire [15:0] tad_safe_copy_opf_param_res;
  wire tad_safe_copy_opf_lane_w_valid;
  wire tad_safe_copy_opf_lane_w_half;
  wire [TAD_CH_BITS-1:0] tad_safe_copy_opf_lane_w_ch;
  wire [1:0] tad_safe_copy_opf_lane_w_byte;
  wire [TAD_WORD_BITS-1:0] tad_safe_copy_opf_lane_w_word;
  wire [TAD_RES_BITS-1:0] tad_safe_copy_opf_lane_w_res;
  wire tad_safe_copy_opf_bload_b_release;
  wire tad_safe_copy_opf_bload_alarm;
  wire tad_safe_copy_opf_bload_busy;

  wire [WR_BITS-1:0] tad_safe_lock_bload_wr;
  wire [WR_BITS-1:0] tad_safe_lock_bload_wr_copy;
  wire [PARAM_BITS-1:0] tad_safe_lock_bload_param;
  wire [PARAM_BITS-1:0] tad_safe_lock_bload_param_copy;
  wire [LANE_BITS-1:0] tad_safe_lock_bload_lane;
  wire [LANE_BITS-1:0] tad_safe_lock_bload_lane_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_bload_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_bload_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_bload_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_bload_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_bload_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_bload_primary_s2;
  reg tad_safe_lock_bload_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_bload_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_bload_in = {
    tad_cmd_flush,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_mode,
    tad_opf_bload_cmd_avail,
    tad_opf_bload_b_base,
    tad_opf_bload_ch_stride,
    tad_opf_bload_param_addr,
    tad_opf_bload_load_params,
    tad_opf_bload_pass_count,
    tad_opf_bload_chunks,
    tad_opf_bload_chunk0,
    tad_opf_bload_in_c,
    tad_opf_bload_release,
    tad_opf_issue_fire,
    tad_opf_issue_bsel,
    tad_opf_issue_psel,
    tad_opf_issue_pass_end,
    tad_opf_issue_cmd_end,
    tad_spm_b_gnt,
    tad_spm_b_rvalid
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_bload_in),
      .tad_safe_delay_out(tad_safe_lock_bload_in_d2)
  );

  assign {
    tad_safe_lag_cmd_flush,
    tad_safe_lag_cmd_cfg_afmt,
    tad_safe_lag_cmd_cfg_mode,
    tad_safe_lag_opf_bload_cmd_avail,
    tad_safe_lag_opf_bload_b_base,
    tad_safe_lag_opf_bload_ch_stride,
    tad_safe_lag_opf_bload_param_addr,
    tad_safe_lag_opf_bload_load_params,
    tad_safe_lag_opf_bload_pass_count,
    tad_safe_lag_opf_bload_chunks,
    tad_safe_lag_opf_bload_chunk0,
    tad_safe_lag_opf_bload_in_c,
    tad_safe_lag_opf_bload_release,
    tad_safe_lag_opf_issue_fire,
    tad_safe_lag_opf_issue_bsel,
    tad_safe_lag_opf_issue_psel,
    tad_safe_lag_opf_issue_pass_end,
    tad_safe_lag_opf_issue_cmd_end,
    tad_safe_lag_spm_b_gnt,
    tad_safe_lag_spm_b_rvalid
  } = tad_safe_lock_bload_in_d2;

  // Copy
  tad_opf_bload u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_bload_rst_n),
      .tad_cmd_flush(tad_safe_lag_cmd_flush),
      .tad_cmd_cfg_afmt(tad_safe_lag_cmd_cfg_afmt),
      .tad_cmd_cfg_mode(tad_safe_lag_cmd_cfg_mode),
      .tad_opf_bload_cmd_avail(tad_safe_lag_opf_bload_cmd_avail),
      .tad_opf_bload_b_base(tad_safe_lag_opf_bload_b_base),
      .tad_opf_bload_ch_stride(tad_safe_lag_opf_bload_ch_stride),
      .tad_opf_bload_param_addr(tad_safe_lag_opf_bload_param_addr),
      .tad_opf_bload_load_params(tad_safe_lag_opf_bload_load_params),
      .tad_opf_bload_pass_count(tad_safe_lag_opf_bload_pass_count),
      .tad_opf_bload_chunks(tad_safe_lag_opf_bload_chunks),
      .tad_opf_bload_chunk0(tad_safe_lag_opf_bload_chunk0),
      .tad_opf_bload_in_c(tad_safe_lag_opf_bload_in_c),
      .tad_opf_bload_release(tad_safe_lag_opf_bload_release),
      .tad_opf_bload_cmd_done(tad_safe_copy_opf_bload_cmd_done),
      .tad_opf_bload_psel_valid(tad_safe_copy_opf_bload_psel_valid),
      .tad_opf_bload_psel(tad_safe_copy_opf_bload_psel),
      .tad_opf_issue_fire(tad_safe_lag_opf_issue_fire),
      .tad_opf_issue_bsel(tad_safe_lag_opf_issue_bsel),
      .tad_opf_issue_psel(tad_safe_lag_opf_issue_psel),
      .tad_opf_issue_pass_end(tad_safe_lag_opf_issue_pass_end),
      .tad_opf_issue_cmd_end(tad_safe_lag_opf_issue_cmd_end),
      .tad_opf_bload_b_loaded(tad_safe_copy_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded(tad_safe_copy_opf_bload_p_loaded),
      .tad_opf_spmb_req(tad_safe_copy_opf_spmb_req),
      .tad_opf_spmb_addr(tad_safe_copy_opf_spmb_addr),
      .tad_spm_b_gnt(tad_safe_lag_spm_b_gnt),
      .tad_spm_b_rvalid(tad_safe_lag_spm_b_rvalid),
      .tad_spm_b_rdata(256'd0),
      .tad_spm_b_rres(16'd0),
      .tad_opf_bload_wr_valid(tad_safe_copy_opf_bload_wr_valid),
      .tad_opf_bload_wr_half(tad_safe_copy_opf_bload_wr_half),
      .tad_opf_bload_wr_chan(tad_safe_copy_opf_bload_wr_chan),
      .tad_opf_bload_wr_data(tad_safe_copy_opf_bload_wr_data),
      .tad_opf_bload_wr_res(tad_safe_copy_opf_bload_wr_res),
      .tad_opf_param_valid(tad_safe_copy_opf_param_valid),
      .tad_opf_param_half(tad_safe_copy_opf_param_half),
      .tad_opf_param_index(tad_safe_copy_opf_param_index),
      .tad_opf_param_data(tad_safe_copy_opf_param_data),
      .tad_opf_param_res(tad_safe_copy_opf_param_res),
      .tad_opf_lane_w_valid(tad_safe_copy_opf_lane_w_valid),
      .tad_opf_lane_w_half(tad_safe_copy_opf_lane_w_half),
      .tad_opf_lane_w_ch(tad_safe_copy_opf_lane_w_ch),
      .tad_opf_lane_w_byte(tad_safe_copy_opf_lane_w_byte),
      .tad_opf_lane_w_word(tad_safe_copy_opf_lane_w_word),
      .tad_opf_lane_w_res(tad_safe_copy_opf_lane_w_res),
      .tad_opf_bload_b_release(tad_safe_copy_opf_bload_b_release),
      .tad_opf_bload_alarm(tad_safe_copy_opf_bload_alarm),
      .tad_opf_bload_busy(tad_safe_copy_opf_bload_busy)
  );

  // Compared outputs, the read address and the fields of the return
  // registers only while their valid is high. The alarm is left out, because
  // the copy sees no data and a transport error is already reported by the
  // primary.
  assign tad_safe_lock_bload_wr = {tad_opf_bload_wr_half, tad_opf_bload_wr_chan};
  assign tad_safe_lock_bload_param = {tad_opf_param_half, tad_opf_param_index};
  assign tad_safe_lock_bload_lane = {tad_opf_lane_w_half, tad_opf_lane_w_ch, tad_opf_lane_w_byte};
  assign tad_safe_lock_bload_primary = {
    tad_opf_bload_cmd_done,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
    tad_opf_bload_b_loaded,
    tad_opf_bload_p_loaded,
    tad_opf_spmb_req,
    tad_opf_spmb_addr & {TAD_SPM_ROW_AW{tad_opf_spmb_req}},
    tad_opf_bload_wr_valid,
    tad_opf_param_valid,
    tad_opf_lane_w_valid,
    tad_opf_b_release,
    tad_opf_bload_busy,
    tad_safe_lock_bload_wr & {WR_BITS{tad_opf_bload_wr_valid}},
    tad_safe_lock_bload_param & {PARAM_BITS{tad_opf_param_valid}},
    tad_safe_lock_bload_lane & {LANE_BITS{tad_opf_lane_w_valid}}
  };

  assign tad_safe_lock_bload_wr_copy = {
    tad_safe_copy_opf_bload_wr_half, tad_safe_copy_opf_bload_wr_chan
  };
  assign tad_safe_lock_bload_param_copy = {
    tad_safe_copy_opf_param_half, tad_safe_copy_opf_param_index
  };
  assign tad_safe_lock_bload_lane_copy = {
    tad_safe_copy_opf_lane_w_half, tad_safe_copy_opf_lane_w_ch, tad_safe_copy_opf_lane_w_byte
  };
  assign tad_safe_lock_bload_copy = {
    tad_safe_copy_opf_bload_cmd_done,
    tad_safe_copy_opf_bload_psel_valid,
    tad_safe_copy_opf_bload_psel,
    tad_safe_copy_opf_bload_b_loaded,
    tad_safe_copy_opf_bload_p_loaded,
    tad_safe_copy_opf_spmb_req,
    tad_safe_copy_opf_spmb_addr & {TAD_SPM_ROW_AW{tad_safe_copy_opf_spmb_req}},
    tad_safe_copy_opf_bload_wr_valid,
    tad_safe_copy_opf_param_valid,
    tad_safe_copy_opf_lane_w_valid,
    tad_safe_copy_opf_bload_b_release,
    tad_safe_copy_opf_bload_busy,
    tad_safe_lock_bload_wr_copy & {WR_BITS{tad_safe_copy_opf_bload_wr_valid}},
    tad_safe_lock_bload_param_copy & {PARAM_BITS{tad_safe_copy_opf_param_valid}},
    tad_safe_lock_bload_lane_copy & {LANE_BITS{tad_safe_copy_opf_lane_w_valid}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_bload_primary),
      .tad_safe_fold_out(tad_safe_lock_bload_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_bload_copy),
      .tad_safe_fold_out(tad_safe_lock_bload_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_bload_primary_s1 <= tad_safe_lock_bload_primary_fold;
    tad_safe_lock_bload_primary_s2 <= tad_safe_lock_bload_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_bload_rst_n) begin
    if (!tad_safe_lock_bload_rst_n) begin
      tad_safe_lock_bload_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_bload_mismatch_s3 <= |(tad_safe_lock_bload_primary_s2 ^ tad_safe_lock_bload_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_bload_mismatch = tad_safe_lock_bload_mismatch_s3;

endmodule
