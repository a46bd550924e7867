// Operand stager. Tile commands are queued and walked by three engines that
// run ahead of one another: the A address generator fills the prefetch FIFO,
// the B loader fills the idle B and parameter halves, and the issue control
// sends one A row per cycle through the skew lines to the array. Depthwise
// and element-wise rows take the same path but go to the tad_ppu lanes
// instead of the array, and depthwise weights go there as single words.
module tad_opf (
    clk,
    rst_n,
    tad_cmd_cfg_afmt,
    tad_cmd_cfg_padv,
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
    tad_cmd_cfg_mode,
    tad_cmd_tile_lane_base,
    tad_opf_a_release,
    tad_opf_b_release,
    tad_cmd_flush,
    tad_opf_idle,
    tad_opf_spma_req,
    tad_opf_spma_addr,
    tad_spm_a_gnt,
    tad_spm_a_rvalid,
    tad_spm_a_rdata,
    tad_spm_a_rres,
    tad_spm_a_rerr,
    tad_opf_spmb_req,
    tad_opf_spmb_addr,
    tad_spm_b_gnt,
    tad_spm_b_rvalid,
    tad_spm_b_rdata,
    tad_spm_b_rres,
    tad_spm_b_rerr,
    tad_opf_stage_valid,
    tad_opf_a_word,
    tad_opf_a_res,
    tad_opf_b_word,
    tad_opf_b_res,
    tad_opf_row_valid,
    tad_opf_row_first,
    tad_opf_row_last,
    tad_opf_row_idx,
    tad_opf_row_psel,
    tad_opf_row_end,
    tad_opf_row_lane,
    tad_opf_lane_valid,
    tad_opf_lane_first,
    tad_opf_lane_last,
    tad_opf_lane_idx,
    tad_opf_lane_psel,
    tad_opf_lane_end,
    tad_opf_lane_wsel,
    tad_opf_lane_base,
    tad_opf_lane_row,
    tad_opf_lane_row_res,
    tad_opf_lane_check,
    tad_opf_lane_w_valid,
    tad_opf_lane_w_half,
    tad_opf_lane_w_ch,
    tad_opf_lane_w_byte,
    tad_opf_lane_w_word,
    tad_opf_lane_w_res,
    tad_opf_lane_w_check,
    tad_opf_param_valid,
    tad_opf_param_half,
    tad_opf_param_index,
    tad_opf_param_data,
    tad_opf_param_res,
    tad_opf_tinfo_valid,
    tad_ppu_tinfo_ready,
    tad_opf_tinfo_c_base,
    tad_opf_tinfo_c_pix_stride,
    tad_opf_tinfo_c_line_stride,
    tad_opf_tinfo_out_w,
    tad_opf_tinfo_pixels,
    tad_opf_tinfo_nvalid,
    tad_opf_tinfo_c_done,
    tad_ppu_credit,
    tad_cmd_cfg_ofmt,
    tad_opf_ev_issue,
    tad_opf_ev_active,
    tad_opf_ev_stall_a,
    tad_opf_ev_stall_b,
    tad_opf_ev_stall_param,
    tad_opf_ev_stall_spacing,
    tad_opf_ev_stall_credit,
    tad_opf_alm_transport,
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
    tad_opf_agen_cmd_done,
    tad_opf_agen_reserve,
    tad_opf_agen_alloc,
    tad_opf_agen_alloc_pad,
    tad_opf_agen_alloc_nibbles,
    tad_opf_agen_alloc_release,
    tad_opf_agen_busy,
    tad_opf_aret_space,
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
    tad_opf_issue_busy,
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
    tad_opf_bload_cmd_done,
    tad_opf_bload_psel_valid,
    tad_opf_bload_psel,
    tad_opf_bload_wr_valid,
    tad_opf_bload_wr_half,
    tad_opf_bload_wr_chan,
    tad_opf_bload_busy
);

  `include "tad_defs.vh"

  localparam QUEUE_DEPTH = 2;
  localparam QUEUE_BITS = 1;
  // fields each reader of the queue takes, for the queue parity
  localparam CMDQ_A_BITS = 235;
  localparam CMDQ_B_BITS = 118;
  localparam CMDQ_HEAD_BITS = TAD_CH_BITS + 103;

  input wire clk;
  input wire rst_n;
  // job configuration, static while a job runs
  input wire [3:0] tad_cmd_cfg_afmt;
  input wire [7:0] tad_cmd_cfg_padv;
  // tile command: one pixel tile, one channel group, one run of K passes
  input wire tad_cmd_tile_valid;
  output wire tad_opf_tile_ready;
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
  input wire [1:0] tad_cmd_cfg_mode;
  input wire [4:0] tad_cmd_tile_lane_base;
  // slot hand-back to tad_cmd
  output wire tad_opf_a_release;
  output wire tad_opf_b_release;
  // abort
  input wire tad_cmd_flush;
  output wire tad_opf_idle;
  // scratchpad A and B read ports
  output wire tad_opf_spma_req;
  output wire [TAD_SPM_ROW_AW-1:0] tad_opf_spma_addr;
  input wire tad_spm_a_gnt;
  input wire tad_spm_a_rvalid;
  input wire [255:0] tad_spm_a_rdata;
  input wire [15:0] tad_spm_a_rres;
  input wire tad_spm_a_rerr;
  output wire tad_opf_spmb_req;
  output wire [TAD_SPM_ROW_AW-1:0] tad_opf_spmb_addr;
  input wire tad_spm_b_gnt;
  input wire tad_spm_b_rvalid;
  input wire [255:0] tad_spm_b_rdata;
  input wire [15:0] tad_spm_b_rres;
  input wire tad_spm_b_rerr;
  // array operands, each stage word timed to its stage input
  output wire [TAD_STAGES-1:0] tad_opf_stage_valid;
  output wire [TAD_ROW_BITS-1:0] tad_opf_a_word;
  output wire [TAD_STAGES*2-1:0] tad_opf_a_res;
  output wire [TAD_CHANNELS*TAD_ROW_BITS-1:0] tad_opf_b_word;
  output wire [TAD_CHANNELS*TAD_STAGES*2-1:0] tad_opf_b_res;
  // row sideband at the issue cycle
  output wire tad_opf_row_valid;
  output wire tad_opf_row_first;
  output wire tad_opf_row_last;
  output wire [TAD_ACC_AW-1:0] tad_opf_row_idx;
  output wire tad_opf_row_psel;
  output wire tad_opf_row_end;
  output wire tad_opf_row_lane;
  output wire tad_opf_lane_valid;
  output wire tad_opf_lane_first;
  output wire tad_opf_lane_last;
  output wire [7:0] tad_opf_lane_idx;
  output wire tad_opf_lane_psel;
  output wire tad_opf_lane_end;
  output wire tad_opf_lane_wsel;
  output wire [4:0] tad_opf_lane_base;
  output wire [TAD_ROW_BITS-1:0] tad_opf_lane_row;
  output wire [TAD_ROW_WORDS*2-1:0] tad_opf_lane_row_res;
  output wire [1:0] tad_opf_lane_check;
  output wire tad_opf_lane_w_valid;
  output wire tad_opf_lane_w_half;
  output wire [TAD_CH_BITS-1:0] tad_opf_lane_w_ch;
  output wire [1:0] tad_opf_lane_w_byte;
  output wire [31:0] tad_opf_lane_w_word;
  output wire [1:0] tad_opf_lane_w_res;
  output wire [1:0] tad_opf_lane_w_check;
  // parameter table load and tile information to tad_ppu
  output wire tad_opf_param_valid;
  output wire tad_opf_param_half;
  output wire [2:0] tad_opf_param_index;
  output wire [255:0] tad_opf_param_data;
  output wire [15:0] tad_opf_param_res;
  output wire tad_opf_tinfo_valid;
  input wire tad_ppu_tinfo_ready;
  output wire [19:0] tad_opf_tinfo_c_base;
  output wire [19:0] tad_opf_tinfo_c_pix_stride;
  output wire [19:0] tad_opf_tinfo_c_line_stride;
  output wire [8:0] tad_opf_tinfo_out_w;
  output wire [8:0] tad_opf_tinfo_pixels;
  output wire [TAD_CH_BITS:0] tad_opf_tinfo_nvalid;
  output wire tad_opf_tinfo_c_done;
  // output buffer credits
  input wire tad_ppu_credit;
  input wire [3:0] tad_cmd_cfg_ofmt;
  // events and alarms
  output wire tad_opf_ev_issue;
  output wire tad_opf_ev_active;
  output wire tad_opf_ev_stall_a;
  output wire tad_opf_ev_stall_b;
  output wire tad_opf_ev_stall_param;
  output wire tad_opf_ev_stall_spacing;
  output wire tad_opf_ev_stall_credit;
  output wire tad_opf_alm_transport;
  // A address generator, seen by its lockstep copy
  output wire tad_opf_agen_cmd_avail;
  output wire [19:0] tad_opf_agen_a_base;
  output wire [19:0] tad_opf_agen_pix_stride;
  output wire [19:0] tad_opf_agen_line_stride;
  output wire [15:0] tad_opf_agen_band_row0;
  output wire [15:0] tad_opf_agen_in_h;
  output wire [15:0] tad_opf_agen_in_w;
  output wire [15:0] tad_opf_agen_in_c;
  output wire [15:0] tad_opf_agen_oh0;
  output wire [8:0] tad_opf_agen_out_w;
  output wire [8:0] tad_opf_agen_pixels;
  output wire [3:0] tad_opf_agen_kw;
  output wire [3:0] tad_opf_agen_sh;
  output wire [3:0] tad_opf_agen_sw;
  output wire [3:0] tad_opf_agen_dh;
  output wire [3:0] tad_opf_agen_dw;
  output wire [3:0] tad_opf_agen_pt;
  output wire [3:0] tad_opf_agen_pl;
  output wire [11:0] tad_opf_agen_chunks;
  output wire [15:0] tad_opf_agen_pass_count;
  output wire [3:0] tad_opf_agen_kc0;
  output wire [3:0] tad_opf_agen_kr0;
  output wire [11:0] tad_opf_agen_chunk0;
  output wire tad_opf_agen_release;
  output wire tad_opf_agen_cmd_done;
  output wire tad_opf_agen_reserve;
  output wire tad_opf_agen_alloc;
  output wire tad_opf_agen_alloc_pad;
  output wire [6:0] tad_opf_agen_alloc_nibbles;
  output wire tad_opf_agen_alloc_release;
  output wire tad_opf_agen_busy;
  output wire tad_opf_aret_space;
  // issue control, seen by its lockstep copy
  output wire tad_opf_issue_head_avail;
  output wire [8:0] tad_opf_issue_pixels;
  output wire [15:0] tad_opf_issue_pass_count;
  output wire tad_opf_issue_first_run;
  output wire tad_opf_issue_last_run;
  output wire tad_opf_issue_head_psel;
  output wire [19:0] tad_opf_issue_c_base;
  output wire [19:0] tad_opf_issue_c_pix_stride;
  output wire [19:0] tad_opf_issue_c_line_stride;
  output wire [8:0] tad_opf_issue_out_w;
  output wire [TAD_CH_BITS:0] tad_opf_issue_nvalid;
  output wire tad_opf_issue_c_done;
  output wire tad_opf_aret_ready;
  output wire [1:0] tad_opf_bload_b_loaded;
  output wire [1:0] tad_opf_bload_p_loaded;
  output wire tad_opf_issue_fire;
  output wire tad_opf_issue_lane;
  output wire tad_opf_issue_bsel;
  output wire tad_opf_issue_psel;
  output wire tad_opf_issue_pass_end;
  output wire tad_opf_issue_cmd_end;
  output wire tad_opf_issue_busy;
  // B loader, seen by its lockstep copy
  output wire tad_opf_bload_cmd_avail;
  output wire [19:0] tad_opf_bload_b_base;
  output wire [19:0] tad_opf_bload_ch_stride;
  output wire [19:0] tad_opf_bload_param_addr;
  output wire tad_opf_bload_load_params;
  output wire [15:0] tad_opf_bload_pass_count;
  output wire [11:0] tad_opf_bload_chunks;
  output wire [11:0] tad_opf_bload_chunk0;
  output wire [15:0] tad_opf_bload_in_c;
  output wire tad_opf_bload_release;
  output wire tad_opf_bload_cmd_done;
  output wire tad_opf_bload_psel_valid;
  output wire tad_opf_bload_psel;
  output wire tad_opf_bload_wr_valid;
  output wire tad_opf_bload_wr_half;
  output wire [TAD_CH_BITS-1:0] tad_opf_bload_wr_chan;
  output wire tad_opf_bload_busy;

  // Command queue
  reg [19:0] tad_opf_cmdq_a_base[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_a_pix_stride[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_a_line_stride[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_band_row0[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_in_h[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_in_w[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_in_c[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_oh0[0:QUEUE_DEPTH-1];
  reg [8:0] tad_opf_cmdq_out_w[0:QUEUE_DEPTH-1];
  reg [8:0] tad_opf_cmdq_pixels[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_kw[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_sh[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_sw[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_dh[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_dw[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_pt[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_pl[0:QUEUE_DEPTH-1];
  reg [11:0] tad_opf_cmdq_chunks[0:QUEUE_DEPTH-1];
  reg [15:0] tad_opf_cmdq_pass_count[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_kr0[0:QUEUE_DEPTH-1];
  reg [3:0] tad_opf_cmdq_kc0[0:QUEUE_DEPTH-1];
  reg [11:0] tad_opf_cmdq_chunk0[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_b_base[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_b_ch_stride[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_param_addr[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_load_params[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_first_run[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_last_run[0:QUEUE_DEPTH-1];
  reg [TAD_CH_BITS+1-1:0] tad_opf_cmdq_nvalid[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_c_base[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_c_pix_stride[0:QUEUE_DEPTH-1];
  reg [19:0] tad_opf_cmdq_c_line_stride[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_a_release[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_b_release[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_c_done[0:QUEUE_DEPTH-1];
  reg [4:0] tad_opf_cmdq_lane_base[0:QUEUE_DEPTH-1];
  reg tad_opf_cmdq_psel[0:QUEUE_DEPTH-1];
  reg [QUEUE_BITS:0] tad_opf_cmdq_wr_ptr;
  reg [QUEUE_BITS:0] tad_opf_cmdq_head_ptr;
  reg [QUEUE_BITS:0] tad_opf_cmdq_a_ptr;
  reg [QUEUE_BITS:0] tad_opf_cmdq_b_ptr;

  wire [QUEUE_BITS-1:0] tad_opf_cmdq_wr_idx;
  wire [QUEUE_BITS-1:0] tad_opf_cmdq_head_idx;
  wire [QUEUE_BITS-1:0] tad_opf_cmdq_a_idx;
  wire [QUEUE_BITS-1:0] tad_opf_cmdq_b_idx;
  wire [QUEUE_BITS:0] tad_opf_cmdq_used;
  wire tad_opf_cmdq_push;

  wire [TAD_ROW_BITS-1:0] tad_opf_aret_head;
  wire [15:0] tad_opf_aret_head_res;
  wire tad_opf_aret_release;
  wire tad_opf_aret_alarm;
  wire tad_opf_aret_busy;
  wire [255:0] tad_opf_bload_wr_data;
  wire [15:0] tad_opf_bload_wr_res;
  wire tad_opf_bload_b_release;
  wire tad_opf_bload_alarm;
  wire [TAD_STAGES-1:0] tad_opf_skew_bsel;
  wire [TAD_STAGES-1:0] tad_opf_skew_bsel_copy;
  wire [TAD_ROW_BITS-1:0] tad_opf_skew_lane_row;
  wire [15:0] tad_opf_skew_lane_res;
  reg tad_opf_alm_transport_r;
  wire [4:0] tad_opf_issue_lane_base;
  wire tad_opf_cmdq_alarm;
  integer entry;

  assign tad_opf_cmdq_wr_idx = tad_opf_cmdq_wr_ptr[QUEUE_BITS-1:0];
  assign tad_opf_cmdq_head_idx = tad_opf_cmdq_head_ptr[QUEUE_BITS-1:0];
  assign tad_opf_cmdq_a_idx = tad_opf_cmdq_a_ptr[QUEUE_BITS-1:0];
  assign tad_opf_cmdq_b_idx = tad_opf_cmdq_b_ptr[QUEUE_BITS-1:0];
  assign tad_opf_cmdq_used = tad_opf_cmdq_wr_ptr - tad_opf_cmdq_head_ptr;
  assign tad_opf_tile_ready = (tad_opf_cmdq_used != QUEUE_DEPTH) && !tad_cmd_flush;
  assign tad_opf_cmdq_push = tad_cmd_tile_valid && tad_opf_tile_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tad_opf_cmdq_wr_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_head_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_a_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_b_ptr <= {(QUEUE_BITS + 1) {1'b0}};
    end else if (tad_cmd_flush) begin
      tad_opf_cmdq_wr_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_head_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_a_ptr <= {(QUEUE_BITS + 1) {1'b0}};
      tad_opf_cmdq_b_ptr <= {(QUEUE_BITS + 1) {1'b0}};
    end else begin
      if (tad_opf_cmdq_push) tad_opf_cmdq_wr_ptr <= tad_opf_cmdq_wr_ptr + 1'b1;
      if (tad_opf_issue_cmd_end) tad_opf_cmdq_head_ptr <= tad_opf_cmdq_head_ptr + 1'b1;
      if (tad_opf_agen_cmd_done) tad_opf_cmdq_a_ptr <= tad_opf_cmdq_a_ptr + 1'b1;
      if (tad_opf_bload_cmd_done) tad_opf_cmdq_b_ptr <= tad_opf_cmdq_b_ptr + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (tad_opf_cmdq_push) begin
      tad_opf_cmdq_a_base[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_a_base;
      tad_opf_cmdq_a_pix_stride[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_a_pix_stride;
      tad_opf_cmdq_a_line_stride[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_a_line_stride;
      tad_opf_cmdq_band_row0[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_band_row0;
      tad_opf_cmdq_in_h[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_in_h;
      tad_opf_cmdq_in_w[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_in_w;
      tad_opf_cmdq_in_c[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_in_c;
      tad_opf_cmdq_oh0[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_oh0;
      tad_opf_cmdq_out_w[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_out_w;
      tad_opf_cmdq_pixels[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_pixels;
      tad_opf_cmdq_kw[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_kw;
      tad_opf_cmdq_sh[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_sh;
      tad_opf_cmdq_sw[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_sw;
      tad_opf_cmdq_dh[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_dh;
      tad_opf_cmdq_dw[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_dw;
      tad_opf_cmdq_pt[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_pt;
      tad_opf_cmdq_pl[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_pl;
      tad_opf_cmdq_chunks[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_chunks;
      tad_opf_cmdq_pass_count[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_pass_count;
      tad_opf_cmdq_kr0[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_kr0;
      tad_opf_cmdq_kc0[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_kc0;
      tad_opf_cmdq_chunk0[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_chunk0;
      tad_opf_cmdq_b_base[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_b_base;
      tad_opf_cmdq_b_ch_stride[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_b_ch_stride;
      tad_opf_cmdq_param_addr[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_param_addr;
      tad_opf_cmdq_load_params[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_load_params;
      tad_opf_cmdq_first_run[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_first_run;
      tad_opf_cmdq_last_run[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_last_run;
      tad_opf_cmdq_nvalid[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_nvalid;
      tad_opf_cmdq_c_base[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_c_base;
      tad_opf_cmdq_c_pix_stride[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_c_pix_stride;
      tad_opf_cmdq_c_line_stride[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_c_line_stride;
      tad_opf_cmdq_a_release[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_a_release;
      tad_opf_cmdq_b_release[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_b_release;
      tad_opf_cmdq_c_done[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_c_done;
      tad_opf_cmdq_lane_base[tad_opf_cmdq_wr_idx] <= tad_cmd_tile_lane_base;
    end
  end

  // The head reads its parameter half before the B loader has chosen it, so
  // the select bits are reset to keep them defined for the queue check.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) tad_opf_cmdq_psel[entry] <= 1'b0;
    end else if (tad_opf_bload_psel_valid) begin
      tad_opf_cmdq_psel[tad_opf_cmdq_b_idx] <= tad_opf_bload_psel;
    end
  end

  // A address generator
  // Command at the A pointer
  assign tad_opf_agen_cmd_avail = tad_opf_cmdq_a_ptr != tad_opf_cmdq_wr_ptr;
  assign tad_opf_agen_a_base = tad_opf_cmdq_a_base[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_pix_stride = tad_opf_cmdq_a_pix_stride[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_line_stride = tad_opf_cmdq_a_line_stride[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_band_row0 = tad_opf_cmdq_band_row0[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_in_h = tad_opf_cmdq_in_h[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_in_w = tad_opf_cmdq_in_w[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_in_c = tad_opf_cmdq_in_c[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_oh0 = tad_opf_cmdq_oh0[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_out_w = tad_opf_cmdq_out_w[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_pixels = tad_opf_cmdq_pixels[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_kw = tad_opf_cmdq_kw[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_sh = tad_opf_cmdq_sh[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_sw = tad_opf_cmdq_sw[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_dh = tad_opf_cmdq_dh[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_dw = tad_opf_cmdq_dw[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_pt = tad_opf_cmdq_pt[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_pl = tad_opf_cmdq_pl[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_chunks = tad_opf_cmdq_chunks[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_pass_count = tad_opf_cmdq_pass_count[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_kc0 = tad_opf_cmdq_kc0[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_kr0 = tad_opf_cmdq_kr0[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_chunk0 = tad_opf_cmdq_chunk0[tad_opf_cmdq_a_idx];
  assign tad_opf_agen_release = tad_opf_cmdq_a_release[tad_opf_cmdq_a_idx];

  tad_opf_agen u_agen (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tad_cmd_flush             (tad_cmd_flush),
      .tad_cmd_cfg_afmt          (tad_cmd_cfg_afmt),
      .tad_opf_agen_cmd_avail    (tad_opf_agen_cmd_avail),
      .tad_opf_agen_a_base       (tad_opf_agen_a_base),
      .tad_opf_agen_pix_stride   (tad_opf_agen_pix_stride),
      .tad_opf_agen_line_stride  (tad_opf_agen_line_stride),
      .tad_opf_agen_band_row0    (tad_opf_agen_band_row0),
      .tad_opf_agen_in_h         (tad_opf_agen_in_h),
      .tad_opf_agen_in_w         (tad_opf_agen_in_w),
      .tad_opf_agen_in_c         (tad_opf_agen_in_c),
      .tad_opf_agen_oh0          (tad_opf_agen_oh0),
      .tad_opf_agen_out_w        (tad_opf_agen_out_w),
      .tad_opf_agen_pixels       (tad_opf_agen_pixels),
      .tad_opf_agen_kw           (tad_opf_agen_kw),
      .tad_opf_agen_sh           (tad_opf_agen_sh),
      .tad_opf_agen_sw           (tad_opf_agen_sw),
      .tad_opf_agen_dh           (tad_opf_agen_dh),
      .tad_opf_agen_dw           (tad_opf_agen_dw),
      .tad_opf_agen_pt           (tad_opf_agen_pt),
      .tad_opf_agen_pl           (tad_opf_agen_pl),
      .tad_opf_agen_chunks       (tad_opf_agen_chunks),
      .tad_opf_agen_pass_count   (tad_opf_agen_pass_count),
      .tad_opf_agen_kc0          (tad_opf_agen_kc0),
      .tad_opf_agen_kr0          (tad_opf_agen_kr0),
      .tad_opf_agen_chunk0       (tad_opf_agen_chunk0),
      .tad_opf_agen_release      (tad_opf_agen_release),
      .tad_opf_agen_cmd_done     (tad_opf_agen_cmd_done),
      .tad_opf_aret_space        (tad_opf_aret_space),
      .tad_opf_agen_reserve      (tad_opf_agen_reserve),
      .tad_opf_spma_req          (tad_opf_spma_req),
      .tad_opf_spma_addr         (tad_opf_spma_addr),
      .tad_spm_a_gnt             (tad_spm_a_gnt),
      .tad_opf_agen_alloc        (tad_opf_agen_alloc),
      .tad_opf_agen_alloc_pad    (tad_opf_agen_alloc_pad),
      .tad_opf_agen_alloc_nibbles(tad_opf_agen_alloc_nibbles),
      .tad_opf_agen_alloc_release(tad_opf_agen_alloc_release),
      .tad_opf_agen_busy         (tad_opf_agen_busy)
  );

  // A return and prefetch FIFO
  tad_opf_aret u_aret (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .tad_cmd_flush             (tad_cmd_flush),
      .tad_cmd_cfg_afmt          (tad_cmd_cfg_afmt),
      .tad_cmd_cfg_padv          (tad_cmd_cfg_padv),
      .tad_opf_agen_reserve      (tad_opf_agen_reserve),
      .tad_opf_aret_space        (tad_opf_aret_space),
      .tad_opf_agen_alloc        (tad_opf_agen_alloc),
      .tad_opf_agen_alloc_pad    (tad_opf_agen_alloc_pad),
      .tad_opf_agen_alloc_nibbles(tad_opf_agen_alloc_nibbles),
      .tad_opf_agen_alloc_release(tad_opf_agen_alloc_release),
      .tad_spm_a_rvalid          (tad_spm_a_rvalid),
      .tad_spm_a_rdata           (tad_spm_a_rdata),
      .tad_spm_a_rres            (tad_spm_a_rres),
      .tad_opf_aret_pop          (tad_opf_issue_fire),
      .tad_opf_aret_ready        (tad_opf_aret_ready),
      .tad_opf_aret_head         (tad_opf_aret_head),
      .tad_opf_aret_head_res     (tad_opf_aret_head_res),
      .tad_opf_aret_release      (tad_opf_aret_release),
      .tad_opf_aret_alarm        (tad_opf_aret_alarm),
      .tad_opf_aret_busy         (tad_opf_aret_busy)
  );

  // B and parameter loader
  // Command at the B pointer
  assign tad_opf_bload_cmd_avail = tad_opf_cmdq_b_ptr != tad_opf_cmdq_wr_ptr;
  assign tad_opf_bload_b_base = tad_opf_cmdq_b_base[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_ch_stride = tad_opf_cmdq_b_ch_stride[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_param_addr = tad_opf_cmdq_param_addr[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_load_params = tad_opf_cmdq_load_params[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_pass_count = tad_opf_cmdq_pass_count[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_chunks = tad_opf_cmdq_chunks[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_chunk0 = tad_opf_cmdq_chunk0[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_in_c = tad_opf_cmdq_in_c[tad_opf_cmdq_b_idx];
  assign tad_opf_bload_release = tad_opf_cmdq_b_release[tad_opf_cmdq_b_idx];

  tad_opf_bload u_bload (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .tad_cmd_flush            (tad_cmd_flush),
      .tad_cmd_cfg_afmt         (tad_cmd_cfg_afmt),
      .tad_cmd_cfg_mode         (tad_cmd_cfg_mode),
      .tad_opf_bload_cmd_avail  (tad_opf_bload_cmd_avail),
      .tad_opf_bload_b_base     (tad_opf_bload_b_base),
      .tad_opf_bload_ch_stride  (tad_opf_bload_ch_stride),
      .tad_opf_bload_param_addr (tad_opf_bload_param_addr),
      .tad_opf_bload_load_params(tad_opf_bload_load_params),
      .tad_opf_bload_pass_count (tad_opf_bload_pass_count),
      .tad_opf_bload_chunks     (tad_opf_bload_chunks),
      .tad_opf_bload_chunk0     (tad_opf_bload_chunk0),
      .tad_opf_bload_in_c       (tad_opf_bload_in_c),
      .tad_opf_bload_release    (tad_opf_bload_release),
      .tad_opf_bload_cmd_done   (tad_opf_bload_cmd_done),
      .tad_opf_bload_psel_valid (tad_opf_bload_psel_valid),
      .tad_opf_bload_psel       (tad_opf_bload_psel),
      .tad_opf_issue_fire       (tad_opf_issue_fire),
      .tad_opf_issue_bsel       (tad_opf_issue_bsel),
      .tad_opf_issue_psel       (tad_opf_issue_psel),
      .tad_opf_issue_pass_end   (tad_opf_issue_pass_end),
      .tad_opf_issue_cmd_end    (tad_opf_issue_cmd_end),
      .tad_opf_bload_b_loaded   (tad_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded   (tad_opf_bload_p_loaded),
      .tad_opf_spmb_req         (tad_opf_spmb_req),
      .tad_opf_spmb_addr        (tad_opf_spmb_addr),
      .tad_spm_b_gnt            (tad_spm_b_gnt),
      .tad_spm_b_rvalid         (tad_spm_b_rvalid),
      .tad_spm_b_rdata          (tad_spm_b_rdata),
      .tad_spm_b_rres           (tad_spm_b_rres),
      .tad_opf_bload_wr_valid   (tad_opf_bload_wr_valid),
      .tad_opf_bload_wr_half    (tad_opf_bload_wr_half),
      .tad_opf_bload_wr_chan    (tad_opf_bload_wr_chan),
      .tad_opf_bload_wr_data    (tad_opf_bload_wr_data),
      .tad_opf_bload_wr_res     (tad_opf_bload_wr_res),
      .tad_opf_param_valid      (tad_opf_param_valid),
      .tad_opf_param_half       (tad_opf_param_half),
      .tad_opf_param_index      (tad_opf_param_index),
      .tad_opf_param_data       (tad_opf_param_data),
      .tad_opf_param_res        (tad_opf_param_res),
      .tad_opf_lane_w_valid     (tad_opf_lane_w_valid),
      .tad_opf_lane_w_half      (tad_opf_lane_w_half),
      .tad_opf_lane_w_ch        (tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte      (tad_opf_lane_w_byte),
      .tad_opf_lane_w_word      (tad_opf_lane_w_word),
      .tad_opf_lane_w_res       (tad_opf_lane_w_res),
      .tad_opf_bload_b_release  (tad_opf_bload_b_release),
      .tad_opf_bload_alarm      (tad_opf_bload_alarm),
      .tad_opf_bload_busy       (tad_opf_bload_busy)
  );

  // B buffer
  tad_opf_bbuf u_bbuf (
      .clk                   (clk),
      .tad_opf_bload_wr_valid(tad_opf_bload_wr_valid),
      .tad_opf_bload_wr_half (tad_opf_bload_wr_half),
      .tad_opf_bload_wr_chan (tad_opf_bload_wr_chan),
      .tad_opf_bload_wr_data (tad_opf_bload_wr_data),
      .tad_opf_bload_wr_res  (tad_opf_bload_wr_res),
      .tad_opf_skew_bsel     (tad_opf_skew_bsel),
      .tad_opf_skew_bsel_copy(tad_opf_skew_bsel_copy),
      .tad_opf_b_word        (tad_opf_b_word),
      .tad_opf_b_res         (tad_opf_b_res)
  );

  // Issue control
  // Command at the head pointer
  assign tad_opf_issue_head_avail = tad_opf_cmdq_head_ptr != tad_opf_cmdq_wr_ptr;
  assign tad_opf_issue_pixels = tad_opf_cmdq_pixels[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_pass_count = tad_opf_cmdq_pass_count[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_first_run = tad_opf_cmdq_first_run[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_last_run = tad_opf_cmdq_last_run[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_head_psel = tad_opf_cmdq_psel[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_c_base = tad_opf_cmdq_c_base[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_c_pix_stride = tad_opf_cmdq_c_pix_stride[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_c_line_stride = tad_opf_cmdq_c_line_stride[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_out_w = tad_opf_cmdq_out_w[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_nvalid = tad_opf_cmdq_nvalid[tad_opf_cmdq_head_idx];
  assign tad_opf_issue_c_done = tad_opf_cmdq_c_done[tad_opf_cmdq_head_idx];

  assign tad_opf_issue_lane_base = tad_opf_cmdq_lane_base[tad_opf_cmdq_head_idx];

  // Queue parity, over the fields each reader takes
  wire [CMDQ_A_BITS-1:0] tad_opf_cmdq_wr_a;
  wire [CMDQ_B_BITS-1:0] tad_opf_cmdq_wr_b;
  wire [CMDQ_HEAD_BITS-1:0] tad_opf_cmdq_wr_head;
  wire [CMDQ_A_BITS-1:0] tad_opf_cmdq_rd_a;
  wire [CMDQ_B_BITS-1:0] tad_opf_cmdq_rd_b;
  wire [CMDQ_HEAD_BITS-1:0] tad_opf_cmdq_rd_head;

  assign tad_opf_cmdq_wr_a = {
    tad_cmd_tile_a_base,
    tad_cmd_tile_a_pix_stride,
    tad_cmd_tile_a_line_stride,
    tad_cmd_tile_band_row0,
    tad_cmd_tile_in_h,
    tad_cmd_tile_in_w,
    tad_cmd_tile_in_c,
    tad_cmd_tile_oh0,
    tad_cmd_tile_out_w,
    tad_cmd_tile_pixels,
    tad_cmd_tile_kw,
    tad_cmd_tile_sh,
    tad_cmd_tile_sw,
    tad_cmd_tile_dh,
    tad_cmd_tile_dw,
    tad_cmd_tile_pt,
    tad_cmd_tile_pl,
    tad_cmd_tile_chunks,
    tad_cmd_tile_pass_count,
    tad_cmd_tile_kc0,
    tad_cmd_tile_kr0,
    tad_cmd_tile_chunk0,
    tad_cmd_tile_a_release
  };

  assign tad_opf_cmdq_wr_b = {
    tad_cmd_tile_b_base,
    tad_cmd_tile_b_ch_stride,
    tad_cmd_tile_param_addr,
    tad_cmd_tile_load_params,
    tad_cmd_tile_pass_count,
    tad_cmd_tile_chunks,
    tad_cmd_tile_chunk0,
    tad_cmd_tile_in_c,
    tad_cmd_tile_b_release
  };

  assign tad_opf_cmdq_wr_head = {
    tad_cmd_tile_pixels,
    tad_cmd_tile_pass_count,
    tad_cmd_tile_first_run,
    tad_cmd_tile_last_run,
    tad_cmd_tile_c_base,
    tad_cmd_tile_c_pix_stride,
    tad_cmd_tile_c_line_stride,
    tad_cmd_tile_out_w,
    tad_cmd_tile_nvalid,
    tad_cmd_tile_c_done,
    tad_cmd_tile_lane_base
  };

  assign tad_opf_cmdq_rd_a = {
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
    tad_opf_agen_release
  };

  assign tad_opf_cmdq_rd_b = {
    tad_opf_bload_b_base,
    tad_opf_bload_ch_stride,
    tad_opf_bload_param_addr,
    tad_opf_bload_load_params,
    tad_opf_bload_pass_count,
    tad_opf_bload_chunks,
    tad_opf_bload_chunk0,
    tad_opf_bload_in_c,
    tad_opf_bload_release
  };

  assign tad_opf_cmdq_rd_head = {
    tad_opf_issue_pixels,
    tad_opf_issue_pass_count,
    tad_opf_issue_first_run,
    tad_opf_issue_last_run,
    tad_opf_issue_c_base,
    tad_opf_issue_c_pix_stride,
    tad_opf_issue_c_line_stride,
    tad_opf_issue_out_w,
    tad_opf_issue_nvalid,
    tad_opf_issue_c_done,
    tad_opf_issue_lane_base
  };

  tad_safe_cmdq #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .QUEUE_BITS (QUEUE_BITS),
      .A_BITS     (CMDQ_A_BITS),
      .B_BITS     (CMDQ_B_BITS),
      .HEAD_BITS  (CMDQ_HEAD_BITS)
  ) u_cmdq_par (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .tad_opf_cmdq_push       (tad_opf_cmdq_push),
      .tad_opf_cmdq_wr_idx     (tad_opf_cmdq_wr_idx),
      .tad_opf_cmdq_wr_a       (tad_opf_cmdq_wr_a),
      .tad_opf_cmdq_wr_b       (tad_opf_cmdq_wr_b),
      .tad_opf_cmdq_wr_head    (tad_opf_cmdq_wr_head),
      .tad_opf_agen_cmd_avail  (tad_opf_agen_cmd_avail),
      .tad_opf_cmdq_a_idx      (tad_opf_cmdq_a_idx),
      .tad_opf_cmdq_rd_a       (tad_opf_cmdq_rd_a),
      .tad_opf_bload_cmd_avail (tad_opf_bload_cmd_avail),
      .tad_opf_cmdq_b_idx      (tad_opf_cmdq_b_idx),
      .tad_opf_cmdq_rd_b       (tad_opf_cmdq_rd_b),
      .tad_opf_issue_head_avail(tad_opf_issue_head_avail),
      .tad_opf_cmdq_head_idx   (tad_opf_cmdq_head_idx),
      .tad_opf_cmdq_rd_head    (tad_opf_cmdq_rd_head),
      .tad_opf_bload_psel_valid(tad_opf_bload_psel_valid),
      .tad_opf_bload_psel      (tad_opf_bload_psel),
      .tad_opf_issue_head_psel (tad_opf_issue_head_psel),
      .tad_opf_cmdq_alarm      (tad_opf_cmdq_alarm)
  );

  tad_opf_issue u_issue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .tad_cmd_flush              (tad_cmd_flush),
      .tad_cmd_cfg_ofmt           (tad_cmd_cfg_ofmt),
      .tad_cmd_cfg_mode           (tad_cmd_cfg_mode),
      .tad_opf_issue_head_avail   (tad_opf_issue_head_avail),
      .tad_opf_issue_pixels       (tad_opf_issue_pixels),
      .tad_opf_issue_pass_count   (tad_opf_issue_pass_count),
      .tad_opf_issue_first_run    (tad_opf_issue_first_run),
      .tad_opf_issue_last_run     (tad_opf_issue_last_run),
      .tad_opf_issue_head_psel    (tad_opf_issue_head_psel),
      .tad_opf_issue_c_base       (tad_opf_issue_c_base),
      .tad_opf_issue_c_pix_stride (tad_opf_issue_c_pix_stride),
      .tad_opf_issue_c_line_stride(tad_opf_issue_c_line_stride),
      .tad_opf_issue_out_w        (tad_opf_issue_out_w),
      .tad_opf_issue_nvalid       (tad_opf_issue_nvalid),
      .tad_opf_issue_c_done       (tad_opf_issue_c_done),
      .tad_opf_aret_ready         (tad_opf_aret_ready),
      .tad_opf_bload_b_loaded     (tad_opf_bload_b_loaded),
      .tad_opf_bload_p_loaded     (tad_opf_bload_p_loaded),
      .tad_ppu_credit             (tad_ppu_credit),
      .tad_ppu_tinfo_ready        (tad_ppu_tinfo_ready),
      .tad_opf_issue_fire         (tad_opf_issue_fire),
      .tad_opf_issue_lane         (tad_opf_issue_lane),
      .tad_opf_issue_bsel         (tad_opf_issue_bsel),
      .tad_opf_issue_psel         (tad_opf_issue_psel),
      .tad_opf_issue_pass_end     (tad_opf_issue_pass_end),
      .tad_opf_issue_cmd_end      (tad_opf_issue_cmd_end),
      .tad_opf_row_valid          (tad_opf_row_valid),
      .tad_opf_row_lane           (tad_opf_row_lane),
      .tad_opf_row_first          (tad_opf_row_first),
      .tad_opf_row_last           (tad_opf_row_last),
      .tad_opf_row_idx            (tad_opf_row_idx),
      .tad_opf_row_psel           (tad_opf_row_psel),
      .tad_opf_row_end            (tad_opf_row_end),
      .tad_opf_tinfo_valid        (tad_opf_tinfo_valid),
      .tad_opf_tinfo_c_base       (tad_opf_tinfo_c_base),
      .tad_opf_tinfo_c_pix_stride (tad_opf_tinfo_c_pix_stride),
      .tad_opf_tinfo_c_line_stride(tad_opf_tinfo_c_line_stride),
      .tad_opf_tinfo_out_w        (tad_opf_tinfo_out_w),
      .tad_opf_tinfo_pixels       (tad_opf_tinfo_pixels),
      .tad_opf_tinfo_nvalid       (tad_opf_tinfo_nvalid),
      .tad_opf_tinfo_c_done       (tad_opf_tinfo_c_done),
      .tad_opf_ev_issue           (tad_opf_ev_issue),
      .tad_opf_ev_stall_a         (tad_opf_ev_stall_a),
      .tad_opf_ev_stall_b         (tad_opf_ev_stall_b),
      .tad_opf_ev_stall_param     (tad_opf_ev_stall_param),
      .tad_opf_ev_stall_spacing   (tad_opf_ev_stall_spacing),
      .tad_opf_ev_stall_credit    (tad_opf_ev_stall_credit),
      .tad_opf_issue_busy         (tad_opf_issue_busy)
  );

  // Skew and broadcast
  tad_opf_skew u_skew (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tad_opf_issue_fire    (tad_opf_issue_fire),
      .tad_opf_issue_lane    (tad_opf_issue_lane),
      .tad_opf_issue_bsel    (tad_opf_issue_bsel),
      .tad_opf_aret_head     (tad_opf_aret_head),
      .tad_opf_aret_head_res (tad_opf_aret_head_res),
      .tad_opf_stage_valid   (tad_opf_stage_valid),
      .tad_opf_skew_bsel     (tad_opf_skew_bsel),
      .tad_opf_skew_bsel_copy(tad_opf_skew_bsel_copy),
      .tad_opf_a_word        (tad_opf_a_word),
      .tad_opf_a_res         (tad_opf_a_res),
      .tad_opf_skew_lane_row (tad_opf_skew_lane_row),
      .tad_opf_skew_lane_res (tad_opf_skew_lane_res)
  );

  // Lane bus
  tad_opf_lane u_lane (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tad_opf_issue_fire     (tad_opf_issue_fire),
      .tad_opf_issue_bsel     (tad_opf_issue_bsel),
      .tad_opf_issue_lane_base(tad_opf_issue_lane_base),
      .tad_opf_row_lane       (tad_opf_row_lane),
      .tad_opf_row_first      (tad_opf_row_first),
      .tad_opf_row_last       (tad_opf_row_last),
      .tad_opf_row_idx        (tad_opf_row_idx),
      .tad_opf_row_psel       (tad_opf_row_psel),
      .tad_opf_row_end        (tad_opf_row_end),
      .tad_opf_skew_lane_row  (tad_opf_skew_lane_row),
      .tad_opf_skew_lane_res  (tad_opf_skew_lane_res),
      .tad_opf_lane_valid     (tad_opf_lane_valid),
      .tad_opf_lane_first     (tad_opf_lane_first),
      .tad_opf_lane_last      (tad_opf_lane_last),
      .tad_opf_lane_idx       (tad_opf_lane_idx),
      .tad_opf_lane_psel      (tad_opf_lane_psel),
      .tad_opf_lane_end       (tad_opf_lane_end),
      .tad_opf_lane_wsel      (tad_opf_lane_wsel),
      .tad_opf_lane_base      (tad_opf_lane_base),
      .tad_opf_lane_row       (tad_opf_lane_row),
      .tad_opf_lane_row_res   (tad_opf_lane_row_res)
  );

  // Lane bus and weight bus check bits
  tad_safe_lane_gen u_lane_gen (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .tad_opf_issue_fire     (tad_opf_issue_fire),
      .tad_opf_issue_bsel     (tad_opf_issue_bsel),
      .tad_opf_issue_lane_base(tad_opf_issue_lane_base),
      .tad_opf_row_lane       (tad_opf_row_lane),
      .tad_opf_row_first      (tad_opf_row_first),
      .tad_opf_row_last       (tad_opf_row_last),
      .tad_opf_row_idx        (tad_opf_row_idx),
      .tad_opf_row_psel       (tad_opf_row_psel),
      .tad_opf_row_end        (tad_opf_row_end),
      .tad_opf_lane_w_valid   (tad_opf_lane_w_valid),
      .tad_opf_lane_w_half    (tad_opf_lane_w_half),
      .tad_opf_lane_w_ch      (tad_opf_lane_w_ch),
      .tad_opf_lane_w_byte    (tad_opf_lane_w_byte),
      .tad_opf_lane_check     (tad_opf_lane_check),
      .tad_opf_lane_w_check   (tad_opf_lane_w_check)
  );

  // Releases, alarm, idle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tad_opf_alm_transport_r <= 1'b0;
    else tad_opf_alm_transport_r <= tad_opf_aret_alarm || tad_opf_bload_alarm || tad_opf_cmdq_alarm;
  end

  assign tad_opf_alm_transport = tad_opf_alm_transport_r;
  assign tad_opf_a_release = tad_opf_aret_release;
  assign tad_opf_b_release = tad_opf_bload_b_release;
  assign tad_opf_ev_active = |tad_opf_stage_valid;
  assign tad_opf_idle = (tad_opf_cmdq_used == {(QUEUE_BITS + 1) {1'b0}}) && !tad_opf_agen_busy
      && !tad_opf_aret_busy && !tad_opf_bload_busy && !tad_opf_issue_busy;

endmodule
