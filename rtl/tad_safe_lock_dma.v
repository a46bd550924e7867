// Delayed lockstep of tad_dma_ctrl. A second tad_dma_ctrl runs two cycles
// behind the primary on the same inputs delayed by two cycles, and is released
// from reset two cycles later, so it always holds the state the primary had
// two cycles before. The XOR folds of both output sets are compared every
// cycle.
module tad_safe_lock_dma (
    clk,
    rst_n,
    m_axi_awready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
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
    m_axi_awvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arvalid,
    tad_dma_rd_ready,
    tad_dma_rd_done,
    tad_dma_rd_resp,
    tad_dma_rd_err_addr,
    tad_dma_wr_ready,
    tad_dma_wr_done,
    tad_dma_wr_resp,
    tad_dma_wr_err_addr,
    tad_dma_df_ready,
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
    tad_res_st_lock_flip,
    tad_safe_lock_dma_mismatch
);

  `include "tad_defs.vh"

  localparam BEATS_BITS = 6;
  localparam IN_BITS = 211 + 2 * TAD_AXI_IDW + 3 * TAD_AXI_AW + 8 * TAD_SADDR_BITS;
  localparam OUT_BITS = 44 + 2 * TAD_AXI_IDW + 4 * TAD_AXI_AW + 2 * TAD_SPM_BEAT_AW + 2 * BEATS_BITS;
  localparam FOLD_BITS = 32;
  localparam AW_BITS = 13 + TAD_AXI_IDW + TAD_AXI_AW;
  localparam AR_BITS = 13 + TAD_AXI_IDW + TAD_AXI_AW;
  localparam RD_BITS = 2 + TAD_AXI_AW;
  localparam WR_BITS = 2 + TAD_AXI_AW;
  localparam RDATA_BITS = 1 + TAD_SPM_BEAT_AW;
  localparam WSEQ_BITS = TAD_SPM_BEAT_AW + BEATS_BITS;
  localparam WQ_BITS = BEATS_BITS;

  input wire clk;
  input wire rst_n;
  input wire m_axi_awready;
  input wire [TAD_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  input wire m_axi_arready;
  input wire [TAD_AXI_IDW-1:0] m_axi_rid;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  input wire m_axi_rready;
  input wire tad_cmd_rd_valid;
  input wire [TAD_AXI_AW-1:0] tad_cmd_rd_dram;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_len;
  input wire [15:0] tad_cmd_rd_lines;
  input wire [15:0] tad_cmd_rd_planes;
  input wire [31:0] tad_cmd_rd_dram_lstride;
  input wire [31:0] tad_cmd_rd_dram_pstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm_lstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_rd_spm_pstride;
  input wire tad_cmd_wr_valid;
  input wire [TAD_AXI_AW-1:0] tad_cmd_wr_dram;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_len;
  input wire [15:0] tad_cmd_wr_lines;
  input wire [15:0] tad_cmd_wr_planes;
  input wire [31:0] tad_cmd_wr_dram_lstride;
  input wire [31:0] tad_cmd_wr_dram_pstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm_lstride;
  input wire [TAD_SADDR_BITS-1:0] tad_cmd_wr_spm_pstride;
  input wire tad_cmd_df_valid;
  input wire [TAD_AXI_AW-1:0] tad_cmd_df_addr;
  input wire tad_cmd_dma_abort;
  input wire tad_dma_data_wseq_ready;
  input wire tad_dma_data_rd_done;
  input wire tad_dma_data_wr_granted;
  input wire tad_dma_data_r_empty;
  input wire tad_dma_data_w_idle;
  // primary outputs
  input wire [TAD_AXI_IDW-1:0] m_axi_awid;
  input wire [TAD_AXI_AW-1:0] m_axi_awaddr;
  input wire [7:0] m_axi_awlen;
  input wire [2:0] m_axi_awsize;
  input wire [1:0] m_axi_awburst;
  input wire m_axi_awvalid;
  input wire m_axi_bready;
  input wire [TAD_AXI_IDW-1:0] m_axi_arid;
  input wire [TAD_AXI_AW-1:0] m_axi_araddr;
  input wire [7:0] m_axi_arlen;
  input wire [2:0] m_axi_arsize;
  input wire [1:0] m_axi_arburst;
  input wire m_axi_arvalid;
  input wire tad_dma_rd_ready;
  input wire tad_dma_rd_done;
  input wire [1:0] tad_dma_rd_resp;
  input wire [TAD_AXI_AW-1:0] tad_dma_rd_err_addr;
  input wire tad_dma_wr_ready;
  input wire tad_dma_wr_done;
  input wire [1:0] tad_dma_wr_resp;
  input wire [TAD_AXI_AW-1:0] tad_dma_wr_err_addr;
  input wire tad_dma_df_ready;
  input wire tad_dma_idle;
  input wire tad_dma_ctrl_r_keep;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_r_spm;
  input wire tad_dma_ctrl_r_done;
  input wire tad_dma_ctrl_wseq_valid;
  input wire [TAD_SPM_BEAT_AW-1:0] tad_dma_ctrl_wseq_spm;
  input wire [BEATS_BITS-1:0] tad_dma_ctrl_wseq_beats;
  input wire tad_dma_ctrl_wq_push;
  input wire [BEATS_BITS-1:0] tad_dma_ctrl_wq_beats;
  input wire tad_dma_ctrl_stop;
  input wire tad_res_st_lock_flip;
  output wire tad_safe_lock_dma_mismatch;

  wire tad_safe_lock_dma_rst_n;
  wire [IN_BITS-1:0] tad_safe_lock_dma_in;
  wire [IN_BITS-1:0] tad_safe_lock_dma_in_d2;
  wire tad_safe_lag_m_axi_awready;
  wire [TAD_AXI_IDW-1:0] tad_safe_lag_m_axi_bid;
  wire [1:0] tad_safe_lag_m_axi_bresp;
  wire tad_safe_lag_m_axi_bvalid;
  wire tad_safe_lag_m_axi_arready;
  wire [TAD_AXI_IDW-1:0] tad_safe_lag_m_axi_rid;
  wire [1:0] tad_safe_lag_m_axi_rresp;
  wire tad_safe_lag_m_axi_rlast;
  wire tad_safe_lag_m_axi_rvalid;
  wire tad_safe_lag_m_axi_rready;
  wire tad_safe_lag_cmd_rd_valid;
  wire [TAD_AXI_AW-1:0] tad_safe_lag_cmd_rd_dram;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_rd_spm;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_rd_len;
  wire [15:0] tad_safe_lag_cmd_rd_lines;
  wire [15:0] tad_safe_lag_cmd_rd_planes;
  wire [31:0] tad_safe_lag_cmd_rd_dram_lstride;
  wire [31:0] tad_safe_lag_cmd_rd_dram_pstride;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_rd_spm_lstride;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_rd_spm_pstride;
  wire tad_safe_lag_cmd_wr_valid;
  wire [TAD_AXI_AW-1:0] tad_safe_lag_cmd_wr_dram;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_wr_spm;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_wr_len;
  wire [15:0] tad_safe_lag_cmd_wr_lines;
  wire [15:0] tad_safe_lag_cmd_wr_planes;
  wire [31:0] tad_safe_lag_cmd_wr_dram_lstride;
  wire [31:0] tad_safe_lag_cmd_wr_dram_pstride;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_wr_spm_lstride;
  wire [TAD_SADDR_BITS-1:0] tad_safe_lag_cmd_wr_spm_pstride;
  wire tad_safe_lag_cmd_df_valid;
  wire [TAD_AXI_AW-1:0] tad_safe_lag_cmd_df_addr;
  wire tad_safe_lag_cmd_dma_abort;
  wire tad_safe_lag_dma_data_wseq_ready;
  wire tad_safe_lag_dma_data_rd_done;
  wire tad_safe_lag_dma_data_wr_granted;
  wire tad_safe_lag_dma_data_r_empty;
  wire tad_safe_lag_dma_data_w_idle;
  wire [TAD_AXI_IDW-1:0] tad_safe_copy_m_axi_awid;
  wire [TAD_AXI_AW-1:0] tad_safe_copy_m_axi_awaddr;
  wire [7:0] tad_safe_copy_m_axi_awlen;
  wire [2:0] tad_safe_copy_m_axi_awsize;
  wire [1:0] tad_safe_copy_m_axi_awburst;
  wire tad_safe_copy_m_axi_awvalid;
  wire tad_safe_copy_m_axi_bready;
  wire [TAD_AXI_IDW-1:0] tad_safe_copy_m_axi_arid;
  wire [TAD_AXI_AW-1:0] tad_safe_copy_m_axi_araddr;
  wire [7:0] tad_safe_copy_m_axi_arlen;
  wire [2:0] tad_safe_copy_m_axi_arsize;
  wire [1:0] tad_safe_copy_m_axi_arburst;
  wire tad_safe_copy_m_axi_arvalid;
  wire tad_safe_copy_dma_rd_ready;
  wire tad_safe_copy_dma_rd_done;
  wire [1:0] tad_safe_copy_dma_rd_resp;
  wire [TAD_AXI_AW-1:0] tad_safe_copy_dma_rd_err_addr;
  wire tad_safe_copy_dma_wr_ready;
  wire tad_safe_copy_dma_wr_done;
  wire [1:0] tad_safe_copy_dma_wr_resp;
  wire [TAD_AXI_AW-1:0] tad_safe_copy_dma_wr_err_addr;
  wire tad_safe_copy_dma_df_ready;
  wire tad_safe_copy_dma_idle;
  wire tad_safe_copy_dma_ctrl_r_keep;
  wire [TAD_SPM_BEAT_AW-1:0] tad_safe_copy_dma_ctrl_r_spm;
  wire tad_safe_copy_dma_ctrl_r_done;
  wire tad_safe_copy_dma_ctrl_wseq_valid;
  wire [TAD_SPM_BEAT_AW-1:0] tad_safe_copy_dma_ctrl_wseq_spm;
  wire [BEATS_BITS-1:0] tad_safe_copy_dma_ctrl_wseq_beats;
  wire tad_safe_copy_dma_ctrl_wq_push;
  wire [BEATS_BITS-1:0] tad_safe_copy_dma_ctrl_wq_beats;
  wire tad_safe_copy_dma_ctrl_stop;

  wire [AW_BITS-1:0] tad_safe_lock_dma_aw;
  wire [AW_BITS-1:0] tad_safe_lock_dma_aw_copy;
  wire [AR_BITS-1:0] tad_safe_lock_dma_ar;
  wire [AR_BITS-1:0] tad_safe_lock_dma_ar_copy;
  wire [RD_BITS-1:0] tad_safe_lock_dma_rd;
  wire [RD_BITS-1:0] tad_safe_lock_dma_rd_copy;
  wire [WR_BITS-1:0] tad_safe_lock_dma_wr;
  wire [WR_BITS-1:0] tad_safe_lock_dma_wr_copy;
  wire [RDATA_BITS-1:0] tad_safe_lock_dma_rdata;
  wire [RDATA_BITS-1:0] tad_safe_lock_dma_rdata_copy;
  wire [WSEQ_BITS-1:0] tad_safe_lock_dma_wseq;
  wire [WSEQ_BITS-1:0] tad_safe_lock_dma_wseq_copy;
  wire [WQ_BITS-1:0] tad_safe_lock_dma_wq;
  wire [WQ_BITS-1:0] tad_safe_lock_dma_wq_copy;
  wire tad_safe_lock_dma_r_take;
  wire tad_safe_lock_dma_r_take_copy;
  wire [OUT_BITS-1:0] tad_safe_lock_dma_primary;
  wire [OUT_BITS-1:0] tad_safe_lock_dma_copy;
  wire [FOLD_BITS-1:0] tad_safe_lock_dma_primary_fold;
  wire [FOLD_BITS-1:0] tad_safe_lock_dma_copy_fold;
  reg [FOLD_BITS-1:0] tad_safe_lock_dma_primary_s1;
  reg [FOLD_BITS-1:0] tad_safe_lock_dma_primary_s2;
  reg tad_safe_lock_dma_mismatch_s3;

  // Copy reset, released two cycles after the primary's
  tad_sync_rst u_copy_rst (
      .clk(clk),
      .tad_sync_rst_in_n(rst_n),
      .tad_sync_rst_out_n(tad_safe_lock_dma_rst_n)
  );

  // Inputs two cycles late
  assign tad_safe_lock_dma_in = {
    m_axi_awready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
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
    tad_dma_data_wseq_ready,
    tad_dma_data_rd_done,
    tad_dma_data_wr_granted,
    tad_dma_data_r_empty,
    tad_dma_data_w_idle
  };

  tad_safe_delay #(
      .WIDTH(IN_BITS)
  ) u_in_delay (
      .clk(clk),
      .tad_safe_delay_in(tad_safe_lock_dma_in),
      .tad_safe_delay_out(tad_safe_lock_dma_in_d2)
  );

  assign {
    tad_safe_lag_m_axi_awready,
    tad_safe_lag_m_axi_bid,
    tad_safe_lag_m_axi_bresp,
    tad_safe_lag_m_axi_bvalid,
    tad_safe_lag_m_axi_arready,
    tad_safe_lag_m_axi_rid,
    tad_safe_lag_m_axi_rresp,
    tad_safe_lag_m_axi_rlast,
    tad_safe_lag_m_axi_rvalid,
    tad_safe_lag_m_axi_rready,
    tad_safe_lag_cmd_rd_valid,
    tad_safe_lag_cmd_rd_dram,
    tad_safe_lag_cmd_rd_spm,
    tad_safe_lag_cmd_rd_len,
    tad_safe_lag_cmd_rd_lines,
    tad_safe_lag_cmd_rd_planes,
    tad_safe_lag_cmd_rd_dram_lstride,
    tad_safe_lag_cmd_rd_dram_pstride,
    tad_safe_lag_cmd_rd_spm_lstride,
    tad_safe_lag_cmd_rd_spm_pstride,
    tad_safe_lag_cmd_wr_valid,
    tad_safe_lag_cmd_wr_dram,
    tad_safe_lag_cmd_wr_spm,
    tad_safe_lag_cmd_wr_len,
    tad_safe_lag_cmd_wr_lines,
    tad_safe_lag_cmd_wr_planes,
    tad_safe_lag_cmd_wr_dram_lstride,
    tad_safe_lag_cmd_wr_dram_pstride,
    tad_safe_lag_cmd_wr_spm_lstride,
    tad_safe_lag_cmd_wr_spm_pstride,
    tad_safe_lag_cmd_df_valid,
    tad_safe_lag_cmd_df_addr,
    tad_safe_lag_cmd_dma_abort,
    tad_safe_lag_dma_data_wseq_ready,
    tad_safe_lag_dma_data_rd_done,
    tad_safe_lag_dma_data_wr_granted,
    tad_safe_lag_dma_data_r_empty,
    tad_safe_lag_dma_data_w_idle
  } = tad_safe_lock_dma_in_d2;

  // Copy
  tad_dma_ctrl u_copy (
      .clk(clk),
      .rst_n(tad_safe_lock_dma_rst_n),
      .m_axi_awready(tad_safe_lag_m_axi_awready),
      .m_axi_bid(tad_safe_lag_m_axi_bid),
      .m_axi_bresp(tad_safe_lag_m_axi_bresp),
      .m_axi_bvalid(tad_safe_lag_m_axi_bvalid),
      .m_axi_arready(tad_safe_lag_m_axi_arready),
      .m_axi_rid(tad_safe_lag_m_axi_rid),
      .m_axi_rresp(tad_safe_lag_m_axi_rresp),
      .m_axi_rlast(tad_safe_lag_m_axi_rlast),
      .m_axi_rvalid(tad_safe_lag_m_axi_rvalid),
      .m_axi_rready(tad_safe_lag_m_axi_rready),
      .tad_cmd_rd_valid(tad_safe_lag_cmd_rd_valid),
      .tad_cmd_rd_dram(tad_safe_lag_cmd_rd_dram),
      .tad_cmd_rd_spm(tad_safe_lag_cmd_rd_spm),
      .tad_cmd_rd_len(tad_safe_lag_cmd_rd_len),
      .tad_cmd_rd_lines(tad_safe_lag_cmd_rd_lines),
      .tad_cmd_rd_planes(tad_safe_lag_cmd_rd_planes),
      .tad_cmd_rd_dram_lstride(tad_safe_lag_cmd_rd_dram_lstride),
      .tad_cmd_rd_dram_pstride(tad_safe_lag_cmd_rd_dram_pstride),
      .tad_cmd_rd_spm_lstride(tad_safe_lag_cmd_rd_spm_lstride),
      .tad_cmd_rd_spm_pstride(tad_safe_lag_cmd_rd_spm_pstride),
      .tad_cmd_wr_valid(tad_safe_lag_cmd_wr_valid),
      .tad_cmd_wr_dram(tad_safe_lag_cmd_wr_dram),
      .tad_cmd_wr_spm(tad_safe_lag_cmd_wr_spm),
      .tad_cmd_wr_len(tad_safe_lag_cmd_wr_len),
      .tad_cmd_wr_lines(tad_safe_lag_cmd_wr_lines),
      .tad_cmd_wr_planes(tad_safe_lag_cmd_wr_planes),
      .tad_cmd_wr_dram_lstride(tad_safe_lag_cmd_wr_dram_lstride),
      .tad_cmd_wr_dram_pstride(tad_safe_lag_cmd_wr_dram_pstride),
      .tad_cmd_wr_spm_lstride(tad_safe_lag_cmd_wr_spm_lstride),
      .tad_cmd_wr_spm_pstride(tad_safe_lag_cmd_wr_spm_pstride),
      .tad_cmd_df_valid(tad_safe_lag_cmd_df_valid),
      .tad_cmd_df_addr(tad_safe_lag_cmd_df_addr),
      .tad_cmd_dma_abort(tad_safe_lag_cmd_dma_abort),
      .tad_dma_data_wseq_ready(tad_safe_lag_dma_data_wseq_ready),
      .tad_dma_data_rd_done(tad_safe_lag_dma_data_rd_done),
      .tad_dma_data_wr_granted(tad_safe_lag_dma_data_wr_granted),
      .tad_dma_data_r_empty(tad_safe_lag_dma_data_r_empty),
      .tad_dma_data_w_idle(tad_safe_lag_dma_data_w_idle),
      .m_axi_awid(tad_safe_copy_m_axi_awid),
      .m_axi_awaddr(tad_safe_copy_m_axi_awaddr),
      .m_axi_awlen(tad_safe_copy_m_axi_awlen),
      .m_axi_awsize(tad_safe_copy_m_axi_awsize),
      .m_axi_awburst(tad_safe_copy_m_axi_awburst),
      .m_axi_awvalid(tad_safe_copy_m_axi_awvalid),
      .m_axi_bready(tad_safe_copy_m_axi_bready),
      .m_axi_arid(tad_safe_copy_m_axi_arid),
      .m_axi_araddr(tad_safe_copy_m_axi_araddr),
      .m_axi_arlen(tad_safe_copy_m_axi_arlen),
      .m_axi_arsize(tad_safe_copy_m_axi_arsize),
      .m_axi_arburst(tad_safe_copy_m_axi_arburst),
      .m_axi_arvalid(tad_safe_copy_m_axi_arvalid),
      .tad_dma_rd_ready(tad_safe_copy_dma_rd_ready),
      .tad_dma_rd_done(tad_safe_copy_dma_rd_done),
      .tad_dma_rd_resp(tad_safe_copy_dma_rd_resp),
      .tad_dma_rd_err_addr(tad_safe_copy_dma_rd_err_addr),
      .tad_dma_wr_ready(tad_safe_copy_dma_wr_ready),
      .tad_dma_wr_done(tad_safe_copy_dma_wr_done),
      .tad_dma_wr_resp(tad_safe_copy_dma_wr_resp),
      .tad_dma_wr_err_addr(tad_safe_copy_dma_wr_err_addr),
      .tad_dma_df_ready(tad_safe_copy_dma_df_ready),
      .tad_dma_idle(tad_safe_copy_dma_idle),
      .tad_dma_ctrl_r_keep(tad_safe_copy_dma_ctrl_r_keep),
      .tad_dma_ctrl_r_spm(tad_safe_copy_dma_ctrl_r_spm),
      .tad_dma_ctrl_r_done(tad_safe_copy_dma_ctrl_r_done),
      .tad_dma_ctrl_wseq_valid(tad_safe_copy_dma_ctrl_wseq_valid),
      .tad_dma_ctrl_wseq_spm(tad_safe_copy_dma_ctrl_wseq_spm),
      .tad_dma_ctrl_wseq_beats(tad_safe_copy_dma_ctrl_wseq_beats),
      .tad_dma_ctrl_wq_push(tad_safe_copy_dma_ctrl_wq_push),
      .tad_dma_ctrl_wq_beats(tad_safe_copy_dma_ctrl_wq_beats),
      .tad_dma_ctrl_stop(tad_safe_copy_dma_ctrl_stop)
  );

  // Read beats that reach the data path
  assign tad_safe_lock_dma_r_take = m_axi_rvalid && m_axi_rready && (m_axi_rid != TAD_ARID_DESC);
  assign tad_safe_lock_dma_r_take_copy = tad_safe_lag_m_axi_rvalid && tad_safe_lag_m_axi_rready
      && (tad_safe_lag_m_axi_rid != TAD_ARID_DESC);

  // Compared outputs, each payload only while its valid is high
  assign tad_safe_lock_dma_aw = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
  };
  assign tad_safe_lock_dma_ar = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
  };
  assign tad_safe_lock_dma_rd = {tad_dma_rd_resp, tad_dma_rd_err_addr};
  assign tad_safe_lock_dma_wr = {tad_dma_wr_resp, tad_dma_wr_err_addr};
  assign tad_safe_lock_dma_rdata = {tad_dma_ctrl_r_spm, tad_dma_ctrl_r_done};
  assign tad_safe_lock_dma_wseq = {tad_dma_ctrl_wseq_spm, tad_dma_ctrl_wseq_beats};
  assign tad_safe_lock_dma_wq = {tad_dma_ctrl_wq_beats};
  assign tad_safe_lock_dma_primary = {
    m_axi_awvalid,
    m_axi_bready,
    m_axi_arvalid,
    tad_dma_rd_ready,
    tad_dma_rd_done,
    tad_dma_wr_ready,
    tad_dma_wr_done,
    tad_dma_df_ready,
    tad_dma_idle,
    tad_dma_ctrl_r_keep,
    tad_dma_ctrl_wseq_valid,
    tad_dma_ctrl_wq_push,
    tad_dma_ctrl_stop,
    tad_safe_lock_dma_aw & {AW_BITS{m_axi_awvalid}},
    tad_safe_lock_dma_ar & {AR_BITS{m_axi_arvalid}},
    tad_safe_lock_dma_rd & {RD_BITS{tad_dma_rd_resp[1]}},
    tad_safe_lock_dma_wr & {WR_BITS{tad_dma_wr_resp[1]}},
    tad_safe_lock_dma_rdata & {RDATA_BITS{tad_safe_lock_dma_r_take}},
    tad_safe_lock_dma_wseq & {WSEQ_BITS{tad_dma_ctrl_wseq_valid}},
    tad_safe_lock_dma_wq & {WQ_BITS{tad_dma_ctrl_wq_push}}
  };

  assign tad_safe_lock_dma_aw_copy = {
    tad_safe_copy_m_axi_awid,
    tad_safe_copy_m_axi_awaddr,
    tad_safe_copy_m_axi_awlen,
    tad_safe_copy_m_axi_awsize,
    tad_safe_copy_m_axi_awburst
  };
  assign tad_safe_lock_dma_ar_copy = {
    tad_safe_copy_m_axi_arid,
    tad_safe_copy_m_axi_araddr,
    tad_safe_copy_m_axi_arlen,
    tad_safe_copy_m_axi_arsize,
    tad_safe_copy_m_axi_arburst
  };
  assign tad_safe_lock_dma_rd_copy = {tad_safe_copy_dma_rd_resp, tad_safe_copy_dma_rd_err_addr};
  assign tad_safe_lock_dma_wr_copy = {tad_safe_copy_dma_wr_resp, tad_safe_copy_dma_wr_err_addr};
  assign tad_safe_lock_dma_rdata_copy = {
    tad_safe_copy_dma_ctrl_r_spm, tad_safe_copy_dma_ctrl_r_done
  };
  assign tad_safe_lock_dma_wseq_copy = {
    tad_safe_copy_dma_ctrl_wseq_spm, tad_safe_copy_dma_ctrl_wseq_beats
  };
  assign tad_safe_lock_dma_wq_copy = {tad_safe_copy_dma_ctrl_wq_beats};
  assign tad_safe_lock_dma_copy = {
    tad_safe_copy_m_axi_awvalid,
    tad_safe_copy_m_axi_bready,
    tad_safe_copy_m_axi_arvalid,
    tad_safe_copy_dma_rd_ready,
    tad_safe_copy_dma_rd_done,
    tad_safe_copy_dma_wr_ready,
    tad_safe_copy_dma_wr_done,
    tad_safe_copy_dma_df_ready,
    tad_safe_copy_dma_idle,
    tad_safe_copy_dma_ctrl_r_keep,
    tad_safe_copy_dma_ctrl_wseq_valid,
    tad_safe_copy_dma_ctrl_wq_push,
    tad_safe_copy_dma_ctrl_stop,
    tad_safe_lock_dma_aw_copy & {AW_BITS{tad_safe_copy_m_axi_awvalid}},
    tad_safe_lock_dma_ar_copy & {AR_BITS{tad_safe_copy_m_axi_arvalid}},
    tad_safe_lock_dma_rd_copy & {RD_BITS{tad_safe_copy_dma_rd_resp[1]}},
    tad_safe_lock_dma_wr_copy & {WR_BITS{tad_safe_copy_dma_wr_resp[1]}},
    tad_safe_lock_dma_rdata_copy & {RDATA_BITS{tad_safe_lock_dma_r_take_copy}},
    tad_safe_lock_dma_wseq_copy & {WSEQ_BITS{tad_safe_copy_dma_ctrl_wseq_valid}},
    tad_safe_lock_dma_wq_copy & {WQ_BITS{tad_safe_copy_dma_ctrl_wq_push}}
  };

  // Output folds
  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_primary_fold (
      .tad_safe_fold_in (tad_safe_lock_dma_primary),
      .tad_safe_fold_out(tad_safe_lock_dma_primary_fold)
  );

  tad_safe_fold #(
      .IN_BITS (OUT_BITS),
      .OUT_BITS(FOLD_BITS)
  ) u_copy_fold (
      .tad_safe_fold_in (tad_safe_lock_dma_copy),
      .tad_safe_fold_out(tad_safe_lock_dma_copy_fold)
  );

  // The primary fold takes two registers to line up with the copy. They need
  // no reset, because the result flop is held by the copy reset until both
  // have been loaded after the primary's release.
  always @(posedge clk) begin
    tad_safe_lock_dma_primary_s1 <= tad_safe_lock_dma_primary_fold;
    tad_safe_lock_dma_primary_s2 <= tad_safe_lock_dma_primary_s1;
  end

  // Result flop stays clear while the copy is in reset
  always @(posedge clk or negedge tad_safe_lock_dma_rst_n) begin
    if (!tad_safe_lock_dma_rst_n) begin
      tad_safe_lock_dma_mismatch_s3 <= 1'b0;
    end else begin
      tad_safe_lock_dma_mismatch_s3 <= |(tad_safe_lock_dma_primary_s2 ^ tad_safe_lock_dma_copy_fold
          ^ {{(FOLD_BITS - 1) {1'b0}}, tad_res_st_lock_flip});
    end
  end

  assign tad_safe_lock_dma_mismatch = tad_safe_lock_dma_mismatch_s3;

endmodule
