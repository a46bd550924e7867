// Command processor: descriptor ring, checks and the LOAD, COMPUTE and STORE
// engines of a job. The fetch unit owns the ring and the job state, the
// check unit derives the job constants, and the three engines hand staging
// slots to each other through one pair of counting semaphores per operand.
module tad_cmd (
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
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_idle,
    tad_cmd_halted,
    tad_cmd_aborting,
    tad_cmd_fetch_owed,
    tad_cmd_abort_pending,
    tad_cmd_flag_err,
    tad_cmd_hold_err,
    tad_cmd_job_done,
    tad_cmd_job_irq,
    tad_cmd_job_error,
    tad_cmd_job_cause,
    tad_cmd_job_index,
    tad_cmd_job_tag,
    tad_cmd_job_addr,
    tad_cmd_job_detail,
    tad_spm_filled,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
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
    tad_opf_tile_ready,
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
    tad_opf_a_release,
    tad_opf_b_release,
    tad_ppu_c_done,
    tad_cmd_flush,
    tad_opf_idle,
    tad_ppu_idle,
    tad_cmd_rd_valid,
    tad_dma_rd_ready,
    tad_cmd_rd_dram,
    tad_cmd_rd_spm,
    tad_cmd_rd_len,
    tad_cmd_rd_lines,
    tad_cmd_rd_planes,
    tad_cmd_rd_dram_lstride,
    tad_cmd_rd_dram_pstride,
    tad_cmd_rd_spm_lstride,
    tad_cmd_rd_spm_pstride,
    tad_dma_rd_done,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_cmd_wr_valid,
    tad_dma_wr_ready,
    tad_cmd_wr_dram,
    tad_cmd_wr_spm,
    tad_cmd_wr_len,
    tad_cmd_wr_lines,
    tad_cmd_wr_planes,
    tad_cmd_wr_dram_lstride,
    tad_cmd_wr_dram_pstride,
    tad_cmd_wr_spm_lstride,
    tad_cmd_wr_spm_pstride,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_cmd_df_valid,
    tad_dma_df_ready,
    tad_cmd_df_addr,
    tad_dma_df_beat_valid,
    tad_dma_df_beat,
    tad_dma_df_beat_last,
    tad_dma_df_resp,
    tad_cmd_dma_abort,
    tad_dma_idle,
    tad_cmd_ev_busy,
    tad_cmd_job_state
);

  `include "tad_defs.vh"

  input wire clk;
  input wire rst_n;
  // control from tad_csr
  input wire tad_csr_enable;
  input wire [39:0] tad_csr_ring_base;
  input wire [15:0] tad_csr_ring_size;
  input wire [15:0] tad_csr_ring_tail;
  // The tail is compared with the head whenever no job runs, so the doorbell pulse is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  input wire tad_csr_doorbell;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire tad_csr_abort;
  input wire tad_csr_resume;
  input wire tad_csr_skip;
  // status and job results to tad_csr
  output wire [15:0] tad_cmd_ring_head;
  output wire [15:0] tad_cmd_cur_index;
  output wire tad_cmd_busy;
  output wire tad_cmd_idle;
  output wire tad_cmd_halted;
  output wire tad_cmd_aborting;
  output wire tad_cmd_fetch_owed;
  output wire tad_cmd_abort_pending;
  output wire tad_cmd_flag_err;
  output wire tad_cmd_hold_err;
  output wire tad_cmd_job_done;
  output wire tad_cmd_job_irq;
  output wire tad_cmd_job_error;
  output wire [4:0] tad_cmd_job_cause;
  output wire [15:0] tad_cmd_job_index;
  output wire [15:0] tad_cmd_job_tag;
  output wire [39:0] tad_cmd_job_addr;
  output wire [31:0] tad_cmd_job_detail;
  // safety
  input wire tad_spm_filled;
  input wire tad_safe_abort_req;
  input wire [4:0] tad_safe_abort_cause;
  input wire tad_safe_fatal;
  // job configuration
  output wire [3:0] tad_cmd_cfg_afmt;
  output wire tad_cmd_cfg_asigned;
  output wire tad_cmd_cfg_bsigned;
  output wire [3:0] tad_cmd_cfg_ofmt;
  output wire tad_cmd_cfg_osigned;
  output wire [1:0] tad_cmd_cfg_act;
  output wire [7:0] tad_cmd_cfg_ozp;
  output wire [7:0] tad_cmd_cfg_cmin;
  output wire [7:0] tad_cmd_cfg_cmax;
  output wire tad_cmd_cfg_fsat;
  output wire [7:0] tad_cmd_cfg_padv;
  output wire [1:0] tad_cmd_cfg_mode;
  output wire [2:0] tad_cmd_cfg_ew_op;
  output wire [15:0] tad_cmd_cfg_ew_sa;
  output wire [15:0] tad_cmd_cfg_ew_sb;
  output wire [7:0] tad_cmd_cfg_ew_za;
  output wire [7:0] tad_cmd_cfg_ew_zb;
  output wire [5:0] tad_cmd_cfg_ew_shift;
  output wire [1:0] tad_cmd_cfg_ew_sa_res;
  output wire [1:0] tad_cmd_cfg_ew_sb_res;
  output wire [1:0] tad_cmd_cfg_ew_za_res;
  output wire [1:0] tad_cmd_cfg_ew_zb_res;
  output wire [4:0] tad_cmd_tile_lane_base;
  // tile commands to tad_opf
  output wire tad_cmd_tile_valid;
  input wire tad_opf_tile_ready;
  output wire [19:0] tad_cmd_tile_a_base;
  output wire [19:0] tad_cmd_tile_a_pix_stride;
  output wire [19:0] tad_cmd_tile_a_line_stride;
  output wire [15:0] tad_cmd_tile_band_row0;
  output wire [15:0] tad_cmd_tile_in_h;
  output wire [15:0] tad_cmd_tile_in_w;
  output wire [15:0] tad_cmd_tile_in_c;
  output wire [15:0] tad_cmd_tile_oh0;
  output wire [8:0] tad_cmd_tile_rows;
  output wire [8:0] tad_cmd_tile_out_w;
  output wire [8:0] tad_cmd_tile_pixels;
  output wire [3:0] tad_cmd_tile_kh;
  output wire [3:0] tad_cmd_tile_kw;
  output wire [3:0] tad_cmd_tile_sh;
  output wire [3:0] tad_cmd_tile_sw;
  output wire [3:0] tad_cmd_tile_dh;
  output wire [3:0] tad_cmd_tile_dw;
  output wire [3:0] tad_cmd_tile_pt;
  output wire [3:0] tad_cmd_tile_pl;
  output wire [11:0] tad_cmd_tile_chunks;
  output wire [15:0] tad_cmd_tile_pass_count;
  output wire [3:0] tad_cmd_tile_kr0;
  output wire [3:0] tad_cmd_tile_kc0;
  output wire [11:0] tad_cmd_tile_chunk0;
  output wire [19:0] tad_cmd_tile_b_base;
  output wire [19:0] tad_cmd_tile_b_ch_stride;
  output wire [19:0] tad_cmd_tile_param_addr;
  output wire tad_cmd_tile_load_params;
  output wire tad_cmd_tile_first_run;
  output wire tad_cmd_tile_last_run;
  output wire [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  output wire [19:0] tad_cmd_tile_c_base;
  output wire [19:0] tad_cmd_tile_c_pix_stride;
  output wire [19:0] tad_cmd_tile_c_line_stride;
  output wire tad_cmd_tile_a_release;
  output wire tad_cmd_tile_b_release;
  output wire tad_cmd_tile_c_done;
  input wire tad_opf_a_release;
  input wire tad_opf_b_release;
  input wire tad_ppu_c_done;
  // abort of the compute units
  output wire tad_cmd_flush;
  input wire tad_opf_idle;
  input wire tad_ppu_idle;
  // DMA
  output wire tad_cmd_rd_valid;
  input wire tad_dma_rd_ready;
  output wire [39:0] tad_cmd_rd_dram;
  output wire [19:0] tad_cmd_rd_spm;
  output wire [19:0] tad_cmd_rd_len;
  output wire [15:0] tad_cmd_rd_lines;
  output wire [15:0] tad_cmd_rd_planes;
  output wire [31:0] tad_cmd_rd_dram_lstride;
  output wire [31:0] tad_cmd_rd_dram_pstride;
  output wire [19:0] tad_cmd_rd_spm_lstride;
  output wire [19:0] tad_cmd_rd_spm_pstride;
  input wire tad_dma_rd_done;
  input wire [1:0] tad_dma_rd_resp;
  input wire [39:0] tad_dma_rd_err_addr;
  output wire tad_cmd_wr_valid;
  input wire tad_dma_wr_ready;
  output wire [39:0] tad_cmd_wr_dram;
  output wire [19:0] tad_cmd_wr_spm;
  output wire [19:0] tad_cmd_wr_len;
  output wire [15:0] tad_cmd_wr_lines;
  output wire [15:0] tad_cmd_wr_planes;
  output wire [31:0] tad_cmd_wr_dram_lstride;
  output wire [31:0] tad_cmd_wr_dram_pstride;
  output wire [19:0] tad_cmd_wr_spm_lstride;
  output wire [19:0] tad_cmd_wr_spm_pstride;
  input wire tad_dma_wr_done;
  input wire [1:0] tad_dma_wr_resp;
  input wire [39:0] tad_dma_wr_err_addr;
  output wire tad_cmd_df_valid;
  input wire tad_dma_df_ready;
  output wire [39:0] tad_cmd_df_addr;
  input wire tad_dma_df_beat_valid;
  input wire [127:0] tad_dma_df_beat;
  input wire tad_dma_df_beat_last;
  input wire [1:0] tad_dma_df_resp;
  output wire tad_cmd_dma_abort;
  input wire tad_dma_idle;
  // events
  output wire tad_cmd_ev_busy;
  // job state, compared by the lockstep
  output wire [2:0] tad_cmd_job_state;

  `include "tad_desc.vh"

  localparam [7:0] EW_SHIFT_MAX = 8'd47;

  // Job control to engines
  wire [TAD_DESC_BITS-1:0] tad_cmd_desc;
  wire tad_cmd_chk_start;
  wire tad_cmd_job_start;
  wire tad_cmd_job_run;
  wire tad_cmd_work_done;

  // Checked job values
  wire tad_cmd_chk_done;
  wire [4:0] tad_cmd_chk_cause;
  wire tad_cmd_chk_copy;
  wire [1:0] tad_cmd_chk_mode;
  wire tad_cmd_chk_ares;
  wire tad_cmd_chk_bres;
  wire tad_cmd_chk_cres;
  wire [39:0] tad_cmd_chk_a_addr;
  wire [39:0] tad_cmd_chk_b_addr;
  wire [39:0] tad_cmd_chk_c_addr;
  wire [31:0] tad_cmd_chk_a_pix;
  wire [31:0] tad_cmd_chk_a_line;
  wire [31:0] tad_cmd_chk_c_pix;
  wire [31:0] tad_cmd_chk_c_line;
  wire [15:0] tad_cmd_chk_in_h;
  wire [15:0] tad_cmd_chk_in_w;
  wire [15:0] tad_cmd_chk_in_c;
  wire [15:0] tad_cmd_chk_out_h;
  wire [8:0] tad_cmd_chk_out_w;
  wire [15:0] tad_cmd_chk_out_c;
  wire [31:0] tad_cmd_chk_kernel;
  wire [3:0] tad_cmd_chk_sh = tad_cmd_chk_kernel[11:8];
  wire [3:0] tad_cmd_chk_kw = tad_cmd_chk_kernel[7:4];
  wire [3:0] tad_cmd_chk_pt = tad_cmd_chk_kernel[27:24];
  wire [8:0] tad_cmd_chk_tile_rows;
  wire [11:0] tad_cmd_chk_chunks;
  wire [15:0] tad_cmd_chk_passes;
  wire [15:0] tad_cmd_chk_run;
  wire [31:0] tad_cmd_chk_kb;
  wire [31:0] tad_cmd_chk_gs;
  wire [19:0] tad_cmd_chk_gbytes;
  wire [19:0] tad_cmd_chk_cb;
  wire [19:0] tad_cmd_chk_ab;
  wire [19:0] tad_cmd_chk_a_rowbytes;
  wire [19:0] tad_cmd_chk_c_rowbytes;
  wire tad_cmd_chk_a_lines_form;
  wire tad_cmd_chk_b_once;
  wire tad_cmd_chk_b_whole;
  wire [19:0] tad_cmd_chk_groups_bytes;
  wire [19:0] tad_cmd_chk_a_stg;
  wire [19:0] tad_cmd_chk_a_slot;
  wire [19:0] tad_cmd_chk_b_stg;
  wire [19:0] tad_cmd_chk_b_slot;
  wire [19:0] tad_cmd_chk_c_stg;
  wire [19:0] tad_cmd_chk_c_slot;
  wire [19:0] tad_cmd_chk_b_run_bytes;
  wire [19:0] tad_cmd_chk_b_param_off;
  wire [7:0] tad_cmd_chk_span;
  wire [12:0] tad_cmd_chk_vr_step;
  wire [47:0] tad_cmd_chk_va_init;
  wire [47:0] tad_cmd_chk_va_step;
  wire [39:0] tad_cmd_chk_coff_step;
  wire [19:0] tad_cmd_chk_copy_len;
  wire [15:0] tad_cmd_chk_copy_lines;
  wire [15:0] tad_cmd_chk_copy_planes;

  // Walker positions of LOAD and COMPUTE
  wire tad_cmd_load_walk_start;
  wire tad_cmd_load_walk_step;
  wire tad_cmd_load_pos_valid;
  wire tad_cmd_load_pos_finished;
  // Each engine reads only part of its walker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] tad_cmd_load_pos_oh0;
  wire [8:0] tad_cmd_load_pos_rows;
  wire [8:0] tad_cmd_load_pos_pixels;
  wire [15:0] tad_cmd_load_pos_band_row0;
  wire [39:0] tad_cmd_load_pos_coff;
  wire tad_cmd_load_pos_first_tile;
  wire tad_cmd_load_pos_last_tile;
  wire [TAD_CH_BITS:0] tad_cmd_load_pos_nvalid;
  wire [19:0] tad_cmd_load_pos_goff_c;
  wire [15:0] tad_cmd_load_pos_ch0;
  wire tad_cmd_load_pos_last_group;
  wire [3:0] tad_cmd_load_pos_kr0;
  wire [3:0] tad_cmd_load_pos_kc0;
  wire [11:0] tad_cmd_load_pos_chunk0;
  wire tad_cmd_load_pos_last_run;
  wire [15:0] tad_cmd_seq_pos_band_rows;
  wire [47:0] tad_cmd_seq_pos_band_off;
  wire tad_cmd_seq_pos_first_tile;
  wire tad_cmd_seq_pos_last_tile;
  wire tad_cmd_seq_pos_first_group;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] tad_cmd_load_pos_band_rows;
  wire [47:0] tad_cmd_load_pos_band_off;
  wire [31:0] tad_cmd_load_pos_goff_b;
  wire tad_cmd_load_pos_first_group;
  wire [15:0] tad_cmd_load_pos_pass0;
  wire [15:0] tad_cmd_load_pos_run_passes;
  wire tad_cmd_load_pos_first_run;

  wire tad_cmd_seq_walk_start;
  wire tad_cmd_seq_walk_step;
  wire tad_cmd_seq_pos_valid;
  wire tad_cmd_seq_pos_finished;
  wire [15:0] tad_cmd_seq_pos_oh0;
  wire [8:0] tad_cmd_seq_pos_rows;
  wire [8:0] tad_cmd_seq_pos_pixels;
  wire [15:0] tad_cmd_seq_pos_band_row0;
  wire [39:0] tad_cmd_seq_pos_coff;
  wire [TAD_CH_BITS:0] tad_cmd_seq_pos_nvalid;
  wire [31:0] tad_cmd_seq_pos_goff_b;
  wire [19:0] tad_cmd_seq_pos_goff_c;
  wire [15:0] tad_cmd_seq_pos_ch0;
  wire tad_cmd_seq_pos_last_group;
  wire [15:0] tad_cmd_seq_pos_pass0;
  wire [15:0] tad_cmd_seq_pos_run_passes;
  wire [3:0] tad_cmd_seq_pos_kr0;
  wire [3:0] tad_cmd_seq_pos_kc0;
  wire [11:0] tad_cmd_seq_pos_chunk0;
  wire tad_cmd_seq_pos_first_run;
  wire tad_cmd_seq_pos_last_run;

  // Slot semaphores
  wire [1:0] tad_cmd_sem_a_free;
  wire [1:0] tad_cmd_sem_a_full;
  wire [1:0] tad_cmd_sem_b_free;
  wire [1:0] tad_cmd_sem_b_full;
  wire [1:0] tad_cmd_sem_c_free;
  wire [1:0] tad_cmd_sem_c_full;
  wire tad_cmd_load_a_take;
  wire tad_cmd_load_b_take;
  wire tad_cmd_load_a_fill;
  wire tad_cmd_load_b_fill;
  wire tad_cmd_load_copy_done;
  wire tad_cmd_seq_a_take;
  wire tad_cmd_seq_b_take;
  wire tad_cmd_seq_c_take;
  wire tad_cmd_seq_done;
  wire tad_cmd_store_c_take;
  wire tad_cmd_store_c_free;
  wire tad_cmd_store_done;
  wire tad_cmd_store_copy_done;
  wire [31:0] tad_cmd_tile_kernel;
  wire tad_cmd_job_ew = (tad_cmd_chk_mode == TAD_MODE_EW);
  wire tad_cmd_a_release;
  wire tad_cmd_b_release;

  reg tad_cmd_copy_finished;
  reg [3:0] tad_cmd_cfg_afmt_q;
  reg tad_cmd_cfg_asigned_q;
  reg tad_cmd_cfg_bsigned_q;
  reg [3:0] tad_cmd_cfg_ofmt_q;
  reg tad_cmd_cfg_osigned_q;
  reg [1:0] tad_cmd_cfg_act_q;
  reg [7:0] tad_cmd_cfg_ozp_q;
  reg [7:0] tad_cmd_cfg_cmin_q;
  reg [7:0] tad_cmd_cfg_cmax_q;
  reg tad_cmd_cfg_fsat_q;
  reg [7:0] tad_cmd_cfg_padv_q;
  reg [1:0] tad_cmd_cfg_mode_q;
  reg [2:0] tad_cmd_cfg_ew_op_q;
  reg [15:0] tad_cmd_cfg_ew_sa_q;
  reg [15:0] tad_cmd_cfg_ew_sb_q;
  reg [7:0] tad_cmd_cfg_ew_za_q;
  reg [7:0] tad_cmd_cfg_ew_zb_q;
  reg [5:0] tad_cmd_cfg_ew_shift_q;
  reg [1:0] tad_cmd_cfg_ew_sa_res_q;
  reg [1:0] tad_cmd_cfg_ew_sb_res_q;
  reg [1:0] tad_cmd_cfg_ew_za_res_q;
  reg [1:0] tad_cmd_cfg_ew_zb_res_q;
  wire [1:0] tad_cmd_desc_ew_sa_res;
  wire [1:0] tad_cmd_desc_ew_sb_res;
  wire [1:0] tad_cmd_desc_ew_za_res;
  wire [1:0] tad_cmd_desc_ew_zb_res;

  // Element-wise shift, saturated at the largest one the lanes take
  wire [7:0] tad_cmd_desc_ew_shift = tad_cmd_desc[TAD_D_EWSH_LSB+:8];
  wire [5:0] tad_cmd_ew_shift_sat = (tad_cmd_desc_ew_shift > EW_SHIFT_MAX) ?
      EW_SHIFT_MAX[5:0] : tad_cmd_desc_ew_shift[5:0];
  wire [7:0] tad_cmd_desc_op = tad_cmd_desc[TAD_D_OPCODE_LSB+:8];
  wire [1:0] tad_cmd_desc_mode = (tad_cmd_desc_op == TAD_OP_DWCONV) ? TAD_MODE_DW :
      (tad_cmd_desc_op == TAD_OP_ELTWISE) ? TAD_MODE_EW : TAD_MODE_ARRAY;

  assign tad_cmd_flush = tad_cmd_aborting;

  // Slot counts back to idle during an abort drain, so an aborted job returns every slot
  wire tad_cmd_sem_clear = tad_cmd_job_start || tad_cmd_aborting;
  assign tad_cmd_dma_abort = tad_cmd_aborting;
  assign tad_cmd_ev_busy = tad_cmd_busy;
  // tad_opf idle means every slot release of the job has been given
  assign tad_cmd_work_done = tad_cmd_chk_copy ? tad_cmd_copy_finished :
      (tad_cmd_seq_done && tad_cmd_store_done && tad_opf_idle);

  // The last command of an element-wise tile frees the A and B bands with
  // one release
  assign tad_cmd_a_release = tad_opf_a_release && tad_cmd_job_run &&
      !(tad_cmd_job_ew && tad_cmd_chk_ares);
  assign tad_cmd_b_release = tad_cmd_job_run && (tad_cmd_job_ew ?
      (tad_opf_a_release && !tad_cmd_chk_bres) : tad_opf_b_release);

  assign tad_cmd_tile_kh = tad_cmd_tile_kernel[3:0];
  assign tad_cmd_tile_kw = tad_cmd_tile_kernel[7:4];
  assign tad_cmd_tile_sh = tad_cmd_tile_kernel[11:8];
  assign tad_cmd_tile_sw = tad_cmd_tile_kernel[15:12];
  assign tad_cmd_tile_dh = tad_cmd_tile_kernel[19:16];
  assign tad_cmd_tile_dw = tad_cmd_tile_kernel[23:20];
  assign tad_cmd_tile_pt = tad_cmd_tile_kernel[27:24];
  assign tad_cmd_tile_pl = tad_cmd_tile_kernel[31:28];

  assign tad_cmd_cfg_afmt = tad_cmd_cfg_afmt_q;
  assign tad_cmd_cfg_asigned = tad_cmd_cfg_asigned_q;
  assign tad_cmd_cfg_bsigned = tad_cmd_cfg_bsigned_q;
  assign tad_cmd_cfg_ofmt = tad_cmd_cfg_ofmt_q;
  assign tad_cmd_cfg_osigned = tad_cmd_cfg_osigned_q;
  assign tad_cmd_cfg_act = tad_cmd_cfg_act_q;
  assign tad_cmd_cfg_ozp = tad_cmd_cfg_ozp_q;
  assign tad_cmd_cfg_cmin = tad_cmd_cfg_cmin_q;
  assign tad_cmd_cfg_cmax = tad_cmd_cfg_cmax_q;
  assign tad_cmd_cfg_fsat = tad_cmd_cfg_fsat_q;
  assign tad_cmd_cfg_padv = tad_cmd_cfg_padv_q;
  assign tad_cmd_cfg_mode = tad_cmd_cfg_mode_q;
  assign tad_cmd_cfg_ew_op = tad_cmd_cfg_ew_op_q;
  assign tad_cmd_cfg_ew_sa = tad_cmd_cfg_ew_sa_q;
  assign tad_cmd_cfg_ew_sb = tad_cmd_cfg_ew_sb_q;
  assign tad_cmd_cfg_ew_za = tad_cmd_cfg_ew_za_q;
  assign tad_cmd_cfg_ew_zb = tad_cmd_cfg_ew_zb_q;
  assign tad_cmd_cfg_ew_shift = tad_cmd_cfg_ew_shift_q;
  assign tad_cmd_cfg_ew_sa_res = tad_cmd_cfg_ew_sa_res_q;
  assign tad_cmd_cfg_ew_sb_res = tad_cmd_cfg_ew_sb_res_q;
  assign tad_cmd_cfg_ew_za_res = tad_cmd_cfg_ew_za_res_q;
  assign tad_cmd_cfg_ew_zb_res = tad_cmd_cfg_ew_zb_res_q;

  // Job configuration, held until the next job starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_cmd_copy_finished <= 1'b0;
      tad_cmd_cfg_afmt_q <= TAD_FMT_INT8;
      tad_cmd_cfg_asigned_q <= 1'b0;
      tad_cmd_cfg_bsigned_q <= 1'b0;
      tad_cmd_cfg_ofmt_q <= TAD_FMT_INT8;
      tad_cmd_cfg_osigned_q <= 1'b0;
      tad_cmd_cfg_act_q <= TAD_ACT_NONE;
      tad_cmd_cfg_ozp_q <= 8'd0;
      tad_cmd_cfg_cmin_q <= 8'd0;
      tad_cmd_cfg_cmax_q <= 8'd0;
      tad_cmd_cfg_fsat_q <= 1'b0;
      tad_cmd_cfg_padv_q <= 8'd0;
      tad_cmd_cfg_mode_q <= TAD_MODE_ARRAY;
      tad_cmd_cfg_ew_op_q <= TAD_EW_ADD;
      tad_cmd_cfg_ew_sa_q <= 16'd0;
      tad_cmd_cfg_ew_sb_q <= 16'd0;
      tad_cmd_cfg_ew_za_q <= 8'd0;
      tad_cmd_cfg_ew_zb_q <= 8'd0;
      tad_cmd_cfg_ew_shift_q <= 6'd0;
      tad_cmd_cfg_ew_sa_res_q <= 2'd0;
      tad_cmd_cfg_ew_sb_res_q <= 2'd0;
      tad_cmd_cfg_ew_za_res_q <= 2'd0;
      tad_cmd_cfg_ew_zb_res_q <= 2'd0;
    end else if (tad_cmd_job_start) begin
      tad_cmd_copy_finished <= 1'b0;
      tad_cmd_cfg_afmt_q <= tad_cmd_desc[TAD_D_AFMT_LSB+:4];
      tad_cmd_cfg_asigned_q <= tad_cmd_desc[TAD_D_ASIGNED_BIT];
      tad_cmd_cfg_bsigned_q <= tad_cmd_desc[TAD_D_BSIGNED_BIT];
      tad_cmd_cfg_ofmt_q <= tad_cmd_desc[TAD_D_OFMT_LSB+:4];
      tad_cmd_cfg_osigned_q <= tad_cmd_desc[TAD_D_OSIGNED_BIT];
      tad_cmd_cfg_act_q <= tad_cmd_desc[TAD_D_ACT_LSB+:2];
      tad_cmd_cfg_ozp_q <= tad_cmd_desc[TAD_D_OZP_LSB+:8];
      tad_cmd_cfg_cmin_q <= tad_cmd_desc[TAD_D_CMIN_LSB+:8];
      tad_cmd_cfg_cmax_q <= tad_cmd_desc[TAD_D_CMAX_LSB+:8];
      tad_cmd_cfg_fsat_q <= tad_cmd_desc[TAD_D_FSAT_BIT];
      tad_cmd_cfg_padv_q <= tad_cmd_desc[TAD_D_PADV_LSB+:8];
      tad_cmd_cfg_mode_q <= tad_cmd_desc_mode;
      tad_cmd_cfg_ew_op_q <= tad_cmd_desc[TAD_D_EWOP_LSB+:3];
      tad_cmd_cfg_ew_sa_q <= tad_cmd_desc[TAD_D_EWSA_LSB+:16];
      tad_cmd_cfg_ew_sb_q <= tad_cmd_desc[TAD_D_EWSB_LSB+:16];
      tad_cmd_cfg_ew_za_q <= tad_cmd_desc[TAD_D_EWZA_LSB+:8];
      tad_cmd_cfg_ew_zb_q <= tad_cmd_desc[TAD_D_EWZB_LSB+:8];
      tad_cmd_cfg_ew_shift_q <= tad_cmd_ew_shift_sat;
      tad_cmd_cfg_ew_sa_res_q <= tad_cmd_desc_ew_sa_res;
      tad_cmd_cfg_ew_sb_res_q <= tad_cmd_desc_ew_sb_res;
      tad_cmd_cfg_ew_za_res_q <= tad_cmd_desc_ew_za_res;
      tad_cmd_cfg_ew_zb_res_q <= tad_cmd_desc_ew_zb_res;
    end else if (tad_cmd_load_copy_done || tad_cmd_store_copy_done) begin
      tad_cmd_copy_finished <= 1'b1;
    end
  end

  // Residues of the element-wise scales and zero points, taken with them
  // from the descriptor so the lanes can check the constants they use
  tad_res_gen u_ew_sa_res (
      .tad_res_word({16'd0, tad_cmd_desc[TAD_D_EWSA_LSB+:16]}),
      .tad_res_gen_res(tad_cmd_desc_ew_sa_res)
  );

  tad_res_gen u_ew_sb_res (
      .tad_res_word({16'd0, tad_cmd_desc[TAD_D_EWSB_LSB+:16]}),
      .tad_res_gen_res(tad_cmd_desc_ew_sb_res)
  );

  tad_res_gen u_ew_za_res (
      .tad_res_word({24'd0, tad_cmd_desc[TAD_D_EWZA_LSB+:8]}),
      .tad_res_gen_res(tad_cmd_desc_ew_za_res)
  );

  tad_res_gen u_ew_zb_res (
      .tad_res_word({24'd0, tad_cmd_desc[TAD_D_EWZB_LSB+:8]}),
      .tad_res_gen_res(tad_cmd_desc_ew_zb_res)
  );

  tad_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_spm_filled(tad_spm_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_dma_idle(tad_dma_idle),
      .tad_cmd_chk_done(tad_cmd_chk_done),
      .tad_cmd_chk_cause(tad_cmd_chk_cause),
      .tad_cmd_work_done(tad_cmd_work_done),
      .tad_cmd_desc(tad_cmd_desc),
      .tad_cmd_chk_start(tad_cmd_chk_start),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_job_done(tad_cmd_job_done),
      .tad_cmd_job_irq(tad_cmd_job_irq),
      .tad_cmd_job_error(tad_cmd_job_error),
      .tad_cmd_job_cause(tad_cmd_job_cause),
      .tad_cmd_job_index(tad_cmd_job_index),
      .tad_cmd_job_tag(tad_cmd_job_tag),
      .tad_cmd_job_addr(tad_cmd_job_addr),
      .tad_cmd_job_detail(tad_cmd_job_detail),
      .tad_cmd_job_state(tad_cmd_job_state)
  );

  tad_cmd_check u_check (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_chk_start(tad_cmd_chk_start),
      .tad_cmd_chk_abort(tad_cmd_aborting),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_desc(tad_cmd_desc),
      .tad_cmd_chk_done(tad_cmd_chk_done),
      .tad_cmd_chk_cause(tad_cmd_chk_cause),
      .tad_cmd_chk_copy(tad_cmd_chk_copy),
      .tad_cmd_chk_mode(tad_cmd_chk_mode),
      .tad_cmd_chk_ares(tad_cmd_chk_ares),
      .tad_cmd_chk_bres(tad_cmd_chk_bres),
      .tad_cmd_chk_cres(tad_cmd_chk_cres),
      .tad_cmd_chk_a_addr(tad_cmd_chk_a_addr),
      .tad_cmd_chk_b_addr(tad_cmd_chk_b_addr),
      .tad_cmd_chk_c_addr(tad_cmd_chk_c_addr),
      .tad_cmd_chk_a_pix(tad_cmd_chk_a_pix),
      .tad_cmd_chk_a_line(tad_cmd_chk_a_line),
      .tad_cmd_chk_c_pix(tad_cmd_chk_c_pix),
      .tad_cmd_chk_c_line(tad_cmd_chk_c_line),
      .tad_cmd_chk_in_h(tad_cmd_chk_in_h),
      .tad_cmd_chk_in_w(tad_cmd_chk_in_w),
      .tad_cmd_chk_in_c(tad_cmd_chk_in_c),
      .tad_cmd_chk_out_h(tad_cmd_chk_out_h),
      .tad_cmd_chk_out_w(tad_cmd_chk_out_w),
      .tad_cmd_chk_out_c(tad_cmd_chk_out_c),
      .tad_cmd_chk_kernel(tad_cmd_chk_kernel),
      .tad_cmd_chk_tile_rows(tad_cmd_chk_tile_rows),
      .tad_cmd_chk_chunks(tad_cmd_chk_chunks),
      .tad_cmd_chk_passes(tad_cmd_chk_passes),
      .tad_cmd_chk_run(tad_cmd_chk_run),
      .tad_cmd_chk_kb(tad_cmd_chk_kb),
      .tad_cmd_chk_gs(tad_cmd_chk_gs),
      .tad_cmd_chk_gbytes(tad_cmd_chk_gbytes),
      .tad_cmd_chk_cb(tad_cmd_chk_cb),
      .tad_cmd_chk_ab(tad_cmd_chk_ab),
      .tad_cmd_chk_a_rowbytes(tad_cmd_chk_a_rowbytes),
      .tad_cmd_chk_c_rowbytes(tad_cmd_chk_c_rowbytes),
      .tad_cmd_chk_a_lines_form(tad_cmd_chk_a_lines_form),
      .tad_cmd_chk_b_once(tad_cmd_chk_b_once),
      .tad_cmd_chk_b_whole(tad_cmd_chk_b_whole),
      .tad_cmd_chk_groups_bytes(tad_cmd_chk_groups_bytes),
      .tad_cmd_chk_a_stg(tad_cmd_chk_a_stg),
      .tad_cmd_chk_a_slot(tad_cmd_chk_a_slot),
      .tad_cmd_chk_b_stg(tad_cmd_chk_b_stg),
      .tad_cmd_chk_b_slot(tad_cmd_chk_b_slot),
      .tad_cmd_chk_c_stg(tad_cmd_chk_c_stg),
      .tad_cmd_chk_c_slot(tad_cmd_chk_c_slot),
      .tad_cmd_chk_b_run_bytes(tad_cmd_chk_b_run_bytes),
      .tad_cmd_chk_b_param_off(tad_cmd_chk_b_param_off),
      .tad_cmd_chk_span(tad_cmd_chk_span),
      .tad_cmd_chk_vr_step(tad_cmd_chk_vr_step),
      .tad_cmd_chk_va_init(tad_cmd_chk_va_init),
      .tad_cmd_chk_va_step(tad_cmd_chk_va_step),
      .tad_cmd_chk_coff_step(tad_cmd_chk_coff_step),
      .tad_cmd_chk_copy_len(tad_cmd_chk_copy_len),
      .tad_cmd_chk_copy_lines(tad_cmd_chk_copy_lines),
      .tad_cmd_chk_copy_planes(tad_cmd_chk_copy_planes),
      .tad_cmd_chk_hold_err(tad_cmd_hold_err)
  );

  tad_cmd_walk u_load_walk (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_walk_start(tad_cmd_load_walk_start),
      .tad_cmd_walk_step(tad_cmd_load_walk_step),
      .tad_cmd_chk_out_h(tad_cmd_chk_out_h),
      .tad_cmd_chk_out_w(tad_cmd_chk_out_w),
      .tad_cmd_chk_in_h(tad_cmd_chk_in_h),
      .tad_cmd_chk_tile_rows(tad_cmd_chk_tile_rows),
      .tad_cmd_chk_sh(tad_cmd_chk_sh),
      .tad_cmd_chk_kw(tad_cmd_chk_kw),
      .tad_cmd_chk_pt(tad_cmd_chk_pt),
      .tad_cmd_chk_span(tad_cmd_chk_span),
      .tad_cmd_chk_vr_step(tad_cmd_chk_vr_step),
      .tad_cmd_chk_va_init(tad_cmd_chk_va_init),
      .tad_cmd_chk_va_step(tad_cmd_chk_va_step),
      .tad_cmd_chk_coff_step(tad_cmd_chk_coff_step),
      .tad_cmd_chk_out_c(tad_cmd_chk_out_c),
      .tad_cmd_chk_gs(tad_cmd_chk_gs),
      .tad_cmd_chk_gbytes(tad_cmd_chk_gbytes),
      .tad_cmd_chk_passes(tad_cmd_chk_passes),
      .tad_cmd_chk_run(tad_cmd_chk_run),
      .tad_cmd_chk_chunks(tad_cmd_chk_chunks),
      .tad_cmd_walk_valid(tad_cmd_load_pos_valid),
      .tad_cmd_walk_finished(tad_cmd_load_pos_finished),
      .tad_cmd_walk_oh0(tad_cmd_load_pos_oh0),
      .tad_cmd_walk_rows(tad_cmd_load_pos_rows),
      .tad_cmd_walk_pixels(tad_cmd_load_pos_pixels),
      .tad_cmd_walk_band_row0(tad_cmd_load_pos_band_row0),
      .tad_cmd_walk_band_rows(tad_cmd_load_pos_band_rows),
      .tad_cmd_walk_band_off(tad_cmd_load_pos_band_off),
      .tad_cmd_walk_coff(tad_cmd_load_pos_coff),
      .tad_cmd_walk_first_tile(tad_cmd_load_pos_first_tile),
      .tad_cmd_walk_last_tile(tad_cmd_load_pos_last_tile),
      .tad_cmd_walk_nvalid(tad_cmd_load_pos_nvalid),
      .tad_cmd_walk_goff_b(tad_cmd_load_pos_goff_b),
      .tad_cmd_walk_goff_c(tad_cmd_load_pos_goff_c),
      .tad_cmd_walk_ch0(tad_cmd_load_pos_ch0),
      .tad_cmd_walk_first_group(tad_cmd_load_pos_first_group),
      .tad_cmd_walk_last_group(tad_cmd_load_pos_last_group),
      .tad_cmd_walk_pass0(tad_cmd_load_pos_pass0),
      .tad_cmd_walk_run_passes(tad_cmd_load_pos_run_passes),
      .tad_cmd_walk_kr0(tad_cmd_load_pos_kr0),
      .tad_cmd_walk_kc0(tad_cmd_load_pos_kc0),
      .tad_cmd_walk_chunk0(tad_cmd_load_pos_chunk0),
      .tad_cmd_walk_first_run(tad_cmd_load_pos_first_run),
      .tad_cmd_walk_last_run(tad_cmd_load_pos_last_run)
  );

  tad_cmd_walk u_seq_walk (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_walk_start(tad_cmd_seq_walk_start),
      .tad_cmd_walk_step(tad_cmd_seq_walk_step),
      .tad_cmd_chk_out_h(tad_cmd_chk_out_h),
      .tad_cmd_chk_out_w(tad_cmd_chk_out_w),
      .tad_cmd_chk_in_h(tad_cmd_chk_in_h),
      .tad_cmd_chk_tile_rows(tad_cmd_chk_tile_rows),
      .tad_cmd_chk_sh(tad_cmd_chk_sh),
      .tad_cmd_chk_kw(tad_cmd_chk_kw),
      .tad_cmd_chk_pt(tad_cmd_chk_pt),
      .tad_cmd_chk_span(tad_cmd_chk_span),
      .tad_cmd_chk_vr_step(tad_cmd_chk_vr_step),
      .tad_cmd_chk_va_init(tad_cmd_chk_va_init),
      .tad_cmd_chk_va_step(tad_cmd_chk_va_step),
      .tad_cmd_chk_coff_step(tad_cmd_chk_coff_step),
      .tad_cmd_chk_out_c(tad_cmd_chk_out_c),
      .tad_cmd_chk_gs(tad_cmd_chk_gs),
      .tad_cmd_chk_gbytes(tad_cmd_chk_gbytes),
      .tad_cmd_chk_passes(tad_cmd_chk_passes),
      .tad_cmd_chk_run(tad_cmd_chk_run),
      .tad_cmd_chk_chunks(tad_cmd_chk_chunks),
      .tad_cmd_walk_valid(tad_cmd_seq_pos_valid),
      .tad_cmd_walk_finished(tad_cmd_seq_pos_finished),
      .tad_cmd_walk_oh0(tad_cmd_seq_pos_oh0),
      .tad_cmd_walk_rows(tad_cmd_seq_pos_rows),
      .tad_cmd_walk_pixels(tad_cmd_seq_pos_pixels),
      .tad_cmd_walk_band_row0(tad_cmd_seq_pos_band_row0),
      .tad_cmd_walk_band_rows(tad_cmd_seq_pos_band_rows),
      .tad_cmd_walk_band_off(tad_cmd_seq_pos_band_off),
      .tad_cmd_walk_coff(tad_cmd_seq_pos_coff),
      .tad_cmd_walk_first_tile(tad_cmd_seq_pos_first_tile),
      .tad_cmd_walk_last_tile(tad_cmd_seq_pos_last_tile),
      .tad_cmd_walk_nvalid(tad_cmd_seq_pos_nvalid),
      .tad_cmd_walk_goff_b(tad_cmd_seq_pos_goff_b),
      .tad_cmd_walk_goff_c(tad_cmd_seq_pos_goff_c),
      .tad_cmd_walk_ch0(tad_cmd_seq_pos_ch0),
      .tad_cmd_walk_first_group(tad_cmd_seq_pos_first_group),
      .tad_cmd_walk_last_group(tad_cmd_seq_pos_last_group),
      .tad_cmd_walk_pass0(tad_cmd_seq_pos_pass0),
      .tad_cmd_walk_run_passes(tad_cmd_seq_pos_run_passes),
      .tad_cmd_walk_kr0(tad_cmd_seq_pos_kr0),
      .tad_cmd_walk_kc0(tad_cmd_seq_pos_kc0),
      .tad_cmd_walk_chunk0(tad_cmd_seq_pos_chunk0),
      .tad_cmd_walk_first_run(tad_cmd_seq_pos_first_run),
      .tad_cmd_walk_last_run(tad_cmd_seq_pos_last_run)
  );

  tad_cmd_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_chk_copy(tad_cmd_chk_copy),
      .tad_cmd_chk_mode(tad_cmd_chk_mode),
      .tad_cmd_chk_ares(tad_cmd_chk_ares),
      .tad_cmd_chk_bres(tad_cmd_chk_bres),
      .tad_cmd_chk_cres(tad_cmd_chk_cres),
      .tad_cmd_chk_a_addr(tad_cmd_chk_a_addr),
      .tad_cmd_chk_b_addr(tad_cmd_chk_b_addr),
      .tad_cmd_chk_c_addr(tad_cmd_chk_c_addr),
      .tad_cmd_chk_a_pix(tad_cmd_chk_a_pix),
      .tad_cmd_chk_a_line(tad_cmd_chk_a_line),
      .tad_cmd_chk_c_pix(tad_cmd_chk_c_pix),
      .tad_cmd_chk_c_line(tad_cmd_chk_c_line),
      .tad_cmd_chk_in_w(tad_cmd_chk_in_w),
      .tad_cmd_chk_ab(tad_cmd_chk_ab),
      .tad_cmd_chk_a_rowbytes(tad_cmd_chk_a_rowbytes),
      .tad_cmd_chk_a_lines_form(tad_cmd_chk_a_lines_form),
      .tad_cmd_chk_kb(tad_cmd_chk_kb),
      .tad_cmd_chk_b_once(tad_cmd_chk_b_once),
      .tad_cmd_chk_b_whole(tad_cmd_chk_b_whole),
      .tad_cmd_chk_groups_bytes(tad_cmd_chk_groups_bytes),
      .tad_cmd_chk_gs(tad_cmd_chk_gs),
      .tad_cmd_chk_b_run_bytes(tad_cmd_chk_b_run_bytes),
      .tad_cmd_chk_b_param_off(tad_cmd_chk_b_param_off),
      .tad_cmd_chk_a_stg(tad_cmd_chk_a_stg),
      .tad_cmd_chk_a_slot(tad_cmd_chk_a_slot),
      .tad_cmd_chk_b_stg(tad_cmd_chk_b_stg),
      .tad_cmd_chk_b_slot(tad_cmd_chk_b_slot),
      .tad_cmd_chk_copy_len(tad_cmd_chk_copy_len),
      .tad_cmd_chk_copy_lines(tad_cmd_chk_copy_lines),
      .tad_cmd_chk_copy_planes(tad_cmd_chk_copy_planes),
      .tad_cmd_walk_valid(tad_cmd_load_pos_valid),
      .tad_cmd_walk_finished(tad_cmd_load_pos_finished),
      .tad_cmd_walk_band_rows(tad_cmd_load_pos_band_rows),
      .tad_cmd_walk_band_off(tad_cmd_load_pos_band_off),
      .tad_cmd_walk_goff_b(tad_cmd_load_pos_goff_b),
      .tad_cmd_walk_first_group(tad_cmd_load_pos_first_group),
      .tad_cmd_walk_pass0(tad_cmd_load_pos_pass0),
      .tad_cmd_walk_run_passes(tad_cmd_load_pos_run_passes),
      .tad_cmd_walk_first_run(tad_cmd_load_pos_first_run),
      .tad_cmd_load_walk_start(tad_cmd_load_walk_start),
      .tad_cmd_load_walk_step(tad_cmd_load_walk_step),
      .tad_cmd_sem_a_free(tad_cmd_sem_a_free),
      .tad_cmd_sem_b_free(tad_cmd_sem_b_free),
      .tad_cmd_load_a_take(tad_cmd_load_a_take),
      .tad_cmd_load_b_take(tad_cmd_load_b_take),
      .tad_cmd_load_a_fill(tad_cmd_load_a_fill),
      .tad_cmd_load_b_fill(tad_cmd_load_b_fill),
      .tad_cmd_load_copy_done(tad_cmd_load_copy_done),
      .tad_cmd_rd_valid(tad_cmd_rd_valid),
      .tad_dma_rd_ready(tad_dma_rd_ready),
      .tad_cmd_rd_dram(tad_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_cmd_rd_spm),
      .tad_cmd_rd_len(tad_cmd_rd_len),
      .tad_cmd_rd_lines(tad_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_cmd_rd_spm_pstride),
      .tad_dma_rd_done(tad_dma_rd_done)
  );

  tad_cmd_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_chk_copy(tad_cmd_chk_copy),
      .tad_cmd_chk_mode(tad_cmd_chk_mode),
      .tad_cmd_chk_ares(tad_cmd_chk_ares),
      .tad_cmd_chk_bres(tad_cmd_chk_bres),
      .tad_cmd_chk_cres(tad_cmd_chk_cres),
      .tad_cmd_chk_a_addr(tad_cmd_chk_a_addr),
      .tad_cmd_chk_b_addr(tad_cmd_chk_b_addr),
      .tad_cmd_chk_c_addr(tad_cmd_chk_c_addr),
      .tad_cmd_chk_a_pix(tad_cmd_chk_a_pix),
      .tad_cmd_chk_a_line(tad_cmd_chk_a_line),
      .tad_cmd_chk_c_pix(tad_cmd_chk_c_pix),
      .tad_cmd_chk_c_line(tad_cmd_chk_c_line),
      .tad_cmd_chk_in_h(tad_cmd_chk_in_h),
      .tad_cmd_chk_in_w(tad_cmd_chk_in_w),
      .tad_cmd_chk_in_c(tad_cmd_chk_in_c),
      .tad_cmd_chk_out_w(tad_cmd_chk_out_w),
      .tad_cmd_chk_kernel(tad_cmd_chk_kernel),
      .tad_cmd_chk_chunks(tad_cmd_chk_chunks),
      .tad_cmd_chk_kb(tad_cmd_chk_kb),
      .tad_cmd_chk_cb(tad_cmd_chk_cb),
      .tad_cmd_chk_ab(tad_cmd_chk_ab),
      .tad_cmd_chk_a_rowbytes(tad_cmd_chk_a_rowbytes),
      .tad_cmd_chk_c_rowbytes(tad_cmd_chk_c_rowbytes),
      .tad_cmd_chk_b_once(tad_cmd_chk_b_once),
      .tad_cmd_chk_b_run_bytes(tad_cmd_chk_b_run_bytes),
      .tad_cmd_chk_b_param_off(tad_cmd_chk_b_param_off),
      .tad_cmd_chk_a_stg(tad_cmd_chk_a_stg),
      .tad_cmd_chk_a_slot(tad_cmd_chk_a_slot),
      .tad_cmd_chk_b_stg(tad_cmd_chk_b_stg),
      .tad_cmd_chk_b_slot(tad_cmd_chk_b_slot),
      .tad_cmd_chk_c_stg(tad_cmd_chk_c_stg),
      .tad_cmd_chk_c_slot(tad_cmd_chk_c_slot),
      .tad_cmd_walk_valid(tad_cmd_seq_pos_valid),
      .tad_cmd_walk_finished(tad_cmd_seq_pos_finished),
      .tad_cmd_walk_oh0(tad_cmd_seq_pos_oh0),
      .tad_cmd_walk_rows(tad_cmd_seq_pos_rows),
      .tad_cmd_walk_pixels(tad_cmd_seq_pos_pixels),
      .tad_cmd_walk_band_row0(tad_cmd_seq_pos_band_row0),
      .tad_cmd_walk_coff(tad_cmd_seq_pos_coff),
      .tad_cmd_walk_nvalid(tad_cmd_seq_pos_nvalid),
      .tad_cmd_walk_goff_b(tad_cmd_seq_pos_goff_b),
      .tad_cmd_walk_goff_c(tad_cmd_seq_pos_goff_c),
      .tad_cmd_walk_ch0(tad_cmd_seq_pos_ch0),
      .tad_cmd_walk_first_group(tad_cmd_seq_pos_first_group),
      .tad_cmd_walk_last_group(tad_cmd_seq_pos_last_group),
      .tad_cmd_walk_pass0(tad_cmd_seq_pos_pass0),
      .tad_cmd_walk_run_passes(tad_cmd_seq_pos_run_passes),
      .tad_cmd_walk_kr0(tad_cmd_seq_pos_kr0),
      .tad_cmd_walk_kc0(tad_cmd_seq_pos_kc0),
      .tad_cmd_walk_chunk0(tad_cmd_seq_pos_chunk0),
      .tad_cmd_walk_first_run(tad_cmd_seq_pos_first_run),
      .tad_cmd_walk_last_run(tad_cmd_seq_pos_last_run),
      .tad_cmd_seq_walk_start(tad_cmd_seq_walk_start),
      .tad_cmd_seq_walk_step(tad_cmd_seq_walk_step),
      .tad_cmd_sem_a_full(tad_cmd_sem_a_full),
      .tad_cmd_sem_b_full(tad_cmd_sem_b_full),
      .tad_cmd_sem_c_free(tad_cmd_sem_c_free),
      .tad_cmd_seq_a_take(tad_cmd_seq_a_take),
      .tad_cmd_seq_b_take(tad_cmd_seq_b_take),
      .tad_cmd_seq_c_take(tad_cmd_seq_c_take),
      .tad_cmd_seq_done(tad_cmd_seq_done),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_cmd_tile_valid(tad_cmd_tile_valid),
      .tad_opf_tile_ready(tad_opf_tile_ready),
      .tad_cmd_tile_a_base(tad_cmd_tile_a_base),
      .tad_cmd_tile_a_pix_stride(tad_cmd_tile_a_pix_stride),
      .tad_cmd_tile_a_line_stride(tad_cmd_tile_a_line_stride),
      .tad_cmd_tile_band_row0(tad_cmd_tile_band_row0),
      .tad_cmd_tile_in_h(tad_cmd_tile_in_h),
      .tad_cmd_tile_in_w(tad_cmd_tile_in_w),
      .tad_cmd_tile_in_c(tad_cmd_tile_in_c),
      .tad_cmd_tile_oh0(tad_cmd_tile_oh0),
      .tad_cmd_tile_rows(tad_cmd_tile_rows),
      .tad_cmd_tile_out_w(tad_cmd_tile_out_w),
      .tad_cmd_tile_pixels(tad_cmd_tile_pixels),
      .tad_cmd_tile_kernel(tad_cmd_tile_kernel),
      .tad_cmd_tile_chunks(tad_cmd_tile_chunks),
      .tad_cmd_tile_pass_count(tad_cmd_tile_pass_count),
      .tad_cmd_tile_kr0(tad_cmd_tile_kr0),
      .tad_cmd_tile_kc0(tad_cmd_tile_kc0),
      .tad_cmd_tile_chunk0(tad_cmd_tile_chunk0),
      .tad_cmd_tile_b_base(tad_cmd_tile_b_base),
      .tad_cmd_tile_b_ch_stride(tad_cmd_tile_b_ch_stride),
      .tad_cmd_tile_param_addr(tad_cmd_tile_param_addr),
      .tad_cmd_tile_load_params(tad_cmd_tile_load_params),
      .tad_cmd_tile_first_run(tad_cmd_tile_first_run),
      .tad_cmd_tile_last_run(tad_cmd_tile_last_run),
      .tad_cmd_tile_nvalid(tad_cmd_tile_nvalid),
      .tad_cmd_tile_c_base(tad_cmd_tile_c_base),
      .tad_cmd_tile_c_pix_stride(tad_cmd_tile_c_pix_stride),
      .tad_cmd_tile_c_line_stride(tad_cmd_tile_c_line_stride),
      .tad_cmd_tile_a_release(tad_cmd_tile_a_release),
      .tad_cmd_tile_b_release(tad_cmd_tile_b_release),
      .tad_cmd_tile_c_done(tad_cmd_tile_c_done),
      .tad_cmd_tile_lane_base(tad_cmd_tile_lane_base)
  );

  tad_cmd_store u_store (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_job_start(tad_cmd_job_start),
      .tad_cmd_job_run(tad_cmd_job_run),
      .tad_cmd_chk_copy(tad_cmd_chk_copy),
      .tad_cmd_chk_ares(tad_cmd_chk_ares),
      .tad_cmd_chk_cres(tad_cmd_chk_cres),
      .tad_cmd_chk_a_addr(tad_cmd_chk_a_addr),
      .tad_cmd_chk_c_addr(tad_cmd_chk_c_addr),
      .tad_cmd_chk_a_pix(tad_cmd_chk_a_pix),
      .tad_cmd_chk_a_line(tad_cmd_chk_a_line),
      .tad_cmd_chk_c_pix(tad_cmd_chk_c_pix),
      .tad_cmd_chk_c_line(tad_cmd_chk_c_line),
      .tad_cmd_chk_c_rowbytes(tad_cmd_chk_c_rowbytes),
      .tad_cmd_chk_out_h(tad_cmd_chk_out_h),
      .tad_cmd_chk_tile_rows(tad_cmd_chk_tile_rows),
      .tad_cmd_chk_coff_step(tad_cmd_chk_coff_step),
      .tad_cmd_chk_c_stg(tad_cmd_chk_c_stg),
      .tad_cmd_chk_c_slot(tad_cmd_chk_c_slot),
      .tad_cmd_chk_copy_len(tad_cmd_chk_copy_len),
      .tad_cmd_chk_copy_lines(tad_cmd_chk_copy_lines),
      .tad_cmd_chk_copy_planes(tad_cmd_chk_copy_planes),
      .tad_cmd_sem_c_full(tad_cmd_sem_c_full),
      .tad_cmd_store_c_take(tad_cmd_store_c_take),
      .tad_cmd_store_c_free(tad_cmd_store_c_free),
      .tad_cmd_store_done(tad_cmd_store_done),
      .tad_cmd_store_copy_done(tad_cmd_store_copy_done),
      .tad_cmd_wr_valid(tad_cmd_wr_valid),
      .tad_dma_wr_ready(tad_dma_wr_ready),
      .tad_cmd_wr_dram(tad_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_cmd_wr_spm),
      .tad_cmd_wr_len(tad_cmd_wr_len),
      .tad_cmd_wr_lines(tad_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_cmd_wr_spm_pstride),
      .tad_dma_wr_done(tad_dma_wr_done)
  );

  tad_cmd_sem u_sem_a (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_sem_clear(tad_cmd_sem_clear),
      .tad_cmd_sem_take_free(tad_cmd_load_a_take),
      .tad_cmd_sem_fill(tad_cmd_load_a_fill),
      .tad_cmd_sem_take_full(tad_cmd_seq_a_take),
      .tad_cmd_sem_release(tad_cmd_a_release),
      .tad_cmd_sem_free(tad_cmd_sem_a_free),
      .tad_cmd_sem_full(tad_cmd_sem_a_full)
  );

  tad_cmd_sem u_sem_b (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_sem_clear(tad_cmd_sem_clear),
      .tad_cmd_sem_take_free(tad_cmd_load_b_take),
      .tad_cmd_sem_fill(tad_cmd_load_b_fill),
      .tad_cmd_sem_take_full(tad_cmd_seq_b_take),
      .tad_cmd_sem_release(tad_cmd_b_release),
      .tad_cmd_sem_free(tad_cmd_sem_b_free),
      .tad_cmd_sem_full(tad_cmd_sem_b_full)
  );

  tad_cmd_sem u_sem_c (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_sem_clear(tad_cmd_sem_clear),
      .tad_cmd_sem_take_free(tad_cmd_seq_c_take),
      .tad_cmd_sem_fill(tad_ppu_c_done && tad_cmd_job_run && !tad_cmd_chk_cres),
      .tad_cmd_sem_take_full(tad_cmd_store_c_take),
      .tad_cmd_sem_release(tad_cmd_store_c_free),
      .tad_cmd_sem_free(tad_cmd_sem_c_free),
      .tad_cmd_sem_full(tad_cmd_sem_c_full)
  );

endmodule
