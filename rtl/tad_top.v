// Tadcaster-NPU matrix engine. One clock, one reset; every unit hangs off the
// synchronized reset, and the nets between units carry the driving unit's name.
module tad_top (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awqos,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arqos,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    irq,
    alarm_ce,
    alarm_ue
);

  `include "tad_defs.vh"
  `include "tad_csr.vh"
  `include "tad_selftest.vh"

  input wire clk;
  input wire rst_n;

  // CSR slave
  input wire [11:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [11:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // memory master
  output wire [3:0] m_axi_awid;
  output wire [39:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire [3:0] m_axi_awqos;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [127:0] m_axi_wdata;
  output wire [15:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [3:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [3:0] m_axi_arid;
  output wire [39:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire [3:0] m_axi_arqos;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [3:0] m_axi_rid;
  input wire [127:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // interrupt and alarms
  output wire irq;
  output wire alarm_ce;
  output wire alarm_ue;

  // Reset release synchronizer
  wire tad_top_rst_n;

  tad_sync_rst u_sync_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_top_rst_n)
  );

  // Fixed AXI attributes: normal non-cacheable bufferable, unprivileged
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // tad_csr
  wire tad_csr_enable;
  wire [39:0] tad_csr_ring_base;
  wire [15:0] tad_csr_ring_size;
  wire [15:0] tad_csr_ring_tail;
  wire tad_csr_doorbell;
  wire tad_csr_abort;
  wire tad_csr_resume;
  wire tad_csr_skip;
  wire tad_csr_selftest;
  wire tad_csr_inj_arm;
  wire tad_csr_inj_target;
  wire tad_csr_inj_double;
  wire [6:0] tad_csr_inj_bit0;
  wire [6:0] tad_csr_inj_bit1;
  wire [31:0] tad_csr_inj_addr;
  wire tad_csr_inj_new;
  wire tad_csr_scrub_en;
  wire [TAD_SCRUB_INTERVAL_BITS-1:0] tad_csr_scrub_interval;
  wire [TAD_ALM_BITS-1:0] tad_csr_alarm_clear;

  // tad_cmd
  wire [15:0] tad_cmd_ring_head;
  wire [15:0] tad_cmd_cur_index;
  wire tad_cmd_busy;
  wire tad_cmd_idle;
  wire tad_cmd_halted;
  wire tad_cmd_aborting;
  wire tad_cmd_fetch_owed;
  wire tad_cmd_abort_pending;
  wire tad_cmd_flag_err;
  wire tad_cmd_hold_err;
  wire tad_cmd_job_done;
  wire tad_cmd_job_irq;
  wire tad_cmd_job_error;
  wire [4:0] tad_cmd_job_cause;
  wire [15:0] tad_cmd_job_index;
  wire [15:0] tad_cmd_job_tag;
  wire [39:0] tad_cmd_job_addr;
  wire [31:0] tad_cmd_job_detail;
  wire [3:0] tad_cmd_cfg_afmt;
  wire tad_cmd_cfg_asigned;
  wire tad_cmd_cfg_bsigned;
  wire [3:0] tad_cmd_cfg_ofmt;
  wire tad_cmd_cfg_osigned;
  wire [1:0] tad_cmd_cfg_act;
  wire [7:0] tad_cmd_cfg_ozp;
  wire [7:0] tad_cmd_cfg_cmin;
  wire [7:0] tad_cmd_cfg_cmax;
  wire tad_cmd_cfg_fsat;
  wire [7:0] tad_cmd_cfg_padv;
  wire [1:0] tad_cmd_cfg_mode;
  wire [2:0] tad_cmd_cfg_ew_op;
  wire [15:0] tad_cmd_cfg_ew_sa;
  wire [15:0] tad_cmd_cfg_ew_sb;
  wire [7:0] tad_cmd_cfg_ew_za;
  wire [7:0] tad_cmd_cfg_ew_zb;
  wire [5:0] tad_cmd_cfg_ew_shift;
  wire [1:0] tad_cmd_cfg_ew_sa_res;
  wire [1:0] tad_cmd_cfg_ew_sb_res;
  wire [1:0] tad_cmd_cfg_ew_za_res;
  wire [1:0] tad_cmd_cfg_ew_zb_res;
  wire [4:0] tad_cmd_tile_lane_base;
  wire tad_opf_row_lane;
  wire tad_opf_lane_valid;
  wire tad_opf_lane_first;
  wire tad_opf_lane_last;
  wire [7:0] tad_opf_lane_idx;
  wire tad_opf_lane_psel;
  wire tad_opf_lane_end;
  wire tad_opf_lane_wsel;
  wire [4:0] tad_opf_lane_base;
  wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  wire [TAD_ROW_WORDS*2-1:0] tad_opf_lane_row_res;
  wire [1:0] tad_opf_lane_check;
  wire tad_opf_lane_w_valid;
  wire tad_opf_lane_w_half;
  wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  wire [1:0] tad_opf_lane_w_byte;
  wire [31:0] tad_opf_lane_w_word;
  wire [1:0] tad_opf_lane_w_res;
  wire [1:0] tad_opf_lane_w_check;
  wire tad_ppu_lane_wr_valid;
  wire [7:0] tad_ppu_lane_wr_idx;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_lane_wr_data;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_lane_wr_res;
  wire tad_cmd_tile_valid;
  wire [19:0] tad_cmd_tile_a_base;
  wire [19:0] tad_cmd_tile_a_pix_stride;
  wire [19:0] tad_cmd_tile_a_line_stride;
  wire [15:0] tad_cmd_tile_band_row0;
  wire [15:0] tad_cmd_tile_in_h;
  wire [15:0] tad_cmd_tile_in_w;
  wire [15:0] tad_cmd_tile_in_c;
  wire [15:0] tad_cmd_tile_oh0;
  wire [8:0] tad_cmd_tile_rows;
  wire [8:0] tad_cmd_tile_out_w;
  wire [8:0] tad_cmd_tile_pixels;
  wire [3:0] tad_cmd_tile_kh;
  wire [3:0] tad_cmd_tile_kw;
  wire [3:0] tad_cmd_tile_sh;
  wire [3:0] tad_cmd_tile_sw;
  wire [3:0] tad_cmd_tile_dh;
  wire [3:0] tad_cmd_tile_dw;
  wire [3:0] tad_cmd_tile_pt;
  wire [3:0] tad_cmd_tile_pl;
  wire [11:0] tad_cmd_tile_chunks;
  wire [15:0] tad_cmd_tile_pass_count;
  wire [3:0] tad_cmd_tile_kr0;
  wire [3:0] tad_cmd_tile_kc0;
  wire [11:0] tad_cmd_tile_chunk0;
  wire [19:0] tad_cmd_tile_b_base;
  wire [19:0] tad_cmd_tile_b_ch_stride;
  wire [19:0] tad_cmd_tile_param_addr;
  wire tad_cmd_tile_load_params;
  wire tad_cmd_tile_first_run;
  wire tad_cmd_tile_last_run;
  wire [TAD_CH_BITS:0] tad_cmd_tile_nvalid;
  wire [19:0] tad_cmd_tile_c_base;
  wire [19:0] tad_cmd_tile_c_pix_stride;
  wire [19:0] tad_cmd_tile_c_line_stride;
  wire tad_cmd_tile_a_release;
  wire tad_cmd_tile_b_release;
  wire tad_cmd_tile_c_done;
  wire tad_cmd_flush;
  wire tad_cmd_rd_valid;
  wire [39:0] tad_cmd_rd_dram;
  wire [19:0] tad_cmd_rd_spm;
  wire [19:0] tad_cmd_rd_len;
  wire [15:0] tad_cmd_rd_lines;
  wire [15:0] tad_cmd_rd_planes;
  wire [31:0] tad_cmd_rd_dram_lstride;
  wire [31:0] tad_cmd_rd_dram_pstride;
  wire [19:0] tad_cmd_rd_spm_lstride;
  wire [19:0] tad_cmd_rd_spm_pstride;
  wire tad_cmd_wr_valid;
  wire [39:0] tad_cmd_wr_dram;
  wire [19:0] tad_cmd_wr_spm;
  wire [19:0] tad_cmd_wr_len;
  wire [15:0] tad_cmd_wr_lines;
  wire [15:0] tad_cmd_wr_planes;
  wire [31:0] tad_cmd_wr_dram_lstride;
  wire [31:0] tad_cmd_wr_dram_pstride;
  wire [19:0] tad_cmd_wr_spm_lstride;
  wire [19:0] tad_cmd_wr_spm_pstride;
  wire tad_cmd_df_valid;
  wire [39:0] tad_cmd_df_addr;
  wire tad_cmd_dma_abort;
  wire tad_cmd_ev_busy;

  // tad_dma
  wire tad_dma_rd_ready;
  wire tad_dma_rd_done;
  wire [1:0] tad_dma_rd_resp;
  wire [39:0] tad_dma_rd_err_addr;
  wire tad_dma_wr_ready;
  wire tad_dma_wr_done;
  wire [1:0] tad_dma_wr_resp;
  wire [39:0] tad_dma_wr_err_addr;
  wire tad_dma_df_ready;
  wire tad_dma_df_beat_valid;
  wire [127:0] tad_dma_df_beat;
  wire tad_dma_df_beat_last;
  wire [1:0] tad_dma_df_resp;
  wire tad_dma_idle;
  wire tad_dma_spm_req;
  wire tad_dma_spm_we;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_spm_addr;
  wire [127:0] tad_dma_spm_wdata;
  wire [7:0] tad_dma_spm_wres;
  wire tad_dma_ev_rd_beat;
  wire tad_dma_ev_wr_beat;
  wire tad_dma_alm_transport;

  // tad_spm
  wire tad_spm_dma_gnt;
  wire tad_spm_dma_rvalid;
  wire [127:0] tad_spm_dma_rdata;
  wire [7:0] tad_spm_dma_rres;
  wire tad_spm_dma_rerr;
  wire tad_spm_a_gnt;
  wire tad_spm_a_rvalid;
  wire [255:0] tad_spm_a_rdata;
  wire [15:0] tad_spm_a_rres;
  wire tad_spm_a_rerr;
  wire tad_spm_b_gnt;
  wire tad_spm_b_rvalid;
  wire [255:0] tad_spm_b_rdata;
  wire [15:0] tad_spm_b_rres;
  wire tad_spm_b_rerr;
  wire tad_spm_wb_gnt;
  wire tad_spm_inj_done;
  wire tad_spm_ce;
  wire tad_spm_ue;
  wire [TAD_SPM_WORD_AW-1:0] tad_spm_err_addr;
  wire [7:0] tad_spm_err_syn;
  wire tad_spm_alm_transport;
  wire tad_spm_filled;
  wire [TAD_SPM_ROW_AW-1:0] tad_spm_scrub_row;
  wire tad_spm_scrub_read;
  wire tad_spm_scrub_sweep;
  wire [2:0] tad_spm_scrub_ce_count;
  wire [2:0] tad_spm_scrub_ue_count;
  wire [TAD_SPM_WORD_AW-1:0] tad_spm_scrub_ue_addr;
  wire tad_spm_scrub_full;

  // tad_opf
  wire tad_opf_tile_ready;
  wire tad_opf_a_release;
  wire tad_opf_b_release;
  wire tad_opf_idle;
  wire tad_opf_spma_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  wire tad_opf_spmb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  wire [TAD_ROW_BITS-1:0] tad_opf_a_word;
  wire [TAD_STAGES*2-1:0] tad_opf_a_res;
  wire [TAD_CHANNELS*TAD_ROW_BITS-1:0] tad_opf_b_word;
  wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_b_res;
  wire tad_opf_row_valid;
  wire tad_opf_row_first;
  wire tad_opf_row_last;
  wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  wire tad_opf_row_psel;
  wire tad_opf_row_end;
  wire tad_opf_param_valid;
  wire tad_opf_param_half;
  wire [2:0] tad_opf_param_index;
  wire [255:0] tad_opf_param_data;
  wire [15:0] tad_opf_param_res;
  wire tad_opf_tinfo_valid;
  wire [19:0] tad_opf_tinfo_c_base;
  wire [19:0] tad_opf_tinfo_c_pix_stride;
  wire [19:0] tad_opf_tinfo_c_line_stride;
  wire [8:0] tad_opf_tinfo_out_w;
  wire [8:0] tad_opf_tinfo_pixels;
  wire [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  wire tad_opf_tinfo_c_done;
  wire tad_opf_ev_issue;
  wire tad_opf_ev_active;
  wire tad_opf_ev_stall_a;
  wire tad_opf_ev_stall_b;
  wire tad_opf_ev_stall_param;
  wire tad_opf_ev_stall_spacing;
  wire tad_opf_ev_stall_credit;
  wire tad_opf_alm_transport;

  // tad_array
  wire tad_array_valid;
  wire [TAD_CHANNELS*32-1:0] tad_array_sum;
  wire [TAD_CHANNELS*2-1:0] tad_array_sum_res;
  wire tad_array_alm_residue;
  wire tad_array_alm_transport;

  // tad_acc
  wire [TAD_CHANNELS*32-1:0] tad_acc_seed;
  wire [TAD_CHANNELS*2-1:0] tad_acc_seed_res;
  wire [TAD_CHANNELS-1:0] tad_acc_seed_ue;
  wire [TAD_STAGES-1:0] tad_acc_stage_due;
  wire tad_acc_ppu_valid;
  wire [TAD_CHANNELS*32-1:0] tad_acc_ppu_data;
  wire [TAD_CHANNELS*2-1:0] tad_acc_ppu_res;
  wire tad_acc_ppu_psel;
  wire tad_acc_ppu_end;
  wire tad_acc_inj_done;
  wire tad_acc_ce;
  wire tad_acc_ue;
  wire [15:0] tad_acc_err_addr;
  wire [6:0] tad_acc_err_syn;
  wire tad_acc_alm_residue;
  wire tad_acc_alm_transport;

  // tad_ppu
  wire [TAD_CHANNELS*32-1:0] tad_ppu_bias0;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_bias0_res;
  wire [TAD_CHANNELS*32-1:0] tad_ppu_bias1;
  wire [TAD_CHANNELS*2-1:0] tad_ppu_bias1_res;
  wire tad_ppu_tinfo_ready;
  wire tad_ppu_credit;
  wire tad_ppu_wb_req;
  wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wb_addr;
  wire [255:0] tad_ppu_wb_data;
  wire [15:0] tad_ppu_wb_res;
  wire [3:0] tad_ppu_wb_mask;
  wire tad_ppu_c_done;
  wire tad_ppu_idle;
  wire tad_ppu_alm_residue;
  wire tad_ppu_alm_transport;
  wire tad_ppu_alm_lane_transport;

  // tad_safe
  wire [TAD_ALM_BITS-1:0] tad_safe_alarm;
  wire tad_safe_abort_req;
  wire [4:0] tad_safe_abort_cause;
  wire tad_safe_fatal;
  wire tad_safe_log_valid;
  wire [4:0] tad_safe_log_cause;
  wire [39:0] tad_safe_log_addr;
  wire [31:0] tad_safe_log_detail;
  wire tad_safe_ev_ecc_ce;
  wire tad_safe_ev_ecc_ue;
  wire tad_safe_ev_residue;
  wire tad_safe_ev_transport;
  wire tad_safe_ev_lockstep;

  // DMA at m_axi, through the burst tracker
  wire tad_dma_axi_awvalid;
  wire [127:0] tad_dma_axi_wdata;
  wire [15:0] tad_dma_axi_wstrb;
  wire tad_dma_axi_wlast;
  wire tad_dma_axi_wvalid;
  wire tad_dma_axi_bready;
  wire tad_dma_axi_arvalid;
  wire tad_dma_axi_rready;
  wire tad_safe_axi_awready;
  wire tad_safe_axi_wready;
  wire tad_safe_w_own;
  wire tad_safe_axi_arready;

  // DMA control and data path, seen by the lockstep copy
  wire tad_dma_ctrl_r_keep;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  wire tad_dma_ctrl_r_done;
  wire tad_dma_ctrl_wseq_valid;
  wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  wire [5:0] tad_dma_ctrl_wseq_beats;
  wire tad_dma_ctrl_wq_push;
  wire [5:0] tad_dma_ctrl_wq_beats;
  wire tad_dma_ctrl_stop;
  wire tad_dma_data_wseq_ready;
  wire tad_dma_data_rd_done;
  wire tad_dma_data_wr_granted;
  wire tad_dma_data_r_empty;
  wire tad_dma_data_w_idle;

  // A address generator of tad_opf, seen by its lockstep copy
  wire tad_opf_agen_cmd_avail;
  wire [19:0] tad_opf_agen_a_base;
  wire [19:0] tad_opf_agen_pix_stride;
  wire [19:0] tad_opf_agen_line_stride;
  wire [15:0] tad_opf_agen_band_row0;
  wire [15:0] tad_opf_agen_in_h;
  wire [15:0] tad_opf_agen_in_w;
  wire [15:0] tad_opf_agen_in_c;
  wire [15:0] tad_opf_agen_oh0;
  wire [8:0] tad_opf_agen_out_w;
  wire [8:0] tad_opf_agen_pixels;
  wire [3:0] tad_opf_agen_kw;
  wire [3:0] tad_opf_agen_sh;
  wire [3:0] tad_opf_agen_sw;
  wire [3:0] tad_opf_agen_dh;
  wire [3:0] tad_opf_agen_dw;
  wire [3:0] tad_opf_agen_pt;
  wire [3:0] tad_opf_agen_pl;
  wire [11:0] tad_opf_agen_chunks;
  wire [15:0] tad_opf_agen_pass_count;
  wire [3:0] tad_opf_agen_kc0;
  wire [3:0] tad_opf_agen_kr0;
  wire [11:0] tad_opf_agen_chunk0;
  wire tad_opf_agen_release;
  wire tad_opf_agen_cmd_done;
  wire tad_opf_agen_reserve;
  wire tad_opf_agen_alloc;
  wire tad_opf_agen_alloc_pad;
  wire [6:0] tad_opf_agen_alloc_nibbles;
  wire tad_opf_agen_alloc_release;
  wire tad_opf_agen_busy;
  wire tad_opf_aret_space;
  wire tad_safe_lock_agen_mismatch;

  // Issue control and B loader of tad_opf, seen by their lockstep copies
  wire tad_opf_issue_head_avail;
  wire [8:0] tad_opf_issue_pixels;
  wire [15:0] tad_opf_issue_pass_count;
  wire tad_opf_issue_first_run;
  wire tad_opf_issue_last_run;
  wire tad_opf_issue_head_psel;
  wire [19:0] tad_opf_issue_c_base;
  wire [19:0] tad_opf_issue_c_pix_stride;
  wire [19:0] tad_opf_issue_c_line_stride;
  wire [8:0] tad_opf_issue_out_w;
  wire [TAD_CH_BITS:0] tad_opf_issue_nvalid;
  wire tad_opf_issue_c_done;
  wire tad_opf_aret_ready;
  wire [1:0] tad_opf_bload_b_loaded;
  wire [1:0] tad_opf_bload_p_loaded;
  wire tad_opf_issue_fire;
  wire tad_opf_issue_lane;
  wire tad_opf_issue_bsel;
  wire tad_opf_issue_psel;
  wire tad_opf_issue_pass_end;
  wire tad_opf_issue_cmd_end;
  wire tad_opf_issue_busy;
  wire tad_safe_lock_issue_mismatch;
  wire tad_opf_bload_cmd_avail;
  wire [19:0] tad_opf_bload_b_base;
  wire [19:0] tad_opf_bload_ch_stride;
  wire [19:0] tad_opf_bload_param_addr;
  wire tad_opf_bload_load_params;
  wire [15:0] tad_opf_bload_pass_count;
  wire [11:0] tad_opf_bload_chunks;
  wire [11:0] tad_opf_bload_chunk0;
  wire [15:0] tad_opf_bload_in_c;
  wire tad_opf_bload_release;
  wire tad_opf_bload_cmd_done;
  wire tad_opf_bload_psel_valid;
  wire tad_opf_bload_psel;
  wire tad_opf_bload_wr_valid;
  wire tad_opf_bload_wr_half;
  wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  wire tad_opf_bload_busy;
  wire tad_safe_lock_bload_mismatch;

  // Buffer write and write-back of tad_ppu, seen by its lockstep copy
  wire tad_ppu_wr_valid_s7;
  wire [TAD_CH_BITS-3:0] tad_ppu_wr_count_s7;
  wire [3:0] tad_ppu_wr_mask_s7;
  wire [TAD_SPM_ROW_AW-1:0] tad_ppu_wr_addr_s7;
  wire tad_ppu_wr_cdone_s7;
  wire tad_ppu_wb_empty;
  wire tad_safe_lock_wb_mismatch;
  wire tad_ppu_row_take;
  wire tad_ppu_in_end;
  wire [19:0] tad_ppu_cur_pix;
  wire tad_ppu_head_c_done;
  wire [TAD_CH_BITS:0] tad_ppu_head_nvalid;
  wire tad_ppu_fill;
  wire tad_ppu_tinfo_empty;
  wire tad_safe_lock_pix_mismatch;

  // Lockstep copies and burst tracker
  wire [2:0] tad_cmd_job_state;
  wire tad_safe_lock_cmd_mismatch;
  wire tad_safe_lock_dma_mismatch;
  wire tad_safe_drained;
  wire tad_safe_dma_idle;

  // Comparator self-test flips: bit 0 for the tad_cmd comparator, bit 1 for
  // tad_dma_ctrl, bit 2 for the A address generator, bit 3 for the PPU
  // write-back, bit 4 for the issue control, bit 5 for the B loader, bit 6
  // for the PPU pixel address counters
  wire [6:0] tad_res_st_lock_flip;
  wire tad_res_st_lock_step;

  // tad_res
  wire tad_res_alm_residue;
  wire tad_res_alm_transport;
  wire tad_res_st_filled;
  wire tad_res_st_busy;
  wire tad_res_st_invert;
  wire tad_res_st_inv_fp;
  wire tad_res_st_done;
  wire tad_res_st_pass;
  wire [TAD_ST_BITS-1:0] tad_res_st_fired;
  wire tad_res_st_fail;
  wire tad_res_st_irq;
  wire tad_array_st_column;
  wire tad_acc_st_all;
  wire tad_ppu_st_all;
  wire [TAD_ST_ELEM_CHECKS-1:0] tad_ppu_st_elem;
  wire tad_res_st_dma_go;
  wire tad_res_st_dma_step;
  wire tad_spm_st_dma_all;
  wire tad_dma_st_w_all;

  // Job configuration and tile command, the self-test's while it runs
  wire [3:0] tad_res_cfg_afmt;
  wire [7:0] tad_res_cfg_padv;
  wire tad_res_tile_valid;
  wire [19:0] tad_res_tile_a_base;
  wire [19:0] tad_res_tile_a_pix_stride;
  wire [19:0] tad_res_tile_a_line_stride;
  wire [15:0] tad_res_tile_band_row0;
  wire [15:0] tad_res_tile_in_h;
  wire [15:0] tad_res_tile_in_w;
  wire [15:0] tad_res_tile_in_c;
  wire [15:0] tad_res_tile_oh0;
  wire [8:0] tad_res_tile_rows;
  wire [8:0] tad_res_tile_out_w;
  wire [8:0] tad_res_tile_pixels;
  wire [3:0] tad_res_tile_kh;
  wire [3:0] tad_res_tile_kw;
  wire [3:0] tad_res_tile_sh;
  wire [3:0] tad_res_tile_sw;
  wire [3:0] tad_res_tile_dh;
  wire [3:0] tad_res_tile_dw;
  wire [3:0] tad_res_tile_pt;
  wire [3:0] tad_res_tile_pl;
  wire [11:0] tad_res_tile_chunks;
  wire [15:0] tad_res_tile_pass_count;
  wire [3:0] tad_res_tile_kr0;
  wire [3:0] tad_res_tile_kc0;
  wire [11:0] tad_res_tile_chunk0;
  wire [19:0] tad_res_tile_b_base;
  wire [19:0] tad_res_tile_b_ch_stride;
  wire [19:0] tad_res_tile_param_addr;
  wire tad_res_tile_load_params;
  wire tad_res_tile_first_run;
  wire tad_res_tile_last_run;
  wire [TAD_CH_BITS:0] tad_res_tile_nvalid;
  wire [19:0] tad_res_tile_c_base;
  wire [19:0] tad_res_tile_c_pix_stride;
  wire [19:0] tad_res_tile_c_line_stride;
  wire tad_res_tile_a_release;
  wire tad_res_tile_b_release;
  wire tad_res_tile_c_done;
  wire [3:0] tad_res_cfg_ofmt;
  wire [1:0] tad_res_cfg_mode;
  wire [4:0] tad_res_tile_lane_base;
  wire tad_res_cfg_asigned;
  wire tad_res_cfg_bsigned;
  wire tad_res_cfg_osigned;
  wire [1:0] tad_res_cfg_act;
  wire [7:0] tad_res_cfg_ozp;
  wire [7:0] tad_res_cfg_cmin;
  wire [7:0] tad_res_cfg_cmax;
  wire [2:0] tad_res_cfg_ew_op;
  wire [15:0] tad_res_cfg_ew_sa;
  wire [15:0] tad_res_cfg_ew_sb;
  wire [7:0] tad_res_cfg_ew_za;
  wire [7:0] tad_res_cfg_ew_zb;
  wire [5:0] tad_res_cfg_ew_shift;
  wire [3:0] tad_res_agen_afmt;


  tad_csr u_csr (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_doorbell(tad_csr_doorbell),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_csr_selftest(tad_csr_selftest),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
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
      .tad_spm_filled(tad_spm_filled),
      .tad_csr_inj_arm(tad_csr_inj_arm),
      .tad_csr_inj_target(tad_csr_inj_target),
      .tad_csr_inj_double(tad_csr_inj_double),
      .tad_csr_inj_bit0(tad_csr_inj_bit0),
      .tad_csr_inj_bit1(tad_csr_inj_bit1),
      .tad_csr_inj_addr(tad_csr_inj_addr),
      .tad_spm_inj_done(tad_spm_inj_done),
      .tad_acc_inj_done(tad_acc_inj_done),
      .tad_csr_inj_new(tad_csr_inj_new),
      .tad_csr_scrub_en(tad_csr_scrub_en),
      .tad_csr_scrub_interval(tad_csr_scrub_interval),
      .tad_spm_scrub_row(tad_spm_scrub_row),
      .tad_spm_scrub_read(tad_spm_scrub_read),
      .tad_spm_scrub_sweep(tad_spm_scrub_sweep),
      .tad_spm_scrub_ce_count(tad_spm_scrub_ce_count),
      .tad_spm_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_spm_scrub_ue_addr(tad_spm_scrub_ue_addr),
      .tad_spm_scrub_full(tad_spm_scrub_full),
      .tad_safe_alarm(tad_safe_alarm),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_safe_drained(tad_safe_drained),
      .tad_csr_alarm_clear(tad_csr_alarm_clear),
      .tad_safe_log_valid(tad_safe_log_valid),
      .tad_safe_log_cause(tad_safe_log_cause),
      .tad_safe_log_addr(tad_safe_log_addr),
      .tad_safe_log_detail(tad_safe_log_detail),
      .tad_cmd_ev_busy(tad_cmd_ev_busy),
      .tad_opf_ev_issue(tad_opf_ev_issue),
      .tad_opf_ev_active(tad_opf_ev_active),
      .tad_opf_ev_stall_a(tad_opf_ev_stall_a),
      .tad_opf_ev_stall_b(tad_opf_ev_stall_b),
      .tad_opf_ev_stall_param(tad_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing(tad_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit(tad_opf_ev_stall_credit),
      .tad_dma_ev_rd_beat(tad_dma_ev_rd_beat),
      .tad_dma_ev_wr_beat(tad_dma_ev_wr_beat),
      .tad_safe_ev_ecc_ce(tad_safe_ev_ecc_ce),
      .tad_safe_ev_ecc_ue(tad_safe_ev_ecc_ue),
      .tad_safe_ev_residue(tad_safe_ev_residue),
      .tad_safe_ev_transport(tad_safe_ev_transport),
      .tad_safe_ev_lockstep(tad_safe_ev_lockstep),
      .tad_res_st_busy(tad_res_st_busy),
      .tad_res_st_done(tad_res_st_done),
      .tad_res_st_pass(tad_res_st_pass),
      .tad_res_st_fired(tad_res_st_fired),
      .tad_res_st_irq(tad_res_st_irq)
  );

  tad_cmd u_cmd (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_doorbell(tad_csr_doorbell),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_aborting(tad_cmd_aborting),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
      .tad_cmd_abort_pending(tad_cmd_abort_pending),
      .tad_cmd_flag_err(tad_cmd_flag_err),
      .tad_cmd_hold_err(tad_cmd_hold_err),
      .tad_cmd_job_done(tad_cmd_job_done),
      .tad_cmd_job_irq(tad_cmd_job_irq),
      .tad_cmd_job_error(tad_cmd_job_error),
      .tad_cmd_job_cause(tad_cmd_job_cause),
      .tad_cmd_job_index(tad_cmd_job_index),
      .tad_cmd_job_tag(tad_cmd_job_tag),
      .tad_cmd_job_addr(tad_cmd_job_addr),
      .tad_cmd_job_detail(tad_cmd_job_detail),
      .tad_spm_filled(tad_res_st_filled),
      .tad_safe_abort_req(tad_safe_abort_req),
      .tad_safe_abort_cause(tad_safe_abort_cause),
      .tad_safe_fatal(tad_safe_fatal),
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
      .tad_opf_a_release(tad_opf_a_release),
      .tad_opf_b_release(tad_opf_b_release),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_opf_idle(tad_opf_idle),
      .tad_ppu_idle(tad_ppu_idle),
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
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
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
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_cmd_dma_abort(tad_cmd_dma_abort),
      .tad_dma_idle(tad_safe_dma_idle),
      .tad_cmd_ev_busy(tad_cmd_ev_busy),
      .tad_cmd_job_state(tad_cmd_job_state),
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
      .tad_cmd_tile_lane_base(tad_cmd_tile_lane_base)
  );

  tad_dma u_dma (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(tad_dma_axi_awvalid),
      .m_axi_awready(tad_safe_axi_awready),
      .m_axi_wdata(tad_dma_axi_wdata),
      .m_axi_wstrb(tad_dma_axi_wstrb),
      .m_axi_wlast(tad_dma_axi_wlast),
      .m_axi_wvalid(tad_dma_axi_wvalid),
      .m_axi_wready(tad_safe_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(tad_dma_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(tad_dma_axi_arvalid),
      .m_axi_arready(tad_safe_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(tad_dma_axi_rready),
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
      .tad_dma_rd_done(tad_dma_rd_done),
      .tad_dma_rd_resp(tad_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_dma_rd_err_addr),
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
      .tad_dma_wr_done(tad_dma_wr_done),
      .tad_dma_wr_resp(tad_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_dma_wr_err_addr),
      .tad_cmd_df_valid(tad_cmd_df_valid),
      .tad_dma_df_ready(tad_dma_df_ready),
      .tad_cmd_df_addr(tad_cmd_df_addr),
      .tad_dma_df_beat_valid(tad_dma_df_beat_valid),
      .tad_dma_df_beat(tad_dma_df_beat),
      .tad_dma_df_beat_last(tad_dma_df_beat_last),
      .tad_dma_df_resp(tad_dma_df_resp),
      .tad_cmd_dma_abort(tad_cmd_dma_abort),
      .tad_safe_fatal(tad_safe_fatal),
      .tad_safe_w_own(tad_safe_w_own),
      .tad_dma_idle(tad_dma_idle),
      .tad_dma_spm_req(tad_dma_spm_req),
      .tad_dma_spm_we(tad_dma_spm_we),
      .tad_dma_spm_addr(tad_dma_spm_addr),
      .tad_dma_spm_wdata(tad_dma_spm_wdata),
      .tad_dma_spm_wres(tad_dma_spm_wres),
      .tad_spm_dma_gnt(tad_spm_dma_gnt),
      .tad_spm_dma_rvalid(tad_spm_dma_rvalid),
      .tad_spm_dma_rdata(tad_spm_dma_rdata),
      .tad_spm_dma_rres(tad_spm_dma_rres),
      .tad_spm_dma_rerr(tad_spm_dma_rerr),
      .tad_dma_ev_rd_beat(tad_dma_ev_rd_beat),
      .tad_dma_ev_wr_beat(tad_dma_ev_wr_beat),
      .tad_dma_alm_transport(tad_dma_alm_transport),
      .tad_res_st_dma_go(tad_res_st_dma_go),
      .tad_res_st_dma_step(tad_res_st_dma_step),
      .tad_dma_st_w_all(tad_dma_st_w_all),
      .tad_dma_ctrl_r_keep(tad_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm(tad_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done(tad_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm(tad_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push(tad_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats(tad_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop(tad_dma_ctrl_stop),
      .tad_dma_data_wseq_ready(tad_dma_data_wseq_ready),
      .tad_dma_data_rd_done(tad_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_dma_data_wr_granted),
      .tad_dma_data_r_empty(tad_dma_data_r_empty),
      .tad_dma_data_w_idle(tad_dma_data_w_idle)
  );

  tad_spm u_spm (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_dma_spm_req(tad_dma_spm_req),
      .tad_dma_spm_we(tad_dma_spm_we),
      .tad_dma_spm_addr(tad_dma_spm_addr),
      .tad_dma_spm_wdata(tad_dma_spm_wdata),
      .tad_dma_spm_wres(tad_dma_spm_wres),
      .tad_spm_dma_gnt(tad_spm_dma_gnt),
      .tad_spm_dma_rvalid(tad_spm_dma_rvalid),
      .tad_spm_dma_rdata(tad_spm_dma_rdata),
      .tad_spm_dma_rres(tad_spm_dma_rres),
      .tad_spm_dma_rerr(tad_spm_dma_rerr),
      .tad_opf_spma_req(tad_opf_spma_req),
      .tad_opf_spma_addr(tad_opf_spma_addr),
      .tad_spm_a_gnt(tad_spm_a_gnt),
      .tad_spm_a_rvalid(tad_spm_a_rvalid),
      .tad_spm_a_rdata(tad_spm_a_rdata),
      .tad_spm_a_rres(tad_spm_a_rres),
      .tad_spm_a_rerr(tad_spm_a_rerr),
      .tad_opf_spmb_req(tad_opf_spmb_req),
      .tad_opf_spmb_addr(tad_opf_spmb_addr),
      .tad_spm_b_gnt(tad_spm_b_gnt),
      .tad_spm_b_rvalid(tad_spm_b_rvalid),
      .tad_spm_b_rdata(tad_spm_b_rdata),
      .tad_spm_b_rres(tad_spm_b_rres),
      .tad_spm_b_rerr(tad_spm_b_rerr),
      .tad_ppu_wb_req(tad_ppu_wb_req),
      .tad_ppu_wb_addr(tad_ppu_wb_addr),
      .tad_ppu_wb_data(tad_ppu_wb_data),
      .tad_ppu_wb_res(tad_ppu_wb_res),
      .tad_ppu_wb_mask(tad_ppu_wb_mask),
      .tad_spm_wb_gnt(tad_spm_wb_gnt),
      .tad_csr_inj_arm(tad_csr_inj_arm),
      .tad_csr_inj_target(tad_csr_inj_target),
      .tad_csr_inj_double(tad_csr_inj_double),
      .tad_csr_inj_bit0(tad_csr_inj_bit0),
      .tad_csr_inj_bit1(tad_csr_inj_bit1),
      .tad_csr_inj_addr(tad_csr_inj_addr),
      .tad_csr_inj_new(tad_csr_inj_new),
      .tad_spm_inj_done(tad_spm_inj_done),
      .tad_spm_ce(tad_spm_ce),
      .tad_spm_ue(tad_spm_ue),
      .tad_spm_err_addr(tad_spm_err_addr),
      .tad_spm_err_syn(tad_spm_err_syn),
      .tad_spm_alm_transport(tad_spm_alm_transport),
      .tad_spm_filled(tad_spm_filled),
      .tad_res_st_dma_step(tad_res_st_dma_step),
      .tad_spm_st_dma_all(tad_spm_st_dma_all),
      .tad_csr_scrub_en(tad_csr_scrub_en),
      .tad_csr_scrub_interval(tad_csr_scrub_interval),
      .tad_res_st_busy(tad_res_st_busy),
      .tad_spm_scrub_row(tad_spm_scrub_row),
      .tad_spm_scrub_read(tad_spm_scrub_read),
      .tad_spm_scrub_sweep(tad_spm_scrub_sweep),
      .tad_spm_scrub_ce_count(tad_spm_scrub_ce_count),
      .tad_spm_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_spm_scrub_ue_addr(tad_spm_scrub_ue_addr),
      .tad_spm_scrub_full(tad_spm_scrub_full)
  );

  tad_opf u_opf (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_cmd_cfg_afmt(tad_res_cfg_afmt),
      .tad_cmd_cfg_padv(tad_res_cfg_padv),
      .tad_cmd_tile_valid(tad_res_tile_valid),
      .tad_opf_tile_ready(tad_opf_tile_ready),
      .tad_cmd_tile_a_base(tad_res_tile_a_base),
      .tad_cmd_tile_a_pix_stride(tad_res_tile_a_pix_stride),
      .tad_cmd_tile_a_line_stride(tad_res_tile_a_line_stride),
      .tad_cmd_tile_band_row0(tad_res_tile_band_row0),
      .tad_cmd_tile_in_h(tad_res_tile_in_h),
      .tad_cmd_tile_in_w(tad_res_tile_in_w),
      .tad_cmd_tile_in_c(tad_res_tile_in_c),
      .tad_cmd_tile_oh0(tad_res_tile_oh0),
      .tad_cmd_tile_rows(tad_res_tile_rows),
      .tad_cmd_tile_out_w(tad_res_tile_out_w),
      .tad_cmd_tile_pixels(tad_res_tile_pixels),
      .tad_cmd_tile_kh(tad_res_tile_kh),
      .tad_cmd_tile_kw(tad_res_tile_kw),
      .tad_cmd_tile_sh(tad_res_tile_sh),
      .tad_cmd_tile_sw(tad_res_tile_sw),
      .tad_cmd_tile_dh(tad_res_tile_dh),
      .tad_cmd_tile_dw(tad_res_tile_dw),
      .tad_cmd_tile_pt(tad_res_tile_pt),
      .tad_cmd_tile_pl(tad_res_tile_pl),
      .tad_cmd_tile_chunks(tad_res_tile_chunks),
      .tad_cmd_tile_pass_count(tad_res_tile_pass_count),
      .tad_cmd_tile_kr0(tad_res_tile_kr0),
      .tad_cmd_tile_kc0(tad_res_tile_kc0),
      .tad_cmd_tile_chunk0(tad_res_tile_chunk0),
      .tad_cmd_tile_b_base(tad_res_tile_b_base),
      .tad_cmd_tile_b_ch_stride(tad_res_tile_b_ch_stride),
      .tad_cmd_tile_param_addr(tad_res_tile_param_addr),
      .tad_cmd_tile_load_params(tad_res_tile_load_params),
      .tad_cmd_tile_first_run(tad_res_tile_first_run),
      .tad_cmd_tile_last_run(tad_res_tile_last_run),
      .tad_cmd_tile_nvalid(tad_res_tile_nvalid),
      .tad_cmd_tile_c_base(tad_res_tile_c_base),
      .tad_cmd_tile_c_pix_stride(tad_res_tile_c_pix_stride),
      .tad_cmd_tile_c_line_stride(tad_res_tile_c_line_stride),
      .tad_cmd_tile_a_release(tad_res_tile_a_release),
      .tad_cmd_tile_b_release(tad_res_tile_b_release),
      .tad_cmd_tile_c_done(tad_res_tile_c_done),
      .tad_opf_a_release(tad_opf_a_release),
      .tad_opf_b_release(tad_opf_b_release),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_opf_idle(tad_opf_idle),
      .tad_opf_spma_req(tad_opf_spma_req),
      .tad_opf_spma_addr(tad_opf_spma_addr),
      .tad_spm_a_gnt(tad_spm_a_gnt),
      .tad_spm_a_rvalid(tad_spm_a_rvalid),
      .tad_spm_a_rdata(tad_spm_a_rdata),
      .tad_spm_a_rres(tad_spm_a_rres),
      .tad_spm_a_rerr(tad_spm_a_rerr),
      .tad_opf_spmb_req(tad_opf_spmb_req),
      .tad_opf_spmb_addr(tad_opf_spmb_addr),
      .tad_spm_b_gnt(tad_spm_b_gnt),
      .tad_spm_b_rvalid(tad_spm_b_rvalid),
      .tad_spm_b_rdata(tad_spm_b_rdata),
      .tad_spm_b_rres(tad_spm_b_rres),
      .tad_spm_b_rerr(tad_spm_b_rerr),
      .tad_opf_stage_valid(tad_opf_stage_valid),
      .tad_opf_a_word(tad_opf_a_word),
      .tad_opf_a_res(tad_opf_a_res),
      .tad_opf_b_word(tad_opf_b_word),
      .tad_opf_b_res(tad_opf_b_res),
      .tad_opf_row_valid(tad_opf_row_valid),
      .tad_opf_row_first(tad_opf_row_first),
      .tad_opf_row_last(tad_opf_row_last),
      .tad_opf_row_idx(tad_opf_row_idx),
      .tad_opf_row_psel(tad_opf_row_psel),
      .tad_opf_row_end(tad_opf_row_end),
      .tad_opf_param_valid(tad_opf_param_valid),
      .tad_opf_param_half(tad_opf_param_half),
      .tad_opf_param_index(tad_opf_param_index),
      .tad_opf_param_data(tad_opf_param_data),
      .tad_opf_param_res(tad_opf_param_res),
      .tad_opf_tinfo_valid(tad_opf_tinfo_valid),
      .tad_ppu_tinfo_ready(tad_ppu_tinfo_ready),
      .tad_opf_tinfo_c_base(tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_opf_tinfo_out_w),
      .tad_opf_tinfo_pixels(tad_opf_tinfo_pixels),
      .tad_opf_tinfo_nvalid(tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_opf_tinfo_c_done),
      .tad_ppu_credit(tad_ppu_credit),
      .tad_cmd_cfg_ofmt(tad_res_cfg_ofmt),
      .tad_opf_ev_issue(tad_opf_ev_issue),
      .tad_opf_ev_active(tad_opf_ev_active),
      .tad_opf_ev_stall_a(tad_opf_ev_stall_a),
      .tad_opf_ev_stall_b(tad_opf_ev_stall_b),
      .tad_opf_ev_stall_param(tad_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing(tad_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit(tad_opf_ev_stall_credit),
      .tad_opf_alm_transport(tad_opf_alm_transport),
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
      .tad_opf_agen_cmd_done(tad_opf_agen_cmd_done),
      .tad_opf_agen_reserve(tad_opf_agen_reserve),
      .tad_opf_agen_alloc(tad_opf_agen_alloc),
      .tad_opf_agen_alloc_pad(tad_opf_agen_alloc_pad),
      .tad_opf_agen_alloc_nibbles(tad_opf_agen_alloc_nibbles),
      .tad_opf_agen_alloc_release(tad_opf_agen_alloc_release),
      .tad_opf_agen_busy(tad_opf_agen_busy),
      .tad_opf_aret_space(tad_opf_aret_space),
      .tad_cmd_cfg_mode(tad_res_cfg_mode),
      .tad_cmd_tile_lane_base(tad_res_tile_lane_base),
      .tad_opf_row_lane(tad_opf_row_lane),
      .tad_opf_lane_valid(tad_opf_lane_valid),
      .tad_opf_lane_first(tad_opf_lane_first),
      .tad_opf_lane_last(tad_opf_lane_last),
      .tad_opf_lane_idx(tad_opf_lane_idx),
      .tad_opf_lane_psel(tad_opf_lane_psel),
      .tad_opf_lane_end(tad_opf_lane_end),
      .tad_opf_lane_wsel(tad_opf_lane_wsel),
      .tad_opf_lane_base(tad_opf_lane_base),
      .tad_opf_lane_row(tad_opf_lane_row),
      .tad_opf_lane_row_res(tad_opf_lane_row_res),
      .tad_opf_lane_check(tad_opf_lane_check),
      .tad_opf_lane_w_valid(tad_opf_lane_w_valid),
      .tad_opf_lane_w_half(tad_opf_lane_w_half),
      .tad_opf_lane_w_ch(tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte(tad_opf_lane_w_byte),
      .tad_opf_lane_w_word(tad_opf_lane_w_word),
      .tad_opf_lane_w_res(tad_opf_lane_w_res),
      .tad_opf_lane_w_check(tad_opf_lane_w_check),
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
      .tad_opf_issue_fire(tad_opf_issue_fire),
      .tad_opf_issue_lane(tad_opf_issue_lane),
      .tad_opf_issue_bsel(tad_opf_issue_bsel),
      .tad_opf_issue_psel(tad_opf_issue_psel),
      .tad_opf_issue_pass_end(tad_opf_issue_pass_end),
      .tad_opf_issue_cmd_end(tad_opf_issue_cmd_end),
      .tad_opf_issue_busy(tad_opf_issue_busy),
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
      .tad_opf_bload_cmd_done(tad_opf_bload_cmd_done),
      .tad_opf_bload_psel_valid(tad_opf_bload_psel_valid),
      .tad_opf_bload_psel(tad_opf_bload_psel),
      .tad_opf_bload_wr_valid(tad_opf_bload_wr_valid),
      .tad_opf_bload_wr_half(tad_opf_bload_wr_half),
      .tad_opf_bload_wr_chan(tad_opf_bload_wr_chan),
      .tad_opf_bload_busy(tad_opf_bload_busy)
  );

  tad_array u_array (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_cmd_cfg_afmt(tad_res_cfg_afmt),
      .tad_cmd_cfg_asigned(tad_res_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_res_cfg_bsigned),
      .tad_opf_stage_valid(tad_opf_stage_valid),
      .tad_opf_a_word(tad_opf_a_word),
      .tad_opf_a_res(tad_opf_a_res),
      .tad_opf_b_word(tad_opf_b_word),
      .tad_opf_b_res(tad_opf_b_res),
      .tad_acc_seed(tad_acc_seed),
      .tad_acc_seed_res(tad_acc_seed_res),
      .tad_acc_stage_due(tad_acc_stage_due),
      .tad_res_st_invert(tad_res_st_invert),
      .tad_res_st_inv_fp(tad_res_st_inv_fp),
      .tad_array_valid(tad_array_valid),
      .tad_array_sum(tad_array_sum),
      .tad_array_sum_res(tad_array_sum_res),
      .tad_array_alm_residue(tad_array_alm_residue),
      .tad_array_alm_transport(tad_array_alm_transport),
      .tad_array_st_column(tad_array_st_column)
  );

  tad_acc u_acc (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_opf_row_valid(tad_opf_row_valid),
      .tad_opf_row_first(tad_opf_row_first),
      .tad_opf_row_last(tad_opf_row_last),
      .tad_opf_row_idx(tad_opf_row_idx),
      .tad_opf_row_psel(tad_opf_row_psel),
      .tad_opf_row_end(tad_opf_row_end),
      .tad_ppu_bias0(tad_ppu_bias0),
      .tad_ppu_bias0_res(tad_ppu_bias0_res),
      .tad_ppu_bias1(tad_ppu_bias1),
      .tad_ppu_bias1_res(tad_ppu_bias1_res),
      .tad_acc_seed(tad_acc_seed),
      .tad_acc_seed_res(tad_acc_seed_res),
      .tad_acc_seed_ue(tad_acc_seed_ue),
      .tad_acc_stage_due(tad_acc_stage_due),
      .tad_array_valid(tad_array_valid),
      .tad_array_sum(tad_array_sum),
      .tad_array_sum_res(tad_array_sum_res),
      .tad_acc_ppu_valid(tad_acc_ppu_valid),
      .tad_acc_ppu_data(tad_acc_ppu_data),
      .tad_acc_ppu_res(tad_acc_ppu_res),
      .tad_acc_ppu_psel(tad_acc_ppu_psel),
      .tad_acc_ppu_end(tad_acc_ppu_end),
      .tad_csr_inj_arm(tad_csr_inj_arm),
      .tad_csr_inj_target(tad_csr_inj_target),
      .tad_csr_inj_double(tad_csr_inj_double),
      .tad_csr_inj_bit0(tad_csr_inj_bit0),
      .tad_csr_inj_bit1(tad_csr_inj_bit1),
      .tad_csr_inj_addr(tad_csr_inj_addr),
      .tad_csr_inj_new(tad_csr_inj_new),
      .tad_acc_inj_done(tad_acc_inj_done),
      .tad_acc_ce(tad_acc_ce),
      .tad_acc_ue(tad_acc_ue),
      .tad_acc_err_addr(tad_acc_err_addr),
      .tad_acc_err_syn(tad_acc_err_syn),
      .tad_acc_alm_residue(tad_acc_alm_residue),
      .tad_acc_alm_transport(tad_acc_alm_transport),
      .tad_res_st_invert(tad_res_st_invert),
      .tad_acc_st_all(tad_acc_st_all),
      .tad_opf_row_lane(tad_opf_row_lane),
      .tad_opf_issue_pass_end(tad_opf_issue_pass_end),
      .tad_ppu_lane_wr_valid(tad_ppu_lane_wr_valid),
      .tad_ppu_lane_wr_idx(tad_ppu_lane_wr_idx),
      .tad_ppu_lane_wr_data(tad_ppu_lane_wr_data),
      .tad_ppu_lane_wr_res(tad_ppu_lane_wr_res)
  );

  tad_ppu u_ppu (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_cmd_cfg_ofmt(tad_res_cfg_ofmt),
      .tad_cmd_cfg_osigned(tad_res_cfg_osigned),
      .tad_cmd_cfg_act(tad_res_cfg_act),
      .tad_cmd_cfg_ozp(tad_res_cfg_ozp),
      .tad_cmd_cfg_cmin(tad_res_cfg_cmin),
      .tad_cmd_cfg_cmax(tad_res_cfg_cmax),
      .tad_cmd_cfg_fsat(tad_cmd_cfg_fsat),
      .tad_opf_param_valid(tad_opf_param_valid),
      .tad_opf_param_half(tad_opf_param_half),
      .tad_opf_param_index(tad_opf_param_index),
      .tad_opf_param_data(tad_opf_param_data),
      .tad_opf_param_res(tad_opf_param_res),
      .tad_ppu_bias0(tad_ppu_bias0),
      .tad_ppu_bias0_res(tad_ppu_bias0_res),
      .tad_ppu_bias1(tad_ppu_bias1),
      .tad_ppu_bias1_res(tad_ppu_bias1_res),
      .tad_opf_tinfo_valid(tad_opf_tinfo_valid),
      .tad_ppu_tinfo_ready(tad_ppu_tinfo_ready),
      .tad_opf_tinfo_c_base(tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride(tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w(tad_opf_tinfo_out_w),
      .tad_opf_tinfo_pixels(tad_opf_tinfo_pixels),
      .tad_opf_tinfo_nvalid(tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done(tad_opf_tinfo_c_done),
      .tad_acc_ppu_valid(tad_acc_ppu_valid),
      .tad_acc_ppu_data(tad_acc_ppu_data),
      .tad_acc_ppu_res(tad_acc_ppu_res),
      .tad_acc_ppu_psel(tad_acc_ppu_psel),
      .tad_acc_ppu_end(tad_acc_ppu_end),
      .tad_ppu_credit(tad_ppu_credit),
      .tad_ppu_wb_req(tad_ppu_wb_req),
      .tad_ppu_wb_addr(tad_ppu_wb_addr),
      .tad_ppu_wb_data(tad_ppu_wb_data),
      .tad_ppu_wb_res(tad_ppu_wb_res),
      .tad_ppu_wb_mask(tad_ppu_wb_mask),
      .tad_spm_wb_gnt(tad_spm_wb_gnt),
      .tad_ppu_c_done(tad_ppu_c_done),
      .tad_ppu_wr_valid_s7(tad_ppu_wr_valid_s7),
      .tad_ppu_wr_count_s7(tad_ppu_wr_count_s7),
      .tad_ppu_wr_mask_s7(tad_ppu_wr_mask_s7),
      .tad_ppu_wr_addr_s7(tad_ppu_wr_addr_s7),
      .tad_ppu_wr_cdone_s7(tad_ppu_wr_cdone_s7),
      .tad_ppu_wb_empty(tad_ppu_wb_empty),
      .tad_cmd_flush(tad_cmd_flush),
      .tad_ppu_idle(tad_ppu_idle),
      .tad_ppu_row_take(tad_ppu_row_take),
      .tad_ppu_in_end(tad_ppu_in_end),
      .tad_ppu_cur_pix(tad_ppu_cur_pix),
      .tad_ppu_head_c_done(tad_ppu_head_c_done),
      .tad_ppu_head_nvalid(tad_ppu_head_nvalid),
      .tad_ppu_fill(tad_ppu_fill),
      .tad_ppu_tinfo_empty(tad_ppu_tinfo_empty),
      .tad_ppu_alm_residue(tad_ppu_alm_residue),
      .tad_ppu_alm_transport(tad_ppu_alm_transport),
      .tad_ppu_alm_lane_transport(tad_ppu_alm_lane_transport),
      .tad_res_st_invert(tad_res_st_invert),
      .tad_ppu_st_all(tad_ppu_st_all),
      .tad_ppu_st_elem(tad_ppu_st_elem),
      .tad_cmd_cfg_mode(tad_res_cfg_mode),
      .tad_cmd_cfg_ew_op(tad_res_cfg_ew_op),
      .tad_cmd_cfg_ew_sa(tad_res_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb(tad_res_cfg_ew_sb),
      .tad_cmd_cfg_ew_za(tad_res_cfg_ew_za),
      .tad_cmd_cfg_ew_zb(tad_res_cfg_ew_zb),
      .tad_cmd_cfg_ew_shift(tad_res_cfg_ew_shift),
      .tad_cmd_cfg_asigned(tad_res_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_res_cfg_bsigned),
      .tad_opf_lane_valid(tad_opf_lane_valid),
      .tad_opf_lane_first(tad_opf_lane_first),
      .tad_opf_lane_last(tad_opf_lane_last),
      .tad_opf_lane_idx(tad_opf_lane_idx),
      .tad_opf_lane_psel(tad_opf_lane_psel),
      .tad_opf_lane_end(tad_opf_lane_end),
      .tad_opf_lane_wsel(tad_opf_lane_wsel),
      .tad_opf_lane_base(tad_opf_lane_base),
      .tad_opf_lane_row(tad_opf_lane_row),
      .tad_opf_lane_row_res(tad_opf_lane_row_res),
      .tad_opf_lane_check(tad_opf_lane_check),
      .tad_opf_lane_w_valid(tad_opf_lane_w_valid),
      .tad_opf_lane_w_half(tad_opf_lane_w_half),
      .tad_opf_lane_w_ch(tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte(tad_opf_lane_w_byte),
      .tad_opf_lane_w_word(tad_opf_lane_w_word),
      .tad_opf_lane_w_res(tad_opf_lane_w_res),
      .tad_opf_lane_w_check(tad_opf_lane_w_check),
      .tad_acc_seed(tad_acc_seed),
      .tad_acc_seed_res(tad_acc_seed_res),
      .tad_acc_seed_ue(tad_acc_seed_ue),
      .tad_ppu_lane_wr_valid(tad_ppu_lane_wr_valid),
      .tad_ppu_lane_wr_idx(tad_ppu_lane_wr_idx),
      .tad_ppu_lane_wr_data(tad_ppu_lane_wr_data),
      .tad_ppu_lane_wr_res(tad_ppu_lane_wr_res)
  );

  tad_safe u_safe (
      .clk(clk),
      .rst_n(tad_top_rst_n),
      .tad_spm_ce(tad_spm_ce),
      .tad_spm_ue(tad_spm_ue),
      .tad_spm_err_addr(tad_spm_err_addr),
      .tad_spm_err_syn(tad_spm_err_syn),
      .tad_acc_ce(tad_acc_ce),
      .tad_acc_ue(tad_acc_ue),
      .tad_acc_err_addr(tad_acc_err_addr),
      .tad_acc_err_syn(tad_acc_err_syn),
      .tad_spm_scrub_ue_count(tad_spm_scrub_ue_count),
      .tad_res_alm_residue(tad_res_alm_residue),
      .tad_res_alm_transport(tad_res_alm_transport),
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
      .tad_safe_ev_lockstep(tad_safe_ev_lockstep),
      .tad_safe_lock_cmd_mismatch(tad_safe_lock_cmd_mismatch),
      .tad_csr_enable(tad_csr_enable),
      .tad_csr_ring_base(tad_csr_ring_base),
      .tad_csr_ring_size(tad_csr_ring_size),
      .tad_csr_ring_tail(tad_csr_ring_tail),
      .tad_csr_doorbell(tad_csr_doorbell),
      .tad_csr_abort(tad_csr_abort),
      .tad_csr_resume(tad_csr_resume),
      .tad_csr_skip(tad_csr_skip),
      .tad_res_st_filled(tad_res_st_filled),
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
      .tad_cmd_ring_head(tad_cmd_ring_head),
      .tad_cmd_cur_index(tad_cmd_cur_index),
      .tad_cmd_busy(tad_cmd_busy),
      .tad_cmd_idle(tad_cmd_idle),
      .tad_cmd_halted(tad_cmd_halted),
      .tad_cmd_fetch_owed(tad_cmd_fetch_owed),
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
      .tad_res_st_lock_flip(tad_res_st_lock_flip),
      .tad_safe_lock_dma_mismatch(tad_safe_lock_dma_mismatch),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .tad_dma_axi_rready(tad_dma_axi_rready),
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
      .tad_dma_axi_awvalid(tad_dma_axi_awvalid),
      .tad_dma_axi_bready(tad_dma_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .tad_dma_axi_arvalid(tad_dma_axi_arvalid),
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
      .tad_safe_lock_agen_mismatch(tad_safe_lock_agen_mismatch),
      .tad_res_agen_afmt(tad_res_agen_afmt),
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
      .tad_safe_lock_wb_mismatch(tad_safe_lock_wb_mismatch),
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
      .tad_ppu_wb_empty(tad_ppu_wb_empty),
      .tad_safe_lock_pix_mismatch(tad_safe_lock_pix_mismatch),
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
      .tad_safe_lock_issue_mismatch(tad_safe_lock_issue_mismatch),
      .tad_res_cfg_ofmt(tad_res_cfg_ofmt),
      .tad_res_cfg_mode(tad_res_cfg_mode),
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
      .tad_opf_tinfo_pixels(tad_opf_tinfo_pixels),
      .tad_opf_ev_issue(tad_opf_ev_issue),
      .tad_opf_ev_stall_a(tad_opf_ev_stall_a),
      .tad_opf_ev_stall_b(tad_opf_ev_stall_b),
      .tad_opf_ev_stall_param(tad_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing(tad_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit(tad_opf_ev_stall_credit),
      .tad_opf_issue_busy(tad_opf_issue_busy),
      .tad_safe_lock_bload_mismatch(tad_safe_lock_bload_mismatch),
      .tad_res_cfg_afmt(tad_res_cfg_afmt),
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
      .tad_spm_b_gnt(tad_spm_b_gnt),
      .tad_spm_b_rvalid(tad_spm_b_rvalid),
      .tad_opf_bload_cmd_done(tad_opf_bload_cmd_done),
      .tad_opf_bload_psel_valid(tad_opf_bload_psel_valid),
      .tad_opf_bload_psel(tad_opf_bload_psel),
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
      .tad_opf_bload_busy(tad_opf_bload_busy),
      .tad_safe_dma_idle(tad_safe_dma_idle),
      .tad_safe_axi_awready(tad_safe_axi_awready),
      .tad_safe_axi_arready(tad_safe_axi_arready),
      .tad_dma_axi_wdata(tad_dma_axi_wdata),
      .tad_dma_axi_wstrb(tad_dma_axi_wstrb),
      .tad_dma_axi_wlast(tad_dma_axi_wlast),
      .tad_dma_axi_wvalid(tad_dma_axi_wvalid),
      .tad_safe_axi_wready(tad_safe_axi_wready),
      .tad_safe_w_own(tad_safe_w_own),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bready(m_axi_bready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rready(m_axi_rready),
      .tad_safe_drained(tad_safe_drained)
  );

  tad_res u_res (
      .clk(clk),
      .rst_n(tad_top_rst_n),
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
      .tad_res_alm_transport(tad_res_alm_transport),
      .tad_res_st_busy(tad_res_st_busy),
      .tad_res_st_dma_step(tad_res_st_dma_step),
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
      .tad_res_st_invert(tad_res_st_invert),
      .tad_res_st_inv_fp(tad_res_st_inv_fp),
      .tad_res_st_dma_go(tad_res_st_dma_go),
      .tad_res_st_lock_flip(tad_res_st_lock_flip),
      .tad_res_st_done(tad_res_st_done),
      .tad_res_st_pass(tad_res_st_pass),
      .tad_res_st_fired(tad_res_st_fired),
      .tad_res_st_fail(tad_res_st_fail),
      .tad_res_st_lock_step(tad_res_st_lock_step),
      .tad_res_st_irq(tad_res_st_irq),
      .tad_cmd_cfg_afmt(tad_cmd_cfg_afmt),
      .tad_res_cfg_afmt(tad_res_cfg_afmt),
      .tad_cmd_cfg_padv(tad_cmd_cfg_padv),
      .tad_res_cfg_padv(tad_res_cfg_padv),
      .tad_cmd_tile_valid(tad_cmd_tile_valid),
      .tad_res_tile_valid(tad_res_tile_valid),
      .tad_cmd_tile_a_base(tad_cmd_tile_a_base),
      .tad_res_tile_a_base(tad_res_tile_a_base),
      .tad_cmd_tile_a_pix_stride(tad_cmd_tile_a_pix_stride),
      .tad_res_tile_a_pix_stride(tad_res_tile_a_pix_stride),
      .tad_cmd_tile_a_line_stride(tad_cmd_tile_a_line_stride),
      .tad_res_tile_a_line_stride(tad_res_tile_a_line_stride),
      .tad_cmd_tile_band_row0(tad_cmd_tile_band_row0),
      .tad_res_tile_band_row0(tad_res_tile_band_row0),
      .tad_cmd_tile_in_h(tad_cmd_tile_in_h),
      .tad_res_tile_in_h(tad_res_tile_in_h),
      .tad_cmd_tile_in_w(tad_cmd_tile_in_w),
      .tad_res_tile_in_w(tad_res_tile_in_w),
      .tad_cmd_tile_in_c(tad_cmd_tile_in_c),
      .tad_res_tile_in_c(tad_res_tile_in_c),
      .tad_cmd_tile_oh0(tad_cmd_tile_oh0),
      .tad_res_tile_oh0(tad_res_tile_oh0),
      .tad_cmd_tile_rows(tad_cmd_tile_rows),
      .tad_res_tile_rows(tad_res_tile_rows),
      .tad_cmd_tile_out_w(tad_cmd_tile_out_w),
      .tad_res_tile_out_w(tad_res_tile_out_w),
      .tad_cmd_tile_pixels(tad_cmd_tile_pixels),
      .tad_res_tile_pixels(tad_res_tile_pixels),
      .tad_cmd_tile_kh(tad_cmd_tile_kh),
      .tad_res_tile_kh(tad_res_tile_kh),
      .tad_cmd_tile_kw(tad_cmd_tile_kw),
      .tad_res_tile_kw(tad_res_tile_kw),
      .tad_cmd_tile_sh(tad_cmd_tile_sh),
      .tad_res_tile_sh(tad_res_tile_sh),
      .tad_cmd_tile_sw(tad_cmd_tile_sw),
      .tad_res_tile_sw(tad_res_tile_sw),
      .tad_cmd_tile_dh(tad_cmd_tile_dh),
      .tad_res_tile_dh(tad_res_tile_dh),
      .tad_cmd_tile_dw(tad_cmd_tile_dw),
      .tad_res_tile_dw(tad_res_tile_dw),
      .tad_cmd_tile_pt(tad_cmd_tile_pt),
      .tad_res_tile_pt(tad_res_tile_pt),
      .tad_cmd_tile_pl(tad_cmd_tile_pl),
      .tad_res_tile_pl(tad_res_tile_pl),
      .tad_cmd_tile_chunks(tad_cmd_tile_chunks),
      .tad_res_tile_chunks(tad_res_tile_chunks),
      .tad_cmd_tile_pass_count(tad_cmd_tile_pass_count),
      .tad_res_tile_pass_count(tad_res_tile_pass_count),
      .tad_cmd_tile_kr0(tad_cmd_tile_kr0),
      .tad_res_tile_kr0(tad_res_tile_kr0),
      .tad_cmd_tile_kc0(tad_cmd_tile_kc0),
      .tad_res_tile_kc0(tad_res_tile_kc0),
      .tad_cmd_tile_chunk0(tad_cmd_tile_chunk0),
      .tad_res_tile_chunk0(tad_res_tile_chunk0),
      .tad_cmd_tile_b_base(tad_cmd_tile_b_base),
      .tad_res_tile_b_base(tad_res_tile_b_base),
      .tad_cmd_tile_b_ch_stride(tad_cmd_tile_b_ch_stride),
      .tad_res_tile_b_ch_stride(tad_res_tile_b_ch_stride),
      .tad_cmd_tile_param_addr(tad_cmd_tile_param_addr),
      .tad_res_tile_param_addr(tad_res_tile_param_addr),
      .tad_cmd_tile_load_params(tad_cmd_tile_load_params),
      .tad_res_tile_load_params(tad_res_tile_load_params),
      .tad_cmd_tile_first_run(tad_cmd_tile_first_run),
      .tad_res_tile_first_run(tad_res_tile_first_run),
      .tad_cmd_tile_last_run(tad_cmd_tile_last_run),
      .tad_res_tile_last_run(tad_res_tile_last_run),
      .tad_cmd_tile_nvalid(tad_cmd_tile_nvalid),
      .tad_res_tile_nvalid(tad_res_tile_nvalid),
      .tad_cmd_tile_c_base(tad_cmd_tile_c_base),
      .tad_res_tile_c_base(tad_res_tile_c_base),
      .tad_cmd_tile_c_pix_stride(tad_cmd_tile_c_pix_stride),
      .tad_res_tile_c_pix_stride(tad_res_tile_c_pix_stride),
      .tad_cmd_tile_c_line_stride(tad_cmd_tile_c_line_stride),
      .tad_res_tile_c_line_stride(tad_res_tile_c_line_stride),
      .tad_cmd_tile_a_release(tad_cmd_tile_a_release),
      .tad_res_tile_a_release(tad_res_tile_a_release),
      .tad_cmd_tile_b_release(tad_cmd_tile_b_release),
      .tad_res_tile_b_release(tad_res_tile_b_release),
      .tad_cmd_tile_c_done(tad_cmd_tile_c_done),
      .tad_res_tile_c_done(tad_res_tile_c_done),
      .tad_cmd_cfg_ofmt(tad_cmd_cfg_ofmt),
      .tad_res_cfg_ofmt(tad_res_cfg_ofmt),
      .tad_cmd_cfg_mode(tad_cmd_cfg_mode),
      .tad_res_cfg_mode(tad_res_cfg_mode),
      .tad_cmd_tile_lane_base(tad_cmd_tile_lane_base),
      .tad_res_tile_lane_base(tad_res_tile_lane_base),
      .tad_cmd_cfg_asigned(tad_cmd_cfg_asigned),
      .tad_res_cfg_asigned(tad_res_cfg_asigned),
      .tad_cmd_cfg_bsigned(tad_cmd_cfg_bsigned),
      .tad_res_cfg_bsigned(tad_res_cfg_bsigned),
      .tad_cmd_cfg_osigned(tad_cmd_cfg_osigned),
      .tad_res_cfg_osigned(tad_res_cfg_osigned),
      .tad_cmd_cfg_act(tad_cmd_cfg_act),
      .tad_res_cfg_act(tad_res_cfg_act),
      .tad_cmd_cfg_ozp(tad_cmd_cfg_ozp),
      .tad_res_cfg_ozp(tad_res_cfg_ozp),
      .tad_cmd_cfg_cmin(tad_cmd_cfg_cmin),
      .tad_res_cfg_cmin(tad_res_cfg_cmin),
      .tad_cmd_cfg_cmax(tad_cmd_cfg_cmax),
      .tad_res_cfg_cmax(tad_res_cfg_cmax),
      .tad_cmd_cfg_ew_op(tad_cmd_cfg_ew_op),
      .tad_res_cfg_ew_op(tad_res_cfg_ew_op),
      .tad_cmd_cfg_ew_sa(tad_cmd_cfg_ew_sa),
      .tad_res_cfg_ew_sa(tad_res_cfg_ew_sa),
      .tad_cmd_cfg_ew_sb(tad_cmd_cfg_ew_sb),
      .tad_res_cfg_ew_sb(tad_res_cfg_ew_sb),
      .tad_cmd_cfg_ew_za(tad_cmd_cfg_ew_za),
      .tad_res_cfg_ew_za(tad_res_cfg_ew_za),
      .tad_cmd_cfg_ew_zb(tad_cmd_cfg_ew_zb),
      .tad_res_cfg_ew_zb(tad_res_cfg_ew_zb),
      .tad_cmd_cfg_ew_shift(tad_cmd_cfg_ew_shift),
      .tad_res_cfg_ew_shift(tad_res_cfg_ew_shift),
      .tad_res_agen_afmt(tad_res_agen_afmt)
  );

endmodule
