// Residue alarm collection and the start-up self-test. While the self-test
// runs, its tile command and configuration take the place of those of tad_cmd
// on the way to the operand stager, the array, the PPU and the lockstep copies.
module tad_res (
    clk,
    rst_n,
    tad_spm_alm_transport,
    tad_dma_alm_transport,
    tad_opf_alm_transport,
    tad_array_alm_residue,
    tad_array_alm_transport,
    tad_acc_alm_residue,
    tad_acc_alm_transport,
    tad_ppu_alm_residue,
    tad_ppu_alm_transport,
    tad_ppu_alm_lane_transport,
    tad_res_alm_residue,
    tad_res_alm_transport,
    tad_res_st_busy,
    tad_res_st_dma_step,
    tad_spm_filled,
    tad_csr_selftest,
    tad_cmd_busy,
    tad_opf_tile_ready,
    tad_opf_idle,
    tad_ppu_idle,
    tad_array_st_column,
    tad_acc_st_all,
    tad_ppu_st_all,
    tad_ppu_st_elem,
    tad_spm_st_dma_all,
    tad_dma_st_w_all,
    tad_safe_lock_cmd_mismatch,
    tad_safe_lock_dma_mismatch,
    tad_safe_lock_agen_mismatch,
    tad_safe_lock_wb_mismatch,
    tad_safe_lock_issue_mismatch,
    tad_safe_lock_bload_mismatch,
    tad_safe_lock_pix_mismatch,
    tad_res_st_filled,
    tad_res_st_invert,
    tad_res_st_inv_fp,
    tad_res_st_dma_go,
    tad_res_st_lock_flip,
    tad_res_st_done,
    tad_res_st_pass,
    tad_res_st_fired,
    tad_res_st_fail,
    tad_res_st_lock_step,
    tad_res_st_irq,
    tad_cmd_cfg_afmt,
    tad_res_cfg_afmt,
    tad_cmd_cfg_padv,
    tad_res_cfg_padv,
    tad_cmd_tile_valid,
    tad_res_tile_valid,
    tad_cmd_tile_a_base,
    tad_res_tile_a_base,
    tad_cmd_tile_a_pix_stride,
    tad_res_tile_a_pix_stride,
    tad_cmd_tile_a_line_stride,
    tad_res_tile_a_line_stride,
    tad_cmd_tile_band_row0,
    tad_res_tile_band_row0,
    tad_cmd_tile_in_h,
    tad_res_tile_in_h,
    tad_cmd_tile_in_w,
    tad_res_tile_in_w,
    tad_cmd_tile_in_c,
    tad_res_tile_in_c,
    tad_cmd_tile_oh0,
    tad_res_tile_oh0,
    tad_cmd_tile_rows,
    tad_res_tile_rows,
    tad_cmd_tile_out_w,
    tad_res_tile_out_w,
    tad_cmd_tile_pixels,
    tad_res_tile_pixels,
    tad_cmd_tile_kh,
    tad_res_tile_kh,
    tad_cmd_tile_kw,
    tad_res_tile_kw,
    tad_cmd_tile_sh,
    tad_res_tile_sh,
    tad_cmd_tile_sw,
    tad_res_tile_sw,
    tad_cmd_tile_dh,
    tad_res_tile_dh,
    tad_cmd_tile_dw,
    tad_res_tile_dw,
    tad_cmd_tile_pt,
    tad_res_tile_pt,
    tad_cmd_tile_pl,
    tad_res_tile_pl,
    tad_cmd_tile_chunks,
    tad_res_tile_chunks,
    tad_cmd_tile_pass_count,
    tad_res_tile_pass_count,
    tad_cmd_tile_kr0,
    tad_res_tile_kr0,
    tad_cmd_tile_kc0,
    tad_res_tile_kc0,
    tad_cmd_tile_chunk0,
    tad_res_tile_chunk0,
    tad_cmd_tile_b_base,
    tad_res_tile_b_base,
    tad_cmd_tile_b_ch_stride,
    tad_res_tile_b_ch_stride,
    tad_cmd_tile_param_addr,
    tad_res_tile_param_addr,
    tad_cmd_tile_load_params,
    tad_res_tile_load_params,
    tad_cmd_tile_first_run,
    tad_res_tile_first_run,
    tad_cmd_tile_last_run,
    tad_res_tile_last_run,
    tad_cmd_tile_nvalid,
    tad_res_tile_nvalid,
    tad_cmd_tile_c_base,
    tad_res_tile_c_base,
    tad_cmd_tile_c_pix_stride,
    tad_res_tile_c_pix_stride,
    tad_cmd_tile_c_line_stride,
    tad_res_tile_c_line_stride,
    tad_cmd_tile_a_release,
    tad_res_tile_a_release,
    tad_cmd_tile_b_release,
    tad_res_tile_b_release,
    tad_cmd_tile_c_done,
    tad_res_tile_c_done,
    tad_cmd_cfg_ofmt,
    tad_res_cfg_ofmt,
    tad_cmd_cfg_mode,
    tad_res_cfg_mode,
    tad_cmd_tile_lane_base,
    tad_res_tile_lane_base,
    tad_cmd_cfg_asigned,
    tad_res_cfg_asigned,
    tad_cmd_cfg_bsigned,
    tad_res_cfg_bsigned,
    tad_cmd_cfg_osigned,
    tad_res_cfg_osigned,
    tad_cmd_cfg_act,
    tad_res_cfg_act,
    tad_cmd_cfg_ozp,
    tad_res_cfg_ozp,
    tad_cmd_cfg_cmin,
    tad_res_cfg_cmin,
    tad_cmd_cfg_cmax,
    tad_res_cfg_cmax,
    tad_cmd_cfg_ew_op,
    tad_res_cfg_ew_op,
    tad_cmd_cfg_ew_sa,
    tad_res_cfg_ew_sa,
    tad_cmd_cfg_ew_sb,
    tad_res_cfg_ew_sb,
    tad_cmd_cfg_ew_za,
    tad_res_cfg_ew_za,
    tad_cmd_cfg_ew_zb,
    tad_res_cfg_ew_zb,
    tad_cmd_cfg_ew_shift,
    tad_res_cfg_ew_shift,
    tad_res_agen_afmt
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"
  `include "tad_selftest.vh"

  input wire clk;
  input wire rst_n;

  // Residue and transport alarms
  input wire tad_spm_alm_transport;
  input wire tad_dma_alm_transport;
  input wire tad_opf_alm_transport;
  input wire tad_array_alm_residue;
  input wire tad_array_alm_transport;
  input wire tad_acc_alm_residue;
  input wire tad_acc_alm_transport;
  input wire tad_ppu_alm_residue;
  input wire tad_ppu_alm_transport;
  input wire tad_ppu_alm_lane_transport;
  output wire tad_res_alm_residue;
  output wire tad_res_alm_transport;

  // Self-test sequence
  output wire tad_res_st_busy;
  output wire tad_res_st_dma_step;
  input wire tad_spm_filled;
  input wire tad_csr_selftest;
  input wire tad_cmd_busy;
  input wire tad_opf_tile_ready;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  input wire tad_array_st_column;
  input wire tad_acc_st_all;
  input wire tad_ppu_st_all;
  input wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;
  input wire tad_spm_st_dma_all;
  input wire tad_dma_st_w_all;
  input wire tad_safe_lock_cmd_mismatch;
  input wire tad_safe_lock_dma_mismatch;
  input wire tad_safe_lock_agen_mismatch;
  input wire tad_safe_lock_wb_mismatch;
  input wire tad_safe_lock_issue_mismatch;
  input wire tad_safe_lock_bload_mismatch;
  input wire tad_safe_lock_pix_mismatch;
  output wire tad_res_st_filled;
  output wire tad_res_st_invert;
  output wire tad_res_st_inv_fp;
  output wire tad_res_st_dma_go;
  output wire [6:0] tad_res_st_lock_flip;
  output wire tad_res_st_done;
  output wire tad_res_st_pass;
  output wire [TAD_ST_BITS-1:0] tad_res_st_fired;
  output wire tad_res_st_fail;
  output wire tad_res_st_lock_step;
  output wire tad_res_st_irq;

  // Job configuration and tile command, with the self-test's in their place
  input wire [3:0] tad_cmd_cfg_afmt;
  output wire [3:0] tad_res_cfg_afmt;
  input wire [7:0] tad_cmd_cfg_padv;
  output wire [7:0] tad_res_cfg_padv;
  input wire tad_cmd_tile_valid;
  output wire tad_res_tile_valid;
  input wire [19:0] tad_cmd_tile_a_base;
  output wire [19:0] tad_res_tile_a_base;
  input wire [19:0] tad_cmd_tile_a_pix_stride;
  output wire [19:0] tad_res_tile_a_pix_stride;
  input wire [19:0] tad_cmd_tile_a_line_stride;
  output wire [19:0] tad_res_tile_a_line_stride;
  input wire [15:0] tad_cmd_tile_band_row0;
  output wire [15:0] tad_res_tile_band_row0;
  input wire [15:0] tad_cmd_tile_in_h;
  output wire [15:0] tad_res_tile_in_h;
  input wire [15:0] tad_cmd_tile_in_w;
  output wire [15:0] tad_res_tile_in_w;
  input wire [15:0] tad_cmd_tile_in_c;
  output wire [15:0] tad_res_tile_in_c;
  input wire [15:0] tad_cmd_tile_oh0;
  output wire [15:0] tad_res_tile_oh0;
  input wire [8:0] tad_cmd_tile_rows;
  output wire [8:0] tad_res_tile_rows;
  input wire [8:0] tad_cmd_tile_out_w;
  output wire [8:0] tad_res_tile_out_w;
  input wire [8:0] tad_cmd_tile_pixels;
  output wire [8:0] tad_res_tile_pixels;
  input wire [3:0] tad_cmd_tile_kh;
  output wire [3:0] tad_res_tile_kh;
  input wire [3:0] tad_cmd_tile_kw;
  output wire [3:0] tad_res_tile_kw;
  input wire [3:0] tad_cmd_tile_sh;
  output wire [3:0] tad_res_tile_sh;
  input wire [3:0] tad_cmd_tile_sw;
  output wire [3:0] tad_res_tile_sw;
  input wire [3:0] tad_cmd_tile_dh;
  output wire [3:0] tad_res_tile_dh;
  input wire [3:0] tad_cmd_tile_dw;
  output wire [3:0] tad_res_tile_dw;
  input wire [3:0] tad_cmd_tile_pt;
  output wire [3:0] tad_res_tile_pt;
  input wire [3:0] tad_cmd_tile_pl;
  output wire [3:0] tad_res_tile_pl;
  input wire [11:0] tad_cmd_tile_chunks;
  output wire [11:0] tad_res_tile_chunks;
  input wire [15:0] tad_cmd_tile_pass_count;
  output wire [15:0] tad_res_tile_pass_count;
  input wire [3:0] tad_cmd_tile_kr0;
  output wire [3:0] tad_res_tile_kr0;
  input wire [3:0] tad_cmd_tile_kc0;
  output wire [3:0] tad_res_tile_kc0;
  input wire [11:0] tad_cmd_tile_chunk0;
  output wire [11:0] tad_res_tile_chunk0;
  input wire [19:0] tad_cmd_tile_b_base;
  output wire [19:0] tad_res_tile_b_base;
  input wire [19:0] tad_cmd_tile_b_ch_stride;
  output wire [19:0] tad_res_tile_b_ch_stride;
  input wire [19:0] tad_cmd_tile_param_addr;
  output wire [19:0] tad_res_tile_param_addr;
  input wire tad_cmd_tile_load_params;
  output wire tad_res_tile_load_params;
  input wire tad_cmd_tile_first_run;
  output wire tad_res_tile_first_run;
  input wire tad_cmd_tile_last_run;
  output wire tad_res_tile_last_run;
  input wire [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  output wire [TAD_CH_BITS:0] tad_res_tile_nvalid;
  input wire [19:0] tad_cmd_tile_c_base;
  output wire [19:0] tad_res_tile_c_base;
  input wire [19:0] tad_cmd_tile_c_pix_stride;
  output wire [19:0] tad_res_tile_c_pix_stride;
  input wire [19:0] tad_cmd_tile_c_line_stride;
  output wire [19:0] tad_res_tile_c_line_stride;
  input wire tad_cmd_tile_a_release;
  output wire tad_res_tile_a_release;
  input wire tad_cmd_tile_b_release;
  output wire tad_res_tile_b_release;
  input wire tad_cmd_tile_c_done;
  output wire tad_res_tile_c_done;
  input wire [3:0] tad_cmd_cfg_ofmt;
  output wire [3:0] tad_res_cfg_ofmt;
  input wire [1:0] tad_cmd_cfg_mode;
  output wire [1:0] tad_res_cfg_mode;
  input wire [4:0] tad_cmd_tile_lane_base;
  output wire [4:0] tad_res_tile_lane_base;
  input wire tad_cmd_cfg_asigned;
  output wire tad_res_cfg_asigned;
  input wire tad_cmd_cfg_bsigned;
  output wire tad_res_cfg_bsigned;
  input wire tad_cmd_cfg_osigned;
  output wire tad_res_cfg_osigned;
  input wire [1:0] tad_cmd_cfg_act;
  output wire [1:0] tad_res_cfg_act;
  input wire [7:0] tad_cmd_cfg_ozp;
  output wire [7:0] tad_res_cfg_ozp;
  input wire [7:0] tad_cmd_cfg_cmin;
  output wire [7:0] tad_res_cfg_cmin;
  input wire [7:0] tad_cmd_cfg_cmax;
  output wire [7:0] tad_res_cfg_cmax;
  input wire [2:0] tad_cmd_cfg_ew_op;
  output wire [2:0] tad_res_cfg_ew_op;
  input wire [15:0] tad_cmd_cfg_ew_sa;
  output wire [15:0] tad_res_cfg_ew_sa;
  input wire [15:0] tad_cmd_cfg_ew_sb;
  output wire [15:0] tad_res_cfg_ew_sb;
  input wire [7:0] tad_cmd_cfg_ew_za;
  output wire [7:0] tad_res_cfg_ew_za;
  input wire [7:0] tad_cmd_cfg_ew_zb;
  output wire [7:0] tad_res_cfg_ew_zb;
  input wire [5:0] tad_cmd_cfg_ew_shift;
  output wire [5:0] tad_res_cfg_ew_shift;
  output wire [3:0] tad_res_agen_afmt;

  wire tad_res_st_tile_valid;
  wire [3:0] tad_res_st_fmt;
  wire [1:0] tad_res_st_mode;
  wire [2:0] tad_res_st_ew_op;
  wire tad_res_st_run;
  wire [19:0] tad_res_st_a_base;
  wire [15:0] tad_res_st_in_c;
  wire [11:0] tad_res_st_chunks;
  wire [15:0] tad_res_st_passes;
  wire [19:0] tad_res_st_b_ch_stride;
  wire tad_res_st_load_params;
  wire tad_res_st_first_run;
  wire tad_res_st_last_run;

  tad_res_alarm u_alarm (
      .clk(clk),
      .rst_n(rst_n),
      .tad_res_st_run(tad_res_st_run),
      .tad_res_st_dma_step(tad_res_st_dma_step),
      .tad_spm_alm_transport(tad_spm_alm_transport),
      .tad_dma_alm_transport(tad_dma_alm_transport),
      .tad_opf_alm_transport(tad_opf_alm_transport),
      .tad_array_alm_residue(tad_array_alm_residue),
      .tad_array_alm_transport(tad_array_alm_transport),
      .tad_acc_alm_residue(tad_acc_alm_residue),
      .tad_acc_alm_transport(tad_acc_alm_transport),
      .tad_ppu_alm_residue(tad_ppu_alm_residue),
      .tad_ppu_alm_transport(tad_ppu_alm_transport),
      .tad_ppu_alm_lane_transport(tad_ppu_alm_lane_transport),
      .tad_res_alm_residue(tad_res_alm_residue),
      .tad_res_alm_transport(tad_res_alm_transport)
  );

  tad_res_selftest u_selftest (
      .clk(clk),
      .rst_n(rst_n),
      .tad_spm_filled(tad_spm_filled),
      .tad_csr_selftest(tad_csr_selftest),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_opf_tile_ready(tad_opf_tile_ready),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_array_st_column(tad_array_st_column),
      .tad_acc_st_all(tad_acc_st_all),
      .tad_ppu_st_all(tad_ppu_st_all),
      .tad_ppu_st_elem(tad_ppu_st_elem),
      .tad_spm_st_dma_all(tad_spm_st_dma_all),
      .tad_dma_st_w_all(tad_dma_st_w_all),
      .tad_safe_lock_cmd_mismatch(tad_safe_lock_cmd_mismatch),
      .tad_safe_lock_dma_mismatch(tad_safe_lock_dma_mismatch),
      .tad_safe_lock_agen_mismatch(tad_safe_lock_agen_mismatch),
      .tad_safe_lock_wb_mismatch(tad_safe_lock_wb_mismatch),
      .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
      .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
      .tad_safe_lock_pix_mismatch(tad_safe_lock_pix_mismatch),
      .tad_res_st_filled(tad_res_st_filled),
      .tad_res_st_busy(tad_res_st_busy),
      .tad_res_st_run(tad_res_st_run),
      .tad_res_st_tile_valid(tad_res_st_tile_valid),
      .tad_res_st_invert(tad_res_st_invert),
      .tad_res_st_inv_fp(tad_res_st_inv_fp),
      .tad_res_st_fmt(tad_res_st_fmt),
      .tad_res_st_mode(tad_res_st_mode),
      .tad_res_st_ew_op(tad_res_st_ew_op),
      .tad_res_st_a_base(tad_res_st_a_base),
      .tad_res_st_in_c(tad_res_st_in_c),
      .tad_res_st_chunks(tad_res_st_chunks),
      .tad_res_st_passes(tad_res_st_passes),
      .tad_res_st_b_ch_stride(tad_res_st_b_ch_stride),
      .tad_res_st_load_params(tad_res_st_load_params),
      .tad_res_st_first_run(tad_res_st_first_run),
      .tad_res_st_last_run(tad_res_st_last_run),
      .tad_res_st_dma_go(tad_res_st_dma_go),
      .tad_res_st_dma_step(tad_res_st_dma_step),
      .tad_res_st_lock_flip(tad_res_st_lock_flip),
      .tad_res_st_done(tad_res_st_done),
      .tad_res_st_pass(tad_res_st_pass),
      .tad_res_st_fired(tad_res_st_fired),
      .tad_res_st_fail(tad_res_st_fail),
      .tad_res_st_lock_step(tad_res_st_lock_step),
      .tad_res_st_irq(tad_res_st_irq)
  );

  // Self-test tile command
  assign tad_res_tile_valid = tad_cmd_tile_valid | tad_res_st_tile_valid;
  assign tad_res_tile_a_base = tad_res_st_run ? tad_res_st_a_base : tad_cmd_tile_a_base;
  assign tad_res_tile_a_pix_stride = tad_res_st_run ? TAD_ST_A_STRIDE : tad_cmd_tile_a_pix_stride;
  assign tad_res_tile_a_line_stride = tad_res_st_run ? TAD_ST_A_STRIDE : tad_cmd_tile_a_line_stride;
  assign tad_res_tile_band_row0 = tad_res_st_run ? 16'd0 : tad_cmd_tile_band_row0;
  assign tad_res_tile_in_h = tad_res_st_run ? 16'd1 : tad_cmd_tile_in_h;
  assign tad_res_tile_in_w = tad_res_st_run ? 16'd1 : tad_cmd_tile_in_w;
  assign tad_res_tile_in_c = tad_res_st_run ? tad_res_st_in_c : tad_cmd_tile_in_c;
  assign tad_res_tile_oh0 = tad_res_st_run ? 16'd0 : tad_cmd_tile_oh0;
  assign tad_res_tile_rows = tad_res_st_run ? 9'd1 : tad_cmd_tile_rows;
  assign tad_res_tile_out_w = tad_res_st_run ? 9'd1 : tad_cmd_tile_out_w;
  assign tad_res_tile_pixels = tad_res_st_run ? 9'd1 : tad_cmd_tile_pixels;
  assign tad_res_tile_kh = tad_res_st_run ? 4'd1 : tad_cmd_tile_kh;
  assign tad_res_tile_kw = tad_res_st_run ? 4'd1 : tad_cmd_tile_kw;
  assign tad_res_tile_sh = tad_res_st_run ? 4'd1 : tad_cmd_tile_sh;
  assign tad_res_tile_sw = tad_res_st_run ? 4'd1 : tad_cmd_tile_sw;
  assign tad_res_tile_dh = tad_res_st_run ? 4'd1 : tad_cmd_tile_dh;
  assign tad_res_tile_dw = tad_res_st_run ? 4'd1 : tad_cmd_tile_dw;
  assign tad_res_tile_pt = tad_res_st_run ? 4'd0 : tad_cmd_tile_pt;
  assign tad_res_tile_pl = tad_res_st_run ? 4'd0 : tad_cmd_tile_pl;
  assign tad_res_tile_chunks = tad_res_st_run ? tad_res_st_chunks : tad_cmd_tile_chunks;
  assign tad_res_tile_pass_count = tad_res_st_run ? tad_res_st_passes : tad_cmd_tile_pass_count;
  assign tad_res_tile_kr0 = tad_res_st_run ? 4'd0 : tad_cmd_tile_kr0;
  assign tad_res_tile_kc0 = tad_res_st_run ? 4'd0 : tad_cmd_tile_kc0;
  assign tad_res_tile_chunk0 = tad_res_st_run ? 12'd0 : tad_cmd_tile_chunk0;
  assign tad_res_tile_b_base = tad_res_st_run ? TAD_ST_B_BASE : tad_cmd_tile_b_base;
  assign tad_res_tile_b_ch_stride = tad_res_st_run ? tad_res_st_b_ch_stride : tad_cmd_tile_b_ch_stride;
  assign tad_res_tile_param_addr = tad_res_st_run ? TAD_ST_PARAM_ADDR : tad_cmd_tile_param_addr;
  assign tad_res_tile_load_params = tad_res_st_run ? tad_res_st_load_params : tad_cmd_tile_load_params;
  assign tad_res_tile_first_run = tad_res_st_run ? tad_res_st_first_run : tad_cmd_tile_first_run;
  assign tad_res_tile_last_run = tad_res_st_run ? tad_res_st_last_run : tad_cmd_tile_last_run;
  assign tad_res_tile_nvalid = tad_res_st_run ? TAD_ST_NVALID : tad_cmd_tile_nvalid;
  assign tad_res_tile_c_base = tad_res_st_run ? TAD_ST_C_BASE : tad_cmd_tile_c_base;
  assign tad_res_tile_c_pix_stride = tad_res_st_run ? TAD_ST_C_STRIDE : tad_cmd_tile_c_pix_stride;
  assign tad_res_tile_c_line_stride = tad_res_st_run ? TAD_ST_C_STRIDE : tad_cmd_tile_c_line_stride;
  assign tad_res_tile_a_release = tad_res_st_run ? 1'b0 : tad_cmd_tile_a_release;
  assign tad_res_tile_b_release = tad_res_st_run ? 1'b0 : tad_cmd_tile_b_release;
  assign tad_res_tile_c_done = tad_res_st_run ? 1'b0 : tad_cmd_tile_c_done;
  assign tad_res_tile_lane_base = tad_res_st_run ? 5'd0 : tad_cmd_tile_lane_base;

  // Self-test job configuration
  assign tad_res_cfg_afmt = tad_res_st_run ? tad_res_st_fmt : tad_cmd_cfg_afmt;
  assign tad_res_cfg_padv = tad_res_st_run ? 8'd0 : tad_cmd_cfg_padv;
  assign tad_res_cfg_ofmt = tad_res_st_run ? tad_res_st_fmt : tad_cmd_cfg_ofmt;
  assign tad_res_cfg_mode = tad_res_st_run ? tad_res_st_mode : tad_cmd_cfg_mode;
  assign tad_res_cfg_asigned = tad_res_st_run | tad_cmd_cfg_asigned;
  assign tad_res_cfg_bsigned = tad_res_st_run | tad_cmd_cfg_bsigned;
  assign tad_res_cfg_osigned = tad_res_st_run | tad_cmd_cfg_osigned;
  assign tad_res_cfg_act = tad_res_st_run ? TAD_ACT_NONE : tad_cmd_cfg_act;
  assign tad_res_cfg_ozp = tad_res_st_run ? 8'd0 : tad_cmd_cfg_ozp;
  assign tad_res_cfg_cmin = tad_res_st_run ? 8'd0 : tad_cmd_cfg_cmin;
  assign tad_res_cfg_cmax = tad_res_st_run ? 8'd0 : tad_cmd_cfg_cmax;
  assign tad_res_cfg_ew_op = tad_res_st_run ? tad_res_st_ew_op : tad_cmd_cfg_ew_op;
  assign tad_res_cfg_ew_sa = tad_res_st_run ? TAD_ST_EW_SCALE : tad_cmd_cfg_ew_sa;
  assign tad_res_cfg_ew_sb = tad_res_st_run ? TAD_ST_EW_SCALE : tad_cmd_cfg_ew_sb;
  assign tad_res_cfg_ew_za = tad_res_st_run ? TAD_ST_EW_ZERO : tad_cmd_cfg_ew_za;
  assign tad_res_cfg_ew_zb = tad_res_st_run ? TAD_ST_EW_ZERO : tad_cmd_cfg_ew_zb;
  assign tad_res_cfg_ew_shift = tad_res_st_run ? TAD_ST_EW_SHIFT : tad_cmd_cfg_ew_shift;

  // The copy of the A address generator takes INT8 during the self-test. It
  // steps the same addresses as with the E4M3 of the float tile, because both
  // formats have one-byte elements.
  assign tad_res_agen_afmt = tad_res_st_run ? TAD_FMT_INT8 : tad_cmd_cfg_afmt;

endmodule
