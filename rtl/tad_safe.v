// Safety unit. The delayed lockstep copies of the command processor, the DMA
// control, the A address generator, the issue control, the B loader and the
// PPU write-back and pixel counters run here beside the burst tracker of the
// memory master, and their mismatches join the ECC, residue and job check
// events in the alarm aggregation, which asks tad_cmd to abort.
module tad_safe (
    clk,
    rst_n,
    tad_spm_ce,
    tad_spm_ue,
    tad_spm_err_addr,
    tad_spm_err_syn,
    tad_acc_ce,
    tad_acc_ue,
    tad_acc_err_addr,
    tad_acc_err_syn,
    tad_spm_scrub_ue_count,
    tad_res_alm_residue,
    tad_res_alm_transport,
    tad_cmd_flag_err,
    tad_cmd_hold_err,
    tad_cmd_aborting,
    tad_cmd_abort_pending,
    tad_res_st_fail,
    tad_res_st_lock_step,
    alarm_ce,
    alarm_ue,
    tad_safe_alarm,
    tad_csr_alarm_clear,
    tad_safe_abort_req,
    tad_safe_abort_cause,
    tad_safe_fatal,
    tad_safe_log_valid,
    tad_safe_log_cause,
    tad_safe_log_addr,
    tad_safe_log_detail,
    tad_safe_ev_ecc_ce,
    tad_safe_ev_ecc_ue,
    tad_safe_ev_residue,
    tad_safe_ev_transport,
    tad_safe_ev_lockstep,
    tad_safe_lock_cmd_mismatch,
    tad_csr_enable,
    tad_csr_ring_base,
    tad_csr_ring_size,
    tad_csr_ring_tail,
    tad_csr_doorbell,
    tad_csr_abort,
    tad_csr_resume,
    tad_csr_skip,
    tad_res_st_filled,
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
    tad_cmd_ring_head,
    tad_cmd_cur_index,
    tad_cmd_busy,
    tad_cmd_idle,
    tad_cmd_halted,
    tad_cmd_fetch_owed,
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
    tad_safe_lock_dma_mismatch,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    tad_dma_axi_rready,
    tad_dma_data_wseq_ready,
    tad_dma_data_rd_done,
    tad_dma_data_wr_granted,
    tad_dma_data_r_empty,
    tad_dma_data_w_idle,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    tad_dma_axi_awvalid,
    tad_dma_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    tad_dma_axi_arvalid,
    tad_dma_idle,
    tad_dma_ctrl_r_keep,
    tad_dma_ctrl_r_spm,
    tad_dma_ctrl_r_done,
    tad_dma_ctrl_wseq_valid,
    tad_dma_ctrl_wseq_spm,
    tad_dma_ctrl_wseq_beats,
    tad_dma_ctrl_wq_push,
    tad_dma_ctrl_wq_beats,
    tad_dma_ctrl_stop,
    tad_safe_lock_agen_mismatch,
    tad_res_agen_afmt,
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
    tad_safe_lock_wb_mismatch,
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
    tad_ppu_wb_empty,
    tad_safe_lock_pix_mismatch,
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
    tad_safe_lock_issue_mismatch,
    tad_res_cfg_ofmt,
    tad_res_cfg_mode,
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
    tad_opf_tinfo_pixels,
    tad_opf_ev_issue,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_opf_issue_busy,
    tad_safe_lock_bload_mismatch,
    tad_res_cfg_afmt,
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
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_opf_bload_cmd_done,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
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
    tad_opf_bload_busy,
    tad_safe_dma_idle,
    tad_safe_axi_awready,
    tad_safe_axi_arready,
    tad_dma_axi_wdata,
    tad_dma_axi_wstrb,
    tad_dma_axi_wlast,
    tad_dma_axi_wvalid,
    tad_safe_axi_wready,
    tad_safe_w_own,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rready,
    tad_safe_drained
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"

  input wire clk;
  input wire rst_n;

  // Alarm sources, abort and error log
  input wire tad_spm_ce;
  input wire tad_spm_ue;
  input wire [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr;
  input wire [7:0] tad_spm_err_syn;
  input wire tad_acc_ce;
  input wire tad_acc_ue;
  input wire [15:0] tad_acc_err_addr;
  input wire [6:0] tad_acc_err_syn;
  input wire [2:0] tad_spm_scrub_ue_count;
  input wire tad_res_alm_residue;
  input wire tad_res_alm_transport;
  input wire tad_cmd_flag_err;
  input wire tad_cmd_hold_err;
  input wire tad_cmd_aborting;
  input wire tad_cmd_abort_pending;
  input wire tad_res_st_fail;
  input wire tad_res_st_lock_step;
  output wire alarm_ce;
  output wire alarm_ue;
  output wire [TAD_ALM_BITS-1:0] tad_safe_alarm;
  input wire [TAD_ALM_BITS-1:0] tad_csr_alarm_clear;
  output wire tad_safe_abort_req;
  output wire [4:0] tad_safe_abort_cause;
  output wire tad_safe_fatal;
  output wire tad_safe_log_valid;
  output wire [4:0] tad_safe_log_cause;
  output wire [39:0] tad_safe_log_addr;
  output wire [31:0] tad_safe_log_detail;
  output wire tad_safe_ev_ecc_ce;
  output wire tad_safe_ev_ecc_ue;
  output wire tad_safe_ev_residue;
  output wire tad_safe_ev_transport;
  output wire tad_safe_ev_lockstep;

  // Command processor and its DMA interface
  output wire tad_safe_lock_cmd_mismatch;
  input wire tad_csr_enable;
  input wire [39:0] tad_csr_ring_base;
  input wire [15:0] tad_csr_ring_size;
  input wire [15:0] tad_csr_ring_tail;
  input wire tad_csr_doorbell;
  input wire tad_csr_abort;
  input wire tad_csr_resume;
  input wire tad_csr_skip;
  input wire tad_res_st_filled;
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
  input wire [15:0] tad_cmd_ring_head;
  input wire [15:0] tad_cmd_cur_index;
  input wire tad_cmd_busy;
  input wire tad_cmd_idle;
  input wire tad_cmd_halted;
  input wire tad_cmd_fetch_owed;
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
  input wire [6:0] tad_res_st_lock_flip;

  // DMA control at the memory master
  output wire tad_safe_lock_dma_mismatch;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  input wire [3:0] m_axi_rid;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire tad_dma_axi_rready;
  input wire tad_dma_data_wseq_ready;
  input wire tad_dma_data_rd_done;
  input wire tad_dma_data_wr_granted;
  input wire tad_dma_data_r_empty;
  input wire tad_dma_data_w_idle;
  input wire [3:0] m_axi_awid;
  input wire [39:0] m_axi_awaddr;
  input wire [7:0] m_axi_awlen;
  input wire [2:0] m_axi_awsize;
  input wire [1:0] m_axi_awburst;
  input wire tad_dma_axi_awvalid;
  input wire tad_dma_axi_bready;
  input wire [3:0] m_axi_arid;
  input wire [39:0] m_axi_araddr;
  input wire [7:0] m_axi_arlen;
  input wire [2:0] m_axi_arsize;
  input wire [1:0] m_axi_arburst;
  input wire tad_dma_axi_arvalid;
  input wire tad_dma_idle;
  input wire tad_dma_ctrl_r_keep;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  input wire tad_dma_ctrl_r_done;
  input wire tad_dma_ctrl_wseq_valid;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  input wire [5:0] tad_dma_ctrl_wseq_beats;
  input wire tad_dma_ctrl_wq_push;
  input wire [5:0] tad_dma_ctrl_wq_beats;
  input wire tad_dma_ctrl_stop;

  // A address generator
  output wire tad_safe_lock_agen_mismatch;
  input wire [3:0] tad_res_agen_afmt;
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
  input wire tad_opf_agen_cmd_done;
  input wire tad_opf_agen_reserve;
  input wire tad_opf_spma_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  input wire tad_opf_agen_alloc;
  input wire tad_opf_agen_alloc_pad;
  input wire [6:0] tad_opf_agen_alloc_nibbles;
  input wire tad_opf_agen_alloc_release;
  input wire tad_opf_agen_busy;

  // PPU buffer write and write-back
  output wire tad_safe_lock_wb_mismatch;
  input wire tad_ppu_wr_valid_s7;
  input wire [TAD_CH_BITS-3:0] tad_ppu_wr_count_s7;
  input wire [3:0] tad_ppu_wr_mask_s7;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  input wire tad_ppu_wr_cdone_s7;
  input wire tad_spm_wb_gnt;
  input wire tad_ppu_wb_req;
  input wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  input wire [3:0] tad_ppu_wb_mask;
  input wire tad_ppu_credit;
  input wire tad_ppu_wb_empty;

  // PPU pixel addresses
  output wire tad_safe_lock_pix_mismatch;
  input wire tad_opf_tinfo_valid;
  input wire [19:0] tad_opf_tinfo_c_base;
  input wire [19:0] tad_opf_tinfo_c_pix_stride;
  input wire [19:0] tad_opf_tinfo_c_line_stride;
  input wire [8:0] tad_opf_tinfo_out_w;
  input wire [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  input wire tad_opf_tinfo_c_done;
  input wire tad_ppu_row_take;
  input wire tad_ppu_in_end;
  input wire tad_ppu_tinfo_ready;
  input wire [19:0] tad_ppu_cur_pix;
  input wire tad_ppu_head_c_done;
  input wire [TAD_CH_BITS:0] tad_ppu_head_nvalid;
  input wire tad_ppu_fill;
  input wire tad_ppu_tinfo_empty;

  // Issue control
  output wire tad_safe_lock_issue_mismatch;
  input wire [3:0] tad_res_cfg_ofmt;
  input wire [1:0] tad_res_cfg_mode;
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
  input wire [TAD_CH_BITS:0] tad_opf_issue_nvalid;
  input wire tad_opf_issue_c_done;
  input wire tad_opf_aret_ready;
  input wire [1:0] tad_opf_bload_b_loaded;
  input wire [1:0] tad_opf_bload_p_loaded;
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
  input wire [8:0] tad_opf_tinfo_pixels;
  input wire tad_opf_ev_issue;
  input wire tad_opf_ev_stall_a;
  input wire tad_opf_ev_stall_b;
  input wire tad_opf_ev_stall_param;
  input wire tad_opf_ev_stall_spacing;
  input wire tad_opf_ev_stall_credit;
  input wire tad_opf_issue_busy;

  // B loader
  output wire tad_safe_lock_bload_mismatch;
  input wire [3:0] tad_res_cfg_afmt;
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
  input wire tad_spm_b_gnt;
  input wire tad_spm_b_rvalid;
  input wire tad_opf_bload_cmd_done;
  input wire tad_opf_bload_psel_valid;
  input wire tad_opf_bload_psel;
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
  input wire tad_opf_bload_busy;

  // Memory master through the burst tracker
  output wire tad_safe_dma_idle;
  output wire tad_safe_axi_awready;
  output wire tad_safe_axi_arready;
  input wire [127:0] tad_dma_axi_wdata;
  input wire [15:0] tad_dma_axi_wstrb;
  input wire tad_dma_axi_wlast;
  input wire tad_dma_axi_wvalid;
  output wire tad_safe_axi_wready;
  output wire tad_safe_w_own;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire m_axi_bready;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire m_axi_rready;
  output wire tad_safe_drained;

  wire tad_safe_burst_mismatch;

  // Scrub report of this cycle
  wire tad_spm_scrub_ue;

  assign tad_spm_scrub_ue = |tad_spm_scrub_ue_count;

  // DMA abort, held through the fatal state as in tad_dma
  wire tad_safe_dma_abort;

  assign tad_safe_dma_abort = tad_cmd_dma_abort || tad_safe_fatal;

  tad_safe_alarm u_alarm (
      .clk(clk),
      .rst_n(rst_n),
      .tad_spm_ce(tad_spm_ce),
      .tad_spm_ue(tad_spm_ue),
      .tad_spm_err_addr(tad_spm_err_addr),
      .tad_spm_err_syn(tad_spm_err_syn),
      .tad_acc_ce(tad_acc_ce),
      .tad_acc_ue(tad_acc_ue),
      .tad_acc_err_addr(tad_acc_err_addr),
      .tad_acc_err_syn(tad_acc_err_syn),
      .tad_spm_scrub_ue(tad_spm_scrub_ue),
      .tad_res_alm_residue(tad_res_alm_residue),
      .tad_res_alm_transport(tad_res_alm_transport),
      .tad_safe_lock_cmd_mismatch(tad_safe_lock_cmd_mismatch),
      .tad_safe_lock_dma_mismatch(tad_safe_lock_dma_mismatch),
      .tad_safe_lock_agen_mismatch(tad_safe_lock_agen_mismatch),
      .tad_safe_lock_wb_mismatch(tad_safe_lock_wb_mismatch),
      .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
      .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
      .tad_safe_lock_pix_mismatch(tad_safe_lock_pix_mismatch),
      .tad_safe_burst_mismatch(tad_safe_burst_mismatch),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_hold_err(tad_cmd_hold_err),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_res_st_fail(tad_res_st_fail),
      .tad_res_st_lock_step(tad_res_st_lock_step),
      .alarm_ce(alarm_ce),
      .alarm_ue(alarm_ue),
      .tad_safe_alarm(tad_safe_alarm),
      .tad_csr_alarm_clear(tad_csr_alarm_clear),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_safe_log_valid(tad_safe_log_valid),
      .tad_safe_log_cause(tad_safe_log_cause),
      .tad_safe_log_addr(tad_safe_log_addr),
      .tad_safe_log_detail(tad_safe_log_detail),
      .tad_safe_ev_ecc_ce(tad_safe_ev_ecc_ce),
      .tad_safe_ev_ecc_ue(tad_safe_ev_ecc_ue),
      .tad_safe_ev_residue(tad_safe_ev_residue),
      .tad_safe_ev_transport(tad_safe_ev_transport),
      .tad_safe_ev_lockstep(tad_safe_ev_lockstep)
  );

  // Delayed lockstep copies
  tad_safe_lock_cmd u_lock_cmd (
      .clk(clk),
      .rst_n(rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_doorbell(tad_csr_doorbell),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_spm_filled(tad_res_st_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_opf_tile_ready(tad_opf_tile_ready),
      .tad_opf_a_release(tad_opf_a_release),
      .tad_opf_b_release(tad_opf_b_release),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_dma_rd_ready(tad_dma_rd_ready),
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_dma_wr_ready(tad_dma_wr_ready),
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_dma_idle(tad_safe_dma_idle),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_cmd_job_done(tad_cmd_job_done),
      .tad_cmd_job_irq(tad_cmd_job_irq),
      .tad_cmd_job_error(tad_cmd_job_error),
      .tad_cmd_job_cause(tad_cmd_job_cause),
      .tad_cmd_job_index(tad_cmd_job_index),
      .tad_cmd_job_tag(tad_cmd_job_tag),
      .tad_cmd_job_addr(tad_cmd_job_addr),
      .tad_cmd_job_detail(tad_cmd_job_detail),
      .tad_cmd_cfg_afmt(tad_cmd_cfg_afmt),
      .tad_cmd_cfg_asigned(tad_cmd_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_cmd_cfg_bsigned),
      .tad_cmd_cfg_ofmt(tad_cmd_cfg_ofmt),
      .tad_cmd_cfg_osigned(tad_cmd_cfg_osigned),
      .tad_cmd_cfg_act(tad_cmd_cfg_act),
      .tad_cmd_cfg_ozp(tad_cmd_cfg_ozp),
      .tad_cmd_cfg_cmin(tad_cmd_cfg_cmin),
      .tad_cmd_cfg_cmax(tad_cmd_cfg_cmax),
      .tad_cmd_cfg_fsat(tad_cmd_cfg_fsat),
      .tad_cmd_cfg_padv(tad_cmd_cfg_padv),
      .tad_cmd_cfg_mode(tad_cmd_cfg_mode),
      .tad_cmd_cfg_ew_op(tad_cmd_cfg_ew_op),
      .tad_cmd_cfg_ew_sa(tad_cmd_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb(tad_cmd_cfg_ew_sb),
      .tad_cmd_cfg_ew_za(tad_cmd_cfg_ew_za),
      .tad_cmd_cfg_ew_zb(tad_cmd_cfg_ew_zb),
      .tad_cmd_cfg_ew_shift(tad_cmd_cfg_ew_shift),
      .tad_cmd_cfg_ew_sa_res(tad_cmd_cfg_ew_sa_res),
      .tad_cmd_cfg_ew_sb_res(tad_cmd_cfg_ew_sb_res),
      .tad_cmd_cfg_ew_za_res(tad_cmd_cfg_ew_za_res),
      .tad_cmd_cfg_ew_zb_res(tad_cmd_cfg_ew_zb_res),
      .tad_cmd_tile_lane_base(tad_cmd_tile_lane_base),
      .tad_cmd_tile_valid(tad_cmd_tile_valid),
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
      .tad_cmd_tile_kh(tad_cmd_tile_kh),
      .tad_cmd_tile_kw(tad_cmd_tile_kw),
      .tad_cmd_tile_sh(tad_cmd_tile_sh),
      .tad_cmd_tile_sw(tad_cmd_tile_sw),
      .tad_cmd_tile_dh(tad_cmd_tile_dh),
      .tad_cmd_tile_dw(tad_cmd_tile_dw),
      .tad_cmd_tile_pt(tad_cmd_tile_pt),
      .tad_cmd_tile_pl(tad_cmd_tile_pl),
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
      .tad_cmd_flush(tad_cmd_flush),
      .tad_cmd_rd_valid(tad_cmd_rd_valid),
      .tad_cmd_rd_dram(tad_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_cmd_rd_spm),
      .tad_cmd_rd_len(tad_cmd_rd_len),
      .tad_cmd_rd_lines(tad_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_cmd_rd_spm_pstride),
      .tad_cmd_wr_valid(tad_cmd_wr_valid),
      .tad_cmd_wr_dram(tad_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_cmd_wr_spm),
      .tad_cmd_wr_len(tad_cmd_wr_len),
      .tad_cmd_wr_lines(tad_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_cmd_wr_spm_pstride),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_cmd_dma_abort(tad_cmd_dma_abort),
      .tad_cmd_ev_busy(tad_cmd_ev_busy),
      .tad_cmd_job_state(tad_cmd_job_state),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[0]),
      .tad_safe_lock_cmd_mismatch(tad_safe_lock_cmd_mismatch)
  );

  tad_safe_lock_dma u_lock_dma (
      .clk(clk),
      .rst_n(rst_n),
      .m_axi_awready(tad_safe_axi_awready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_arready(tad_safe_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(tad_dma_axi_rready),
      .tad_cmd_rd_valid(tad_cmd_rd_valid),
      .tad_cmd_rd_dram(tad_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_cmd_rd_spm),
      .tad_cmd_rd_len(tad_cmd_rd_len),
      .tad_cmd_rd_lines(tad_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_cmd_rd_spm_pstride),
      .tad_cmd_wr_valid(tad_cmd_wr_valid),
      .tad_cmd_wr_dram(tad_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_cmd_wr_spm),
      .tad_cmd_wr_len(tad_cmd_wr_len),
      .tad_cmd_wr_lines(tad_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_cmd_wr_spm_pstride),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_cmd_dma_abort(tad_safe_dma_abort),
      .tad_dma_data_wseq_ready(tad_dma_data_wseq_ready),
      .tad_dma_data_rd_done(tad_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_dma_data_wr_granted),
      .tad_dma_data_r_empty(tad_dma_data_r_empty),
      .tad_dma_data_w_idle(tad_dma_data_w_idle),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(tad_dma_axi_awvalid),
      .m_axi_bready(tad_dma_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(tad_dma_axi_arvalid),
      .tad_dma_rd_ready(tad_dma_rd_ready),
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
      .tad_dma_wr_ready(tad_dma_wr_ready),
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_dma_idle(tad_dma_idle),
      .tad_dma_ctrl_r_keep(tad_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm(tad_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done(tad_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm(tad_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push(tad_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats(tad_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop(tad_dma_ctrl_stop),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[1]),
      .tad_safe_lock_dma_mismatch(tad_safe_lock_dma_mismatch)
  );

  tad_safe_lock_agen u_lock_agen (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_cmd_cfg_afmt(tad_res_agen_afmt),
      .tad_opf_agen_cmd_avail(tad_opf_agen_cmd_avail),
      .tad_opf_agen_a_base(tad_opf_agen_a_base),
      .tad_opf_agen_pix_stride(tad_opf_agen_pix_stride),
      .tad_opf_agen_line_stride(tad_opf_agen_line_stride),
      .tad_opf_agen_band_row0(tad_opf_agen_band_row0),
      .tad_opf_agen_in_h(tad_opf_agen_in_h),
      .tad_opf_agen_in_w(tad_opf_agen_in_w),
      .tad_opf_agen_in_c(tad_opf_agen_in_c),
      .tad_opf_agen_oh0(tad_opf_agen_oh0),
      .tad_opf_agen_out_w(tad_opf_agen_out_w),
      .tad_opf_agen_pixels(tad_opf_agen_pixels),
      .tad_opf_agen_kw(tad_opf_agen_kw),
      .tad_opf_agen_sh(tad_opf_agen_sh),
      .tad_opf_agen_sw(tad_opf_agen_sw),
      .tad_opf_agen_dh(tad_opf_agen_dh),
      .tad_opf_agen_dw(tad_opf_agen_dw),
      .tad_opf_agen_pt(tad_opf_agen_pt),
      .tad_opf_agen_pl(tad_opf_agen_pl),
      .tad_opf_agen_chunks(tad_opf_agen_chunks),
      .tad_opf_agen_pass_count(tad_opf_agen_pass_count),
      .tad_opf_agen_kc0(tad_opf_agen_kc0),
      .tad_opf_agen_kr0(tad_opf_agen_kr0),
      .tad_opf_agen_chunk0(tad_opf_agen_chunk0),
      .tad_opf_agen_release(tad_opf_agen_release),
      .tad_opf_aret_space(tad_opf_aret_space),
      .tad_spm_a_gnt(tad_spm_a_gnt),
      .tad_opf_agen_cmd_done(tad_opf_agen_cmd_done),
      .tad_opf_agen_reserve(tad_opf_agen_reserve),
      .tad_opf_spma_req(tad_opf_spma_req),
      .tad_opf_spma_addr(tad_opf_spma_addr),
      .tad_opf_agen_alloc(tad_opf_agen_alloc),
      .tad_opf_agen_alloc_pad(tad_opf_agen_alloc_pad),
      .tad_opf_agen_alloc_nibbles(tad_opf_agen_alloc_nibbles),
      .tad_opf_agen_alloc_release(tad_opf_agen_alloc_release),
      .tad_opf_agen_busy(tad_opf_agen_busy),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[2]),
      .tad_safe_lock_agen_mismatch(tad_safe_lock_agen_mismatch)
  );

  tad_safe_lock_wb u_lock_wb (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_ppu_wr_valid_s7(tad_ppu_wr_valid_s7),
      .tad_ppu_wr_count_s7(tad_ppu_wr_count_s7),
      .tad_ppu_wr_mask_s7(tad_ppu_wr_mask_s7),
      .tad_ppu_wr_addr_s7(tad_ppu_wr_addr_s7),
      .tad_ppu_wr_cdone_s7(tad_ppu_wr_cdone_s7),
      .tad_spm_wb_gnt(tad_spm_wb_gnt),
      .tad_ppu_wb_req(tad_ppu_wb_req),
      .tad_ppu_wb_addr(tad_ppu_wb_addr),
      .tad_ppu_wb_mask(tad_ppu_wb_mask),
      .tad_ppu_credit(tad_ppu_credit),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_ppu_wb_empty(tad_ppu_wb_empty),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[3]),
      .tad_safe_lock_wb_mismatch(tad_safe_lock_wb_mismatch)
  );

  tad_safe_lock_pix u_lock_pix (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_opf_tinfo_valid(tad_opf_tinfo_valid),
      .tad_opf_tinfo_c_base(tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_opf_tinfo_out_w),
      .tad_opf_tinfo_nvalid(tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_opf_tinfo_c_done),
      .tad_ppu_row_take(tad_ppu_row_take),
      .tad_ppu_in_end(tad_ppu_in_end),
      .tad_ppu_tinfo_ready(tad_ppu_tinfo_ready),
      .tad_ppu_cur_pix(tad_ppu_cur_pix),
      .tad_ppu_head_c_done(tad_ppu_head_c_done),
      .tad_ppu_head_nvalid(tad_ppu_head_nvalid),
      .tad_ppu_fill(tad_ppu_fill),
      .tad_ppu_tinfo_empty(tad_ppu_tinfo_empty),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[6]),
      .tad_safe_lock_pix_mismatch(tad_safe_lock_pix_mismatch)
  );

  tad_safe_lock_issue u_lock_issue (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_cmd_cfg_ofmt(tad_res_cfg_ofmt),
      .tad_cmd_cfg_mode(tad_res_cfg_mode),
      .tad_opf_issue_head_avail(tad_opf_issue_head_avail),
      .tad_opf_issue_pixels(tad_opf_issue_pixels),
      .tad_opf_issue_pass_count(tad_opf_issue_pass_count),
      .tad_opf_issue_first_run(tad_opf_issue_first_run),
      .tad_opf_issue_last_run(tad_opf_issue_last_run),
      .tad_opf_issue_head_psel(tad_opf_issue_head_psel),
      .tad_opf_issue_c_base(tad_opf_issue_c_base),
      .tad_opf_issue_c_pix_stride(tad_opf_issue_c_pix_stride),
      .tad_opf_issue_c_line_stride(tad_opf_issue_c_line_stride),
      .tad_opf_issue_out_w(tad_opf_issue_out_w),
      .tad_opf_issue_nvalid(tad_opf_issue_nvalid),
      .tad_opf_issue_c_done(tad_opf_issue_c_done),
      .tad_opf_aret_ready(tad_opf_aret_ready),
      .tad_opf_bload_b_loaded(tad_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded(tad_opf_bload_p_loaded),
      .tad_ppu_credit(tad_ppu_credit),
      .tad_ppu_tinfo_ready(tad_ppu_tinfo_ready),
      .tad_opf_issue_fire(tad_opf_issue_fire),
      .tad_opf_issue_lane(tad_opf_issue_lane),
      .tad_opf_issue_bsel(tad_opf_issue_bsel),
      .tad_opf_issue_psel(tad_opf_issue_psel),
      .tad_opf_issue_pass_end(tad_opf_issue_pass_end),
      .tad_opf_issue_cmd_end(tad_opf_issue_cmd_end),
      .tad_opf_row_valid(tad_opf_row_valid),
      .tad_opf_row_lane(tad_opf_row_lane),
      .tad_opf_row_first(tad_opf_row_first),
      .tad_opf_row_last(tad_opf_row_last),
      .tad_opf_row_idx(tad_opf_row_idx),
      .tad_opf_row_psel(tad_opf_row_psel),
      .tad_opf_row_end(tad_opf_row_end),
      .tad_opf_tinfo_valid(tad_opf_tinfo_valid),
      .tad_opf_tinfo_c_base(tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_opf_tinfo_out_w),
      .tad_opf_tinfo_pixels(tad_opf_tinfo_pixels),
      .tad_opf_tinfo_nvalid(tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_opf_tinfo_c_done),
      .tad_opf_ev_issue(tad_opf_ev_issue),
      .tad_opf_ev_stall_a(tad_opf_ev_stall_a),
      .tad_opf_ev_stall_b(tad_opf_ev_stall_b),
      .tad_opf_ev_stall_param(tad_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing(tad_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit(tad_opf_ev_stall_credit),
      .tad_opf_issue_busy(tad_opf_issue_busy),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[4]),
      .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch)
  );

  tad_safe_lock_bload u_lock_bload (
      .clk(clk),
      .rst_n(rst_n),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_cmd_cfg_afmt(tad_res_cfg_afmt),
      .tad_cmd_cfg_mode(tad_res_cfg_mode),
      .tad_opf_bload_cmd_avail(tad_opf_bload_cmd_avail),
      .tad_opf_bload_b_base(tad_opf_bload_b_base),
      .tad_opf_bload_ch_stride(tad_opf_bload_ch_stride),
      .tad_opf_bload_param_addr(tad_opf_bload_param_addr),
      .tad_opf_bload_load_params(tad_opf_bload_load_params),
      .tad_opf_bload_pass_count(tad_opf_bload_pass_count),
      .tad_opf_bload_chunks(tad_opf_bload_chunks),
      .tad_opf_bload_chunk0(tad_opf_bload_chunk0),
      .tad_opf_bload_in_c(tad_opf_bload_in_c),
      .tad_opf_bload_release(tad_opf_bload_release),
      .tad_opf_issue_fire(tad_opf_issue_fire),
      .tad_opf_issue_bsel(tad_opf_issue_bsel),
      .tad_opf_issue_psel(tad_opf_issue_psel),
      .tad_opf_issue_pass_end(tad_opf_issue_pass_end),
      .tad_opf_issue_cmd_end(tad_opf_issue_cmd_end),
      .tad_spm_b_gnt(tad_spm_b_gnt),
      .tad_spm_b_rvalid(tad_spm_b_rvalid),
      .tad_opf_bload_cmd_done(tad_opf_bload_cmd_done),
      .tad_opf_bload_psel_valid(tad_opf_bload_psel_valid),
      .tad_opf_bload_psel(tad_opf_bload_psel),
      .tad_opf_bload_b_loaded(tad_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded(tad_opf_bload_p_loaded),
      .tad_opf_spmb_req(tad_opf_spmb_req),
      .tad_opf_spmb_addr(tad_opf_spmb_addr),
      .tad_opf_bload_wr_valid(tad_opf_bload_wr_valid),
      .tad_opf_bload_wr_half(tad_opf_bload_wr_half),
      .tad_opf_bload_wr_chan(tad_opf_bload_wr_chan),
      .tad_opf_param_valid(tad_opf_param_valid),
      .tad_opf_param_half(tad_opf_param_half),
      .tad_opf_param_index(tad_opf_param_index),
      .tad_opf_lane_w_valid(tad_opf_lane_w_valid),
      .tad_opf_lane_w_half(tad_opf_lane_w_half),
      .tad_opf_lane_w_ch(tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte(tad_opf_lane_w_byte),
      .tad_opf_b_release(tad_opf_b_release),
      .tad_opf_bload_busy(tad_opf_bload_busy),
      .tad_res_st_lock_flip(tad_res_st_lock_flip[5]),
      .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch)
  );

  // Fatal-state burst tracker
  tad_safe_burst u_burst (
      .clk(clk),
      .rst_n(rst_n),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_dma_axi_awvalid(tad_dma_axi_awvalid),
      .tad_safe_axi_awready(tad_safe_axi_awready),
      .tad_dma_axi_wdata(tad_dma_axi_wdata),
      .tad_dma_axi_wstrb(tad_dma_axi_wstrb),
      .tad_dma_axi_wlast(tad_dma_axi_wlast),
      .tad_dma_axi_wvalid(tad_dma_axi_wvalid),
      .tad_safe_axi_wready(tad_safe_axi_wready),
      .tad_safe_w_own(tad_safe_w_own),
      .tad_dma_axi_bready(tad_dma_axi_bready),
      .tad_dma_axi_arvalid(tad_dma_axi_arvalid),
      .tad_safe_axi_arready(tad_safe_axi_arready),
      .tad_dma_axi_rready(tad_dma_axi_rready),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .tad_dma_idle(tad_dma_idle),
      .tad_safe_dma_idle(tad_safe_dma_idle),
      .tad_safe_burst_mismatch(tad_safe_burst_mismatch),
      .tad_safe_drained(tad_safe_drained)
  );

endmodule
