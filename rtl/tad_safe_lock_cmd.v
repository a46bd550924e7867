// Delayed lockstep of tad_cmd. A second tad_cmd runs two cycles behind the
// primary on the same inputs delayed by two cycles, and is released from reset
// two cycles later, so it always holds the state the primary had two cycles
// before. The XOR folds of both output sets are compared every cycle.
module tad_safe_lock_cmd (
    clk,
    rst_n,
    tad_csr_enable,
    tad_csr_ring_base,
    tad_csr_ring_size,
    tad_csr_ring_tail,
    tad_csr_doorbell,
    tad_csr_abort,
    tad_csr_resume,
    tad_csr_skip,
    tad_spm_filled,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
    tad_opf_tile_ready,
    tad_opf_a_release,
    tad_opf_b_release,
    tad_ppu_c_done,
    tad_opf_idle,
    tad_ppu_idle,
    tad_dma_rd_ready,
    tad_dma_rd_done,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_dma_wr_ready,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_dma_df_ready,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_dma_idle,
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_idle,
    tad_cmd_halted,
    tad_cmd_aborting,
    tad_cmd_fetch_owed,
    tad_cmd_abort_pending,
    tad_cmd_job_done,
    tad_cmd_job_irq,
    tad_cmd_job_error,
    tad_cmd_job_cause,
    tad_cmd_job_index,
    tad_cmd_job_tag,
    tad_cmd_job_addr,
    tad_cmd_job_detail,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_osigned,
    tad_cmd_cfg_act,
    tad_cmd_cfg_ozp,
    tad_cmd_cfg_cmin,
    tad_cmd_cfg_cmax,
    tad_cmd_cfg_fsat,
    tad_cmd_cfg_padv,
    tad_cmd_cfg_mode,
    tad_cmd_cfg_ew_op,
    tad_cmd_cfg_ew_sa,
    tad_cmd_cfg_ew_sb,
    tad_cmd_cfg_ew_za,
    tad_cmd_cfg_ew_zb,
    tad_cmd_cfg_ew_shift,
    tad_cmd_cfg_ew_sa_res,
    tad_cmd_cfg_ew_sb_res,
    tad_cmd_cfg_ew_za_res,
    tad_cmd_cfg_ew_zb_res,
    tad_cmd_tile_lane_base,
    tad_cmd_tile_valid,
    tad_cmd_tile_a_base,
    tad_cmd_tile_a_pix_stride,
    tad_cmd_tile_a_line_stride,
    tad_cmd_tile_band_row0,
    tad_cmd_tile_in_h,
    tad_cmd_tile_in_w,
    tad_cmd_tile_in_c,
    tad_cmd_tile_oh0,
    tad_cmd_tile_rows,
    tad_cmd_tile_out_w,
    tad_cmd_tile_pixels,
    tad_cmd_tile_kh,
    tad_cmd_tile_kw,
    tad_cmd_tile_sh,
    tad_cmd_tile_sw,
    tad_cmd_tile_dh,
    tad_cmd_tile_dw,
    tad_cmd_tile_pt,
    tad_cmd_tile_pl,
    tad_cmd_tile_chunks,
    tad_cmd_tile_pass_count,
    tad_cmd_tile_kr0,
    tad_cmd_tile_kc0,
    tad_cmd_tile_chunk0,
    tad_cmd_tile_b_base,
    tad_cmd_tile_b_ch_stride,
    tad_cmd_tile_param_addr,
    tad_cmd_tile_load_params,
    tad_cmd_tile_first_run,
    tad_cmd_tile_last_run,
    tad_cmd_tile_nvalid,
    tad_cmd_tile_c_base,
    tad_cmd_tile_c_pix_stride,
    tad_cmd_tile_c_line_stride,
    tad_cmd_tile_a_release,
    tad_cmd_tile_b_release,
    tad_cmd_tile_c_done,
    tad_cmd_flush,
    tad_cmd_rd_valid,
    tad_cmd_rd_dram,
    tad_cmd_rd_spm,
    tad_cmd_rd_len,
    tad_cmd_rd_lines,
    tad_cmd_rd_planes,
    tad_cmd_rd_dram_lstride,
    tad_cmd_rd_dram_pstride,
    tad_cmd_rd_spm_lstride,
    tad_cmd_rd_spm_pstride,
    tad_cmd_wr_valid,
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride,
    tad_cmd_df_valid,
    tad_cmd_df_addr,
    tad_cmd_dma_abort,
    tad_cmd_ev_busy,
    tad_cmd_job_state,
    tad_res_st_lock_flip,
    tad_safe_lock_cmd_mismatch
);

  `include "tad_defs.vh"

  localparam IN_BITS = 313;
  localparam OUT_BITS = 1123 + (TAD_CH_BITS + 1);
  localparam FOLD_BITS = 32;
  localparam TILE_BITS = 378 + TAD_CH_BITS + 1;
  localparam RD_BITS = 216;
  localparam WR_BITS = 216;
  localparam DF_BITS = 40;

  input wire clk;
  input wire rst_n;
  input wire tad_csr_enable;
  input wire [39:0] tad_csr_ring_base;
  input wire [15:0] tad_csr_ring_size;
  input wire [15:0] tad_csr_ring_tail;
  input wire tad_csr_doorbell;
  input wire tad_csr_abort;
  input wire tad_csr_resume;
  input wire tad_csr_skip;
  input wire tad_spm_filled;
  input wire tad_safe_abort_req;
  input wire [4:0] tad_safe_abort_cause;
  input wire tad_safe_fatal;
  input wire tad_opf_tile_ready;
  input wire tad_opf_a_release;
  input wire tad_opf_b_release;
  input wire tad_ppu_c_done;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_dma_rd_ready;
  input wire tad_dma_rd_done;
  input wire [1:0] tad_dma_rd_resp;
  input wire [39:0] tad_dma_rd_err_addr;
  input wire tad_dma_wr_ready;
  input wire tad_dma_wr_done;
  input wire [1:0] tad_dma_wr_resp;
  input wire [39:0] tad_dma_wr_err_addr;
  input wire tad_dma_df_ready;
  input wire tad_dma_df_beat_valid;
  input wire [127:0] tad_dma_df_beat;
  input wire tad_dma_df_beat_last;
  input wire [1:0] tad_dma_df_resp;
  input wire tad_dma_idle;
  // primary outputs
  input wire [15:0] tad_cmd_ring_head;
  input wire [15:0] tad_cmd_cur_index;
  input wire tad_cmd_busy;
  input wire tad_cmd_idle;
  input wire tad_cmd_halted;
  input wire tad_cmd_aborting;
  input wire tad_cmd_fetch_owed;
  input wire tad_cmd_abort_pending;
  input wire tad_cmd_job_done;
  input wire tad_cmd_job_irq;
  input wire tad_cmd_job_error;
  input wire [4:0] tad_cmd_job_cause;
  input wire [15:0] tad_cmd_job_index;
  input wire [15:0] tad_cmd_job_tag;
  input wire [39:0] tad_cmd_job_addr;
  input wire [31:0] tad_cmd_job_detail;
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire tad_cmd_cfg_asigned;
  input wire tad_cmd_cfg_bsigned;
  input wire [3:0] tad_cmd_cfg_ofmt;
  input wire tad_cmd_cfg_osigned;
  input wire [1:0] tad_cmd_cfg_act;
  input wire [7:0] tad_cmd_cfg_ozp;
  input wire [7:0] tad_cmd_cfg_cmin;
  input wire [7:0] tad_cmd_cfg_cmax;
  input wire tad_cmd_cfg_fsat;
  input wire [7:0] tad_cmd_cfg_padv;
  input wire [1:0] tad_cmd_cfg_mode;
  input wire [2:0] tad_cmd_cfg_ew_op;
  input wire [15:0] tad_cmd_cfg_ew_sa;
  input wire [15:0] tad_cmd_cfg_ew_sb;
  input wire [7:0] tad_cmd_cfg_ew_za;
  input wire [7:0] tad_cmd_cfg_ew_zb;
  input wire [5:0] tad_cmd_cfg_ew_shift;
  input wire [1:0] tad_cmd_cfg_ew_sa_res;
  input wire [1:0] tad_cmd_cfg_ew_sb_res;
  input wire [1:0] tad_cmd_cfg_ew_za_res;
  input wire [1:0] tad_cmd_cfg_ew_zb_res;
  input wire [4:0] tad_cmd_tile_lane_base;
  input wire tad_cmd_tile_valid;
  input wire [19:0] tad_cmd_tile_a_base;
  input wire [19:0] tad_cmd_tile_a_pix_stride;
  input wire [19:0] tad_cmd_tile_a_line_stride;
  input wire [15:0] tad_cmd_tile_band_row0;
  input wire [15:0] tad_cmd_tile_in_h;
  input wire [15:0] tad_cmd_tile_in_w;
  input wire [15:0] tad_cmd_tile_in_c;
  input wire [15:0] tad_cmd_tile_oh0;
  input wire [8:0] tad_cmd_tile_rows;
  input wire [8:0] tad_cmd_tile_out_w;
  input wire [8:0] tad_cmd_tile_pixels;
  input wire [3:0] tad_cmd_tile_kh;
  input wire [3:0] tad_cmd_tile_kw;
  input wire [3:0] tad_cmd_tile_sh;
  input wire [3:0] tad_cmd_tile_sw;
  input wire [3:0] tad_cmd_tile_dh;
  input wire [3:0] tad_cmd_tile_dw;
  input wire [3:0] tad_cmd_tile_pt;
  input wire [3:0] tad_cmd_tile_pl;
  input wire [11:0] tad_cmd_tile_chunks;
  input wire [15:0] tad_cmd_tile_pass_count;
  input wire [3:0] tad_cmd_tile_kr0;
  input wire [3:0] tad_cmd_tile_kc0;
  input wire [11:0] tad_cmd_tile_chunk0;
  input wire [19:0] tad_cmd_tile_b_base;
  input wire [19:0] tad_cmd_tile_b_ch_stride;
  input wire [19:0] tad_cmd_tile_param_addr;
  input wire tad_cmd_tile_load_params;
  input wire tad_cmd_tile_first_run;
  input wire tad_cmd_tile_last_run;
  input wire [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  input wire [19:0] tad_cmd_tile_c_base;
  input wire [19:0] tad_cmd_tile_c_pix_stride;
  input wire [19:0] tad_cmd_tile_c_line_stride;
  input wire tad_cmd_tile_a_release;
  input wire tad_cmd_tile_b_release;
  input wire tad_cmd_tile_c_done;
  input wire tad_cmd_flush;
  input wire tad_cmd_rd_valid;
  input wire [39:0] tad_cmd_rd_dram;
  input wire [19:0] tad_cmd_rd_spm;
  input wire [19:0] tad_cmd_rd_len;
  input wire [15:0] tad_cmd_rd_lines;
  input wire [15:0] tad_cmd_rd_planes;
  input wire [31:0] tad_cmd_rd_dram_lstride;
  input wire [31:0] tad_cmd_rd_dram_pstride;
  input wire [19:0] tad_cmd_rd_spm_lstride;
  input wire [19:0] tad_cmd_rd_spm_pstride;
  input wire tad_cmd_wr_valid;
  input wire [39:0] tad_cmd_wr_dram;
  input wire [19:0] tad_cmd_wr_spm;
  input wire [19:0] tad_cmd_wr_len;
  input wire [15:0] tad_cmd_wr_lines;
  input wire [15:0] tad_cmd_wr_planes;
  input wire [31:0] tad_cmd_wr_dram_lstride;
  input wire [31:0] tad_cmd_wr_dram_pstride;
  input wire [19:0] tad_cmd_wr_spm_lstride;
  input wire [19:0] tad_cmd_wr_spm_pstride;
  input wire tad_cmd_df_valid;
  input wire [39:0] tad_cmd_df_addr;
  input wire tad_cmd_dma_abort;
  input wire tad_cmd_ev_busy;
  input wire [2:0] tad_cmd_job_state;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_cmd_mismatch;

  wire tad_safe_lock_cmd_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_cmd_in;
  wire [IN_BITS-1:0] tad_safe_lock_cmd_in_d2;
  wire tad_safe_lag_csr_enable;
  wire [39:0] tad_safe_lag_csr_ring_base;
  wire [15:0] tad_safe_lag_csr_ring_size;
  wire [15:0] tad_safe_lag_csr_ring_tail;
  wire tad_safe_lag_csr_doorbell;
  wire tad_safe_lag_csr_abort;
  wire tad_safe_lag_csr_resume;
  wire tad_safe_lag_csr_skip;
  wire tad_safe_lag_spm_filled;
  wire tad_safe_lag_safe_abort_req;
  wire [4:0] tad_safe_lag_safe_abort_cause;
  wire tad_safe_lag_safe_fatal;
  wire tad_safe_lag_opf_tile_ready;
  wire tad_safe_lag_opf_a_release;
  wire tad_safe_lag_opf_b_release;
  wire tad_safe_lag_ppu_c_done;
  wire tad_safe_lag_opf_idle;
  wire tad_safe_lag_ppu_idle;
  wire tad_safe_lag_dma_rd_ready;
  wire tad_safe_lag_dma_rd_done;
  wire [1:0] tad_safe_lag_dma_rd_resp;
  wire [39:0] tad_safe_lag_dma_rd_err_addr;
  wire tad_safe_lag_dma_wr_ready;
  wire tad_safe_lag_dma_wr_done;
  wire [1:0] tad_safe_lag_dma_wr_resp;
  wire [39:0] tad_safe_lag_dma_wr_err_addr;
  wire tad_safe_lag_dma_df_ready;
  wire tad_safe_lag_dma_df_beat_valid;
  wire [127:0] tad_safe_lag_dma_df_beat;
  wire tad_safe_lag_dma_df_beat_last;
  wire [1:0] tad_safe_lag_dma_df_resp;
  wire tad_safe_lag_dma_idle;
  wire [15:0] tad_safe_copy_cmd_ring_head;
  wire [15:0] tad_safe_copy_cmd_cur_index;
  wire tad_safe_copy_cmd_busy;
  wire tad_safe_copy_cmd_idle;
  wire tad_safe_copy_cmd_halted;
  wire tad_safe_copy_cmd_aborting;
  wire tad_safe_copy_cmd_fetch_owed;
  wire tad_safe_copy_cmd_abort_pending;
  wire tad_safe_copy_cmd_flag_err;
  wire tad_safe_copy_cmd_hold_err;
  wire tad_safe_copy_cmd_job_done;
  wire tad_safe_copy_cmd_job_irq;
  wire tad_safe_copy_cmd_job_error;
  wire [4:0] tad_safe_copy_cmd_job_cause;
  wire [15:0] tad_safe_copy_cmd_job_index;
  wire [15:0] tad_safe_copy_cmd_job_tag;
  wire [39:0] tad_safe_copy_cmd_job_addr;
  wire [31:0] tad_safe_copy_cmd_job_detail;
  wire [3:0] tad_safe_copy_cmd_cfg_afmt;
  wire tad_safe_copy_cmd_cfg_asigned;
  wire tad_safe_copy_cmd_cfg_bsigned;
  wire [3:0] tad_safe_copy_cmd_cfg_ofmt;
  wire tad_safe_copy_cmd_cfg_osigned;
  wire [1:0] tad_safe_copy_cmd_cfg_act;
  wire [7:0] tad_safe_copy_cmd_cfg_ozp;
  wire [7:0] tad_safe_copy_cmd_cfg_cmin;
  wire [7:0] tad_safe_copy_cmd_cfg_cmax;
  wire tad_safe_copy_cmd_cfg_fsat;
  wire [7:0] tad_safe_copy_cmd_cfg_padv;
  wire [1:0] tad_safe_copy_cmd_cfg_mode;
  wire [2:0] tad_safe_copy_cmd_cfg_ew_op;
  wire [15:0] tad_safe_copy_cmd_cfg_ew_sa;
  wire [15:0] tad_safe_copy_cmd_cfg_ew_sb;
  wire [7:0] tad_safe_copy_cmd_cfg_ew_za;
  wire [7:0] tad_safe_copy_cmd_cfg_ew_zb;
  wire [5:0] tad_safe_copy_cmd_cfg_ew_shift;
  wire [1:0] tad_safe_copy_cmd_cfg_ew_sa_res;
  wire [1:0] tad_safe_copy_cmd_cfg_ew_sb_res;
  wire [1:0] tad_safe_copy_cmd_cfg_ew_za_res;
  wire [1:0] tad_safe_copy_cmd_cfg_ew_zb_res;
  wire [4:0] tad_safe_copy_cmd_tile_lane_base;
  wire tad_safe_copy_cmd_tile_valid;
  wire [19:0] tad_safe_copy_cmd_tile_a_base;
  wire [19:0] tad_safe_copy_cmd_tile_a_pix_stride;
  wire [19:0] tad_safe_copy_cmd_tile_a_line_stride;
  wire [15:0] tad_safe_copy_cmd_tile_band_row0;
  wire [15:0] tad_safe_copy_cmd_tile_in_h;
  wire [15:0] tad_safe_copy_cmd_tile_in_w;
  wire [15:0] tad_safe_copy_cmd_tile_in_c;
  wire [15:0] tad_safe_copy_cmd_tile_oh0;
  wire [8:0] tad_safe_copy_cmd_tile_rows;
  wire [8:0] tad_safe_copy_cmd_tile_out_w;
  wire [8:0] tad_safe_copy_cmd_tile_pixels;
  wire [3:0] tad_safe_copy_cmd_tile_kh;
  wire [3:0] tad_safe_copy_cmd_tile_kw;
  wire [3:0] tad_safe_copy_cmd_tile_sh;
  wire [3:0] tad_safe_copy_cmd_tile_sw;
  wire [3:0] tad_safe_copy_cmd_tile_dh;
  wire [3:0] tad_safe_copy_cmd_tile_dw;
  wire [3:0] tad_safe_copy_cmd_tile_pt;
  wire [3:0] tad_safe_copy_cmd_tile_pl;
  wire [11:0] tad_safe_copy_cmd_tile_chunks;
  wire [15:0] tad_safe_copy_cmd_tile_pass_count;
  wire [3:0] tad_safe_copy_cmd_tile_kr0;
  wire [3:0] tad_safe_copy_cmd_tile_kc0;
  wire [11:0] tad_safe_copy_cmd_tile_chunk0;
  wire [19:0] tad_safe_copy_cmd_tile_b_base;
  wire [19:0] tad_safe_copy_cmd_tile_b_ch_stride;
  wire [19:0] tad_safe_copy_cmd_tile_param_addr;
  wire tad_safe_copy_cmd_tile_load_params;
  wire tad_safe_copy_cmd_tile_first_run;
  wire tad_safe_copy_cmd_tile_last_run;
  wire [TAD_CH_BITS:0] tad_safe_copy_cmd_tile_nvalid;
  wire [19:0] tad_safe_copy_cmd_tile_c_base;
  wire [19:0] tad_safe_copy_cmd_tile_c_pix_stride;
  wire [19:0] tad_safe_copy_cmd_tile_c_line_stride;
  wire tad_safe_copy_cmd_tile_a_release;
  wire tad_safe_copy_cmd_tile_b_release;
  wire tad_safe_copy_cmd_tile_c_done;
  wire tad_safe_copy_cmd_flush;
  wire tad_safe_copy_cmd_rd_valid;
  wire [39:0] tad_safe_copy_cmd_rd_dram;
  wire [19:0] tad_safe_copy_cmd_rd_spm;
  wire [19:0] tad_safe_copy_cmd_rd_len;
  wire [15:0] tad_safe_copy_cmd_rd_lines;
  wire [15:0] tad_safe_copy_cmd_rd_planes;
  wire [31:0] tad_safe_copy_cmd_rd_dram_lstride;
  wire [31:0] tad_safe_copy_cmd_rd_dram_pstride;
  wire [19:0] tad_safe_copy_cmd_rd_spm_lstride;
  wire [19:0] tad_safe_copy_cmd_rd_spm_pstride;
  wire tad_safe_copy_cmd_wr_valid;
  wire [39:0] tad_safe_copy_cmd_wr_dram;
  wire [19:0] tad_safe_copy_cmd_wr_spm;
  wire [19:0] tad_safe_copy_cmd_wr_len;
  wire [15:0] tad_safe_copy_cmd_wr_lines;
  wire [15:0] tad_safe_copy_cmd_wr_planes;
  wire [31:0] tad_safe_copy_cmd_wr_dram_lstride;
  wire [31:0] tad_safe_copy_cmd_wr_dram_pstride;
  wire [19:0] tad_safe_copy_cmd_wr_spm_lstride;
  wire [19:0] tad_safe_copy_cmd_wr_spm_pstride;
  wire tad_safe_copy_cmd_df_valid;
  wire [39:0] tad_safe_copy_cmd_df_addr;
  wire tad_safe_copy_cmd_dma_abort;
  wire tad_safe_copy_cmd_ev_busy;
  wire [2:0] tad_safe_copy_cmd_job_state;

  wire [TILE_BITS-1:0] tad_safe_lock_cmd_tile;
  wire [TILE_BITS-1:0] tad_safe_lock_cmd_tile_copy;
  wire [RD_BITS-1:0] tad_safe_lock_cmd_rd;
  wire [RD_BITS-1:0] tad_safe_lock_cmd_rd_copy;
  wire [WR_BITS-1:0] tad_safe_lock_cmd_wr;
  wire [WR_BITS-1:0] tad_safe_lock_cmd_wr_copy;
  wire [DF_BITS-1:0] tad_safe_lock_cmd_df;
  wire [DF_BITS-1:0] tad_safe_lock_cmd_df_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_cmd_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_cmd_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_cmd_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_cmd_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_cmd_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_cmd_primary_s2;
  reg tad_safe_lock_cmd_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_cmd_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_cmd_in = {
    tad_csr_enable,
    tad_csr_ring_base,
    tad_csr_ring_size,
    tad_csr_ring_tail,
    tad_csr_doorbell,
    tad_csr_abort,
    tad_csr_resume,
    tad_csr_skip,
    tad_spm_filled,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
    tad_opf_tile_ready,
    tad_opf_a_release,
    tad_opf_b_release,
    tad_ppu_c_done,
    tad_opf_idle,
    tad_ppu_idle,
    tad_dma_rd_ready,
    tad_dma_rd_done,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_dma_wr_ready,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_dma_df_ready,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_dma_idle
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_cmd_in),
      .tad_safe_delay_out(tad_safe_lock_cmd_in_d2)
  );

  assign {
    tad_safe_lag_csr_enable,
    tad_safe_lag_csr_ring_base,
    tad_safe_lag_csr_ring_size,
    tad_safe_lag_csr_ring_tail,
    tad_safe_lag_csr_doorbell,
    tad_safe_lag_csr_abort,
    tad_safe_lag_csr_resume,
    tad_safe_lag_csr_skip,
    tad_safe_lag_spm_filled,
    tad_safe_lag_safe_abort_req,
    tad_safe_lag_safe_abort_cause,
    tad_safe_lag_safe_fatal,
    tad_safe_lag_opf_tile_ready,
    tad_safe_lag_opf_a_release,
    tad_safe_lag_opf_b_release,
    tad_safe_lag_ppu_c_done,
    tad_safe_lag_opf_idle,
    tad_safe_lag_ppu_idle,
    tad_safe_lag_dma_rd_ready,
    tad_safe_lag_dma_rd_done,
    tad_safe_lag_dma_rd_resp,
    tad_safe_lag_dma_rd_err_addr,
    tad_safe_lag_dma_wr_ready,
    tad_safe_lag_dma_wr_done,
    tad_safe_lag_dma_wr_resp,
    tad_safe_lag_dma_wr_err_addr,
    tad_safe_lag_dma_df_ready,
    tad_safe_lag_dma_df_beat_valid,
    tad_safe_lag_dma_df_beat,
    tad_safe_lag_dma_df_beat_last,
    tad_safe_lag_dma_df_resp,
    tad_safe_lag_dma_idle
  } = tad_safe_lock_cmd_in_d2;

  // Copy
  tad_cmd u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_cmd_rst_n),
      .tad_csr_enable(tad_safe_lag_csr_enable),
      .tad_csr_ring_base(tad_safe_lag_csr_ring_base),
      .tad_csr_ring_size(tad_safe_lag_csr_ring_size),
      .tad_csr_ring_tail(tad_safe_lag_csr_ring_tail),
      .tad_csr_doorbell(tad_safe_lag_csr_doorbell),
      .tad_csr_abort(tad_safe_lag_csr_abort),
      .tad_csr_resume(tad_safe_lag_csr_resume),
      .tad_csr_skip(tad_safe_lag_csr_skip),
      .tad_spm_filled(tad_safe_lag_spm_filled),
      .tad_safe_abort_req(tad_safe_lag_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_lag_safe_abort_cause),
      .tad_safe_fatal(tad_safe_lag_safe_fatal),
      .tad_opf_tile_ready(tad_safe_lag_opf_tile_ready),
      .tad_opf_a_release(tad_safe_lag_opf_a_release),
      .tad_opf_b_release(tad_safe_lag_opf_b_release),
      .tad_ppu_c_done(tad_safe_lag_ppu_c_done),
      .tad_opf_idle(tad_safe_lag_opf_idle),
      .tad_ppu_idle(tad_safe_lag_ppu_idle),
      .tad_dma_rd_ready(tad_safe_lag_dma_rd_ready),
      .tad_dma_rd_done(tad_safe_lag_dma_rd_done),
      .tad_dma_rd_resp(tad_safe_lag_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_safe_lag_dma_rd_err_addr),
      .tad_dma_wr_ready(tad_safe_lag_dma_wr_ready),
      .tad_dma_wr_done(tad_safe_lag_dma_wr_done),
      .tad_dma_wr_resp(tad_safe_lag_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_safe_lag_dma_wr_err_addr),
      .tad_dma_df_ready(tad_safe_lag_dma_df_ready),
      .tad_dma_df_beat_valid(tad_safe_lag_dma_df_beat_valid),
      .tad_dma_df_beat(tad_safe_lag_dma_df_beat),
      .tad_dma_df_beat_last(tad_safe_lag_dma_df_beat_last),
      .tad_dma_df_resp(tad_safe_lag_dma_df_resp),
      .tad_dma_idle(tad_safe_lag_dma_idle),
      .tad_cmd_ring_head(tad_safe_copy_cmd_ring_head),
      .tad_cmd_cur_index(tad_safe_copy_cmd_cur_index),
      .tad_cmd_busy(tad_safe_copy_cmd_busy),
      .tad_cmd_idle(tad_safe_copy_cmd_idle),
      .tad_cmd_halted(tad_safe_copy_cmd_halted),
      .tad_cmd_aborting(tad_safe_copy_cmd_aborting),
      .tad_cmd_fetch_owed(tad_safe_copy_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_safe_copy_cmd_abort_pending),
      .tad_cmd_flag_err(tad_safe_copy_cmd_flag_err),
      .tad_cmd_hold_err(tad_safe_copy_cmd_hold_err),
      .tad_cmd_job_done(tad_safe_copy_cmd_job_done),
      .tad_cmd_job_irq(tad_safe_copy_cmd_job_irq),
      .tad_cmd_job_error(tad_safe_copy_cmd_job_error),
      .tad_cmd_job_cause(tad_safe_copy_cmd_job_cause),
      .tad_cmd_job_index(tad_safe_copy_cmd_job_index),
      .tad_cmd_job_tag(tad_safe_copy_cmd_job_tag),
      .tad_cmd_job_addr(tad_safe_copy_cmd_job_addr),
      .tad_cmd_job_detail(tad_safe_copy_cmd_job_detail),
      .tad_cmd_cfg_afmt(tad_safe_copy_cmd_cfg_afmt),
      .tad_cmd_cfg_asigned(tad_safe_copy_cmd_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_safe_copy_cmd_cfg_bsigned),
      .tad_cmd_cfg_ofmt(tad_safe_copy_cmd_cfg_ofmt),
      .tad_cmd_cfg_osigned(tad_safe_copy_cmd_cfg_osigned),
      .tad_cmd_cfg_act(tad_safe_copy_cmd_cfg_act),
      .tad_cmd_cfg_ozp(tad_safe_copy_cmd_cfg_ozp),
      .tad_cmd_cfg_cmin(tad_safe_copy_cmd_cfg_cmin),
      .tad_cmd_cfg_cmax(tad_safe_copy_cmd_cfg_cmax),
      .tad_cmd_cfg_fsat(tad_safe_copy_cmd_cfg_fsat),
      .tad_cmd_cfg_padv(tad_safe_copy_cmd_cfg_padv),
      .tad_cmd_cfg_mode(tad_safe_copy_cmd_cfg_mode),
      .tad_cmd_cfg_ew_op(tad_safe_copy_cmd_cfg_ew_op),
      .tad_cmd_cfg_ew_sa(tad_safe_copy_cmd_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb(tad_safe_copy_cmd_cfg_ew_sb),
      .tad_cmd_cfg_ew_za(tad_safe_copy_cmd_cfg_ew_za),
      .tad_cmd_cfg_ew_zb(tad_safe_copy_cmd_cfg_ew_zb),
      .tad_cmd_cfg_ew_shift(tad_safe_copy_cmd_cfg_ew_shift),
      .tad_cmd_cfg_ew_sa_res(tad_safe_copy_cmd_cfg_ew_sa_res),
      .tad_cmd_cfg_ew_sb_res(tad_safe_copy_cmd_cfg_ew_sb_res),
      .tad_cmd_cfg_ew_za_res(tad_safe_copy_cmd_cfg_ew_za_res),
      .tad_cmd_cfg_ew_zb_res(tad_safe_copy_cmd_cfg_ew_zb_res),
      .tad_cmd_tile_lane_base(tad_safe_copy_cmd_tile_lane_base),
      .tad_cmd_tile_valid(tad_safe_copy_cmd_tile_valid),
      .tad_cmd_tile_a_base(tad_safe_copy_cmd_tile_a_base),
      .tad_cmd_tile_a_pix_stride(tad_safe_copy_cmd_tile_a_pix_stride),
      .tad_cmd_tile_a_line_stride(tad_safe_copy_cmd_tile_a_line_stride),
      .tad_cmd_tile_band_row0(tad_safe_copy_cmd_tile_band_row0),
      .tad_cmd_tile_in_h(tad_safe_copy_cmd_tile_in_h),
      .tad_cmd_tile_in_w(tad_safe_copy_cmd_tile_in_w),
      .tad_cmd_tile_in_c(tad_safe_copy_cmd_tile_in_c),
      .tad_cmd_tile_oh0(tad_safe_copy_cmd_tile_oh0),
      .tad_cmd_tile_rows(tad_safe_copy_cmd_tile_rows),
      .tad_cmd_tile_out_w(tad_safe_copy_cmd_tile_out_w),
      .tad_cmd_tile_pixels(tad_safe_copy_cmd_tile_pixels),
      .tad_cmd_tile_kh(tad_safe_copy_cmd_tile_kh),
      .tad_cmd_tile_kw(tad_safe_copy_cmd_tile_kw),
      .tad_cmd_tile_sh(tad_safe_copy_cmd_tile_sh),
      .tad_cmd_tile_sw(tad_safe_copy_cmd_tile_sw),
      .tad_cmd_tile_dh(tad_safe_copy_cmd_tile_dh),
      .tad_cmd_tile_dw(tad_safe_copy_cmd_tile_dw),
      .tad_cmd_tile_pt(tad_safe_copy_cmd_tile_pt),
      .tad_cmd_tile_pl(tad_safe_copy_cmd_tile_pl),
      .tad_cmd_tile_chunks(tad_safe_copy_cmd_tile_chunks),
      .tad_cmd_tile_pass_count(tad_safe_copy_cmd_tile_pass_count),
      .tad_cmd_tile_kr0(tad_safe_copy_cmd_tile_kr0),
      .tad_cmd_tile_kc0(tad_safe_copy_cmd_tile_kc0),
      .tad_cmd_tile_chunk0(tad_safe_copy_cmd_tile_chunk0),
      .tad_cmd_tile_b_base(tad_safe_copy_cmd_tile_b_base),
      .tad_cmd_tile_b_ch_stride(tad_safe_copy_cmd_tile_b_ch_stride),
      .tad_cmd_tile_param_addr(tad_safe_copy_cmd_tile_param_addr),
      .tad_cmd_tile_load_params(tad_safe_copy_cmd_tile_load_params),
      .tad_cmd_tile_first_run(tad_safe_copy_cmd_tile_first_run),
      .tad_cmd_tile_last_run(tad_safe_copy_cmd_tile_last_run),
      .tad_cmd_tile_nvalid(tad_safe_copy_cmd_tile_nvalid),
      .tad_cmd_tile_c_base(tad_safe_copy_cmd_tile_c_base),
      .tad_cmd_tile_c_pix_stride(tad_safe_copy_cmd_tile_c_pix_stride),
      .tad_cmd_tile_c_line_stride(tad_safe_copy_cmd_tile_c_line_stride),
      .tad_cmd_tile_a_release(tad_safe_copy_cmd_tile_a_release),
      .tad_cmd_tile_b_release(tad_safe_copy_cmd_tile_b_release),
      .tad_cmd_tile_c_done(tad_safe_copy_cmd_tile_c_done),
      .tad_cmd_flush(tad_safe_copy_cmd_flush),
      .tad_cmd_rd_valid(tad_safe_copy_cmd_rd_valid),
      .tad_cmd_rd_dram(tad_safe_copy_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_safe_copy_cmd_rd_spm),
      .tad_cmd_rd_len(tad_safe_copy_cmd_rd_len),
      .tad_cmd_rd_lines(tad_safe_copy_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_safe_copy_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_safe_copy_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_safe_copy_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_safe_copy_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_safe_copy_cmd_rd_spm_pstride),
      .tad_cmd_wr_valid(tad_safe_copy_cmd_wr_valid),
      .tad_cmd_wr_dram(tad_safe_copy_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_safe_copy_cmd_wr_spm),
      .tad_cmd_wr_len(tad_safe_copy_cmd_wr_len),
      .tad_cmd_wr_lines(tad_safe_copy_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_safe_copy_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_safe_copy_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_safe_copy_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_safe_copy_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_safe_copy_cmd_wr_spm_pstride),
      .tad_cmd_df_valid(tad_safe_copy_cmd_df_valid),
      .tad_cmd_df_addr(tad_safe_copy_cmd_df_addr),
      .tad_cmd_dma_abort(tad_safe_copy_cmd_dma_abort),
      .tad_cmd_ev_busy(tad_safe_copy_cmd_ev_busy),
      .tad_cmd_job_state(tad_safe_copy_cmd_job_state)
  );

  // Compared outputs, each payload only while its valid is high
  assign tad_safe_lock_cmd_tile = {
    tad_cmd_tile_a_base,
    tad_cmd_tile_a_pix_stride,
    tad_cmd_tile_a_line_stride,
    tad_cmd_tile_band_row0,
    tad_cmd_tile_in_h,
    tad_cmd_tile_in_w,
    tad_cmd_tile_in_c,
    tad_cmd_tile_oh0,
    tad_cmd_tile_rows,
    tad_cmd_tile_out_w,
    tad_cmd_tile_pixels,
    tad_cmd_tile_kh,
    tad_cmd_tile_kw,
    tad_cmd_tile_sh,
    tad_cmd_tile_sw,
    tad_cmd_tile_dh,
    tad_cmd_tile_dw,
    tad_cmd_tile_pt,
    tad_cmd_tile_pl,
    tad_cmd_tile_chunks,
    tad_cmd_tile_pass_count,
    tad_cmd_tile_kr0,
    tad_cmd_tile_kc0,
    tad_cmd_tile_chunk0,
    tad_cmd_tile_b_base,
    tad_cmd_tile_b_ch_stride,
    tad_cmd_tile_param_addr,
    tad_cmd_tile_load_params,
    tad_cmd_tile_first_run,
    tad_cmd_tile_last_run,
    tad_cmd_tile_nvalid,
    tad_cmd_tile_c_base,
    tad_cmd_tile_c_pix_stride,
    tad_cmd_tile_c_line_stride,
    tad_cmd_tile_a_release,
    tad_cmd_tile_b_release,
    tad_cmd_tile_c_done,
    tad_cmd_tile_lane_base
  };
  assign tad_safe_lock_cmd_rd = {
    tad_cmd_rd_dram,
    tad_cmd_rd_spm,
    tad_cmd_rd_len,
    tad_cmd_rd_lines,
    tad_cmd_rd_planes,
    tad_cmd_rd_dram_lstride,
    tad_cmd_rd_dram_pstride,
    tad_cmd_rd_spm_lstride,
    tad_cmd_rd_spm_pstride
  };
  assign tad_safe_lock_cmd_wr = {
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride
  };
  assign tad_safe_lock_cmd_df = {tad_cmd_df_addr};
  assign tad_safe_lock_cmd_primary = {
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_idle,
    tad_cmd_halted,
    tad_cmd_aborting,
    tad_cmd_fetch_owed,
    tad_cmd_abort_pending,
    tad_cmd_job_done,
    tad_cmd_job_irq,
    tad_cmd_job_error,
    tad_cmd_job_cause,
    tad_cmd_job_index,
    tad_cmd_job_tag,
    tad_cmd_job_addr,
    tad_cmd_job_detail,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_cmd_cfg_ofmt,
    tad_cmd_cfg_osigned,
    tad_cmd_cfg_act,
    tad_cmd_cfg_ozp,
    tad_cmd_cfg_cmin,
    tad_cmd_cfg_cmax,
    tad_cmd_cfg_fsat,
    tad_cmd_cfg_padv,
    tad_cmd_cfg_mode,
    tad_cmd_cfg_ew_op,
    tad_cmd_cfg_ew_sa,
    tad_cmd_cfg_ew_sb,
    tad_cmd_cfg_ew_za,
    tad_cmd_cfg_ew_zb,
    tad_cmd_cfg_ew_shift,
    tad_cmd_cfg_ew_sa_res,
    tad_cmd_cfg_ew_sb_res,
    tad_cmd_cfg_ew_za_res,
    tad_cmd_cfg_ew_zb_res,
    tad_cmd_tile_valid,
    tad_cmd_flush,
    tad_cmd_rd_valid,
    tad_cmd_wr_valid,
    tad_cmd_df_valid,
    tad_cmd_dma_abort,
    tad_cmd_ev_busy,
    tad_cmd_job_state,
    tad_safe_lock_cmd_tile & {TILE_BITS{tad_cmd_tile_valid}},
    tad_safe_lock_cmd_rd & {RD_BITS{tad_cmd_rd_valid}},
    tad_safe_lock_cmd_wr & {WR_BITS{tad_cmd_wr_valid}},
    tad_safe_lock_cmd_df & {DF_BITS{tad_cmd_df_valid}}
  };

  assign tad_safe_lock_cmd_tile_copy = {
    tad_safe_copy_cmd_tile_a_base,
    tad_safe_copy_cmd_tile_a_pix_stride,
    tad_safe_copy_cmd_tile_a_line_stride,
    tad_safe_copy_cmd_tile_band_row0,
    tad_safe_copy_cmd_tile_in_h,
    tad_safe_copy_cmd_tile_in_w,
    tad_safe_copy_cmd_tile_in_c,
    tad_safe_copy_cmd_tile_oh0,
    tad_safe_copy_cmd_tile_rows,
    tad_safe_copy_cmd_tile_out_w,
    tad_safe_copy_cmd_tile_pixels,
    tad_safe_copy_cmd_tile_kh,
    tad_safe_copy_cmd_tile_kw,
    tad_safe_copy_cmd_tile_sh,
    tad_safe_copy_cmd_tile_sw,
    tad_safe_copy_cmd_tile_dh,
    tad_safe_copy_cmd_tile_dw,
    tad_safe_copy_cmd_tile_pt,
    tad_safe_copy_cmd_tile_pl,
    tad_safe_copy_cmd_tile_chunks,
    tad_safe_copy_cmd_tile_pass_count,
    tad_safe_copy_cmd_tile_kr0,
    tad_safe_copy_cmd_tile_kc0,
    tad_safe_copy_cmd_tile_chunk0,
    tad_safe_copy_cmd_tile_b_base,
    tad_safe_copy_cmd_tile_b_ch_stride,
    tad_safe_copy_cmd_tile_param_addr,
    tad_safe_copy_cmd_tile_load_params,
    tad_safe_copy_cmd_tile_first_run,
    tad_safe_copy_cmd_tile_last_run,
    tad_safe_copy_cmd_tile_nvalid,
    tad_safe_copy_cmd_tile_c_base,
    tad_safe_copy_cmd_tile_c_pix_stride,
    tad_safe_copy_cmd_tile_c_line_stride,
    tad_safe_copy_cmd_tile_a_release,
    tad_safe_copy_cmd_tile_b_release,
    tad_safe_copy_cmd_tile_c_done,
    tad_safe_copy_cmd_tile_lane_base
  };
  assign tad_safe_lock_cmd_rd_copy = {
    tad_safe_copy_cmd_rd_dram,
    tad_safe_copy_cmd_rd_spm,
    tad_safe_copy_cmd_rd_len,
    tad_safe_copy_cmd_rd_lines,
    tad_safe_copy_cmd_rd_planes,
    tad_safe_copy_cmd_rd_dram_lstride,
    tad_safe_copy_cmd_rd_dram_pstride,
    tad_safe_copy_cmd_rd_spm_lstride,
    tad_safe_copy_cmd_rd_spm_pstride
  };
  assign tad_safe_lock_cmd_wr_copy = {
    tad_safe_copy_cmd_wr_dram,
    tad_safe_copy_cmd_wr_spm,
    tad_safe_copy_cmd_wr_len,
    tad_safe_copy_cmd_wr_lines,
    tad_safe_copy_cmd_wr_planes,
    tad_safe_copy_cmd_wr_dram_lstride,
    tad_safe_copy_cmd_wr_dram_pstride,
    tad_safe_copy_cmd_wr_spm_lstride,
    tad_safe_copy_cmd_wr_spm_pstride
  };
  assign tad_safe_lock_cmd_df_copy = {tad_safe_copy_cmd_df_addr};
  assign tad_safe_lock_cmd_copy = {
    tad_safe_copy_cmd_ring_head,
    tad_safe_copy_cmd_cur_index,
    tad_safe_copy_cmd_busy,
    tad_safe_copy_cmd_idle,
    tad_safe_copy_cmd_halted,
    tad_safe_copy_cmd_aborting,
    tad_safe_copy_cmd_fetch_owed,
    tad_safe_copy_cmd_abort_pending,
    tad_safe_copy_cmd_job_done,
    tad_safe_copy_cmd_job_irq,
    tad_safe_copy_cmd_job_error,
    tad_safe_copy_cmd_job_cause,
    tad_safe_copy_cmd_job_index,
    tad_safe_copy_cmd_job_tag,
    tad_safe_copy_cmd_job_addr,
    tad_safe_copy_cmd_job_detail,
    tad_safe_copy_cmd_cfg_afmt,
    tad_safe_copy_cmd_cfg_asigned,
    tad_safe_copy_cmd_cfg_bsigned,
    tad_safe_copy_cmd_cfg_ofmt,
    tad_safe_copy_cmd_cfg_osigned,
    tad_safe_copy_cmd_cfg_act,
    tad_safe_copy_cmd_cfg_ozp,
    tad_safe_copy_cmd_cfg_cmin,
    tad_safe_copy_cmd_cfg_cmax,
    tad_safe_copy_cmd_cfg_fsat,
    tad_safe_copy_cmd_cfg_padv,
    tad_safe_copy_cmd_cfg_mode,
    tad_safe_copy_cmd_cfg_ew_op,
    tad_safe_copy_cmd_cfg_ew_sa,
    tad_safe_copy_cmd_cfg_ew_sb,
    tad_safe_copy_cmd_cfg_ew_za,
    tad_safe_copy_cmd_cfg_ew_zb,
    tad_safe_copy_cmd_cfg_ew_shift,
    tad_safe_copy_cmd_cfg_ew_sa_res,
    tad_safe_copy_cmd_cfg_ew_sb_res,
    tad_safe_copy_cmd_cfg_ew_za_res,
    tad_safe_copy_cmd_cfg_ew_zb_res,
    tad_safe_copy_cmd_tile_valid,
    tad_safe_copy_cmd_flush,
    tad_safe_copy_cmd_rd_valid,
    tad_safe_copy_cmd_wr_valid,
    tad_safe_copy_cmd_df_valid,
    tad_safe_copy_cmd_dma_abort,
    tad_safe_copy_cmd_ev_busy,
    tad_safe_copy_cmd_job_state,
    tad_safe_lock_cmd_tile_copy & {TILE_BITS{tad_safe_copy_cmd_tile_valid}},
    tad_safe_lock_cmd_rd_copy & {RD_BITS{tad_safe_copy_cmd_rd_valid}},
    tad_safe_lock_cmd_wr_copy & {WR_BITS{tad_safe_copy_cmd_wr_valid}},
    tad_safe_lock_cmd_df_copy & {DF_BITS{tad_safe_copy_cmd_df_valid}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_cmd_primary),
      .tad_safe_fold_out(tad_safe_lock_cmd_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_cmd_copy),
      .tad_safe_fold_out(tad_safe_lock_cmd_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_cmd_primary_s1 <= tad_safe_lock_cmd_primary_fold;
    tad_safe_lock_cmd_primary_s2 <= tad_safe_lock_cmd_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_cmd_rst_n) begin
    if (!tad_safe_lock_cmd_rst_n) begin
      tad_safe_lock_cmd_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_cmd_mismatch_s3 <= |(tad_safe_lock_cmd_primary_s2 ^ tad_safe_lock_cmd_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_cmd_mismatch = tad_safe_lock_cmd_mismatch_s3;

endmodule
